// Zarasai-L2 sources, relative to the repository root
+incdir+rtl/include

// Common blocks
rtl/common/zl2_fifo.v
rtl/common/zl2_ram_sp.v
rtl/common/zl2_ram_1r1w.v
rtl/common/zl2_sync.v
rtl/common/zl2_secded_enc.v
rtl/common/zl2_secded_dec.v
rtl/common/zl2_plru16.v
rtl/common/zl2_rr_arb.v

// Units, leaf modules before the modules that instantiate them

// Ring stop
rtl/ring/zl2_ring_pick.v
rtl/ring/zl2_ring_bypass_pick.v
rtl/ring/zl2_ring_dir.v
rtl/ring/zl2_ring_channel.v
rtl/ring/zl2_ring.v

// Cluster agent
rtl/agent/zl2_agent_remap.v
rtl/agent/zl2_agent_lookup.v
rtl/agent/zl2_agent_table.v
rtl/agent/zl2_agent_rdata.v
rtl/agent/zl2_agent_snoop.v
rtl/agent/zl2_agent.v

// Page counters and placement
rtl/heat/zl2_heat_array.v
rtl/heat/zl2_heat_update.v
rtl/heat/zl2_heat.v
rtl/heat/zl2_place.v
rtl/heat/zl2_prox.v

// Bank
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

// Swap engine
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

// Memory bridge
rtl/mem/zl2_mem_write_control.v
rtl/mem/zl2_mem_write.v
rtl/mem/zl2_mem.v

// Register block and migration arbiter
rtl/csr/zl2_csr_cross.v
rtl/csr/zl2_csr_command.v
rtl/csr/zl2_csr_error.v
rtl/csr/zl2_csr.v
rtl/mig/zl2_mig_arb.v

// Top level
rtl/top/zl2_top.v
