"""Top-level cocotb tests of zl2_top, checked against the reference model."""

import json
import os
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

import cover_points
from bench import Bench
from model import LINES_PER_PAGE
from model import registers as regs

SEED = int(os.environ.get("ZL2_SEED", "1"))
SCALE = float(os.environ.get("ZL2_SCALE", "1"))
OUT = Path(os.environ.get("ZL2_OUT", "."))

# Pages well above zero so that the high address bits are exercised
BASE_PAGE = 0x5A3C0000


def page_in_bank(bench, bank, index):
    """The index-th page whose OS home is the given bank."""
    return BASE_PAGE + index * bench.geometry.num_banks + bank


def set_conflict_lines(bench, bank, line_in_page, count, first=0):
    """Line addresses that share one cache set of one bank."""
    stride = bench.geometry.page_sets
    return [page_in_bank(bench, bank, (first + k) * stride) << 12 | line_in_page << 6 for k in range(count)]


def address_set(bench, pages_per_bank=6, lines=(0, 1, 37)):
    addresses = []
    for bank in range(bench.geometry.num_banks):
        for index in range(pages_per_bank):
            page = page_in_bank(bench, bank, index * bench.geometry.page_sets)
            addresses.extend(page << 12 | line << 6 for line in lines)
    return addresses


def scaled(count):
    """Iterations or cycles of a test, stretched by ZL2_SCALE for long runs."""
    return max(1, int(count * SCALE))


def pages_of(addresses):
    return sorted({address >> 12 for address in addresses})


def record(name, values):
    path = OUT / f"figures_{name}.json"
    path.write_text(json.dumps(values, indent=1, sort_keys=True))


async def new_bench(dut, seed=SEED, pages=(), **options):
    bench = Bench(dut, seed, **options)
    await bench.start(memory_pages=pages)
    return bench


# Directed tests

@cocotb.test()
async def test_read_miss_then_hit(dut):
    bench = await new_bench(dut)
    address = page_in_bank(bench, 1, 3) << 12 | 5 << 6
    bench.memories[(address >> 12) & 1].write(address, bench.rng.randbytes(64))
    reads = sum(monitor.reads for monitor in bench.axi)

    first = await bench.access(0, "load", address)
    if sum(monitor.reads for monitor in bench.axi) != reads + 1:
        bench.fail(f"first read of {address:#x} made {sum(m.reads for m in bench.axi) - reads} AXI reads, expected 1")
    if first.state != 2:
        bench.fail(f"first read of {address:#x} by a single core granted state {first.state}, expected E")

    await bench.access(0, "evict", address)
    second = await bench.access(0, "load", address)
    if sum(monitor.reads for monitor in bench.axi) != reads + 1:
        bench.fail(f"read of {address:#x} after a silent drop went to memory: the L2 lost the line")
    await bench.access(2, "load", address)
    if sum(monitor.reads for monitor in bench.axi) != reads + 1:
        bench.fail(f"read of {address:#x} by a second core went to memory")
    del second
    await bench.drain()
    bench.finish("read_miss_then_hit")


@cocotb.test()
async def test_read_shared_two_cores(dut):
    bench = await new_bench(dut)
    for index in range(4):
        address = page_in_bank(bench, index % bench.geometry.num_banks, 10 + index) << 12 | index << 6
        first = await bench.access(0, "load", address)
        second = await bench.access(1 + index % (len(bench.cores) - 1), "load", address)
        if first.state != 2:
            bench.fail(f"first reader of {address:#x} granted {first.state}, expected E")
        if bench.cores[0].state(address >> 6) != "I" and second.state != 1:
            bench.fail(f"second reader of {address:#x} granted {second.state} while core 0 still holds it")
    await bench.drain()
    bench.finish("read_shared_two_cores")


