"""Top-level cocotb tests of the maintenance commands, checked against the reference model."""

import os

import cocotb
from cocotb.triggers import RisingEdge

from bench import Bench
from maint import (DOUBLE_FLIP, MAINT_OP_NAMES, Check, Slots, bank_handle, check_in_l2, clear_error_log, command_text,
                   counter, describe, expect_error_log, expect_irq, expect_no_error_log, flip_data, flip_forward_set,
                   flip_tag, hold_write_responses, holders, line_place, maint, maint_cause, maint_command, maint_start,
                   maint_wait, prepare, sample_command, sample_outcome, settle, spare_core, tag_entry_width)
from model import registers as regs
from model.geometry import WAYS
from swap_errors import BankRams

SEED = int(os.environ.get("ZL2_SEED", "1"))

QUIET = {"hints": 0.0}
BASE_PAGE = 0x2B7C0000
MATRIX_STATES = ["absent", "l2_clean", "l2_dirty", "E", "M", "S3", "S3_dirty", "M_dirty"]
CLEAN, INVALIDATE, FLUSH = regs.MAINT_CLEAN, regs.MAINT_INVALIDATE, regs.MAINT_FLUSH


async def new_bench(dut, seed=SEED, irq_enable=1 << regs.IRQ_MAINT_DONE, **options):
    settings = {"capacity": 32}
    settings.update(QUIET)
    settings.update(options)
    bench = Bench(dut, seed, **settings)
    await bench.start()
    bench.model.trace = []
    await bench.reg_write(regs.IRQ_ENABLE, irq_enable)
    return bench


def core_order(bench, index):
    """Four distinct cores, rotated so that every case mixes the two clusters differently."""
    cores = len(bench.cores)
    return [(index + k) % cores for k in range(4)]


async def command(bench, op, mode, address, what, present=True, limit=6000):
    """Run a command by address, or by set and way trying every way of the line's set in turn.

    Gives (status, way, check); the check was opened just before the command that acted on the line.
    """
    line = address >> 6
    if mode == "address":
        check = Check(bench, op, line, what)
        status = await maint(bench, op, address=address, limit=limit)
        return status, None, check
    bank, set_index, _ = line_place(bench, address)
    for way in range(WAYS):
        mark = len(bench.model.trace)
        check = Check(bench, op, line, f"{what}, way {way}")
        status = await maint(bench, op, setway=(bank, set_index, way), limit=limit)
        if status & regs.MAINT_FOUND:
            if not present:
                bench.fail(f"{what}: way {way} of set {set_index:#x} of bank {bank} reports a line where "
                           f"the set should be empty ({describe(status)})")
            return status, way, check
        check.done()
        if status & (regs.MAINT_ERROR | regs.MAINT_WRITTEN | regs.MAINT_POISONED) or not status & regs.MAINT_DONE:
            bench.fail(f"{what}: empty way {way} ended with {describe(status)}, expected DONE alone")
        if bench.model.trace[mark:]:
            bench.fail(f"{what}: a command on empty way {way} made port traffic {bench.model.trace[mark:]}")
        await expect_irq(bench, [regs.IRQ_MAINT_DONE], f"{what}, way {way}")
    if present:
        bench.fail(f"{what}: no way of set {set_index:#x} of bank {bank} holds the line")
    return status, None, None


async def again(bench, op, mode, address, way, what):
    """The same command once more on the same line, by address or at the way found before."""
    line = address >> 6
    check = Check(bench, op, line, what)
    if mode == "address":
        status = await maint(bench, op, address=address)
    else:
        bank, set_index, _ = line_place(bench, address)
        status = await maint(bench, op, setway=(bank, set_index, way))
    return status, check


async def verify_found(bench, op, mode, address, way, status, check, what):
    """Outcome of a command that found a healthy line, then the line's place afterwards."""
    line = address >> 6
    before = dict(check.holders)
    if op == CLEAN:
        check.status(status)
        check.snoops(keep=True)
        check.memory_holds_latest()
    elif op == INVALIDATE:
        check.status(status, written=False)
        check.snoops(keep=False)
        bench.model.forget(line)
    else:
        check.status(status)
        check.snoops(keep=False)
        check.memory_holds_latest()
    check.done()
    await expect_irq(bench, [regs.IRQ_MAINT_DONE], what)
    irq = await bench.reg_read(regs.IRQ_STATUS)
    if irq:
        bench.fail(f"{what}: IRQ_STATUS {irq:#x} after bit 7 was cleared, no error was expected")
    await expect_no_error_log(bench, what)

    if op == CLEAN:
        # Now clean in the L2, so a second clean finds it and writes nothing
        status, check = await again(bench, op, mode, address, way, f"{what}, repeated")
        check.status(status, written=False)
        check.snoops(keep=True)
        check.done()
        await expect_irq(bench, [regs.IRQ_MAINT_DONE], f"{what}, repeated")
        core = spare_core(bench, line, avoid=before)
        if core is not None:
            await check_in_l2(bench, address, core, what, expect_hit=True)
    else:
        await check_in_l2(bench, address, spare_core(bench, line), what, expect_hit=False)


async def run_matrix(dut, op, seed):
    bench = await new_bench(dut, seed=seed)
    slots = Slots(bench, BASE_PAGE + op * 0x1000)
    index = 0
    for mode in ("address", "setway"):
        for state in MATRIX_STATES:
            index += 1
            address = slots.line()
            await prepare(bench, address, state, core_order(bench, index))
            bank, set_index, _ = line_place(bench, address)
            what = (f"{MAINT_OP_NAMES[op]} by {mode} of {address:#x} (bank {bank}, set {set_index:#x}) "
                    f"in state {state} {holders(bench, address >> 6)}")
            sample_command(op, mode, state)
            bench.log.info("cycle %d: %s", bench.cycle, what)
            present = state != "absent"
            status, way, check = await command(bench, op, mode, address, what, present=present)
            if not present:
                if mode == "address":
                    check.status(status, found=False, written=False)
                    check.done()
                    await expect_irq(bench, [regs.IRQ_MAINT_DONE], what)
                continue
            await verify_found(bench, op, mode, address, way, status, check, what)
    await bench.drain()
    bench.finish(f"maint_{MAINT_OP_NAMES[op]}")


