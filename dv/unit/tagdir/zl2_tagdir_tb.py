"""Unit tests of zl2_tagdir with modelled remap tables, data array and ring."""

import os

import cocotb
from cocotb.triggers import FallingEdge, Timer

from model.coherence import RD_SHARED, RD_UNIQUE, WRITEBACK
from zl2_tagdir_bench import Knobs, TagdirBench, check
from zl2_bank_flits import LANE_REQ, OP_MAINT
from zl2_tagdir_engine import (EOP_EVICT, EOP_EXCHANGE, EOP_EXTRACT, EOP_INSTALL, EOP_QUARANTINE, EOP_RESERVE, EOP_SCAN, EOP_TRK_RELEASE, EOP_TRK_RESERVE, EngineBench)

SEED = int(os.environ.get("ZL2_SEED", "1"))
ERR_ECC = 0
ERR_TAG_PARITY = 1
ERR_POISON_REMOVED = 5
LANE_E_TRK_QUOTA = 2
MC_PROBE = 2
LOCK_RECORDS_W = 5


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
    """A clean victim whose inverse entry has a parity error is logged as lost and frees its entry."""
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
    lost = [entry for entry in bench.errors_seen if entry[1] == ERR_ECC and entry[2] == kept]
    check(lost, "a victim with sharers and an unreadable inverse entry was dropped without a report")
    check(kept not in bench.snooped[snoops_before:], "a snoop went out for the line without an address")
    busy = int(dut.ev_busy.value)
    check(busy == 0, f"eviction entries {busy:#x} still busy after the victim was lost")

    # The remap unit has quarantined the inverse set, so a new reader gets the
    # error flag from the stale check and never a second copy
    bench.remap_error_pages = {pages[0]}
    answers_before = bench.error_answers
    bench.agents[3].new_request(6, RD_SHARED, kept)
    await bench.drain()
    check(bench.error_answers == answers_before + 1, "a read of the lost line was not answered with the error flag")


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
    reports = [entry for entry in bench.errors_seen if entry[1] == ERR_ECC and entry[2] == lost]
    check(reports, "victim with an unreadable inverse entry was not reported as lost")
    check(bench.memory_line(lost) != bench.model.value(lost), "the victim reached memory")
    dut._log.info(f"{len(reports)} loss reports, {bench.bridges.writes - writes_before} other memory writes")


# Engine operations of the line mover

async def engine_started(dut, seed, **knobs):
    bench = EngineBench(dut, seed, Knobs(**knobs))
    await bench.start()
    await bench.wait_init()
    return bench


def line_value(bench, line):
    return int.from_bytes(bench.model.value(line), "little")


def core_bits(cores):
    return sum(1 << core for core in cores)


