"""Core L1 models and the cluster side of one coherent port."""

from collections import OrderedDict, deque

from cocotb.triggers import Event

import cover_points
from model import (D, E, I, LINE_BYTES, M, OP_NAMES, RD_SHARED, RD_UNIQUE, S, SNOOP_INVALIDATE, UPGRADE,
                   WRITEBACK, W)

BEAT_MASK = (1 << 256) - 1
RSP_UPGRADE = 0
RSP_WB_GO = 1
RSP_WB_ACK = 2


class Access:
    """One core operation as a test sees it: done is set when it has completed."""

    def __init__(self, kind, address):
        self.kind = kind
        self.address = address
        self.done = Event()
        self.data = None
        self.err = False
        self.state = None
        self.request = None
        self.aborted = False

    async def wait(self):
        await self.done.wait()
        return self


class CoreCache:
    """A small fully associative L1 with MESI states and a writeback buffer."""

    def __init__(self, cluster, index, capacity, rng):
        self.cluster = cluster
        self.bench = cluster.bench
        self.model = cluster.bench.model
        self.index = index
        self.core = cluster.index * 2 + index
        self.capacity = capacity
        self.rng = rng
        self.reissue_after_go = False
        self.reset()

    def reset(self):
        self.lines = OrderedDict()
        self.states = {}
        self.pending = {}
        self.writebacks = {}
        self.requests = {}
        self.free_tags = list(range(16))
        self.rng.shuffle(self.free_tags)

    # Local view

    def state(self, line):
        return self.states.get(line, I)

    def busy(self, line):
        if line in self.pending:
            return True
        entry = self.writebacks.get(line)
        if entry is None:
            return False
        # The cluster rules let a core ask for the line again once its
        # writeback has been answered, before the data has gone out
        return not (self.reissue_after_go and entry.get("go"))

    def outstanding(self):
        return len(self.requests)

    def held_lines(self):
        return [line for line in self.lines if line not in self.pending]

    # Operations started by a test or by random traffic

    def load(self, address):
        return self._access("load", address)

    def store(self, address, data=None):
        access = self._access("store", address, data)
        return access

    def evict(self, address):
        line = address >> 6
        access = Access("evict", address)
        if line not in self.lines or line in self.pending or not self.free_tags:
            access.done.set()
            return access
        self._evict_line(line, access)
        return access

    def can_start(self, line):
        if self.busy(line) or len(self.free_tags) < 2:
            return False
        if self.state(line) != I:
            return True
        return self._occupancy() - len(self._victims()) < self.capacity

    def _occupancy(self):
        return len(self.lines) + sum(1 for line in self.pending if line not in self.lines)

    def _victims(self):
        return [candidate for candidate in self.lines if candidate not in self.pending]

    def _access(self, kind, address, data=None):
        line = address >> 6
        access = Access(kind, address)
        if self.busy(line):
            raise RuntimeError(f"core {self.core} line {address:#x} already has a request")
        state = self.state(line)
        if kind == "load" and state in (S, E, M):
            self.model.local_load(self.core, line, self.lines[line])
            access.data = bytes(self.lines[line])
            access.state = state
            access.done.set()
            return access
        if kind == "store" and state in (E, M):
            self._write(line, data)
            access.data = bytes(self.lines[line])
            access.state = M
            access.done.set()
            return access
        if state == I:
            while self._occupancy() >= self.capacity:
                victims = self._victims()
                if not victims:
                    raise RuntimeError(f"core {self.core} has no victim for {address:#x}")
                self._evict_line(self.rng.choice(victims[:4]), None)
        if kind == "load":
            op = RD_SHARED
        elif state == S:
            op = UPGRADE
        else:
            op = RD_UNIQUE
        access.store_data = data
        self._issue(op, line, access)
        return access

    def _write(self, line, data):
        old = self.lines[line]
        if data is None:
            offset = self.rng.randrange(0, LINE_BYTES, 8)
            new = bytearray(old)
            new[offset:offset + 8] = self.rng.randbytes(8)
        else:
            new = bytearray(data)
        self.states[line] = M
        self.lines[line] = new
        self.lines.move_to_end(line)
        self.model.store(self.core, line, new)

    def _evict_line(self, line, access):
        state = self.states.get(line, I)
        data = self.lines.pop(line)
        self.states.pop(line, None)
        if state in (S, E):
            self.model.drop(self.core, line)
            if access:
                access.done.set()
            return
        self.writebacks[line] = {"data": bytes(data), "snooped": False}
        self._issue(WRITEBACK, line, access or Access("evict", line << 6))

    def _issue(self, op, line, access):
        tag = self.free_tags.pop()
        request = self.model.issue(self.core, tag, op, line)
        access.request = request
        self.requests[tag] = (request, access)
        if op == WRITEBACK:
            self.writebacks[line]["tag"] = tag
        else:
            self.pending[line] = tag
        self.cluster.requests.append((self.index, tag, op, line << 6))

    def _finish(self, tag):
        request, access = self.requests.pop(tag)
        self.free_tags.insert(0, tag)
        if self.pending.get(request.line) == tag:
            del self.pending[request.line]
        if request.op == WRITEBACK:
            self.writebacks.pop(request.line, None)
        self.bench.sample_request(request)
        access.done.set()
        return request, access

    # Answers from the L2

    def read_data(self, tag, state, data, err):
        request, access = self.requests[tag]
        line = request.line
        access.err = err
        access.state = state
        if err:
            self.lines.pop(line, None)
            self.states.pop(line, None)
            self._finish(tag)
            return
        self.lines[line] = bytearray(data)
        self.lines.move_to_end(line)
        self.states[line] = {1: S, 2: E, 3: M}[state]
        cover_points.sample_grant(OP_NAMES[request.op], self.states[line])
        self._finish(tag)
        if access.kind == "store":
            self._write(line, access.store_data)
        access.data = bytes(self.lines[line])

    def upgrade_granted(self, tag, err):
        request, access = self.requests[tag]
        line = request.line
        if self.state(line) != S:
            raise AssertionError(f"core {self.core} line {line << 6:#x}: upgrade answered on rsp while the "
                                 f"testbench holds {self.state(line)}, expected S or an answer on rdat")
        if err:
            # A failed upgrade leaves the core without its copy, as m_rdat_err does
            self.lines.pop(line, None)
            self.states.pop(line, None)
            access.err = True
            access.state = "rsp_err"
            self._finish(tag)
            return
        self.model.local_load(self.core, line, self.lines[line])
        self.states[line] = M
        cover_points.sample_grant("upgrade", "grant")
        self._finish(tag)
        self._write(line, access.store_data)
        access.data = bytes(self.lines[line])
        access.state = M

    def writeback_go(self, tag):
        request, _ = self.requests[tag]
        entry = self.writebacks[request.line]
        entry["go"] = True
        cover_points.sample_writeback("go", entry["snooped"])
        self.cluster.queue_data(self.index, 0, tag, entry["data"], request,
                                self.bench.cycle + self.rng.randint(0, self.bench.options["data_delay"]))

    def writeback_ack(self, tag):
        request, _ = self.requests[tag]
        entry = self.writebacks[request.line]
        cover_points.sample_writeback("ack", entry["snooped"])
        self._finish(tag)

    def writeback_data_sent(self, tag):
        request, _ = self.requests[tag]
        self.model.writeback_data(self.core, tag, self.writebacks[request.line]["data"])
        self._finish(tag)

    def snoop(self, op, line):
        """Apply a snoop and give (answer data or None, state seen)."""
        model_state = self.model.snoop(self.core, op, line)
        kind = "invalidate" if op == SNOOP_INVALIDATE else "downgrade"
        entry = self.writebacks.get(line)
        if entry is not None and not entry["snooped"]:
            entry["snooped"] = True
            seen = W
            answer = entry["data"]
        else:
            seen = self.states.get(line, I)
            answer = None
            if seen == M:
                answer = bytes(self.lines[line])
            if seen in (S, E, M):
                if op == SNOOP_INVALIDATE:
                    del self.lines[line]
                    del self.states[line]
                else:
                    self.states[line] = S
            if entry is not None:
                seen = D
        if seen != model_state:
            raise AssertionError(f"core {self.core} line {line << 6:#x}: testbench state {seen}, "
                                 f"model state {model_state}")
        label = "pending" if seen == I and line in self.pending else seen
        cover_points.sample_snoop(kind, label, "data" if answer is not None else "ack")
        return answer


