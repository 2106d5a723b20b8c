"""Top-level tests of the cover points that the other top-level tests leave unhit."""

import os

import cocotb
from cocotb.triggers import RisingEdge

from bench import Bench
from maint import Slots, flip_tag, line_place, settle
from model import E, I, M, S, UPGRADE
from model import registers as regs
from zl2_top_tests import set_conflict_lines

SEED = int(os.environ.get("ZL2_SEED", "1"))
BASE_PAGE = 0x3D5E0000

# Bank 2 sits at the stop of cluster 1 (cores 2 and 3) in every build
BANK = 2


async def new_bench(dut, **options):
    settings = {"capacity": 32, "hints": 0.0}
    settings.update(options)
    bench = Bench(dut, SEED, **settings)
    await bench.start()
    return bench


# Upgrade that misses

async def fill_set(bench, core_index, addresses, chunk=8):
    """Read the lines a few at a time from one core and drop each again."""
    core = bench.cores[core_index]
    for first in range(0, len(addresses), chunk):
        part = addresses[first:first + chunk]
        accesses = [core.load(address) for address in part]
        for access in accesses:
            await bench.wait_access(access)
        for address in part:
            await bench.access(core_index, "evict", address)


async def upgrade_during_eviction(bench, upgrader, witness, filler, trial):
    """Two sharers of a line whose set is then refilled; the upgrader stores as soon as the
    witness has been back-invalidated. Gives the store's access, or None if the upgrader
    lost its copy first."""
    line_in_page = trial % 64
    target = set_conflict_lines(bench, BANK, line_in_page, 1, first=64 * (trial // 64))[0]
    others = set_conflict_lines(bench, BANK, line_in_page, 24, first=64 * (trial // 64) + 1)
    await bench.access(upgrader, "load", target)
    await bench.access(witness, "load", target)
    if bench.cores[upgrader].state(target >> 6) != S:
        bench.fail(f"core {upgrader} holds {target:#x} in {bench.cores[upgrader].state(target >> 6)} "
                   f"after core {witness} read it, expected S")

    pressure = cocotb.start_soon(fill_set(bench, filler, others))
    store = None
    while not pressure.done():
        await RisingEdge(bench.dut.clk)
        if store is None and bench.model.state(witness, target >> 6) == I:
            if bench.cores[upgrader].state(target >> 6) != S:
                break
            store = bench.cores[upgrader].store(target)
    await pressure
    if store is not None:
        await bench.wait_access(store)
    return target, store


@cocotb.test()
async def test_upgrade_miss(dut):
    """An upgrade that reaches the bank while its line is being evicted is served as a read unique
    that misses: memory is read and the core gets M on rdat."""
    bench = await new_bench(dut, snp_stall=0.5)
    missed = {True: 0, False: 0}
    targets = []
    for trial in range(24):
        local = trial % 2 == 0
        if local:
            upgrader, witness, filler = (2, 3, 0) if trial % 4 == 0 else (3, 2, 1)
        else:
            upgrader, witness, filler = (0, 2, 1) if trial % 4 == 1 else (1, 3, 0)
        target, store = await upgrade_during_eviction(bench, upgrader, witness, filler, trial)
        targets.append(target)
        if store is None:
            continue
        request = store.request
        if request.op == UPGRADE and request.miss:
            if store.state != 3:
                bench.fail(f"upgrade of {target:#x} that missed answered in state {store.state}, expected M")
            missed[local] += 1
        if all(missed.values()):
            break
    bench.log.info("upgrades that missed: %d local, %d remote", missed[True], missed[False])
    await bench.drain()
    await bench.read_back(targets, core_index=0)
    await bench.drain()
    bench.finish("upgrade_miss")
    if not all(missed.values()):
        bench.fail(f"no upgrade missed in the L2 from a {'local' if not missed[True] else 'remote'} core "
                   f"in {trial + 1} trials")


# Upgrade of a line in a quarantined set

@cocotb.test()
async def test_upgrade_error(dut):
    """An upgrade of a line whose set failed tag parity is answered on rsp with m_rsp_err."""
    bench = await new_bench(dut)
    slots = Slots(bench, BASE_PAGE)
    for bank, upgrader, sharer in ((BANK, 2, 0), (1, 3, 1)):
        address = slots.line(bank=bank)
        await bench.access(upgrader, "load", address)
        await bench.access(sharer, "load", address)
        live_bank, set_index, frame = line_place(bench, address)
        await settle(bench)
        flip_tag(bench, live_bank, set_index, frame)
        bench.model.quarantine(address >> 6)

        what = f"upgrade of {address:#x} by core {upgrader} after a tag parity error in set {set_index:#x}"
        store = await bench.access(upgrader, "store", address)
        if store.state != "rsp_err":
            bench.fail(f"{what}: answered with state {store.state} and error {store.err}, "
                       f"expected m_rsp_err on rsp")
        status = await bench.reg_read(regs.bank_register(live_bank, regs.BANK_STATUS))
        if not status & 2:
            bench.fail(f"{what}: BANK_STATUS {status:#x} of bank {live_bank} shows no quarantined set")
    await bench.drain()
    bench.finish("upgrade_error")


# An owner that dropped its line and reads it again

@cocotb.test()
async def test_owner_reads_again(dut):
    """A core that dropped an E line silently reads it again and gets E, and a later reader downgrades it."""
    bench = await new_bench(dut)
    slots = Slots(bench, BASE_PAGE + 0x100000)
    for index in range(8):
        address = slots.line(bank=index % bench.geometry.num_banks)
        owner, reader = index % 4, (index + 1 + index // 4) % 4
        first = await bench.access(owner, "load", address)
        await bench.access(owner, "evict", address)
        again = await bench.access(owner, "load", address)
        for access in (first, again):
            if access.state != 2:
                bench.fail(f"read of {address:#x} by core {owner}, the only holder, granted {access.state}, "
                           f"expected E")
        await bench.access(reader, "load", address)
        if bench.cores[owner].state(address >> 6) != S:
            bench.fail(f"core {owner} holds {address:#x} in {bench.cores[owner].state(address >> 6)} "
                       f"after core {reader} read it, expected S")
        if index % 2:
            await bench.access(owner, "evict", address)
            await bench.access(reader, "store", address)
            if bench.cores[reader].state(address >> 6) != M:
                bench.fail(f"store of {address:#x} by core {reader} left it in "
                           f"{bench.cores[reader].state(address >> 6)}")
    await bench.drain()
    bench.finish("owner_reads_again")