async def access(bench, core, op, line):
    bench.agents[core // 2].new_request(core, op, line)
    await bench.drain()


async def make_dirty(bench, core, line):
    """The L2 copy of the line is dirty and no core holds it."""
    await access(bench, core, RD_UNIQUE, line)
    bench.model.store(core, line, bench.random_line())
    await access(bench, core, WRITEBACK, line)


async def scan(bench, frame, indices):
    idents = {index: bench.issue(EOP_SCAN, frame, index) for index in indices}
    return {index: await bench.answer(ident) for index, ident in idents.items()}


@cocotb.test()
async def engine_extract_install(dut):
    """Lines in each directory state and a pending-miss record leave a frame and come back."""
    bench = await engine_started(dut, SEED + 10)
    page = bench.pages(1, page_set=bench.geometry.page_sets - 1)[0]
    line = [(page << 6) | index for index in range(8)]

    # Directory states: E, S by two cores, dirty with no sharer, M in a core,
    # dirty and shared, and an open pending-miss record
    await access(bench, 0, RD_SHARED, line[0])
    await access(bench, 0, RD_SHARED, line[1])
    await access(bench, 2, RD_SHARED, line[1])
    await make_dirty(bench, 1, line[2])
    await access(bench, 3, RD_UNIQUE, line[3])
    bench.model.store(3, line[3], bench.random_line())
    await make_dirty(bench, 4, line[4])
    await access(bench, 5, RD_SHARED, line[4])
    await access(bench, 6, RD_SHARED, line[4])
    expected = {
        0: (core_bits([0]), 1, 0, line_value(bench, line[0])),
        1: (core_bits([0, 2]), 0, 0, line_value(bench, line[1])),
        2: (0, 0, 1, line_value(bench, line[2])),
        3: (core_bits([3]), 1, 0, int.from_bytes(bench.memory_line(line[3]), "little")),
        4: (core_bits([5, 6]), 0, 1, line_value(bench, line[4])),
    }
    bench.home.hold_fills = True
    txn = bench.agents[3].new_request(7, RD_SHARED, line[5])
    await bench.run(200)
    check(line[5] in bench.home.entries, "the miss never reached the home")

    # Scan: presence and the record
    answers = await scan(bench, page, range(64))
    for index, rsp in answers.items():
        check(rsp["ok"] == 1 and rsp["quarantined"] == 0, f"scan of line {index}: {rsp}")
        check(rsp["present"] == int(index in expected), f"scan of line {index}: present {rsp['present']}")
        check(rsp["record_valid"] == int(index == 5), f"scan of line {index}: record {rsp['record_valid']}")

    # Extract with the directory, dirty bit, data and record
    extracted = {}
    for index in range(7):
        rsp = await bench.op(EOP_EXTRACT, page, index)
        extracted[index] = rsp
        if index in expected:
            sharers, owner, dirty, value = expected[index]
            check(rsp["ok"] and rsp["present"] and not rsp["uncorrectable"], f"extract {index}: {rsp}")
            check((rsp["sharers"], rsp["owner"], rsp["dirty"], rsp["poison"]) == (sharers, owner, dirty, 0),
                  f"extract {index}: directory {rsp['sharers']:#x} owner {rsp['owner']} dirty "
                  f"{rsp['dirty']}, expected {sharers:#x} {owner} {dirty}")
            check(rsp["line"] == value, f"extract {index}: wrong data")
            check(rsp["record_valid"] == 0, f"extract {index}: record with a present line")
        elif index == 5:
            check(not rsp["ok"] and not rsp["present"], f"extract of the missing line: {rsp}")
            check((rsp["record_valid"], rsp["record_kind"], rsp["record_core"], rsp["record_txn"])
                  == (1, RD_SHARED, 7, txn), f"record not extracted: {rsp}")
        else:
            check(not rsp["ok"] and not rsp["present"] and not rsp["record_valid"],
                  f"extract of an absent line: {rsp}")
    answers = await scan(bench, page, range(7))
    for index, rsp in answers.items():
        check(not rsp["present"] and not rsp["record_valid"], f"line {index} still there after extract")

    # The record goes into a reserved tracker entry, lines back into their
    # vacated ways, and the dirty shared line leaves through the eviction
    # buffer, which invalidates its sharers and writes it back
    rsp = await bench.op(EOP_TRK_RESERVE, page, 0)
    check(rsp["ok"], f"tracker reservation refused: {rsp}")
    rsp = await bench.op(EOP_INSTALL, page, 5, record_valid=1, record_kind=RD_SHARED, record_core=7,
                         record_txn=txn)
    check(rsp["ok"], f"record install: {rsp}")
    for index in range(4):
        got = extracted[index]
        rsp = await bench.op(EOP_INSTALL, page, index, way=got["way"], sharers=got["sharers"],
                             owner=got["owner"], dirty=got["dirty"], line_valid=1, line=got["line"])
        check(rsp["ok"], f"install {index}: {rsp}")
    got = extracted[4]
    writes = bench.bridges.writes
    rsp = await bench.op(EOP_EVICT, page, 4, sharers=got["sharers"], owner=got["owner"],
                         dirty=got["dirty"], line_valid=1, line=got["line"])
    check(rsp["ok"], f"evict: {rsp}")
    bench.reserved.discard((bench.frame_set(page, 4), got["way"]))
    answers = await scan(bench, page, range(7))
    for index, rsp in answers.items():
        check(rsp["present"] == int(index < 4), f"after install, line {index} present {rsp['present']}")
        check(rsp["record_valid"] == int(index == 5), f"after install, record of line {index}")
    bench.home.hold_fills = False
    await bench.drain()
    check(bench.bridges.writes == writes + 1, "the evicted dirty line was not written back")
    for core in (5, 6):
        check(bench.model.state(core, line[4]) == "I", f"core {core} kept the evicted line")
    check(bench.model.state(7, line[5]) != "I", "the fill for the moved record did not complete")
    await bench.read_back(line, core=1)
    await bench.flush_cores()
    await bench.read_back(line, core=2)


@cocotb.test()
async def engine_reserve(dut):
    """A reservation in a full set evicts a dirty shared line, and the reserved way stays free."""
    bench = await engine_started(dut, SEED + 11)
    cores = bench.num_banks
    pages = bench.pages(18, page_set=bench.geometry.page_sets - 1)
    index = 9
    lines = [(page << 6) | index for page in pages[:16]]
    for number, line in enumerate(lines):
        await make_dirty(bench, number % cores, line)
        await access(bench, (number + 1) % cores, RD_SHARED, line)
        await access(bench, (number + 2) % cores, RD_SHARED, line)
    frame = pages[16]
    writes = bench.bridges.writes
    rsp = await bench.op(EOP_RESERVE, frame, index)
    check(rsp["ok"] and not rsp["quarantined"], f"reservation refused: {rsp}")
    await bench.drain()
    gone = []
    for number, line in enumerate(lines):
        present = (await bench.op(EOP_SCAN, pages[number], index))["present"]
        if not present:
            gone.append(line)
    check(len(gone) == 1, f"{len(gone)} lines left the set for one reservation")
    check(bench.bridges.writes == writes + 1, "the dirty victim was not written back")
    check(not bench.model.holders(gone[0]), "a sharer of the victim kept its copy")

    # A demand fill in the same set must leave the reserved way alone
    await access(bench, 0, RD_SHARED, (pages[17] << 6) | index)
    mine = (frame << 6) | index
    value = int.from_bytes(bench.memory_line(mine), "little")
    rsp = await bench.op(EOP_INSTALL, frame, index, way=rsp["way"], line_valid=1, line=value)
    check(rsp["ok"], f"install into the reserved way: {rsp}")
    check((await bench.op(EOP_SCAN, frame, index))["present"], "the reserved way was taken by a fill")
    fills = bench.home.fill_acks
    await bench.read_back([mine] + gone, core=1)
    check(bench.home.fill_acks == fills + 1, "the installed line was not a hit")
    await bench.flush_cores()


@cocotb.test()
async def engine_tracker_and_quarantine(dut):
    """Tracker reservations hold their entries, and a quarantined set keeps its moved record."""
    bench = await engine_started(dut, SEED + 12)
    page = bench.pages(1)[0]
    for _ in range(LANE_E_TRK_QUOTA):
        check((await bench.op(EOP_TRK_RESERVE, page, 0))["ok"], "tracker reservation refused")

    # Lane E holds at most its quota of reserved entries, so a further
    # reservation is answered retry until one is released, and demand keeps
    # the other entries
    retries = bench.eop_retries
    held = bench.issue(EOP_TRK_RESERVE, page, 0)
    target = (page << 6) | 3
    bench.agents[0].new_request(0, RD_SHARED, target)
    await bench.run(300)
    check(held not in bench.eop_answers and bench.eop_retries > retries,
          "a tracker reservation passed the lane-E quota")
    check(not bench.model.requests, "a request was not served beside the lane-E reservations")
    check((await bench.op(EOP_TRK_RELEASE, page, 0))["ok"], "tracker release refused")
    check((await bench.answer(held))["ok"], "the reservation held at the quota was not served")
    for _ in range(LANE_E_TRK_QUOTA - 1):
        check((await bench.op(EOP_TRK_RELEASE, page, 0))["ok"], "tracker release refused")
    await bench.drain()

    rsp = await bench.op(EOP_QUARANTINE, page, 20, record_valid=1, record_kind=RD_UNIQUE,
                         record_core=2, record_txn=5)
    check(rsp["ok"], f"quarantine: {rsp}")
    rsp = await bench.op(EOP_SCAN, page, 20)
    check(rsp["quarantined"] and rsp["record_valid"], f"scan after quarantine: {rsp}")
    rsp = await bench.op(EOP_RESERVE, page, 20)
    check(not rsp["ok"] and rsp["quarantined"], f"reservation in a quarantined set: {rsp}")
    rsp = await bench.op(EOP_EXTRACT, page, 20)
    check(not rsp["ok"] and rsp["quarantined"], f"extract in a quarantined set: {rsp}")
    check((rsp["record_valid"], rsp["record_kind"], rsp["record_core"], rsp["record_txn"])
          == (1, RD_UNIQUE, 2, 5), f"record not extracted from the quarantined set: {rsp}")
    errors = bench.error_answers
    bench.error_lines = {(page << 6) | 20}
    await access(bench, 1, RD_SHARED, (page << 6) | 20)
    check(bench.error_answers == errors + 1, "a read in the quarantined set had no error flag")


@cocotb.test()
async def engine_records_tracker_full(dut):
    """Moved pending-miss records find room while demand's records fill the tracker and
    wait for MSHR entries that the moved records' own misses hold, and their fills trade
    places with demand's records."""
    bench = await engine_started(dut, SEED + 14)
    cores = bench.num_banks
    full = (1 << 16) - 1
    home = bench.home
    page = bench.pages(1, page_set=bench.geometry.page_sets - 1)[0]
    moved = [(page << 6) | index for index in range(4)]
    fresh = [other for other in bench.pages(20, page_set=0) if other != page][:18]
    demand = [(other << 6) | 1 for other in fresh]

    # Records of the frame, taken out under the lock as a swap's extractions
    # would, so that later requests to the frame park
    home.hold_fills = True
    for number, line in enumerate(moved):
        bench.agents[number // 2].new_request(number, RD_SHARED, line)
    await bench.run(200)
    await set_lock(bench, page)
    records = {}
    for index in range(len(moved)):
        rsp = await bench.op(EOP_EXTRACT, page, index)
        check(rsp["record_valid"], f"extract {index}: no record {rsp}")
        records[index] = rsp

    # Demand fills every tracker entry with records that wait on the home
    for number, line in enumerate(demand):
        core = (number + len(moved)) % cores
        bench.agents[core // 2].new_request(core, RD_SHARED, line)
    for _ in range(2000):
        await bench.step()
        if int(dut.trk_busy.value) == full:
            break
    check(int(dut.trk_busy.value) == full, "demand never filled the tracker")

    # The records come back in while every entry is busy
    for index, got in records.items():
        ident = bench.issue(EOP_TRK_RESERVE, page, 0)
        await bench.run(500)
        check(ident in bench.eop_answers,
              f"record {index}: the reservation waited for a tracker entry that demand holds")
        check(bench.eop_answers.pop(ident)["ok"], f"record {index}: reservation refused")
        rsp = await bench.op(EOP_INSTALL, page, index, record_valid=1,
                             record_kind=got["record_kind"], record_core=got["record_core"],
                             record_txn=got["record_txn"])
        check(rsp["ok"], f"record {index}: install {rsp}")
    answers = await scan(bench, page, range(len(moved) + 1))
    for index, rsp in answers.items():
        check(rsp["record_valid"] == int(index < len(moved)), f"scan of line {index}: {rsp}")
    await set_lock(bench, 0, valid=0)

    # A later read of a moved line merges into the record
    merges = home.merges
    bench.agents[cores // 2 - 1].new_request(cores - 1, RD_SHARED, moved[0])
    await bench.run(300)
    check(home.merges == merges + 1,
          f"a read of a moved record did not merge: {home.merges - merges} merges, "
          f"{home.merge_retries} refused, {home.misses_taken} misses")

    # Only the moved lines' fills come back, so each must trade its record
    # with one of demand's
    trades = []

    def sample():
        if (int(dut.trk_cmd_valid.value) and int(dut.trk_cmd_take.value)
                and not int(dut.trk_free_valid.value)):
            trades.append(bench.cycle)

    bench.samplers.append(sample)
    for line, entry in home.entries.items():
        if line not in moved:
            entry["queued"] = True
    home.fill_queue = type(home.fill_queue)(line for line in home.fill_queue if line in moved)
    home.hold_fills = False
    for _ in range(4000):
        await bench.step()
        if all(bench.model.state(number, line) != "I" for number, line in enumerate(moved)):
            break
    for number, line in enumerate(moved):
        check(bench.model.state(number, line) != "I", f"core {number} never got moved line {line:#x}")
    check(trades, "no fill traded its record with a demand record")
    dut._log.info(f"{len(trades)} fills traded places with demand records")

    # Then the rest, and every request is answered
    for line, entry in home.entries.items():
        if entry.get("queued") and not entry["sent"] and line not in home.fill_queue:
            home.fill_queue.append(line)
    await bench.drain()
    check(not bench.model.requests, "requests left unanswered")
    await bench.read_back(moved + demand, core=1)


@cocotb.test()
async def engine_records_stay_under_lock(dut):
    """Moved records of a locked frame stay in the record store, so they take no tracker
    entry under the lock, and drain into the tracker after the unlock."""
    bench = await engine_started(dut, SEED + 15)
    page = bench.pages(1, page_set=bench.geometry.page_sets - 1)[0]
    moved = [(page << 6) | index for index in range(3)]
    bench.home.hold_fills = True
    for number, line in enumerate(moved):
        bench.agents[number // 2].new_request(number, RD_SHARED, line)
    await bench.run(200)
    records = {index: await bench.op(EOP_EXTRACT, page, index) for index in range(len(moved))}
    for index, rsp in records.items():
        check(rsp["record_valid"], f"extract {index}: no record {rsp}")
    check(int(dut.trk_busy.value) == 0, "a record stayed in the tracker after its extraction")

    await set_lock(bench, page)
    for index, got in records.items():
        check((await bench.op(EOP_TRK_RESERVE, page, 0))["ok"], f"record {index}: reservation refused")
        rsp = await bench.op(EOP_INSTALL, page, index, record_valid=1, record_kind=got["record_kind"],
                             record_core=got["record_core"], record_txn=got["record_txn"])
        check(rsp["ok"], f"record {index}: install {rsp}")
    await bench.run(100)
    check(int(dut.trk_busy.value) == 0, "a locked frame's record took a tracker entry")
    answers = await scan(bench, page, range(len(moved)))
    check(all(rsp["record_valid"] for rsp in answers.values()), f"records lost under the lock: {answers}")

    await set_lock(bench, 0, valid=0)
    await bench.run(20)
    check(bin(int(dut.trk_busy.value)).count("1") == len(moved),
          f"the records did not drain after the unlock: busy {int(dut.trk_busy.value):#x}")
    bench.home.hold_fills = False
    await bench.drain()
    check(not bench.model.requests, "requests left unanswered")
    for number, line in enumerate(moved):
        check(bench.model.state(number, line) != "I", f"core {number} never got line {line:#x}")


@cocotb.test()
async def engine_replay(dut):
    """Requests replayed by the mover are served, and a replay on a busy line comes back with its request."""
    bench = await engine_started(dut, SEED + 13)
    pages = bench.pages(2)
    hot = [(pages[0] << 6) | 1, (pages[1] << 6) | 2]
    bench.replay_sources = True
    for round_number in range(6):
        for core in range(min(8, bench.num_banks)):
            op = RD_UNIQUE if (core + round_number) % 3 == 0 else RD_SHARED
            if bench.model.state(core, hot[core % 2]) == "I":
                bench.agents[core // 2].new_request(core, op, hot[core % 2])
        await bench.drain()
        for core in range(min(8, bench.num_banks)):
            for line in hot:
                if bench.model.state(core, line) == "M":
                    bench.agents[core // 2].new_request(core, WRITEBACK, line)
                elif bench.model.state(core, line) != "I":
                    bench.model.drop(core, line)
        await bench.drain()
    check(bench.replay_flits, "no request went through a replay")
    check(bench.eop_retries > 0, "no replay met a busy line")
    check(bench.engine_idle(), "replays left behind")
    bench.replay_sources = False
    await bench.read_back(hot, core=3)


@cocotb.test()
async def engine_extract_errors(dut):
    """An uncorrectable extraction evicts a clean line with its sharers and moves a dirty one."""
    bench = await engine_started(dut, SEED + 14)
    page = bench.pages(1)[0]
    clean = (page << 6) | 12
    dirty = (page << 6) | 13
    await access(bench, 0, RD_SHARED, clean)
    await access(bench, 2, RD_SHARED, clean)
    await make_dirty(bench, 1, dirty)
    for line in (clean, dirty):
        for key, value in list(bench.data.items()):
            if value == line_value(bench, line):
                bench.ecc_double.add(key)
    check(len(bench.ecc_double) == 2, f"lines not found in the data model: {bench.ecc_double}")

    rsp = await bench.op(EOP_EXTRACT, page, 12)
    check(rsp["ok"] and not rsp["present"] and rsp["uncorrectable"],
          f"clean line with an uncorrectable error: {rsp}")
    await bench.drain()
    for core in (0, 2):
        check(bench.model.state(core, clean) == "I", f"core {core} kept the clean line")

    rsp = await bench.op(EOP_EXTRACT, page, 13)
    check(rsp["ok"] and rsp["present"] and rsp["uncorrectable"] and rsp["dirty"],
          f"dirty line with an uncorrectable error: {rsp}")
    rsp = await bench.op(EOP_INSTALL, page, 13, way=rsp["way"], dirty=1, poison=1, line_valid=1,
                         line=rsp["line"])
    check(rsp["ok"], f"install of the poisoned line: {rsp}")
    bench.ecc_double.clear()
    bench.error_lines = {dirty}
    errors = bench.error_answers
    await access(bench, 3, RD_SHARED, dirty)
    check(bench.error_answers == errors + 1, "the moved poisoned line was read without the error flag")
    bench.error_lines = set()
    await bench.read_back([clean], core=4)


@cocotb.test()
async def engine_evict_poisoned(dut):
    """A poisoned line that a swap cannot place is written as it is and reported with cause 5."""
    bench = await engine_started(dut, SEED + 15)
    bench.err_busy_rate = 0.3
    page = bench.pages(1)[0]
    evicted, quarantined, plain = ((page << 6) | index for index in (20, 21, 22))
    await make_dirty(bench, 1, evicted)
    await access(bench, 2, RD_SHARED, evicted)
    await make_dirty(bench, 3, quarantined)
    await make_dirty(bench, 4, plain)
    extracted = {}
    for line in (evicted, quarantined, plain):
        extracted[line] = rsp = await bench.op(EOP_EXTRACT, page, line & 63)
        check(rsp["ok"] and rsp["present"] and rsp["dirty"] and not rsp["poison"], f"extract: {rsp}")

    # Two flipped bits stand in for the uncorrectable error that poisoned
    # the lines at the partner. The data must reach memory as it is.
    def send_poisoned(line):
        bench.model.poison(line, 2)
        return extracted[line]["line"] ^ 0b11

    errors = len(bench.errors_seen)
    writes = bench.bridges.writes
    got = extracted[evicted]
    rsp = await bench.op(EOP_EVICT, page, 20, sharers=got["sharers"], owner=got["owner"], dirty=1,
                         poison=1, line_valid=1, line=send_poisoned(evicted))
    check(rsp["ok"], f"evict of the poisoned line: {rsp}")
    bench.reserved.discard((bench.frame_set(page, 20), got["way"]))

    # A line whose set was quarantined after its extraction is evicted by its install
    rsp = await bench.op(EOP_QUARANTINE, page, 21)
    check(rsp["ok"], f"quarantine: {rsp}")
    got = extracted[quarantined]
    rsp = await bench.op(EOP_INSTALL, page, 21, way=got["way"], dirty=1, poison=1, line_valid=1,
                         line=send_poisoned(quarantined))
    check(rsp["ok"], f"install into the quarantined set: {rsp}")

    # A line without poison leaves silently
    got = extracted[plain]
    rsp = await bench.op(EOP_EVICT, page, 22, dirty=1, line_valid=1, line=got["line"])
    check(rsp["ok"], f"evict of the clean-data line: {rsp}")
    bench.reserved.discard((bench.frame_set(page, 22), got["way"]))
    await bench.drain()

    reports = bench.errors_seen[errors:]
    check(sorted((cause, line) for _, cause, line in reports)
          == [(ERR_POISON_REMOVED, evicted), (ERR_POISON_REMOVED, quarantined)],
          f"errors reported: {[(cycle, cause, hex(line << 6)) for cycle, cause, line in reports]}, "
          f"expected cause {ERR_POISON_REMOVED} for {evicted << 6:#x} and {quarantined << 6:#x}")
    check(bench.bridges.writes == writes + 3, f"{bench.bridges.writes - writes} writes for three dirty lines")
    for line in (evicted, quarantined):
        check(bench.memory_line(line) == bytes(bench.model.value(line)), "model and memory disagree")
        check(int.from_bytes(bench.memory_line(line), "little") == extracted[line]["line"] ^ 0b11,
              f"line {line << 6:#x} did not reach memory as it was sent")
    check(bench.model.state(2, evicted) == "I", "the sharer kept the evicted poisoned line")

    # Memory holds no poison, so the line reads back without the error flag
    bench.model.unpoison(evicted)
    bench.model.unpoison(quarantined)
    errors = bench.error_answers
    await bench.read_back([evicted, plain], core=5)
    check(bench.error_answers == errors, "a line read back from memory carried the error flag")


@cocotb.test()
async def engine_extract_errors_logged(dut):
    """Every uncorrectable extraction is logged once, with cause 0 and the line's OS address."""
    bench = await engine_started(dut, SEED + 16)
    page = foreign_pages(bench, 1)[0]
    frame = bench.mapped[page]
    clean = (page << 6) | 20
    dirty = (page << 6) | 21
    good = (page << 6) | 22
    await access(bench, 0, RD_SHARED, clean)
    await access(bench, 3, RD_SHARED, clean)
    await make_dirty(bench, 2, dirty)
    await make_dirty(bench, 5, good)
    for line in (clean, dirty):
        for key, value in list(bench.data.items()):
            if value == line_value(bench, line):
                bench.ecc_double.add(key)
    check(len(bench.ecc_double) == 2, f"lines not found in the data model: {bench.ecc_double}")

    # The mover addresses the line by its OS page and the frame it sits in
    logged = []
    for line in (clean, dirty, good):
        seen = len(bench.errors_seen)
        rsp = await bench.op(EOP_EXTRACT, frame, line & 63, addr=line)
        await bench.drain()
        check(rsp["ok"] and rsp["uncorrectable"] == int(line != good), f"extract of {line:#x}: {rsp}")
        logged.append([(cause, address) for _, cause, address in bench.errors_seen[seen:]])
        if line == dirty:
            rsp = await bench.op(EOP_INSTALL, frame, line & 63, way=rsp["way"], dirty=1, poison=1,
                                 line_valid=1, line=rsp["line"])
            check(rsp["ok"], f"install of the poisoned line: {rsp}")
        elif line == good:
            rsp = await bench.op(EOP_INSTALL, frame, line & 63, way=rsp["way"], dirty=1, line_valid=1,
                                 line=rsp["line"])
            check(rsp["ok"], f"install of the good line: {rsp}")
    check(logged[0] == [(ERR_ECC, clean)], f"clean line's extraction logged {logged[0]}, expected "
          f"cause {ERR_ECC} at {clean:#x}")
    check(logged[1] == [(ERR_ECC, dirty)], f"dirty line's extraction logged {logged[1]}, expected "
          f"cause {ERR_ECC} at {dirty:#x}")
    check(logged[2] == [], f"extraction without an error logged {logged[2]}")

    # The dropped clean line comes again from memory, the poisoned one stays flagged
    bench.ecc_double.clear()
    bench.error_lines = {dirty}
    errors = bench.error_answers
    await access(bench, 4, RD_SHARED, dirty)
    check(bench.error_answers == errors + 1, "the moved poisoned line was read without the error flag")
    bench.error_lines = set()
    await bench.read_back([clean, good], core=6)


# Lane E beside demand

def lane_monitor(bench):
    """Count cycles in which both lanes pick and lane-E error events that wait."""
    dut = bench.dut
    counts = {"both": 0, "lane_e": 0, "held_errors": 0}

    def sample():
        if int(dut.tag_rd_valid.value) and int(dut.tag_le_rd_valid.value):
            counts["both"] += 1
        if int(dut.tag_le_rd_valid.value):
            counts["lane_e"] += 1
        pipe = dut.u_pipe
        if int(pipe.le_err_valid.value) and not int(pipe.le_err_take.value):
            counts["held_errors"] += 1

    bench.samplers.append(sample)
    return counts


async def reinstall(bench, frame_page, extracted, label, no_retry=False):
    """Install every extracted line back into its way of the frame and free its reservation."""
    idents = {line: bench.issue(EOP_INSTALL, frame_page, line & 63, way=got["way"],
                                sharers=got["sharers"], owner=got["owner"], dirty=got["dirty"],
                                line_valid=1, line=got["line"])
              for line, got in extracted.items()}
    for line, ident in idents.items():
        rsp = await bench.answer(ident)
        check(rsp["ok"] and not (no_retry and rsp["retry"]), f"{label}: install of {line:#x}: {rsp}")
        bench.reserved.discard((bench.frame_set(frame_page, line & 63), extracted[line]["way"]))


async def unlock_and_read_back(bench, lines):
    """Unlock the frame once the engine is idle, then check every line through the cores."""
    await bench.drain()
    await set_lock(bench, 0, valid=0)
    await bench.flush_cores()
    await bench.read_back(lines)


async def set_lock(bench, frame, valid=1):
    """Drive the lock as the mover would, outside the read-only phase of the step."""
    await Timer(1, unit="ns")
    bench.dut.lock_valid.value = valid
    bench.dut.lock_frame.value = frame


@cocotb.test()
async def engine_exchange(dut):
    """An exchange answers the frame's line and installs the carried line into the way it
    vacated, or into the given way when the frame had no line there, in one operation."""
    bench = await engine_started(dut, SEED + 20)
    page = bench.pages(1, page_set=bench.geometry.page_sets - 1)[0]
    line = [(page << 6) | index for index in range(4)]
    await access(bench, 0, RD_SHARED, line[0])
    await access(bench, 2, RD_SHARED, line[0])
    await make_dirty(bench, 1, line[1])
    await make_dirty(bench, 3, line[2])
    values = {index: line_value(bench, line[index]) for index in range(3)}

    # Frame holds the line: the old line comes back and the carried one takes its way.
    # The carried line is the same OS line with the same state, so the reference
    # model stays right while the data goes through the lane-E write port.
    writes = bench.lane_e_data
    for index, sharers, owner, dirty in ((0, core_bits([0, 2]), 0, 0), (1, 0, 0, 1)):
        rsp = await bench.op(EOP_EXCHANGE, page, index, sharers=sharers, owner=owner, dirty=dirty,
                             line_valid=1, line=values[index], install_addr=line[index])
        check(rsp["ok"] and rsp["present"] and not rsp["uncorrectable"], f"exchange {index}: {rsp}")
        check((rsp["sharers"], rsp["owner"], rsp["dirty"]) == (sharers, owner, dirty),
              f"exchange {index}: directory {rsp}")
        check(rsp["line"] == values[index], f"exchange {index}: wrong old line")
        bench.reserved.discard((bench.frame_set(page, index), rsp["way"]))
    check(bench.lane_e_data > writes, "the exchanges never used the lane-E data port")

    # Frame without the line: the carried line goes into the given way
    rsp = await bench.op(EOP_EXTRACT, page, 2)
    check(rsp["ok"] and rsp["present"] and rsp["dirty"], f"extract 2: {rsp}")
    way = rsp["way"]
    rsp = await bench.op(EOP_EXCHANGE, page, 2, way=way, dirty=1, line_valid=1, line=values[2],
                         install_addr=line[2])
    check(rsp["ok"] and not rsp["present"] and rsp["way"] == way, f"exchange into a given way: {rsp}")
    bench.reserved.discard((bench.frame_set(page, 2), way))

    answers = await scan(bench, page, range(4))
    for index, rsp in answers.items():
        check(rsp["present"] == int(index < 3), f"after exchange, line {index} present {rsp['present']}")
    rsp = await bench.op(EOP_EXTRACT, page, 1)
    check(rsp["present"] and rsp["dirty"] and rsp["line"] == values[1], f"extract after exchange: {rsp}")
    rsp = await bench.op(EOP_INSTALL, page, 1, way=rsp["way"], dirty=1, line_valid=1, line=rsp["line"])
    check(rsp["ok"], f"install back: {rsp}")
    bench.reserved.discard((bench.frame_set(page, 1), rsp["way"]))
    await bench.drain()
    await bench.read_back(line[:3], core=4)


@cocotb.test()
async def engine_exchange_own_record(dut):
    """An exchange on a missing line with an open pending-miss record answers that record and
    puts its carried record into the record's tracker entry, leaving the reserved entry for a
    later record. The frame holds a second record, and every miss is answered at the end."""
    bench = await engine_started(dut, SEED + 25)
    page = bench.pages(1, page_set=bench.geometry.page_sets - 1)[0]
    line = {index: (page << 6) | index for index in (5, 9)}
    bench.home.hold_fills = True
    own = (RD_SHARED, 7, bench.agents[3].new_request(7, RD_SHARED, line[5]))
    await bench.run(200)
    other = (RD_UNIQUE, 2, bench.agents[1].new_request(2, RD_UNIQUE, line[9]))
    await bench.run(200)
    for index in (5, 9):
        check(line[index] in bench.home.entries, f"the miss of line {index} never reached the home")
    rsp = await bench.op(EOP_TRK_RESERVE, page, 0)
    check(rsp["ok"], f"tracker reservation refused: {rsp}")
    await set_lock(bench, page)
    await bench.run(20)

    # The partner's record of the same index arrives with the exchange
    carried = (RD_UNIQUE, 4, 11)
    rsp = await bench.op(EOP_EXCHANGE, page, 5, record_valid=1, record_kind=carried[0],
                         record_core=carried[1], record_txn=carried[2])
    check(rsp["ok"] and not rsp["present"] and not rsp["quarantined"], f"exchange: {rsp}")
    record = (rsp["record_kind"], rsp["record_core"], rsp["record_txn"])
    check(rsp["record_valid"] and record == own,
          f"exchange answered record {rsp['record_valid']} {record}, expected the open {own}")
    answers = await scan(bench, page, (5, 9))
    for index, got in answers.items():
        check(got["record_valid"] and not got["present"], f"scan of line {index} after the exchange: {got}")
    rsp = await bench.op(EOP_EXTRACT, page, 5)
    record = (rsp["record_kind"], rsp["record_core"], rsp["record_txn"])
    check(rsp["record_valid"] and record == carried, f"carried record not installed: {rsp}")

    # The own record comes back through the entry that the exchange left reserved
    rsp = await bench.op(EOP_INSTALL, page, 5, record_valid=1, record_kind=own[0],
                         record_core=own[1], record_txn=own[2])
    check(rsp["ok"], f"install of the answered record: {rsp}")
    await bench.run(20)
    await set_lock(bench, page, valid=0)
    bench.home.hold_fills = False
    await bench.drain()
    check(bench.model.state(own[1], line[5]) != "I", "the miss of line 5 was never answered")
    check(bench.model.state(other[1], line[9]) != "I", "the miss of line 9 was never answered")
    await bench.flush_cores()
    await bench.read_back(list(line.values()), core=1)


@cocotb.test()
async def lock_record_count(dut):
    """The record count of a lock frame takes a pending-miss record in the cycle it opens and
    drops it in the cycle it closes (a_lock_records_exact checks every cycle)."""
    bench = await engine_started(dut, SEED + 30)
    page = bench.pages(1, page_set=bench.geometry.page_sets - 1)[0]
    line = (page << 6) | 9
    mask = (1 << LOCK_RECORDS_W) - 1
    counts = []

    def sample():
        counts.append(int(bench.dut.lock_records.value) & mask)

    await set_lock(bench, page, valid=0)
    bench.samplers.append(sample)
    bench.home.hold_fills = True
    bench.agents[0].new_request(1, RD_SHARED, line)
    await bench.run(200)
    check(line in bench.home.entries, "the miss never reached the home")
    check(counts[-1] == 1, f"open record counted as {counts[-1]}")
    bench.home.hold_fills = False
    await bench.drain()
    bench.samplers.remove(sample)
    check(counts[-1] == 0, f"closed record still counted as {counts[-1]}")
    check(counts[0] == 0 and max(counts) == 1, f"record counts {sorted(set(counts))}")


async def setway_probe(bench, set_index, way, frame=None):
    """Send a probe of a command by set and way through this bank's own slot, as zl2_maint does,
    and give its outcome. The first probe names the set's tag-0 frame and a page homed elsewhere."""
    geometry = bench.geometry
    slot = bench.slot_source.index(bench.bank_ep)
    for _ in range(200):
        if bench.slot_state[slot] == "free":
            break
        await bench.step()
    check(bench.slot_state[slot] == "free", "own slot never freed for the probe")
    if frame is None:
        frame = ((set_index >> 6) << geometry.bank_bits) | bench.bank
    probe_page = ~bench.bank & (bench.num_banks - 1)
    aux = way << 4 | 0b11 << 2 | 3
    bench.slots[slot] = bench.flits.ctrl(lane=LANE_REQ, dst=bench.bank_ep, src=bench.bank_ep, op=OP_MAINT,
                                         addr=probe_page << 6 | (set_index & 63), cpn=frame, aux=aux)
    bench.slot_state[slot] = "ready"
    outcomes = []

    def sample():
        dut = bench.dut
        if int(dut.maint_valid.value):
            outcomes.append({name: int(getattr(dut, f"maint_{name}").value)
                             for name in ("code", "way_valid", "way_tag", "lock_set", "way_held", "set_locked")})

    bench.samplers.append(sample)
    for _ in range(100):
        await bench.step()
        if outcomes:
            break
    bench.samplers.remove(sample)
    check(len(outcomes) == 1, f"probe of set {set_index:#x} way {way}: outcomes {outcomes}")
    check(outcomes[0]["code"] == MC_PROBE, f"probe of set {set_index:#x} way {way}: {outcomes[0]}")
    return outcomes[0]


@cocotb.test()
async def setway_probe_in_locked_frame(dut):
    """A probe of a command by set and way is answered, never parked, in a locked frame, and reports
    the locks over its set, whether the mover holds its way and whether the frame still has a line
    in the set, before and after the line is extracted and installed again."""
    bench = await engine_started(dut, SEED + 22)
    # The own slot frees without a credit, as the local slot of a bank does
    bench.credit_self = lambda index: bench.slot_state.__setitem__(index, "free")
    geometry = bench.geometry
    page, other = bench.pages(2, page_set=geometry.page_sets - 1)
    index = 5
    line = (page << 6) | index
    set_index = bench.frame_set(page, index)
    tag = page >> (geometry.bank_bits + geometry.page_set_bits)
    await access(bench, 0, RD_SHARED, line)
    await access(bench, 1, RD_SHARED, (other << 6) | index)
    rsp = await bench.op(EOP_SCAN, page, index)
    check(rsp["present"], f"line {line:#x} not in the cache: {rsp}")

    # Find the line's way without a lock, where a probe sees nothing of a swap
    found = None
    empty = None
    for way in range(16):
        got = await setway_probe(bench, set_index, way)
        check(got["lock_set"] == 0 and not got["way_held"] and not got["set_locked"], f"way {way} unlocked: {got}")
        if got["way_valid"] and got["way_tag"] == tag:
            found = way
        elif not got["way_valid"]:
            empty = way
    check(found is not None and empty is not None, f"set {set_index:#x}: line in way {found}, empty way {empty}")

    # Frame locked: the way holds a line of the frame, which has a line in the set
    await set_lock(bench, page)
    got = await setway_probe(bench, set_index, found)
    check(got["lock_set"] == 1 and got["way_valid"] and got["way_tag"] == tag and got["set_locked"]
          and not got["way_held"], f"locked line: {got}")
    got = await setway_probe(bench, set_index, found, frame=page)
    check(got["lock_set"] == 1 and got["way_valid"] and got["set_locked"], f"frame probe of the locked line: {got}")

    # Extracted: the way is empty, held by the mover, and the frame has no line left in the set
    rsp = await bench.op(EOP_EXTRACT, page, index)
    check(rsp["ok"] and rsp["present"] and rsp["way"] == found, f"extract: {rsp}")
    got = await setway_probe(bench, set_index, found)
    check(got["lock_set"] == 1 and not got["way_valid"] and got["way_held"] and not got["set_locked"],
          f"emptied way: {got}")
    got = await setway_probe(bench, set_index, empty)
    check(got["lock_set"] == 1 and not got["way_valid"] and not got["way_held"], f"way {empty}, never held: {got}")

    # A lock on a frame of another page set does not cover the set
    if geometry.page_sets > 1:
        await set_lock(bench, bench.pages(1, page_set=0)[0])
        got = await setway_probe(bench, set_index, found)
        check(got["lock_set"] == 0, f"lock of another page set: {got}")

    # Installed again: a line of the frame, and the mover no longer holds the way
    await set_lock(bench, page)
    rsp = await bench.op(EOP_INSTALL, page, index, way=found, sharers=rsp["sharers"], owner=rsp["owner"],
                         dirty=rsp["dirty"], line_valid=1, line=rsp["line"])
    check(rsp["ok"], f"install: {rsp}")
    got = await setway_probe(bench, set_index, found)
    check(got["lock_set"] == 1 and got["way_valid"] and got["way_tag"] == tag and got["set_locked"]
          and not got["way_held"], f"installed line: {got}")

    # Unlocked
    await set_lock(bench, 0, valid=0)
    got = await setway_probe(bench, set_index, found)
    check(got["lock_set"] == 0, f"after the unlock: {got}")
    await bench.drain()
    await bench.read_back([line], core=2)


@cocotb.test()
async def engine_extract_poisoned(dut):
    """A line poisoned in place and then extracted is not a new error: it answers poison
    without uncorrectable and nothing is logged or counted again."""
    bench = await engine_started(dut, SEED + 21)
    page = bench.pages(1)[0]
    dirty = (page << 6) | 30
    await make_dirty(bench, 1, dirty)
    for key, value in list(bench.data.items()):
        if value == line_value(bench, dirty):
            bench.ecc_double.add(key)
    check(len(bench.ecc_double) == 1, f"line not found in the data model: {bench.ecc_double}")

    # A demand read finds the error, logs it once and poisons the dirty line in place
    bench.error_lines = {dirty}
    seen = len(bench.errors_seen)
    await access(bench, 2, RD_SHARED, dirty)
    await bench.drain()
    first = [(cause, address) for _, cause, address in bench.errors_seen[seen:]]
    check(first == [(ERR_ECC, dirty)], f"demand read logged {first}")

    seen = len(bench.errors_seen)
    rsp = await bench.op(EOP_EXTRACT, page, 30, addr=dirty)
    await bench.drain()
    check(rsp["ok"] and rsp["present"] and rsp["dirty"] and rsp["poison"] and not rsp["uncorrectable"],
          f"extraction of a poisoned line: {rsp}")
    again = bench.errors_seen[seen:]
    check(again == [], f"the poisoned line was logged again: {again}")
    rsp = await bench.op(EOP_INSTALL, page, 30, way=rsp["way"], sharers=rsp["sharers"], dirty=1, poison=1,
                         line_valid=1, line=rsp["line"])
    check(rsp["ok"], f"install of the poisoned line: {rsp}")
    bench.reserved.discard((bench.frame_set(page, 30), rsp["way"]))
    errors = bench.error_answers
    await access(bench, 3, RD_SHARED, dirty)
    check(bench.error_answers == errors + 1, "the moved poisoned line was read without the error flag")


@cocotb.test()
async def lanes_random(dut):
    """Demand traffic on random sets while lane E extracts and installs the lines of a locked
    frame, with both lanes picking in the same cycles; every line is checked."""
    bench = await engine_started(dut, SEED + 22, ready_rate=0.8)
    counts = lane_monitor(bench)
    pages = bench.pages(13)
    frame_page, local = pages[0], pages[1:]
    frame_lines = [(frame_page << 6) | index for index in range(0, 64, 3)]
    for number, line in enumerate(frame_lines):
        if number % 3 == 0:
            await make_dirty(bench, number % bench.num_banks, line)
        else:
            await access(bench, number % bench.num_banks, RD_SHARED, line)
    await bench.drain()
    await bench.flush_cores()
    await set_lock(bench, frame_page)
    await bench.run(20)

    bench.pool = [(page << 6) | offset for page in local for offset in (0, 1, 2, 3, 17, 42)]
    bench.traffic = True
    for rounds in range(6):
        idents = {line: bench.issue(EOP_EXTRACT, frame_page, line & 63) for line in frame_lines}
        extracted = {}
        for line, ident in idents.items():
            rsp = await bench.answer(ident)
            check(rsp["ok"] and rsp["present"] and rsp["line"] == line_value(bench, line),
                  f"round {rounds}: extract of {line:#x}: {rsp}")
            extracted[line] = rsp
        await reinstall(bench, frame_page, extracted, f"round {rounds}", no_retry=True)
    await unlock_and_read_back(bench, bench.pool + frame_lines)
    dut._log.info(f"{bench.model.completed} requests, lane E in {counts['lane_e']} cycles, "
                  f"both lanes in {counts['both']}")
    check(counts["both"] > 100, f"both lanes picked together in only {counts['both']} cycles")


@cocotb.test()
async def lanes_errors_same_cycle(dut):
    """Uncorrectable extractions meet demand errors and a busy error port; every event is
    logged exactly once, lane E's after waiting in its holding register."""
    bench = await engine_started(dut, SEED + 23)
    bench.err_busy_rate = 0.5
    counts = lane_monitor(bench)
    pages = bench.pages(3)
    frame_page, demand_page = pages[0], pages[1]
    frame_lines = [(frame_page << 6) | index for index in range(0, 32, 2)]
    demand_lines = [(demand_page << 6) | index for index in range(1, 33, 2)]
    for number, line in enumerate(frame_lines + demand_lines):
        await make_dirty(bench, number % bench.num_banks, line)
    await bench.drain()
    for line in frame_lines + demand_lines:
        for key, value in list(bench.data.items()):
            if value == line_value(bench, line):
                bench.ecc_double.add(key)
    await set_lock(bench, frame_page)
    await bench.run(20)

    bench.error_lines = set(demand_lines)
    seen = len(bench.errors_seen)
    idents = [bench.issue(EOP_EXTRACT, frame_page, line & 63, addr=line) for line in frame_lines]
    for number, line in enumerate(demand_lines):
        bench.agents[(number % bench.num_banks) // 2].new_request(number % bench.num_banks, RD_SHARED, line)
    answers = [await bench.answer(ident) for ident in idents]
    await bench.drain()
    for line, rsp in zip(frame_lines, answers):
        check(rsp["ok"] and rsp["present"] and rsp["uncorrectable"] and rsp["dirty"],
              f"extract of {line:#x}: {rsp}")
    logged = sorted((cause, address) for _, cause, address in bench.errors_seen[seen:])
    expected = sorted([(ERR_ECC, line) for line in frame_lines + demand_lines])
    check(logged == expected, f"logged {len(logged)} events, expected {len(expected)}: "
          f"missing {sorted(set(expected) - set(logged))}, extra {sorted(set(logged) - set(expected))}")
    dut._log.info(f"lane-E events waited in {counts['held_errors']} cycles")
    check(counts["held_errors"] > 0, "no lane-E error event had to wait for the port")
    for line, rsp in zip(frame_lines, answers):
        rsp2 = await bench.op(EOP_INSTALL, frame_page, line & 63, way=rsp["way"], dirty=1, poison=1,
                              line_valid=1, line=rsp["line"])
        check(rsp2["ok"], f"install of {line:#x}: {rsp2}")
        bench.reserved.discard((bench.frame_set(frame_page, line & 63), rsp["way"]))
    await set_lock(bench, 0, valid=0)


def flip_tag_entry(bench, page, index):
    """Flip one tag bit of the frame's line in the tag RAM; returns its set."""
    geometry = bench.geometry
    tag_w = 33 - geometry.bank_bits - geometry.page_set_bits
    entry_w = 1 + tag_w + geometry.num_cores + 4
    set_index = bench.frame_set(page, index)
    tag = page >> (geometry.bank_bits + geometry.page_set_bits)
    ram = bench.dut.u_array.g_sub[set_index & 3].u_ram
    word = ram.mem[set_index >> 2].value.to_unsigned()
    for way in range(16):
        entry = (word >> (way * entry_w)) & ((1 << entry_w) - 1)
        if entry & 1 and ((entry >> 1) & ((1 << tag_w) - 1)) == tag:
            ram.mem[set_index >> 2].value = word ^ (1 << (way * entry_w + 3))
            return set_index
    check(False, f"line {index} of page {page:#x} not found in the tag RAM")


@cocotb.test()
async def lanes_tag_parity(dut):
    """A tag parity error met by a lane-E extraction quarantines the set, is answered as
    quarantined, and is logged once, while demand keeps the error port busy."""
    bench = await engine_started(dut, SEED + 25)
    bench.err_busy_rate = 0.5
    page = bench.pages(1)[0]
    line = (page << 6) | 7
    await access(bench, 0, RD_SHARED, line)
    await bench.drain()
    await bench.flush_cores()
    await bench.run(50)
    await set_lock(bench, page)
    flip_tag_entry(bench, page, 7)
    seen = len(bench.errors_seen)
    rsp = await bench.op(EOP_EXTRACT, page, 7, addr=line)
    await bench.drain()
    check(not rsp["ok"] and rsp["quarantined"] and not rsp["present"], f"extract on a parity error: {rsp}")
    logged = [(cause, address) for _, cause, address in bench.errors_seen[seen:]]
    check(logged == [(ERR_TAG_PARITY, line)], f"logged {logged}, expected cause {ERR_TAG_PARITY} at {line:#x}")
    check(int(dut.quarantined.value) == 1, "no set quarantined")
    await set_lock(bench, 0, valid=0)
    errors = bench.error_answers
    bench.error_lines = {line}
    await access(bench, 3, RD_SHARED, line)
    check(bench.error_answers == errors + 1, "a read in the quarantined set had no error flag")


@cocotb.test()
async def lanes_same_set(dut):
    """Demand fills pick victims in the sets where lane E extracts, reserves and installs the
    lines of a locked frame; no fill takes a way that lane E holds and every line is checked."""
    bench = await engine_started(dut, SEED + 26, ready_rate=0.8)
    counts = lane_monitor(bench)
    page_set = bench.geometry.page_sets - 1
    pages = bench.pages(22, page_set=page_set)
    frame_page, local = pages[0], pages[1:]
    indices = [5, 6, 7, 8]
    frame_lines = [(frame_page << 6) | index for index in indices]
    for number, line in enumerate(frame_lines):
        await make_dirty(bench, number, line)
    await bench.drain()
    await bench.flush_cores()
    await set_lock(bench, frame_page)
    await bench.run(20)

    # The other pages share the frame's sets, more of them than a set has ways
    bench.pool = [(page << 6) | index for page in local for index in indices + [9]]
    bench.traffic = True
    reserved_ok = 0
    for rounds in range(8):
        extracted = {}
        for line in frame_lines:
            extracted[line] = rsp = await bench.op(EOP_EXTRACT, frame_page, line & 63)
            check(rsp["ok"] and rsp["present"] and rsp["line"] == line_value(bench, line),
                  f"round {rounds}: extract of {line:#x}: {rsp}")
        spare = await bench.op(EOP_RESERVE, frame_page, 9)
        if spare["ok"]:
            reserved_ok += 1
            bench.reserved.discard((bench.frame_set(frame_page, 9), spare["way"]))
        for line, got in extracted.items():
            rsp = await bench.op(EOP_INSTALL, frame_page, line & 63, way=got["way"], sharers=got["sharers"],
                                 owner=got["owner"], dirty=got["dirty"], line_valid=1, line=got["line"])
            check(rsp["ok"], f"round {rounds}: install of {line:#x}: {rsp}")
            bench.reserved.discard((bench.frame_set(frame_page, line & 63), got["way"]))
    await bench.drain()
    await set_lock(bench, 0, valid=0)
    await bench.flush_cores()
    await bench.read_back(bench.pool + frame_lines)
    dut._log.info(f"{bench.model.completed} requests, {bench.bridges.writes} writes, "
                  f"{reserved_ok} reservations, both lanes in {counts['both']} cycles")
    check(bench.bridges.writes > 0, "no fill had to evict a victim in the shared sets")
    check(reserved_ok > 0, "no reservation succeeded in the shared sets")


@cocotb.test()
async def lanes_evict_quota(dut):
    """Reservations that evict dirty victims while the eviction buffer is held busy take at
    most two entries, and a demand fill that needs an entry is still served."""
    bench = await engine_started(dut, SEED + 27)
    page_set = bench.geometry.page_sets - 1
    pages = bench.pages(19, page_set=page_set)
    frame_page, fillers, late = pages[0], pages[1:17], pages[17:]
    indices = list(range(10, 18))
    for number, page in enumerate(fillers):
        for index in indices:
            await make_dirty(bench, number % bench.num_banks, (page << 6) | index)
    await bench.drain()
    await bench.flush_cores()

    mine = {"max": 0, "busy": 0}
    lane = dut.u_pipe.u_engine.u_lane

    def sample():
        mine["max"] = max(mine["max"], int(lane.ev_count.value))
        mine["busy"] = max(mine["busy"], bin(int(dut.ev_busy.value)).count("1"))

    bench.samplers.append(sample)
    bench.bridges.hold_acks = True
    idents = [bench.issue(EOP_RESERVE, frame_page, index) for index in indices]
    await bench.run(400)
    served = sum(1 for ident in idents if ident in bench.eop_answers)
    check(served <= 2, f"{served} evicting reservations went through with the write acks held")
    demand = (late[0] << 6) | indices[0]
    bench.agents[0].new_request(0, RD_SHARED, demand)
    await bench.run(400)
    check(not bench.model.requests, "a demand fill was not served beside the lane-E evictions")
    bench.bridges.hold_acks = False
    answers = [await bench.answer(ident) for ident in idents]
    for index, rsp in zip(indices, answers):
        check(rsp["ok"], f"reservation at line {index}: {rsp}")
    await bench.drain()
    dut._log.info(f"lane E held at most {mine['max']} eviction entries, {mine['busy']} busy at most")
    check(mine["max"] == 2, f"lane E held at most {mine['max']} eviction entries, expected its quota of 2")


@cocotb.test()
async def lanes_write_buffer_full(dut):
    """Both lanes read and write only two of the four tag sub-banks, so the write buffer
    drains slowly and fills; the picks wait for room and every line is checked."""
    bench = await engine_started(dut, SEED + 28, ready_rate=1.0, issue_rate=1.0)
    pages = bench.pages(13)
    frame_page, local = pages[0], pages[1:]
    frame_lines = [(frame_page << 6) | index for index in range(64) if index % 4 < 2]
    for number, line in enumerate(frame_lines):
        await access(bench, number % bench.num_banks, RD_SHARED, line)
    await bench.drain()
    await bench.flush_cores()
    await set_lock(bench, frame_page)
    await bench.run(20)

    pressure = {"max": 0, "lane_e_held": 0}
    sched = dut.u_pipe.u_sched

    def sample():
        pressure["max"] = max(pressure["max"], int(dut.wbuf_count.value))
        if int(sched.le_valid.value) and not int(sched.le_wbuf_room.value):
            pressure["lane_e_held"] += 1

    bench.samplers.append(sample)
    bench.pool = [(page << 6) | index for page in local for index in range(64) if index % 4 < 2][:160]
    bench.traffic = True
    for rounds in range(3):
        idents = {line: bench.issue(EOP_EXTRACT, frame_page, line & 63) for line in frame_lines}
        extracted = {line: await bench.answer(ident) for line, ident in idents.items()}
        for line, rsp in extracted.items():
            check(rsp["ok"] and rsp["present"] and rsp["line"] == line_value(bench, line),
                  f"round {rounds}: extract of {line:#x}: {rsp}")
        await reinstall(bench, frame_page, extracted, f"round {rounds}")
    await unlock_and_read_back(bench, bench.pool + frame_lines)
    dut._log.info(f"write buffer held up to {pressure['max']} writes, lane E waited for room in "
                  f"{pressure['lane_e_held']} cycles")
    check(pressure["lane_e_held"] > 0, "lane E never waited for room in the write buffer")


@cocotb.test()
async def lanes_oldest_fit(dut):
    """Demand keeps sub-bank 0 busy while the engine queue holds bursts of extractions on
    every sub-bank, each followed by a second extraction of the same line. Lane E takes
    operations past a blocked head, and the second extraction always finds the line gone.
    Demand leaves gaps, because lane E never takes a sub-bank that demand uses in every cycle."""
    bench = await engine_started(dut, SEED + 31, ready_rate=1.0, issue_rate=0.05)
    pages = bench.pages(13)
    frame_page, local = pages[0], pages[1:]
    frame_lines = [(frame_page << 6) | index for index in range(24)]
    for number, line in enumerate(frame_lines):
        await access(bench, number % bench.num_banks, RD_SHARED, line)
    await bench.drain()
    await bench.flush_cores()
    await set_lock(bench, frame_page)
    await bench.run(20)

    # Queue order as the bench pushed it, and the sets that lane E reads
    shadow = []
    passed = {"count": 0, "takes": 0}

    def sample():
        if int(dut.tag_le_rd_valid.value):
            taken = int(dut.tag_le_rd_set.value)
            position = next((n for n, queued in enumerate(shadow) if queued == taken), None)
            if position is not None:
                passed["takes"] += 1
                passed["count"] += int(position > 0)
                shadow.pop(position)
        if int(dut.eop_valid.value) and int(dut.eop_ready.value):
            shadow.append(int(dut.eop_set.value))

    bench.samplers.append(sample)
    bench.pool = [(page << 6) | index for page in local for index in range(0, 64, 4)][:120]
    bench.traffic = True
    for rounds in range(3):
        first, second = {}, {}
        for line in frame_lines:
            first[line] = bench.issue(EOP_EXTRACT, frame_page, line & 63)
            second[line] = bench.issue(EOP_EXTRACT, frame_page, line & 63)
        extracted = {}
        for line in frame_lines:
            rsp = await bench.answer(first[line])
            check(rsp["ok"] and rsp["present"] and rsp["line"] == line_value(bench, line),
                  f"round {rounds}: first extract of {line:#x}: {rsp}")
            extracted[line] = rsp
            rsp = await bench.answer(second[line])
            check(not rsp["present"], f"round {rounds}: second extract of {line:#x} found the line: {rsp}")
        await reinstall(bench, frame_page, extracted, f"round {rounds}")
    await unlock_and_read_back(bench, bench.pool + frame_lines)
    dut._log.info(f"lane E took {passed['takes']} queued operations, {passed['count']} of them "
                  f"past an older one")
    check(passed["count"] > 0, "lane E never took an operation past an older one")


def stale_clear_monitor(bench, frame):
    """Count extractions picked beside lane D while the lock report of their frame was busy:
    the swap's own eviction had just put a line of the frame into the eviction buffer."""
    engine = bench.dut.u_pipe.u_engine
    record_bit = len(engine.op_record.value) - 1
    counts = {"stale": 0}
    last = {"beside_busy": False}

    def sample():
        if (last["beside_busy"] and int(engine.b_valid_reg.value) and not int(engine.b_fix_reg.value)
                and int(engine.op_kind.value) in (EOP_EXTRACT, EOP_EXCHANGE)
                and not engine.op_record.value.to_unsigned() >> record_bit & 1):
            counts["stale"] += 1
        busy = int(engine.lock_busy.value) & 1 or int(engine.lock_records.value) & ((1 << LOCK_RECORDS_W) - 1)
        last["beside_busy"] = bool(int(engine.le_d_sub.value) and int(engine.le_sel_cpn.value) == frame
                                   and busy)

    bench.samplers.append(sample)
    return counts


@cocotb.test()
async def lanes_evict_under_lock(dut):
    """Under a drained lock and demand traffic, lines that have no place are evicted between
    extractions of the frame's other lines, which may go beside lane D while the eviction
    makes the lock report busy. Then an open pending-miss record of the frame is extracted
    under the same traffic. Every line and the record's miss are checked at the end."""
    bench = await engine_started(dut, SEED + 32, ready_rate=0.8)
    pages = bench.pages(13)
    frame_page, local = pages[0], pages[1:]
    engine = dut.u_pipe.u_engine
    dirty = [(frame_page << 6) | index for index in range(12)]
    clean = [(frame_page << 6) | index for index in range(16, 24)]
    for number, line in enumerate(dirty):
        await make_dirty(bench, number % bench.num_banks, line)
    for number, line in enumerate(clean):
        await access(bench, number % bench.num_banks, RD_SHARED, line)
    await bench.drain()
    await bench.flush_cores()
    values = {line: line_value(bench, line) for line in dirty}
    await set_lock(bench, frame_page)
    await bench.run(20)

    # Lines to evict, as if they had arrived with the swap and found no way
    evicted = {}
    for line in dirty:
        rsp = await bench.op(EOP_EXTRACT, frame_page, line & 63)
        check(rsp["ok"] and rsp["present"] and rsp["dirty"] and rsp["line"] == values[line],
              f"extract of {line:#x}: {rsp}")
        evicted[line] = rsp
    counts = stale_clear_monitor(bench, frame_page)
    bench.pool = [(page << 6) | offset for page in local for offset in (0, 1, 2, 3, 17, 42)]
    bench.traffic = True
    absent = [(frame_page << 6) | index for index in range(32, 40)]
    for rounds, line in enumerate(dirty):
        got = evicted[line]
        evict = bench.issue(EOP_EVICT, frame_page, line & 63, dirty=1, line_valid=1, line=got["line"])

        # The extractions go into the queue once the eviction has been picked, so that some
        # are still waiting when the eviction reaches the lock report
        idents = {}
        for _ in range(2000):
            if evict in bench.eop_answers:
                break
            await bench.step()
            if not idents and int(engine.b_valid_reg.value) and int(engine.op_kind.value) == EOP_EVICT:
                idents = {other: bench.issue(EOP_EXTRACT, frame_page, other & 63) for other in clean + absent}
        rsp = await bench.answer(evict)
        if not idents:
            idents = {other: bench.issue(EOP_EXTRACT, frame_page, other & 63) for other in clean + absent}
        check(rsp["ok"], f"round {rounds}: evict of {line:#x}: {rsp}")
        bench.reserved.discard((bench.frame_set(frame_page, line & 63), got["way"]))
        extracted = {}
        for other, ident in idents.items():
            rsp = await bench.answer(ident)
            if other in clean:
                check(rsp["ok"] and rsp["present"] and rsp["line"] == line_value(bench, other),
                      f"round {rounds}: extract of {other:#x}: {rsp}")
                extracted[other] = rsp
            else:
                check(not rsp["present"] and not rsp["record_valid"],
                      f"round {rounds}: extract of the absent {other:#x}: {rsp}")
        await reinstall(bench, frame_page, extracted, f"round {rounds}")
        for _ in range(2000):
            if not int(engine.lock_busy.value) & 1:
                break
            await bench.step()
        check(not int(engine.lock_busy.value) & 1,
              f"round {rounds}: the eviction of {line:#x} never left the buffer")
    dut._log.info(f"{counts['stale']} extractions picked beside lane D with the lock report busy")
    check(counts["stale"] > 0, "no extraction went beside lane D while the eviction made the report busy")

    # A record of the frame, opened before the lock, leaves with its extraction
    await bench.drain()
    await set_lock(bench, 0, valid=0)
    record_line = (frame_page << 6) | 40
    bench.home.hold_fills = True
    txn = bench.agents[3].new_request(7, RD_SHARED, record_line)
    await bench.run(200)
    check(record_line in bench.home.entries, "the miss never reached the home")
    await set_lock(bench, frame_page)
    await bench.run(20)
    bench.traffic = True
    idents = {other: bench.issue(EOP_EXTRACT, frame_page, other & 63) for other in clean + [record_line]}
    extracted = {}
    for other, ident in idents.items():
        rsp = await bench.answer(ident)
        if other == record_line:
            check((rsp["record_valid"], rsp["record_kind"], rsp["record_core"], rsp["record_txn"])
                  == (1, RD_SHARED, 7, txn), f"record not extracted: {rsp}")
        else:
            check(rsp["ok"] and rsp["present"], f"extract of {other:#x} with the record: {rsp}")
            extracted[other] = rsp
    await reinstall(bench, frame_page, extracted, "record round")
    rsp = await bench.op(EOP_TRK_RESERVE, frame_page, 0)
    check(rsp["ok"], f"tracker reservation refused: {rsp}")
    rsp = await bench.op(EOP_INSTALL, frame_page, 40, record_valid=1, record_kind=RD_SHARED,
                         record_core=7, record_txn=txn)
    check(rsp["ok"], f"record install: {rsp}")
    bench.traffic = False
    await bench.run(100)
    await set_lock(bench, 0, valid=0)
    bench.home.hold_fills = False
    await bench.drain()
    check(bench.model.state(7, record_line) != "I", "the miss of the moved record was never answered")
    await bench.flush_cores()
    await bench.read_back(bench.pool + dirty + clean + [record_line])


async def tagdir_reset(bench, cycles=4):
    """A clk reset: the bench's models forget their state, memory keeps what was written."""
    dut = bench.dut
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    bench.in_reset = True
    bench.idle_inputs()
    bench.events.clear()
    bench.ctrl_queue.clear()
    bench.data_queue.clear()
    for agent in bench.agents:
        agent.clear()
    for home in bench.homes.values():
        home.clear()
    bench.others.clear()
    bench.bridges.clear()
    bench.data_assembler.partial.clear()
    bench.model.reset()
    bench.slots = [None] * len(bench.slot_source)
    bench.slot_state = ["free"] * len(bench.slot_source)
    bench.slot_wait = [0] * len(bench.slot_source)
    for pending in (bench.remap_pending, bench.inv_pending, bench.data_pending, bench.le_data_pending):
        pending.clear()
    bench.eop_queue.clear()
    bench.eop_offered = None
    bench.eop2_queue.clear()
    bench.eop2_offered = None
    bench.eop_pending.clear()
    bench.eop_answers.clear()
    bench.reserved.clear()
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        bench.cycle += 1
    dut.rst_n.value = 1
    bench.in_reset = False


@cocotb.test()
async def lanes_reset(dut):
    """A clk reset in a cycle in which both lanes pick, then an access and an engine
    operation ready in the first cycle after init."""
    bench = await engine_started(dut, SEED + 29, ready_rate=0.8)
    pages = bench.pages(9)
    frame_page, local = pages[0], pages[1:]
    frame_lines = [(frame_page << 6) | index for index in range(0, 64, 4)]
    bench.pool = [(page << 6) | offset for page in local for offset in (0, 1, 2, 3, 17, 42)]
    resets = 0
    for round_index in range(3):
        for number, line in enumerate(frame_lines):
            await access(bench, number % bench.num_banks, RD_SHARED, line)
        await bench.drain()
        await bench.flush_cores()
        await set_lock(bench, frame_page)
        await bench.run(20)
        bench.traffic = True
        for line in frame_lines:
            bench.issue(EOP_EXTRACT, frame_page, line & 63)
        for _ in range(3000):
            await bench.step()
            if int(dut.tag_rd_valid.value) and int(dut.tag_le_rd_valid.value):
                break
        else:
            continue
        await tagdir_reset(bench, cycles=1 + round_index)
        resets += 1

        # Both are waiting when init_done rises
        bench.agents[0].new_request(0, RD_UNIQUE, bench.pool[round_index])
        ident = bench.issue(EOP_SCAN, frame_page, frame_lines[0] & 63)
        await bench.wait_init()
        rsp = await bench.answer(ident)
        check(rsp["ok"] and not rsp["present"] and not rsp["record_valid"],
              f"scan after reset found the frame's line: {rsp}")
        await bench.drain()
    check(resets == 3, f"only {resets} resets landed with both lanes picking")
    bench.traffic = True
    await bench.run(800)
    await bench.drain()
    await bench.flush_cores()
    await bench.read_back(bench.pool + frame_lines)


@cocotb.test()
async def lanes_clean_errors_back_to_back(dut):
    """Clean shared lines extracted back to back all read uncorrectable errors; each waits for
    its own repair pass, which invalidates its sharers, and is logged once."""
    bench = await engine_started(dut, SEED + 30)
    page = bench.pages(1)[0]
    lines = [(page << 6) | index for index in range(24, 29)]
    for number, line in enumerate(lines):
        await access(bench, number, RD_SHARED, line)
        await access(bench, number + 1, RD_SHARED, line)
    await bench.drain()
    for line in lines:
        for key, value in list(bench.data.items()):
            if value == line_value(bench, line):
                bench.ecc_double.add(key)
    check(len(bench.ecc_double) == len(lines), f"lines not found in the data model: {bench.ecc_double}")
    await set_lock(bench, page)
    await bench.run(20)

    seen = len(bench.errors_seen)
    idents = [bench.issue(EOP_EXTRACT, page, line & 63, addr=line) for line in lines]
    answers = [await bench.answer(ident) for ident in idents]
    await bench.drain()
    for line, rsp in zip(lines, answers):
        check(rsp["ok"] and not rsp["present"] and rsp["uncorrectable"], f"extract of {line:#x}: {rsp}")
        bench.reserved.discard((bench.frame_set(page, line & 63), rsp["way"]))
    for number, line in enumerate(lines):
        for core in (number, number + 1):
            check(bench.model.state(core, line) == "I", f"core {core} kept {line:#x}")
    logged = sorted((cause, address) for _, cause, address in bench.errors_seen[seen:])
    check(logged == sorted((ERR_ECC, line) for line in lines), f"logged {logged}")
    await set_lock(bench, 0, valid=0)
    bench.ecc_double.clear()
    await bench.read_back(lines, core=7)


# Installs in lane D

def engine_pick_monitor(bench):
    """Record the sets that lane D and lane E read in every cycle with a pick, and whether a
    demand source was offered."""
    dut = bench.dut
    picks = []

    def sample():
        lane_d = int(dut.tag_rd_valid.value)
        lane_e = int(dut.tag_le_rd_valid.value)
        if lane_d or lane_e:
            picks.append(dict(cycle=bench.cycle, d=int(dut.tag_rd_set.value) if lane_d else None,
                              e=int(dut.tag_le_rd_set.value) if lane_e else None))

    bench.samplers.append(sample)
    return picks


async def locked_frame(bench, page, indices, dirty=True):
    """Lines of the page at the given indices, in the cache, with no core holding them, and
    the page's frame locked and drained."""
    lines = [(page << 6) | index for index in indices]
    for number, line in enumerate(lines):
        if dirty:
            await make_dirty(bench, number % bench.num_banks, line)
        else:
            await access(bench, number % bench.num_banks, RD_SHARED, line)
    await bench.drain()
    await bench.flush_cores()
    await set_lock(bench, page)
    await bench.run(20)
    return lines


@cocotb.test()
async def lanes_install_in_lane_d(dut):
    """With no demand offered, an install from the second port goes down lane D beside an
    extraction in lane E in one cycle, is answered on the second channel, and both lines
    read back after they are put back."""
    bench = await engine_started(dut, SEED + 40)
    page = bench.pages(1)[0]
    lines = await locked_frame(bench, page, [4, 9])
    got = await bench.op(EOP_EXTRACT, page, 9)
    check(got["ok"] and got["present"], f"extract of line 9: {got}")
    picks = engine_pick_monitor(bench)
    answers2 = bench.answers2
    extract = bench.issue(EOP_EXTRACT, page, 4)
    install = bench.issue(EOP_INSTALL, page, 9, port=2, way=got["way"], sharers=got["sharers"],
                          owner=got["owner"], dirty=got["dirty"], line_valid=1, line=got["line"])
    out = await bench.answer(extract)
    back = await bench.answer(install)
    check(out["ok"] and out["present"] and out["line"] == line_value(bench, lines[0]), f"extract of line 4: {out}")
    check(back["ok"] and not back["retry"] and back.get("channel") == 2 and back["way"] == got["way"],
          f"install of line 9: {back}")
    check(bench.answers2 == answers2 + 1, f"{bench.answers2 - answers2} answers on the second channel")
    set_4, set_9 = bench.frame_set(page, 4), bench.frame_set(page, 9)
    beside = [p for p in picks if p["d"] == set_9 and p["e"] == set_4]
    check(len(beside) == 1, f"the install and the extraction were not picked in one cycle: {picks}")
    await reinstall(bench, page, {lines[0]: out}, "line 4")
    await unlock_and_read_back(bench, lines)


@cocotb.test()
async def lanes_install_sub_bank_and_ports(dut):
    """An install in the sub-bank of the oldest entry waits for that entry, and an install
    never takes lane D beside an extraction that needs the shared ports to close a
    pending-miss record: lane D stays empty in that cycle."""
    bench = await engine_started(dut, SEED + 41)
    page = bench.pages(1)[0]
    lines = await locked_frame(bench, page, [4, 8, 9])
    set_of_index = {index: bench.frame_set(page, index) for index in (4, 5, 8, 9)}

    # Same sub-bank: extraction at index 4 first, the install at index 8 after it
    got = await bench.op(EOP_EXTRACT, page, 8)
    picks = engine_pick_monitor(bench)
    extract = bench.issue(EOP_EXTRACT, page, 4)
    install = bench.issue(EOP_INSTALL, page, 8, port=2, way=got["way"], sharers=got["sharers"],
                          owner=got["owner"], dirty=got["dirty"], line_valid=1, line=got["line"])
    out = await bench.answer(extract)
    back = await bench.answer(install)
    check(out["ok"] and back["ok"], f"extract {out}, install {back}")
    first_e = next(p["cycle"] for p in picks if p["e"] == set_of_index[4])
    first_i = next(p["cycle"] for p in picks if set_of_index[8] in (p["d"], p["e"]))
    check(first_i > first_e, f"the install at index 8 went ahead of or beside the extraction: {picks}")
    await reinstall(bench, page, {lines[0]: out}, "line 4")

    # An open pending-miss record on the frame: every extraction needs the ports
    await set_lock(bench, 0, valid=0)
    bench.home.hold_fills = True
    bench.agents[3].new_request(7, RD_SHARED, (page << 6) | 5)
    await bench.run(200)
    await set_lock(bench, page)
    await bench.run(20)
    got = await bench.op(EOP_EXTRACT, page, 9)
    picks.clear()
    extract = bench.issue(EOP_EXTRACT, page, 4)
    install = bench.issue(EOP_INSTALL, page, 9, port=2, way=got["way"], sharers=got["sharers"],
                          owner=got["owner"], dirty=got["dirty"], line_valid=1, line=got["line"])
    out = await bench.answer(extract)
    back = await bench.answer(install)
    check(out["ok"] and back["ok"], f"extract {out}, install {back}")
    extract_picks = [p for p in picks if p["e"] == set_of_index[4]]
    check(len(extract_picks) == 1 and extract_picks[0]["d"] is None,
          f"lane D was not empty beside the extraction that needs the ports: {picks}")
    await reinstall(bench, page, {lines[0]: out}, "line 4")
    bench.home.hold_fills = False
    await set_lock(bench, 0, valid=0)
    await bench.drain()
    await bench.flush_cores()
    await bench.read_back(lines + [(page << 6) | 5])


@cocotb.test()
async def lanes_hold_three_events(dut):
    """An uncorrectable extraction reaches F in the cycle in which a lane-E extraction and an
    install in lane D meet tag parity errors at C. The holding register takes three events
    in that cycle, and each is logged once while the error port is often busy."""
    bench = await engine_started(dut, SEED + 42)
    page_set = bench.geometry.page_sets - 1
    frame_page, other = bench.pages(2, page_set=page_set)
    first, second, placed = 0, 5, 10
    lines = await locked_frame(bench, frame_page, [first, second, placed])
    other_line = (other << 6) | placed
    await make_dirty(bench, 3, other_line)
    await bench.drain()
    await bench.flush_cores()
    got = await bench.op(EOP_EXTRACT, frame_page, placed)
    check(got["ok"] and got["present"], f"extract of line {placed}: {got}")
    await bench.run(50)
    for key, value in list(bench.data.items()):
        if value == line_value(bench, lines[0]):
            bench.ecc_double.add(key)
    await Timer(1, unit="ns")
    flip_tag_entry(bench, frame_page, second)
    flip_tag_entry(bench, other, placed)

    lane = dut.u_pipe.u_engine.u_lane
    pushes = {"three": 0, "most": 0}

    def sample():
        count = int(lane.err_push_f.value) + int(lane.err_push_c.value) + int(lane.err_push_install.value)
        pushes["most"] = max(pushes["most"], count)
        pushes["three"] += int(count == 3)

    bench.samplers.append(sample)
    bench.err_busy_rate = 0.5
    seen = len(bench.errors_seen)
    read = bench.issue(EOP_EXTRACT, frame_page, first, addr=lines[0])
    for _ in range(3):
        await bench.step()
    parity = bench.issue(EOP_EXTRACT, frame_page, second, addr=lines[1])
    install = bench.issue(EOP_INSTALL, frame_page, placed, port=2, addr=lines[2], way=got["way"],
                          sharers=got["sharers"], owner=got["owner"], dirty=got["dirty"], line_valid=1,
                          line=got["line"])
    read_rsp = await bench.answer(read)
    parity_rsp = await bench.answer(parity)
    install_rsp = await bench.answer(install)
    bench.err_busy_rate = 0.0
    await bench.run(50)
    check(read_rsp["ok"] and read_rsp["present"] and read_rsp["uncorrectable"], f"extract of line {first}: {read_rsp}")
    check(not parity_rsp["ok"] and parity_rsp["quarantined"], f"extract of line {second}: {parity_rsp}")
    check(install_rsp["ok"] and install_rsp.get("channel") == 2, f"install of line {placed}: {install_rsp}")
    check(pushes["three"] == 1, f"three events in one cycle {pushes['three']} times, at most {pushes['most']}")
    logged = sorted((cause, address) for _, cause, address in bench.errors_seen[seen:])
    expected = sorted([(ERR_ECC, lines[0]), (ERR_TAG_PARITY, lines[1]), (ERR_TAG_PARITY, lines[2])])
    check(logged == expected, f"logged {logged}, expected {expected}")
    rsp = await bench.op(EOP_INSTALL, frame_page, first, way=read_rsp["way"], dirty=1, poison=1,
                         line_valid=1, line=read_rsp["line"])
    check(rsp["ok"], f"install of line {first}: {rsp}")
    bench.reserved.discard((bench.frame_set(frame_page, first), read_rsp["way"]))
    await set_lock(bench, 0, valid=0)
    await bench.drain()
