"""Paths of the behavioural RAM models inside fsy_top, for upset injection.

Every store sits behind the RAM wrapper, which keeps either a flop array named
``mem`` (g_flops) or a grid of macro models (g_macros.g_row[r].g_column[c]),
each holding its ``mem`` in ``u_model``. ``flip_bits`` finds the array that
holds a bit of a stored word and inverts it, whatever the tiling.
"""

# Store name -> (path of RAM number {ram} below fsy_top, number of RAMs)
STORES = {
    "road": ("u_road_linker.u_store.u_store.g_ram[{ram}].u_ram", 8),
    "coef": ("u_track_fitter.u_store.u_store.g_ram[{ram}].u_ram", 11),
    "polar": ("u_polar_refine.u_store.u_ram", 1),
    "fifo": ("u_out_fifo.u_store.g_bank[{ram}].u_ram", 2),
    "spy_hits": ("u_spy.u_hit_ram", 1),
    "spy_segments": ("u_spy.u_seg_ram", 1),
    "spy_entries": ("u_spy.u_entry_ram", 1),
}

# Stored word layouts: data bits sit at the bottom of every codeword
ROAD_DATA_BITS = 32
COEF_DATA_BITS = 32
POLAR_DATA_BITS = 32
FIFO_DATA_BITS = 64


def road_row(build, bank, position, slope_bin):
    """Row of a road key: {bank, position, slope bin}."""
    positions, bins = (128, 8) if build == "large" else (64, 4)
    return (bank * positions + position) * bins + slope_bin


def coef_row(bank, class_id):
    """Row of a coefficient class: {bank, class}."""
    return bank * 1024 + class_id


def polar_row(bank, polar_bin, azimuth_bin):
    """Row of a refinement table word: {bank, polar bin, azimuth bin}."""
    return (bank * 32 + polar_bin) * 32 + azimuth_bin


def fifo_location(beat_address):
    """Bank and row of a FIFO beat address (even and odd beats in two banks)."""
    return beat_address & 1, beat_address >> 1


def _resolve(root, path):
    handle = root
    for part in path.split("."):
        if "[" in part:
            name, index = part[:-1].split("[")
            handle = getattr(handle, name)[int(index)]
        else:
            handle = getattr(handle, part)
    return handle


def _children(handle, name):
    items = []
    index = 0
    while True:
        try:
            items.append(getattr(handle, name)[index])
        except (AttributeError, IndexError, KeyError):
            return items
        index += 1


def word_cells(dut, store, ram, row):
    """The RAM model cells that hold one stored word, with the bit offset of each."""
    path, count = STORES[store]
    assert 0 <= ram < count, f"{store} has {count} RAMs"
    wrapper = _resolve(dut, path.format(ram=ram))
    if hasattr(wrapper, "g_flops"):
        return [(wrapper.g_flops.mem[row], 0)]
    grid_rows = _children(wrapper.g_macros, "g_row")
    first = grid_rows[0].g_column[0].g_macro.u_ram.u_model.mem
    depth, width = len(first), len(first[0].value)
    columns = _children(grid_rows[0], "g_column")
    tile = grid_rows[row // depth]
    return [(tile.g_column[column].g_macro.u_ram.u_model.mem[row % depth], column * width)
            for column in range(len(columns))]


def stored_word(dut, store, ram, row):
    """Read one stored word from the RAM models, whatever the tiling."""
    return sum(int(cell.value) << offset for cell, offset in word_cells(dut, store, ram, row))


def flip_bits(dut, store, ram, row, bits):
    """Invert the given bits of one stored word in RAM ``ram`` of ``store``.

    Each model cell is written once, because the simulator applies a deposited
    value at the end of the time step and a second write to the same cell would
    replace the first.
    """
    cells = word_cells(dut, store, ram, row)
    for index, (cell, offset) in enumerate(cells):
        end = cells[index + 1][1] if index + 1 < len(cells) else None
        mask = 0
        for bit in bits:
            if bit >= offset and (end is None or bit < end):
                mask ^= 1 << (bit - offset)
        if mask:
            cell.value = int(cell.value) ^ mask
