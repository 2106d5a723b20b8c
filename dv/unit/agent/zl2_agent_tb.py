"""zl2_agent tests: latency at zero load, credits, remap lookups and map updates, random traffic."""

import os
import random

import cocotb
from cocotb.triggers import Timer
from zl2_agent_bench import AgentBench, Knobs, check
from zl2_agent_model import OP_RD_SHARED, OP_RD_UNIQUE, OP_UPGRADE, identity

SEED = int(os.environ.get("AGENT_SEED", "1"))


def quiet_knobs(**values):
    """No background traffic and no backpressure, for directed sequences."""
    knobs = Knobs(request=0.0, hint=0.0, snoop=0.0, update=0.0, retry=0.0, error=0.0,
                  bank_delay=(0, 0), credit_delay=(0, 0), answer_delay=(0, 0),
                  eject_slots=(2,), snoop_answer_delay=(0, 0), sweep_cycles=(3, 3))
    knobs.ready = {name: 1.0 for name in knobs.ready}
    for name, value in values.items():
        setattr(knobs, name, value)
    return knobs


async def started(dut, knobs, cycles, seed_offset):
    bench = AgentBench(dut, random.Random(SEED * 1000 + seed_offset), knobs)
    await bench.start(cycles)
    await bench.run_until(lambda: bench.init_done and bench.presenting is None, 200)
    await bench.run_until(bench.quiet, 200)
    return bench


async def issue(bench, request):
    """Present one request and return it once the agent has taken it."""
    check(request is not None, "no free id")
    check(bench.presenting is None, "a request is already on s_req")
    bench.presenting = request
    await bench.run_until(lambda: request.accept_cycle is not None, 100)
    return request


def local_page(bench, bank):
    return next(page for page in bench.pages if page & bench.cfg.bank_mask == bank)


@cocotb.test()
async def zero_load_latency(dut):
    """Accept to injection and RD_DATA to m_rdat each take one cycle, hit or miss in the remap cache."""
    bench = await started(dut, quiet_knobs(), 3000, 1)
    cfg = bench.cfg
    local_bank = 2 * cfg.cluster

    # Remap cache miss to the cluster's own bank
    page = local_page(bench, local_bank)
    request = await issue(bench, bench.new_request(core=0, op=OP_RD_SHARED, page=page))
    await bench.run_until(bench.quiet, 100)
    check(request.first_seen[0] - request.accept_cycle == 1,
          f"accept to injection took {request.first_seen[0] - request.accept_cycle} cycles")
    check(request.sent_cpn == identity(page), "miss did not use the identity CPN")
    check(request.rdat_seen[0] - request.arrival[0] == 1,
          f"RD_DATA to first beat took {request.rdat_seen[0] - request.arrival[0]} cycles")
    last_flit = 1 if cfg.flits_per_line == 2 else 0
    expected_last = max(request.arrival[last_flit] + 1, request.rdat_seen[0] + 1)
    check(request.rdat_seen[1] == expected_last,
          f"second beat at {request.rdat_seen[1]}, expected {expected_last}")

    # Beat 0 is forwarded before beat 1 arrives
    if cfg.flits_per_line == 2:
        bench.knobs.answer_delay = (0, 0)
        request = await issue(bench, bench.new_request(core=1, op=OP_RD_UNIQUE, page=page))
        await bench.run_until(lambda: request.data is not None, 50)
        beat_one = [item for item in bench.data_queue if (item[1] >> cfg.data_layout["beat"][0]) & 1]
        for item in beat_one:
            item[0] += 6
        await bench.run_until(bench.quiet, 100)
        check(request.rdat_seen[0] - request.arrival[0] == 1, "first beat not forwarded alone")
        check(request.rdat_seen[0] < request.arrival[1], "first beat waited for the second")

    # Remap cache hit: a hint fills the cache, and the request still injects in one cycle
    hit_page = local_page(bench, (local_bank + 1) & cfg.bank_mask)
    frame = (3 << 8) | ((local_bank + 1) & cfg.bank_mask) | 0x40
    bench.fwd[hit_page] = frame
    bench.hint_presenting = (0, hit_page)
    await bench.run_until(lambda: bench.remap.current(0, hit_page) == frame, 100)
    await bench.run(20)
    request = await issue(bench, bench.new_request(core=0, op=OP_RD_SHARED, page=hit_page))
    await bench.run_until(bench.quiet, 100)
    check(request.sent_cpn == frame, f"hit sent to {request.sent_cpn:#x}, mapped to {frame:#x}")
    check(request.first_seen[0] - request.accept_cycle == 1, "remap cache hit added a cycle")
    check(request.rdat_seen[0] - request.arrival[0] == 1, "hit data forwarded late")
    dut._log.info("stats %s", {key: value for key, value in bench.stats.items()
                               if not isinstance(value, list)})


