"""Bank-level tests: zl2_bank driven from its ring ports."""

import os

import cocotb

from model.coherence import E, I, M, RD_SHARED, RD_UNIQUE, S, UPGRADE, WRITEBACK
from zl2_bank_bench import BankBench, Knobs, check
from zl2_bank_flits import LANE_REQ, OP_CREDIT, OP_RETRY

SEED = int(os.environ.get("ZL2_SEED", "1"))

# Side-band word offsets
LOCAL_HITS = 0
REMOTE_HITS = 1
MISSES = 2
ECC_CORRECTED = 5
ECC_UNCORRECTABLE = 6
PARITY = 7
STATUS = 8

ERR_ECC = 0
ERR_TAG_PARITY = 1
ERR_REMAP_PARITY = 2


def request(bench, core, op, line):
    """Issue from a core given modulo the build's core count."""
    core %= bench.geometry.num_cores
    return bench.agents[core // 2].new_request(core, op, line)


async def started(dut, seed, **knobs):
    bench = BankBench(dut, seed, Knobs(**knobs))
    await bench.start()
    await bench.wait_init()
    return bench


async def check_counters(bench):
    """Hit and miss counters against what the models saw."""
    local = await bench.sideband_read(LOCAL_HITS)
    remote = await bench.sideband_read(REMOTE_HITS)
    misses = await bench.sideband_read(MISSES)
    status = await bench.sideband_read(STATUS)
    check(status & 1 == 1, f"status {status:#x} without init done")
    check(misses == bench.home.misses_taken, f"miss counter {misses}, home took {bench.home.misses_taken} misses")
    served_by_fills = bench.home.fill_served
    grants = bench.local_grants + bench.remote_grants
    check(local + remote == grants - served_by_fills,
          f"hit counters {local} + {remote}, expected {grants} grants less {served_by_fills} served by fills")
    bench.dut._log.info(f"counters: local {local} remote {remote} misses {misses}")


# Stage C kind of a repair after an uncorrectable read
K_ECC = 5


@cocotb.test()
async def random_traffic(dut):
    """Random requests from every core on lines that overflow their sets."""
    bench = await started(dut, SEED)
    bench.set_pool(bench.pages(24), 3)
    bench.traffic = True
    await bench.run(4000)
    await bench.drain()
    await check_counters(bench)
    await bench.flush_cores()
    await bench.read_back(bench.pool)
    log = dut._log
    log.info(f"completed {bench.model.completed} requests, {bench.fills} fills, {bench.snoops} snoops "
             f"({bench.evict_snoops} from evictions, {bench.snoop_data} with data), "
             f"{bench.bridges.writes} memory writes, {bench.retries} retries, "
             f"{bench.lost_upgrades} upgrades that lost their copy, {bench.home.merges} merges")
    check(bench.model.completed > 500, "too few requests completed")
    check(bench.evict_snoops > 0, "no back-invalidation seen")
    check(bench.bridges.writes > 0, "no dirty eviction reached memory")
    check(bench.home.merges > 0, "no merged miss seen")


@cocotb.test()
async def random_traffic_own_mshr(dut):
    """Random traffic with the bank's own MSHR serving its misses through the stop's bypass."""
    bench = await started(dut, SEED + 12, lookup_rate=0.03)
    bench.set_pool(bench.pages(24), 3)
    bench.traffic = True
    await bench.run(2500)
    await bench.drain()
    await bench.flush_cores()
    await bench.read_back(bench.pool)
    dut._log.info(f"own MSHR: {bench.model.completed} requests, {bench.fills} fills, "
                  f"{bench.retries} retries, {bench.bridges.writes} memory writes, "
                  f"{bench.lookups_done} remap lookups")
    check(bench.fills > 60, "too few fills from the bank's own MSHR")
    check(bench.lookups_done > 0, "no remap lookup answered")


@cocotb.test()
async def own_home_miss_burst(dut):
    """A burst of misses to pages homed and living here, with every MSHR entry free, is never retried."""
    bench = await started(dut, SEED + 13, ready_rate=1.0, eject_rate=1.0)
    pages = bench.pages(16)
    lines = [(page << 6) | (index % 64) for index, page in enumerate(pages)]
    for index, line in enumerate(lines):
        request(bench, index, RD_SHARED, line)
    await bench.drain()
    dut._log.info(f"own-home burst: {bench.fills} fills, {bench.retries} retries")
    check(bench.model.completed == len(lines), f"{bench.model.completed} of {len(lines)} misses completed")
    check(bench.retries == 0, f"{bench.retries} RETRY answers to {len(lines)} misses with free MSHR entries")
    check(bench.fills == len(lines), f"{bench.fills} fills for {len(lines)} misses")


@cocotb.test()
async def access_events(dut):
    """Every demand request served here as the live bank gives one access event with its frame, core and hit."""
    bench = await started(dut, SEED + 14, ready_rate=1.0, eject_rate=1.0)
    first, second, third = [(page << 6) | 3 for page in bench.pages(3)]
    expected = []

    async def served(core, op, line, hit):
        request(bench, core, op, line)
        await bench.drain()
        expected.append((line >> 6, core, hit))

    await served(0, RD_SHARED, first, 0)
    await served(2, RD_SHARED, first, 1)
    await served(2, UPGRADE, first, 1)
    await served(2, WRITEBACK, first, 1)
    await served(5, RD_UNIQUE, second, 0)
    await served(4, RD_SHARED, second, 1)

    # A stale request is counted once, when it comes back to this bank with its live frame
    bench.knobs.stale_rate = 1.0
    await served(7, RD_SHARED, third, 0)
    bench.knobs.stale_rate = 0.0

    dut._log.info(f"access events {bench.accesses}")
    check(bench.retries == 0, f"{bench.retries} retries in a sequence that expects none")
    check(bench.accesses == expected, f"access events {bench.accesses}, expected {expected}")


@cocotb.test()
async def upgrades_and_writebacks(dut):
    """Heavy upgrade and writeback traffic on a few shared lines."""
    bench = await started(dut, SEED + 1, upgrade_rate=0.9, writeback_rate=0.6, drop_rate=0.02,
                          issue_rate=0.6)
    bench.set_pool(bench.pages(2), 2)
    bench.traffic = True
    await bench.run(2500)
    await bench.drain()
    await bench.flush_cores()
    await bench.read_back(bench.pool)
    dut._log.info(f"{bench.model.completed} requests, {bench.lost_upgrades} upgrades answered with "
                  f"data, {bench.snoop_data} snoops with data, {bench.retries} retries")
    check(bench.lost_upgrades > 0, "no upgrade lost its copy")
    check(bench.snoop_data > 0, "no snoop returned dirty data")


@cocotb.test()
async def writeback_races_snoop(dut):
    """A core writes back a dirty line while another core asks for it."""
    bench = await started(dut, SEED + 2, snoop_delay=(1, 3))
    pages = bench.pages(4)
    lines = [(page << 6) | 5 for page in pages]
    raced = 0
    for round_index in range(12):
        line = lines[round_index % len(lines)]
        owner = bench.agents[round_index % len(bench.agents)]
        other = bench.agents[(round_index + 1) % len(bench.agents)]
        owner_core = owner.cores[0]
        other_core = other.cores[1]
        owner.new_request(owner_core, RD_UNIQUE, line)
        await bench.drain()
        if bench.model.state(owner_core, line) != M:
            bench.model.store(owner_core, line, bench.random_line())
        for _ in range(round_index % 4):
            await bench.step()
        owner.new_request(owner_core, WRITEBACK, line)
        for _ in range(round_index % 3):
            await bench.step()
        if bench.model.state(other_core, line) == I:
            other.new_request(other_core, RD_UNIQUE if round_index & 1 else RD_SHARED, line)
        await bench.drain()
        raced += 1
    await bench.flush_cores()
    await bench.read_back(lines)
    check(raced == 12, "race rounds did not all run")


@cocotb.test()
async def back_to_back_hits(dut):
    """Hits to random sets from every agent must keep the pipeline at one request per cycle."""
    bench = await started(dut, SEED + 3, ready_rate=1.0, eject_rate=1.0, ack_delay=(0, 0),
                          credit_delay=(0, 0), snoop_delay=(1, 2), swap_beats=False)
    geometry = bench.geometry
    lines = []
    pages = bench.pages(8, page_set=0)
    for page in pages:
        for offset in range(0, 64, 5):
            lines.append((page << 6) | offset)
    # Two sharers per line, so later reads hit in S without snoops
    for index, line in enumerate(lines):
        for core in (0, 1):
            bench.agents[0].new_request(core, RD_SHARED, line)
        if index % 8 == 7:
            await bench.drain()
    await bench.drain()
    readers = [core for core in range(geometry.num_cores) if core >= 2]
    issued = 0
    rng = bench.rng
    window_start = None
    window_cycles = 0
    stalled = 0
    total = 600
    while issued < total:
        for core in readers:
            agent = bench.agents[core // 2]
            if len(agent.send_queue) < 3 and agent.free_ids[core]:
                line = rng.choice(lines)
                if bench.model.state(core, line) != I:
                    bench.model.drop(core, line)
                if line not in agent.busy_lines(core):
                    agent.new_request(core, RD_SHARED, line)
                    issued += 1
        # Readers drop their copies at once, keeping every line shared
        for core in readers:
            for line in list(lines):
                if bench.model.state(core, line) not in (I,) and line not in bench.agents[core // 2].busy_lines(core):
                    bench.model.drop(core, line)
        if window_start is None and issued > 100:
            window_start = len(bench.grant_times)
        await bench.step()
        if window_start is not None:
            waiting = int(dut.u_tagdir.slot_valid.value)
            window_cycles += 1
            stalled += waiting and not int(dut.u_tagdir.slot_take.value)
    await bench.drain()
    times = bench.grant_times[window_start:window_start + 300]
    span = times[-1] - times[0]
    rate = (len(times) - 1) / span
    dut._log.info(f"back-to-back hits: {len(times)} read data in {span} cycles, {rate:.3f} per cycle; "
                  f"a waiting request was not picked in {stalled} of {window_cycles} cycles")
    check(rate >= 0.95, f"hit throughput {rate:.3f} per cycle, below one request per cycle")
    check(stalled <= window_cycles // 50, f"pipeline refused a waiting request in {stalled} cycles")


@cocotb.test()
async def fill_credit_deadlock(dut):
    """Every tracker entry holds a pending miss from one home, and each fill carries merges."""
    bench = await started(dut, SEED + 4, memory_delay=(1, 2))
    bench.home.hold_fills = True
    pages = bench.pages(16)
    lines = [(page << 6) | (index % 64) for index, page in enumerate(pages)]
    cores = list(range(bench.geometry.num_cores))
    for index, line in enumerate(lines):
        core = cores[index % len(cores)]
        bench.agents[core // 2].new_request(core, RD_SHARED if index & 1 else RD_UNIQUE, line)
    await bench.run(200)
    # Later misses to the same lines go as merges while the fills are held
    for index, line in enumerate(lines):
        for step in (1, 2, 3):
            core = cores[(index + step * 5) % len(cores)]
            agent = bench.agents[core // 2]
            if (line not in agent.busy_lines(core) and bench.model.state(core, line) == I
                    and len(agent.free_ids[core]) > 2):
                agent.new_request(core, RD_UNIQUE if step == 2 else RD_SHARED, line)
    # More work on other lines waits for tracker entries
    for index in range(8):
        extra = (bench.pages(1, page_set=0)[0] + 0x1000 * 97 * (index + 1)) << 6
        request(bench, index, RD_SHARED, extra)
    await bench.run(300)
    tracker = dut.u_tagdir.u_tracker
    records = sum(int(tracker.state_reg[index].value) == 1 for index in range(16))
    check(records == 16, f"only {records} tracker entries hold pending misses, the case was not reached")
    bench.home.release()
    await bench.drain(limit=6000)
    dut._log.info(f"{bench.home.fill_acks} fills acked carrying {bench.home.merges} merges")
    check(bench.home.merges >= 16, f"only {bench.home.merges} merges carried by the fills")


@cocotb.test()
async def forward_queue_full(dut):
    """Stale requests under slow bank-to-bank credits fill the forward queue and are answered with RETRY."""
    bench = await started(dut, SEED + 5, credit_delay=(40, 60), issue_rate=0.8, stale_rate=0.5)
    bench.set_pool(bench.pages(40), 2)
    bench.traffic = True
    await bench.run(1500)
    await bench.drain(limit=40000)
    dut._log.info(f"{bench.retries} retries")
    check(bench.retries > 0, "forward queue never filled")
    await bench.flush_cores(limit=40000)
    await bench.read_back(bench.pool[:20], limit=40000)


@cocotb.test()
async def reset_mid_traffic(dut):
    """A clk reset during traffic, then an access in the first cycle after init."""
    bench = await started(dut, SEED + 6)
    bench.set_pool(bench.pages(20), 2)
    for round_index in range(3):
        bench.traffic = True
        await bench.run(700 + 211 * round_index)
        await bench.reset_mid_traffic()
        # First request is ready to go the cycle init_done rises
        line = bench.pool[round_index]
        bench.agents[0].new_request(0, RD_UNIQUE, line)
        await bench.wait_init()
    await bench.drain()
    bench.traffic = True
    await bench.run(1000)
    await bench.drain()
    await bench.flush_cores()
    await bench.read_back(bench.pool)


@cocotb.test()
async def one_cycle_reset(dut):
    """A one-cycle clk reset lands while the pipeline is answering a hit with data."""
    bench = await started(dut, SEED + 14)
    bench.set_pool(bench.pages(20), 2)
    pipe = dut.u_tagdir.u_pipe
    resets = 0
    for round_index in range(4):
        bench.traffic = True
        await bench.run(300 + 97 * round_index)

        # Reset exactly when a read answer is committed, so a stage left valid would send it
        for _ in range(2000):
            await bench.step()
            if int(pipe.go.value) and int(pipe.dec_respond_data.value):
                break
        else:
            continue
        await bench.reset_mid_traffic(cycles=1)
        resets += 1

        # Every model has forgotten its requests, so an answer now fails the bench
        await bench.wait_init()
    check(resets >= 3, f"only {resets} resets landed on a read answer")
    bench.traffic = True
    await bench.run(800)
    await bench.drain()
    await bench.flush_cores()
    await bench.read_back(bench.pool)


@cocotb.test()
async def fill_errors(dut):
    """A fill whose memory read failed answers its requesters with the error flag and is not kept."""
    bench = await started(dut, SEED + 7)
    pages = bench.pages(4)
    bad = [(page << 6) | 9 for page in pages]
    bench.knobs.fill_error_lines = set(bad)
    bench.error_lines = set(bad)
    for index, line in enumerate(bad):
        for core in (0, 3, 5):
            request(bench, core, RD_SHARED if core != 3 else RD_UNIQUE, line)
    await bench.drain()
    check(bench.error_answers >= len(bad), f"only {bench.error_answers} error answers")
    bench.knobs.fill_error_lines = set()
    bench.error_lines = set()
    await bench.read_back(bad, core=2)


@cocotb.test()
async def refused_fill(dut):
    """A fill that matches no pending-miss record is answered with FILL_NACK."""
    bench = await started(dut, SEED + 15)
    line = (bench.pages(1)[0] << 6) | 11
    bench.home.refuse[line] = 2
    request(bench, 1, RD_SHARED, line)
    for _ in range(600):
        await bench.step()
        if bench.home.fill_nacks >= 2:
            break
    check(bench.home.fill_nacks >= 2, f"{bench.home.fill_nacks} FILL_NACK for a fill with no record")
    check(bench.home.fill_acks == 0, "a fill with no record was acked")

    # The true fill is then installed
    await bench.drain()
    check(bench.home.fill_acks == 1, f"{bench.home.fill_acks} fills acked")


@cocotb.test()
async def writeback_on_open_miss(dut):
    """A writeback that lost its line to an eviction arrives while the line has a pending miss."""
    bench = await started(dut, SEED + 16)
    writer_agent = bench.agents[0]
    writer = writer_agent.cores[0]
    line = (bench.pages(1)[0] << 6) | 5
    writer_agent.new_request(writer, RD_UNIQUE, line)
    await bench.drain()
    if bench.model.state(writer, line) != M:
        bench.model.store(writer, line, bench.random_line())

    # The writeback is held in the agent until the line has left and missed again
    ident = writer_agent.new_request(writer, WRITEBACK, line)
    writer_agent.requests[(writer, ident)]["due"] = bench.cycle + 100000

    # Evict the line with reads to its set from the other agents
    same_set = [(page << 6) | 5 for page in bench.pages(41)[1:]]
    readers = [core for agent in bench.agents[1:] for core in agent.cores]
    for index, other in enumerate(same_set):
        if find_way(bench, line)[1] is None:
            break
        request(bench, readers[index % len(readers)], RD_SHARED, other)
        await bench.run(60)
    await bench.run(200)
    check(find_way(bench, line)[1] is None, "the written-back line was never evicted")

    # A new miss on the line opens its record, held at the home
    bench.home.hold_fills = True
    request(bench, readers[0], RD_SHARED, line)
    for _ in range(400):
        await bench.step()
        if bench.home.holds(line):
            break
    check(bench.home.holds(line), "the second miss never reached the home")

    # The stale writeback must now get WB_ACK on the response lane
    writer_agent.requests[(writer, ident)]["due"] = bench.cycle
    for _ in range(400):
        await bench.step()
        if (writer, ident) not in writer_agent.requests:
            break
    check((writer, ident) not in writer_agent.requests, "the stale writeback was not answered")
    bench.home.release()
    await bench.drain()


def find_way(bench, line):
    """Way of a line in the tag array, read through the hierarchy to place an error."""
    geometry = bench.geometry
    tag_w = 33 - geometry.bank_bits - geometry.page_set_bits
    entry_w = 1 + tag_w + geometry.num_cores + 4
    page = line >> 6
    set_index = bench.model.pages.cache_set(line << 6)
    tag = page >> (geometry.bank_bits + geometry.page_set_bits)
    array = bench.dut.u_tagdir.u_array
    word = array.g_sub[set_index & 3].u_ram.mem[set_index >> 2].value.to_unsigned()
    for way in range(16):
        entry = (word >> (way * entry_w)) & ((1 << entry_w) - 1)
        if entry & 1 and ((entry >> 1) & ((1 << tag_w) - 1)) == tag:
            return set_index, way, entry, entry_w
    return set_index, None, None, entry_w


def flip_data_bits(bench, set_index, way, bits):
    ram = bench.dut.u_data.g_sub[set_index & 3].u_ram
    address = ((set_index >> 2) << 4) | way
    value = ram.mem[address].value.to_unsigned()
    for bit in bits:
        value ^= 1 << bit
    ram.mem[address].value = value


@cocotb.test()
async def ecc_errors(dut):
    """Single and double bit errors in the data array on clean and dirty lines."""
    bench = await started(dut, SEED + 8)
    pages = bench.pages(4)
    clean = (pages[0] << 6) | 1
    dirty = (pages[1] << 6) | 2
    single = (pages[2] << 6) | 3
    writer = 4 % bench.geometry.num_cores
    request(bench, 2, RD_SHARED, clean)
    request(bench, 3, RD_SHARED, single)
    request(bench, writer, RD_UNIQUE, dirty)
    await bench.drain()
    bench.model.store(writer, dirty, bench.random_line())
    request(bench, writer, WRITEBACK, dirty)
    await bench.drain()

    # Single-bit error: corrected, counted, data intact
    set_index, way, _, _ = find_way(bench, single)
    check(way is not None, "line for the single-bit error is not in the tags")
    flip_data_bits(bench, set_index, way, [13])
    request(bench, 0, RD_SHARED, single)
    await bench.drain()
    corrected = await bench.sideband_read(ECC_CORRECTED)
    check(corrected >= 1, f"ECC corrected counter {corrected}")

    # Double-bit error on a clean line held by core 2: the line is evicted with
    # back-invalidation, and the reader retries and gets the memory copy
    set_index, way, _, _ = find_way(bench, clean)
    flip_data_bits(bench, set_index, way, [3, 10])
    retries = bench.retries
    request(bench, 1, RD_SHARED, clean)
    await bench.drain()
    check(bench.error_answers == 0, f"{bench.error_answers} error answers for the clean line")
    check(bench.retries > retries, "the read that found the error was not retried")
    check(bench.model.state(2, clean) == I, "sharer of the clean line was not invalidated")
    check(any(cause == ERR_ECC for _, cause, _ in bench.errors_seen), "no ECC error reported")
    bench.error_lines = {dirty}
    await bench.read_back([clean], core=6 % bench.geometry.num_cores)

    # Double-bit error on a dirty line: poisoned, every read flagged
    set_index, way, _, _ = find_way(bench, dirty)
    flip_data_bits(bench, set_index, way, [200, 201])
    for core in (0, 5, 7):
        request(bench, core, RD_SHARED, dirty)
        await bench.drain()
    check(bench.error_answers == 3, f"{bench.error_answers} error answers for the poisoned line")
    uncorrectable = await bench.sideband_read(ECC_UNCORRECTABLE)
    check(uncorrectable >= 2, f"ECC uncorrectable counter {uncorrectable}")


@cocotb.test()
async def ecc_repair_response_full(dut):
    """A double-bit error on a shared clean line is repaired while the response lane is stalled."""
    bench = await started(dut, SEED + 17)
    pages = bench.pages(8)
    clean = (pages[0] << 6) | 12
    owned = [(page << 6) | 13 for page in pages[1:6]]
    owners = [4, 5, 6, 7, 8]
    for core in (2, 3):
        request(bench, core, RD_SHARED, clean)
    for core, line in zip(owners, owned):
        request(bench, core, RD_UNIQUE, line)
    await bench.drain()
    for core, line in zip(owners, owned):
        core %= bench.geometry.num_cores
        if bench.model.state(core, line) != M:
            bench.model.store(core, line, bench.random_line())

    # Writebacks fill the response queue with WB_GO while the lane is held
    set_index, way, _, _ = find_way(bench, clean)
    check(way is not None, "the clean line is not in the tags")
    flip_data_bits(bench, set_index, way, [3, 10])
    bench.held_lanes = {"rsp"}
    for core, line in zip(owners, owned):
        request(bench, core, WRITEBACK, line)
    full = False
    for _ in range(200):
        await bench.step()
        if not int(dut.u_tagdir.rsp_push_ready.value):
            full = True
            break
    check(full, "the response queue never filled")

    # The repair must wait for room to send the reader its RETRY
    retries = bench.retries
    request(bench, 0, RD_SHARED, clean)
    await bench.run(300)
    bench.held_lanes = set()
    await bench.drain()
    check(bench.retries > retries, "the read that found the error was not retried")
    check(bench.error_answers == 0, f"{bench.error_answers} error answers for the clean line")
    for core in (2, 3):
        check(bench.model.state(core, clean) == I, f"sharer {core} of the clean line was not invalidated")
    await bench.read_back([clean], core=1)


@cocotb.test()
async def ecc_error_with_dirty_owner(dut):
    """A double-bit error on a clean L2 line whose only holder owns it, dirty and then clean."""
    bench = await started(dut, SEED + 13)
    lines = [(page << 6) | 6 for page in bench.pages(2)]
    owner = 2 % bench.geometry.num_cores
    reader = 5 % bench.geometry.num_cores
    for line in lines:
        request(bench, owner, RD_SHARED, line)
    await bench.drain()
    for line in lines:
        check(bench.model.state(owner, line) == E, f"first reader holds {bench.model.state(owner, line)}, expected E")

    # Silent store: the downgrade brings the owner's data, which replaces the
    # bad copy before anything reads it, so no error is found
    dirty_line, clean_line = lines
    bench.model.store(owner, dirty_line, bench.random_line())
    set_index, way, _, _ = find_way(bench, dirty_line)
    check(way is not None, "line is not in the tags")
    flip_data_bits(bench, set_index, way, [3, 10])
    snoop_data = bench.snoop_data
    request(bench, reader, RD_SHARED, dirty_line)
    await bench.drain()
    check(bench.error_answers == 0, f"{bench.error_answers} error answers")
    check(bench.snoop_data > snoop_data, "the owner's dirty data was never snooped")
    check(bench.model.state(reader, dirty_line) == S, "second reader was not granted S")

    # Clean owner: the bank reads the bad copy after the clean snoop answer,
    # so it must evict with back-invalidation and refetch from memory
    set_index, way, _, _ = find_way(bench, clean_line)
    check(way is not None, "line is not in the tags")
    flip_data_bits(bench, set_index, way, [3, 10])
    request(bench, reader, RD_SHARED, clean_line)
    await bench.drain()
    check(bench.error_answers == 0, f"{bench.error_answers} error answers")
    check(bench.model.state(owner, clean_line) == I, f"owner left in {bench.model.state(owner, clean_line)}")
    check(bench.model.state(reader, clean_line) != I, "second reader was not granted the line")
    check(any(cause == ERR_ECC for _, cause, _ in bench.errors_seen), "no ECC error reported")


@cocotb.test()
async def ecc_repair_eviction_buffer_full(dut):
    """A double-bit error on a shared clean line is repaired while every eviction entry waits for its write ack."""
    bench = await started(dut, SEED + 24, write_ack_delay=(600, 700), store_rate=1.0,
                          writeback_rate=0.0, issue_rate=0.3)
    pages = bench.pages(41)
    clean = (pages[0] << 6) | 12
    for core in (2, 3):
        request(bench, core, RD_SHARED, clean)
    await bench.drain()

    # Dirty victims with slow write acks fill the eviction buffer
    bench.set_pool(pages[1:], 1)
    bench.traffic = True
    full = False
    for _ in range(4000):
        await bench.step()
        if int(dut.u_tagdir.ev_busy.value) == 0xFF:
            full = True
            break
    check(full, "the eviction buffer never filled")

    # The repair must wait for a free eviction entry to evict the bad copy,
    # so the dirty traffic runs on until the repair's first pass
    set_index, way, _, _ = find_way(bench, clean)
    check(way is not None, "the clean line left the tags while the eviction buffer filled")
    flip_data_bits(bench, set_index, way, [3, 10])
    retries = bench.retries
    request(bench, 0, RD_SHARED, clean)
    decide = dut.u_tagdir.u_pipe.u_decide
    full_passes = 0
    for _ in range(600):
        await bench.step()
        repair = int(decide.c_valid_reg.value) and int(decide.c_kind_reg.value) == K_ECC
        if repair and not int(decide.ev_free_valid.value):
            full_passes += 1
        if repair:
            bench.traffic = False
    bench.traffic = False
    check(full_passes > 0, "no repair pass met the full eviction buffer")
    await bench.drain(limit=40000)
    check(bench.retries > retries, "the read that found the error was not retried")
    check(bench.error_answers == 0, f"{bench.error_answers} error answers for the clean line")
    for core in (2, 3):
        check(bench.model.state(core, clean) == I, f"sharer {core} of the clean line was not invalidated")
    await bench.read_back([clean], core=1, limit=40000)


@cocotb.test()
async def tag_parity(dut):
    """A tag parity error quarantines its set and flags every request to it."""
    bench = await started(dut, SEED + 9)
    pages = bench.pages(3)
    line = (pages[0] << 6) | 7
    neighbour = (pages[1] << 6) | 7
    elsewhere = (pages[2] << 6) | 8
    for core, target in ((0, line), (2, neighbour), (4, elsewhere)):
        request(bench, core, RD_SHARED, target)
    await bench.drain()
    set_index, way, entry, entry_w = find_way(bench, line)
    array = bench.dut.u_tagdir.u_array
    ram = array.g_sub[set_index & 3].u_ram
    word = ram.mem[set_index >> 2].value.to_unsigned()
    ram.mem[set_index >> 2].value = word ^ (1 << (way * entry_w + 3))
    bench.error_lines = {line, neighbour}
    request(bench, 6, RD_SHARED, line)
    await bench.drain()
    request(bench, 7, RD_UNIQUE, neighbour)
    await bench.drain()
    check(bench.error_answers == 2, f"{bench.error_answers} error answers")
    check(any(cause == ERR_TAG_PARITY for _, cause, _ in bench.errors_seen), "no parity error reported")
    parity = await bench.sideband_read(PARITY)
    status = await bench.sideband_read(STATUS)
    check(parity == 1, f"parity counter {parity}")
    check(status & 2, f"status {status:#x} shows no quarantined set")
    request(bench, 6, RD_UNIQUE, elsewhere)
    await bench.drain()
    check(bench.error_answers == 2, "a request outside the quarantined set got the error flag")


@cocotb.test()
async def eviction_buffer_full(dut):
    """Slow write acks fill the eviction buffer, so fills wait for a free entry."""
    bench = await started(dut, SEED + 10, write_ack_delay=(150, 250), store_rate=1.0,
                          writeback_rate=0.0, issue_rate=0.6)
    bench.set_pool(bench.pages(40), 1)
    bench.traffic = True
    full_cycles = 0
    for _ in range(3000):
        await bench.step()
        if int(dut.u_tagdir.ev_busy.value) == 0xFF:
            full_cycles += 1
    await bench.drain(limit=40000)
    dut._log.info(f"eviction buffer full for {full_cycles} cycles, {bench.bridges.writes} writes")
    check(full_cycles > 0, "eviction buffer never filled")
    await bench.flush_cores(limit=40000)
    await bench.read_back(bench.pool[:16], limit=40000)


@cocotb.test()
async def zero_load_latency(dut):
    """A local read hit at zero load, from ejection at the bank to read data offered on the ring."""
    bench = await started(dut, SEED + 11, ready_rate=1.0, eject_rate=1.0, ack_delay=(0, 0))
    line = (bench.pages(1)[0] << 6) | 4
    local_core = (bench.bank // 2) * 2
    request(bench, local_core, RD_SHARED, line)
    await bench.drain()
    bench.model.drop(local_core, line)
    request(bench, local_core, RD_SHARED, line)
    start = len(bench.grant_times)
    eject_cycle = None
    for _ in range(100):
        await bench.step()
        if eject_cycle is None and bench.request_eject_cycle is not None:
            eject_cycle = bench.request_eject_cycle
        if len(bench.grant_times) > start:
            break
    check(eject_cycle is not None and len(bench.grant_times) > start, "zero-load hit never answered")
    latency = bench.grant_times[start] - eject_cycle
    dut._log.info(f"zero-load hit: read data offered {latency} cycles after ejection")
    # The bank's share of the 12-cycle local-hit limit is 7 cycles, one more
    # than before the data array's input registers
    check(latency <= 7, f"zero-load hit took {latency} cycles from ejection to read data, bank share 7")
    await bench.drain()


@cocotb.test()
async def ecc_counted_once(dut):
    """A double-bit error on a clean shared line counts once, though the line is then evicted."""
    bench = await started(dut, SEED + 18)
    line = (bench.pages(1)[0] << 6) | 21
    for core in (0, 3):
        request(bench, core, RD_SHARED, line)
        await bench.drain()
    before = await bench.sideband_read(ECC_UNCORRECTABLE)
    set_index, way, _, _ = find_way(bench, line)
    check(way is not None, "the shared line is not in the tags")
    flip_data_bits(bench, set_index, way, [3, 10])
    request(bench, 2, RD_SHARED, line)
    await bench.drain()
    after = await bench.sideband_read(ECC_UNCORRECTABLE)
    check(after == before + 1, f"ECC uncorrectable counter went from {before} to {after}, expected one more")
    for core in (0, 3):
        check(bench.model.state(core, line) == I, f"sharer {core} of the bad line was not invalidated")
    check(bench.error_answers == 0, f"{bench.error_answers} error answers for a clean line")
    await bench.read_back([line], core=1)


@cocotb.test()
async def two_errors_one_cycle(dut):
    """A tag parity error and an uncorrectable data error reported in one cycle both reach the port."""
    bench = await started(dut, SEED + 19, ready_rate=1.0, eject_rate=1.0, ack_delay=(0, 0))
    cores = bench.geometry.num_cores
    pages = bench.pages(2)
    met = 0
    events = 0
    for offset in range(8):
        # A dirty line with a double-bit error, and a line whose tag entry fails parity
        dirty = (pages[0] << 6) | offset
        parity = (pages[1] << 6) | (32 + offset)
        request(bench, 1, RD_UNIQUE, dirty)
        request(bench, 3 % cores, RD_SHARED, parity)
        await bench.drain()
        bench.model.store(1, dirty, bench.random_line())
        request(bench, 1, WRITEBACK, dirty)
        await bench.drain()
        set_index, way, _, _ = find_way(bench, dirty)
        check(way is not None, "the dirty line is not in the tags")
        flip_data_bits(bench, set_index, way, [3, 10])
        set_index, way, _, entry_w = find_way(bench, parity)
        check(way is not None, "the line for the parity error is not in the tags")
        ram = bench.dut.u_tagdir.u_array.g_sub[set_index & 3].u_ram
        ram.mem[set_index >> 2].value = ram.mem[set_index >> 2].value.to_unsigned() ^ (1 << (way * entry_w + 3))
        bench.error_lines |= {dirty, parity}
        start = len(bench.error_records)

        # The read of the dirty line reaches F three cycles after its C, so the
        # second request follows it by a few cycles
        request(bench, 0, RD_SHARED, dirty)
        for _ in range(offset):
            await bench.step()
        request(bench, 2, RD_SHARED, parity)
        await bench.drain()
        records = bench.error_records[start:]
        causes = 0
        for _, mask, count in records:
            causes |= mask
            events += count
            if count == 2 and mask == (1 << ERR_ECC) | (1 << ERR_TAG_PARITY):
                met += 1
        check(causes & (1 << ERR_ECC) and causes & (1 << ERR_TAG_PARITY),
              f"offset {offset}: causes {causes:#x} reported, expected the uncorrectable and the parity error")
    uncorrectable = await bench.sideband_read(ECC_UNCORRECTABLE)
    parity_count = await bench.sideband_read(PARITY)
    check(events == uncorrectable + parity_count,
          f"{events} events at the error port, counters {uncorrectable} uncorrectable and {parity_count} parity")
    check(parity_count == 8, f"parity counter {parity_count}, expected one per quarantined set")
    check(met > 0, "no offset made the two errors meet in one cycle")
    dut._log.info(f"the two errors met in one cycle at {met} of 8 offsets")


@cocotb.test()
async def lost_victims_free_their_entries(dut):
    """Victims whose inverse entry fails parity are logged as lost and free their eviction entries,
    so fills go on after more such victims than the buffer has entries."""
    bench = await started(dut, SEED + 20)
    geometry = bench.geometry
    remap_sets = max(1, min(1024, bench.bank_bytes // 512) // 8)
    rounds = min(10, remap_sets - 4)

    def inverse_set(page):
        return (page >> geometry.bank_bits) % remap_sets

    # One victim page per inverse set, and fillers from the sets left clean
    candidates = bench.pages(12 * remap_sets)
    victims = {}
    for page in candidates:
        victims.setdefault(inverse_set(page), page)
    victim_sets = sorted(victims)[:rounds]
    fillers = [page for page in candidates if inverse_set(page) not in victim_sets][:16]
    check(len(fillers) == 16, f"only {len(fillers)} filler pages outside the victims' inverse sets")

    lost = []
    for index, remap_set in enumerate(victim_sets):
        victim = (victims[remap_set] << 6) | index
        for core in (0, 2):
            request(bench, core, RD_SHARED, victim)
            await bench.drain()
        row = bench.dut.u_remap.u_inv_ram.mem[remap_set]
        row.value = int(row.value) ^ 1
        snoops_before = len(bench.snoop_log)
        errors_before = len(bench.errors_seen)
        for number, page in enumerate(fillers):
            request(bench, 4 + number % 4, RD_SHARED, (page << 6) | index)
            await bench.drain()
        check(not any(line == victim for _, _, line in bench.snoop_log[snoops_before:]),
              f"round {index}: a snoop went out for the victim without an address")
        reported = [(cause, addr) for _, cause, addr in bench.errors_seen[errors_before:]]
        check((ERR_ECC, victim) in reported,
              f"round {index}: the lost victim {victim:#x} was not logged as uncorrectable, saw {reported}")
        check(any(cause == ERR_REMAP_PARITY for cause, _ in reported),
              f"round {index}: the inverse parity error was not logged, saw {reported}")
        lost.append(victim)

    check(bench.error_answers == 0, f"{bench.error_answers} error answers to fills")
    busy = int(dut.u_tagdir.ev_busy.value)
    check(busy == 0, f"eviction entries {busy:#x} still busy after every victim was lost")

    # The inverse sets are quarantined, so a read of a lost line is answered with the error flag
    bench.error_lines |= set(lost)
    request(bench, 6 % geometry.num_cores, RD_SHARED, lost[0])
    await bench.drain()
    check(bench.error_answers == 1, "a read of a lost line was not answered with the error flag")
    parity = await bench.sideband_read(PARITY)
    check(parity >= rounds, f"parity counter {parity} after {rounds} inverse parity errors")


@cocotb.test()
async def one_line_four_cores(dut):
    """Four cores loop read unique, store and writeback on one line, asking again at once."""
    bench = await started(dut, SEED + 31, store_rate=1.0, ack_delay=(0, 0), snoop_delay=(1, 2),
                          credit_delay=(0, 0), eject_rate=1.0, ready_rate=1.0)
    line = bench.pages(1)[0] << 6 | 9
    cores = (0, 1, 2, 3)

    # Requests of the line in the order they were sent, and the answers each saw
    outstanding = {}
    passed = {}
    worst = []

    send_ctrl = bench.to_bank_ctrl

    def to_bank_ctrl(flit):
        fields = bench.flits.ctrl_fields(flit)
        if fields["lane"] == LANE_REQ and fields["addr"] == line:
            key = (fields["core"], fields["txn"])
            passed[key] = 0
            outstanding[key] = len(outstanding)
        send_ctrl(flit)

    bench.to_bank_ctrl = to_bank_ctrl

    def watch(agent):
        receive = agent.receive

        def answered(fields, line_bytes=None):
            key = (fields["core"], fields["txn"])
            if fields["addr"] == line and key in outstanding and fields["op"] == OP_RETRY:
                # Sent again later, and counted from then
                del outstanding[key]
                del passed[key]
            elif fields["addr"] == line and key in outstanding and fields["op"] != OP_CREDIT:
                ahead = outstanding.pop(key)
                count = passed.pop(key)
                worst.append(count)
                check(count <= ahead, f"core {key[0]} tag {key[1]} answered after {count} answers "
                      f"to others, with {ahead} requests of the line outstanding when it was sent")
                for other in passed:
                    passed[other] += 1
            receive(fields, line_bytes)

        agent.receive = answered

    for agent in bench.agents[:2]:
        watch(agent)

    issued = {core: 0 for core in cores}
    for _ in range(2500):
        for core in cores:
            agent = bench.agents[core // 2]
            if any(c == core for c, _ in agent.requests):
                continue
            state = bench.model.state(core, line)
            if state == M:
                agent.new_request(core, WRITEBACK, line)
            elif state == I:
                agent.new_request(core, RD_UNIQUE, line)
                issued[core] += 1
        await bench.step()
    await bench.drain()
    await bench.flush_cores()
    await bench.read_back([line])
    dut._log.info(f"read uniques per core {issued}, most answers to others during one wait "
                  f"{max(worst)}, {bench.retries} retries")
    check(min(issued.values()) > 10, f"a core was starved: read uniques per core {issued}")


@cocotb.test()
async def full_tracker_turns(dut):
    """Misses to slow memory fill the tracker, and the requests sent back for it are served in turn."""
    bench = await started(dut, SEED + 32, memory_delay=(150, 200), ready_rate=1.0, eject_rate=1.0)
    pages = bench.pages(12)
    lines = [(page << 6) | offset for page in pages for offset in range(4)]
    for index, line in enumerate(lines):
        request(bench, index % 4, RD_SHARED, line)
    queued_cycles = 0
    for _ in range(3000):
        await bench.step()
        queued_cycles += int(dut.u_ingress.queued_reg.value) != 0
    await bench.drain()
    dut._log.info(f"{bench.model.completed} misses, {queued_cycles} cycles with requests queued for the "
                  f"tracker, {bench.retries} retries")
    check(bench.model.completed == len(lines), f"{bench.model.completed} of {len(lines)} misses completed")
    check(queued_cycles > 0, "the tracker never filled, so no request waited for an entry")


@cocotb.test()
async def stale_past_tracker_queue(dut):
    """Stale requests need no tracker entry, so they leave their slots while queued requests wait for one."""
    bench = await started(dut, SEED + 34, memory_delay=(150, 200), ready_rate=1.0, eject_rate=1.0)
    pages = bench.pages(14)
    lines = [(page << 6) | offset for page in pages[:12] for offset in range(4)]
    stale_lines = [(page << 6) | offset for page in pages[12:] for offset in range(4)]
    for index, line in enumerate(lines):
        request(bench, index % 4, RD_SHARED, line)

    # Once a member waits unreleased, every request sent is stale for a while
    ingress = dut.u_ingress
    stale_sent = 0
    passed_outside = 0
    for _ in range(3000):
        await bench.step()
        queued = int(ingress.queued_reg.value)
        waiting = queued & ~int(ingress.promised_reg.value)
        if waiting and not stale_sent:
            bench.knobs.stale_rate = 1.0
            for index, line in enumerate(stale_lines):
                request(bench, 4 + index % 4, RD_SHARED, line)
            stale_sent = bench.cycle
        if stale_sent and bench.cycle - stale_sent > 200:
            bench.knobs.stale_rate = 0.0
        if waiting and int(ingress.res_valid.value) and int(ingress.res_action.value) == 0:
            if not queued >> int(ingress.res_index.value) & 1:
                passed_outside += 1
    bench.knobs.stale_rate = 0.0
    await bench.drain()
    total = len(lines) + len(stale_lines)
    dut._log.info(f"{bench.model.completed} of {total} requests, {passed_outside} left their slots past "
                  f"waiting members")
    check(stale_sent, "no request ever waited for a tracker entry")
    check(bench.model.completed == total, f"{bench.model.completed} of {total} requests completed")
    check(passed_outside > 3, f"only {passed_outside} requests outside the queue passed while it waited")