@cocotb.test()
async def test_clean(dut):
    await run_matrix(dut, CLEAN, SEED)


@cocotb.test()
async def test_invalidate(dut):
    await run_matrix(dut, INVALIDATE, SEED + 1)


@cocotb.test()
async def test_flush(dut):
    await run_matrix(dut, FLUSH, SEED + 2)


# Poisoned lines and errors found by a command

async def poison_line(bench, address, what, reader):
    """Turn a dirty L2 line into a poisoned one: a double-bit error, then a read that finds it."""
    line = address >> 6
    bank, set_index, _ = line_place(bench, address)
    before = await counter(bench, bank, regs.BANK_ECC_UNCORRECTABLE)
    await settle(bench)
    flip_data(bench, bank, set_index, DOUBLE_FLIP)
    bench.model.poison(line, len(DOUBLE_FLIP))
    access = await bench.access(reader, "load", address)
    if not access.err:
        bench.fail(f"{what}: a read of the dirty line with a double-bit error came back without m_rdat_err")
    after = await counter(bench, bank, regs.BANK_ECC_UNCORRECTABLE)
    if after != before + 1:
        bench.fail(f"{what}: BANK_ECC_UNCORRECTABLE of bank {bank} went from {before} to {after}, expected +1")
    await expect_irq(bench, [regs.IRQ_ECC], f"{what}, poisoning read")
    await expect_error_log(bench, regs.IRQ_ECC, bank, address, f"{what}, poisoning read")


async def run_poison_case(bench, slots, op, mode, fresh, index):
    """A command on a poisoned line (fresh False) or on a dirty line whose error it finds itself."""
    address = slots.line()
    line = address >> 6
    cores = [(index + k) % len(bench.cores) for k in range(4)]
    state = "ecc_found" if fresh else "poisoned"
    await prepare(bench, address, state, cores)
    bank, set_index, _ = line_place(bench, address)
    what = f"{MAINT_OP_NAMES[op]} by {mode} of {state} line {address:#x} (bank {bank}, set {set_index:#x})"
    sample_command(op, mode, state)
    bench.log.info("cycle %d: %s", bench.cycle, what)
    if fresh:
        await settle(bench)
        flip_data(bench, bank, set_index, DOUBLE_FLIP)
        bench.model.poison(line, len(DOUBLE_FLIP))
    else:
        await poison_line(bench, address, what, cores[1])
    ecc_before = await counter(bench, bank, regs.BANK_ECC_UNCORRECTABLE)

    status, way, check = await command(bench, op, mode, address, what)
    if fresh:
        # The command finds the error as it reads the dirty line
        check.status(status, error_cause=regs.MAINT_CAUSE_DATA, written=(op == FLUSH), poisoned="any")
        ecc_after = await counter(bench, bank, regs.BANK_ECC_UNCORRECTABLE)
        if ecc_after != ecc_before + 1:
            bench.fail(f"{what}: BANK_ECC_UNCORRECTABLE went from {ecc_before} to {ecc_after}, expected +1")
        await expect_irq(bench, [regs.IRQ_MAINT_DONE, regs.IRQ_ECC], what)
        await expect_error_log(bench, regs.IRQ_ECC, bank, address, what)
    else:
        check.status(status, written=(op == FLUSH), poisoned=True)
        if op == CLEAN:
            irq = await expect_irq(bench, [regs.IRQ_MAINT_DONE], what)
            if irq >> regs.IRQ_POISON_FLUSH & 1:
                bench.fail(f"{what}: IRQ_STATUS {irq:#x} has bit 5, but a clean leaves a poisoned line in place")
            await expect_no_error_log(bench, what)
        else:
            await expect_irq(bench, [regs.IRQ_MAINT_DONE, regs.IRQ_POISON_FLUSH], what)
            await expect_error_log(bench, regs.IRQ_POISON_FLUSH, bank, address, what)
    check.done()

    reader = spare_core(bench, line)
    if op == CLEAN:
        # Still poisoned and still in the L2
        mark = len(bench.model.trace)
        access = await bench.access(reader, "load", address)
        if not access.err:
            bench.fail(f"{what}: the line was cleaned or lost its poison, a later read has no error flag")
        if any(event[1] == "read" and event[2] == line for event in bench.model.trace[mark:]):
            bench.fail(f"{what}: a later read of the poisoned line went to memory")
        await expect_irq(bench, [], f"{what}, later read")
        await clear_error_log(bench)
        return
    bench.model.unpoison(line)
    if op == INVALIDATE:
        bench.model.forget(line)
    await check_in_l2(bench, address, reader, what, expect_hit=False)


@cocotb.test()
async def test_poisoned(dut):
    """Clean, invalidate and flush of poisoned lines, and clean and flush that find the error themselves."""
    bench = await new_bench(dut, seed=SEED + 3)
    slots = Slots(bench, BASE_PAGE + 0x8000)
    index = 0
    for mode in ("address", "setway"):
        for op in (CLEAN, INVALIDATE, FLUSH):
            index += 1
            await run_poison_case(bench, slots, op, mode, False, index)
        for op in (CLEAN, FLUSH):
            index += 1
            await run_poison_case(bench, slots, op, mode, True, index)
    await bench.drain()
    bench.finish("maint_poisoned")


