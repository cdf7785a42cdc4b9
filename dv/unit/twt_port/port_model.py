"""Cycle model of one fiber port front end (skd_twt_port), written from
doc/units/twt.rst ("One exchange", "Outstanding table and reply checks")
and doc/interface.rst ("Fiber ports").

Times are plain integers in fine units (2^-16 ns), true times that the
bench also converts to the 94-bit form. The model takes the inputs of each
cycle and predicts the outputs of the next one.
"""

import zlib

FINE_NS = 1 << 16
FINE_SEC = 1_000_000_000 * FINE_NS
SEC_MOD = 1 << 48
TIME_MOD = SEC_MOD * FINE_SEC
MASTER_TYPE = 0x4D
REPLY_TYPE = 0x52
MASTER_LEN = 40
REPLY_LEN = 45

EVENTS = ("tx_frame", "tx_skip", "rx_frame", "rx_crc", "rx_length", "rx_type", "rx_phy",
          "rx_restart", "queue_full", "stale", "duplicate", "no_mark", "multi_mark", "stepped")


def to_time(fine):
    """94-bit {sec, ns, frac} of a fine count, seconds modulo 2^48."""
    fine %= TIME_MOD
    sec, rest = divmod(fine, FINE_SEC)
    ns, frac = divmod(rest, FINE_NS)
    return (sec << 46) | (ns << 16) | frac


def from_time(value):
    sec = value >> 46
    ns = (value >> 16) & ((1 << 30) - 1)
    frac = value & 0xFFFF
    return (sec * 1_000_000_000 + ns) * FINE_NS + frac


def sort_key(fine):
    # (ns + 10^9 x sec) mod 2^16 ns and the fraction, which is the fine count
    # modulo 2^32.
    return fine % (1 << 32)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def time_bytes(fine):
    t = to_time(fine)
    sec, ns, frac = t >> 46, (t >> 16) & ((1 << 30) - 1), t & 0xFFFF
    return sec.to_bytes(6, "big") + ns.to_bytes(4, "big") + frac.to_bytes(2, "big")


def with_crc(body):
    return bytes(body) + zlib.crc32(bytes(body)).to_bytes(4, "little")


def master_frame(tag, t1, gen, status, rtag, rflags, theta, dms):
    body = bytes([MASTER_TYPE, status]) + tag.to_bytes(2, "big") + time_bytes(t1) + bytes([gen])
    body += rtag.to_bytes(2, "big") + bytes([rflags]) + (theta % (1 << 64)).to_bytes(8, "big")
    body += (dms % (1 << 64)).to_bytes(8, "big")
    return with_crc(body)


def reply_frame(tag, t2, t3, status=0x01, gen=0, rtag=0, rflags=0, rgen=0, gs=0):
    """The 45 bytes of a reply; t2 and t3 are fine counts."""
    body = bytes([REPLY_TYPE, status]) + tag.to_bytes(2, "big") + time_bytes(t2) + time_bytes(t3)
    body += bytes([gen]) + rtag.to_bytes(2, "big") + bytes([rflags, rgen]) + (gs % (1 << 64)).to_bytes(8, "big")
    return with_crc(body)


def parse_time(raw):
    sec = int.from_bytes(raw[0:6], "big")
    ns = int.from_bytes(raw[6:10], "big") & ((1 << 30) - 1)  # low 30 bits of the 4 bytes
    frac = int.from_bytes(raw[10:12], "big")
    return (sec << 46) | (ns << 16) | frac


