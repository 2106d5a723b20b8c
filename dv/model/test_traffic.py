"""Traffic plans and pass comparison of the swap latency measurement, on hand-made passes."""

import itertools

from model import RD_SHARED, WRITEBACK, Request
from model.traffic import (LOAD, STORE, Served, bank_load, compare_passes, first_difference, fingerprint,
                           held_phases, most_outstanding, operations, picks_per_request, plan_traffic)

PAGE = 0x5A3C0320
OTHER = 0x5A3C0321


def served(key, page, accepted, granted, miss=False, planned=None):
    planned = accepted if planned is None else planned
    return Served(key, page << 12, LOAD, planned, planned, accepted, granted, miss)


def test_plan_is_fixed_by_its_seed_and_meets_its_rate():
    pages = {0: [PAGE, OTHER]}
    lines = {page: [page << 12 | line << 6 for line in range(16)] for page in pages[0]}

    def plan(seed):
        cold = {0: ((0x70000000 << 12) + (line << 6) for line in itertools.count())}
        return plan_traffic(seed, [0, 1], 4000, pages, lines, {0: 0.5}, 0.5, cold=0.5, cold_lines=cold)

    first, second = plan(3), plan(3)
    assert first == second and plan(4) != first
    entries = [entry for core in first.values() for entry in core]
    stores = sum(1 for entry in entries if entry.kind == STORE)
    cold = [entry for entry in entries if entry.address >> 12 >= 0x70000000]
    # Operations per request 1 + 2 x 0.5 + 0.5 = 2.5, so 0.5 per cycle needs 0.2 requests per cycle
    assert abs(len(entries) / 4000 - 0.2) < 0.02
    assert abs(stores / len(entries) - 0.5) < 0.05 and abs(len(cold) / len(entries) - 0.5) < 0.05
    assert len({entry.address for entry in cold}) == len(cold)
    assert all(a.cycle <= b.cycle for core in first.values() for a, b in zip(core, core[1:]))


def test_plan_rate_in_lane_d_picks():
    pages = {0: [PAGE, OTHER]}
    lines = {page: [page << 12 | line << 6 for line in range(16)] for page in pages[0]}
    cold = {0: ((0x70000000 << 12) + (line << 6) for line in itertools.count())}
    per_request = picks_per_request(0.5, 0.25)
    plan = plan_traffic(5, [0, 1], 4000, pages, lines, {0: 0.5}, 0.5, cold=0.25, cold_lines=cold,
                        per_request=per_request)
    # 1 x 0.5 + 3 x 0.5 + 2 x 0.25 = 2.5 picks per request, so 0.5 per cycle needs 0.2 requests per cycle
    assert per_request == 2.5
    entries = [entry for core in plan.values() for entry in core]
    assert abs(len(entries) / 4000 - 0.2) < 0.015


def test_load_counts_fills_and_writeback_data():
    hit = Request(0, 1, RD_SHARED, PAGE << 6, 0, accepted=10)
    miss = Request(0, 2, RD_SHARED, OTHER << 6, 0, accepted=11, miss=True)
    writeback = Request(1, 3, WRITEBACK, PAGE << 6 | 1, 0, accepted=12)
    late = Request(1, 4, RD_SHARED, PAGE << 6 | 2, 0, accepted=40)
    assert [operations(r) for r in (hit, miss, writeback)] == [1, 2, 2]
    load = bank_load([hit, miss, writeback, late], lambda line: (line >> 6) & 3, 0, 20)
    assert load == {0: 3 / 20, 1: 2 / 20}


def test_identical_passes_have_no_difference():
    one = [Request(0, 1, RD_SHARED, 5, 100, 101, 120), Request(1, 2, RD_SHARED, 6, 100, 102, 121)]
    two = [Request(1, 2, RD_SHARED, 6, 200, 202, 221), Request(0, 1, RD_SHARED, 5, 200, 201, 220)]
    assert first_difference(fingerprint(one, 100), fingerprint(two, 200)) is None
    two[0].granted += 1
    assert first_difference(fingerprint(one, 100), fingerprint(two, 200)) is not None


def test_compare_splits_page_other_and_evicted():
    baseline = {(0, 0): served((0, 0), PAGE, 100, 120), (0, 1): served((0, 1), OTHER, 100, 115),
                (0, 2): served((0, 2), OTHER, 105, 125), (0, 3): served((0, 3), OTHER, 300, 310),
                (0, 4): served((0, 4), OTHER, 110, 120)}
    swap = {(0, 0): served((0, 0), PAGE, 100, 350), (0, 1): served((0, 1), OTHER, 100, 130),
            (0, 2): served((0, 2), OTHER, 105, 124), (0, 3): served((0, 3), OTHER, 300, 400),
            (0, 4): served((0, 4), OTHER, 110, 190, miss=True)}
    figures = compare_passes(swap, baseline, (90, 200), {PAGE}, [1], lambda page: 1, 300, 8)
    assert figures["page_requests"] == 1 and figures["page_serve_max"] == 250 and figures["page_over_limit"] == 0
    assert figures["other_requests"] == 2 and figures["other_gain_max"] == 15 and figures["other_over_limit"] == 1
    assert figures["evicted_requests"] == 1 and figures["evicted_serve_max"] == 80
    phases = held_phases(swap, baseline, (90, 200), {PAGE})
    assert phases == {"held_requests": 1, "first_held_arrival": 100, "first_held_answer": 350,
                      "last_held_answer": 350}


def test_most_outstanding_counts_overlap():
    requests = [served((0, k), PAGE, 100 + k, 200 + k) for k in range(5)] + [served((1, 0), PAGE, 210, 220)]
    assert most_outstanding(requests, {PAGE}, (0, 1000)) == 5
