rtl/top/zl2_top.v
