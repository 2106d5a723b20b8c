"""zl2_plru16 against a Python binary-tree model, with masked victims."""

import random

import cocotb

from common_bench import bench, build_and_run, checker, rtl, sample, settle, start_clock

WAYS = 16


class TreeNode:
    """Node over the ways lo..hi-1. Its bit set means the victim lies in the upper half."""

    def __init__(self, lo, hi, index):
        self.lo = lo
        self.hi = hi
        self.index = index
        self.left = None
        self.right = None
        if hi - lo > 1:
            self.left = TreeNode(lo, (lo + hi) // 2, 2 * index + 1)
            self.right = TreeNode((lo + hi) // 2, hi, 2 * index + 2)

    def has_allowed(self, allowed):
        return any((allowed >> way) & 1 for way in range(self.lo, self.hi))

    def victim(self, state, allowed):
        if self.left is None:
            return self.lo
        upper = (state >> self.index) & 1
        preferred, other = (self.right, self.left) if upper else (self.left, self.right)
        child = preferred if preferred.has_allowed(allowed) else other
        return child.victim(state, allowed)

    def touch(self, state, way):
        if self.left is None:
            return state
        in_upper = way >= self.right.lo
        bit = 0 if in_upper else 1
        state = (state & ~(1 << self.index)) | (bit << self.index)
        return (self.right if in_upper else self.left).touch(state, way)


ROOT_NODE = TreeNode(0, WAYS, 0)


def random_allowed(rng):
    kind = rng.randrange(5)
    if kind == 0:
        return (1 << WAYS) - 1
    if kind == 1:
        return 1 << rng.randrange(WAYS)
    if kind == 2:
        return 0 if rng.random() < 0.2 else rng.getrandbits(WAYS)
    if kind == 3:
        mask = 0
        for _ in range(rng.randint(1, 3)):
            mask |= 1 << rng.randrange(WAYS)
        return mask
    return ((1 << WAYS) - 1) & ~(1 << rng.randrange(WAYS))


async def drive_and_check(dut, state, touch_valid, touch_way, allowed):
    await settle(dut)
    dut.state.value = state
    dut.touch_valid.value = touch_valid
    dut.touch_way.value = touch_way
    dut.allowed.value = allowed
    await sample()
    expect_next = ROOT_NODE.touch(state, touch_way) if touch_valid else state
    where = f"state {state:#06x} touch {touch_valid}/{touch_way} allowed {allowed:#06x}"
    assert int(dut.state_next.value) == expect_next, f"state_next, {where}"
    assert int(dut.victim_valid.value) == int(allowed != 0), f"victim_valid, {where}"
    if allowed:
        victim = int(dut.victim_way.value)
        assert (allowed >> victim) & 1, f"victim {victim} not allowed, {where}"
        assert victim == ROOT_NODE.victim(state, allowed), f"victim {victim}, {where}"
    return expect_next


@cocotb.test()
async def plru_random_states(dut):
    rng = random.Random(31)
    start_clock(dut, 12000)
    for _ in range(10000):
        await drive_and_check(dut, rng.getrandbits(15), rng.getrandbits(1), rng.randrange(WAYS),
                              random_allowed(rng))


@cocotb.test()
async def plru_sequences(dut):
    """Feeds state_next back as the next state, as the tag array does."""
    rng = random.Random(37)
    start_clock(dut, 12000)
    state = rng.getrandbits(15)
    all_ways = (1 << WAYS) - 1

    # Touching every way in order leaves way 0 as the victim
    for way in range(WAYS):
        state = await drive_and_check(dut, state, 1, way, all_ways)
    await drive_and_check(dut, state, 0, 0, all_ways)
    assert int(dut.victim_way.value) == 0

    # The way just touched is never the next victim
    for _ in range(5000):
        way = rng.randrange(WAYS)
        state = await drive_and_check(dut, state, 1, way, random_allowed(rng))
        await drive_and_check(dut, state, 0, way, all_ways)
        assert int(dut.victim_way.value) != way


def test_common_plru16():
    build_and_run(
        "common_plru16",
        "zl2_plru16_tb",
        rtl("zl2_plru16.v") + checker("zl2_plru16_checker.sv") + bench("zl2_plru16_tb.v"),
        "test_common_plru16",
    )
