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
    """Longest wait the arbitration allows for a queue head under saturation.

    A flit is aged after at most STARVE_CYCLES. A stop without a free slot
    starts reserving after STARVE_CYCLES and then gets a slot at least once
    per two trips round the ring (one to find an unreserved flit to mark, one
    for the mark to come back). An aged flit loses to at most the other eight
    candidates of its ring in the aged round robin.
    """
    return 2 * STARVE_CYCLES + (3 * ENDPOINTS + 1) * 2 * num_stops


def bypass_bound(num_stops):
    """Longest wait of a bypass head whose endpoint gets a ring flit from both sides every cycle.

    The stop counts STARVE_CYCLES, then marks the next slot leaving in each
    direction. A mark comes home empty after num_stops cycles and frees one
    ejection slot, and while heads wait the next mark follows one cycle later.
    A head shares the freed slots with at most two others for its endpoint.
    """
    return STARVE_CYCLES + 1 + 3 * (num_stops + 2)


class Offer:
    __slots__ = ("dst", "mark", "present")

    def __init__(self, dst, mark, present):
        self.dst = dst
        self.mark = mark
        self.present = present


class Flit:
    __slots__ = ("src", "dst", "lane", "direction", "hops", "accepted", "offered",
                 "mark", "head_since", "due")

    def __init__(self, src, dst, lane, direction, hops, accepted, offered, mark):
        self.src = src
        self.dst = dst
        self.lane = lane
        self.direction = direction
        self.hops = hops
        self.accepted = accepted
        self.offered = offered
        self.mark = mark
        self.head_since = None
        self.due = None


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
        self.queues = {}
        self.due = {}
        self.eject_log = []
        self.errors = []
        self.accepted_count = 0
        self.ejected_count = 0
        self.latency = {}
        self.pairs = set()
        self.max_wait = {"ring": 0, "local": 0}
        self.max_offer_wait = 0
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

    def queue(self, port):
        return self.queues.setdefault(port, deque())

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
        missed = self.due.pop(self.cycle, None)
        if missed:
            self.error(f"flits {sorted(missed)} not delivered in their cycle")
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
        self.queues.clear()
        self.due.clear()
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

    # Arbitration model. Every offer port feeds a two-entry injection queue,
    # and the queue heads compete for the ring slots and the ejection slots.
    def aged(self, port):
        _, lane, _ = self.split(port)
        return self.cycle - self.queue(port)[0].head_since >= AGE_LIMIT[lane]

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

    def take(self, port, delay, kind):
        """Remove a head from its queue; it must leave the ring after delay cycles."""
        queue = self.queue(port)
        flit = queue.popleft()
        if queue:
            queue[0].head_since = self.cycle + 1
        flit.due = self.cycle + delay
        self.due.setdefault(flit.due, set()).add(flit.mark)
        self.max_wait[kind] = max(self.max_wait[kind], self.cycle - flit.head_since)
        self.max_offer_wait = max(self.max_offer_wait, self.cycle - flit.offered)

    def check_arbitration(self, ready, links):
        expected_ready = 0
        for port in range(self.ports):
            if len(self.queue(port)) < 2:
                expected_ready |= 1 << port
        if ready != expected_ready:
            diff = ready ^ expected_ready
            details = []
            for port in range(self.ports):
                if (diff >> port) & 1:
                    stop, lane, endpoint = self.split(port)
                    details.append(f"stop {stop} {LANE_NAMES[lane]} ep {endpoint} "
                                   f"ready {(ready >> port) & 1} queued {len(self.queue(port))}")
            self.error("ready differs from the queue model: " + "; ".join(details[:6]))

        for stop in range(self.stops):
            for ring in (CTRL, DATA):
                count = len(RING_LANES[ring]) * ENDPOINTS
                by_route = {CW: [], CCW: [], LOCAL: []}
                for lane in RING_LANES[ring]:
                    for endpoint in range(ENDPOINTS):
                        port = self.port(stop, lane, endpoint)
                        queue = self.queue(port)
                        if queue:
                            by_route[queue[0].direction].append(port)

                ring_ejects = set()
                taken = []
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
                        self.advance(self.ring_pointer, key, winner, count)
                        taken.append((winner, self.queue(winner)[0].hops, "ring"))

                # Bypass heads take the ejection slots the ring leaves free
                for dst_port in range(ENDPOINTS):
                    free = sum((dst_port, d) not in ring_ejects for d in (CW, CCW))
                    candidates = [p for p in by_route[LOCAL] if self.queue(p)[0].dst & 3 == dst_port]
                    if not candidates or not free:
                        continue
                    key = (stop, ring, dst_port)
                    pointers = self.local_pointer.get(key, (0, 0))
                    chosen = sorted(candidates, key=lambda p: self.order_key(p, pointers, count))[:free]
                    self.advance(self.local_pointer, key, chosen[-1], count)
                    taken.extend((port, 0, "local") for port in chosen)

                for port, delay, kind in taken:
                    self.take(port, delay, kind)

    # Handshakes
    def accept(self, ready):
        if self.just_released and ready & self.offered_mask():
            self.first_cycle_accepts += bin(ready & self.offered_mask()).count("1")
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
            flit = Flit(src, offer.dst, lane, direction, hops, self.cycle, offer.present, offer.mark)
            queue = self.queue(port)
            if not queue:
                flit.head_since = self.cycle + 1
            queue.append(flit)
            self.outstanding[offer.mark] = flit
            self.order.setdefault((src, offer.dst, lane), deque()).append(offer.mark)
            self.accepted_count += 1
            self.offers[port] = None

    def offered_mask(self):
        mask = 0
        for port, offer in enumerate(self.offers):
            if offer is not None:
                mask |= 1 << port
        return mask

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
            due = self.due.get(self.cycle, set())
            if mark not in due:
                self.error(f"{where}: flit {mark} delivered in cycle {self.cycle}, "
                           f"expected {flit.due}")
                if flit.due in self.due:
                    self.due[flit.due].discard(mark)
            due.discard(mark)
            self.eject_log.append((self.cycle, mark, flit))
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
    Between stops the endpoint pair rotates through all nine. A flit spends
    one cycle in its injection queue, then one cycle per hop, and a bypass
    flit leaves the cycle after it was offered.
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
                    if latency != hops + 1:
                        bench.error(f"zero-load flit over {hops} hops took {latency} cycles")
    for hops in sorted(measured):
        dut._log.info("zero load, %d hops: %s cycles from valid to ejection",
                      hops, sorted(measured[hops]))
    assert set(measured) == set(range(bench.stops // 2 + 1)), "some hop counts never measured"
    bench.finish()


@cocotb.test()
async def test_lane_priority(dut):
    """All lanes of all endpoints of one stop offer to one far endpoint at once.

    The injection queues take every flit at once, and the order of the
    injections is read from the ejections one hop further on.
    """
    bench = await start(dut, seed=12)
    stop = 1
    dst_stop = (stop + 1) % bench.stops

    def injection_order(first_log):
        entries = bench.eject_log[first_log:]
        first = entries[0][0]
        return [(cycle - first, LANE_NAMES[flit.lane], flit.src & 3) for cycle, _, flit in entries]

    # Control ring: one flit per lane and endpoint
    ports = [bench.port(stop, lane, ep) for lane in (REQ, SNP, RSP) for ep in range(ENDPOINTS)]
    for port in ports:
        bench.offer(port, dst_stop, 0)
    first_log = len(bench.eject_log)
    await bench.step()
    assert not any(bench.offers[p] for p in ports), "an empty injection queue refused a flit"
    await bench.drain(4 * bench.stops)
    order = injection_order(first_log)
    expected = [(0, "RSP", 0), (1, "RSP", 1), (2, "RSP", 2), (3, "SNP", 0), (4, "SNP", 1),
                (5, "SNP", 2), (6, "REQ", 0), (7, "REQ", 1), (8, "REQ", 2)]
    dut._log.info("control ring order: %s", order)
    assert order == expected, f"control lane order {order}"

    # Data ring: DAT offered back to back from every endpoint, one MIG flit per endpoint
    dat_ports = [bench.port(stop, DAT, ep) for ep in range(ENDPOINTS)]
    mig_ports = [bench.port(stop, MIG, ep) for ep in range(ENDPOINTS)]
    for port in mig_ports:
        bench.offer(port, dst_stop, 1)
    first_log = len(bench.eject_log)
    for _ in range(12):
        for port in dat_ports:
            if bench.offers[port] is None:
                bench.offer(port, dst_stop, 2)
        await bench.step()
    await bench.drain(4 * bench.stops)
    order = [entry for entry in injection_order(first_log) if entry[0] < 10]
    dut._log.info("data ring order: %s", order)
    mig_cycles = [cycle for cycle, lane, _ in order if lane == "MIG"]
    assert [lane for _, lane, _ in order[:MIG_AGE_CYCLES]] == ["DAT"] * MIG_AGE_CYCLES, order
    assert mig_cycles == [MIG_AGE_CYCLES, MIG_AGE_CYCLES + 1, MIG_AGE_CYCLES + 2], order
    assert [cycle for cycle, _, _ in order] == list(range(10)), "a free slot went unused"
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


def bypass_flood(victim, target):
    """Both neighbours of the victim send to one of its endpoints on every lane."""
    def traffic(bench):
        for source in ((victim - 1) % bench.stops, (victim + 1) % bench.stops):
            for lane in range(LANES):
                for endpoint in range(ENDPOINTS):
                    port = bench.port(source, lane, endpoint)
                    if bench.offers[port] is None:
                        bench.offer(port, victim, target)
    return traffic


@cocotb.test()
async def test_bypass_starvation(dut):
    """Bypass flits get out while both ring directions eject to their endpoint every cycle."""
    bench = await start(dut, seed=17)
    victim, target = 1, 0
    flood = bypass_flood(victim, target)
    bound = bypass_bound(bench.stops)
    await bench.run(4 * bench.stops, flood)

    # Bypass flits from the two other endpoints, three each on each ring
    senders = [bench.port(victim, lane, endpoint) for lane in (REQ, DAT) for endpoint in (1, 2)]
    remaining = {port: 3 for port in senders}
    marks = {}
    flood_start = bench.cycle
    flood_cycles = 12 * bound

    def traffic(bench):
        flood(bench)
        for port in senders:
            if bench.offers[port] is None and remaining[port]:
                bench.offer(port, victim, target)
                marks[bench.offers[port].mark] = bench.cycle + 1
                remaining[port] -= 1

    first_log = len(bench.eject_log)
    await bench.run(flood_cycles, traffic)
    flood_end = bench.cycle

    # Both directions must really have ejected to the target in nearly every
    # cycle of the flood, or the test shows nothing
    ring_ejections = {}
    delivered = {}
    for cycle, mark, flit in bench.eject_log[first_log:]:
        if mark in marks:
            delivered[mark] = cycle
        elif flit.dst == victim * 4 + target:
            key = (cycle, RING_OF_LANE[flit.lane])
            ring_ejections[key] = ring_ejections.get(key, 0) + 1
    both = sum(count == 2 for count in ring_ejections.values())
    dut._log.info("bypass flood: both ring slots used in %d of %d ring-cycles, bypass flits "
                  "delivered %d of %d, waits %s (bound %d)", both, 2 * flood_cycles,
                  len(delivered), len(marks),
                  sorted(delivered[m] - marks[m] for m in delivered), bound)
    assert both >= 0.9 * 2 * flood_cycles, "the flood left ejection slots free"
    late = [m for m in marks if m not in delivered]
    assert not late, f"{len(late)} bypass flits not delivered in {flood_cycles} flooded cycles"
    assert len(marks) == 4 * 3, "not every bypass flit was offered during the flood"
    assert bench.max_wait["local"] <= bound, f"bypass head waited {bench.max_wait['local']}"
    assert flood_end - flood_start == flood_cycles
    await bench.drain(20 * wait_bound(bench.stops))
    bench.finish()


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
