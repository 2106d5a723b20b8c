"""RAM rows of the banks, found by walking the simulator's hierarchy, and errors placed in them mid-swap."""

import re

from cocotb.handle import HierarchyArrayObject, HierarchyObject
from cocotb.triggers import RisingEdge

from maint import tag_entry_width
from model import LINES_PER_PAGE
from model.geometry import WAYS

DATA_ROW_BITS = 8 * (64 + 8)

# A tag row holds the 16 entries from bit 0 and the set's tree pseudo-LRU bits above them
PLRU_BITS = WAYS - 1

# Instance names the walk looks for, one tuple of path words per RAM
RAM_KINDS = {
    "data": ("u_data", "u_ram"),
    "tag": ("u_tagdir", "u_array", "u_ram"),
    "forward": ("u_remap", "u_fwd_ram"),
    "inverse": ("u_remap", "u_inv_ram"),
}
INDEX = re.compile(r"^(.*)\[(\d+)\]$")


class PlacementError(AssertionError):
    pass


# The walk takes a few seconds, and the handles stay valid for every test of one simulation
FOUND = {}


def _children(handle):
    try:
        return list(handle)
    except TypeError:
        return []


def _memories(handle, path, out):
    """Every unpacked array called mem below handle, with its path as a list of (name, index) words."""
    for child in _children(handle):
        name = child._name
        match = INDEX.match(name)
        word = (match.group(1), int(match.group(2))) if match else (name, None)
        if isinstance(child, HierarchyArrayObject):
            for element in _children(child):
                element_match = INDEX.match(element._name)
                index = int(element_match.group(2)) if element_match else None
                _memories(element, path + [(word[0], index)], out)
        elif isinstance(child, HierarchyObject):
            _memories(child, path + [word], out)
        elif word[0] == "mem" and len(_children(child)) > 0:
            out.append((path, child))


def _text(path):
    return ".".join(name if index is None else f"{name}[{index}]" for name, index in path)


