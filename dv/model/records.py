from collections import Counter, defaultdict

from timebase import FLAG_COLLIDE, FLAG_LAT, FLAG_LOSS, FLAG_UNCAL, TIME_WRAP, fine_difference


class RecordModel:
    """Expected stream records: T(C) - table[code] - latency for every live
    event that was captured, and the stream's numbering and loss rules."""

    def __init__(self, tod, tables, latencies, uncal):
        self.tod = tod
        self.tables = tables                 # per channel, 256 entries
        self.latencies = latencies           # per channel, fine units
        self.uncal = uncal                   # per channel, bool
        self.expected = []

    def expect(self, strobe):
        time = ((self.tod.fine(strobe.coarse) - self.tables[strobe.channel][strobe.code]
                 - self.latencies[strobe.channel]) % TIME_WRAP)
        flags = FLAG_UNCAL if self.uncal[strobe.channel] else 0
        self.expected.append((strobe.channel, time, flags, strobe))
        return time


def check_stream(model, records, stream_drops=0, capture_losses=None, start_seq=0,
                 next_seq=None):
    """Compare the records taken from the stream with the model. Returns a
    list of failures and a summary. Records dropped at a full stream show as
    gaps in the sequence numbers, and their count must match stream_drops.
    capture_losses, when given, is the number of expected records that may be
    missing because the capture FIFO was full."""
    failures = []
    wanted = Counter((channel, time) for channel, time, _, _ in model.expected)
    flags_of = {(channel, time): flags for channel, time, flags, _ in model.expected}
    seen = Counter()
    gaps = 0
    sequence = start_seq
    previous_time = None
    loss_pending = False
    for index, record in enumerate(records):
        key = (record.channel, record.time)
        if record.reserved:
            failures.append(f"record {index}: reserved bits set")
        if record.seq != sequence:
            gap = (record.seq - sequence) % (1 << 16)
            gaps += gap
            loss_pending = True
        if loss_pending and not record.flags & FLAG_LOSS:
            failures.append(f"record {index} (seq {record.seq}) after a drop without LOSS")
        if not loss_pending and record.flags & FLAG_LOSS:
            failures.append(f"record {index} (seq {record.seq}) with LOSS and no drop before it")
        loss_pending = False
        sequence = (record.seq + 1) % (1 << 16)
        if previous_time is not None and fine_difference(record.time, previous_time) < 0:
            failures.append(f"record {index} ch {record.channel} goes back "
                            f"{fine_difference(previous_time, record.time)} fine units")
        previous_time = record.time
        if wanted[key] - seen[key] <= 0:
            failures.append(f"record {index} unexpected: {record}")
        else:
            seen[key] += 1
            expected_flags = flags_of[key]
            if record.flags & ~FLAG_LOSS != expected_flags:
                failures.append(f"record {index} flags {record.flags:#x}, model {expected_flags:#x}")
    if next_seq is not None:
        # Records dropped after the last one taken show only in stream_seq.
        gaps += (next_seq - sequence) % (1 << 16)
    missing = sum((wanted - seen).values())
    delivered = sum(seen.values())
    if gaps != stream_drops:
        failures.append(f"{gaps} sequence numbers skipped, stream_drops {stream_drops}")
    allowed = stream_drops + (capture_losses or 0)
    if missing != allowed:
        failures.append(f"{missing} expected records missing, drops account for {allowed}")
    if missing and failures:
        lost = defaultdict(int)
        for channel, time in (wanted - seen).elements():
            lost[channel] += 1
        failures.append(f"missing per channel: {dict(lost)}")
    summary = {"expected": len(model.expected), "delivered": delivered, "missing": missing,
               "sequence_gaps": gaps}
    return failures, summary


def count_flags(records, flag):
    return sum(1 for record in records if record.flags & flag)


__all__ = ["RecordModel", "check_stream", "count_flags", "FLAG_COLLIDE", "FLAG_LAT",
           "FLAG_LOSS", "FLAG_UNCAL"]


def capture(strobes, enabled, fifo_depth=4):
    """Capture and merge of the tsc unit. strobes are (cycle, channel, item)
    for every strobe on the pins. Returns the accepted items in merge order
    with their merge leave cycle, and the drops per channel."""
    accepted = []
    drops = Counter()
    held = defaultdict(list)                 # channel -> leave cycles of held codes
    last_leave = None
    for cycle, channel, item in sorted(strobes, key=lambda entry: (entry[0], entry[1])):
        if cycle < 3 or not enabled(cycle, channel):
            continue
        occupancy = sum(1 for leave in held[channel] if leave >= cycle + 1)
        if occupancy >= fifo_depth:
            drops[channel] += 1
            continue
        leave = cycle + 5 if last_leave is None else max(cycle + 5, last_leave + 1)
        last_leave = leave
        held[channel] = [value for value in held[channel] if value >= cycle + 1] + [leave]
        accepted.append((leave, channel, item))
    return accepted, drops
