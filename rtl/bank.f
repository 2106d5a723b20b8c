// Bank, leaf modules first
rtl/bank/zl2_data.v
rtl/bank/zl2_mshr.v
rtl/bank/zl2_remap_pins.v
rtl/bank/zl2_remap.v
rtl/bank/zl2_bank_arb.v
rtl/bank/zl2_bank_landing.v
rtl/bank/zl2_tagdir_array.v
rtl/bank/zl2_tagdir_sched.v
rtl/bank/zl2_tagdir_victim.v
rtl/bank/zl2_tagdir_maint_decide.v
rtl/bank/zl2_tagdir_decide.v
rtl/bank/zl2_tagdir_engine_decide.v
rtl/bank/zl2_tagdir_lane.v
rtl/bank/zl2_tagdir_engine_answer.v
rtl/bank/zl2_tagdir_install.v
rtl/bank/zl2_tagdir_engine.v
rtl/bank/zl2_tagdir_readout.v
rtl/bank/zl2_tagdir_pipe.v
rtl/bank/zl2_tracker.v
rtl/bank/zl2_evict.v
rtl/bank/zl2_fill_buffer.v
rtl/bank/zl2_tagdir_egress.v
rtl/bank/zl2_tagdir.v
rtl/bank/zl2_bank_ingress.v
rtl/bank/zl2_bank_csr.v
rtl/bank/zl2_park.v
rtl/bank/zl2_maint.v
rtl/bank/zl2_mig_window.v
rtl/bank/zl2_mig_xfer_park.v
rtl/bank/zl2_mig_xfer_send.v
rtl/bank/zl2_mig_xfer_lines.v
rtl/bank/zl2_mig_xfer_eop.v
rtl/bank/zl2_mig_xfer.v
rtl/heat/zl2_heat_array.v
rtl/heat/zl2_heat_update.v
rtl/heat/zl2_heat.v
rtl/heat/zl2_place.v
rtl/mig/zl2_mig_receive.v
rtl/mig/zl2_mig_source_msg.v
rtl/mig/zl2_mig_source_changes.v
rtl/mig/zl2_mig_source_mailbox.v
rtl/mig/zl2_mig_source_mover.v
rtl/mig/zl2_mig_source.v
rtl/mig/zl2_mig_dest.v
rtl/mig/zl2_mig_holder.v
rtl/mig/zl2_mig_home.v
rtl/mig/zl2_mig_start.v
rtl/mig/zl2_mig.v
rtl/bank/zl2_bank.v