@cocotb.test()
async def test_error_answer_directory(dut):
    """A core answered with the error flag is taken out of the directory, so no command snoops it."""
    bench = await new_bench(dut, seed=SEED + 5)
    slots = Slots(bench, BASE_PAGE + 0xA000)
    for index, (state, op) in enumerate((("l2_dirty", INVALIDATE), ("S3_dirty", FLUSH), ("l2_dirty", CLEAN))):
        address = slots.line()
        line = address >> 6
        cores = core_order(bench, index)
        await prepare(bench, address, state, cores)
        bank, set_index, _ = line_place(bench, address)
        what = f"{MAINT_OP_NAMES[op]} of {state} line {address:#x} (bank {bank}) after an error answer"
        sample_command(op, "address", "poisoned")
        reader = spare_core(bench, line, avoid=cores[:3])
        await poison_line(bench, address, what, reader)

        # A second reader, where a core is left, finds the line poisoned and is not added either
        second = spare_core(bench, line, avoid=[reader])
        if second is not None:
            access = await bench.access(second, "load", address)
            if not access.err:
                bench.fail(f"{what}: a read of the poisoned line by core {second} came back without m_rdat_err")

        check = Check(bench, op, line, what)
        status = await maint(bench, op, address=address)
        check.status(status, written=(op == FLUSH), poisoned=True)
        snooped = {event[3] for event in check.events("snoop")}
        if snooped & {reader, second}:
            bench.fail(f"{what}: cores {sorted(snooped & {reader, second})} got the error flag and were "
                       f"snooped by the command")
        if op != CLEAN:
            check.snoops(keep=False)
        check.done()
        if op == CLEAN:
            await expect_irq(bench, [regs.IRQ_MAINT_DONE], what)
            await clear_error_log(bench)
            continue
        await expect_irq(bench, [regs.IRQ_MAINT_DONE, regs.IRQ_POISON_FLUSH], what)
        await expect_error_log(bench, regs.IRQ_POISON_FLUSH, bank, address, what)
        bench.model.unpoison(line)
        if op == INVALIDATE:
            bench.model.forget(line)
    await bench.drain()
    bench.finish("maint_error_answer")


async def expect_logged_error(bench, bank, cause, what):
    """A parity error logged by the bank, which then shows a quarantined set (BANK_STATUS bit 1)."""
    info = await bench.reg_read(regs.ERR_INFO)
    if info & 0x801F000F != (1 << 31) | (bank << 16) | cause:
        bench.fail(f"{what}: ERR_INFO {info:#010x}, expected bank {bank} cause {cause}")
    await clear_error_log(bench)
    status = await counter(bench, bank, regs.BANK_STATUS)
    if not status & 2:
        bench.fail(f"{what}: BANK_STATUS {status:#x} of bank {bank} shows no quarantined set")


@cocotb.test()
async def test_errors(dut):
    """An AXI write error ends a flush with cause 4; a quarantined set ends a command with cause 2."""
    bench = await new_bench(dut, seed=SEED + 4)
    slots = Slots(bench, BASE_PAGE + 0x9000)
    for index, mode in enumerate(("address", "setway")):
        address = slots.line()
        line = address >> 6
        await prepare(bench, address, "l2_dirty", core_order(bench, index))
        bank, set_index, _ = line_place(bench, address)
        what = f"flush by {mode} of dirty line {address:#x} with an AXI write error"
        sample_command(FLUSH, mode, "l2_dirty")
        bench.memories[(address >> 12) & 1].armed_writes.add(line)
        status, way, check = await command(bench, FLUSH, mode, address, what)
        check.status(status, error_cause=regs.MAINT_CAUSE_AXI_WRITE, written="any")
        check.done()
        if line not in bench.write_errors:
            bench.fail(f"{what}: the write that was armed to fail never reached memory")
        await expect_irq(bench, [regs.IRQ_MAINT_DONE, regs.IRQ_AXI_WRITE], what)
        await expect_error_log(bench, regs.IRQ_AXI_WRITE, regs.bridge_source(address), address, what)

    # Tag parity: the set is quarantined, and a command on it touches nothing
    for index, mode in enumerate(("address", "setway")):
        address = slots.line()
        line = address >> 6
        await prepare(bench, address, "l2_dirty", core_order(bench, index))
        bank, set_index, frame = line_place(bench, address)
        what = f"flush by {mode} of a line in a set with a tag parity error ({address:#x})"
        sample_command(FLUSH, mode, "l2_dirty")
        await settle(bench)
        flip_tag(bench, bank, set_index, frame)
        check = Check(bench, FLUSH, line, what)
        setway = None if mode == "address" else (bank, set_index, 0)
        status = await maint(bench, FLUSH, address=address if mode == "address" else None, setway=setway)
        if not status & regs.MAINT_ERROR or maint_cause(status) != regs.MAINT_CAUSE_TAG_PARITY:
            bench.fail(f"{what}: MAINT_STATUS {describe(status)}, expected ERROR with cause 2")
        sample_outcome("cause2")
        if check.events():
            bench.fail(f"{what}: the command touched the quarantined set: {check.events()}")
        check.done()
        await expect_irq(bench, [regs.IRQ_MAINT_DONE, regs.IRQ_TAG_PARITY], what)
        await expect_logged_error(bench, bank, regs.IRQ_TAG_PARITY, what)
    bench.finish("maint_errors")


@cocotb.test()
async def test_remap_parity(dut):
    """A command by address whose page's forward set fails parity at the OS home bank: ERROR cause 3."""
    bench = await new_bench(dut, seed=SEED + 11)
    slots = Slots(bench, BASE_PAGE + 0x9800)
    address = slots.line(bank=2)
    line = address >> 6
    page = address >> 12
    home = bench.geometry.home_bank(address)
    await prepare(bench, address, "l2_dirty", core_order(bench, 0))

    # A pin in place gives the page a forward entry, so its row holds a valid entry
    await bench.pin_checked(page, home, expect="done")
    before = await counter(bench, home, regs.BANK_PARITY)
    await settle(bench)
    flip_forward_set(bench, home, page)
    what = f"clean by address of dirty line {address:#x} whose forward set at bank {home} fails parity"
    sample_command(CLEAN, "address", "l2_dirty")
    bench.log.info("cycle %d: %s", bench.cycle, what)
    check = Check(bench, CLEAN, line, what)
    status = await maint(bench, CLEAN, address=address)
    # The home bank cannot tell where the line lives, so whether it reports FOUND is left open
    check.status(status, found="any", error_cause=regs.MAINT_CAUSE_REMAP_PARITY, written=False)
    if check.events():
        bench.fail(f"{what}: the command touched the line: {check.events()}")
    check.done()
    sample_outcome("cause3")
    after = await counter(bench, home, regs.BANK_PARITY)
    if after != before + 1:
        bench.fail(f"{what}: BANK_PARITY of bank {home} went from {before} to {after}, expected +1")
    await expect_irq(bench, [regs.IRQ_MAINT_DONE, regs.IRQ_REMAP_PARITY], what)
    await expect_logged_error(bench, home, regs.IRQ_REMAP_PARITY, what)
    bench.finish("maint_remap_parity")


