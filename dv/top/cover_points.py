"""Cover points of the top-level tests."""

import os

from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

from model import registers as regs

REQUEST_OPS = ["read shared", "read unique", "upgrade", "writeback"]
SNOOP_STATES = ["I", "S", "E", "M", "W", "D", "pending"]


# Requests at completion

@CoverPoint("top.request.op", xf=lambda op, hit, local: op, bins=REQUEST_OPS)
@CoverPoint("top.request.hit", xf=lambda op, hit, local: hit, bins=[True, False])
@CoverPoint("top.request.local", xf=lambda op, hit, local: local, bins=[True, False])
@CoverCross("top.request.op_hit_local", items=["top.request.op", "top.request.hit", "top.request.local"],
            ign_bins=[("writeback", False, None)])
def sample_request(op, hit, local):
    pass


@CoverPoint("top.grant.state", xf=lambda op, state: state, bins=["S", "E", "M"])
@CoverPoint("top.grant.upgrade_answer", xf=lambda op, state: (op, state),
            bins=[("upgrade", "grant"), ("upgrade", "M")])
def sample_grant(op, state):
    pass


# Snoops at the cluster

@CoverPoint("top.snoop.kind", xf=lambda kind, state, answer: kind, bins=["invalidate", "downgrade"])
@CoverPoint("top.snoop.state", xf=lambda kind, state, answer: state, bins=SNOOP_STATES)
@CoverPoint("top.snoop.answer", xf=lambda kind, state, answer: answer, bins=["ack", "data"])
@CoverCross("top.snoop.kind_state", items=["top.snoop.kind", "top.snoop.state"],
            ign_bins=[("downgrade", "S"), ("downgrade", "D")])
def sample_snoop(kind, state, answer):
    pass


# Writeback answers and their races

@CoverPoint("top.writeback.answer", xf=lambda answer, snooped: answer, bins=["go", "ack"])
@CoverPoint("top.writeback.race", xf=lambda answer, snooped: (answer, snooped),
            bins=[("go", False), ("ack", True)])
def sample_writeback(answer, snooped):
    pass


# Error flags and responses

@CoverPoint("top.error.kind", bins=["rdat_err", "rsp_err", "axi_read_error", "axi_write_error", "irq"])
def sample_error(kind):
    pass


# Memory traffic

@CoverPoint("top.memory.kind", xf=lambda kind, bridge: kind, bins=["read", "write"])
@CoverPoint("top.memory.bridge", xf=lambda kind, bridge: bridge, bins=[0, 1])
@CoverCross("top.memory.kind_bridge", items=["top.memory.kind", "top.memory.bridge"])
def sample_memory(kind, bridge):
    pass


# Resets

@CoverPoint("top.reset.case", bins=["clk_mid_traffic", "pclk_mid_access", "first_cycle_after_init",
                                    "first_apb_after_presetn", "apb_during_clk_reset"])
def sample_reset(case):
    pass


# Pin outcomes

PIN_OUTCOMES = ["moved", "in_place", "unpin"] + [f"cause{cause}" for cause in sorted(regs.PIN_CAUSE_NAMES)]


@CoverPoint("top.pin.outcome", bins=PIN_OUTCOMES)
def sample_pin(outcome):
    pass


def sample_pins(pin_log):
    """One sample for every pin command of a test, from the bench's pin log."""
    for entry in pin_log:
        status = entry["status"]
        if entry["unpin"]:
            outcome = "unpin"
        elif not status & regs.PIN_DONE:
            outcome = f"cause{(status >> regs.PIN_CAUSE_SHIFT) & 0xF}"
        else:
            outcome = "moved" if entry.get("moved") else "in_place"
        sample_pin(outcome)


def export(path, log=None):
    if log:
        coverage_db.report_coverage(log.info, bins=False)
    coverage_db.export_to_yaml(str(path))

    # The copy that make coverage merges, when the model was built for it
    if os.environ.get("ZL2_COVER_POINTS"):
        coverage_db.export_to_yaml(os.environ["ZL2_COVER_POINTS"])
