"""Open-loop traffic plans and the pass comparison of the swap latency measurement."""

import random
from collections import namedtuple

from .coherence import WRITEBACK

LOAD = "load"
STORE = "store"

# Tag pipeline passes that a store costs the bank it lives in: the read
# unique, and the writeback and its data once the L1 drops the line
STORE_OPERATIONS = 3

# Lane-D picks that a request costs the bank where its line lives: the
# request, for a store also the writeback and the tracker pass of its data,
# and for a miss the fill and a tracker pass
LOAD_PICKS = 1
STORE_PICKS = 3
FILL_PICKS = 2

Planned = namedtuple("Planned", "cycle core kind address page_request")
Served = namedtuple("Served", "key address kind planned issued accepted granted miss")


def operations_per_request(stores, misses=0.0):
    return (1 - stores) + STORE_OPERATIONS * stores + misses


def picks_per_request(stores, misses=0.0):
    return (1 - stores) * LOAD_PICKS + stores * STORE_PICKS + misses * FILL_PICKS


def plan_traffic(seed, cores, cycles, bank_pages, lines, bank_loads, stores, page_lines=(), page_rate=0.0,
                 page_stores=0.0, cold=0.0, cold_lines=None, per_request=None):
    """Per-core lists of requests, each at a planned cycle from the start of the traffic.

    bank_loads gives, per bank, the tag pipeline operations per cycle that
    the other pages' requests should bring it, spread evenly over the cores
    and over the bank's pages in bank_pages. lines gives the line addresses
    of each page that the traffic uses. A share cold of those requests goes
    instead to the next line of cold_lines[bank], which no request has used
    before, so that it misses. Every core also asks for a line of
    page_lines with probability page_rate in every cycle. per_request is
    what one request costs a bank in the unit of bank_loads, by default the
    operations that the ports show.
    """
    rng = random.Random(seed)
    if per_request is None:
        per_request = operations_per_request(stores, cold)
    rates = [(bank, load / (len(cores) * per_request)) for bank, load in sorted(bank_loads.items())]
    plan = {core: [] for core in cores}
    for cycle in range(cycles):
        for core in cores:
            for bank, rate in rates:
                if rng.random() < rate:
                    page = rng.choice(bank_pages[bank])
                    address = rng.choice(lines[page])
                    if cold and rng.random() < cold:
                        address = next(cold_lines[bank])
                    kind = STORE if rng.random() < stores else LOAD
                    plan[core].append(Planned(cycle, core, kind, address, False))
            if page_lines and rng.random() < page_rate:
                kind = STORE if rng.random() < page_stores else LOAD
                plan[core].append(Planned(cycle, core, kind, rng.choice(page_lines), True))
    return plan


def operations(request):
    """Tag pipeline passes of one request as the ports show it.

    A request takes one pass, a miss one more for its fill, and a writeback
    one more for its data. Snoop answers, completion acks and retries are
    not seen and not counted, so the figure is a lower bound.
    """
    count = 1
    if request.miss:
        count += 1
    if request.op == WRITEBACK:
        count += 1
    return count


def bank_load(requests, bank_of_line, start, cycles):
    """Operations per cycle at every bank for the requests taken in [start, start + cycles)."""
    counts = {}
    if not cycles:
        return counts
    for request in requests:
        if start <= request.accepted < start + cycles:
            bank = bank_of_line(request.line)
            counts[bank] = counts.get(bank, 0) + operations(request)
    return {bank: count / cycles for bank, count in counts.items()}


def fingerprint(requests, start):
    """Every request of a pass with its cycles counted from the traffic start, in a fixed order."""
    return sorted((r.core, r.op, r.line, r.issued - start, r.accepted - start, r.granted - start, r.miss)
                  for r in requests)


def first_difference(first, second):
    """The first entry in which two fingerprints differ, or None when they are identical."""
    for one, two in zip(first, second):
        if one != two:
            return one, two
    if len(first) != len(second):
        return f"{len(first)} requests", f"{len(second)} requests"
    return None


def relative(served):
    """A request's issue, handshake and answer counted from its planned cycle, and its path."""
    planned = served.planned
    return served.issued - planned, served.accepted - planned, served.granted - planned, served.miss


def serve_time(served):
    return served.granted - served.accepted


def compare_passes(swap, baseline, window, swapped_pages, banks, bank_of_page, limit_serve, limit_gain):
    """Figures of one pass with a swap against the pass without it.

    swap and baseline map a request key to its Served record. Requests taken
    in the swap pass within window (first and last cycle) count. Those to a
    swapped page are bounded by limit_serve. Those to other pages living in
    banks are compared with the same request of the baseline when both took
    the same path, and a request that hit there and missed here is counted
    as one to a line the swap evicted.
    """
    first, last = window
    page_times = []
    gains = []
    wait_gains = []
    evicted = []
    path_changed = 0
    missing = 0
    for key, request in swap.items():
        if request.granted < 0 or not first <= request.accepted <= last:
            continue
        page = request.address >> 12
        if page in swapped_pages:
            page_times.append(serve_time(request))
            continue
        if bank_of_page(page) not in banks:
            continue
        before = baseline.get(key)
        if before is None or before.granted < 0:
            missing += 1
            continue
        if before.miss != request.miss:
            if request.miss:
                evicted.append(serve_time(request))
            else:
                path_changed += 1
            continue
        gains.append(serve_time(request) - serve_time(before))
        wait_gains.append((request.accepted - request.planned) - (before.accepted - before.planned))
    figures = {
        "page_requests": len(page_times),
        "page_serve_max": max(page_times, default=None),
        "page_over_limit": sum(1 for time in page_times if time > limit_serve),
        "other_requests": len(gains),
        "other_gain_max": max(gains, default=None),
        "other_gain_mean": round(sum(gains) / len(gains), 2) if gains else None,
        "other_over_limit": sum(1 for gain in gains if gain > limit_gain),
        "other_port_wait_gain_max": max(wait_gains, default=None),
        "evicted_requests": len(evicted),
        "evicted_serve_max": max(evicted, default=None),
        "path_changed": path_changed,
        "not_in_baseline": missing,
    }
    return figures


def held_phases(swap, baseline, window, swapped_pages, hold=8):
    """Cycles at which the swapped pages' requests were held, as the ports show it.

    A request to a swapped page counts as held when it took more than hold
    cycles longer than in the baseline. Gives the first such request's
    arrival, the first answer to a held request and the last one.
    """
    first, last = window
    held = [request for key, request in swap.items()
            if request.granted >= 0 and first <= request.accepted <= last
            and request.address >> 12 in swapped_pages and key in baseline
            and serve_time(request) - serve_time(baseline[key]) > hold]
    if not held:
        return {"held_requests": 0}
    return {
        "held_requests": len(held),
        "first_held_arrival": min(request.accepted for request in held),
        "first_held_answer": min(request.granted for request in held),
        "last_held_answer": max(request.granted for request in held),
    }


def most_outstanding(requests, pages, window):
    """The most requests to pages taken and not yet answered at one time within window."""
    first, last = window
    events = []
    for request in requests:
        if request.granted < 0 or request.address >> 12 not in pages:
            continue
        if request.granted < first or request.accepted > last:
            continue
        events.append((request.accepted, 1))
        events.append((request.granted, -1))
    count = 0
    most = 0
    for _, step in sorted(events):
        count += step
        most = max(most, count)
    return most
