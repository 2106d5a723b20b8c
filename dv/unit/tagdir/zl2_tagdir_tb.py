"""Unit tests of zl2_tagdir with modelled remap tables, data array and ring."""

import os

import cocotb

from model.coherence import RD_SHARED, RD_UNIQUE
from zl2_tagdir_bench import Knobs, TagdirBench, check

SEED = int(os.environ.get("ZL2_SEED", "1"))
ERR_ECC = 0
ERR_REMAP = 2


async def started(dut, seed, **knobs):
    bench = TagdirBench(dut, seed, Knobs(**knobs))
    await bench.start()
    await bench.wait_init()
    return bench


def foreign_pages(bench, count):
    """Pages homed in other banks, each swapped into one of this bank's frames."""
    bench.page_offset = 5000
    local = bench.pages(count, page_set=bench.geometry.page_sets - 1)
    bench.page_offset = 0
    foreign = []
    for index, page in enumerate(local):
        home = (bench.bank + 1 + index) % bench.num_banks
        if home == bench.bank:
            home = (home + 1) % bench.num_banks
        other = (page & ~(bench.num_banks - 1)) + 0x40000 * bench.num_banks * (index + 1) + home
        bench.map_in(other, page)
        foreign.append(other)
    return foreign


@cocotb.test()
async def random_with_moved_pages(dut):
    """Random traffic on local and moved-in pages, with stale frames, scrub bubbles and backpressure."""
    bench = await started(dut, SEED, ready_rate=0.7)
    bench.stale_rate = 0.15
    bench.scrub_rate = 0.02
    moved = foreign_pages(bench, 6)
    local = bench.pages(18)
    bench.pool = [(page << 6) | offset for page in moved + local for offset in (0, 1, 33)]
    bench.traffic = True
    await bench.run(5000)
    await bench.drain()
    await bench.flush_cores()
    await bench.read_back(bench.pool)
    homes = {bank: home.fill_acks for bank, home in bench.homes.items()}
    dut._log.info(f"{bench.model.completed} requests, {bench.stale_sent} sent with stale frames, "
                  f"{bench.forwarded} forwarded ({bench.self_forwarded} to this bank), "
                  f"fills per home {homes}, {bench.snoops} snoops, {bench.bridges.writes} writes")
    check(bench.forwarded > 0 and bench.self_forwarded > 0, "stale requests were not forwarded both ways")
    check(len([bank for bank, count in homes.items() if count]) > 2, "fills did not come from several homes")
    check(bench.evict_snoops > 0 and bench.bridges.writes > 0, "no evictions with back-invalidation")


@cocotb.test()
async def remap_errors(dut):
    """A remap parity error on a page answers its requests with the error flag."""
    bench = await started(dut, SEED + 1)
    pages = bench.pages(3)
    bad_page = pages[0]
    bench.remap_error_pages = {bad_page}
    bad = (bad_page << 6) | 2
    good = (pages[1] << 6) | 2
    bench.error_lines = {bad}
    bench.agents[0].new_request(0, RD_SHARED, bad)
    bench.agents[1].new_request(3, RD_UNIQUE, bad)
    bench.agents[0].new_request(1, RD_UNIQUE, good)
    await bench.drain()
    check(bench.error_answers == 2, f"{bench.error_answers} error answers, expected 2")
    bench.remap_error_pages = set()
    bench.error_lines = set()
    await bench.read_back([bad, good], core=2)


@cocotb.test()
async def ecc_on_hits(dut):
    """Uncorrectable reads: a clean line is evicted with back-invalidation, a dirty one poisoned."""
    bench = await started(dut, SEED + 2)
    pages = bench.pages(2)
    clean = (pages[0] << 6) | 5
    dirty = (pages[1] << 6) | 6
    bench.agents[0].new_request(0, RD_SHARED, clean)
    bench.agents[1].new_request(2, RD_UNIQUE, dirty)
    await bench.drain()
    bench.model.store(2, dirty, bench.random_line())
    bench.agents[1].new_request(2, 3, dirty)
    await bench.drain()
    for line in (clean, dirty):
        for key, value in list(bench.data.items()):
            if value == int.from_bytes(bench.model.value(line), "little"):
                bench.ecc_double.add(key)
    check(len(bench.ecc_double) == 2, f"lines not found in the data model: {bench.ecc_double}")
    bench.error_lines = {dirty}
    bench.agents[1].new_request(3, RD_SHARED, clean)
    bench.agents[2].new_request(4, RD_SHARED, dirty)
    await bench.drain()
    check(bench.error_answers == 1, f"{bench.error_answers} error answers, only the dirty line's read expected")
    check(bench.retries >= 1, "the read of the clean line was not retried")
    check(sum(cause == ERR_ECC for _, cause, _ in bench.errors_seen) >= 2, "ECC errors not reported")
    bench.error_lines = {dirty}
    await bench.read_back([clean], core=5)
    bench.agents[3].new_request(6, RD_SHARED, dirty)
    await bench.drain()
    check(bench.error_answers == 2, "poisoned line read without the error flag")


