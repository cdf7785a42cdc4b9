from top_bench import DNL

TABLE_CHANNEL = DNL + 0x024
TABLE_CODE = DNL + 0x028
TABLE_DATA = DNL + 0x02C
TABLE_SWAP = DNL + 0x030


async def load_table(bench, channel, table, swap=True):
    # Loads the bank that is not in force and puts it in force.
    await bench.write(TABLE_CHANNEL, channel)
    await bench.write(TABLE_CODE, 0)
    for value in table:
        await bench.write(TABLE_DATA, value)
    if swap:
        await bench.write(TABLE_SWAP, 1)


async def read_table(bench, channel):
    await bench.write(TABLE_CHANNEL, channel)
    await bench.write(TABLE_CODE, 0)
    table = []
    incomplete = 0
    for _ in range(256):
        data = await bench.read(TABLE_DATA)
        if not data >> 31:
            incomplete += 1
        table.append(data & 0x3FFFF)
    return table, incomplete