class Cluster:
    """Both cores of one cluster and the channel queues of its port."""

    def __init__(self, bench, index, rng, capacity):
        self.bench = bench
        self.index = index
        self.rng = rng
        self.cores = [CoreCache(self, 0, capacity, rng), CoreCache(self, 1, capacity, rng)]
        self.reset()

    def reset(self):
        for core in self.cores:
            core.reset()
        self.requests = deque()
        self.acks = deque()
        self.snoop_data = deque()
        self.writeback_data = deque()
        self.hints = deque()
        self.assembly = {}
        self.rdat_seen = None
        self.rsp_seen = None
        self.snp_seen = None
        self.snoop_answer = None
        self.req = None
        self.srsp = None
        self.wdat = None
        self.wdat_beat = 0
        self.hint = None
        self.rsp_ready = 0
        self.rdat_ready = 0
        self.snp_ready = 0

    def queue_data(self, core, kind, ident, data, request=None, ready_cycle=0):
        entry = {"core": core, "kind": kind, "id": ident, "data": data, "ready": ready_cycle, "request": request}
        if kind == 1:
            self.snoop_data.append(entry)
        else:
            self.writeback_data.append(entry)

    def idle(self):
        return not (self.requests or self.acks or self.snoop_data or self.writeback_data or self.req
                    or self.srsp or self.wdat or any(core.requests for core in self.cores))