@cocotb.test()
async def victim_with_sharers_without_address(dut):
    """A clean victim whose inverse entry has a parity error stays tracked with its sharers and is reported."""
    bench = await started(dut, SEED + 6)
    pages = bench.pages(20)
    offset = 13
    kept = (pages[0] << 6) | offset
    for core in (0, 2):
        bench.agents[core // 2].new_request(core, RD_SHARED, kept)
        await bench.drain()
    bench.inv_error_frames = {pages[0]}
    bench.error_lines = {kept}
    snoops_before = len(bench.snooped)
    for index, page in enumerate(pages[1:]):
        core = 4 + index % 4
        bench.agents[core // 2].new_request(core, RD_SHARED, (page << 6) | offset)
        await bench.drain()
    remap_errors = [entry for entry in bench.errors_seen if entry[1] == ERR_REMAP]
    check(remap_errors, "a victim with sharers and an unreadable inverse entry was dropped silently")
    check(kept not in bench.snooped[snoops_before:], "a snoop went out for the line without an address")
    for core in (0, 2):
        check(bench.model.state(core, kept) != "I", f"core {core} lost its copy")

    # The line is still tracked, so a new reader gets the error flag and never a second copy
    answers_before = bench.error_answers
    bench.agents[3].new_request(6, RD_SHARED, kept)
    await bench.drain()
    check(bench.error_answers == answers_before + 1, "a read of the held line was not answered with the error flag")


@cocotb.test()
async def fill_to_moved_frame(dut):
    """A fill for a frame whose page has moved away is refused and retried."""
    bench = await started(dut, SEED + 3)
    page = bench.pages(1)[0]
    line = (page << 6) | 7
    home = bench.home
    home.hold_fills = True
    bench.agents[0].new_request(1, RD_SHARED, line)
    await bench.run(100)
    check(line in home.entries, "miss never reached the home")
    # The frame's occupant changes while the fill is in flight
    other = page + 0x40000 * bench.num_banks
    bench.model.pages.inverse[page] = other
    home.hold_fills = False
    await bench.run(60)
    check(home.fill_nacks >= 1, "fill to a frame holding another page was accepted")
    del bench.model.pages.inverse[page]
    await bench.drain()
    check(home.fill_acks == 1, f"{home.fill_acks} fills acked after the retry")


@cocotb.test()
async def victim_without_address(dut):
    """A dirty victim whose inverse entry has a parity error is reported and never written."""
    bench = await started(dut, SEED + 4)
    pages = bench.pages(20)
    offset = 11
    lost = (pages[0] << 6) | offset
    bench.agents[0].new_request(0, RD_UNIQUE, lost)
    await bench.drain()
    bench.model.store(0, lost, bench.random_line())
    bench.agents[0].new_request(0, 3, lost)
    await bench.drain()
    bench.inv_error_frames = {pages[0]}
    writes_before = bench.bridges.writes
    for index, page in enumerate(pages[1:]):
        core = 2 + index % 4
        bench.agents[core // 2].new_request(core, RD_SHARED, (page << 6) | offset)
        await bench.drain()
    remap_errors = [entry for entry in bench.errors_seen if entry[1] == ERR_REMAP]
    check(remap_errors, "victim with an unreadable inverse entry was not reported")
    check(bench.memory_line(lost) != bench.model.value(lost), "the victim reached memory")
    dut._log.info(f"{len(remap_errors)} remap errors reported, "
                  f"{bench.bridges.writes - writes_before} other memory writes")
