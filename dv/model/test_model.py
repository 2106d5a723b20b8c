"""Checks of the reference model on hand-written event sequences."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import (RD_SHARED, RD_UNIQUE, SNOOP_DOWNGRADE, SNOOP_INVALIDATE, STATE_E, STATE_M, STATE_S,  # noqa: E402
                   PHANTOM_BIT, UPGRADE, WRITEBACK, Geometry, MapAnswer, ModelError, PageMap, ReferenceModel,
                   RegisterModel)
from model import registers as regs  # noqa: E402

LINE = 0x5A3C0001240 >> 6


class Memory:
    def __init__(self):
        self.data = {}

    def read(self, address, length):
        return self.data.get(address, bytes(length))


def make_model(banks=4):
    memory = Memory()
    model = ReferenceModel(Geometry(banks, 65536), memory.read)
    return model, memory


def line_value(byte):
    return bytes([byte]) * 64


def request(model, core, tag, op, line=LINE):
    model.issue(core, tag, op, line)
    model.accepted(core, tag)


def read(model, core, tag, op, state, data, line=LINE):
    request(model, core, tag, op, line)
    model.grant_begin(core, tag, state, 0)
    model.grant_end(core, tag, data, 0)


# Geometry and maps

def test_geometry_full_build():
    geometry = Geometry()
    assert geometry.sets == 2048 and geometry.page_sets == 32
    assert geometry.remap_entries == 1024
    assert geometry.home_bank(0xF000) == 15
    assert geometry.bridge_of(0x1000) == 1
    assert [geometry.cluster_stop(c) for c in range(8)] == [1, 2, 3, 4, 6, 7, 8, 9]
    assert geometry.hops(geometry.core_stop(0), geometry.bank_stop(geometry.farthest_bank(0))) == 5
    assert geometry.config_register() == 4 | 21 << 8 | 1 << 16 | 128 << 20


def test_geometry_small_build():
    geometry = Geometry(4, 65536, 256)
    assert geometry.remap_entries == 128 and geometry.page_sets == 1
    assert geometry.config_register() == 2 | 16 << 8 | 16 << 20


def test_page_map_identity_and_swap():
    pages = PageMap(Geometry(4, 262144))
    assert pages.live_bank(0x3000) == 3
    pages.swap(0x10, 0x23)
    assert pages.frame_of(0x10) == 0x23 and pages.occupant_of(0x10) == 0x23
    assert pages.live_bank(0x10 << 12) == 3
    pages.swap(0x10, 0x23)
    assert not pages.forward and not pages.inverse


def test_page_map_pin_into_phantom_frame():
    pages = PageMap(Geometry(4, 65536))
    page = 0x5A3C0010
    frame = PHANTOM_BIT | 0x1236
    pages.pin_done(page, 2, MapAnswer(frame, True, True))
    assert pages.frame_of(page) == frame and pages.live_bank(page << 12) == 2
    assert pages.occupant_of(page) is None and pages.occupant_of(frame) == page
    assert pages.is_stale(page, page) and pages.empty_frames() == [page]
    assert pages.sync({page: MapAnswer(frame, True, True)}) == []
    pages.unpinned(page, MapAnswer(frame, True, False))
    assert not pages.pins


def test_page_map_displaced_page_is_asked_for():
    pages = PageMap(Geometry(4, 65536))
    page, other = 0x5A3C0010, 0x5A3C0022
    pages.pin_done(page, 2, MapAnswer(other, True, True))
    assert pages.frame_of(other) == page
    assert pages.sync({page: MapAnswer(other, True, True)}) == [other]
    assert pages.sync({page: MapAnswer(other, True, True), other: MapAnswer(page, True, False)}) == []


def test_page_map_rejections():
    def fresh():
        pages = PageMap(Geometry(4, 65536), fail=lambda message: (_ for _ in ()).throw(ModelError(message)))
        pages.pin_done(0x5A3C0010, 2, MapAnswer(PHANTOM_BIT | 0x1236, True, True))
        return pages

    cases = [
        lambda p: p.pin_done(0x5A3C0021, 2, MapAnswer(0x5A3C0021 + 4, True, False)),
        lambda p: p.pin_done(0x5A3C0021, 3, MapAnswer(0x5A3C0022, True, True)),
        lambda p: p.pin_done(0x5A3C0021, 2, MapAnswer(PHANTOM_BIT | 0x1236, True, True)),
        lambda p: p.sync({0x5A3C0010: MapAnswer(PHANTOM_BIT | 0x2236, True, True)}),
        lambda p: p.sync({0x5A3C0010: MapAnswer(PHANTOM_BIT | 0x1236, True, False)}),
        lambda p: p.sync({0x5A3C0031: MapAnswer(0x5A3C0031, False, True)}),
        lambda p: p.sync({0x5A3C0031: MapAnswer(0x5A3C0031, True, False)}),
        lambda p: p.sync({0x5A3C0031: MapAnswer(0x5A3C0032, True, False)}),
        lambda p: p.sync({0x5A3C0031: MapAnswer(0x5A3C0032, False, False)}),
        lambda p: p.sync({0x5A3C0031: MapAnswer(0x5A3C0031, False, False),
                          0x5A3C0032: MapAnswer(0x5A3C0031, True, False)}),
        lambda p: p.pin_failed(0x5A3C0031, MapAnswer(0x5A3C0032, True, False)),
        lambda p: p.unpinned(0x5A3C0010, MapAnswer(PHANTOM_BIT | 0x1236, True, True)),
    ]
    for case in cases:
        with pytest.raises(ModelError):
            case(fresh())


# Legal sequences

def test_miss_then_shared_readers():
    model, memory = make_model()
    memory.data[LINE << 6] = line_value(7)
    read(model, 0, 1, RD_SHARED, STATE_E, line_value(7))
    assert model.snoop(0, SNOOP_DOWNGRADE, LINE) == "E"
    read(model, 1, 2, RD_SHARED, STATE_S, line_value(7))
    assert model.state(0, LINE) == "S" and model.state(1, LINE) == "S"


def test_store_then_snoop_data_reaches_reader():
    model, _ = make_model()
    read(model, 0, 1, RD_UNIQUE, STATE_M, bytes(64))
    model.store(0, LINE, line_value(9))
    assert model.snoop(0, SNOOP_INVALIDATE, LINE) == "M"
    read(model, 1, 1, RD_SHARED, STATE_E, line_value(9))


def test_upgrade_grant_and_upgrade_as_read_unique():
    model, _ = make_model()
    read(model, 0, 1, RD_SHARED, STATE_S, bytes(64))
    read(model, 1, 1, RD_SHARED, STATE_S, bytes(64))
    request(model, 0, 2, UPGRADE)
    request(model, 1, 2, UPGRADE)
    model.snoop(1, SNOOP_INVALIDATE, LINE)
    model.upgrade_begin(0, 2, 0)
    model.upgrade_end(0, 2)
    model.store(0, LINE, line_value(3))
    model.snoop(0, SNOOP_INVALIDATE, LINE)
    model.grant_begin(1, 2, STATE_M, 0)
    model.grant_end(1, 2, line_value(3), 0)


def test_writeback_go_and_ack():
    model, _ = make_model()
    read(model, 0, 1, RD_UNIQUE, STATE_M, bytes(64))
    model.store(0, LINE, line_value(4))
    request(model, 0, 2, WRITEBACK)
    model.writeback_go(0, 2)
    model.writeback_data(0, 2, line_value(4))
    read(model, 1, 1, RD_UNIQUE, STATE_M, line_value(4))
    model.store(1, LINE, line_value(5))
    request(model, 1, 2, WRITEBACK)
    assert model.snoop(1, SNOOP_DOWNGRADE, LINE) == "W"
    model.writeback_ack(1, 2)
    read(model, 2, 1, RD_SHARED, STATE_E, line_value(5))


def test_request_after_writeback_go():
    model, _ = make_model()
    read(model, 0, 1, RD_UNIQUE, STATE_M, bytes(64))
    model.store(0, LINE, line_value(4))
    request(model, 0, 2, WRITEBACK)
    with pytest.raises(ModelError, match="two requests"):
        model.issue(0, 3, RD_UNIQUE, LINE)
    model.writeback_go(0, 2)
    request(model, 0, 3, RD_UNIQUE)
    with pytest.raises(ModelError, match="holds it in W"):
        model.grant_begin(0, 3, STATE_M, 0)
    model.writeback_data(0, 2, line_value(4))
    model.grant_begin(0, 3, STATE_M, 0)
    model.grant_end(0, 3, line_value(4), 0)


def test_eviction_to_memory():
    model, _ = make_model()
    read(model, 0, 1, RD_UNIQUE, STATE_M, bytes(64))
    model.store(0, LINE, line_value(6))
    model.snoop(0, SNOOP_INVALIDATE, LINE)
    model.axi_write_address(LINE)
    model.axi_write(LINE, line_value(6))
    model.axi_write_response(LINE)
    model.axi_read(LINE, False)
    model.check_idle()


def test_registers_map():
    registers = RegisterModel(Geometry(4, 65536))
    assert registers.mapped(regs.bank_register(3, regs.BANK_STATUS))
    assert not registers.mapped(regs.bank_register(4, 0))
    assert all(not registers.mapped(offset) for offset in registers.unmapped_samples())
    registers.write(regs.THRESH, 0xFFFFFFFF)
    assert registers.expected(regs.THRESH) == (0xFF3F, 0xFF3F)


# Illegal sequences the model must reject

def test_reject_exclusive_grant_with_sharer():
    model, _ = make_model()
    read(model, 0, 1, RD_SHARED, STATE_S, bytes(64))
    request(model, 1, 1, RD_SHARED)
    with pytest.raises(ModelError, match="while other cores hold"):
        model.grant_begin(1, 1, STATE_E, 0)


def test_reject_stale_data():
    model, _ = make_model()
    read(model, 0, 1, RD_UNIQUE, STATE_M, bytes(64))
    model.store(0, LINE, line_value(1))
    model.snoop(0, SNOOP_INVALIDATE, LINE)
    request(model, 1, 1, RD_SHARED)
    model.grant_begin(1, 1, STATE_E, 0)
    with pytest.raises(ModelError, match="expected"):
        model.grant_end(1, 1, bytes(64), 0)


def test_reject_downgrade_of_a_core_that_does_not_own_the_line():
    model, _ = make_model()
    read(model, 0, 1, RD_SHARED, STATE_E, bytes(64))
    model.snoop(0, SNOOP_DOWNGRADE, LINE)
    with pytest.raises(ModelError, match="does not own"):
        model.snoop(0, SNOOP_DOWNGRADE, LINE)

    # A writeback whose data a snoop has taken
    model, _ = make_model()
    read(model, 0, 1, RD_UNIQUE, STATE_M, bytes(64))
    model.store(0, LINE, line_value(2))
    request(model, 0, 2, WRITEBACK)
    assert model.snoop(0, SNOOP_DOWNGRADE, LINE) == "W"
    with pytest.raises(ModelError, match="does not own"):
        model.snoop(0, SNOOP_DOWNGRADE, LINE)


def test_reject_snoop_inside_grant():
    model, _ = make_model()
    request(model, 0, 1, RD_SHARED)
    model.grant_begin(0, 1, STATE_E, 0)
    with pytest.raises(ModelError, match="between the grant"):
        model.snoop(0, SNOOP_INVALIDATE, LINE)


def test_reject_read_shared_granted_m():
    model, _ = make_model()
    request(model, 0, 1, RD_SHARED)
    with pytest.raises(ModelError, match="granted M"):
        model.grant_begin(0, 1, STATE_M, 0)


def test_reject_upgrade_grant_without_copy():
    model, _ = make_model()
    read(model, 0, 1, RD_SHARED, STATE_S, bytes(64))
    request(model, 0, 2, UPGRADE)
    model.snoop(0, SNOOP_INVALIDATE, LINE)
    with pytest.raises(ModelError, match="no copy"):
        model.upgrade_begin(0, 2, 0)


def test_reject_writeback_ack_that_loses_data():
    model, _ = make_model()
    read(model, 0, 1, RD_UNIQUE, STATE_M, bytes(64))
    request(model, 0, 2, WRITEBACK)
    with pytest.raises(ModelError, match="would be lost"):
        model.writeback_ack(0, 2)


def test_reject_memory_read_of_held_line():
    model, _ = make_model()
    read(model, 0, 1, RD_SHARED, STATE_E, bytes(64))
    with pytest.raises(ModelError, match="no longer holds"):
        model.axi_read(LINE, False)


def test_reject_read_before_write_response():
    model, _ = make_model()
    model.axi_write_address(LINE)
    with pytest.raises(ModelError, match="before the write"):
        model.axi_read(LINE, False)


def test_reject_wrong_memory_write():
    model, _ = make_model()
    read(model, 0, 1, RD_UNIQUE, STATE_M, bytes(64))
    model.store(0, LINE, line_value(2))
    model.snoop(0, SNOOP_INVALIDATE, LINE)
    model.axi_write_address(LINE)
    with pytest.raises(ModelError, match="AXI write"):
        model.axi_write(LINE, bytes(64))


def test_reject_lost_request():
    model, _ = make_model()
    request(model, 3, 4, RD_SHARED)
    with pytest.raises(ModelError, match="never completed"):
        model.check_idle()


def test_reject_unexpected_error_flag():
    model, _ = make_model()
    request(model, 0, 1, RD_SHARED)
    model.grant_begin(0, 1, STATE_E, 1)
    with pytest.raises(ModelError, match="no error was injected"):
        model.grant_end(0, 1, bytes(64), 1)


# Poison and maintenance writes

def test_poisoned_line_reads_carry_the_error_flag():
    model, _ = make_model()
    model.poison(LINE, 2)
    request(model, 0, 1, RD_SHARED)
    model.grant_begin(0, 1, STATE_E, 1)
    model.grant_end(0, 1, bytes(64), 1)
    request(model, 1, 2, RD_SHARED)
    model.grant_begin(1, 2, STATE_E, 0)
    with pytest.raises(ModelError):
        model.grant_end(1, 2, bytes(64), 0)


def test_no_snoop_after_an_error_answer():
    model, _ = make_model()
    model.poison(LINE, 2)
    request(model, 0, 1, RD_SHARED)
    model.grant_begin(0, 1, STATE_E, 1)
    model.grant_end(0, 1, bytes(64), 1)
    with pytest.raises(ModelError):
        model.snoop(0, SNOOP_INVALIDATE, LINE)

    # Asking for the line again lets the L2 name the core once more
    model, _ = make_model()
    model.poison(LINE, 2)
    request(model, 0, 1, RD_SHARED)
    model.grant_begin(0, 1, STATE_E, 1)
    model.grant_end(0, 1, bytes(64), 1)
    model.unpoison(LINE)
    request(model, 0, 2, RD_SHARED)
    model.grant_begin(0, 2, STATE_E, 0)
    model.grant_end(0, 2, model.value(LINE), 0)
    model.snoop(0, SNOOP_INVALIDATE, LINE)


def test_poisoned_line_written_as_it_is():
    model, memory = make_model()
    read(model, 0, 1, RD_UNIQUE, STATE_M, bytes(64))
    model.store(0, LINE, line_value(0x5A))
    model.poison(LINE, 2)
    model.snoop(0, SNOOP_INVALIDATE, LINE)
    model.maint_lines.add(LINE)
    model.axi_write_address(LINE)
    bad = bytearray(line_value(0x5A))
    bad[0] ^= 0x09
    model.axi_write(LINE, bytes(bad))
    assert model.value(LINE) == bytes(bad)
    model.axi_write_address(LINE)
    bad[40] ^= 0x07
    with pytest.raises(ModelError):
        model.axi_write(LINE, bytes(bad))


def test_clean_write_with_readers_but_no_owner():
    model, _ = make_model()
    read(model, 0, 1, RD_SHARED, STATE_E, bytes(64))
    model.maint_lines.add(LINE)
    with pytest.raises(ModelError):
        model.axi_write_address(LINE)
    model.snoop(0, SNOOP_DOWNGRADE, LINE)
    model.axi_write_address(LINE)
    model.maint_lines.discard(LINE)
    with pytest.raises(ModelError):
        model.axi_write_address(LINE)
    assert model.may_be_dirty(LINE) is False


# Quarantined sets

def test_upgrade_of_quarantined_line_must_fail():
    model, _ = make_model()
    read(model, 0, 1, RD_SHARED, STATE_E, line_value(0))
    model.snoop(0, SNOOP_DOWNGRADE, LINE)
    read(model, 2, 1, RD_SHARED, STATE_S, line_value(0))
    model.quarantine(LINE)
    request(model, 0, 2, UPGRADE)
    model.upgrade_begin(0, 2, 1)
    model.upgrade_end(0, 2)
    assert model.state(0, LINE) == "I" and model.state(2, LINE) == "S"

    request(model, 2, 3, UPGRADE)
    with pytest.raises(ModelError, match="without the error flag"):
        model.upgrade_begin(2, 3, 0)


def test_read_of_quarantined_line_needs_the_error_flag():
    model, _ = make_model()
    model.quarantine(LINE)
    request(model, 1, 4, RD_SHARED)
    model.grant_begin(1, 4, STATE_S, 1)
    with pytest.raises(ModelError, match="lacks the error flag"):
        model.grant_end(1, 4, line_value(0), 0)