@cocotb.test()
async def test_read_unique_invalidates_sharers(dut):
    bench = await new_bench(dut)
    cores = len(bench.cores)
    for index in range(4):
        address = page_in_bank(bench, index % bench.geometry.num_banks, 20 + index) << 12 | 9 << 6
        for core in range(cores - 1):
            await bench.access(core, "load", address)
        writer = await bench.access(cores - 1, "store", address)
        if writer.state != 3:
            bench.fail(f"read unique of {address:#x} granted {writer.state}, expected M")
        for core in range(cores - 1):
            if bench.cores[core].state(address >> 6) != "I":
                bench.fail(f"core {core} still holds {address:#x} after a read unique by core {cores - 1}")
        await bench.access(0, "load", address)
    await bench.drain()
    bench.finish("read_unique_invalidates_sharers")


@cocotb.test()
async def test_upgrade(dut):
    bench = await new_bench(dut)
    for index in range(4):
        address = page_in_bank(bench, index % bench.geometry.num_banks, 30 + index) << 12 | 17 << 6
        await bench.access(0, "load", address)
        await bench.access(1, "load", address)
        await bench.access(0, "store", address)
        await bench.access(1, "load", address)
    await bench.drain()
    bench.finish("upgrade")


@cocotb.test()
async def test_upgrade_after_losing_copy(dut):
    bench = await new_bench(dut)
    for index in range(scaled(6)):
        address = page_in_bank(bench, index % bench.geometry.num_banks, 40 + index) << 12 | 3 << 6
        await bench.access(0, "load", address)
        await bench.access(1, "load", address)
        first = bench.cores[0].store(address)
        await bench.clk_cycles(index % 4)
        second = bench.cores[1].store(address)
        await bench.wait_access(first)
        await bench.wait_access(second)
        await bench.access(2 % len(bench.cores), "load", address)
    await bench.drain()
    bench.finish("upgrade_after_losing_copy")


@cocotb.test()
async def test_writeback_races_snoop(dut):
    bench = await new_bench(dut)
    for index in range(scaled(8)):
        address = page_in_bank(bench, index % bench.geometry.num_banks, 60 + index) << 12 | 11 << 6
        await bench.access(0, "store", address)
        delay = index % 8
        reader = bench.cores[2 if index % 2 else 1]
        if delay < 4:
            writeback = bench.cores[0].evict(address)
            await bench.clk_cycles(delay)
            read = reader.load(address) if index % 3 else reader.store(address)
        else:
            read = reader.load(address) if index % 3 else reader.store(address)
            await bench.clk_cycles(delay - 4)
            writeback = bench.cores[0].evict(address)
        await bench.wait_access(writeback)
        await bench.wait_access(read)
        await bench.access(3, "load", address)
    await bench.drain()
    bench.finish("writeback_races_snoop")


@cocotb.test()
async def test_eviction_back_invalidate(dut):
    bench = await new_bench(dut, capacity=24)
    bank = 1 % bench.geometry.num_banks
    victims = set_conflict_lines(bench, bank, 7, 16)
    thrash = set_conflict_lines(bench, bank, 7, 32, first=16)
    for address in victims + thrash:
        bench.memories[(address >> 12) & 1].write(address, bench.rng.randbytes(64))
    cores = len(bench.cores)
    for number, address in enumerate(victims):
        await bench.access(number % cores, "store", address)
    writes = sum(monitor.write_count for monitor in bench.axi)
    for number, address in enumerate(thrash):
        await bench.access(number % cores, "load", address)
        await bench.access(number % cores, "evict", address)
    await bench.drain()
    for address in victims:
        core = bench.cores[victims.index(address) % cores]
        if core.state(address >> 6) != "I":
            bench.fail(f"core {core.core} still holds {address:#x} after its set was refilled 32 times")
        expected = bench.model.value(address >> 6)
        seen = bench.memory_line(address)
        if seen != expected:
            bench.fail(f"memory of evicted dirty line {address:#x}: expected {expected.hex()} seen {seen.hex()}")
    bench.log.info("dirty evictions written: %d", sum(m.write_count for m in bench.axi) - writes)
    await bench.read_back(victims, core_index=cores - 1)
    await bench.drain()
    bench.finish("eviction_back_invalidate")


