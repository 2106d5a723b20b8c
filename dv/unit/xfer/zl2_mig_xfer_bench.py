"""Bank models and swap driver around two line movers (zl2_mig_xfer_tb)."""

import os
import random
from collections import Counter

from cocotb.triggers import FallingEdge, RisingEdge, Timer

PARAMS = {name: int(os.environ.get(f"ZL2_{name}", default)) for name, default in (
    ("NUM_BANKS", 4), ("BANK_BYTES", 65536), ("RING_DATA_W", 256), ("BANK_A", 0), ("BANK_B", 3))}

NUM_BANKS = PARAMS["NUM_BANKS"]
RING_DATA_W = PARAMS["RING_DATA_W"]
BANK_W = max(1, (NUM_BANKS - 1).bit_length())
WAYS = 16
LINES = 64
SETS = PARAMS["BANK_BYTES"] // (WAYS * 64)
SET_W = (SETS - 1).bit_length()
PAGE_SET_W = SET_W - 6
CPN_W = 33
PAGE_W = 32
TAG_W = CPN_W - BANK_W - PAGE_SET_W
NUM_CORES = NUM_BANKS
SWAP_WINDOW = 32
PARK_ENTRIES = 16
WATCHDOG = 20000

XF_SCAN, XF_RESERVE, XF_LOCK, XF_STREAM, XF_UNLOCK, XF_ABORT = range(6)
PH_RESERVE = 2
(EOP_SCAN, EOP_RESERVE, EOP_EXTRACT, EOP_INSTALL, EOP_EVICT, EOP_QUARANTINE, EOP_TRK_RESERVE,
 EOP_TRK_RELEASE, EOP_REPLAY, EOP_EXCHANGE) = range(10)
RETRYABLE = {EOP_RESERVE, EOP_EXTRACT, EOP_INSTALL, EOP_EVICT, EOP_TRK_RESERVE, EOP_REPLAY,
             EOP_EXCHANGE}


class Fields:
    """Packs and unpacks flits, lowest field first."""

    def __init__(self, widths):
        self.layout = []
        lsb = 0
        for name, width in widths:
            self.layout.append((name, lsb, width))
            lsb += width
        self.width = lsb

    def pack(self, **values):
        word = 0
        for name, lsb, width in self.layout:
            value = values.get(name, 0)
            assert value < (1 << width), f"{name} {value:#x} too wide"
            word |= value << lsb
        return word

    def unpack(self, word):
        return {name: (word >> lsb) & ((1 << width) - 1) for name, lsb, width in self.layout}


CTRL = Fields([("aux", 16), ("cpn", 33), ("addr", 38), ("txn", 8), ("core", 4), ("op", 5),
               ("src", 6), ("dst", 6), ("lane", 2)])


def bank_ep(bank):
    clusters = NUM_BANKS // 2
    cluster = bank >> 1
    stop = cluster + 1 if cluster < clusters // 2 else cluster + 2
    return (stop << 2) | (2 if bank & 1 else 1)


def agent_ep(cluster):
    clusters = NUM_BANKS // 2
    stop = cluster + 1 if cluster < clusters // 2 else cluster + 2
    return stop << 2


def frame_set(cpn, index):
    return ((cpn >> BANK_W) << 6 | index) & (SETS - 1)


def frame_tag(cpn):
    return cpn >> (BANK_W + PAGE_SET_W)


def make_cpn(rng, bank, page_set=None):
    if page_set is None:
        page_set = rng.randrange(1 << PAGE_SET_W) if PAGE_SET_W else 0
    tag = rng.randrange(1, 1 << TAG_W)
    return (tag << (BANK_W + PAGE_SET_W)) | (page_set << BANK_W) | bank


