"""cocotb tests of the line mover: two-bank and one-bank swaps, quarantine,
data errors, late lines, parked requests, cancellation and reset."""

import os
from collections import Counter

import cocotb
from cocotb.clock import Clock

from zl2_mig_xfer_bench import (CTRL, EOP_EVICT, EOP_EXCHANGE, EOP_EXTRACT, EOP_INSTALL,
                                EOP_QUARANTINE, LINES, PAGE_W, XF_ABORT, XF_LOCK, XF_RESERVE,
                                XF_SCAN, XF_STREAM, XF_UNLOCK, SwapBench, bank_ep, frame_set,
                                frame_tag, make_cpn)


SEED = int(os.environ.get("ZL2_SEED", "1"))


def line_key(line):
    return (line["addr"], line["data"])


def expect_moved(original, page, poison_dirty_errors=True):
    """Lines of a frame as they must arrive in the partner frame."""
    moved = {}
    for index, line in original.items():
        if line.get("bad") and not line["dirty"]:
            continue
        poison = line["poison"] | int(bool(line.get("bad")) and poison_dirty_errors)
        moved[index] = dict(addr=(page << 6) | index, sharers=line["sharers"],
                            owner=line["owner"], dirty=line["dirty"], poison=poison,
                            data=line["data"])
    return moved


def compare_frame(name, found, expected):
    assert sorted(found) == sorted(expected), \
        f"{name}: lines {sorted(set(found) ^ set(expected))} differ in presence" \
        f" found {sorted(found)} expected {sorted(expected)}"
    for index, line in expected.items():
        got = {k: found[index][k] for k in line}
        assert got == line, f"{name}: line {index} is {got}, expected {line}"


def all_lines(bench):
    lines = []
    for bank in bench.banks.values():
        for ways in bank.sets.values():
            lines.extend(line_key(l) for l in ways if l is not None)
        lines.extend(line_key(l) for l in bank.evicted)
    return Counter(lines)


def expected_replays(bench, parks, side, partner, leaving, arriving, own_frame, partner_frame):
    """Each parked request replays once: at the partner with the partner's
    frame when its page left, here otherwise."""
    local, remote = [], []
    for flit in parks:
        fields = CTRL.unpack(flit)
        page = fields["addr"] >> 6
        if page == leaving:
            fields["cpn"] = partner_frame
            (remote if partner != side else local).append(CTRL.pack(**fields))
        elif page == arriving:
            fields["cpn"] = own_frame
            local.append(CTRL.pack(**fields))
        else:
            local.append(flit)
    return local, remote


async def start(dut, **kwargs):
    bench = SwapBench(dut, SEED, **kwargs)
    bench.idle_inputs()
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await bench.reset()
    return bench


def pair_records(bench, placements, count):
    """Open a pending-miss record at the same index of both frames, at indexes
    where neither frame has a line, so that exchanges carry a record into a
    set whose own record they close."""
    lines = [set(bank.lines_of(frame)) | set(bank.records_of(frame))
             for bank, frame, _ in placements]
    free = [i for i in range(LINES) if all(i not in used for used in lines)]
    chosen = bench.rng.sample(free, min(count, len(free)))
    for index in chosen:
        for bank, frame, page in placements:
            bank.records[(frame_set(frame, index), frame_tag(frame))] = dict(
                kind=2, core=bench.rng.randrange(4), txn=bench.rng.randrange(16),
                addr=(page << 6) | index)
    return chosen


