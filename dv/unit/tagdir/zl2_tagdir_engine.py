"""Line mover stand-in for zl2_tagdir: issues engine operations, keeps the
mover's table of reserved ways and collects the answers."""

from zl2_tagdir_bench import TagdirBench, check

(EOP_SCAN, EOP_RESERVE, EOP_EXTRACT, EOP_INSTALL, EOP_EVICT, EOP_QUARANTINE, EOP_TRK_RESERVE,
 EOP_TRK_RELEASE, EOP_REPLAY, EOP_EXCHANGE) = range(10)
OP_FIELDS = ("set", "way", "addr", "install_addr", "cpn", "sharers", "owner", "dirty", "poison", "record_valid",
             "record_kind", "record_core", "record_txn", "line_valid", "line", "flit")
# The second port carries installs only, and its channel answers a subset
OP2_FIELDS = ("set", "way", "addr", "cpn", "sharers", "owner", "dirty", "poison", "record_valid",
              "record_kind", "record_core", "record_txn", "line_valid", "line")
RSP2_FIELDS = ("kind", "id", "retry", "ok", "way", "quarantined")
RSP_FIELDS = ("kind", "id", "retry", "ok", "present", "way", "sharers", "owner", "dirty", "poison",
              "uncorrectable", "quarantined", "record_valid", "record_kind", "record_core",
              "record_txn", "flit")


