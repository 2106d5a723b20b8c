"""Ring flit fields, opcodes and endpoint numbers, as rtl/include/zl2_defs.vh gives them."""

LANE_REQ, LANE_SNP, LANE_RSP = 0, 1, 2
LANE_DAT, LANE_MIG = 0, 1

OP_RD_SHARED = 0
OP_RD_UNIQUE = 1
OP_UPGRADE = 2
OP_WRITEBACK = 3
OP_REMAP_LOOKUP = 4
OP_MISS = 5
OP_MERGE = 6
OP_MEM_RD = 7
OP_MAINT = 8
OP_SNP_INV = 9
OP_SNP_DOWN = 10
OP_SNP_ACK = 11
OP_COMP_ACK = 12
OP_GRANT = 13
OP_WB_GO = 14
OP_WB_ACK = 15
OP_RETRY = 16
OP_REMAP_FILL = 17
OP_FILL_ACK = 18
OP_FILL_NACK = 19
OP_WR_ACK = 20
OP_CREDIT = 21
OP_MAINT_DONE = 22
OP_RD_DATA = 23
OP_WB_DATA = 24
OP_SNP_DATA = 25
OP_MEM_DATA = 26
OP_FILL = 27
OP_MEM_WR = 28

CREDIT_REQ, CREDIT_SNP, CREDIT_FILL, CREDIT_WRITEBACK, CREDIT_MEM_RD = range(5)

AUX_ERR_BIT = 2
FILL_ERR_BIT = 2
FILL_MSHR_LSB = 4
FILL_MERGE_COUNT_LSB = 8
FILL_MERGE_LSB = 12
FILL_MERGE_ENTRY_W = 10

LINE_ADDR_W = 38
CPN_W = 33
TXN_W = 8
CORE_W = 4
OP_W = 5
EP_W = 6
CTRL_AUX_W = 16
DATA_AUX_W = 64

CTRL_FIELDS = [("aux", CTRL_AUX_W), ("cpn", CPN_W), ("addr", LINE_ADDR_W), ("txn", TXN_W),
               ("core", CORE_W), ("op", OP_W), ("src", EP_W), ("dst", EP_W), ("lane", 2)]
DATA_HEADER_FIELDS = [("aux", DATA_AUX_W), ("beat", 1), ("cpn", CPN_W), ("addr", LINE_ADDR_W),
                      ("txn", TXN_W), ("core", CORE_W), ("op", OP_W), ("src", EP_W), ("dst", EP_W),
                      ("lane", 1)]
CF_W = sum(width for _, width in CTRL_FIELDS)


def _pack(fields, values, base=0):
    word = 0
    shift = base
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), f"{name} {value:#x} does not fit {width} bits"
        word |= value << shift
        shift += width
    return word


def _unpack(fields, word, base=0):
    values = {}
    shift = base
    for name, width in fields:
        values[name] = (word >> shift) & ((1 << width) - 1)
        shift += width
    return values


class Flits:
    """Packs and unpacks control and data flits of one build."""

    def __init__(self, num_banks, ring_data_w):
        self.num_banks = num_banks
        self.num_clusters = num_banks // 2
        self.ring_data_w = ring_data_w
        self.beats = 512 // ring_data_w
        self.cf_w = CF_W
        self.df_w = sum(width for _, width in DATA_HEADER_FIELDS) + ring_data_w
        self.half_stop = self.num_clusters // 2 + 1

    # Endpoints

    def cluster_stop(self, cluster):
        return cluster + 1 if cluster < self.num_clusters // 2 else cluster + 2

    def agent_ep(self, cluster):
        return self.cluster_stop(cluster) << 2

    def bank_ep(self, bank):
        return (self.cluster_stop(bank // 2) << 2) | (2 if bank & 1 else 1)

    def bridge_ep(self, bridge):
        return (self.half_stop if bridge else 0) << 2

    def endpoint(self, ep):
        """('agent', cluster), ('bank', bank) or ('bridge', bridge)."""
        stop, port = ep >> 2, ep & 3
        if stop == 0:
            return ("bridge", 0)
        if stop == self.half_stop:
            return ("bridge", 1)
        cluster = stop - 1 if stop < self.half_stop else stop - 2
        if port == 0:
            return ("agent", cluster)
        return ("bank", 2 * cluster + (1 if port == 2 else 0))

    # Flits

    def ctrl(self, **values):
        return _pack(CTRL_FIELDS, values)

    def ctrl_fields(self, word):
        return _unpack(CTRL_FIELDS, word)

    def data(self, payload=0, **values):
        assert 0 <= payload < (1 << self.ring_data_w)
        return payload | _pack(DATA_HEADER_FIELDS, values, self.ring_data_w)

    def data_fields(self, word):
        values = _unpack(DATA_HEADER_FIELDS, word, self.ring_data_w)
        values["payload"] = word & ((1 << self.ring_data_w) - 1)
        return values

    def line_flits(self, line_bytes, **values):
        """The flits of one 64-byte line, beat 0 first."""
        line = int.from_bytes(line_bytes, "little")
        mask = (1 << self.ring_data_w) - 1
        return [self.data(payload=(line >> (beat * self.ring_data_w)) & mask, beat=beat, **values)
                for beat in range(self.beats)]


class LineAssembler:
    """Collects the beats of lines keyed by any tuple."""

    def __init__(self, flits):
        self.flits = flits
        self.partial = {}

    def add(self, key, fields):
        beats = self.partial.setdefault(key, {})
        if fields["beat"] in beats:
            raise AssertionError(f"beat {fields['beat']} of {key} arrived twice")
        beats[fields["beat"]] = fields["payload"]
        if len(beats) < self.flits.beats:
            return None
        del self.partial[key]
        line = 0
        for beat, payload in beats.items():
            line |= payload << (beat * self.flits.ring_data_w)
        return line.to_bytes(64, "little")