async def two_bank_swap(bench, late_line=False, quarantine=False, errors=False, parks=12,
                        stream_reset=None, empty_b=False, busy_stream=False, paired=0):
    rng = bench.rng
    bank_a, bank_b = bench.banks["a"], bench.banks["b"]
    frame_a = make_cpn(rng, bank_a.bank)
    frame_b = make_cpn(rng, bank_b.bank)
    page_a = rng.getrandbits(PAGE_W)
    page_b = rng.getrandbits(PAGE_W)
    bench.avoid_tags = {frame_tag(frame_a), frame_tag(frame_b)}
    bench.rsv_focus = {"a": [frame_set(frame_a, i) for i in range(LINES)],
                       "b": [frame_set(frame_b, i) for i in range(LINES)]}
    bench.fill_frame(bank_a, frame_a, page_a, 0.6, 0.1, 0.6)
    if empty_b:
        bench.fill_frame(bank_b, frame_b, page_b, 0.0, 0.0, 0.6)
    else:
        bench.fill_frame(bank_b, frame_b, page_b, 0.6, 0.1, 0.6)
    if errors:
        dirty = [l for l in bank_a.lines_of(frame_a).values() if l["dirty"]]
        clean = [l for l in bank_b.lines_of(frame_b).values() if not l["dirty"]]
        for line in dirty[:1] + clean[:1]:
            bank = bank_a if line in dirty else bank_b
            bank.sets[frame_set(frame_a if bank is bank_a else frame_b, line["addr"] & 63)][
                line["way"]]["bad"] = True
    if paired:
        pair_records(bench, [(bank_a, frame_a, page_a), (bank_b, frame_b, page_b)], paired)
    orig_a = bank_a.lines_of(frame_a)
    orig_b = bank_b.lines_of(frame_b)
    rec_a = bank_a.records_of(frame_a)
    rec_b = bank_b.records_of(frame_b)
    ep_a, ep_b = bank_ep(bank_a.bank), bank_ep(bank_b.bank)
    fields_a = dict(frame=frame_a, partner_frame=frame_b, partner_ep=ep_b, page_out=page_a,
                    page_in=page_b)
    fields_b = dict(frame=frame_b, partner_frame=frame_a, partner_ep=ep_a, page_out=page_b,
                    page_in=page_a)

    # presence scan
    done = await bench.command("ab", XF_SCAN, a=fields_a, b=fields_b)
    vector_a = sum(1 << i for i in orig_a)
    vector_b = sum(1 << i for i in orig_b)
    assert done["a"][:2] == (1, vector_a), f"scan a {done['a']}, expected {vector_a:#x}"
    assert done["b"][:2] == (1, vector_b), f"scan b {done['b']}, expected {vector_b:#x}"

    # way reservations
    done = await bench.command("ab", XF_RESERVE, a=dict(fields_a, vector=vector_b),
                               b=dict(fields_b, vector=vector_a))
    assert done["a"][0] == 1 and done["b"][0] == 1, f"reserve {done}"

    # a line of the frame filled after the scan, with no way reserved at the partner
    late_index = None
    if late_line:
        free = [i for i in range(LINES) if i not in orig_a and i not in orig_b
                and i not in rec_a and i not in rec_b]
        late_index = rng.choice(free)
        s = frame_set(frame_a, late_index)
        ways = [w for w in range(16) if bank_a.sets[s][w] is None and (s, w) not in bank_a.reserved]
        if not ways:
            ways = [w for w in range(16) if (s, w) not in bank_a.reserved
                    and bank_a.sets[s][w]["tag"] not in bench.avoid_tags]
            bank_a.evicted.append(dict(bank_a.sets[s][ways[0]], why="victim"))
        bank_a.sets[s][ways[0]] = bench.new_line(page_a, late_index, frame_tag(frame_a))
        orig_a = bank_a.lines_of(frame_a)
        # and a miss opened at b after its scan, which the lock count must include
        record_index = rng.choice([i for i in free if i != late_index])
        bank_b.records[(frame_set(frame_b, record_index), frame_tag(frame_b))] = dict(
            kind=1, core=1, txn=5, addr=(page_b << 6) | record_index)
        rec_b = bank_b.records_of(frame_b)
    before = all_lines(bench)

    quarantine_index = None
    if quarantine:
        # a record in the bad set must still move, so prefer an index that has one
        both = [i for i in orig_a if i in orig_b]
        if not rec_a:
            index = rng.choice([i for i in range(LINES) if i not in orig_a])
            bank_a.records[(frame_set(frame_a, index), frame_tag(frame_a))] = dict(
                kind=1, core=2, txn=9, addr=(page_a << 6) | index)
            rec_a = bank_a.records_of(frame_a)
        quarantine_index = rng.choice(sorted(rec_a) or both or list(orig_a) or [5])
        bank_a.quarantined.add(frame_set(frame_a, quarantine_index))

    # lock, drain and count records
    done = await bench.command("ab", XF_LOCK, a=fields_a, b=fields_b)
    assert done["a"][2] == len(rec_a) and done["b"][2] == len(rec_b), \
        f"record counts {done}, expected {len(rec_a)} {len(rec_b)}"
    other = rng.getrandbits(PAGE_W)
    bench.park_requests("a", [page_a, page_b, other], frame_a, parks)
    bench.park_requests("b", [page_a, page_b, other], frame_b, parks // 2)
    await bench.settle(60)
    assert len(bench.parks["a"]) == min(parks, 16) and len(bench.parks["b"]) == parks // 2

    if stream_reset is not None:
        bench.commands["a"] = dict(op=XF_STREAM, count=len(rec_b), vector=0, **fields_a)
        bench.commands["b"] = dict(op=XF_STREAM, count=len(rec_a), vector=0, **fields_b)
        await bench.settle(stream_reset)
        return None

    # stream and unlock. With busy_stream the lock report stays busy through
    # the stream, as it does while the swap's own evictions wait for their
    # write acks, and the stream must end all the same.
    if busy_stream:
        bank_a.hold_busy = bank_b.hold_busy = True
    extracts_b = bank_b.kinds[EOP_EXTRACT]
    served = {side: Counter(bench.banks[side].served) for side in "ab"}
    await bench.command("ab", XF_STREAM, a=dict(fields_a, count=len(rec_b), empty=2 if empty_b else 0),
                        b=dict(fields_b, count=len(rec_a), empty=1 if empty_b else 0))
    if empty_b:
        assert bank_b.kinds[EOP_EXTRACT] == extracts_b, "the empty frame was extracted"
    else:
        # each bank extracts every second index and exchanges the partner's
        # lines for the rest, except where a line cannot be exchanged
        for side in "ab":
            ops = bench.banks[side].served - served[side]
            fixes = ops[EOP_EXTRACT] - LINES // 2
            assert fixes >= 0 and ops[EOP_EXCHANGE] == LINES // 2 - fixes, f"{side}: {ops}"
            if not (late_line or quarantine):
                assert fixes == 0, f"{side}: {ops}"
    assert bank_a.busy_retries + bank_b.busy_retries, "no extraction met a line still in flight"
    bank_a.hold_busy = bank_b.hold_busy = False
    await bench.command("ab", XF_UNLOCK, a=fields_a, b=fields_b)
    await bench.settle(200)

    # placement
    moved_to_a = expect_moved(orig_b, page_b)
    moved_to_b = expect_moved(orig_a, page_a)
    stays_a = {}
    if quarantine_index is not None:
        moved_to_a.pop(quarantine_index, None)
        moved_to_b.pop(quarantine_index, None)
        if quarantine_index in orig_a:
            stays_a[quarantine_index] = {k: orig_a[quarantine_index][k]
                                         for k in ("addr", "data", "dirty", "poison")}
    if late_index is not None:
        moved_to_b.pop(late_index)
        cocotb.log.info(f"late line {late_index}, b evicted "
                        f"{[(l['addr'] & 63, l['why']) for l in bank_b.evicted]}")
    found_a = bank_a.lines_of(frame_a)
    expected_a = dict(moved_to_a)
    for index, line in stays_a.items():
        expected_a[index] = line
    compare_frame("frame a", found_a, expected_a)
    compare_frame("frame b", bank_b.lines_of(frame_b), moved_to_b)

    # records moved with their frames
    got_rec_a = bank_a.records_of(frame_a)
    got_rec_b = bank_b.records_of(frame_b)
    want_rec_a = {i: dict(r, addr=(page_b << 6) | i) for i, r in rec_b.items()}
    want_rec_b = {i: dict(r, addr=(page_a << 6) | i) for i, r in rec_a.items()}
    assert got_rec_a == want_rec_a, f"records at a {got_rec_a}, expected {want_rec_a}"
    assert got_rec_b == want_rec_b, f"records at b {got_rec_b}, expected {want_rec_b}"
    assert bank_a.tracker_reserved == 0 and bank_b.tracker_reserved == 0, "tracker entries left"

    # nothing lost or duplicated, and evictions only where there was no place
    after = all_lines(bench)
    assert after == before, f"lines lost {before - after} or duplicated {after - before}"
    for bank in (bank_a, bank_b):
        for line in bank.evicted:
            if line["why"] == "victim":
                assert line["tag"] not in bench.avoid_tags
    no_place_b = sorted(l["addr"] & 63 for l in bank_b.evicted if l["why"] == "no place")
    no_place_a = sorted(l["addr"] & 63 for l in bank_a.evicted if l["why"] == "no place")
    assert no_place_b == ([late_index] if late_index is not None else []), no_place_b
    want_a = [quarantine_index] if quarantine_index is not None and quarantine_index in orig_b \
        and not (orig_b[quarantine_index].get("bad") and not orig_b[quarantine_index]["dirty"]) \
        else []
    assert no_place_a == want_a, f"evicted at a {no_place_a}, expected {want_a}"
    if quarantine_index is not None:
        assert frame_set(frame_b, quarantine_index) in bank_b.quarantined, "partner set not quarantined"

    # every parked request replayed exactly once, at the bank where its page is
    local_a, remote_a = expected_replays(bench, bench.parks["a"], "a", "b", page_a, page_b,
                                         frame_a, frame_b)
    local_b, remote_b = expected_replays(bench, bench.parks["b"], "b", "a", page_b, page_a,
                                         frame_b, frame_a)
    assert Counter(bank_a.replays) == Counter(local_a + remote_b), "replays at a"
    assert Counter(bank_b.replays) == Counter(local_b + remote_a), "replays at b"

    for side in "ab":
        assert int(getattr(bench.dut, f"{side}_lock_valid").value) == 0
        assert int(getattr(bench.dut, f"{side}_xf_cmd_ready").value) == 1
    assert sum(bench.probe_checks[side][1] for side in "ab") > 0, \
        f"no way reserved before the lock was looked up: {bench.probe_checks}"
    return bench


@cocotb.test()
async def swap_into_empty_frame(dut):
    """The partner frame holds no page, so its mover extracts nothing and only installs."""
    bench = await start(dut)
    for _ in range(2):
        for side in ("a", "b"):
            bench.parks[side] = []
            bench.park_queue[side] = []
            bench.banks[side].clear()
        await two_bank_swap(bench, empty_b=True)


@cocotb.test()
async def swap_two_banks(dut):
    bench = await start(dut)
    for _ in range(3):
        await two_bank_swap(bench)
        await bench.reset()


@cocotb.test()
async def swaps_back_to_back(dut):
    """Swaps one after another without a reset of the movers, so each starts with the window where the last
    left it. Only the bank models start empty again."""
    bench = await start(dut)
    for _ in range(3):
        for side in ("a", "b"):
            bench.parks[side] = []
            bench.park_queue[side] = []
            bench.banks[side].clear()
        await two_bank_swap(bench)


@cocotb.test()
async def swap_under_backpressure(dut):
    bench = await start(dut, retry_rate=0.3, link_rate=0.4, eop_ready_rate=0.5)
    await two_bank_swap(bench, parks=20)


@cocotb.test()
async def swap_late_line_and_errors(dut):
    bench = await start(dut)
    await two_bank_swap(bench, late_line=True, errors=True)


@cocotb.test()
async def swap_records_at_both_ends(dut):
    """Both frames hold a pending-miss record at the same indexes, so the
    exchanges carry a record into a set whose own record they close, and the
    carried record takes the closed record's tracker entry."""
    bench = await start(dut)
    await two_bank_swap(bench, paired=3)
    for side in ("a", "b"):
        bench.parks[side] = []
        bench.park_queue[side] = []
        bench.banks[side].clear()
    await one_bank_swap(bench, paired=3)


@cocotb.test()
async def reserve_waits_for_record_store(dut):
    """A bank whose record store still holds an earlier swap's records ends
    XF_RESERVE only once the store is empty, so it never locks before, and
    the swap then runs to the end."""
    bench = await start(dut)
    bank_b = bench.banks["b"]
    bank_b.store_hold = 400
    await two_bank_swap(bench)
    assert bank_b.locked_while_held == 0, f"b locked for {bank_b.locked_while_held} cycles before its store was empty"
    assert bank_b.store_waits > 0, "b's XF_RESERVE never waited for its store"


@cocotb.test()
async def swap_ends_before_eviction_acks(dut):
    """A line without a place is evicted under the lock, and the lock report
    stays busy with it. XF_STREAM ends without waiting for that."""
    bench = await start(dut)
    await two_bank_swap(bench, late_line=True, busy_stream=True)


@cocotb.test()
async def swap_parity_quarantine(dut):
    bench = await start(dut)
    await two_bank_swap(bench, quarantine=True)


async def one_bank_swap(bench, quarantine=False, late_line=False, paired=0):
    """Swap two frames of bank a with its own mover. With quarantine a set of
    the partner frame fails its parity check, and with late_line the partner
    frame gets a line after the scan where neither frame had one."""
    rng = bench.rng
    bank = bench.banks["a"]
    frame_out = make_cpn(rng, bank.bank)
    frame_in = make_cpn(rng, bank.bank)
    page_out = rng.getrandbits(PAGE_W)
    page_in = rng.getrandbits(PAGE_W)
    bench.avoid_tags = {frame_tag(frame_out), frame_tag(frame_in)}
    bench.rsv_focus["a"] = [frame_set(c, i) for c in (frame_out, frame_in) for i in range(LINES)]
    bench.fill_frame(bank, frame_out, page_out, 0.6, 0.1, 0.5)
    bench.fill_frame(bank, frame_in, page_in, 0.6, 0.1, 0.3)
    orig_out = bank.lines_of(frame_out)
    orig_in = bank.lines_of(frame_in)
    rec_out = bank.records_of(frame_out)
    rec_in = bank.records_of(frame_in)
    if paired:
        pair_records(bench, [(bank, frame_out, page_out), (bank, frame_in, page_in)], paired)
        rec_out = bank.records_of(frame_out)
        rec_in = bank.records_of(frame_in)
    fields = dict(a=dict(frame=frame_out, partner_frame=frame_in, partner_ep=bank_ep(bank.bank),
                         page_out=page_out, page_in=page_in))
    done = await bench.command("a", XF_SCAN, **fields)
    assert done["a"][:2] == (1, sum(1 << i for i in orig_out)), done
    done = await bench.command("a", XF_RESERVE, **fields)
    assert done["a"][0] == 1, done

    # a partner line that arrives after the scan finds no way in the own frame
    late_index = None
    if late_line:
        free = [i for i in range(LINES) if i not in orig_out and i not in orig_in
                and i not in rec_out and i not in rec_in]
        late_index = rng.choice(free)
        s = frame_set(frame_in, late_index)
        ways = [w for w in range(16) if bank.sets[s][w] is None and (s, w) not in bank.reserved]
        if not ways:
            ways = [w for w in range(16) if (s, w) not in bank.reserved
                    and bank.sets[s][w]["tag"] not in bench.avoid_tags]
            bank.evicted.append(dict(bank.sets[s][ways[0]], why="victim"))
        bank.sets[s][ways[0]] = bench.new_line(page_in, late_index, frame_tag(frame_in))
        orig_in = bank.lines_of(frame_in)
    quarantine_index = None
    if quarantine:
        both = [i for i in orig_in if i in orig_out and i not in rec_in and i not in rec_out
                and i != late_index]
        quarantine_index = rng.choice(both)
        bank.quarantined.add(frame_set(frame_in, quarantine_index))
    before = all_lines(bench)

    done = await bench.command("a", XF_LOCK, **fields)
    assert done["a"][2] == len(rec_out) + len(rec_in), done
    bench.park_requests("a", [page_out, page_in, rng.getrandbits(PAGE_W)], frame_out, 10)
    await bench.settle(40)
    fields["a"]["count"] = done["a"][2]
    served = Counter(bank.served)
    await bench.command("a", XF_STREAM, **fields)
    stream_ops = bank.served - served
    await bench.command("a", XF_UNLOCK, **fields)
    await bench.settle(100)

    cocotb.log.info(f"one-bank swap: quarantine {quarantine_index}, late line {late_index},"
                    f" operations {dict(stream_ops)}")
    moved_to_out = expect_moved(orig_in, page_in)
    moved_to_in = expect_moved(orig_out, page_out)
    # at small banks both frames use the same sets, and then the own line
    # stays in the quarantined set too
    keep = ("addr", "data", "dirty", "poison")
    shared = quarantine_index is not None \
        and frame_set(frame_out, quarantine_index) == frame_set(frame_in, quarantine_index)
    stays_in, stays_out = {}, {}
    if quarantine_index is not None:
        moved_to_out.pop(quarantine_index)
        moved_to_in.pop(quarantine_index)
        stays_in[quarantine_index] = {k: orig_in[quarantine_index][k] for k in keep}
        if shared:
            stays_out[quarantine_index] = {k: orig_out[quarantine_index][k] for k in keep}
    if late_index is not None:
        moved_to_out.pop(late_index)
    compare_frame("frame out", bank.lines_of(frame_out), {**moved_to_out, **stays_out})
    compare_frame("frame in", bank.lines_of(frame_in), {**moved_to_in, **stays_in})
    assert bank.records_of(frame_out) == {i: dict(r, addr=(page_in << 6) | i)
                                          for i, r in rec_in.items()}
    assert bank.records_of(frame_in) == {i: dict(r, addr=(page_out << 6) | i)
                                         for i, r in rec_out.items()}
    assert bank.tracker_reserved == 0
    assert all_lines(bench) == before
    no_place = sorted(l["addr"] for l in bank.evicted if l["why"] == "no place")
    want = []
    if late_index is not None:
        want.append((page_in << 6) | late_index)
    if quarantine_index is not None and not shared:
        want.append((page_out << 6) | quarantine_index)
    assert no_place == sorted(want), f"evicted {no_place}, expected {sorted(want)}"
    if quarantine_index is not None:
        assert frame_set(frame_out, quarantine_index) in bank.quarantined, "own set not quarantined"
    local, remote = expected_replays(bench, bench.parks["a"], "a", "a", page_out, page_in,
                                     frame_out, frame_in)
    assert Counter(bank.replays) == Counter(local + remote)
    assert int(bench.dut.b_link_valid.value) == 0
    return stream_ops, set(orig_out) | set(rec_out), shared


@cocotb.test()
async def swap_one_bank(dut):
    """Three engine operations per line index: the partner frame's line is
    extracted, exchanged for the own line, and the own line is installed."""
    bench = await start(dut)
    for _ in range(2):
        stream_ops, moving_out, _ = await one_bank_swap(bench)
        assert stream_ops[EOP_EXTRACT] == LINES and stream_ops[EOP_EXCHANGE] == LINES, stream_ops
        assert stream_ops[EOP_INSTALL] == len(moving_out), (stream_ops, len(moving_out))
        assert stream_ops[EOP_EVICT] == 0 and stream_ops[EOP_QUARANTINE] == 0, stream_ops
        line_ops = stream_ops[EOP_EXTRACT] + stream_ops[EOP_EXCHANGE] + stream_ops[EOP_INSTALL]
        assert line_ops <= 3 * LINES, stream_ops
        await bench.reset()


@cocotb.test()
async def swap_one_bank_under_backpressure(dut):
    """Retries, a slow engine port and a reset in the middle of a one-bank
    stream, then a whole swap."""
    bench = await start(dut, retry_rate=0.3, eop_ready_rate=0.5)
    rng = bench.rng
    bank = bench.banks["a"]
    frame_out = make_cpn(rng, bank.bank)
    frame_in = make_cpn(rng, bank.bank)
    bench.fill_frame(bank, frame_out, 1, 0.6, 0.1, 0.5)
    bench.fill_frame(bank, frame_in, 2, 0.6, 0.1, 0.3)
    fields = dict(a=dict(frame=frame_out, partner_frame=frame_in, partner_ep=bank_ep(bank.bank),
                         page_out=1, page_in=2))
    await bench.command("a", XF_SCAN, **fields)
    await bench.command("a", XF_RESERVE, **fields)
    await bench.command("a", XF_LOCK, **fields)
    bench.commands["a"] = dict(op=XF_STREAM, count=0, vector=0, empty=0, **fields["a"])
    await bench.settle(rng.randrange(20, 120))
    await bench.reset(rng.randrange(1, 4))
    for side in "ab":
        bench.banks[side].clear()
    stream_ops, _, _ = await one_bank_swap(bench)
    assert stream_ops[EOP_EXCHANGE] == LINES, stream_ops


def port_monitor(bench, side="a"):
    """Count cycles in which the mover issues on both ports, takes an answer on both channels,
    frees two window slots and puts two retries into its queues."""
    unit = getattr(bench.dut, f"u_{side}")
    counts = Counter()

    def sample():
        counts["both_issues"] += int(unit.eop_valid.value) & int(unit.eop_ready.value) \
            & int(unit.eop2_valid.value) & int(unit.eop2_ready.value)
        counts["both_answers"] += int(unit.eop_rsp_valid.value) & int(unit.eop2_rsp_valid.value)
        counts["two_freed"] += int(unit.u_window.free2_now.value)
        counts["two_retries"] += int(unit.retry_push.value) & int(unit.retry2_push.value)
        counts["second_port"] += int(unit.eop2_valid.value)

    bench.samplers.append(sample)
    return counts


@cocotb.test()
async def swap_one_bank_two_ports(dut):
    """A one-bank swap with both engine ports: the install at the window head goes on the
    second port beside the first port's operation, answers come back on both channels in
    one cycle, and the window frees two slots and the retry queues take two entries a cycle."""
    bench = await start(dut, retry_rate=0.3, eop_ready_rate=0.9, eop2_ready_rate=0.9)
    counts = port_monitor(bench)
    for _ in range(2):
        stream_ops, moving_out, _ = await one_bank_swap(bench)
        assert stream_ops[EOP_EXCHANGE] == LINES, stream_ops
        assert stream_ops[EOP_INSTALL] >= len(moving_out), (stream_ops, len(moving_out))
        await bench.reset()
    cocotb.log.info(f"two ports: {dict(counts)}")
    for name in ("both_issues", "both_answers", "two_freed", "two_retries"):
        assert counts[name] > 0, f"no cycle with {name.replace('_', ' ')}: {dict(counts)}"


@cocotb.test()
async def swap_one_bank_second_port_never_ready(dut):
    """The first port is always ready and the second never, as with an engine queue kept
    one entry short of full: every install at the window head goes on the first port."""
    bench = await start(dut, eop_ready_rate=1.0, eop2_ready_rate=0.0)
    counts = port_monitor(bench)
    stream_ops, moving_out, _ = await one_bank_swap(bench)
    assert stream_ops[EOP_INSTALL] == len(moving_out), (stream_ops, len(moving_out))
    assert counts["second_port"] == 0, f"the mover offered on the second port: {dict(counts)}"


@cocotb.test()
async def swap_one_bank_quarantine_and_late_line(dut):
    """A quarantined partner set and a late partner line take the own line out
    with an extraction of its own instead of an exchange."""
    bench = await start(dut)
    stream_ops, _, shared = await one_bank_swap(bench, quarantine=True, late_line=True)
    assert stream_ops[EOP_EXCHANGE] == LINES - 2, stream_ops
    assert stream_ops[EOP_EXTRACT] == LINES + 2, stream_ops
    if shared:
        assert stream_ops[EOP_QUARANTINE] == 2 and stream_ops[EOP_EVICT] == 1, stream_ops
    else:
        assert stream_ops[EOP_QUARANTINE] == 1 and stream_ops[EOP_EVICT] == 2, stream_ops


@cocotb.test()
async def scan_quarantine_and_abort(dut):
    bench = await start(dut)
    rng = bench.rng
    bank_a = bench.banks["a"]
    frame_a = make_cpn(rng, bank_a.bank)
    frame_b = make_cpn(rng, bench.banks["b"].bank)
    page_a = rng.getrandbits(PAGE_W)
    bench.avoid_tags = {frame_tag(frame_a)}
    bench.fill_frame(bank_a, frame_a, page_a, 0.5, 0.0, 0.9)
    bank_a.quarantined.add(frame_set(frame_a, 17))
    fields = dict(a=dict(frame=frame_a, partner_frame=frame_b,
                         partner_ep=bank_ep(bench.banks["b"].bank), page_out=page_a, page_in=1))
    done = await bench.command("a", XF_SCAN, **fields)
    assert done["a"][0] == 0, "a quarantined set must fail the scan"
    bank_a.quarantined.clear()
    done = await bench.command("a", XF_SCAN, **fields)
    assert done["a"][0] == 1
    fields["a"]["vector"] = (1 << 64) - 1
    done = await bench.command("a", XF_RESERVE, **fields)
    assert done["a"][0] == 1
    assert bank_a.reserved, "no way reserved"
    bench.rsv_focus["a"] = [frame_set(frame_a, i) for i in range(LINES)]
    await bench.settle(20)
    await bench.command("a", XF_ABORT, **fields)
    assert not bank_a.reserved
    await bench.settle(40)
    assert int(dut.a_lock_valid.value) == 0
    assert bench.rsv_checks["a"] > 20, "reserved ways never compared"



@cocotb.test()
async def reset_mid_stream(dut):
    bench = await start(dut)
    for cycles in (5, 40):
        await two_bank_swap(bench, stream_reset=cycles)
        await bench.reset(bench.rng.randrange(1, 4))
        # a command in the first cycle after reset
        await two_bank_swap(bench)
        await bench.reset()
