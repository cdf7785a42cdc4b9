import math
import os

# Macro tables of the RAM wrappers' selection rule: depth, width and the
# outline in um. The footprint counts a 2 um halo on each side and a fixed
# 400 um^2 a macro.
SINGLE_PORT = {
    "fakeram7_2048x39": (2048, 39, 20.3, 166.6),
    "fakeram_256x64": (256, 64, 16.7, 42.0),
    "fakeram7_256x32": (256, 32, 8.4, 42.0),
    "fakeram7_64x21": (64, 21, 5.5, 11.2),
}
REGISTER_FILE = {
    "fakeregfile_64x64": (64, 64, 8.4, 28.0),
    "fakeregfile_32x46": (32, 46, 6.1, 16.8),
}
MACRO_MIN_BITS = 4097


def macros_enabled():
    return "SKD_RAM_MACROS" in os.environ.get("SKD_DEFINES", "").split()


def expected_tiling(table, depth, width):
    """Return (macro name, rows, columns), or None for a flop array."""
    if not macros_enabled() or depth * width < MACRO_MIN_BITS:
        return None
    best = None
    for name, (macro_depth, macro_width, x, y) in table.items():
        rows = math.ceil(depth / macro_depth)
        columns = math.ceil(width / macro_width)
        cost = rows * columns * ((x + 4.0) * (y + 4.0) + 400.0)
        if best is None or cost < best[0]:
            best = (cost, name, rows, columns)
    return best[1:]


def check_tiling(dut, table, depth, width):
    tiling = expected_tiling(table, depth, width)
    if tiling is None:
        assert hasattr(dut, "g_flops"), "expected a flop array"
        return
    name, rows, columns = tiling
    suffix = name.split("_")[-1]
    assert len(dut.g_macros.g_row) == rows, "macro rows"
    for row in range(rows):
        assert len(dut.g_macros.g_row[row].g_column) == columns, "macro columns"
        for column in range(columns):
            tile = dut.g_macros.g_row[row].g_column[column]
            assert hasattr(tile, f"g_{suffix}"), f"tile {row},{column} is not {name}"
