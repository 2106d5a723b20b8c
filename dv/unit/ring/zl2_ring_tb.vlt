`verilator_config

// The bench drives and reads the harness ports only
public_flat_rw -module "zl2_ring_tb" -var "*"
