`verilator_config

// The migration payoff bench reads the top's ports and the swap permit answers
public_flat_rw -module "zl2_top" -var "*"
