`verilator_config

// The benches drive the top's ports and place errors in the bank RAMs
public_flat_rw -module "zl2_top" -var "*"
public_flat_rw -module "zl2_ram_sp" -var "mem"
public_flat_rw -module "zl2_ram_1r1w" -var "mem"

// The set-and-way test times its commands against the swap lock
public_flat_rd -module "zl2_maint" -var "way_result"
public_flat_rd -module "zl2_maint" -var "frame_result"
public_flat_rd -module "zl2_maint" -var "res_valid"
public_flat_rd -module "zl2_bank" -var "lock_valid"

// Eviction entries kept for a maintenance command (dv/top/bench.py, PROBES)
public_flat_rd -module "zl2_evict" -var "busy"
public_flat_rd -module "zl2_evict" -var "alloc_valid"
public_flat_rd -module "zl2_evict" -var "alloc_maint"

// Swap latency probes (dv/top/bench.py, PROBES)
public_flat_rd -module "zl2_tagdir_sched" -var "ecc_take"
public_flat_rd -module "zl2_tagdir_sched" -var "trk_op_take"
public_flat_rd -module "zl2_tagdir_sched" -var "fill_op_take"
public_flat_rd -module "zl2_tagdir_sched" -var "eng_take"
public_flat_rd -module "zl2_tagdir_sched" -var "eng_replay"
public_flat_rd -module "zl2_tagdir_sched" -var "slot_take"
public_flat_rd -module "zl2_tagdir_sched" -var "slot_flit"
public_flat_rd -module "zl2_tagdir_sched" -var "tag_rd_valid"
public_flat_rd -module "zl2_tagdir_sched" -var "tag_rd_set"
public_flat_rd -module "zl2_tagdir_sched" -var "b_valid"
public_flat_rd -module "zl2_tagdir_sched" -var "b_kind"
public_flat_rd -module "zl2_tagdir_sched" -var "b_op"
public_flat_rd -module "zl2_tagdir_sched" -var "le_valid"
public_flat_rd -module "zl2_tagdir_sched" -var "le_take"
public_flat_rd -module "zl2_tagdir_sched" -var "le_addr"
public_flat_rd -module "zl2_tagdir_sched" -var "le_room"
public_flat_rd -module "zl2_tagdir_sched" -var "le_wbuf_room"
public_flat_rd -module "zl2_tagdir_sched" -var "wbuf_room"
public_flat_rd -module "zl2_tagdir_sched" -var "wbuf_count"
public_flat_rd -module "zl2_tagdir_sched" -var "sub_busy_any"
public_flat_rd -module "zl2_tagdir_sched" -var "demand_held_by_e"
public_flat_rd -module "zl2_tagdir_sched" -var "pick_le"
public_flat_rd -module "zl2_tagdir_engine" -var "queue_valid_reg"
public_flat_rd -module "zl2_tagdir_lane" -var "ev_quota_full"
public_flat_rd -module "zl2_tagdir_lane" -var "err_room"
public_flat_rd -module "zl2_mig_xfer" -var "xf_cmd_valid"
public_flat_rd -module "zl2_mig_xfer" -var "xf_cmd_ready"
public_flat_rd -module "zl2_mig_xfer" -var "xf_cmd_op"
public_flat_rd -module "zl2_mig_xfer" -var "xf_done_valid"
public_flat_rd -module "zl2_mig_xfer" -var "xf_done_ok"
public_flat_rd -module "zl2_mig_xfer" -var "lock_valid"
public_flat_rd -module "zl2_mig_xfer" -var "lock_busy"
public_flat_rd -module "zl2_mig_xfer" -var "xf_drained"
public_flat_rd -module "zl2_tagdir" -var "trk_frame_busy"
public_flat_rd -module "zl2_tagdir" -var "ev_frame_busy"
public_flat_rd -module "zl2_mig_xfer" -var "s_mig_valid"
public_flat_rd -module "zl2_mig_xfer" -var "s_mig_flit"
public_flat_rd -module "zl2_mig_xfer" -var "m_mig_valid"
public_flat_rd -module "zl2_mig_xfer" -var "m_mig_ready"
public_flat_rd -module "zl2_mig_xfer" -var "m_mig_flit"
public_flat_rd -module "zl2_mig_xfer" -var "eop_valid"
public_flat_rd -module "zl2_mig_xfer" -var "eop_ready"
public_flat_rd -module "zl2_mig_xfer" -var "eop_kind"
public_flat_rd -module "zl2_mig_xfer" -var "eop_rsp_valid"
public_flat_rd -module "zl2_mig_xfer" -var "eop_rsp_kind"
public_flat_rd -module "zl2_mig_xfer" -var "eop_rsp_retry"
public_flat_rd -module "zl2_mig_xfer" -var "park_valid"
public_flat_rd -module "zl2_mig_xfer" -var "park_ready"
public_flat_rd -module "zl2_mig_xfer" -var "credits_reg"
public_flat_rd -module "zl2_mig_xfer" -var "inflight_reg"
public_flat_rd -module "zl2_mig_xfer" -var "head_valid"
public_flat_rd -module "zl2_mig_xfer" -var "win_empty"
public_flat_rd -module "zl2_mig_xfer" -var "seq_running"
public_flat_rd -module "zl2_mig_xfer" -var "retry_valid"
public_flat_rd -module "zl2_mig_xfer" -var "outq_count"
public_flat_rd -module "zl2_mig_xfer" -var "phase_reg"
public_flat_rd -module "zl2_mig_xfer" -var "hand_out_valid"
public_flat_rd -module "zl2_mig_xfer" -var "park_empty"
public_flat_rd -module "zl2_mig" -var "tbl_valid"
public_flat_rd -module "zl2_mig" -var "tbl_ready"
public_flat_rd -module "zl2_mig" -var "tbl_rsp_valid"
public_flat_rd -module "zl2_mig" -var "s_ring_valid"
public_flat_rd -module "zl2_mig" -var "s_ring_flit"
public_flat_rd -module "zl2_mig" -var "m_ring_valid"
public_flat_rd -module "zl2_mig" -var "m_ring_ready"
public_flat_rd -module "zl2_mig" -var "m_ring_flit"
public_flat_rd -module "zl2_mshr" -var "entry_free"
public_flat_rd -module "zl2_mshr" -var "s_miss_valid"
public_flat_rd -module "zl2_mshr" -var "s_miss_ready"