class BankRams:
    """Data, tag and forward-table rows of every bank of the model.

    The walk starts at the top and keeps each RAM named mem whose path holds the words of one kind
    in order. The first indexed word of the path is the bank. Every bank must have exactly the rows
    the geometry asks for, so a renamed or reshaped instance stops the test.
    """

    def __init__(self, bench):
        self.bench = bench
        geometry = bench.geometry
        self.geometry = geometry
        self.tag_w, self.entry_w = tag_entry_width(geometry)
        key = id(bench.dut)
        if key not in FOUND:
            FOUND[key] = []
            _memories(bench.dut, [], FOUND[key])
        found = FOUND[key]
        if not found:
            raise PlacementError("no RAM array called mem anywhere below the top: the hierarchy walk found nothing")
        self.rams = {kind: {} for kind in RAM_KINDS}
        for path, handle in found:
            names = [name for name, _ in path]
            for kind, words in RAM_KINDS.items():
                if self._holds(names, words):
                    indexed = [(name, index) for name, index in path if index is not None]
                    if not indexed:
                        raise PlacementError(f"{kind} RAM {_text(path)} sits in no bank array")
                    bank = indexed[0][1]
                    sub = indexed[1][1] if len(indexed) > 1 else 0
                    self.rams[kind].setdefault(bank, {})[sub] = (path, handle)
        self._check(found)

    @staticmethod
    def _holds(names, words):
        position = 0
        for name in names:
            if position < len(words) and name == words[position]:
                position += 1
        return position == len(words)

    def _check(self, found):
        geometry = self.geometry
        shapes = {
            "data": (4, geometry.sets // 4 * WAYS, DATA_ROW_BITS),
            "tag": (4, geometry.sets // 4, WAYS * self.entry_w + PLRU_BITS),
            "forward": (1, geometry.remap_entries // 8, None),
            "inverse": (1, geometry.remap_entries // 8, None),
        }
        listing = "\n".join(f"  {_text(path)}: {len(handle)} rows" for path, handle in found)
        for kind, (subs, rows, width) in shapes.items():
            banks = self.rams[kind]
            if sorted(banks) != list(range(geometry.num_banks)):
                raise PlacementError(f"{kind} RAMs found for banks {sorted(banks)}, expected "
                                     f"0 to {geometry.num_banks - 1}; RAMs seen:\n{listing}")
            for bank, parts in banks.items():
                if sorted(parts) != list(range(subs)):
                    raise PlacementError(f"bank {bank} {kind} RAMs {sorted(parts)}, expected {subs}; "
                                         f"RAMs seen:\n{listing}")
                for sub, (path, handle) in parts.items():
                    if len(handle) != rows:
                        raise PlacementError(f"{_text(path)} has {len(handle)} rows, expected {rows}")
                    row_bits = len(handle[0])
                    if width is not None and row_bits != width:
                        raise PlacementError(f"{_text(path)} rows are {row_bits} bits, expected {width}")

    def path(self, kind, bank, sub=0):
        return _text(self.rams[kind][bank][sub][0])

    # Tag rows

    def _tag_row(self, bank, set_index):
        return self.rams["tag"][bank][set_index & 3][1][set_index >> 2]

    def frame_tag(self, frame):
        geometry = self.geometry
        return frame >> (geometry.bank_bits + geometry.page_set_bits)

    def way_of(self, bank, set_index, frame):
        """The way whose valid entry carries the frame's tag, or None."""
        word = self._tag_row(bank, set_index).value.to_unsigned()
        tag = self.frame_tag(frame)
        mask = (1 << self.entry_w) - 1
        for way in range(WAYS):
            entry = (word >> (way * self.entry_w)) & mask
            if entry & 1 and (entry >> 1) & ((1 << self.tag_w) - 1) == tag:
                return way
        return None

    def invalid_ways(self, bank, set_index):
        word = self._tag_row(bank, set_index).value.to_unsigned()
        mask = (1 << self.entry_w) - 1
        return [way for way in range(WAYS) if not (word >> (way * self.entry_w)) & mask & 1]

    def flip_entry_bit(self, bank, set_index, frame, bit):
        """Flip one bit of the frame's tag entry in the set: bits from 1 are the tag, from 1 + tag width the
        sharers."""
        way = self.way_of(bank, set_index, frame)
        if way is None:
            raise PlacementError(f"no valid tag entry of frame {frame:#x} in set {set_index:#x} of bank {bank}")
        row = self._tag_row(bank, set_index)
        row.value = row.value.to_unsigned() ^ (1 << (way * self.entry_w + bit))
        return way

    def tag_bit(self):
        return 3

    def sharer_bit(self, core):
        return 1 + self.tag_w + core

    # Data rows

    def data_row(self, bank, set_index, way):
        return self.rams["data"][bank][set_index & 3][1][(set_index >> 2) * WAYS + way].value.to_unsigned()

    def flip_data(self, bank, set_index, frame, bits):
        way = self.way_of(bank, set_index, frame)
        if way is None:
            raise PlacementError(f"no valid tag entry of frame {frame:#x} in set {set_index:#x} of bank {bank}, "
                                 f"so the data row of its line is unknown")
        row = self.rams["data"][bank][set_index & 3][1][(set_index >> 2) * WAYS + way]
        value = row.value.to_unsigned()
        for bit in bits:
            value ^= 1 << bit
        row.value = value
        return way

    # Forward table rows

    def flip_forward_row(self, bank, page, bit=1):
        """Flip one bit of every entry of the forward row that holds the page at its home bank."""
        ram = self.rams["forward"][bank][0][1]
        row = ram[(page >> self.geometry.bank_bits) & (len(ram) - 1)]
        entry_w = len(row) // 8
        value = row.value.to_unsigned()
        for entry in range(8):
            value ^= 1 << (entry * entry_w + bit)
        row.value = value


    # Inverse table rows

    def inverse_rows(self, bank):
        ram = self.rams["inverse"][bank][0][1]
        return [ram[index].value.to_unsigned() for index in range(len(ram))]

    def changed_inverse_rows(self, bank, before):
        """Rows of the bank's inverse table that differ from an earlier copy."""
        return [index for index, value in enumerate(self.inverse_rows(bank)) if value != before[index]]

    def flip_inverse_rows(self, bank, rows, bit=1):
        """Flip one bit of every entry of the given rows. We find a frame's row by the write that gave
        it its entry, so the row's index function is not needed here."""
        ram = self.rams["inverse"][bank][0][1]
        for index in rows:
            row = ram[index]
            entry_w = len(row) // 8
            value = row.value.to_unsigned()
            for entry in range(8):
                value ^= 1 << (entry * entry_w + bit)
            row.value = value


def frame_set(geometry, frame, line):
    page_set = (frame >> geometry.bank_bits) & (geometry.page_sets - 1)
    return page_set * LINES_PER_PAGE + line


async def wait_stream(bench, rams, bank, markers, limit=6000):
    """Wait until the marker line of one of the frames leaves its way, and give that frame. markers maps
    frame to line in page. An extraction empties the way. An exchange writes the partner line into the
    same way under the same frame tag, so the way's data row changing counts as leaving too."""
    geometry = bench.geometry
    places = {frame: frame_set(geometry, frame, line) for frame, line in markers.items()}
    held = {}
    for frame, set_index in places.items():
        way = rams.way_of(bank, set_index, frame)
        if way is None:
            raise PlacementError(f"marker line {markers[frame]} of frame {frame:#x} is not in bank {bank} "
                                 f"before the swap")
        held[frame] = (way, rams.data_row(bank, set_index, way))
    start = bench.cycle
    while True:
        await RisingEdge(bench.dut.clk)
        for frame, set_index in places.items():
            way, row = held[frame]
            if rams.way_of(bank, set_index, frame) != way or rams.data_row(bank, set_index, way) != row:
                return frame
        if bench.cycle - start > limit:
            raise PlacementError(f"no marker line left bank {bank} within {limit} cycles: no stream seen "
                                 f"from frames {[hex(frame) for frame in markers]}")
