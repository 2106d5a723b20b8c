// Page counters and placement, leaf modules first
rtl/heat/zl2_heat_array.v
rtl/heat/zl2_heat_update.v
rtl/heat/zl2_heat.v
rtl/heat/zl2_place.v
rtl/heat/zl2_prox.v
