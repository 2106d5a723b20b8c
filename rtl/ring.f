rtl/ring/zl2_ring_pick.v
rtl/ring/zl2_ring_bypass_pick.v
rtl/ring/zl2_ring_dir.v
rtl/ring/zl2_ring_channel.v
rtl/ring/zl2_ring.v