class EngineBench(TagdirBench):
    def __init__(self, dut, seed, knobs=None):
        super().__init__(dut, seed, knobs)
        self.eop_queue = []
        self.eop_pending = {}
        self.eop_offered = None
        self.eop2_queue = []
        self.eop2_offered = None
        self.eop2_rate = 1.0
        self.answers2 = 0
        self.eop_answers = {}
        self.eop_next_id = 0
        self.eop_rate = 1.0
        self.eop_retries = 0
        self.reserved = set()
        self.replay_sources = False
        self.replay_flits = {}

    # Frame geometry
    def frame_set(self, cpn, index):
        sets = self.geometry.sets
        return ((cpn >> self.geometry.bank_bits) << 6 | index) & (sets - 1)

    def idle_inputs(self):
        super().idle_inputs()
        dut = self.dut
        for name in ("eop_valid", "eop_kind", "eop_id") + tuple(f"eop_{f}" for f in OP_FIELDS):
            getattr(dut, name).value = 0
        for name in ("eop2_valid", "eop2_id") + tuple(f"eop2_{f}" for f in OP2_FIELDS):
            getattr(dut, name).value = 0

    # Operations
    def issue(self, kind, cpn, index, port=1, **fields):
        ident = self.eop_next_id
        self.eop_next_id = (self.eop_next_id + 1) % 128
        op = {name: 0 for name in OP_FIELDS}
        op.update(kind=kind, id=ident, cpn=cpn, set=self.frame_set(cpn, index),
                  addr=(cpn << 6) | index)
        op.update(fields)
        if port == 2:
            assert kind == EOP_INSTALL, "the second port carries installs only"
            self.eop2_queue.append(op)
        else:
            self.eop_queue.append(op)
        self.eop_answers.pop(ident, None)
        return ident

    async def answer(self, ident, limit=2000):
        for _ in range(limit):
            if ident in self.eop_answers:
                return self.eop_answers.pop(ident)
            await self.step()
        check(False, f"engine operation {ident} never answered")

    async def op(self, kind, cpn, index, **fields):
        return await self.answer(self.issue(kind, cpn, index, **fields))

    def drive_data(self):
        super().drive_data()
        dut = self.dut
        rsv_set = int(dut.rsv_set.value)
        ways = 0
        for s, way in self.reserved:
            if s == rsv_set:
                ways |= 1 << way
        dut.rsv_ways.value = ways
        if self.eop_offered is None and self.eop_queue and self.rng.random() < self.eop_rate:
            self.eop_offered = self.eop_queue.pop(0)
        op = self.eop_offered
        dut.eop_valid.value = int(op is not None)
        if op is not None:
            dut.eop_kind.value = op["kind"]
            dut.eop_id.value = op["id"]
            for name in OP_FIELDS:
                getattr(dut, f"eop_{name}").value = op[name]
        if self.eop2_offered is None and self.eop2_queue and self.rng.random() < self.eop2_rate:
            self.eop2_offered = self.eop2_queue.pop(0)
        op = self.eop2_offered
        dut.eop2_valid.value = int(op is not None)
        if op is not None:
            dut.eop2_id.value = op["id"]
            for name in OP2_FIELDS:
                getattr(dut, f"eop2_{name}").value = op[name]

    def sample_data(self):
        super().sample_data()
        dut = self.dut
        if self.eop_offered is not None and int(dut.eop_ready.value):
            self.eop_pending[self.eop_offered["id"]] = self.eop_offered
            self.eop_offered = None
        if self.eop2_offered is not None and int(dut.eop2_ready.value):
            self.eop_pending[self.eop2_offered["id"]] = self.eop2_offered
            self.eop2_offered = None
        if int(dut.eop2_rsp_valid.value):
            rsp = {name: int(getattr(dut, f"eop2_rsp_{name}").value) for name in RSP2_FIELDS}
            op = self.eop_pending.pop(rsp["id"], None)
            check(op is not None, f"second-channel answer for an operation never taken: {rsp}")
            check(op["kind"] == EOP_INSTALL and rsp["kind"] == EOP_INSTALL,
                  f"second-channel answer {rsp} for operation {op}")
            self.answers2 += 1
            if rsp["retry"]:
                self.eop_retries += 1
                self.eop2_queue.append(op)
            else:
                if op["line_valid"]:
                    self.reserved.discard((op["set"], op["way"]))
                rsp.update(present=0, line=0, op=op, channel=2)
                self.eop_answers[rsp["id"]] = rsp
        if int(dut.eop_rsp_valid.value):
            rsp = {name: int(getattr(dut, f"eop_rsp_{name}").value) for name in RSP_FIELDS}
            rsp["line"] = dut.eop_rsp_line.value.to_unsigned()
            op = self.eop_pending.pop(rsp["id"], None)
            check(op is not None, f"answer for an engine operation never taken: {rsp}")
            check(rsp["kind"] == op["kind"], f"answer kind {rsp['kind']} for operation {op}")
            if rsp["retry"]:
                self.eop_retries += 1
                if op["kind"] == EOP_REPLAY:
                    check(rsp["flit"] == op["flit"], "a retried replay did not carry its request")
                self.eop_queue.append(op)
                return
            if rsp["ok"] and op["kind"] in (EOP_RESERVE, EOP_EXTRACT):
                self.reserved.add((op["set"], rsp["way"]))
            if op["kind"] == EOP_INSTALL and op["line_valid"]:
                self.reserved.discard((op["set"], op["way"]))
            rsp["op"] = op
            self.eop_answers[rsp["id"]] = rsp

    # Requests from agents can be sent to the pipeline as replays instead of
    # through an ingress slot, as parked or handed-over requests are
    def enter_slot(self, flit):
        fields = self.flits.ctrl_fields(flit)
        kind, number = self.flits.endpoint(fields["src"])
        if not self.replay_sources or kind != "agent":
            super().enter_slot(flit)
            return
        ident = self.issue(EOP_REPLAY, 0, 0, flit=flit)
        self.replay_flits[ident] = flit
        self.later(self.rng.randint(1, 4), self.agents[number].credit)

    def engine_idle(self):
        return not (self.eop_queue or self.eop_offered or self.eop_pending or self.eop2_queue
                    or self.eop2_offered)


__all__ = ["EngineBench", "EOP_SCAN", "EOP_RESERVE", "EOP_EXTRACT", "EOP_INSTALL", "EOP_EVICT",
           "EOP_QUARANTINE", "EOP_TRK_RESERVE", "EOP_TRK_RELEASE", "EOP_REPLAY", "EOP_EXCHANGE"]