async def wait_irq(bench, limit=2000):
    start = bench.cycle
    while not int(bench.dut.irq.value):
        await RisingEdge(bench.dut.clk)
        if bench.cycle - start > limit:
            bench.fail(f"irq not raised within {limit} cycles")
    cover_points.sample_error("irq")


async def check_error_log(bench, cause, address):
    status = await bench.reg_read(regs.IRQ_STATUS)
    if not (status >> cause) & 1:
        bench.fail(f"IRQ_STATUS {status:#x} lacks bit {cause}")
    info = await bench.reg_read(regs.ERR_INFO)
    expected_info = (1 << 31) | (regs.bridge_source(address) << 16) | cause
    if info & 0x801F000F != expected_info:
        bench.fail(f"ERR_INFO expected {expected_info:#010x} seen {info:#010x}")
    low = await bench.reg_read(regs.ERR_ADDR_LO)
    high = await bench.reg_read(regs.ERR_ADDR_HI)
    if low != address & 0xFFFFFFFF or high & 0xFFF != address >> 32:
        bench.fail(f"ERR_ADDR expected {address:#x} seen {high & 0xFFF:#x}_{low:08x}")
    await bench.reg_write(regs.IRQ_STATUS, 1 << cause)
    await bench.reg_write(regs.ERR_ADDR_HI, 0)
    await bench.clk_cycles(8)
    if int(bench.dut.irq.value):
        bench.fail("irq still high after IRQ_STATUS was cleared")
    info = await bench.reg_read(regs.ERR_INFO)
    if info >> 31:
        bench.fail(f"ERR_INFO {info:#010x} still valid after a write to ERR_ADDR_HI")


@cocotb.test()
async def test_axi_read_error(dut):
    bench = await new_bench(dut)
    await bench.reg_write(regs.IRQ_ENABLE, regs.IRQ_BITS)
    address = page_in_bank(bench, 2 % bench.geometry.num_banks, 70) << 12 | 21 << 6
    bench.memories[(address >> 12) & 1].armed_reads.add(address >> 6)
    failed = await bench.access(1, "load", address)
    if not failed.err:
        bench.fail(f"read of {address:#x} after an AXI SLVERR returned without m_rdat_err")
    await wait_irq(bench)
    await check_error_log(bench, regs.IRQ_AXI_READ, address)
    reads = sum(monitor.reads for monitor in bench.axi)
    again = await bench.access(1, "load", address)
    if again.err:
        bench.fail(f"second read of {address:#x} still has m_rdat_err")
    if sum(monitor.reads for monitor in bench.axi) != reads + 1:
        bench.fail(f"line {address:#x} filled from a failed AXI read was kept in the L2")
    await bench.drain()
    bench.finish("axi_read_error")


@cocotb.test()
async def test_axi_write_error(dut):
    bench = await new_bench(dut, capacity=24)
    await bench.reg_write(regs.IRQ_ENABLE, 1 << regs.IRQ_AXI_WRITE)
    bank = 3 % bench.geometry.num_banks
    victim = set_conflict_lines(bench, bank, 12, 1)[0]
    bench.memories[(victim >> 12) & 1].armed_writes.add(victim >> 6)
    await bench.access(0, "store", victim)
    await bench.access(0, "evict", victim)
    for number, address in enumerate(set_conflict_lines(bench, bank, 12, 24, first=1)):
        await bench.access(1 + number % (len(bench.cores) - 1), "load", address)
    await bench.drain()
    if victim >> 6 not in bench.write_errors:
        bench.fail(f"dirty line {victim:#x} never reached memory, so its write error was not seen")
    await wait_irq(bench)
    await check_error_log(bench, regs.IRQ_AXI_WRITE, victim)
    bench.finish("axi_write_error")


