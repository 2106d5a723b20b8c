"""Transaction-level reference model of the L2 as seen from its ports.

The model follows every line's value and every core's MESI state from the
events that the cluster ports and the AXI ports show, and checks each event
against the rules of the interface specification (sections Cluster port,
Coherence at the cluster port, Where requests meet and Memory ports).
"""

from dataclasses import dataclass, field

from .geometry import LINE_BYTES
from .page_map import PageMap

RD_SHARED = 0
RD_UNIQUE = 1
UPGRADE = 2
WRITEBACK = 3
OP_NAMES = {RD_SHARED: "read shared", RD_UNIQUE: "read unique", UPGRADE: "upgrade", WRITEBACK: "writeback"}

STATE_S = 1
STATE_E = 2
STATE_M = 3
GRANT_STATE = {STATE_S: "S", STATE_E: "E", STATE_M: "M"}

SNOOP_INVALIDATE = 0
SNOOP_DOWNGRADE = 1

# Core states. W is a dirty line in the writeback buffer that the core still
# owns, D one whose data a snoop has already taken.
I, S, E, M, W, D = "I", "S", "E", "M", "W", "D"
HOLDING = (S, E, M, W)
OWNING = (E, M, W)


class ModelError(AssertionError):
    pass


@dataclass
class Request:
    core: int
    ident: int
    op: int
    line: int
    issued: int
    accepted: int = -1
    granted: int = -1
    state: int = 0
    miss: bool = False
    read_error: bool = False
    refetched: bool = False
    local: bool = False
    snooped: bool = False
    beats: list = field(default_factory=list)