# Registers, busy refusal, interrupts and resets

@cocotb.test()
async def test_registers_and_busy(dut):
    """Address registers, refused writes of MAINT_CMD, ignored field bits and irq masking."""
    bench = await new_bench(dut, seed=SEED + 5, irq_enable=0)
    for offset, value in ((regs.MAINT_ADDR_LO, 0xFFFFFFFF), (regs.MAINT_ADDR_HI, 0xFFFFFFFF),
                          (regs.MAINT_ADDR_LO, 0x12345678), (regs.MAINT_ADDR_HI, 0x00000ABC)):
        await bench.reg_write(offset, value)
        await bench.reg_check(offset)
    status = await bench.reg_read(regs.MAINT_STATUS)
    if status:
        bench.fail(f"MAINT_STATUS {describe(status)} after reset, expected 0")

    # Operation 0 is refused and starts nothing
    await bench.reg_write(regs.MAINT_CMD, 0, error=True)
    await bench.reg_write(regs.MAINT_CMD, regs.MAINT_CMD_SETWAY, error=True)
    sample_outcome("refused_op0")
    await bench.clk_cycles(20)
    status = await bench.reg_read(regs.MAINT_STATUS)
    if status:
        bench.fail(f"MAINT_STATUS {describe(status)} after a refused operation 0, expected 0")
    irq = await bench.reg_read(regs.IRQ_STATUS)
    if irq:
        bench.fail(f"IRQ_STATUS {irq:#x} after a refused operation 0")

    # A flush held on its AXI write response stays BUSY and refuses a second command
    slots = Slots(bench, BASE_PAGE + 0xA000)
    address = slots.line()
    line = address >> 6
    await prepare(bench, address, "M", core_order(bench, 0))
    what = f"flush of {address:#x} held on its write response"
    sample_command(FLUSH, "address", "M")
    check = Check(bench, FLUSH, line, what)
    hold_write_responses(bench, True)
    await maint_start(bench, FLUSH, address=address)
    start = bench.cycle
    while not check.events("write"):
        await RisingEdge(bench.dut.clk)
        if bench.cycle - start > 3000:
            hold_write_responses(bench, False)
            bench.fail(f"{what}: no AXI write of the line within 3000 cycles")
    await bench.clk_cycles(40)
    status = await bench.reg_read(regs.MAINT_STATUS)
    if not status & regs.MAINT_BUSY:
        bench.fail(f"{what}: MAINT_STATUS {describe(status)} before the write response, expected BUSY")
    other = slots.line()
    await bench.reg_write(regs.MAINT_CMD, maint_command(CLEAN), error=True)
    await bench.reg_write(regs.MAINT_CMD, maint_command(INVALIDATE, (0, 1, 2)), error=True)
    sample_outcome("refused_busy")
    status = await bench.reg_read(regs.MAINT_STATUS)
    if not status & regs.MAINT_BUSY:
        bench.fail(f"{what}: MAINT_STATUS {describe(status)} after a refused command, expected BUSY")
    hold_write_responses(bench, False)
    status = await maint_wait(bench, what)
    check.status(status)
    check.snoops(keep=False)
    check.memory_holds_latest()
    check.done()
    irq = await bench.reg_read(regs.IRQ_STATUS)
    if irq != 1 << regs.IRQ_MAINT_DONE:
        bench.fail(f"{what}: IRQ_STATUS {irq:#x}, expected bit 7 alone")
    await bench.clk_cycles(8)
    if int(bench.dut.irq.value):
        bench.fail(f"{what}: irq high with IRQ_ENABLE 0")
    await bench.reg_write(regs.IRQ_ENABLE, 1 << regs.IRQ_MAINT_DONE)
    await expect_irq(bench, [regs.IRQ_MAINT_DONE], what)
    await bench.clk_cycles(8)
    if int(bench.dut.irq.value):
        bench.fail(f"{what}: irq still high after IRQ_STATUS bit 7 was cleared")
    await check_in_l2(bench, address, spare_core(bench, line), what, expect_hit=False)

    # Bank and set bits above the build's fields are ignored
    await bench.reg_write(regs.IRQ_ENABLE, 0)
    address = other
    await prepare(bench, address, "S3", core_order(bench, 1))
    bank, set_index, _ = line_place(bench, address)
    what = f"invalidate by set and way of {address:#x} with high bank and set bits"
    sample_command(INVALIDATE, "setway", "S3")
    high_bank = bank | bench.geometry.num_banks
    high_set = set_index | bench.geometry.sets
    found = None
    for way in range(WAYS):
        check = Check(bench, INVALIDATE, address >> 6, what)
        await bench.reg_write(regs.MAINT_CMD, maint_command(INVALIDATE, (high_bank & 0xF, high_set & 0x7FF, way)))
        status = await maint_wait(bench, what)
        if status & regs.MAINT_FOUND:
            found = way
            break
        check.done()
    if found is None:
        bench.fail(f"{what}: no way reported the line (bank field {high_bank & 0xF:#x}, set field "
                   f"{high_set & 0x7FF:#x})")
    check.status(status, written=False)
    check.snoops(keep=False)
    check.done()
    bench.model.forget(address >> 6)
    await expect_irq(bench, [regs.IRQ_MAINT_DONE], what, enable=0)
    await bench.drain()
    bench.finish("maint_registers")


