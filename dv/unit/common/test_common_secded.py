"""SECDED encoder and decoder against a Python Hsiao (72,64) code."""

import itertools
import random

import cocotb

from common_bench import bench, build_and_run, rtl, sample, settle, start_clock

DATA_BITS = 64
CHECK_BITS = 8


def hsiao_columns():
    """Check-bit sets of the data columns: weight-3 sets in order, then weight-5 rotations."""
    columns = [set(c) for c in itertools.combinations(range(CHECK_BITS), 3)]
    columns += [{(start + k) % CHECK_BITS for k in range(5)} for start in range(CHECK_BITS)]
    return columns


COLUMNS = hsiao_columns()
SYNDROME_OF_BIT = {}
for data_bit, column in enumerate(COLUMNS):
    SYNDROME_OF_BIT[sum(1 << r for r in column)] = data_bit


def encode(data):
    check = 0
    for row in range(CHECK_BITS):
        parity = 0
        for data_bit, column in enumerate(COLUMNS):
            if row in column:
                parity ^= (data >> data_bit) & 1
        check |= parity << row
    return (check << DATA_BITS) | data


def decode(code):
    """Returns (data, corrected, uncorrectable)."""
    data = code & ((1 << DATA_BITS) - 1)
    syndrome = (encode(data) >> DATA_BITS) ^ (code >> DATA_BITS)
    if syndrome == 0:
        return data, 0, 0
    if syndrome in SYNDROME_OF_BIT:
        return data ^ (1 << SYNDROME_OF_BIT[syndrome]), 1, 0
    if bin(syndrome).count("1") == 1:
        return data, 1, 0
    return data, 0, 1


class Checker:
    def __init__(self, dut):
        self.dut = dut
        self.checks = 0

    async def check(self, data, flips):
        """Encode data, apply the flip mask to the model's code word and decode it."""
        code = encode(data)
        await settle(self.dut)
        self.dut.enc_data.value = data
        self.dut.dec_code.value = code ^ flips
        await sample()
        assert int(self.dut.enc_code.value) == code, f"encode {data:#x}"
        expect_data, expect_corrected, expect_bad = decode(code ^ flips)
        flip_count = bin(flips).count("1")
        if flip_count <= 1:
            assert expect_data == data and expect_corrected == flip_count and not expect_bad
        elif flip_count == 2:
            assert expect_bad and not expect_corrected
        got_data = int(self.dut.dec_data.value)
        got_corrected = int(self.dut.dec_corrected.value)
        got_bad = int(self.dut.dec_uncorrectable.value)
        where = f"data {data:#x} flips {flips:#x}"
        assert got_corrected == expect_corrected, f"corrected, {where}"
        assert got_bad == expect_bad, f"uncorrectable, {where}"
        if not expect_bad:
            assert got_data == expect_data, f"data, {where}"
        self.checks += 1


def special_words():
    words = [0, (1 << DATA_BITS) - 1, 0x5555555555555555, 0xAAAAAAAAAAAAAAAA]
    words += [1 << bit for bit in range(DATA_BITS)]
    return words


@cocotb.test()
async def secded_single_and_double(dut):
    rng = random.Random(23)
    start_clock(dut, 30000)
    checker = Checker(dut)

    # Clean words
    for data in special_words() + [rng.getrandbits(DATA_BITS) for _ in range(1000)]:
        await checker.check(data, 0)

    # Every single flip on some words
    for data in special_words()[:4] + [rng.getrandbits(DATA_BITS) for _ in range(8)]:
        for bit in range(DATA_BITS + CHECK_BITS):
            await checker.check(data, 1 << bit)

    # Every double flip on two words
    for data in [rng.getrandbits(DATA_BITS) for _ in range(2)]:
        for first, second in itertools.combinations(range(DATA_BITS + CHECK_BITS), 2):
            await checker.check(data, (1 << first) | (1 << second))

    # Random single and double flips
    for _ in range(3000):
        data = rng.getrandbits(DATA_BITS)
        bits = rng.sample(range(DATA_BITS + CHECK_BITS), rng.choice([1, 2]))
        await checker.check(data, sum(1 << b for b in bits))

    dut._log.info("%d words checked", checker.checks)


def test_common_secded():
    build_and_run(
        "common_secded",
        "zl2_secded_tb",
        rtl("zl2_secded_enc.v", "zl2_secded_dec.v") + bench("zl2_secded_tb.v"),
        "test_common_secded",
    )