class PortModel:
    def __init__(self):
        self.clear_all()

    # STATE
    def clear_all(self):
        self.table = [None] * 16  # dict(tag, t1, gen, slew, answered) or None
        self.table_ops = []  # (cycle, kind, index, payload)
        self.queue = []  # replies waiting for their pairing decision
        self.marks = []  # receive marks: dict(time, gen, in_from, ident)
        self.prev_tick = None
        self.rx = None  # frame being received
        self.check = None  # frame checked in the next cycle
        self.restart = None  # count of a cut frame, next cycle
        self.cur = None  # bytes of the frame being sent
        self.index = 0
        self.pending = None
        self.open = False
        self.last_tag = 0
        self.mark_ident = 0
        self.out = {"valid": 0, "data": None, "last": None}
        self.decision = None
        self.events = dict.fromkeys(EVENTS, 0)
        self.unpaired = 0
        # Observations for the tests
        self.frames_started = []
        self.decisions = []
        self.pairings = []

    def outputs(self):
        return self.out, self.decision, self.events, self.unpaired, self.last_tag

    # ONE CYCLE
    def step(self, x, inp, world):
        """Take the inputs of cycle x. world gives tod(x), D(x) and the step
        generation as true times."""
        events = dict.fromkeys(EVENTS, 0)
        decision = None
        unpaired = 0
        if inp["rst"]:
            self.clear_all()
            return
        en = inp["enable"]

        # TRANSMIT
        transfer = self.out["valid"] and inp["ready"]
        finish = transfer and self.index == MASTER_LEN - 1
        take = inp["mark_valid"] and en
        if transfer and not finish:
            self.index += 1
        if take:
            skip = self.open and not (finish and self.pending is None)
            t1 = from_time(inp["mark_time"]) + signed(inp["tx_delay"], 32)
            frame = master_frame(inp["mark_tag"], t1, inp["mark_generation"], inp["status"],
                                 inp["result_tag"], inp["result_flags"], inp["result_theta"],
                                 inp["result_d_ms"])
            index = inp["mark_tag"] % 16
            self.table_ops.append((x + 3, "write", index, dict(
                tag=inp["mark_tag"], t1=t1 % TIME_MOD, gen=inp["mark_generation"],
                slew=inp["mark_slewing"], answered=False)))
            if skip:
                events["tx_skip"] = 1
                self.table_ops.append((x + 3, "skip", self.last_tag % 16, None))
            if self.cur is None or finish:
                self._start(frame, x + 1)
                self.pending = None
            else:
                self.pending = (frame, inp["mark_tag"])
            self.open = True
            self.last_tag = inp["mark_tag"]
        elif finish:
            if self.pending is not None and en:
                self._start(self.pending[0], x + 1)
            else:
                self.cur = None
            if self.pending is None:
                self.open = False
            self.pending = None
        if finish:
            events["tx_frame"] = 1
        if not en:
            self.pending = None
            self.open = False

        # CHECKS 1 TO 4 of the frame that ended in cycle x - 1
        junk = None
        enqueue = None
        answer = None
        if self.check is not None and en:
            frame, meta = self.check
            if meta["phy"]:
                events["rx_phy"] = 1
            elif len(frame) != REPLY_LEN:
                events["rx_length"] = 1
            elif frame[0] != REPLY_TYPE:
                events["rx_type"] = 1
            elif zlib.crc32(frame[:-4]).to_bytes(4, "little") != frame[-4:]:
                events["rx_crc"] = 1
            else:
                events["rx_frame"] = 1
                fields = self._fields(frame, meta)
                if len(self.queue) == 2:
                    events["queue_full"] = 1
                else:
                    entry = self.table[fields["tag"] % 16]
                    if entry is None or entry["tag"] != fields["tag"]:
                        events["stale"] = 1
                        junk = fields
                    elif entry["answered"]:
                        events["duplicate"] = 1
                        junk = fields
                        answer = fields["tag"] % 16
                    else:
                        answer = fields["tag"] % 16
                        enqueue = dict(fields, t1=entry["t1"], gen=entry["gen"], slew=entry["slew"],
                                       check=x, first_pass=None, head_from=None)
        self.check = None

        # DELIVERY BOUND of this cycle, for every waiting reply
        waiting = self.queue + ([enqueue] if enqueue else [])
        for reply in waiting:
            if reply["first_pass"] is None and self._passed(world.bound(x), reply):
                reply["first_pass"] = x

        # PAIRING DECISION
        removed = set()
        if junk is not None:
            decision = dict(junk, exchange=0, t1=0, t4=0, generation=0)
        elif en and self.queue:
            head = self.queue[0]
            if (head["head_from"] <= x - 2 and head["first_pass"] is not None
                    and head["first_pass"] <= x - 3):
                considered = [m for m in self.marks if m["in_from"] <= x - 2]
                before = [m for m in considered if self._where(m, head) < 0]
                inside = [m for m in considered if self._where(m, head) == 0]
                paired = len(inside) == 1
                stepped = (world.tod_generation(x) != head["gen"] or head["slew"]
                           or world.tod_slewing(x) or (head["status"] >> 1) & 1)
                exchange = paired and not stepped
                decision = dict(head, exchange=int(exchange),
                                t1=head["t1"] if exchange else 0,
                                t4=to_time(inside[0]["time"]) if exchange else 0,
                                generation=head["gen"] if exchange else 0)
                if not inside:
                    events["no_mark"] = 1
                elif len(inside) > 1:
                    events["multi_mark"] = 1
                    unpaired += len(inside)
                elif stepped:
                    events["stepped"] = 1
                if paired:
                    self.pairings.append((x, head["tag"], inside[0]["ident"]))
                unpaired += len(before)
                removed = {m["ident"] for m in before + inside}
                self.queue.pop(0)
                if self.queue:
                    self.queue[0]["head_from"] = x + 1
        if decision is not None:
            self.decisions.append((x + 1, decision))

        # RECEIVE MARKS: arrival against the queue at the start of the cycle
        arrival = None
        if inp["s_mark_valid"] and en:
            if len(self.marks) == 4:
                unpaired += 1
            else:
                self.mark_ident += 1
                arrival = dict(time=inp["s_mark_true"], gen=inp["s_mark_generation"], in_from=x + 1,
                               ident=self.mark_ident)
        self.marks = [m for m in self.marks if m["ident"] not in removed]
        if inp["epoch_tick"] and en:
            if self.prev_tick is not None:
                old = [m for m in self.marks if m["in_from"] <= self.prev_tick]
                unpaired += len(old)
                self.marks = [m for m in self.marks if m["in_from"] > self.prev_tick]
            self.prev_tick = x
        if arrival is not None:
            self.marks.append(arrival)

        # RECEIVED BYTE
        if inp["rx_valid"] and en:
            data, first, last, error = inp["rx_data"], inp["rx_first"], inp["rx_last"], inp["rx_error"]
            if first:
                if self.rx is not None:
                    events["rx_phy" if self.rx["phy"] else "rx_restart"] = 1
                self.rx = dict(bytes=[data], phy=error, sof=world.tod(x), sofgen=world.step_generation(x),
                               wb=inp["win_before"], wa=inp["win_after"])
            elif self.rx is not None:
                self.rx["bytes"].append(data)
                self.rx["phy"] = self.rx["phy"] or error
            if self.rx is not None and last:
                self.check = (bytes(self.rx["bytes"]), self.rx)
                self.rx = None

        # END OF CYCLE: table answers, then the marks' writes, which win
        if answer is not None and self.table[answer] is not None:
            self.table[answer]["answered"] = True
        due = [op for op in self.table_ops if op[0] == x]
        self.table_ops = [op for op in self.table_ops if op[0] > x]
        writes = {op[2] for op in due if op[1] == "write"}
        for _, kind, index, payload in due:
            if kind == "write":
                self.table[index] = dict(payload)
            elif index not in writes:
                self.table[index] = None
        if enqueue is not None:
            if not self.queue:
                enqueue["head_from"] = x + 1
            self.queue.append(enqueue)

        # DISABLE
        if not en:
            self.table = [None] * 16
            self.table_ops = []
            self.queue = []
            self.marks = []
            self.prev_tick = None
            self.rx = None
            self.check = None

        # OUTPUTS OF CYCLE x + 1
        if self.cur is not None:
            self.out = {"valid": 1, "data": self.cur[self.index], "last": int(self.index == MASTER_LEN - 1)}
        else:
            self.out = {"valid": 0, "data": None, "last": None}
        self.decision = decision
        self.events = events
        self.unpaired = unpaired

    def _start(self, frame, cycle):
        self.cur = frame
        self.index = 0
        self.frames_started.append((cycle, frame))

    def _fields(self, frame, meta):
        wb, wa = meta["wb"] * FINE_NS, meta["wa"] * FINE_NS
        return dict(
            status=frame[1], tag=int.from_bytes(frame[2:4], "big"),
            t2=parse_time(frame[4:16]), t3=parse_time(frame[16:28]), station_generation=frame[28],
            reading_tag=int.from_bytes(frame[29:31], "big"), reading_flags=frame[31],
            reading_generation=frame[32], reading_value=int.from_bytes(frame[33:41], "big"),
            sof=meta["sof"], sofgen=meta["sofgen"], start=meta["sof"] - wb, end=meta["sof"] + wa)

    @staticmethod
    def _passed(bound, reply):
        gen, true = bound
        ahead = (gen - reply["sofgen"]) % 4
        if ahead in (1, 2):
            return True
        return ahead == 0 and true > reply["end"]

    @staticmethod
    def _where(mark, reply):
        ahead = (mark["gen"] - reply["sofgen"]) % 4
        if ahead == 3:
            return -1
        if ahead in (1, 2):
            return 1
        if mark["time"] < reply["start"]:
            return -1
        if mark["time"] > reply["end"]:
            return 1
        return 0