@cocotb.test()
async def credits_and_blocking(dut):
    """Two REQ credits per bank, and a bank without credits never holds up another bank."""
    bench = await started(dut, quiet_knobs(), 4000, 2)
    cfg = bench.cfg
    blocked = 1 % cfg.num_banks
    free = 2 % cfg.num_banks
    bench.hold_banks.add(blocked)
    completed = bench.stats["completed"]
    waiting = []
    for _ in range(5):
        waiting.append(await issue(bench, bench.new_request(op=OP_RD_SHARED,
                                                            page=local_page(bench, blocked))))
    await bench.run(10)
    sent = [request for request in waiting if request.state == "in_bank"]
    check(len(sent) == 2, f"{len(sent)} requests sent to a bank with two credits")

    # A request to another bank goes out at once
    request = await issue(bench, bench.new_request(op=OP_UPGRADE, page=local_page(bench, free)))
    await bench.run(3)
    check(request.state != "accepted", "request to a bank with credits waited behind another")
    check(request.first_seen[0] - request.accept_cycle <= 2, "request to a free bank was late")

    # Releasing the bank drains the rest in order of credits
    bench.hold_banks.clear()
    await bench.run_until(bench.quiet, 500)
    check(bench.stats["completed"] == completed + 6, "requests lost")


@cocotb.test()
async def remap_lookups_and_map_updates(dut):
    """Lookups fill the cache, map updates change, install or remove entries, and a lookup
    answered after a map update for its page is dropped."""
    bench = await started(dut, quiet_knobs(), 6000, 3)
    cfg = bench.cfg
    other = (2 * cfg.cluster + 3) & cfg.bank_mask

    # Lookup answered normally: the mapping is installed for that core only
    page_a = bench.pages[5]
    frame_a = (1 << 32) | (0x1234 << 4) | other
    bench.fwd[page_a] = frame_a
    bench.hint_presenting = (1, page_a)
    await bench.run_until(lambda: bench.remap.current(1, page_a) == frame_a, 100)
    await bench.run(20)
    request = await issue(bench, bench.new_request(core=1, op=OP_RD_SHARED, page=page_a))
    check(request.sent_cpn is None or request.sent_cpn == frame_a, "cpn")
    await bench.run_until(bench.quiet, 100)
    check(request.sent_cpn == frame_a, "installed mapping not used")
    request = await issue(bench, bench.new_request(core=0, op=OP_RD_SHARED, page=page_a))
    await bench.run_until(bench.quiet, 100)
    check(request.sent_cpn == identity(page_a), "mapping installed for the wrong core")

    # A hint for a cached page sends nothing
    lookups = bench.stats["lookups"]
    bench.hint_presenting = (1, page_a)
    await bench.run(20)
    check(bench.stats["lookups"] == lookups, "lookup for a page the cache holds")

    # Map update moves the page, rewrites core 1's entry and installs one for
    # core 0, and the agent acks it
    frame_b = (0x777 << 4) | ((other + 1) & cfg.bank_mask)
    update = bench.send_update(5 % cfg.num_banks, page_a, frame_b, force=True)
    await bench.run_until(lambda: not bench.updates, 100)
    check(sorted(update["changed"]) == [0, 1], "update not applied to both caches")
    await bench.run(5)
    request = await issue(bench, bench.new_request(core=1, op=OP_UPGRADE, page=page_a))
    await bench.run_until(bench.quiet, 100)
    check(request.sent_cpn == frame_b, "updated mapping not used")
    request = await issue(bench, bench.new_request(core=0, op=OP_RD_SHARED, page=page_a))
    await bench.run_until(bench.quiet, 100)
    check(request.sent_cpn == frame_b, "mapping of the update not installed for core 0")

    # Map update back to identity removes the entry
    bench.send_update(0, page_a, identity(page_a), force=True)
    await bench.run_until(lambda: not bench.updates, 100)
    await bench.run(5)
    request = await issue(bench, bench.new_request(core=1, op=OP_RD_SHARED, page=page_a))
    await bench.run_until(bench.quiet, 100)
    check(request.sent_cpn == identity(page_a), "identity update did not remove the entry")

    # A map update while the lookup is outstanding drops the answer
    page_c = bench.pages[9]
    bench.hold_lookups = True
    bench.hint_presenting = (0, page_c)
    await bench.run_until(lambda: bench.held_fills, 100)
    frame_c = (0x55 << 4) | other
    bench.send_update(3 % cfg.num_banks, page_c, frame_c, force=True)
    await bench.run_until(lambda: not bench.updates, 100)
    bank, slot = bench.held_fills.pop()
    bench.hold_lookups = False
    bench.answer_lookup(bank, slot, cpn=(0x99 << 4) | other)
    dropped = bench.stats["fills_dropped"]
    await bench.run_until(lambda: not bench.lookups, 100)
    check(bench.stats["fills_dropped"] == dropped + 1, "bench did not see the stale fill")
    await bench.run(20)
    request = await issue(bench, bench.new_request(core=0, op=OP_RD_SHARED, page=page_c))
    await bench.run_until(bench.quiet, 100)
    check(request.sent_cpn == frame_c, "stale remap fill was installed over the map update")