@cocotb.test()
async def test_pclk_reset(dut):
    """A pclk reset while a flush runs: the flush ends, and the first read after presetn shows it."""
    bench = await new_bench(dut, seed=SEED + 6)
    slots = Slots(bench, BASE_PAGE + 0xB000)
    for index, mode in enumerate(("address", "setway")):
        address = slots.line()
        line = address >> 6
        bank, set_index, _ = line_place(bench, address)
        what = f"flush by {mode} of {address:#x} across a pclk reset"
        way = None
        if mode == "setway":
            # Find the way with a clean of a clean line, which changes nothing, then dirty it in place
            await prepare(bench, address, "l2_clean", core_order(bench, index))
            _, way, check = await command(bench, CLEAN, mode, address, f"{what}, clean to find the way")
            check.done()
            await expect_irq(bench, [regs.IRQ_MAINT_DONE], what)
            await bench.access(core_order(bench, index)[1], "store", address, bench.rng.randbytes(64))
            sample_command(FLUSH, mode, "M")
        else:
            await prepare(bench, address, "M_dirty", core_order(bench, index))
            sample_command(FLUSH, mode, "M_dirty")
        check = Check(bench, FLUSH, line, what)
        hold_write_responses(bench, True)
        if mode == "address":
            await maint_start(bench, FLUSH, address=address)
        else:
            await maint_start(bench, FLUSH, setway=(bank, set_index, way))
        start = bench.cycle
        while not check.events("write") and bench.cycle - start < 3000:
            await RisingEdge(bench.dut.clk)

        # A status read in flight when presetn falls
        bench.apb.read_nowait(regs.MAINT_STATUS)
        await bench.pclk_cycles(2)
        bench.dut.presetn.value = 0
        await bench.pclk_cycles(1)
        bench.apb.clear()
        bench.apb._restart()
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata"):
            getattr(bench.dut, f"s_apb_{name}").value = 0
        hold_write_responses(bench, False)
        await bench.clk_cycles(400)
        bench.dut.presetn.value = 1
        sample_outcome("pclk_reset")
        status = await bench.reg_read(regs.MAINT_STATUS)
        if status & regs.MAINT_BUSY:
            bench.fail(f"{what}: first MAINT_STATUS read after presetn rose shows {describe(status)}, "
                       f"the flush should have ended while pclk was in reset")
            status = await maint_wait(bench, what)
        check.status(status)
        check.snoops(keep=False)
        check.memory_holds_latest()
        check.done()
        if mode == "address":
            low = await bench.reg_read(regs.MAINT_ADDR_LO)
            if low != address & 0xFFFFFFC0:
                bench.fail(f"{what}: MAINT_ADDR_LO {low:#x} after the pclk reset, expected {address & 0xFFFFFFC0:#x}")
        await expect_irq(bench, [regs.IRQ_MAINT_DONE], what)
        await check_in_l2(bench, address, spare_core(bench, line), what, expect_hit=False)
    await bench.drain()
    bench.finish("maint_pclk_reset")


@cocotb.test()
async def test_clk_reset(dut):
    """A clk reset while a flush waits for its write response: MAINT_STATUS reads 0 afterwards."""
    bench = await new_bench(dut, seed=SEED + 7)
    slots = Slots(bench, BASE_PAGE + 0xC000)
    address = slots.line()
    line = address >> 6
    await prepare(bench, address, "M", core_order(bench, 0))
    what = f"flush of {address:#x} cut by a clk reset"
    sample_command(FLUSH, "address", "M")
    check = Check(bench, FLUSH, line, what)
    hold_write_responses(bench, True)
    await maint_start(bench, FLUSH, address=address)
    start = bench.cycle
    while not check.events("write") and bench.cycle - start < 3000:
        await RisingEdge(bench.dut.clk)
    await bench.clk_cycles(10)
    bench.dut.rst_n.value = 0
    await bench.clk_cycles(2)
    hold_write_responses(bench, False)
    await bench.clk_cycles(8)
    status = await bench.reg_read(regs.MAINT_STATUS, error=True)
    if status:
        bench.fail(f"{what}: MAINT_STATUS read during the clk reset gave {status:#x}, expected 0 with PSLVERR")
    bench.dut.rst_n.value = 1
    await bench.wait_init()
    sample_outcome("clk_reset")
    bench.model.trace = []
    for offset in (regs.MAINT_STATUS, regs.MAINT_ADDR_LO, regs.MAINT_ADDR_HI, regs.IRQ_STATUS):
        value = await bench.reg_read(offset)
        if value:
            bench.fail(f"{what}: register {offset:#05x} reads {value:#x} after the clk reset, expected 0")

    # The cache is empty again, so the first command finds nothing, and the next one works
    await bench.reg_write(regs.IRQ_ENABLE, 1 << regs.IRQ_MAINT_DONE)
    check = Check(bench, FLUSH, line, f"{what}, after reset")
    status = await maint(bench, FLUSH, address=address)
    check.status(status, found=False, written=False)
    check.done()
    await expect_irq(bench, [regs.IRQ_MAINT_DONE], f"{what}, after reset")
    address = slots.line()
    await prepare(bench, address, "S3_dirty", core_order(bench, 1))
    what = f"flush of {address:#x} after the clk reset"
    status, way, check = await command(bench, FLUSH, "address", address, what)
    await verify_found(bench, FLUSH, "address", address, way, status, check, what)
    await bench.drain()
    bench.finish("maint_clk_reset")


# Pages that moved, and a command that meets a swap

