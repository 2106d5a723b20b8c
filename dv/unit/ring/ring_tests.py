"""Ring stop tests on a full ring of zl2_ring stops."""

import re
from collections import deque
from pathlib import Path
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

DEFS = Path(__file__).resolve().parents[3] / "rtl" / "include" / "zl2_defs.vh"


def define(name):
    match = re.search(rf"localparam\s+{name}\s*=\s*(\d+)\s*;", DEFS.read_text())
    assert match, f"{name} not found in zl2_defs.vh"
    return int(match.group(1))


STARVE_CYCLES = define("STARVE_CYCLES")
MIG_AGE_CYCLES = define("MIG_AGE_CYCLES")

# Bench lane numbering, as in the offer ports of the testbench top
REQ, SNP, RSP, DAT, MIG = range(5)
LANE_NAMES = ("REQ", "SNP", "RSP", "DAT", "MIG")
LANES = 5
ENDPOINTS = 3
CTRL, DATA = 0, 1
RING_LANES = ((REQ, SNP, RSP), (DAT, MIG))
RING_OF_LANE = (CTRL, CTRL, CTRL, DATA, DATA)
LANE_CODE = (0, 1, 2, 0, 1)

# Arbitration model. A flit that has waited its age limit goes first, in
# round-robin order over candidates numbered rank * ENDPOINTS + endpoint.
# Otherwise the lowest rank wins and endpoints take turns.
RANK = (2, 1, 0, 0, 1)
AGE_LIMIT = (STARVE_CYCLES, STARVE_CYCLES, STARVE_CYCLES, STARVE_CYCLES, MIG_AGE_CYCLES)

CW, CCW, LOCAL = 0, 1, 2
MARK_W = 24
EP_W = 6
INFO_W = 1 + 2 + EP_W + EP_W + MARK_W
LINK_W = 1 + 1 + 4 + EP_W + MARK_W
EJECT_PER_STOP = 12
LINKS_PER_STOP = 4

MAX_ERRORS = 20


def route(num_stops, source, destination):
    """Direction and hop count of the shorter way, clockwise on a tie."""
    clockwise = (destination - source) % num_stops
    if clockwise == 0:
        return LOCAL, 0
    if 2 * clockwise <= num_stops:
        return CW, clockwise
    return CCW, num_stops - clockwise


def wait_bound(num_stops):
    """Longest wait the arbitration allows for a flit offered under saturation.

    A flit is aged after at most STARVE_CYCLES. A stop without a free slot
    starts reserving after STARVE_CYCLES and then gets a slot at least once
    per two trips round the ring (one to find an unreserved flit to mark, one
    for the mark to come back). An aged flit loses to at most the other eight
    candidates of its ring in the aged round robin.
    """
    return 2 * STARVE_CYCLES + (3 * ENDPOINTS + 1) * 2 * num_stops


class Offer:
    __slots__ = ("dst", "mark", "present")

    def __init__(self, dst, mark, present):
        self.dst = dst
        self.mark = mark
        self.present = present


class Flit:
    __slots__ = ("src", "dst", "lane", "direction", "hops", "accepted", "offered")

    def __init__(self, src, dst, lane, direction, hops, accepted, offered):
        self.src = src
        self.dst = dst
        self.lane = lane
        self.direction = direction
        self.hops = hops
        self.accepted = accepted
        self.offered = offered