class ReferenceModel:
    def __init__(self, geometry, memory_reader, log=None):
        self.geometry = geometry
        self.pages = PageMap(geometry, self.fail)
        self.memory_reader = memory_reader
        self.log = log
        self.cycle = 0
        self.errors = []
        self.history = None
        self.trace = None
        self.reset()

    # State

    def reset(self):
        """A clk reset: cache contents are gone, memory is what the RAM holds."""
        self.values = {}
        self.states = {}
        self.requests = {}
        self.open_grants = {}
        self.writes_open = {}
        self.read_error_lines = {}
        self.completed = 0
        self.poisoned = {}
        self.error_answers = set()
        self.quarantined = set()
        self.dirty_maybe = set()
        self.maint_lines = set()
        self.maint_any = False
        self.pages.reset()

    def value(self, line):
        if line not in self.values:
            self.values[line] = bytes(self.memory_reader(line << 6, LINE_BYTES))
        return self.values[line]

    def state(self, core, line):
        return self.states.get(line, {}).get(core, I)

    def _set_state(self, core, line, state):
        cores = self.states.setdefault(line, {})
        if state == I:
            cores.pop(core, None)
        else:
            cores[core] = state

    def holders(self, line, exclude=None):
        return {core: state for core, state in self.states.get(line, {}).items()
                if core != exclude and state in HOLDING}

    def fail(self, message):
        text = f"cycle {self.cycle}: {message}"
        self.errors.append(text)
        if self.log:
            self.log.error(text)
        raise ModelError(text)

    def check_line(self, line):
        holders = self.holders(line)
        owners = [core for core, state in holders.items() if state in OWNING]
        if len(owners) > 1 or (owners and len(holders) > 1):
            self.fail(f"line {line << 6:#x}: single writer or many readers broken, holders {holders}")

    # Requests from the cores

    def issue(self, core, ident, op, line):
        key = (core, ident)
        if key in self.requests:
            self.fail(f"core {core} reuses tag {ident} while it is outstanding")
        # A writeback is complete for the core once writeback go is taken, even
        # though its data is still to follow on wdat
        for other in self.requests.values():
            if other.core == core and other.line == line and not (other.op == WRITEBACK and other.granted >= 0):
                self.fail(f"core {core} has two requests for line {line << 6:#x}: tag {ident} {OP_NAMES[op]} "
                          f"while tag {other.ident} {OP_NAMES[other.op]} from cycle {other.issued} is open")
        self.error_answers.discard((core, line))
        request = Request(core, ident, op, line, self.cycle)
        request.local = self.geometry.is_local(core, self.pages.live_bank(line << 6))
        self.requests[key] = request
        if op == WRITEBACK:
            if self.state(core, line) != M:
                self.fail(f"core {core} writes back line {line << 6:#x} in state {self.state(core, line)}")
            self._set_state(core, line, W)
        return request

    def accepted(self, core, ident):
        self.requests[(core, ident)].accepted = self.cycle

    def _request(self, core, ident, what):
        request = self.requests.get((core, ident))
        if request is None:
            self.fail(f"{what} to core {core} tag {ident}, which has no request outstanding")
        if request.accepted < 0:
            self.fail(f"{what} to core {core} tag {ident} before the request was taken")
        return request

    def grant_begin(self, core, ident, state, err):
        """First rdat beat of a grant is on the port."""
        request = self._request(core, ident, "read data")
        line = request.line
        if request.op == WRITEBACK:
            self.fail(f"read data answers the writeback of core {core} tag {ident}")
        # The state of a beat with the error flag means nothing, because the core ends in I
        if state not in GRANT_STATE and not err:
            self.fail(f"read data to core {core} tag {ident} grants state code {state}")
        expected = (STATE_S, STATE_E) if request.op == RD_SHARED else (STATE_M,)
        if state not in expected and not err:
            self.fail(f"{OP_NAMES[request.op]} of line {line << 6:#x} by core {core} granted "
                      f"{GRANT_STATE[state]}, expected {'/'.join(GRANT_STATE[s] for s in expected)}")
        current = self.state(core, line)
        if request.op == UPGRADE and current == S:
            self.fail(f"upgrade of line {line << 6:#x} by core {core} answered with data "
                      f"while the core still shares the line")
        if current != I and not (request.op == UPGRADE and current == S):
            self.fail(f"core {core} granted line {line << 6:#x} while it holds it in {current}")
        others = {} if err else self.holders(line, exclude=core)
        if state in (STATE_E, STATE_M) and others:
            self.fail(f"line {line << 6:#x} granted {GRANT_STATE[state]} to core {core} "
                      f"while other cores hold it: {others}")
        if state == STATE_S and any(s in OWNING for s in others.values()):
            self.fail(f"line {line << 6:#x} granted S to core {core} while another core owns it: {others}")
        request.granted = self.cycle
        request.state = state
        self._set_state(core, line, I if err else {STATE_S: S, STATE_E: E, STATE_M: M}[state])
        self.open_grants[(core, line)] = request
        self.check_line(line)
        return request

    def grant_end(self, core, ident, data, err):
        """Last rdat beat taken by the cluster."""
        request = self._request(core, ident, "read data")
        line = request.line
        if err:
            # A request merged into a failed miss after its read address left is answered the same way,
            # and it must have been taken before the fill's first answer, when the fill has left
            fill_left = self.read_error_lines.get(line, -1)
            merged = fill_left is None or request.accepted <= fill_left
            if request.read_error and fill_left is None and line in self.read_error_lines:
                self.read_error_lines[line] = request.granted
            if not (request.read_error or merged) and line not in self.poisoned and line not in self.quarantined:
                self.fail(f"read data for line {line << 6:#x} to core {core} has the error flag "
                          f"but no error was injected")
            self._set_state(core, line, I)
            self.error_answers.add((core, line))
        else:
            if line in self.quarantined:
                self.fail(f"read data for line {line << 6:#x} in a quarantined set to core {core} "
                          f"lacks the error flag")
            if request.read_error and not request.refetched:
                self.fail(f"read data for line {line << 6:#x} to core {core} lacks the error flag "
                          f"after an AXI read error")
            if line in self.poisoned:
                self.fail(f"read data for poisoned line {line << 6:#x} to core {core} lacks the error flag")
            expected = self.value(line)
            if bytes(data) != expected:
                self.fail(f"read data for line {line << 6:#x} to core {core}: expected "
                          f"{expected.hex()} seen {bytes(data).hex()}")
        self.open_grants.pop((core, line), None)
        self._complete(request)
        return request

    def upgrade_begin(self, core, ident, err):
        request = self._request(core, ident, "upgrade grant")
        line = request.line
        if request.op != UPGRADE:
            self.fail(f"upgrade grant answers {OP_NAMES[request.op]} of core {core} tag {ident}")
        if line in self.quarantined:
            return self._failed_upgrade(request, err)
        if err:
            self.fail(f"upgrade grant of line {line << 6:#x} to core {core} carries the error flag")
        if self.state(core, line) != S:
            self.fail(f"upgrade grant of line {line << 6:#x} to core {core}, which holds "
                      f"{self.state(core, line)} and so has no copy to upgrade")
        others = self.holders(line, exclude=core)
        if others:
            self.fail(f"line {line << 6:#x} upgraded to M for core {core} while others hold it: {others}")
        request.granted = self.cycle
        request.state = STATE_M
        self._set_state(core, line, M)
        self.open_grants[(core, line)] = request
        return request

    def _failed_upgrade(self, request, err):
        """An upgrade of a quarantined line: the error flag, and the core keeps no copy."""
        line = request.line
        if not err:
            self.fail(f"upgrade of line {line << 6:#x} in a quarantined set answered without the error flag")
        if self.state(request.core, line) != S:
            self.fail(f"upgrade answer of line {line << 6:#x} to core {request.core}, which holds "
                      f"{self.state(request.core, line)}")
        request.granted = self.cycle
        self._set_state(request.core, line, I)
        self.open_grants[(request.core, line)] = request
        return request

    def upgrade_end(self, core, ident):
        request = self._request(core, ident, "upgrade grant")
        self.open_grants.pop((core, request.line), None)
        self._complete(request)
        return request

    def writeback_go(self, core, ident):
        request = self._request(core, ident, "writeback go")
        if request.op != WRITEBACK:
            self.fail(f"writeback go answers {OP_NAMES[request.op]} of core {core} tag {ident}")
        if self.state(core, request.line) != W:
            self.fail(f"writeback go for line {request.line << 6:#x} to core {core}, which is no "
                      f"longer the owner (state {self.state(core, request.line)})")
        request.granted = self.cycle
        return request

    def writeback_data(self, core, ident, data):
        request = self.requests[(core, ident)]
        if self.state(core, request.line) == W and bytes(data) != self.value(request.line):
            self.fail(f"testbench writeback data of line {request.line << 6:#x} differs from the model")
        if self.state(core, request.line) == W:
            self.dirty_maybe.add(request.line)
        if self.state(core, request.line) in (W, D):
            self._set_state(core, request.line, I)
        self._complete(request)

    def writeback_ack(self, core, ident):
        request = self._request(core, ident, "writeback acknowledgment")
        if request.op != WRITEBACK:
            self.fail(f"writeback acknowledgment answers {OP_NAMES[request.op]} of core {core} tag {ident}")
        owned = self.state(core, request.line) == W
        if owned and request.line not in self.quarantined:
            self.fail(f"writeback acknowledgment for line {request.line << 6:#x} to core {core}, "
                      f"which still owns the dirty data: the line would be lost")
        if owned:
            # A writeback of a line in a quarantined set is acknowledged and its data dropped
            self.forget(request.line)
        self._set_state(core, request.line, I)
        request.granted = self.cycle
        self._complete(request)
        return request

    def _complete(self, request):
        self.requests.pop((request.core, request.ident), None)
        self.completed += 1
        if self.history is not None:
            self.history.append(request)

    # Snoops

    def snoop(self, core, op, line):
        """A snoop taken by the cluster. Returns the state the core held."""
        if self.trace is not None:
            self.trace.append((self.cycle, "snoop", line, core, op))
        if (core, line) in self.error_answers:
            self.fail(f"snoop of line {line << 6:#x} to core {core}, which was answered with the error "
                      f"flag and has not asked for the line since: the directory still names it")
        grant = self.open_grants.get((core, line))
        if grant is not None:
            self.fail(f"snoop of line {line << 6:#x} to core {core} between the grant of tag "
                      f"{grant.ident} and its completion")
        state = self.state(core, line)
        if op != SNOOP_INVALIDATE and state in (S, D):
            self.fail(f"downgrade of line {line << 6:#x} to core {core} in {state}, which does not own the line")
        if state in (M, W):
            self.dirty_maybe.add(line)
        if state == W:
            self._set_state(core, line, D)
        elif state in (S, E, M):
            self._set_state(core, line, I if op == SNOOP_INVALIDATE else S)
        for request in self.requests.values():
            if request.core == core and request.line == line:
                request.snooped = True
        self.check_line(line)
        return state

    # Core-side actions without traffic

    def store(self, core, line, data):
        state = self.state(core, line)
        if state not in (E, M):
            self.fail(f"testbench stores to line {line << 6:#x} on core {core} in state {state}")
        self._set_state(core, line, M)
        self.check_line(line)
        self.values[line] = bytes(data)

    def drop(self, core, line):
        if self.state(core, line) not in (S, E):
            self.fail(f"testbench drops line {line << 6:#x} on core {core} in state {self.state(core, line)}")
        self._set_state(core, line, I)

    def local_load(self, core, line, data):
        if self.state(core, line) not in (S, E, M):
            self.fail(f"testbench reads line {line << 6:#x} on core {core} in state {self.state(core, line)}")
        if bytes(data) != self.value(line):
            self.fail(f"core {core} copy of line {line << 6:#x} is stale: holds {bytes(data).hex()}, "
                      f"latest value {self.value(line).hex()}")

    # Memory side

    def _check_inclusion(self, line, what):
        holders = self.holders(line)
        if holders:
            self.fail(f"{what} of line {line << 6:#x} while cores hold it ({holders}): "
                      f"the L2 no longer holds a line that a core holds")

    def axi_read(self, line, error):
        if self.trace is not None:
            self.trace.append((self.cycle, "read", line, None, error))
        if self.writes_open.get(line):
            self.fail(f"AXI read of line {line << 6:#x} before the write of that line has its response")
        self._check_inclusion(line, "AXI read")
        if error:
            self.read_error_lines[line] = None
        else:
            self.read_error_lines.pop(line, None)
        for request in self.requests.values():
            if request.line == line and request.op != WRITEBACK:
                request.miss = True
                if error:
                    request.read_error = True
                elif request.read_error:
                    request.refetched = True

    def axi_write_address(self, line):
        if self.trace is not None:
            self.trace.append((self.cycle, "write", line, None, None))
        if line in self.maint_lines or self.maint_any:
            # A clean writes the line while its readers keep their copies
            owners = {core: state for core, state in self.holders(line).items() if state in OWNING}
            if owners:
                self.fail(f"maintenance write of line {line << 6:#x} while a core owns it ({owners})")
        else:
            self._check_inclusion(line, "AXI write")
        self.writes_open[line] = self.writes_open.get(line, 0) + 1

    def axi_write(self, line, data):
        expected = self.value(line)
        self.dirty_maybe.discard(line)
        if line in self.poisoned:
            # Poisoned data goes out as it is, so it differs from the latest value in the flipped bits only
            flipped = bin(int.from_bytes(bytes(data), "little") ^ int.from_bytes(expected, "little")).count("1")
            if flipped > self.poisoned[line]:
                self.fail(f"AXI write of poisoned line {line << 6:#x}: {flipped} bits differ from the latest "
                          f"value, at most {self.poisoned[line]} were flipped; expected {expected.hex()} "
                          f"seen {bytes(data).hex()}")
            self.values[line] = bytes(data)
            return
        if bytes(data) != expected:
            self.fail(f"AXI write of line {line << 6:#x}: expected {expected.hex()} seen {bytes(data).hex()}")

    def axi_write_response(self, line):
        count = self.writes_open.get(line, 0)
        if count <= 0:
            self.fail(f"AXI write response for line {line << 6:#x} without a write")
        if count == 1:
            del self.writes_open[line]
        else:
            self.writes_open[line] = count - 1

    def forget(self, line):
        """The line's memory value is unknown (a write of it failed), or the L2 dropped it."""
        self.values.pop(line, None)
        self.dirty_maybe.discard(line)

    # Errors and maintenance

    def poison(self, line, flipped):
        """Every read of the line must carry the error flag, and a write of it may differ in flipped bits."""
        self.poisoned[line] = flipped

    def unpoison(self, line):
        self.poisoned.pop(line, None)

    def quarantine(self, line):
        """The line's set failed tag parity: every request for it must carry the error flag."""
        self.quarantined.add(line)

    def may_be_dirty(self, line):
        """True when some copy of the line may differ from memory, as far as the ports showed."""
        if line in self.dirty_maybe:
            return True
        return any(state in (M, W) for state in self.states.get(line, {}).values())

    # End of test

    def outstanding(self):
        return list(self.requests.values())

    def check_idle(self):
        if self.requests:
            pending = ", ".join(f"core {r.core} tag {r.ident} {OP_NAMES[r.op]} {r.line << 6:#x} "
                                f"(issued {r.issued}, taken {r.accepted})" for r in self.requests.values())
            self.fail(f"requests never completed: {pending}")
