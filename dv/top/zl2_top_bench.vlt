`verilator_config

// The benches drive the top's ports and place errors in the bank RAMs
public_flat_rw -module "zl2_top" -var "*"
public_flat_rw -module "zl2_ram_sp" -var "mem"
public_flat_rw -module "zl2_ram_1r1w" -var "mem"
