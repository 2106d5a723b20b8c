`verilator_config

// Each bank, agent and ring stop is verilated and compiled apart. Their ID
// parameters make every instance a block of its own.
hier_block -module "zl2_bank"
hier_block -module "zl2_agent"
hier_block -module "zl2_ring"