@cocotb.test()
async def test_registers(dut):
    bench = await new_bench(dut)
    for offset in (regs.ID, regs.VERSION, regs.CONFIG, regs.CTRL, regs.THRESH, regs.RATE_CAP, regs.IRQ_ENABLE):
        await bench.reg_check(offset)
    status = await bench.reg_read(regs.STATUS)
    if not status & 1:
        bench.fail(f"STATUS {status:#x} lacks INIT_DONE after the cluster ports became ready")
    if await bench.reg_read(regs.IRQ_STATUS) & regs.IRQ_BITS:
        bench.fail("IRQ_STATUS not zero after reset")
    if (await bench.reg_read(regs.ERR_INFO)) >> 31:
        bench.fail("ERR_INFO valid after reset")
    for bank in range(bench.geometry.num_banks):
        for offset in regs.BANK_COUNTERS:
            value = await bench.reg_read(regs.bank_register(bank, offset))
            if value:
                bench.fail(f"bank {bank} counter {offset:#x} is {value} after reset with no traffic")
        value = await bench.reg_read(regs.bank_register(bank, regs.BANK_STATUS))
        if value & 3 != 1:
            bench.fail(f"BANK_STATUS of bank {bank} is {value:#x}, expected init done and no quarantine")
    patterns = {regs.CTRL: [0x0, 0xF, 0x5], regs.THRESH: [0xFFFF, 0x1234, 0x2008],
                regs.RATE_CAP: [0xFFFF, 0x0001, 0x0100], regs.IRQ_ENABLE: [0x7F, 0x2A, 0x0]}
    for offset, values in patterns.items():
        for value in values:
            await bench.reg_write(offset, value)
            await bench.reg_check(offset)
    await bench.reg_write(regs.CTRL, 0x0000000E)
    for offset in bench.registers.unmapped_samples():
        await bench.reg_read(offset, error=True)
        await bench.reg_write(offset, 0xFFFFFFFF, error=True)
    for offset in (regs.ID, regs.VERSION, regs.CONFIG, regs.CTRL, regs.THRESH, regs.RATE_CAP, regs.IRQ_ENABLE):
        await bench.reg_check(offset)
    bench.finish("registers")


# Random traffic

SEEDS = [int(seed) for seed in os.environ.get("ZL2_SEEDS", str(SEED)).split(",")]


@cocotb.test()
@cocotb.parametrize(seed=SEEDS)
async def test_random_traffic(dut, seed):
    operations = int(os.environ.get("ZL2_OPERATIONS", str(scaled(400))))
    bench = Bench(dut, seed, capacity=5)
    addresses = address_set(bench)
    await bench.start(memory_pages=pages_of(addresses))
    bench.random_traffic(addresses, rate=0.25, stores=0.45, evictions=0.08)
    while bench.issued < operations:
        await bench.clk_cycles(64)
    bench.stop_traffic()
    await bench.drain()
    for core in bench.cores:
        for line in list(core.held_lines()):
            core.evict(line << 6)
    await bench.drain()
    await bench.read_back(addresses, core_index=seed % len(bench.cores))
    await bench.drain()
    bench.log.info("seed %d: %d operations, %d completions, %d cycles", seed, bench.issued,
                   bench.model.completed, bench.cycle)
    bench.finish(f"random_seed{seed}")


# Resets