async def pin_away(bench, page):
    """Pin a page to a bank of the other cluster and give the bank; the pin must end with DONE."""
    geometry = bench.geometry
    home = geometry.home_bank(page << 12)
    target = (home + geometry.num_banks // 2) % geometry.num_banks
    await bench.pin_checked(page, target, expect="done")
    return target


@cocotb.test()
async def test_moved_page(dut):
    """Commands by address and by set and way on lines of a page pinned to another bank."""
    bench = await new_bench(dut, seed=SEED + 8)
    slots = Slots(bench, BASE_PAGE + 0xD000)
    first = slots.line(bank=0, line_in_page=3)
    page = first >> 12
    states = ["M", "S3", "l2_dirty", "E", "l2_clean", "S3_dirty"]
    cases = []
    for index, state in enumerate(states):
        address = page << 12 | (3 + 5 * index) << 6
        await prepare(bench, address, state, core_order(bench, index))
        cases.append((address, state))
    poisoned = page << 12 | 50 << 6
    await prepare(bench, poisoned, "l2_dirty", core_order(bench, 2))
    target = await pin_away(bench, page)
    for address, state in cases:
        bank, set_index, _ = line_place(bench, address)
        if bank != target:
            bench.fail(f"model places {address:#x} in bank {bank} after the pin to bank {target}")
    ops = [CLEAN, FLUSH, INVALIDATE]
    for index, (address, state) in enumerate(cases):
        op = ops[index % 3]
        mode = "address" if index % 2 == 0 else "setway"
        bank, set_index, _ = line_place(bench, address)
        what = (f"{MAINT_OP_NAMES[op]} by {mode} of {address:#x} in state {state} on a page pinned "
                f"to bank {target} (set {set_index:#x})")
        sample_command(op, mode, "moved")
        bench.log.info("cycle %d: %s", bench.cycle, what)
        status, way, check = await command(bench, op, mode, address, what)
        await verify_found(bench, op, mode, address, way, status, check, what)

    # A poisoned line of the moved page is logged by the bank that holds it
    what = f"flush of poisoned line {poisoned:#x} on a page pinned to bank {target}"
    sample_command(FLUSH, "address", "moved")
    await poison_line(bench, poisoned, what, 1)
    status, way, check = await command(bench, FLUSH, "address", poisoned, what)
    check.status(status, written=True, poisoned=True)
    check.done()
    await expect_irq(bench, [regs.IRQ_MAINT_DONE, regs.IRQ_POISON_FLUSH], what)
    await expect_error_log(bench, regs.IRQ_POISON_FLUSH, target, poisoned, what)
    bench.model.unpoison(poisoned >> 6)
    await check_in_l2(bench, poisoned, 3, what, expect_hit=False)
    await bench.drain()
    bench.finish("maint_moved_page")


@cocotb.test()
async def test_during_swap(dut):
    """A command by address issued while its page is being swapped acts where the swap left it."""
    bench = await new_bench(dut, seed=SEED + 9)
    slots = Slots(bench, BASE_PAGE + 0xE000)
    ops = [FLUSH, CLEAN, INVALIDATE]
    for round_index, op in enumerate(ops):
        first = slots.line(bank=1, line_in_page=round_index)
        page = first >> 12
        lines = [page << 12 | line << 6 for line in range(0, 64, 4)]
        for index, address in enumerate(lines):
            await prepare(bench, address, ("M", "l2_dirty", "S3", "E")[index % 4], core_order(bench, index))
        address = lines[(0, 5, 10)[round_index]]
        geometry = bench.geometry
        home = geometry.home_bank(address)
        target = (home + geometry.num_banks // 2) % geometry.num_banks
        what = f"{MAINT_OP_NAMES[op]} of {address:#x} issued during a pin of its page to bank {target}"
        sample_command(op, "address", "swapping")
        bench.log.info("cycle %d: %s", bench.cycle, what)
        check = Check(bench, op, address >> 6, what)

        # The command follows the PIN_CMD write as closely as the APB allows
        await bench.reg_write(regs.PIN_PAGE, page)
        await bench.reg_write(regs.MAINT_ADDR_LO, address & 0xFFFFFFC0)
        await bench.reg_write(regs.MAINT_ADDR_HI, address >> 32)
        await bench.reg_write(regs.PIN_CMD, target)
        await bench.reg_write(regs.MAINT_CMD, maint_command(op))
        status = await maint_wait(bench, what, limit=20000)
        pin_status = await bench.pin_wait()
        if not pin_status & regs.PIN_DONE:
            bench.fail(f"{what}: the pin ended with PIN_STATUS {pin_status:#x}, expected DONE")
        answer = await bench.map_query(page)
        bench.model.pages.pin_done(page, target, answer)
        if op == CLEAN:
            check.status(status)
            check.snoops(keep=True)
            check.memory_holds_latest()
        elif op == INVALIDATE:
            check.status(status, written=False)
            check.snoops(keep=False)
            bench.model.forget(address >> 6)
        else:
            check.status(status)
            check.snoops(keep=False)
            check.memory_holds_latest()
        check.done()
        await expect_irq(bench, [regs.IRQ_MAINT_DONE], what)
        if op != CLEAN:
            await check_in_l2(bench, address, spare_core(bench, address >> 6), what, expect_hit=False)
        await bench.read_back(lines, core_index=round_index % len(bench.cores))
    await bench.drain()
    bench.finish("maint_during_swap")


# Commands beside random traffic

@cocotb.test()
async def test_traffic(dut):
    """Clean and flush, by address and by set and way, on lines that random traffic keeps using.

    No data may be lost: every AXI write is checked against the latest value, no core may own a line
    while a command writes it, and every line reads back at the end.
    """
    bench = await new_bench(dut, seed=SEED + 10, capacity=6)
    geometry = bench.geometry
    busy_lines = []
    for bank in range(geometry.num_banks):
        for index in range(3):
            page = BASE_PAGE + 0xF000 + (index * geometry.num_banks + bank) * geometry.page_sets
            busy_lines.extend(page << 12 | line << 6 for line in (1, 2, 40))
    bench.random_traffic(busy_lines, rate=0.25, stores=0.45, evictions=0.1)
    rng = bench.rng
    commands = 0
    for step in range(32):
        address = rng.choice(busy_lines)
        op = CLEAN if step % 2 else FLUSH
        line = address >> 6
        if step % 4 < 2:
            sample_command(op, "address", "traffic")
            bench.model.maint_lines.add(line)
            status = await maint(bench, op, address=address, limit=20000)
            bench.model.maint_lines.discard(line)
            what = command_text(op, address)
        else:
            # By set and way the line is whatever the way holds, so any line may be written meanwhile
            bank, set_index, _ = line_place(bench, address)
            setway = (bank, set_index, rng.randrange(WAYS))
            sample_command(op, "setway", "traffic")
            bench.model.maint_any = True
            status = await maint(bench, op, setway=setway, limit=20000)
            bench.model.maint_any = False
            what = command_text(op, setway=setway)
        if status & regs.MAINT_ERROR:
            bench.fail(f"{what} under traffic ended with {describe(status)}")
        commands += 1
        await bench.reg_write(regs.IRQ_STATUS, 1 << regs.IRQ_MAINT_DONE)
    bench.stop_traffic()
    await bench.drain()
    for core in bench.cores:
        for held in list(core.held_lines()):
            core.evict(held << 6)
    await bench.drain()
    await bench.read_back(busy_lines)
    await bench.drain()
    bench.log.info("%d commands beside %d operations of traffic", commands, bench.issued)
    bench.finish("maint_traffic")


@cocotb.test()
async def test_invalidate_traffic(dut):
    """Invalidates by address and by set and way beside random traffic in the same pages.

    Each invalidated line sits alone in its set, and the traffic never stores to it, so what memory
    holds after the invalidate is known. The traffic evicts nothing on its own, so every L1 copy of
    the line is still where the command was written.
    """
    bench = await new_bench(dut, seed=SEED + 11, capacity=64)
    geometry = bench.geometry
    rams = BankRams(bench)
    rng = bench.rng
    pages = [BASE_PAGE + 0xE000 + (index * geometry.num_banks + bank) * geometry.page_sets
             for bank in range(geometry.num_banks) for index in range(3)]
    busy_lines = [page << 12 | line << 6 for page in pages for line in (1, 2, 40)]
    for page in pages:
        bench.memories[page & 1].write(page << 12, rng.randbytes(4096))

    # One line per set, away from the sets that the traffic uses
    cases = []
    for number, (mode, state) in enumerate((mode, state) for mode in ("address", "setway")
                                           for state in MATRIX_STATES if state != "absent"):
        page = pages[number % len(pages)]
        address = page << 12 | (8 + number) << 6
        await prepare(bench, address, state, core_order(bench, number))
        cases.append((mode, state, address))

    bench.random_traffic(busy_lines, rate=0.25, stores=0.45, evictions=0.0)
    for mode, state, address in cases:
        await bench.clk_cycles(rng.randrange(20, 200))
        line = address >> 6
        bank, set_index, frame = line_place(bench, address)
        what = (f"invalidate by {mode} of {address:#x} (bank {bank}, set {set_index:#x}) in state {state} "
                f"{holders(bench, line)} under traffic")
        sample_command(INVALIDATE, mode, "traffic")
        bench.log.info("cycle %d: %s", bench.cycle, what)
        check = Check(bench, INVALIDATE, line, what)
        if mode == "address":
            status = await maint(bench, INVALIDATE, address=address, limit=20000)
            way = None
        else:
            way = rams.way_of(bank, set_index, frame)
            if way is None:
                bench.fail(f"{what}: no way of the set holds the line")
                continue
            status = await maint(bench, INVALIDATE, setway=(bank, set_index, way), limit=20000)
        await verify_found(bench, INVALIDATE, mode, address, way, status, check, what)

    bench.stop_traffic()
    await bench.drain()
    for core in bench.cores:
        for held in list(core.held_lines()):
            core.evict(held << 6)
    await bench.drain()
    await bench.read_back(busy_lines + [address for _, _, address in cases])
    await bench.drain()
    bench.finish("maint_invalidate_traffic")


class SwapTiming:
    """Cycles of a command's probe results, of its last pass's outcome (none when the pass was
    forwarded), of the swap lock in one bank and of the change of a frame's inverse table row
    there, which is when the stale check starts to see the swap."""

    def __init__(self, bench, bank, frame=None):
        self.bench = bench
        self.handle = bank_handle(bench, bank)
        self.row = None
        if frame is not None:
            sets = max(1, min(1024, bench.geometry.bank_bytes // 512) // 8)
            self.row = self.handle.u_remap.u_inv_ram.mem[(frame >> bench.geometry.bank_bits) % sets]
        self.way = None
        self.frame = None
        self.last = None
        self.lock = None
        self.commit = None
        self.running = True
        self.task = cocotb.start_soon(self.watch())

    async def watch(self):
        maint = self.handle.u_maint
        row = self.row.value.to_unsigned() if self.row is not None else None
        while self.running:
            await RisingEdge(self.bench.dut.clk)
            if self.way is None and int(maint.way_result.value):
                self.way = self.bench.cycle
            if self.frame is None and int(maint.frame_result.value):
                self.frame = self.bench.cycle
            elif self.frame is not None and self.last is None and int(maint.res_valid.value):
                self.last = self.bench.cycle
            if self.lock is None and int(self.handle.lock_valid.value):
                self.lock = self.bench.cycle
            if self.commit is None and row is not None and self.row.value.to_unsigned() != row:
                self.commit = self.bench.cycle

    def stop(self):
        self.running = False


def way_of(bench, bank, set_index, frame):
    """Way of the set that holds a line of the frame, read from the tag RAM row."""
    geometry = bench.geometry
    tag_w, entry_w = tag_entry_width(geometry)
    tag = frame >> (geometry.bank_bits + geometry.page_set_bits)
    word = bank_handle(bench, bank).u_tagdir.u_array.g_sub[set_index & 3].u_ram.mem[set_index >> 2]
    word = word.value.to_unsigned()
    for way in range(WAYS):
        entry = (word >> (way * entry_w)) & ((1 << entry_w) - 1)
        if entry & 1 and ((entry >> 1) & ((1 << tag_w) - 1)) == tag:
            return way
    bench.fail(f"no way of set {set_index:#x} of bank {bank} holds frame {frame:#x}")
    return None


async def setway_round(bench, slots, line_in_page, delay, target=None, always_act=False, op=FLUSH):
    """Pin a dirty line's page away and run op on the line by set and way delay cycles after PIN_CMD.
    Gives the timing seen and whether the command acted on the line. With always_act, a
    command must act on its line even when its probes ran during the lock."""
    index = line_in_page
    address = slots.line(bank=1, line_in_page=line_in_page)
    line = address >> 6
    page = address >> 12
    await prepare(bench, address, "l2_dirty", core_order(bench, index))
    bank, set_index, frame = line_place(bench, address)
    way = way_of(bench, bank, set_index, frame)
    geometry = bench.geometry
    if target is None:
        target = (bank + geometry.num_banks // 2) % geometry.num_banks
    what = f"{MAINT_OP_NAMES[op]} by set and way of {address:#x} (bank {bank}, set {set_index:#x}, way {way}) " \
           f"{delay} cycles after a pin of its page to bank {target}"
    sample_command(op, "setway", "swapping")
    check = Check(bench, op, line, what)
    timing = SwapTiming(bench, bank, frame)
    if delay is not None:
        await bench.reg_write(regs.PIN_PAGE, page)
        await bench.reg_write(regs.PIN_CMD, target)
        await bench.clk_cycles(delay)
    issued = bench.cycle
    await bench.reg_write(regs.MAINT_CMD, maint_command(op, (bank, set_index, way)))
    status = await maint_wait(bench, what, limit=20000)
    if delay is not None:
        pin_status = await bench.pin_wait()
        if not pin_status & regs.PIN_DONE:
            bench.fail(f"{what}: the pin ended with PIN_STATUS {pin_status:#x}, expected DONE")
        answer = await bench.map_query(page)
        bench.model.pages.pin_done(page, target, answer)
    await bench.clk_cycles(8)
    timing.stop()
    bench.log.info("cycle %d: %s: probes at %s and %s, last pass at %s, lock at %s, tables at %s, %s",
                   bench.cycle, what, timing.way, timing.frame, timing.last, timing.lock, timing.commit,
                   describe(status))
    if timing.way is None or timing.frame is None:
        bench.fail(f"{what}: the probe passes were not seen (way {timing.way}, frame {timing.frame})")
    if delay is not None and timing.commit is None:
        bench.fail(f"{what}: the inverse table row of frame {frame:#x} never changed during the pin")
    # Probes before the lock found the line, which the command must then act on wherever the
    # swap takes it. Probes during the lock may find the way already changed, because the
    # lines start to move at the lock, and then end the command with FOUND clear.
    must_act = always_act or timing.lock is None or timing.lock > timing.frame
    acted = bool(status & regs.MAINT_FOUND)
    if must_act or acted:
        # The probes found the line, so the command acts on it wherever the swap took it
        if op == INVALIDATE:
            check.status(status, written=False)
            bench.model.forget(line)
        else:
            check.status(status, written=True)
            check.memory_holds_latest()
        check.done()
        await expect_irq(bench, [regs.IRQ_MAINT_DONE], what)
        await check_in_l2(bench, address, spare_core(bench, line), what, expect_hit=op == CLEAN)
    else:
        check.done()
        if status & regs.MAINT_ERROR:
            bench.fail(f"{what}: MAINT_STATUS {describe(status)} for a command that met the swap in its probes")
        await expect_irq(bench, [regs.IRQ_MAINT_DONE], what)
        await bench.read_back([address], core_index=index % len(bench.cores))
    return {"issued": issued, "timing": timing, "acted": acted}


async def setway_calibration(bench, slots):
    """The probes of a command alone, then the table change of a pin alone. Gives the delay after
    PIN_CMD that puts the table change at the frame probe, and the pin's target bank."""
    geometry = bench.geometry
    alone = await setway_round(bench, slots, 0, None)
    frame_offset = alone["timing"].frame - alone["issued"]
    address = slots.line(bank=1, line_in_page=1)
    page = address >> 12
    _, _, frame = line_place(bench, address)
    target = 1 + geometry.num_banks // 2
    timing = SwapTiming(bench, 1, frame)
    await bench.reg_write(regs.PIN_PAGE, page)
    await bench.reg_write(regs.PIN_CMD, target)
    start = bench.cycle
    await bench.pin_wait()
    answer = await bench.map_query(page)
    bench.model.pages.pin_done(page, target, answer)
    timing.stop()
    if timing.commit is None:
        bench.fail("calibration pin: the inverse table of bank 1 never changed")
    commit_delay = timing.commit - start
    bench.log.info("calibration: frame probe %d cycles after the MAINT_CMD write, tables %d cycles after PIN_CMD",
                   frame_offset, commit_delay)
    return commit_delay - frame_offset, target


@cocotb.test()
async def test_setway_across_swap(dut):
    """A command by set and way whose page a swap takes away after the probes follows the line."""
    bench = await new_bench(dut, seed=SEED + 10)
    slots = Slots(bench, BASE_PAGE + 0x10000)
    aim, target = await setway_calibration(bench, slots)

    # Delays that put the table change between the frame probe and the last pass, and a few
    # around them. Lines high in the page move late in the lock, so the probes can still
    # find them after the lock. The pins alternate between the two banks of the other
    # cluster, whose frames they use up.
    followed = 0
    rounds = 12
    for index, delay in enumerate(range(max(0, aim - 7), max(0, aim - 7) + rounds)):
        result = await setway_round(bench, slots, 50 + index, delay, target=target - index % 2)
        timing = result["timing"]
        # The last pass reads the tables at stage A, two cycles after the frame probe's outcome
        if (result["acted"] and timing.lock is not None and timing.lock <= timing.frame
                and timing.commit <= timing.frame + 2):
            followed += 1
    bench.log.info("%d of %d rounds probed the line during the lock, met the new tables in the last pass and "
                   "acted on the line", followed, rounds)
    if not followed:
        bench.fail("no command whose probes ran before the table change acted on its line after it")
    await bench.drain()
    bench.finish("maint_setway_swap")


@cocotb.test()
async def test_setway_during_lock(dut):
    """A command by set and way whose probes run while a swap holds the frame locked acts on the line."""
    bench = await new_bench(dut, seed=SEED + 11)
    slots = Slots(bench, BASE_PAGE + 0x20000)
    aim, target = await setway_calibration(bench, slots)

    # Lines low in the page move early in the lock, so their probes meet the lock
    for index, delay in enumerate(range(max(0, aim - 7), max(0, aim - 7) + 12)):
        await setway_round(bench, slots, 2 + index, delay, target=target - index % 2, always_act=True)
    await bench.drain()
    bench.finish("maint_setway_lock")


@cocotb.test()
async def test_setway_ops_during_lock(dut):
    """Cleans and invalidates by set and way whose probes run while a swap holds the frame locked."""
    bench = await new_bench(dut, seed=SEED + 13)
    slots = Slots(bench, BASE_PAGE + 0x30000)
    aim, target = await setway_calibration(bench, slots)

    for index, delay in enumerate(range(max(0, aim - 4), max(0, aim - 4) + 8)):
        op = CLEAN if index % 2 else INVALIDATE
        await setway_round(bench, slots, 2 + index, delay, target=target - index // 2 % 2, always_act=True, op=op)
    await bench.drain()
    bench.finish("maint_setway_ops_lock")
