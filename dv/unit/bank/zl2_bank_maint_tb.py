"""Maintenance commands at one bank: expected outcomes from a model of each line's state."""

import os

import cocotb

from model.coherence import E, I, M, RD_SHARED, RD_UNIQUE, S, WRITEBACK
from zl2_bank_bench import BankBench, Knobs, check
from zl2_bank_flits import LANE_REQ, LANE_RSP, OP_CREDIT, OP_MAINT, OP_MAINT_DONE, OP_SNP_DOWN, OP_SNP_INV
from zl2_bank_tb import find_way, flip_data_bits, request

SEED = int(os.environ.get("ZL2_SEED", "1"))

CLEAN, INVALIDATE, FLUSH = 1, 2, 3
OP_NAMES = {CLEAN: "clean", INVALIDATE: "invalidate", FLUSH: "flush"}
FOUND, WRITTEN, POISONED = 1, 2, 4
CAUSE_DATA, CAUSE_TAG, CAUSE_REMAP, CAUSE_AXI = 1, 2, 3, 4
ERR_REMAP_PARITY = 2
ERR_POISON_REMOVED = 5
STATUS = 8
ECC_UNCORRECTABLE = 6


class LineState:
    """What the testbench knows of one line in the L2 besides the L1 states: presence, the
    dirty and poison bits, and the directory (the cores the L2 thinks hold it, which keeps a
    core that dropped a clean copy silently)."""

    def __init__(self, present=False, dirty=False, poisoned=False, sharers=(), owner=False):
        self.present = present
        self.dirty = dirty
        self.poisoned = poisoned
        self.sharers = set(sharers)
        self.owner = owner


def expected(bench, op, line, state):
    """Flags, snoops and whether memory is written, from the line state and the core states."""
    holders = bench.model.holders(line)
    if not state.present:
        return {"flags": 0, "snoops": set(), "write": False}
    flags = FOUND
    if state.poisoned:
        flags |= POISONED
    owner_dirty = any(holders.get(core) == M for core in state.sharers)
    if op == CLEAN:
        if state.poisoned:
            return {"flags": flags, "snoops": set(), "write": False}
        owners = state.sharers if state.owner else set()
        write = state.dirty or owner_dirty
        return {"flags": flags | (WRITTEN if write else 0), "snoops": {(core, OP_SNP_DOWN) for core in owners},
                "write": write}
    snoops = {(core, OP_SNP_INV) for core in state.sharers}
    if op == INVALIDATE:
        return {"flags": flags, "snoops": snoops, "write": False}
    write = state.dirty or owner_dirty or state.poisoned
    return {"flags": flags | (WRITTEN if write else 0), "snoops": snoops, "write": write}


async def started(dut, seed, **knobs):
    bench = BankBench(dut, seed, Knobs(**knobs))
    await bench.start()
    await bench.wait_init()
    return bench


async def command(bench, op, line=None, set_way=None, limit=4000, wait=True):
    """One command on the register port. Returns flags and cause, or None when wait is False."""
    dut = bench.dut
    dut.s_maint_op.value = op
    if set_way is None:
        dut.s_maint_setway.value = 0
        dut.s_maint_addr.value = line
    else:
        dut.s_maint_setway.value = 1
        dut.s_maint_set.value = set_way[0]
        dut.s_maint_way.value = set_way[1]
    dut.s_maint_valid.value = 1
    await bench.step()
    dut.s_maint_valid.value = 0
    dut.s_maint_setway.value = 0
    if not wait:
        return None
    return await done(bench, limit)


async def done(bench, limit=4000):
    dut = bench.dut
    for _ in range(limit):
        await bench.step()
        if int(dut.m_maint_done_valid.value):
            return int(dut.m_maint_done_flags.value), int(dut.m_maint_done_cause.value)
    raise AssertionError(f"maintenance command not finished in {limit} cycles")