@cocotb.test()
async def test_clk_reset_mid_traffic(dut):
    bench = Bench(dut, SEED, capacity=5)
    addresses = address_set(bench, pages_per_bank=3)
    await bench.start(memory_pages=pages_of(addresses))
    await bench.reg_write(regs.THRESH, 0x0F05)
    bench.random_traffic(addresses, rate=0.3, stores=0.5)
    await bench.clk_cycles(scaled(300) + bench.rng.randrange(100))
    bench.stop_traffic()

    # Apply clk reset alone and read registers while it is held
    bench.dut.rst_n.value = 0
    await bench.clk_cycles(3)
    if bench.model.requests:
        bench.fail("model still holds requests after the clk reset")
    id_value = await bench.reg_read(regs.ID)
    if id_value != regs.ID_VALUE:
        bench.fail(f"ID read during clk reset: expected {regs.ID_VALUE:#x} seen {id_value:#x}")
    config = await bench.reg_read(regs.CONFIG, error=True)
    if config:
        bench.fail(f"CONFIG read during clk reset returned {config:#x}, expected zero with PSLVERR")
    cover_points.sample_reset("apb_during_clk_reset")
    cover_points.sample_reset("clk_mid_traffic")

    # Present a request through reset so that it is taken in the first cycle the port allows
    address = addresses[5]
    early = bench.cores[0].load(address)
    bench.options["req_gap"] = 0.0
    bench.dut.rst_n.value = 1
    released = bench.cycle
    ready_cycle = await bench.wait_init()
    await bench.wait_access(early)
    cover_points.sample_reset("first_cycle_after_init")
    status = await bench.reg_read(regs.STATUS)
    if not status & 1:
        bench.fail(f"STATUS {status:#x} lacks INIT_DONE after a request was served")
    await bench.reg_check(regs.THRESH)
    bench.log.info("init sweep ended %d cycles after rst_n rose", ready_cycle - released)

    bench.options["req_gap"] = 0.2
    bench.random_traffic(addresses, rate=0.3, stores=0.5)
    await bench.clk_cycles(scaled(600))
    bench.stop_traffic()
    await bench.drain()
    await bench.read_back(addresses)
    await bench.drain()
    record("clk_reset", {"init_cycles": ready_cycle - released})
    bench.finish("clk_reset_mid_traffic")


@cocotb.test()
async def test_pclk_reset_mid_access(dut):
    bench = Bench(dut, SEED + 1, capacity=5)
    addresses = address_set(bench, pages_per_bank=3)
    await bench.start(memory_pages=pages_of(addresses))
    await bench.reg_write(regs.THRESH, 0x1A07)
    await bench.reg_write(regs.RATE_CAP, 0x0777)
    await bench.reg_write(regs.IRQ_ENABLE, 0x15)
    await bench.reg_write(regs.CTRL, 0x3)
    bench.random_traffic(addresses, rate=0.3, stores=0.5)
    await bench.clk_cycles(scaled(200))
    before = [await bench.reg_read(regs.bank_register(bank, regs.BANK_MISSES))
              for bank in range(bench.geometry.num_banks)]

    # Start a read, then reset pclk while it waits for pready
    bench.apb.read_nowait(regs.STATUS)
    await bench.pclk_cycles(2)
    bench.dut.presetn.value = 0
    await bench.pclk_cycles(1)
    bench.apb.clear()
    bench.apb._restart()
    for name in ("psel", "penable", "pwrite", "paddr", "pwdata"):
        getattr(bench.dut, f"s_apb_{name}").value = 0
    await bench.pclk_cycles(6)
    bench.dut.presetn.value = 1
    cover_points.sample_reset("pclk_mid_access")

    # First access in the cycle after presetn rises
    id_value = await bench.reg_read(regs.ID)
    if id_value != regs.ID_VALUE:
        bench.fail(f"first APB read after presetn: expected {regs.ID_VALUE:#x} seen {id_value:#x}")
    cover_points.sample_reset("first_apb_after_presetn")
    for offset in (regs.THRESH, regs.RATE_CAP, regs.IRQ_ENABLE, regs.CTRL, regs.CONFIG):
        await bench.reg_check(offset)
    after = [await bench.reg_read(regs.bank_register(bank, regs.BANK_MISSES))
             for bank in range(bench.geometry.num_banks)]
    for bank, (old, new) in enumerate(zip(before, after)):
        if new < old:
            bench.fail(f"BANK_MISSES of bank {bank} went from {old} to {new} across a pclk reset")
    await bench.clk_cycles(scaled(300))
    bench.stop_traffic()
    await bench.drain()
    await bench.read_back(addresses)
    await bench.drain()
    bench.finish("pclk_reset_mid_access")