class BankModel:
    """Stand-in for a bank's tag pipeline: sets, pending-miss records, the
    eviction buffer and the tracker reservations, serving engine operations
    with random latency, retries and backpressure."""

    def __init__(self, dut, prefix, bank, rng, retry_rate):
        self.dut = dut
        self.prefix = prefix
        self.bank = bank
        self.rng = rng
        self.retry_rate = retry_rate
        self.clear()

    def clear(self):
        self.sets = {s: [None] * WAYS for s in range(SETS)}
        self.records = {}
        self.quarantined = set()
        self.reserved = {}
        self.reserved_before = {}
        # Ways taken by EOP_RESERVE, empty at the lock, until the swap ends or
        # an extraction of the line gives the line its vacated way instead
        self.marked = {}
        self.tracker_reserved = 0
        # Cycles for which the record store still holds an earlier swap's
        # records, and what the mover did meanwhile
        self.store_hold = 0
        self.locked_while_held = 0
        self.store_waits = 0
        self.evicted = []
        self.replays = []
        self.pending = []
        self.pending2 = []
        self.answers2 = 0
        self.both_answers = 0
        self.both_issues = 0
        self.busy_cycles = 0
        self.busy_lines = {}
        self.busy_history = []
        self.lock_cycles = 0
        self.drained_seen = 0
        self.busy_retries = 0
        self.lock_seen = 0
        self.quiet = 0
        self.ops = 0
        self.kinds = Counter()
        self.served = Counter()
        self.retries = 0
        self.hold_busy = False

    def sig(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    # Contents
    def lines_of(self, cpn):
        tag = frame_tag(cpn)
        found = {}
        for index in range(LINES):
            s = frame_set(cpn, index)
            for way, line in enumerate(self.sets[s]):
                if line is not None and line["tag"] == tag:
                    assert index not in found, f"{self.prefix}: line {index} twice in frame"
                    found[index] = dict(line, way=way)
        return found

    def records_of(self, cpn):
        tag = frame_tag(cpn)
        return {index: self.records[(frame_set(cpn, index), tag)] for index in range(LINES)
                if (frame_set(cpn, index), tag) in self.records}

    def free_way(self, s, avoid_tags):
        ways = self.sets[s]
        for way in range(WAYS):
            if ways[way] is None and (s, way) not in self.reserved:
                return way, None
        victims = [way for way in range(WAYS) if (s, way) not in self.reserved
                   and not ways[way]["poison"] and ways[way]["tag"] not in avoid_tags]
        if not victims:
            return None, None
        way = self.rng.choice(victims)
        return way, ways[way]

    # Engine operations, taken in the cycle of the handshake
    def take(self, op, avoid_tags):
        kind = op["kind"]
        rsp = dict(kind=kind, id=op["id"], retry=0, ok=1, present=0, way=0, sharers=0, owner=0,
                   dirty=0, poison=0, uncorrectable=0, quarantined=0, record_valid=0,
                   record_kind=0, record_core=0, record_txn=0, line=0, flit=op["flit"])
        self.ops += 1
        self.kinds[kind] += 1
        if kind in RETRYABLE and self.rng.random() < self.retry_rate:
            rsp["retry"] = 1
            self.retries += 1
            return rsp
        # A line that a transaction still holds in the tracker is not
        # extracted, as the pipeline's stage C lookup answers
        if kind in (EOP_EXTRACT, EOP_EXCHANGE) and self.busy_lines.get((op["set"], op["tag"])):
            rsp["retry"] = 1
            self.busy_retries += 1
            return rsp
        self.served[kind] += 1
        s, tag = op["set"], op["tag"]
        if kind == EOP_SCAN:
            rsp["present"] = int(any(l is not None and l["tag"] == tag for l in self.sets[s]))
            rsp["record_valid"] = int((s, tag) in self.records)
            rsp["quarantined"] = int(s in self.quarantined)
        elif kind == EOP_RESERVE:
            if s in self.quarantined:
                rsp["ok"] = 0
                rsp["quarantined"] = 1
            else:
                way, victim = self.free_way(s, avoid_tags)
                if way is None:
                    rsp["ok"] = 0
                else:
                    if victim is not None:
                        self.evicted.append(dict(victim, why="victim"))
                        self.sets[s][way] = None
                    self.reserved[(s, way)] = tag
                    self.marked[(s, tag)] = way
                    rsp["way"] = way
        elif kind == EOP_EXTRACT:
            rsp["ok"] = 0
            if s in self.quarantined:
                rsp["quarantined"] = 1
            else:
                for way, line in enumerate(self.sets[s]):
                    if line is not None and line["tag"] == tag:
                        self.sets[s][way] = None
                        self.reserved[(s, way)] = tag
                        self.marked.pop((s, tag), None)
                        rsp.update(ok=1, way=way)
                        if line.get("bad") and not line["dirty"]:
                            # clean line with a data error: evicted here with back-invalidation
                            self.evicted.append(dict(line, why="clean error"))
                            rsp["uncorrectable"] = 1
                            break
                        rsp.update(present=1, way=way, sharers=line["sharers"],
                                   owner=line["owner"], dirty=line["dirty"],
                                   poison=line["poison"], line=line["data"],
                                   uncorrectable=int(bool(line.get("bad"))))
                        break
            # a pending-miss record leaves with its frame even from a quarantined set
            record = self.records.pop((s, tag), None)
            if record is not None:
                rsp.update(record_valid=1, record_kind=record["kind"],
                           record_core=record["core"], record_txn=record["txn"])
        elif kind == EOP_INSTALL:
            if op["line_valid"]:
                way = op["way"]
                assert self.sets[s][way] is None, \
                    f"{self.prefix}: install into occupied set {s:#x} way {way}"
                assert (s, way) in self.reserved, f"{self.prefix}: install into unreserved way"
                assert s not in self.quarantined, f"{self.prefix}: install into quarantined set"
                self.sets[s][way] = dict(tag=tag, addr=op["addr"], sharers=op["sharers"],
                                         owner=op["owner"], dirty=op["dirty"],
                                         poison=op["poison"], data=op["line"])
                self.reserved.pop((s, way), None)
            else:
                assert op["record_valid"], f"{self.prefix}: install of nothing"
                assert self.tracker_reserved > 0, f"{self.prefix}: record without a tracker entry"
                assert (s, tag) not in self.records
                self.tracker_reserved -= 1
                self.records[(s, tag)] = dict(kind=op["record_kind"], core=op["record_core"],
                                              txn=op["record_txn"], addr=op["addr"])
        elif kind == EOP_EVICT:
            self.evicted.append(dict(tag=tag, addr=op["addr"], sharers=op["sharers"],
                                     owner=op["owner"], dirty=op["dirty"], poison=op["poison"],
                                     data=op["line"], why="no place"))
            if op["record_valid"]:
                self.install_record(s, tag, op, op["addr"])
        elif kind == EOP_EXCHANGE:
            self.exchange(op, rsp)
        elif kind == EOP_QUARANTINE:
            self.quarantined.add(s)
            if op["record_valid"]:
                assert self.tracker_reserved > 0, f"{self.prefix}: record without a tracker entry"
                assert (s, tag) not in self.records
                self.tracker_reserved -= 1
                self.records[(s, tag)] = dict(kind=op["record_kind"], core=op["record_core"],
                                              txn=op["record_txn"], addr=op["addr"])
        elif kind == EOP_TRK_RESERVE:
            self.tracker_reserved += 1
        elif kind == EOP_TRK_RELEASE:
            assert self.tracker_reserved > 0, f"{self.prefix}: release of no reservation"
            self.tracker_reserved -= 1
        elif kind == EOP_REPLAY:
            self.replays.append(op["flit"])
        else:
            raise AssertionError(f"{self.prefix}: unknown engine operation {kind}")
        return rsp

    def install_record(self, s, tag, op, addr):
        assert self.tracker_reserved > 0, f"{self.prefix}: record without a tracker entry"
        assert (s, tag) not in self.records, f"{self.prefix}: second record in set {s:#x}"
        self.tracker_reserved -= 1
        self.records[(s, tag)] = dict(kind=op["record_kind"], core=op["record_core"],
                                      txn=op["record_txn"], addr=addr)

    def exchange(self, op, rsp):
        """EOP_EXCHANGE as the specification defines it: the frame's line of the
        set is extracted as by EOP_EXTRACT, and the carried line goes into the
        way it vacated, or into the given way when the frame had no line."""
        s, tag = op["set"], op["tag"]
        self.reserved_before = dict(self.reserved)
        carried = dict(tag=tag, addr=op["install_addr"], sharers=op["sharers"],
                       owner=op["owner"], dirty=op["dirty"], poison=op["poison"],
                       data=op["line"])
        record = self.records.pop((s, tag), None)
        if record is not None:
            rsp.update(record_valid=1, record_kind=record["kind"], record_core=record["core"],
                       record_txn=record["txn"])
        # the mover drops its reservation for the line once the exchange is done
        if self.reserved.get((s, op["way"])) == tag:
            del self.reserved[(s, op["way"])]
        if s in self.quarantined:
            # the old line stays and the carried one is evicted
            rsp.update(ok=1, quarantined=1)
            if op["line_valid"]:
                self.evicted.append(dict(carried, why="no place"))
        else:
            vacated = None
            for way, line in enumerate(self.sets[s]):
                if line is not None and line["tag"] == tag:
                    self.sets[s][way] = None
                    vacated = way
                    if line.get("bad") and not line["dirty"]:
                        self.evicted.append(dict(line, why="clean error"))
                        rsp["uncorrectable"] = 1
                    else:
                        rsp.update(present=1, sharers=line["sharers"], owner=line["owner"],
                                   dirty=line["dirty"], poison=line["poison"], line=line["data"],
                                   uncorrectable=int(bool(line.get("bad"))))
                    break
            way = op["way"] if vacated is None else vacated
            rsp.update(ok=1, way=way)
            if op["line_valid"]:
                if vacated is None:
                    assert self.reserved_before.get((s, way)) == tag, \
                        f"{self.prefix}: exchange into way {way} of set {s:#x}, not reserved for the line"
                if self.sets[s][way] is None:
                    self.sets[s][way] = carried
                else:
                    self.evicted.append(dict(carried, why="no place"))
        if op["record_valid"]:
            if record is not None:
                # the carried record takes the entry of the one just closed
                self.tracker_reserved += 1
            self.install_record(s, tag, op, op["install_addr"])

    def sample_op(self):
        names = ("kind", "id", "set", "tag", "way", "addr", "install_addr", "cpn", "sharers",
                 "owner", "dirty",
                 "poison", "record_valid", "record_kind", "record_core", "record_txn",
                 "line_valid", "line", "flit")
        return {name: int(self.sig(f"eop_{name}").value) for name in names}

    def sample_op2(self):
        """An operation of the second port, which carries installs only."""
        names = ("id", "set", "way", "addr", "cpn", "sharers", "owner", "dirty", "poison",
                 "record_valid", "record_kind", "record_core", "record_txn", "line_valid", "line")
        op = {name: int(self.sig(f"eop2_{name}").value) for name in names}
        op.update(kind=EOP_INSTALL, tag=frame_tag(op["cpn"]), install_addr=op["addr"], flit=0)
        return op

    def drive(self, cycle, eop_ready_rate, eop2_ready_rate=None):
        self.sig("eop_ready").value = int(self.rng.random() < eop_ready_rate)
        rate2 = eop_ready_rate if eop2_ready_rate is None else eop2_ready_rate
        self.sig("eop2_ready").value = int(self.rng.random() < rate2)
        due2 = [p for p in self.pending2 if p[0] <= cycle]
        if due2:
            due2.sort(key=lambda p: (p[0], p[1]))
            rsp = due2[0][2]
            self.pending2.remove(due2[0])
            self.sig("eop2_rsp_valid").value = 1
            self.quiet = 0
            self.answers2 += 1
            for name in ("kind", "id", "retry", "ok", "way", "quarantined"):
                self.sig(f"eop2_rsp_{name}").value = rsp[name]
        else:
            self.sig("eop2_rsp_valid").value = 0
        due = [p for p in self.pending if p[0] <= cycle]
        if due:
            due.sort(key=lambda p: (p[0], p[1]))
            rsp = due[0][2]
            self.pending.remove(due[0])
            self.sig("eop_rsp_valid").value = 1
            self.both_answers += int(bool(due2))
            self.quiet = 0
            for name, value in rsp.items():
                self.sig(f"eop_rsp_{name}").value = value
        else:
            self.quiet += 1
            self.sig("eop_rsp_valid").value = 0
            self.sig("eop_rsp_line").value = self.rng.getrandbits(512)
        locked = int(self.sig("lock_valid").value)
        frames = int(self.sig("lock_frame").value)
        if locked and not self.lock_seen:
            # an eviction-buffer entry of the frame (busy_cycles), and a few
            # lines whose transactions are still in flight. Line 0 is always
            # one of them and outlasts the benches' wait before XF_STREAM, so
            # the stream meets it.
            self.busy_cycles = self.rng.randrange(0, 24)
            self.busy_lines = {}
            self.busy_retries = 0
            self.lock_cycles = 0
            for f in range(2):
                if locked >> f & 1:
                    cpn = frames >> (f * CPN_W) & ((1 << CPN_W) - 1)
                    for index in [0] + self.rng.sample(range(1, LINES), self.rng.randrange(0, 3)):
                        key = (frame_set(cpn, index), frame_tag(cpn))
                        self.busy_lines[key] = self.rng.randrange(100, 200) if index == 0 \
                            else self.rng.randrange(10, 200)
        if not locked:
            self.busy_lines = {}
            self.busy_history = []
        self.lock_seen = locked
        # hold_busy keeps an eviction of the swap waiting for its write ack
        # The mover may report the drain only after its settle and two
        # cycles of a clear lock report
        drained = int(self.sig("xf_drained").value)
        if drained and not self.drained_seen:
            assert locked and self.lock_cycles > 8 and self.busy_history == [0, 0], \
                f"{self.prefix}: drained after {self.lock_cycles} locked cycles, lock report {self.busy_history}"
        self.drained_seen = drained
        busy = locked if self.busy_cycles or self.hold_busy or any(self.busy_lines.values()) else 0
        self.sig("lock_busy").value = busy
        self.busy_history = (self.busy_history + [busy])[-2:]
        if self.busy_cycles:
            self.busy_cycles -= 1
        for key, left in self.busy_lines.items():
            if left:
                self.busy_lines[key] = left - 1
        if locked:
            self.lock_cycles += 1

        # Open records of each locked frame, as the tracker counts them
        frames = int(self.sig("lock_frame").value)
        counts = 0
        for f in range(2):
            if locked >> f & 1:
                cpn = frames >> (f * CPN_W) & ((1 << CPN_W) - 1)
                counts |= len(self.records_of(cpn)) << (f * 5)
        self.sig("lock_records").value = counts
        # The model's records leave the store with their reservations
        if self.store_hold:
            self.store_hold -= 1
            self.locked_while_held += int(locked != 0)
            unit = getattr(self.dut, f"u_{self.prefix}")
            self.store_waits += int(int(unit.phase_reg.value) == PH_RESERVE
                                    and not int(unit.seq_running.value) and int(unit.ops_idle.value))
        self.sig("store_empty").value = int(self.tracker_reserved == 0 and self.store_hold == 0)

    def after_edge(self, cycle, sampled, avoid_tags):
        first = sampled["eop_valid"] and sampled["eop_ready"]
        second = sampled["eop2_valid"] and sampled["eop2_ready"]
        self.both_issues += int(first and second)
        if first:
            rsp = self.take(sampled["op"], avoid_tags)
            self.pending.append((cycle + self.rng.randrange(2, 8), self.ops, rsp))
        if second:
            rsp = self.take(sampled["op2"], avoid_tags)
            self.pending2.append((cycle + self.rng.randrange(2, 8), self.ops, rsp))


class SwapBench:
    """Drives the swap commands that zl2_mig would send and checks the result
    against the contents that the two frames held before the swap."""

    def __init__(self, dut, seed, retry_rate=0.1, link_rate=0.8, eop_ready_rate=0.8,
                 eop2_ready_rate=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.retry_rate = retry_rate
        self.link_rate = link_rate
        self.eop_ready_rate = eop_ready_rate
        self.eop2_ready_rate = eop2_ready_rate
        self.banks = {"a": BankModel(dut, "a", PARAMS["BANK_A"], self.rng, retry_rate),
                      "b": BankModel(dut, "b", PARAMS["BANK_B"], self.rng, retry_rate)}
        self.cycle = 0
        self.commands = {"a": None, "b": None}
        self.done = {"a": [], "b": []}
        self.parks = {"a": [], "b": []}
        self.park_queue = {"a": [], "b": []}
        self.avoid_tags = set()
        self.line_serial = 0
        self.rsv_focus = {"a": [], "b": []}
        self.rsv_checks = {"a": 0, "b": 0}
        self.probe_checks = {"a": [0, 0], "b": [0, 0]}
        self.active_op = {"a": None, "b": None}
        self.samplers = []

    # Setup
    def idle_inputs(self):
        dut = self.dut
        for side in "ab":
            for name in ("xf_cmd_valid", "xf_cmd_op", "xf_cmd_frame", "xf_cmd_partner_frame",
                         "xf_cmd_partner_ep", "xf_cmd_page_out", "xf_cmd_page_in",
                         "xf_cmd_vector", "xf_cmd_count", "xf_cmd_empty", "link_ready", "eop_ready",
                         "eop_rsp_valid", "lock_busy", "lock_records", "park_valid",
                         "park_flit", "rsv_set", "probe_set", "probe_way", "eop2_ready",
                         "eop2_rsp_valid"):
                getattr(dut, f"{side}_{name}").value = 0
            getattr(dut, f"{side}_store_empty").value = 1
            for name in ("kind", "id", "retry", "ok", "present", "way", "sharers", "owner",
                         "dirty", "poison", "uncorrectable", "quarantined", "record_valid",
                         "record_kind", "record_core", "record_txn", "line", "flit"):
                getattr(dut, f"{side}_eop_rsp_{name}").value = 0
            for name in ("kind", "id", "retry", "ok", "way", "quarantined"):
                getattr(dut, f"{side}_eop2_rsp_{name}").value = 0

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_n.value = 0
        self.idle_inputs()
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await Timer(1, unit="ns")
            for side in "ab":
                for name in ("xf_cmd_ready", "eop_valid", "eop2_valid", "link_valid", "park_ready",
                             "xf_done_valid"):
                    assert int(getattr(dut, f"{side}_{name}").value) == 0, \
                        f"{side}_{name} high in reset"
                assert int(getattr(dut, f"{side}_lock_valid").value) == 0
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for bank in self.banks.values():
            bank.clear()
        self.commands = {"a": None, "b": None}
        self.done = {"a": [], "b": []}
        self.parks = {"a": [], "b": []}
        self.park_queue = {"a": [], "b": []}

    def new_line(self, page, index, tag, bad=False, dirty=None):
        rng = self.rng
        sharers = rng.getrandbits(NUM_CORES) if rng.random() < 0.7 else 0
        owner = int(bin(sharers).count("1") == 1 and rng.random() < 0.5)
        if dirty is None:
            dirty = int(rng.random() < 0.4)
        self.line_serial += 1
        return dict(tag=tag, addr=(page << 6) | index, sharers=sharers, owner=owner,
                    dirty=dirty, poison=int(rng.random() < 0.05), data=rng.getrandbits(512),
                    bad=bad)

    def fill_frame(self, bank, cpn, page, density, record_rate, filler_rate):
        rng = self.rng
        tag = frame_tag(cpn)
        for index in range(LINES):
            s = frame_set(cpn, index)
            free = [w for w in range(WAYS) if bank.sets[s][w] is None]
            if free and rng.random() < density:
                bank.sets[s][rng.choice(free)] = self.new_line(page, index, tag)
            elif rng.random() < record_rate and len(bank.records) < 6:
                bank.records[(s, tag)] = dict(kind=rng.randrange(3), core=rng.randrange(NUM_CORES),
                                              txn=rng.randrange(16), addr=(page << 6) | index)
            # lines of other frames in the same set
            for way in range(WAYS):
                if bank.sets[s][way] is None and rng.random() < filler_rate:
                    other = rng.randrange(1, 1 << TAG_W)
                    while other in self.avoid_tags:
                        other = rng.randrange(1, 1 << TAG_W)
                    bank.sets[s][way] = self.new_line(rng.getrandbits(PAGE_W), index, other)

    # Cycle loop
    def drive(self):
        dut = self.dut
        rng = self.rng
        for side, bank in self.banks.items():
            bank.drive(self.cycle, self.eop_ready_rate, self.eop2_ready_rate)
            command = self.commands[side]
            getattr(dut, f"{side}_xf_cmd_valid").value = int(command is not None)
            if command is not None:
                for name, value in command.items():
                    getattr(dut, f"{side}_xf_cmd_{name}").value = value
            getattr(dut, f"{side}_link_ready").value = int(rng.random() < self.link_rate)
            queue = self.park_queue[side]
            getattr(dut, f"{side}_park_valid").value = int(bool(queue))
            if queue:
                getattr(dut, f"{side}_park_flit").value = queue[0]
            focus = self.rsv_focus[side]
            if focus and rng.random() < 0.7:
                getattr(dut, f"{side}_rsv_set").value = rng.choice(focus)
            else:
                getattr(dut, f"{side}_rsv_set").value = rng.randrange(SETS)
            marked = sorted(self.banks[side].marked.items())
            if marked and rng.random() < 0.5:
                (probe_set, _), probe_way = rng.choice(marked)
            else:
                probe_set = rng.choice(focus) if focus else rng.randrange(SETS)
                probe_way = rng.randrange(WAYS)
            getattr(dut, f"{side}_probe_set").value = probe_set
            getattr(dut, f"{side}_probe_way").value = probe_way

    def sample(self):
        dut = self.dut
        for sampler in self.samplers:
            sampler()
        result = {}
        for side, bank in self.banks.items():
            def get(name):
                return int(getattr(dut, f"{side}_{name}").value)
            result[side] = dict(
                eop_valid=get("eop_valid"), eop_ready=get("eop_ready"), op=bank.sample_op(),
                eop2_valid=get("eop2_valid"), eop2_ready=get("eop2_ready"), op2=bank.sample_op2(),
                cmd_valid=get("xf_cmd_valid"), cmd_ready=get("xf_cmd_ready"),
                done_valid=get("xf_done_valid"), done_ok=get("xf_done_ok"),
                done_vector=get("xf_done_vector"), done_count=get("xf_done_count"),
                park_valid=get("park_valid"), park_ready=get("park_ready"),
                lock_valid=get("lock_valid"), rsv_set=get("rsv_set"), rsv_ways=get("rsv_ways"),
                probe_set=get("probe_set"), probe_way=get("probe_way"),
                probe_reserved=get("probe_reserved"))
        return result

    def after_edge(self, sampled):
        for side, bank in self.banks.items():
            s = sampled[side]
            # reservations seen at the port match the model's once answers have settled
            if not (bank.pending or bank.pending2 or bank.quiet < 2 or s["eop_valid"]
                    or s["eop2_valid"]):
                self.check_reserved(side, bank, s)
                self.check_marked(side, bank, s)
            bank.after_edge(self.cycle, s, self.avoid_tags)
            if s["cmd_valid"] and s["cmd_ready"]:
                self.commands[side] = None
            if s["done_valid"]:
                self.done[side].append((s["done_ok"], s["done_vector"], s["done_count"]))
                if self.active_op[side] in (XF_UNLOCK, XF_ABORT):
                    bank.reserved.clear()
                    bank.marked.clear()
            if s["park_valid"]:
                flit = self.park_queue[side].pop(0)
                if s["park_ready"]:
                    assert s["lock_valid"], f"{side}: parked without a lock"
                    self.parks[side].append(flit)
    def check_marked(self, side, bank, s):
        expected = int(any(rs == s["probe_set"] and way == s["probe_way"]
                           for (rs, _), way in bank.marked.items()))
        self.probe_checks[side][expected] += 1
        assert s["probe_reserved"] == expected, \
            f"{side}: way {s['probe_way']} of set {s['probe_set']:#x} marked {s['probe_reserved']}, " \
            f"model {expected} cycle {self.cycle} {self.state()}"

    def check_reserved(self, side, bank, s):
        expected = 0
        for (rs, way) in bank.reserved:
            if rs == s["rsv_set"]:
                expected |= 1 << way
        self.rsv_checks[side] += 1
        assert s["rsv_ways"] == expected, \
            f"{side}: reserved ways of set {s['rsv_set']:#x} {s['rsv_ways']:#x}, model {expected:#x}" \
            f" cycle {self.cycle} rsv {int(getattr(self.dut, f'u_{side}').u_lines.rsv_valid_reg[0].value):#x}" \
            f" {self.state()}"

    async def step(self):
        self.drive()
        await Timer(1, unit="ns")
        sampled = self.sample()
        await RisingEdge(self.dut.clk)
        self.after_edge(sampled)
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        assert self.cycle < WATCHDOG, "watchdog"

    async def command(self, sides, op, **fields):
        """Issue one command on each of sides and wait for every done."""
        for side in sides:
            cmd = dict(op=op, frame=0, partner_frame=0, partner_ep=0, page_out=0, page_in=0,
                       vector=0, count=0, empty=0)
            cmd.update(fields[side])
            self.commands[side] = cmd
            self.active_op[side] = op
            self.done[side] = []
        start = self.cycle
        while any(not self.done[side] for side in sides):
            await self.step()
            assert self.cycle - start < 4000, f"command {op} did not finish: {self.state()}"
        results = {}
        for side in sides:
            assert len(self.done[side]) == 1, f"{side}: {len(self.done[side])} done pulses"
            results[side] = self.done[side][0]
        return results

    def state(self):
        names = ("phase_reg", "seq_reg", "credits_reg", "extract_pending_reg", "markers_done",
                 "rx_last_reg", "inflight_reg", "credit_return_idle", "install_enable_reg",
                 "out_valid", "lock_busy_reg", "eop_valid", "win_empty", "outq_count",
                 "retry_valid", "trk_issued_reg", "trk_reserved_reg")
        text = []
        for side in "ab":
            unit = getattr(self.dut, f"u_{side}")
            values = {n: int(getattr(unit, n).value) for n in names}
            win = unit.u_window
            values.update(issue=int(win.issue_ptr_reg.value), free=int(win.free_ptr_reg.value),
                          pending=int(win.pending_reg.value), full=hex(int(win.full_reg.value)),
                          vac=hex(int(unit.u_lines.vacated_reg[0].value)),
                          models=len(self.banks[side].pending))
            text.append(f"{side}: {values}")
        return "; ".join(text)

    async def settle(self, cycles):
        for _ in range(cycles):
            await self.step()

    def park_requests(self, side, pages, cpn, count):
        used = set()
        for _ in range(count):
            page = self.rng.choice(pages)
            core = self.rng.randrange(NUM_CORES)
            index = self.rng.randrange(LINES)
            while (core, index, page) in used:
                index = self.rng.randrange(LINES)
            used.add((core, index, page))
            self.park_queue[side].append(CTRL.pack(
                lane=0, dst=bank_ep(self.banks[side].bank), src=agent_ep(core >> 1), op=0,
                core=core, txn=self.rng.randrange(16), addr=(page << 6) | index, cpn=cpn))