async def run_and_check(bench, op, line, state, set_way=None, cause=0):
    """Run one command and check its answer, its snoops and its memory write against the model."""
    want = expected(bench, op, line, state)
    snoops_before = len(bench.snoop_log)
    writes_before = len(bench.write_log)
    errors_before = len(bench.errors_seen)
    flags, seen_cause = await command(bench, op, line, set_way)
    await bench.drain()
    what = f"{OP_NAMES[op]} of {line << 6:#x}"
    check(flags == want["flags"], f"{what}: flags {flags:#x}, expected {want['flags']:#x}")
    check(seen_cause == cause, f"{what}: cause {seen_cause}, expected {cause}")
    snoops = {(core, snoop_op) for core, snoop_op, snooped in bench.snoop_log[snoops_before:] if snooped == line}
    check(snoops == want["snoops"], f"{what}: snoops {sorted(snoops)}, expected {sorted(want['snoops'])}")
    writes = [entry for entry in bench.write_log[writes_before:] if entry[0] == line]
    check(len(writes) == int(want["write"]), f"{what}: {len(writes)} memory writes, expected {int(want['write'])}")
    for _, _, maint_write, holders in writes:
        check(maint_write, f"{what}: memory write without the maintenance flag")
        if op == FLUSH:
            check(not holders, f"{what}: written while cores still hold it ({holders})")
    logged = [entry for entry in bench.errors_seen[errors_before:] if entry[1] == ERR_POISON_REMOVED]
    if state.present and state.poisoned and op != CLEAN:
        check(logged and logged[0][2] == line, f"{what}: poisoned line removed without its log entry")
    else:
        check(not logged, f"{what}: unexpected poisoned-line log {logged}")

    # The line's state after the command
    if not state.present:
        return flags
    for core in range(bench.geometry.num_cores):
        value = bench.model.state(core, line)
        if op == CLEAN:
            check(value not in (E, M), f"{what}: core {core} still owns the line in {value}")
        else:
            check(value == I, f"{what}: core {core} still holds the line in {value}")
    if op == CLEAN and not state.poisoned and cause == 0:
        state.dirty = False
        state.owner = False
    if op != CLEAN:
        state.sharers = set()
        if op == INVALIDATE:
            bench.model.forget(line)
        state.present = False
        state.dirty = False
        state.poisoned = False
    return flags


async def misses_for(bench, line, core):
    """Read a line and tell whether the read went to memory."""
    before = bench.home.misses_taken
    if bench.model.state(core, line) == I:
        request(bench, core, RD_SHARED, line)
        await bench.drain()
    return bench.home.misses_taken > before


async def setup(bench, line, kind):
    """Bring a line into one of the directed states. Returns its LineState."""
    cores = bench.geometry.num_cores
    if kind == "absent":
        return LineState()
    if kind == "l2_clean":
        # Two readers that drop their copies silently stay in the directory
        for core in (0, 3 % cores):
            request(bench, core, RD_SHARED, line)
            await bench.drain()
        for core in (0, 3 % cores):
            bench.model.drop(core, line)
        return LineState(present=True, sharers={0, 3 % cores})
    if kind == "exclusive":
        request(bench, 1, RD_SHARED, line)
        await bench.drain()
        check(bench.model.state(1, line) == E, "first reader did not get E")
        return LineState(present=True, sharers={1}, owner=True)
    if kind == "sharers":
        readers = {0, 3 % cores, 5 % cores}
        for core in sorted(readers):
            request(bench, core, RD_SHARED, line)
            await bench.drain()
        return LineState(present=True, sharers=readers)
    if kind == "modified":
        core = 2 % cores
        request(bench, core, RD_UNIQUE, line)
        await bench.drain()
        bench.model.store(core, line, bench.random_line())
        return LineState(present=True, sharers={core}, owner=True)
    if kind == "l2_dirty":
        core = 2 % cores
        request(bench, core, RD_UNIQUE, line)
        await bench.drain()
        bench.model.store(core, line, bench.random_line())
        request(bench, core, WRITEBACK, line)
        await bench.drain()
        return LineState(present=True, dirty=True)
    if kind == "dirty_sharers":
        state = await setup(bench, line, "l2_dirty")
        for core in (1, 6 % cores):
            request(bench, core, RD_SHARED, line)
            await bench.drain()
        state.sharers = {1, 6 % cores}
        return state
    if kind == "poisoned":
        state = await setup(bench, line, "l2_dirty")
        set_index, way, _, _ = find_way(bench, line)
        check(way is not None, "dirty line is not in the tags")
        flip_data_bits(bench, set_index, way, [3, 10])
        bench.error_lines.add(line)
        request(bench, 0, RD_SHARED, line)
        await bench.drain()
        check(bench.error_answers > 0, "the read of the corrupted dirty line was not flagged")
        # The reader got the error flag, so the repair pass takes it out of the directory
        state.poisoned = True
        state.sharers = set()
        state.owner = False
        return state
    raise ValueError(kind)


