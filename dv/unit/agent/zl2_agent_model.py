"""Flit formats, endpoint numbers and the remap view that the agent bench checks against."""

INF = 1 << 62

# Opcodes
OP_RD_SHARED = 0
OP_RD_UNIQUE = 1
OP_UPGRADE = 2
OP_WRITEBACK = 3
OP_REMAP_LOOKUP = 4
OP_SNP_INV = 9
OP_SNP_DOWN = 10
OP_SNP_ACK = 11
OP_COMP_ACK = 12
OP_GRANT = 13
OP_WB_GO = 14
OP_WB_ACK = 15
OP_RETRY = 16
OP_REMAP_FILL = 17
OP_CREDIT = 21
OP_RD_DATA = 23
OP_WB_DATA = 24
OP_SNP_DATA = 25
OP_MAP_UPDATE = 29
OP_MAP_ACK = 30

LANE_REQ = 0
LANE_SNP = 1
LANE_RSP = 2
LANE_DAT = 0
LANE_MIG = 1

CREDIT_REQ = 0
CREDIT_SNP = 1
CREDITS_AGENT_BANK = 2

STATE_S = 1
STATE_E = 2
STATE_M = 3

PAGE_BITS = 32
LINE_ADDR_BITS = 38
CPN_BITS = 33

# Field widths, low field first
CTRL_FIELDS = [("aux", 16), ("cpn", 33), ("addr", 38), ("txn", 8), ("core", 4),
               ("op", 5), ("src", 6), ("dst", 6), ("lane", 2)]
DATA_FIELDS = [("aux", 64), ("beat", 1), ("cpn", 33), ("addr", 38), ("txn", 8),
               ("core", 4), ("op", 5), ("src", 6), ("dst", 6), ("lane", 1)]


def _layout(fields, base):
    layout = {}
    position = base
    for name, width in fields:
        layout[name] = (position, width)
        position += width
    return layout, position


class Config:
    """One build of the agent: bank count, ring width and the cluster it serves."""

    def __init__(self, num_banks, ring_data_w, cluster):
        self.num_banks = num_banks
        self.ring_data_w = ring_data_w
        self.cluster = cluster
        self.num_clusters = num_banks // 2
        self.bank_mask = num_banks - 1
        self.flits_per_line = 512 // ring_data_w
        self.ctrl_layout, self.ctrl_width = _layout(CTRL_FIELDS, 0)
        self.data_layout, top = _layout(DATA_FIELDS, ring_data_w)
        self.data_width = top
        self.core_base = cluster * 2

    # Endpoints

    def cluster_stop(self, cluster):
        if cluster < self.num_clusters // 2:
            return cluster + 1
        return cluster + 2

    def bank_ep(self, bank):
        return (self.cluster_stop(bank >> 1) << 2) | (2 if bank & 1 else 1)

    def agent_ep(self):
        return self.cluster_stop(self.cluster) << 2

    def ep_bank(self, endpoint):
        for bank in range(self.num_banks):
            if self.bank_ep(bank) == endpoint:
                return bank
        raise AssertionError(f"endpoint {endpoint:#x} is no bank")

    def cpn_bank(self, cpn):
        return cpn & self.bank_mask

    # Flits

    def pack_ctrl(self, **fields):
        value = 0
        for name, (position, width) in self.ctrl_layout.items():
            field = fields.get(name, 0)
            assert 0 <= field < (1 << width), f"{name} {field:#x}"
            value |= field << position
        return value

    def unpack_ctrl(self, value):
        return {name: (value >> position) & ((1 << width) - 1)
                for name, (position, width) in self.ctrl_layout.items()}

    def pack_data(self, payload=0, **fields):
        value = payload & ((1 << self.ring_data_w) - 1)
        for name, (position, width) in self.data_layout.items():
            field = fields.get(name, 0)
            assert 0 <= field < (1 << width), f"{name} {field:#x}"
            value |= field << position
        return value

    def unpack_data(self, value):
        fields = {name: (value >> position) & ((1 << width) - 1)
                  for name, (position, width) in self.data_layout.items()}
        fields["payload"] = value & ((1 << self.ring_data_w) - 1)
        return fields


def identity(page):
    return page


class RemapView:
    """What each core's remap cache may hold, page by page, over time.

    A value becomes visible at its start cycle and the value before it stays
    possible until the change is certain, so a request may use either value
    while a fill or a map update is being applied.
    """

    def __init__(self):
        self.history = {}

    def clear(self):
        self.history = {}

    def _entries(self, core, page):
        return self.history.setdefault((core, page), [[identity(page), -INF, INF]])

    def current(self, core, page):
        return self._entries(core, page)[-1][0]

    def present(self, core, page):
        return self.current(core, page) != identity(page)

    def change(self, core, page, value, cycle, certain_cycle):
        entries = self._entries(core, page)
        if entries[-1][0] == value:
            return False
        entries[-1][2] = certain_cycle
        entries.append([value, cycle, INF])
        return True

    def settle(self, core, page, cycle):
        """The latest change of the page is certain from cycle on."""
        entries = self._entries(core, page)
        if len(entries) > 1:
            entries[-2][2] = cycle

    def allowed(self, core, page, first_cycle, last_cycle):
        return {value for value, start, end in self._entries(core, page)
                if start <= last_cycle and end >= first_cycle}

    def cached_pages(self, core):
        return [page for (entry_core, page), entries in self.history.items()
                if entry_core == core and entries[-1][0] != identity(page)]