@cocotb.test()
async def retry_uses_current_mapping(dut):
    """A request retried after a map update for its page is sent to the new frame."""
    bench = await started(dut, quiet_knobs(), 3000, 8)
    cfg = bench.cfg
    first_bank = (2 * cfg.cluster + 1) & cfg.bank_mask
    second_bank = (first_bank + 1) & cfg.bank_mask
    page = bench.pages[20]
    first_frame = (0x321 << 4) | first_bank
    second_frame = (0x654 << 4) | second_bank
    bench.fwd[page] = first_frame
    bench.hint_presenting = (0, page)
    await bench.run_until(lambda: bench.remap.current(0, page) == first_frame, 100)
    await bench.run(20)

    bench.hold_banks.add(first_bank)
    request = await issue(bench, bench.new_request(core=0, op=OP_RD_UNIQUE, page=page))
    await bench.run_until(lambda: request.state == "in_bank", 20)
    check(request.sent_cpn == first_frame, "cached mapping not used")
    bench.send_update(0, page, second_frame, force=True)
    await bench.run_until(lambda: not bench.updates, 100)
    await bench.run(5)

    bench.knobs.retry = 1.0
    bench.hold_banks.clear()
    await bench.run_until(lambda: request.state == "retry", 50)
    bench.knobs.retry = 0.0
    await bench.run_until(bench.quiet, 200)
    check(request.sent_cpn == second_frame,
          f"retry sent to {request.sent_cpn:#x}, page now in {second_frame:#x}")


@cocotb.test()
async def snoops_per_bank(dut):
    """Every bank snoops at once, a bank snoops again before its first snoop is answered, and
    credits come back as soon as the cluster takes each snoop."""
    knobs = quiet_knobs(snoop_answer_delay=(10, 14))
    knobs.ready["snp"] = 1.0
    bench = await started(dut, knobs, 4000, 4)
    for bank in range(bench.cfg.num_banks):
        bench.send_snoop(bank)
    await bench.run_until(lambda: all(bench.snoop_credit), 200)
    check(any(snoop.answer != "sent" for snoop in bench.snoops), "snoops answered too early")
    bank = bench.cfg.num_banks - 1
    again = bench.send_snoop(bank)
    check(again is not None, "second snoop not sent")
    await bench.run_until(lambda: again.taken is not None, 100)
    await bench.run_until(bench.quiet, 300)
    check(bench.stats["snoops"] == bench.cfg.num_banks + 1, "snoop count")