KINDS = ("absent", "l2_clean", "exclusive", "sharers", "modified", "l2_dirty", "dirty_sharers", "poisoned")


@cocotb.test()
async def by_address(dut):
    """Every operation on a line in each directed state, then a read to see what stayed."""
    bench = await started(dut, SEED + 40)
    pages = bench.pages(3 * len(KINDS))
    index = 0
    for op in (CLEAN, INVALIDATE, FLUSH):
        for kind in KINDS:
            line = (pages[index] << 6) | (index % 64)
            index += 1
            state = await setup(bench, line, kind)
            if state.poisoned and op == FLUSH:
                bench.raw_write_lines.add(line)
            was_present = state.present
            await run_and_check(bench, op, line, state)
            if kind == "poisoned":
                continue
            missed = await misses_for(bench, line, 7 % bench.geometry.num_cores)
            if op == CLEAN:
                check(missed == (not was_present), f"clean of a {kind} line: read after it missed {missed}")
            else:
                check(missed, f"{OP_NAMES[op]} of a {kind} line: the line is still in the L2")
    await bench.read_back([line for line in bench.memory if line not in bench.error_lines])


@cocotb.test()
async def repeated_clean(dut):
    """A clean twice: the second finds the line clean and writes nothing."""
    bench = await started(dut, SEED + 41)
    line = (bench.pages(1)[0] << 6) | 9
    state = await setup(bench, line, "modified")
    await run_and_check(bench, CLEAN, line, state)
    await run_and_check(bench, CLEAN, line, state)
    await run_and_check(bench, FLUSH, line, state)


@cocotb.test()
async def miss_in_flight(dut):
    """A command on a line whose miss is open waits for the fill and its completion."""
    bench = await started(dut, SEED + 42)
    line = (bench.pages(1)[0] << 6) | 17
    bench.home.hold_fills = True
    request(bench, 0, RD_SHARED, line)
    for _ in range(400):
        await bench.step()
        if bench.home.held:
            break
    check(bench.home.held, "the miss never produced a fill")
    await command(bench, FLUSH, line, wait=False)
    for _ in range(300):
        await bench.step()
        check(not int(dut.m_maint_done_valid.value), "the flush finished before the miss")
    snoops_before = len(bench.snoop_log)
    bench.home.release()
    flags, cause = await done(bench)
    await bench.drain()
    check(flags == FOUND and cause == 0, f"flush after the fill: flags {flags:#x} cause {cause}")
    snoops = {(core, op) for core, op, snooped in bench.snoop_log[snoops_before:] if snooped == line}
    check(snoops == {(0, OP_SNP_INV)}, f"flush after the fill snooped {snoops}")
    check(bench.model.state(0, line) == I, "the reader still holds the flushed line")


@cocotb.test()
async def by_set_and_way(dut):
    """Commands by set and way on the way that holds a line and on an empty way."""
    bench = await started(dut, SEED + 43)
    pages = bench.pages(6, page_set=1)
    for number, (op, kind) in enumerate(((FLUSH, "dirty_sharers"), (CLEAN, "modified"),
                                         (INVALIDATE, "sharers"), (FLUSH, "exclusive"))):
        line = (pages[number] << 6) | (20 + number)
        state = await setup(bench, line, kind)
        set_index, way, _, _ = find_way(bench, line)
        check(way is not None, f"{kind} line is not in the tags")
        empty = (way + 1 + number) % 16
        # The set holds this page's line and lines of the earlier pages only where
        # their line in page matches, which it never does here
        await run_and_check(bench, op, line, LineState(), set_way=(set_index, empty))
        await run_and_check(bench, op, line, state, set_way=(set_index, way))
        if op != CLEAN:
            check(find_way(bench, line)[1] is None, "the line is still in the tags")


