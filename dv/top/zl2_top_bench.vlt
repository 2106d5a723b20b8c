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