class RingBench:
    """Drives every offer port, models routing and arbitration, scores ejections."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ports = len(dut.offer_valid)
        self.stops = self.ports // (LANES * ENDPOINTS)
        self.cycle = 0
        self.reset_active = True
        self.reset_cycles = 0
        self.offers = [None] * self.ports
        self.next_mark = 1
        self.outstanding = {}
        self.order = {}
        self.lost = set()
        self.ring_pointer = {}
        self.local_pointer = {}
        self.bypass = {}
        self.bypass_due = set()
        self.errors = []
        self.accepted_count = 0
        self.ejected_count = 0
        self.latency = {}
        self.pairs = set()
        self.max_wait = {"ring": 0, "local": 0}
        self.marks_seen = 0
        self.first_cycle_accepts = 0
        self.just_released = False
        self.driven = None

    # Port numbering
    def port(self, stop, lane, endpoint):
        return (stop * LANES + lane) * ENDPOINTS + endpoint

    def split(self, port):
        endpoint = port % ENDPOINTS
        lane = (port // ENDPOINTS) % LANES
        stop = port // (LANES * ENDPOINTS)
        return stop, lane, endpoint

    def error(self, text):
        if len(self.errors) < MAX_ERRORS:
            self.dut._log.error("cycle %d: %s", self.cycle, text)
        self.errors.append(text)

    # Offers
    def offer(self, port, dst_stop, dst_port):
        """Put a new flit on an idle offer port."""
        assert self.offers[port] is None
        mark = self.next_mark
        self.next_mark += 1
        assert mark < (1 << MARK_W)
        self.offers[port] = Offer(dst_stop * 4 + dst_port, mark, self.cycle + 1)

    def busy(self):
        return any(self.offers) or bool(self.outstanding)

    def drive(self):
        valid = 0
        dst = 0
        mark = 0
        for port, offer in enumerate(self.offers):
            if offer is not None:
                valid |= 1 << port
                dst |= offer.dst << (port * EP_W)
                mark |= offer.mark << (port * MARK_W)
        state = (valid, dst, mark, self.reset_active)
        if state != self.driven:
            self.dut.offer_valid.value = valid
            self.dut.offer_dst.value = dst
            self.dut.offer_mark.value = mark
            self.dut.rst_n.value = 0 if self.reset_active else 1
            self.driven = state

    # One clock cycle
    async def step(self):
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        self.drive()
        await ReadOnly()
        ready = self.dut.offer_ready.value.to_unsigned()
        eject_valid = self.dut.eject_valid.value.to_unsigned()
        eject_info = self.dut.eject_info.value.to_unsigned() if eject_valid else 0
        link_info = self.dut.link_info.value.to_unsigned()

        if self.reset_active:
            self.reset_cycles += 1
            if ready:
                self.error(f"ready {ready:#x} while in reset")
            return

        links = self.decode_links(link_info)
        self.check_links(links)
        self.check_arbitration(ready, links)
        self.accept(ready)
        self.eject(eject_valid, eject_info)
        if self.bypass_due:
            self.error(f"bypass flits {sorted(self.bypass_due)} not delivered with a slot free")
            self.bypass_due.clear()
        self.just_released = False

    async def run(self, cycles, traffic=None):
        for _ in range(cycles):
            if traffic is not None and not self.reset_active:
                traffic(self)
            await self.step()

    async def reset(self, cycles=3):
        """Hold rst_n low; flits in flight are lost and must never appear."""
        self.reset_active = True
        for mark in self.outstanding:
            self.lost.add(mark)
        self.outstanding.clear()
        self.order.clear()
        self.ring_pointer.clear()
        self.local_pointer.clear()
        self.bypass.clear()
        self.bypass_due.clear()
        for _ in range(cycles):
            await self.step()
        self.reset_active = False
        self.just_released = True
        for offer in self.offers:
            if offer is not None:
                offer.present = self.cycle + 1

    async def drain(self, limit):
        """Stop offering and wait for every flit; the limit is the watchdog."""
        for _ in range(limit):
            if not self.busy():
                return
            await self.step()
        self.error(f"drain watchdog: {len(self.outstanding)} flits and "
                   f"{sum(o is not None for o in self.offers)} offers left")

    # Link state
    def decode_links(self, link_info):
        links = []
        mask = (1 << LINK_W) - 1
        for index in range(self.stops * LINKS_PER_STOP):
            value = (link_info >> (index * LINK_W)) & mask
            mark = value & ((1 << MARK_W) - 1)
            dst = (value >> MARK_W) & ((1 << EP_W) - 1)
            reserver = (value >> (MARK_W + EP_W)) & 0xF
            reserved = (value >> (MARK_W + EP_W + 4)) & 1
            valid = (value >> (MARK_W + EP_W + 5)) & 1
            links.append((valid, reserved, reserver, dst, mark))
        return links

    def incoming(self, links, stop, ring, direction):
        """Slot arriving at stop on this ring and direction in this cycle."""
        if direction == CW:
            upstream = (stop - 1) % self.stops
        else:
            upstream = (stop + 1) % self.stops
        return links[upstream * LINKS_PER_STOP + ring * 2 + direction]

    def check_links(self, links):
        owners = set()
        for index, (valid, reserved, reserver, dst, mark) in enumerate(links):
            if not reserved:
                continue
            self.marks_seen += 1
            ring_direction = index % LINKS_PER_STOP
            key = (reserver, ring_direction)
            if reserver >= self.stops:
                self.error(f"link {index} reserved by unknown stop {reserver}")
            if key in owners:
                self.error(f"stop {reserver} holds two reservations on ring link kind {ring_direction}")
            owners.add(key)

    # Arbitration model
    def aged(self, port):
        _, lane, _ = self.split(port)
        return self.cycle - self.offers[port].present >= AGE_LIMIT[lane]

    def candidate(self, port):
        _, lane, endpoint = self.split(port)
        return RANK[lane] * ENDPOINTS + endpoint

    def order_key(self, port, pointers, candidates):
        pointer, aged_pointer = pointers
        _, lane, endpoint = self.split(port)
        if self.aged(port):
            return (0, (self.candidate(port) - aged_pointer) % candidates, 0)
        return (1, RANK[lane], (endpoint - pointer) % ENDPOINTS)

    def advance(self, table, key, port, candidates):
        """Pointers move past the last flit served, the aged one only for an aged flit."""
        pointer, aged_pointer = table.get(key, (0, 0))
        pointer = (port % ENDPOINTS + 1) % ENDPOINTS
        if self.aged(port):
            aged_pointer = (self.candidate(port) + 1) % candidates
        table[key] = (pointer, aged_pointer)

    def check_arbitration(self, ready, links):
        valid_ports = 0
        expected = 0
        for port, offer in enumerate(self.offers):
            if offer is not None:
                valid_ports |= 1 << port
        if ready & ~valid_ports:
            self.error(f"ready without valid {ready & ~valid_ports:#x}")

        for stop in range(self.stops):
            for ring in (CTRL, DATA):
                count = len(RING_LANES[ring]) * ENDPOINTS
                by_route = {CW: [], CCW: [], LOCAL: []}
                for lane in RING_LANES[ring]:
                    for endpoint in range(ENDPOINTS):
                        port = self.port(stop, lane, endpoint)
                        offer = self.offers[port]
                        if offer is None:
                            continue
                        direction, _ = route(self.stops, stop, offer.dst >> 2)
                        by_route[direction].append(port)

                ring_ejects = set()
                for direction in (CW, CCW):
                    valid, reserved, reserver, dst, _ = self.incoming(links, stop, ring, direction)
                    here = valid and (dst >> 2) == stop
                    if here:
                        ring_ejects.add((dst & 3, direction))
                    transit = valid and not here
                    free = not transit and (not reserved or reserver == stop)
                    candidates = by_route[direction]
                    if free and candidates:
                        key = (stop, ring, direction)
                        pointers = self.ring_pointer.get(key, (0, 0))
                        winner = min(candidates, key=lambda p: self.order_key(p, pointers, count))
                        expected |= 1 << winner
                        if (ready >> winner) & 1:
                            self.advance(self.ring_pointer, key, winner, count)

                # Bypass queues of two per endpoint, drained oldest first into
                # the slots the ring leaves free
                for dst_port in range(ENDPOINTS):
                    key = (stop, ring, dst_port)
                    queue = self.bypass.setdefault(key, deque())
                    free = sum((dst_port, d) not in ring_ejects for d in (CW, CCW))
                    for _ in range(min(free, len(queue))):
                        self.bypass_due.add(queue.popleft())
                    candidates = [p for p in by_route[LOCAL] if self.offers[p].dst & 3 == dst_port]
                    if not candidates:
                        continue
                    pointers = self.local_pointer.get(key, (0, 0))
                    room = 2 - len(queue)
                    chosen = sorted(candidates, key=lambda p: self.order_key(p, pointers, count))[:room]
                    for port in chosen:
                        expected |= 1 << port
                    if chosen and all((ready >> p) & 1 for p in chosen):
                        self.advance(self.local_pointer, key, chosen[-1], count)
                        queue.extend(self.offers[p].mark for p in chosen)

        if ready != expected:
            diff = ready ^ expected
            details = []
            for port in range(self.ports):
                if (diff >> port) & 1:
                    stop, lane, endpoint = self.split(port)
                    details.append(f"stop {stop} {LANE_NAMES[lane]} ep {endpoint} "
                                   f"ready {(ready >> port) & 1} expected {(expected >> port) & 1}")
            self.error("arbitration differs from the model: " + "; ".join(details[:6]))

    # Handshakes
    def accept(self, ready):
        if self.just_released and ready:
            self.first_cycle_accepts += bin(ready).count("1")
        while ready:
            low = ready & -ready
            port = low.bit_length() - 1
            ready ^= low
            offer = self.offers[port]
            if offer is None:
                continue
            stop, lane, endpoint = self.split(port)
            src = stop * 4 + endpoint
            direction, hops = route(self.stops, stop, offer.dst >> 2)
            flit = Flit(src, offer.dst, lane, direction, hops, self.cycle, offer.present)
            self.outstanding[offer.mark] = flit
            self.order.setdefault((src, offer.dst, lane), deque()).append(offer.mark)
            kind = "local" if direction == LOCAL else "ring"
            self.max_wait[kind] = max(self.max_wait[kind], self.cycle - offer.present)
            self.accepted_count += 1
            self.offers[port] = None

    # Ejections
    def eject(self, eject_valid, eject_info):
        mask = (1 << INFO_W) - 1
        while eject_valid:
            low = eject_valid & -eject_valid
            index = low.bit_length() - 1
            eject_valid ^= low
            value = (eject_info >> (index * INFO_W)) & mask
            mark = value & ((1 << MARK_W) - 1)
            dst = (value >> MARK_W) & ((1 << EP_W) - 1)
            src = (value >> (MARK_W + EP_W)) & ((1 << EP_W) - 1)
            lane_code = (value >> (MARK_W + 2 * EP_W)) & 3
            pattern_ok = value >> (MARK_W + 2 * EP_W + 2)

            stop = index // EJECT_PER_STOP
            ring = (index % EJECT_PER_STOP) // 6
            endpoint = (index % 6) // 2
            direction = index % 2
            where = f"stop {stop} ring {ring} ep {endpoint} dir {direction}"

            if not pattern_ok:
                self.error(f"{where}: flit {mark} corrupted")
            if mark in self.lost:
                self.error(f"{where}: flit {mark} from before reset delivered")
                continue
            flit = self.outstanding.pop(mark, None)
            if flit is None:
                self.error(f"{where}: flit {mark} unknown or delivered twice")
                continue
            self.ejected_count += 1
            if dst != stop * 4 + endpoint or flit.dst != dst:
                self.error(f"{where}: flit {mark} for {flit.dst:#x} ejected here (field {dst:#x})")
            if src != flit.src or RING_OF_LANE[flit.lane] != ring or LANE_CODE[flit.lane] != lane_code:
                self.error(f"{where}: flit {mark} header differs from what was offered")
            if flit.direction != LOCAL and flit.direction != direction:
                self.error(f"{where}: flit {mark} arrived from direction {direction}, "
                           f"expected {flit.direction}")
            latency = self.cycle - flit.accepted
            if flit.direction == LOCAL:
                if mark not in self.bypass_due:
                    self.error(f"{where}: bypass flit {mark} delivered out of turn")
                self.bypass_due.discard(mark)
            elif latency != flit.hops:
                self.error(f"{where}: flit {mark} took {latency} cycles for {flit.hops} hops")
            self.latency.setdefault(flit.hops, set()).add(latency)
            self.pairs.add((ring, flit.src, flit.dst))
            queue = self.order.get((flit.src, flit.dst, flit.lane))
            if not queue or queue[0] != mark:
                self.error(f"{where}: flit {mark} overtook an earlier flit of its pair and lane")
                if queue and mark in queue:
                    queue.remove(mark)
            else:
                queue.popleft()

    def finish(self):
        pending = [self.cycle - o.present for o in self.offers if o is not None]
        if pending:
            self.max_wait["ring"] = max(self.max_wait["ring"], max(pending))
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


async def start(dut, seed, reset_cycles=3):
    dut.rst_n.value = 0
    dut.offer_valid.value = 0
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    bench = RingBench(dut, seed)
    await bench.reset(reset_cycles)
    return bench


def uniform_traffic(load):
    """Each idle port offers with probability load, to any endpoint including itself."""
    def traffic(bench):
        rng = bench.rng
        for port in range(bench.ports):
            if bench.offers[port] is None and rng.random() < load:
                bench.offer(port, rng.randrange(bench.stops), rng.randrange(ENDPOINTS))
    return traffic


def far_traffic(load):
    """Every port offers to the stops farthest away, so every link is contended."""
    def traffic(bench):
        rng = bench.rng
        for port in range(bench.ports):
            if bench.offers[port] is None and rng.random() < load:
                stop, _, _ = bench.split(port)
                distance = bench.stops // 2 - rng.randrange(2)
                bench.offer(port, (stop + distance) % bench.stops, rng.randrange(ENDPOINTS))
    return traffic


@cocotb.test()
async def test_zero_load_latency(dut):
    """One flit at a time between every pair of stops on both rings.

    Within a stop every endpoint pair is sent, the sender itself included.
    Between stops the endpoint pair rotates through all nine.
    """
    bench = await start(dut, seed=11)
    measured = {}
    rotation = 0
    for src_stop in range(bench.stops):
        for dst_stop in range(bench.stops):
            for ring in (CTRL, DATA):
                if src_stop == dst_stop:
                    pairs = [(s, d) for s in range(ENDPOINTS) for d in range(ENDPOINTS)]
                else:
                    pairs = [(rotation % ENDPOINTS, rotation // ENDPOINTS % ENDPOINTS)]
                    rotation += 1
                for src_ep, dst_ep in pairs:
                    lane = bench.rng.choice(RING_LANES[ring])
                    port = bench.port(src_stop, lane, src_ep)
                    bench.offer(port, dst_stop, dst_ep)
                    mark = bench.offers[port].mark
                    offered = bench.cycle + 1
                    for _ in range(2 * bench.stops):
                        await bench.step()
                        if mark not in bench.outstanding and bench.offers[port] is None:
                            break
                    _, hops = route(bench.stops, src_stop, dst_stop)
                    if mark in bench.outstanding or bench.offers[port] is not None:
                        bench.error(f"flit {mark} not delivered at zero load")
                        continue
                    latency = bench.cycle - offered
                    measured.setdefault(hops, set()).add(latency)
                    if latency != max(hops, 1):
                        bench.error(f"zero-load flit over {hops} hops took {latency} cycles")
    for hops in sorted(measured):
        dut._log.info("zero load, %d hops: %s cycles from valid to ejection",
                      hops, sorted(measured[hops]))
    assert set(measured) == set(range(bench.stops // 2 + 1)), "some hop counts never measured"
    bench.finish()


@cocotb.test()
async def test_lane_priority(dut):
    """All lanes of all endpoints of one stop offer to one far endpoint at once."""
    bench = await start(dut, seed=12)
    stop = 1
    dst_stop = (stop + 1) % bench.stops
    accepted = []

    def record(bench_ready_before):
        for port in bench_ready_before:
            if bench.offers[port] is None:
                _, lane, endpoint = bench.split(port)
                accepted.append((bench.cycle, LANE_NAMES[lane], endpoint))

    # Control ring: one flit per lane and endpoint
    ports = [bench.port(stop, lane, ep) for lane in (REQ, SNP, RSP) for ep in range(ENDPOINTS)]
    for port in ports:
        bench.offer(port, dst_stop, 0)
    start_cycle = bench.cycle + 1
    for _ in range(12):
        waiting = [p for p in ports if bench.offers[p] is not None]
        await bench.step()
        record(waiting)
    order = [(cycle - start_cycle, lane, ep) for cycle, lane, ep in accepted]
    expected = [(0, "RSP", 0), (1, "RSP", 1), (2, "RSP", 2), (3, "SNP", 0), (4, "SNP", 1),
                (5, "SNP", 2), (6, "REQ", 0), (7, "REQ", 1), (8, "REQ", 2)]
    dut._log.info("control ring order: %s", order)
    assert order == expected, f"control lane order {order}"
    await bench.drain(4 * bench.stops)

    # Data ring: DAT offered back to back from every endpoint, one MIG flit per endpoint
    accepted.clear()
    dat_ports = [bench.port(stop, DAT, ep) for ep in range(ENDPOINTS)]
    mig_ports = [bench.port(stop, MIG, ep) for ep in range(ENDPOINTS)]
    for port in mig_ports:
        bench.offer(port, dst_stop, 1)
    start_cycle = bench.cycle + 1
    for _ in range(10):
        for port in dat_ports:
            if bench.offers[port] is None:
                bench.offer(port, dst_stop, 2)
        waiting = [p for p in dat_ports + mig_ports if bench.offers[p] is not None]
        await bench.step()
        record(waiting)
    order = [(cycle - start_cycle, lane, ep) for cycle, lane, ep in accepted]
    dut._log.info("data ring order: %s", order)
    mig_cycles = [cycle for cycle, lane, _ in order if lane == "MIG"]
    assert [lane for _, lane, _ in order[:MIG_AGE_CYCLES]] == ["DAT"] * MIG_AGE_CYCLES, order
    assert mig_cycles == [MIG_AGE_CYCLES, MIG_AGE_CYCLES + 1, MIG_AGE_CYCLES + 2], order
    assert len(order) == 10, "a free slot went unused"
    await bench.drain(4 * bench.stops)
    bench.finish()


@cocotb.test()
async def test_random_traffic(dut):
    """Light, medium and saturating random traffic with resets in mid-traffic."""
    bench = await start(dut, seed=13)
    for load in (0.05, 0.3, 1.0):
        await bench.run(1500, uniform_traffic(load))
        await bench.reset(1 + bench.rng.randrange(3))
        if not any(bench.offers):
            uniform_traffic(0.5)(bench)
        await bench.step()
        assert bench.first_cycle_accepts > 0, "nothing accepted in the first cycle after reset"
        bench.first_cycle_accepts = 0
    await bench.run(1500, uniform_traffic(0.6))
    await bench.drain(20 * wait_bound(bench.stops))
    dut._log.info("accepted %d, ejected %d, worst wait ring %d local %d, latencies %s",
                  bench.accepted_count, bench.ejected_count, bench.max_wait["ring"],
                  bench.max_wait["local"], {h: sorted(v) for h, v in sorted(bench.latency.items())})
    bench.finish()
    endpoints = bench.stops * ENDPOINTS
    assert len(bench.pairs) == 2 * endpoints * endpoints, \
        f"only {len(bench.pairs)} of {2 * endpoints * endpoints} ring and endpoint pairs delivered"
    assert bench.max_wait["ring"] <= wait_bound(bench.stops), f"ring wait {bench.max_wait['ring']}"


def victim_traffic(victim):
    """Saturate the links into one victim stop with flits that pass it.

    The stop before the victim sends everything two hops clockwise, so every
    slot reaching the victim is full and the victim's own one-hop flits can
    only get out through a reservation. Where two hops counter-clockwise is the
    short way, the stop after the victim does the same on that side.
    """
    def traffic(bench):
        rng = bench.rng
        stops = bench.stops
        flows = [((victim - 1) % stops, (victim + 1) % stops), (victim, (victim + 1) % stops)]
        if 4 < stops:
            flows += [((victim + 1) % stops, (victim - 1) % stops), (victim, (victim - 1) % stops)]
        for source, destination in flows:
            for lane in range(LANES):
                for endpoint in range(ENDPOINTS):
                    port = bench.port(source, lane, endpoint)
                    if bench.offers[port] is None:
                        bench.offer(port, destination, rng.randrange(ENDPOINTS))
    return traffic


@cocotb.test()
async def test_starvation(dut):
    """A stop whose incoming links are always full still gets its flits out."""
    bench = await start(dut, seed=14)
    bound = wait_bound(bench.stops)
    for victim in (1, bench.stops - 1):
        await bench.run(1500, victim_traffic(victim))
        await bench.reset(2)
        await bench.run(500, victim_traffic(victim))
        await bench.drain(20 * bound)
    dut._log.info("victim traffic: accepted %d, worst wait ring %d local %d (bound %d), "
                  "reserved slot-cycles seen %d", bench.accepted_count, bench.max_wait["ring"],
                  bench.max_wait["local"], bound, bench.marks_seen)
    bench.finish()
    assert bench.marks_seen > 0, "no slot was ever reserved"
    assert bench.max_wait["ring"] <= bound, f"ring injection waited {bench.max_wait['ring']}"


@cocotb.test()
async def test_far_saturation(dut):
    """Every port offers to the far side of the ring on every cycle."""
    bench = await start(dut, seed=16)
    await bench.run(3000, far_traffic(1.0))
    await bench.reset(1)
    await bench.run(1000, far_traffic(1.0))
    await bench.drain(20 * wait_bound(bench.stops))
    bound = wait_bound(bench.stops)
    dut._log.info("far saturation: accepted %d, worst wait ring %d local %d (bound %d), "
                  "reserved slot-cycles seen %d", bench.accepted_count, bench.max_wait["ring"],
                  bench.max_wait["local"], bound, bench.marks_seen)
    bench.finish()
    assert bench.max_wait["ring"] <= bound, f"ring injection waited {bench.max_wait['ring']}"
    assert bench.max_wait["local"] <= bound, f"bypass injection waited {bench.max_wait['local']}"


@cocotb.test()
async def test_mixed_saturation(dut):
    """Saturating traffic with a mix of local, near and far destinations."""
    bench = await start(dut, seed=15)
    far = far_traffic(1.0)
    near = uniform_traffic(1.0)

    def traffic(bench):
        if bench.cycle % 200 < 100:
            far(bench)
        else:
            near(bench)

    await bench.run(4000, traffic)
    await bench.drain(20 * wait_bound(bench.stops))
    bound = wait_bound(bench.stops)
    dut._log.info("mixed saturation: accepted %d, worst wait ring %d local %d (bound %d)",
                  bench.accepted_count, bench.max_wait["ring"], bench.max_wait["local"], bound)
    bench.finish()
    assert bench.max_wait["ring"] <= bound, f"ring injection waited {bench.max_wait['ring']}"
    assert bench.max_wait["local"] <= bound, f"bypass injection waited {bench.max_wait['local']}"