# Latency at zero load

@cocotb.test()
async def test_latency(dut):
    bench = await new_bench(dut, rdat_stall=0.0, rsp_stall=0.0, snp_stall=0.0, req_gap=0.0, wdat_gap=0.0,
                            snoop_delay=0, data_delay=0, axi_stall=0.0, hints=0.0)
    geometry = bench.geometry
    figures = {}
    worst = {"local": 0, "farthest": 0}
    cores = sorted({0, geometry.num_cores // 2 - 1, geometry.num_cores // 2 + 1, geometry.num_cores - 1})
    for core in cores:
        local_bank = core
        far_bank = geometry.farthest_bank(core)
        for kind, bank in (("local", local_bank), ("farthest", far_bank)):
            address = page_in_bank(bench, bank, 80 + core) << 12 | (core + 1) << 6
            await bench.access(core, "load", address)
            await bench.access(core, "evict", address)
            await bench.clk_cycles(20)
            hit = await bench.access(core, "load", address)
            if hit.request is None or hit.request.miss:
                bench.fail(f"second read of {address:#x} by core {core} was not a hit")
            latency = hit.request.granted - hit.request.accepted
            figures[f"core{core}_{kind}_bank{bank}_hops"
                    f"{geometry.hops(geometry.core_stop(core), geometry.bank_stop(bank))}"] = latency
            worst[kind] = max(worst[kind], latency)
            await bench.access(core, "evict", address)
            await bench.clk_cycles(20)
    bench.log.info("read hit latency: local worst %d, farthest worst %d, all %s", worst["local"],
                   worst["farthest"], figures)
    record("latency", {"worst": worst, "per_core": figures})
    if worst["local"] > 12:
        bench.fail(f"local read hit took {worst['local']} cycles, limit 12")
    if worst["farthest"] > 28:
        bench.fail(f"farthest-bank read hit took {worst['farthest']} cycles, limit 28")
    bench.finish("latency")


# Demand-path review findings

# Bank that test_bank_throughput streams to
THROUGHPUT_BANK = int(os.environ.get("ZL2_THROUGHPUT_BANK", "0"))


@cocotb.test()
async def test_bank_throughput(dut):
    bench = await new_bench(dut, capacity=32, rdat_stall=0.0, rsp_stall=0.0, snp_stall=0.0, req_gap=0.0,
                            axi_stall=0.0, hints=0.0)
    geometry = bench.geometry
    bank = THROUGHPUT_BANK
    if bank >= geometry.num_banks:
        bench.fail(f"ZL2_THROUGHPUT_BANK {bank} is not a bank of this {geometry.num_banks}-bank build")
    rng = bench.rng
    lines = {}
    taken = set()
    for core in range(geometry.num_cores):
        lines[core] = []
        while len(lines[core]) < scaled(8):
            page = page_in_bank(bench, bank, rng.randrange(geometry.page_sets * 64))
            address = page << 12 | rng.randrange(LINES_PER_PAGE) << 6
            if address not in taken:
                taken.add(address)
                lines[core].append(address)

    # Bring every line into the L2, then keep each core's own lines as L2 hits
    accesses = [bench.cores[core].load(address) for core in lines for address in lines[core]]
    for access in accesses:
        await bench.wait_access(access)
    position = {core: 0 for core in range(geometry.num_cores)}

    def step():
        for core_index in range(geometry.num_cores):
            core = bench.cores[core_index]
            for line in core.held_lines():
                core.evict(line << 6)
            while core.outstanding() < 16:
                address = lines[core_index][position[core_index] % len(lines[core_index])]
                if not core.can_start(address >> 6):
                    break
                position[core_index] += 1
                core.load(address)

    bench.traffic = step
    await bench.clk_cycles(100)
    start_cycle = bench.cycle
    start_count = bench.model.completed
    await bench.clk_cycles(scaled(400))
    served = bench.model.completed - start_count
    cycles = bench.cycle - start_cycle
    bench.stop_traffic()
    await bench.drain()
    rate = served / cycles
    bench.log.info("bank %d served %d hits in %d cycles: %.3f per cycle", bank, served, cycles, rate)
    record("throughput", {"bank": bank, "hits": served, "cycles": cycles, "per_cycle": round(rate, 3)})
    if rate < 0.8:
        bench.fail(f"back-to-back hits to one bank: {rate:.3f} per cycle, expected at least 0.8")
    bench.finish("bank_throughput")


@cocotb.test()
async def test_two_home_banks(dut):
    bench = await new_bench(dut, capacity=16)
    geometry = bench.geometry
    banks = (0, geometry.num_banks - 1)
    addresses = []
    for bank in banks:
        for index in range(48):
            page = page_in_bank(bench, bank, 200 + index)
            addresses.extend(page << 12 | line << 6 for line in (0, 5, 63))
    for address in addresses:
        bench.memories[(address >> 12) & 1].write(address, bench.rng.randbytes(64))
    bench.random_traffic(addresses, rate=0.6, stores=0.4, evictions=0.05, max_outstanding=16)
    await bench.clk_cycles(scaled(1500))
    bench.stop_traffic()
    await bench.drain()
    await bench.read_back(addresses[::7])
    await bench.drain()
    bench.finish("two_home_banks")


@cocotb.test()
async def test_second_miss_races_fill(dut):
    bench = await new_bench(dut)
    geometry = bench.geometry
    cores = geometry.num_cores
    duplicates = 0
    races = scaled(16)
    for index in range(races):
        bank = index % geometry.num_banks
        address = page_in_bank(bench, bank, 300 + index) << 12 | (index % 64) << 6
        bench.memories[(address >> 12) & 1].write(address, bench.rng.randbytes(64))
        pressure = [page_in_bank(bench, bank, 400 + 8 * index + k) << 12 for k in range(6)]
        reads = sum(monitor.reads for monitor in bench.axi)
        accesses = []
        for k, other in enumerate(pressure):
            accesses.append(bench.cores[(k + 2) % cores].load(other) if bench.cores[(k + 2) % cores].can_start(
                other >> 6) else None)
        first = bench.cores[index % cores].load(address)
        await bench.clk_cycles(index % 24)
        second_core = bench.cores[(index + 1) % cores]
        second = second_core.store(address) if index % 2 else second_core.load(address)
        await bench.wait_access(first)
        await bench.wait_access(second)
        for access in accesses:
            if access is not None:
                await bench.wait_access(access)
        line_reads = sum(monitor.reads for monitor in bench.axi) - reads
        if line_reads > len(pressure) + 1:
            duplicates += 1
        await bench.access((index + 2) % cores, "load", address)
    await bench.drain()
    bench.log.info("racing misses that caused more memory reads than lines: %d of %d", duplicates, races)
    record("second_miss", {"extra_reads": duplicates})
    bench.finish("second_miss_races_fill")


@cocotb.test()
async def test_evict_and_reread(dut):
    bench = await new_bench(dut, capacity=8)
    geometry = bench.geometry
    addresses = []
    for bank in range(geometry.num_banks):
        addresses.extend(set_conflict_lines(bench, bank, 33, 24, first=500))
    for address in addresses:
        bench.memories[(address >> 12) & 1].write(address, bench.rng.randbytes(64))
    bench.random_traffic(addresses, rate=0.4, stores=0.6, evictions=0.15, max_outstanding=8)
    await bench.clk_cycles(scaled(1500))
    bench.stop_traffic()
    await bench.drain()
    for core in bench.cores:
        for line in list(core.held_lines()):
            core.evict(line << 6)
    await bench.drain()
    await bench.read_back(addresses)
    await bench.drain()
    bench.log.info("memory writes %d reads %d", sum(m.write_count for m in bench.axi), sum(m.reads for m in bench.axi))
    bench.finish("evict_and_reread")