@cocotb.test()
async def errors(dut):
    """Write error, tag parity and an uncorrectable error found by the command itself."""
    bench = await started(dut, SEED + 44)
    pages = bench.pages(6)
    cores = bench.geometry.num_cores

    # AXI write error: the clean ends with cause 4 and the line stays dirty
    line = (pages[0] << 6) | 4
    state = await setup(bench, line, "l2_dirty")
    bench.write_error_lines.add(line)
    flags, cause = await command(bench, CLEAN, line)
    await bench.drain()
    check(cause == CAUSE_AXI and flags == FOUND, f"clean with a write error: flags {flags:#x} cause {cause}")
    bench.write_error_lines.clear()
    await run_and_check(bench, CLEAN, line, state)

    # Uncorrectable data in a dirty line: a flush still writes and removes it
    line = (pages[1] << 6) | 5
    state = await setup(bench, line, "l2_dirty")
    set_index, way, _, _ = find_way(bench, line)
    flip_data_bits(bench, set_index, way, [100, 101])
    bench.raw_write_lines.add(line)
    writes_before = len(bench.write_log)
    flags, cause = await command(bench, FLUSH, line)
    await bench.drain()
    check(cause == CAUSE_DATA and flags == FOUND | WRITTEN | POISONED,
          f"flush of a corrupted dirty line: flags {flags:#x} cause {cause}")
    check(any(entry[0] == line for entry in bench.write_log[writes_before:]), "the corrupted line was not written")
    check(any(cause == 0 and addr == line for _, cause, addr in bench.errors_seen),
          "the error the flush found was not logged")
    check(find_way(bench, line)[1] is None, "the flushed line is still in the tags")

    # Uncorrectable data in a dirty line: a clean leaves it poisoned
    line = (pages[2] << 6) | 6
    state = await setup(bench, line, "l2_dirty")
    set_index, way, _, _ = find_way(bench, line)
    flip_data_bits(bench, set_index, way, [7, 8])
    writes_before = len(bench.write_log)
    flags, cause = await command(bench, CLEAN, line)
    await bench.drain()
    check(cause == CAUSE_DATA and flags == FOUND | POISONED,
          f"clean of a corrupted dirty line: flags {flags:#x} cause {cause}")
    check(not any(entry[0] == line for entry in bench.write_log[writes_before:]), "the corrupted line was written")
    bench.error_lines.add(line)
    answers = bench.error_answers
    request(bench, 3 % cores, RD_SHARED, line)
    await bench.drain()
    check(bench.error_answers == answers + 1, "a read of the line the clean found corrupted was not flagged")

    # Tag parity error in the set: nothing is touched
    line = (pages[3] << 6) | 8
    await setup(bench, line, "exclusive")
    set_index, way, _, entry_w = find_way(bench, line)
    ram = bench.dut.u_tagdir.u_array.g_sub[set_index & 3].u_ram
    word = ram.mem[set_index >> 2].value.to_unsigned()
    ram.mem[set_index >> 2].value = word ^ (1 << (way * entry_w + 3))
    snoops_before = len(bench.snoop_log)
    flags, cause = await command(bench, FLUSH, line)
    await bench.drain()
    check(cause == CAUSE_TAG and flags == 0, f"flush in a quarantined set: flags {flags:#x} cause {cause}")
    check(len(bench.snoop_log) == snoops_before, "a command in a quarantined set snooped")
    check(bench.model.state(1, line) == E, "the holder lost its copy")
    flags, cause = await command(bench, INVALIDATE, line, set_way=(set_index, way))
    check(cause == CAUSE_TAG and flags == 0, f"invalidate by set and way there: flags {flags:#x} cause {cause}")