async def stray_answer(bench, core, ident):
    """Send one snoop answer that matches no waiting snoop and return how often it was flagged."""
    checker = bench.dut.u_agent_checker
    before = int(checker.stray_count.value)

    # The bench leaves each cycle in the read-only phase
    await Timer(1, unit="ns")
    checker.stray_expected.value = 1
    bench.stray_srsp = (core, ident)
    await bench.run_until(lambda: bench.stray_srsp is None, 20)
    await bench.run(2)
    await Timer(1, unit="ns")
    checker.stray_expected.value = 0
    return int(checker.stray_count.value) - before


@cocotb.test()
async def stray_snoop_answers(dut):
    """An answer whose tag no snoop holds is flagged by the checker, and the snoop that is
    waiting meanwhile is still answered normally."""
    knobs = quiet_knobs(snoop_answer_delay=(40, 40))
    bench = await started(dut, knobs, 3000, 9)
    checker = dut.u_agent_checker
    start_count = int(checker.stray_count.value)

    # No snoop outstanding at all
    for core, ident in ((0, 0), (1, 5), (0, 15), (1, 0x23)):
        flagged = await stray_answer(bench, core, ident)
        check(flagged == 1, f"answer to idle tag {ident:#x} flagged {flagged} times")

    # Tags next to a snoop that is waiting for its answer
    snoop = bench.send_snoop(1 % bench.cfg.num_banks)
    check(snoop is not None, "snoop not sent")
    await bench.run_until(lambda: snoop.taken is not None, 100)
    for ident in ((snoop.ident + 1) & 0xF, (snoop.ident - 1) & 0xF):
        flagged = await stray_answer(bench, snoop.core, ident)
        check(flagged == 1,
              f"answer to tag {ident:#x} beside {snoop.ident:#x} flagged {flagged} times")

    # The real answer still closes the snoop, and nothing else is flagged
    await bench.run_until(bench.quiet, 300)
    check(snoop.answer == "sent" and snoop not in bench.snoops, f"snoop left {snoop.answer}")
    check(int(checker.stray_count.value) == start_count + 6, "a legal answer was flagged")


async def random_traffic(dut, seed_offset, cycles, **values):
    knobs = Knobs(**values)
    bench = AgentBench(dut, random.Random(SEED * 1000 + seed_offset), knobs)
    await bench.start(cycles + 3000)
    await bench.run(cycles)
    bench.knobs.request = 0.0
    bench.knobs.hint = 0.0
    bench.knobs.snoop = 0.0
    bench.knobs.update = 0.0
    bench.knobs.reset = 0.0
    await bench.run_until(bench.quiet, 2500)
    stats = {key: value for key, value in bench.stats.items() if not isinstance(value, list)}
    latencies = bench.stats["inject_latency"]
    ordered = sorted(latencies)
    dut._log.info("stats %s, inject latency min %d median %d p99 %d max %d", stats, ordered[0],
                  ordered[len(ordered) // 2], ordered[len(ordered) * 99 // 100], ordered[-1])
    check(min(latencies) >= 1, "request injected in the cycle it was taken")
    for name in ("completed", "retries", "snoops", "updates", "lookups", "lookups_refused", "wb_data",
                 "remap_hits"):
        check(stats[name] > 0, f"random traffic produced no {name}")
    return bench


@cocotb.test()
async def random_backpressure(dut):
    """Random traffic with backpressure on every handshake."""
    await random_traffic(dut, 5, 12000)


@cocotb.test()
async def random_with_resets(dut):
    """Random traffic with resets in mid-traffic and a request in the first cycle after each."""
    bench = await random_traffic(dut, 6, 12000, reset=0.0008)
    check(bench.stats["resets"] >= 3, "too few resets")


@cocotb.test()
async def random_heavy_load(dut):
    """Heavy load with slow banks, so credits, read buffers and the RSP lane run full."""
    ready = {"rsp": 0.4, "rdat": 0.4, "snp": 0.5, "req": 0.9, "ring_rsp": 0.3, "dat": 0.4,
             "mig": 0.3}
    await random_traffic(dut, 7, 10000, request=0.9, snoop=0.05, update=0.01, hint=0.2,
                         bank_delay=(5, 60), ready=ready)
