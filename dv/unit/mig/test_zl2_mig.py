"""Unit test of zl2_mig: the swap engines of four banks with their remap tables and the arbiter."""

from pathlib import Path

from zl2_sim import ROOT, run

HERE = Path(__file__).resolve().parent

SOURCES = [
    ROOT / "rtl" / "common" / "zl2_fifo.v",
    ROOT / "rtl" / "common" / "zl2_rr_arb.v",
    ROOT / "rtl" / "common" / "zl2_ram_1r1w.v",
    ROOT / "rtl" / "bank" / "zl2_remap_pins.v",
    ROOT / "rtl" / "bank" / "zl2_remap.v",
    ROOT / "rtl" / "mig" / "zl2_mig_arb.v",
    ROOT / "rtl" / "mig" / "zl2_mig_receive.v",
    ROOT / "rtl" / "mig" / "zl2_mig_source_msg.v",
    ROOT / "rtl" / "mig" / "zl2_mig_source_changes.v",
    ROOT / "rtl" / "mig" / "zl2_mig_source_mailbox.v",
    ROOT / "rtl" / "mig" / "zl2_mig_source_mover.v",
    ROOT / "rtl" / "mig" / "zl2_mig_source.v",
    ROOT / "rtl" / "mig" / "zl2_mig_dest.v",
    ROOT / "rtl" / "mig" / "zl2_mig_holder.v",
    ROOT / "rtl" / "mig" / "zl2_mig_home.v",
    ROOT / "rtl" / "mig" / "zl2_mig_start.v",
    ROOT / "rtl" / "mig" / "zl2_mig.v",
    ROOT / "dv" / "sva" / "zl2_mig_arb_checker.sv",
    ROOT / "dv" / "sva" / "zl2_mig_checker.sv",
    ROOT / "dv" / "sva" / "zl2_mig_receive_checker.sv",
    HERE / "zl2_mig_harness.v",
]


def test_zl2_mig():
    run(
        name="zl2_mig_4",
        toplevel="zl2_mig_harness",
        sources=SOURCES,
        test_module="zl2_mig_tb",
        test_dir=HERE,
        parameters={"NUM_BANKS": 4, "BANK_BYTES": 65536, "RING_DATA_W": 512, "REMAP_ENTRIES": 128},
        seed=4,
    )