@cocotb.test()
async def remap_parity(dut):
    """A remap parity error in the inverse set of the line's frame: nothing is touched, the
    error is logged and the bank shows a quarantined set."""
    bench = await started(dut, SEED + 47)
    pages = bench.pages(6)
    line = (pages[4] << 6) | 11
    await setup(bench, line, "l2_dirty")
    status = await bench.sideband_read(STATUS)
    check(status & 2 == 0, f"BANK_STATUS {status:#x} before the remap error")
    remap_sets = max(1, min(1024, bench.bank_bytes // 512) // 8)
    index = (pages[4] >> bench.geometry.bank_bits) % remap_sets
    row = bench.dut.u_remap.u_inv_ram.mem[index]
    row.value = int(row.value) ^ 1
    writes_before = len(bench.write_log)
    flags, cause = await command(bench, CLEAN, line)
    await bench.drain()
    check(cause == CAUSE_REMAP and flags == 0, f"clean with a remap parity error: flags {flags:#x} cause {cause}")
    check(len(bench.write_log) == writes_before, "a command that met a remap parity error wrote memory")
    check(any(cause == ERR_REMAP_PARITY for _, cause, _ in bench.errors_seen), "no remap parity error logged")
    status = await bench.sideband_read(STATUS)
    check(status & 2, f"BANK_STATUS {status:#x} shows no quarantined set after the remap error")


@cocotb.test()
async def ring_commands(dut):
    """A MAINT from another bank, a stale MAINT sent home, and a MAINT_DONE for this home."""
    bench = await started(dut, SEED + 45)
    bench.allow_other_banks = True
    other = (bench.bank + 1) % bench.num_banks
    other_ep = bench.flits.bank_ep(other)

    # A MAINT for a line living here, from another bank: done here because this is
    # the line's OS home, and the slot's credit goes back to the sender
    line = (bench.pages(1)[0] << 6) | 30
    state = await setup(bench, line, "modified")
    want = expected(bench, FLUSH, line, state)
    bench.to_bank_ctrl(bench.flits.ctrl(lane=LANE_REQ, dst=bench.bank_ep, src=other_ep, op=OP_MAINT,
                                        addr=line, cpn=line >> 6, aux=FLUSH))
    flags, cause = await done(bench)
    await bench.drain()
    check(flags == want["flags"] and cause == 0, f"ring flush: flags {flags:#x} cause {cause}")
    credits = [fields for lane, fields in bench.other_bank_flits
               if lane == "rsp" and fields["op"] == OP_CREDIT and fields["dst"] == other_ep]
    check(len(credits) == 1, f"{len(credits)} credits back to bank {other}")

    # A MAINT naming a frame of another bank is stale and goes to the page's OS home
    page = (bench.pages(1)[0] & ~(bench.num_banks - 1)) | other
    stale_line = (page << 6) | 3
    bench.to_bank_ctrl(bench.flits.ctrl(lane=LANE_REQ, dst=bench.bank_ep, src=other_ep, op=OP_MAINT,
                                        addr=stale_line, cpn=page, aux=CLEAN))
    await bench.run(200)
    sent = [fields for lane, fields in bench.other_bank_flits if lane == "req" and fields["op"] == OP_MAINT]
    check(len(sent) == 1 and sent[0]["addr"] == stale_line and sent[0]["dst"] == other_ep
          and sent[0]["aux"] & 3 == CLEAN and sent[0]["cpn"] == page,
          f"stale MAINT forwarded as {sent}")
    check(not int(dut.m_maint_done_valid.value), "the forwarded command finished here")
    # The forward took the bank's one REQ credit toward that bank
    bench.to_bank_ctrl(bench.flits.ctrl(lane=LANE_RSP, dst=bench.bank_ep, src=other_ep, op=OP_CREDIT, aux=0))

    # MAINT_DONE from the live bank reaches the register port unchanged
    bench.to_bank_ctrl(bench.flits.ctrl(lane=LANE_RSP, dst=bench.bank_ep, src=other_ep, op=OP_MAINT_DONE,
                                        addr=stale_line, txn=CAUSE_REMAP, aux=FOUND | POISONED))
    flags, cause = await done(bench, limit=100)
    check(flags == FOUND | POISONED and cause == CAUSE_REMAP, f"MAINT_DONE gave flags {flags:#x} cause {cause}")


@cocotb.test()
async def under_traffic(dut):
    """Commands on random lines while every core runs random traffic on the same lines."""
    bench = await started(dut, SEED + 46, issue_rate=0.4)
    bench.set_pool(bench.pages(6), 4)
    bench.traffic = True
    rng = bench.rng
    for _ in range(12):
        await bench.run(rng.randint(50, 300))
        line = rng.choice(bench.pool)
        op = rng.choice((CLEAN, FLUSH))
        flags, cause = await command(bench, op, line)
        check(cause == 0, f"{OP_NAMES[op]} under traffic ended with cause {cause}")
        check(flags & POISONED == 0, f"{OP_NAMES[op]} under traffic flags {flags:#x}")
    await bench.drain()
    await bench.flush_cores()
    await bench.read_back(bench.pool)


@cocotb.test()
async def full_eviction_buffer(dut):
    """A command that needs an eviction entry while every entry waits for its write acknowledgment
    backs off: it takes at most one pipeline pass in 16 cycles, and requests behind it are served."""
    bench = await started(dut, SEED + 48, store_rate=1.0, writeback_rate=0.0, issue_rate=0.6, drop_rate=0.0,
                          cores=(0, 1))
    pages = bench.pages(48)
    target = (pages[40] << 6) | 5
    state = await setup(bench, target, "l2_dirty")
    reader = (pages[41] << 6) | 9
    request(bench, 2, RD_SHARED, reader)
    await bench.drain()

    # Dirty victims of one set, from cores 0 and 1, fill the buffer, and their
    # writes are never acknowledged
    bench.bridges.hold_acks = True
    bench.set_pool(pages[:40], 1)
    bench.traffic = True
    full = False
    for _ in range(6000):
        await bench.step()
        if int(dut.u_tagdir.ev_busy.value) == 0xFF:
            full = True
            break
    check(full, "the eviction buffer never filled")
    bench.traffic = False
    await bench.run(200)

    # The flush needs an entry and is sent back at every pass
    local = bench.geometry.num_banks // 2 * 2 + bench.geometry.num_banks
    ingress = dut.u_ingress
    await command(bench, FLUSH, target, wait=False)
    passes = 0
    cycles = 800
    served_before = len(bench.grant_times)
    request(bench, 3, RD_SHARED, reader)
    for _ in range(cycles):
        await bench.step()
        if int(ingress.res_valid.value) and int(ingress.res_index.value) == local:
            passes += 1
        check(not int(dut.m_maint_done_valid.value), "the flush finished without an eviction entry")
    check(int(dut.u_tagdir.ev_busy.value) == 0xFF, "an eviction entry freed while its acknowledgment was held")
    dut._log.info(f"{passes} passes of the blocked command in {cycles} cycles")
    check(passes <= cycles // 16 + 4, f"the blocked command took {passes} passes in {cycles} cycles")
    check(len(bench.grant_times) > served_before, "a read hit behind the blocked command was not served")

    # Once the writes are acknowledged the flush goes ahead as usual
    want = expected(bench, FLUSH, target, state)
    writes_before = len(bench.write_log)
    bench.bridges.hold_acks = False
    flags, cause = await done(bench, limit=20000)
    check(flags == want["flags"] and cause == 0, f"flush after the buffer drained: flags {flags:#x} cause {cause}")
    await bench.drain(limit=40000)
    check(any(entry[0] == target for entry in bench.write_log[writes_before:]), "the flushed line was not written")


@cocotb.test()
async def kept_eviction_entry(dut):
    """A flush sent back for a full eviction buffer, while misses with dirty victims go on, gets the first
    entry that frees: no other operation takes the last free entry before the flush takes one, and the
    flush passes stage C within 16 cycles of the release."""
    bench = await started(dut, SEED + 49, store_rate=1.0, writeback_rate=0.0, issue_rate=0.6, drop_rate=0.0,
                          cores=(0, 1))
    pages = bench.pages(48)
    target = (pages[40] << 6) | 5
    state = await setup(bench, target, "l2_dirty")
    tagdir = dut.u_tagdir
    entries = len(tagdir.ev_busy.value)
    every = (1 << entries) - 1

    bench.bridges.hold_acks = True
    bench.set_pool(pages[:40], 1)
    bench.traffic = True
    for _ in range(6000):
        await bench.step()
        if int(tagdir.ev_busy.value) == every:
            break
    check(int(tagdir.ev_busy.value) == every, "the eviction buffer never filled")
    await bench.run(200)

    # The flush is sent back while fills wait for entries too
    want = expected(bench, FLUSH, target, state)
    await command(bench, FLUSH, target, wait=False)
    await bench.run(100)
    check(int(tagdir.ev_busy.value) == every, "an eviction entry freed while its acknowledgment was held")

    # Let the held acknowledgments go until an entry frees, then hold the rest again. The bound counts
    # the cycles in which stage A is open and the read-data queue has room.
    sched = tagdir.u_pipe.u_sched
    bench.bridges.hold_acks = False
    released = None
    taken = []
    open_cycles = 0
    for _ in range(4000):
        await bench.step()
        free = entries - bin(int(tagdir.ev_busy.value)).count("1")
        if released is None and free:
            released = bench.cycle
            bench.bridges.hold_acks = True
        if released is None:
            continue
        open_cycles += int(sched.pick_open.value) and int(sched.dat_room.value)
        if not int(tagdir.ev_alloc_valid.value):
            continue
        if int(tagdir.ev_alloc_maint.value):
            break
        if free == 1:
            taken.append(bench.cycle)
    else:
        raise AssertionError("the flush took no eviction entry within 4000 cycles of the release")
    dut._log.info(f"first entry freed at cycle {released}, taken by the flush at cycle {bench.cycle}, "
                  f"{open_cycles} cycles of open stage A later")
    check(not taken, f"other operations took the last free eviction entry at cycles {taken} before the flush")
    check(open_cycles <= 16, f"the flush took the kept entry {open_cycles} open cycles after the release")

    bench.traffic = False
    bench.bridges.hold_acks = False
    flags, cause = await done(bench, limit=20000)
    check(flags == want["flags"] and cause == 0, f"flush with a kept entry: flags {flags:#x} cause {cause}")
    await bench.drain(limit=40000)


@cocotb.test()
async def repairs_queued(dut):
    """While one uncorrectable-error repair waits, a clean line with a double-bit error is repaired
    too, and a clean that finds an error in a dirty line leaves it poisoned as it reports."""
    bench = await started(dut, SEED + 49)
    cores = bench.geometry.num_cores
    pages = bench.pages(4)
    waiting = (pages[0] << 6) | 12
    clean = (pages[1] << 6) | 14
    dirty = (pages[2] << 6) | 15
    for line in (waiting, dirty):
        await setup(bench, line, "l2_dirty")
    request(bench, 2, RD_SHARED, clean)
    await bench.drain()
    for line, bits in ((waiting, [3, 10]), (clean, [5, 40]), (dirty, [7, 20])):
        set_index, way, _, _ = find_way(bench, line)
        check(way is not None, f"line {line << 6:#x} is not in the tags")
        flip_data_bits(bench, set_index, way, bits)
    bench.error_lines |= {waiting, dirty}
    ecc_before = await bench.sideband_read(ECC_UNCORRECTABLE)

    # The repair that poisons the first dirty line waits while its reader has
    # not acknowledged the error answer
    bench.knobs.ack_delay = (500, 500)
    request(bench, 0, RD_SHARED, waiting)
    await bench.run(60)
    check(bench.error_answers == 1, f"{bench.error_answers} error answers after the read of the dirty line")

    # A clean line with a double-bit error meanwhile: evicted and its reader retried
    retries = bench.retries
    request(bench, 1, RD_SHARED, clean)
    await bench.run(150)
    check(bench.retries > retries, "the read of the clean line was not retried while the first repair waited")

    # A clean finds the error in another dirty line meanwhile
    flags, cause = await command(bench, CLEAN, dirty)
    check(cause == CAUSE_DATA and flags == FOUND | POISONED,
          f"clean of a corrupted dirty line: flags {flags:#x} cause {cause}")
    bench.knobs.ack_delay = (0, 6)
    await bench.drain()

    check(bench.error_answers == 1, f"{bench.error_answers} error answers, only the first dirty line's read "
          f"expected")
    check(bench.model.state(2, clean) == I, "the sharer of the clean line was not invalidated")
    await bench.read_back([clean], core=3 % cores)
    ecc_after = await bench.sideband_read(ECC_UNCORRECTABLE)
    check(ecc_after == ecc_before + 3, f"ECC uncorrectable counter went from {ecc_before} to {ecc_after}, "
          f"expected three errors")

    # Both dirty lines were poisoned by their repairs: reads are flagged and find no new error
    for line in (waiting, dirty):
        answers = bench.error_answers
        request(bench, 3 % cores, RD_SHARED, line)
        await bench.drain()
        check(bench.error_answers == answers + 1, f"a read of poisoned line {line << 6:#x} was not flagged")
    ecc_last = await bench.sideband_read(ECC_UNCORRECTABLE)
    check(ecc_last == ecc_after, f"ECC uncorrectable counter went from {ecc_after} to {ecc_last}: a line "
          f"reported as poisoned was found bad again")


def line_entry(bench, line):
    """Sharer mask and poison bit of a line's tag entry."""
    set_index, way, entry, _ = find_way(bench, line)
    check(way is not None, f"line {line << 6:#x} is not in the tags")
    tag_w = 33 - bench.geometry.bank_bits - bench.geometry.page_set_bits
    cores = bench.geometry.num_cores
    sharers = {core for core in range(cores) if (entry >> (1 + tag_w + core)) & 1}
    poisoned = bool((entry >> (1 + tag_w + cores + 2)) & 1)
    return sharers, poisoned


@cocotb.test()
async def repair_queue_full(dut):
    """A snoop's completion that reads a corrupted dirty line while four repairs wait leaves the
    line poisoned and its directory with the snooped core only."""
    bench = await started(dut, SEED + 53)
    cores = bench.geometry.num_cores
    pages = bench.pages(5)
    held = [(page << 6) | (20 + index) for index, page in enumerate(pages[:4])]
    target = (pages[4] << 6) | 30
    owner = 1
    reader = 6 % cores
    for line in held + [target]:
        await setup(bench, line, "l2_dirty")
    request(bench, owner, RD_SHARED, target)
    await bench.drain()
    check(bench.model.state(owner, target) == E, f"owner holds {bench.model.state(owner, target)}, expected E")
    for line in held + [target]:
        set_index, way, _, _ = find_way(bench, line)
        flip_data_bits(bench, set_index, way, [4, 11])
    bench.error_lines |= set(held) | {target}
    ecc_before = await bench.sideband_read(ECC_UNCORRECTABLE)

    # Four dirty lines read while their readers hold back the acknowledgments,
    # so every repair waits and the queue stays full
    bench.knobs.ack_delay = (900, 900)
    for index, line in enumerate(held):
        request(bench, (0, 3, 4, 5)[index] % cores, RD_SHARED, line)
    queue = dut.u_tagdir.u_pipe.u_readout.ecc_valid_reg
    for _ in range(400):
        await bench.step()
        if int(queue.value) == 0xF and bench.error_answers == 4:
            break
    check(int(queue.value) == 0xF, f"repair queue {int(queue.value):#x}, expected four entries held")
    check(bench.error_answers == 4, f"{bench.error_answers} error answers for the four dirty lines")

    # The owner is snooped down without data, so the completion reads the bad copy
    request(bench, reader, RD_SHARED, target)
    await bench.run(200)
    check(int(queue.value) == 0xF, "a held repair finished before its reader acknowledged")
    bench.knobs.ack_delay = (0, 6)
    await bench.drain(limit=40000)

    check(bench.error_answers == 5, f"{bench.error_answers} error answers, expected one per corrupted line")
    check(bench.model.state(reader, target) == I, "the reader of the corrupted line holds it")
    check(bench.model.state(owner, target) == S, f"the snooped owner holds {bench.model.state(owner, target)}")
    for line in held + [target]:
        sharers, poisoned = line_entry(bench, line)
        check(poisoned, f"dirty line {line << 6:#x} with a double-bit error is not poisoned")
        want = {owner} if line == target else set()
        check(sharers == want, f"directory of {line << 6:#x} names cores {sorted(sharers)}, expected "
              f"{sorted(want)}")
    ecc_after = await bench.sideband_read(ECC_UNCORRECTABLE)
    check(ecc_after == ecc_before + 5, f"ECC uncorrectable counter went from {ecc_before} to {ecc_after}, "
          f"expected five errors")

    # The poisoned line answers with the error flag and is not found bad again
    answers = bench.error_answers
    request(bench, 3 % cores, RD_SHARED, target)
    await bench.drain()
    check(bench.error_answers == answers + 1, "a read of the poisoned line was not flagged")
    check(await bench.sideband_read(ECC_UNCORRECTABLE) == ecc_after, "the poisoned line was found bad again")
