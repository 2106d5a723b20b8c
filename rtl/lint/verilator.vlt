`verilator_config

// zl2_defs.vh declares the localparams and helper functions of the whole
// design, and every module that includes it uses only some of them. The
// -match is needed because a bare -file waiver covers only the first module
// that includes the file.
lint_off -rule UNUSEDPARAM -file "*/zl2_defs.vh" -match "*"
lint_off -rule UNUSEDSIGNAL -file "*/zl2_defs.vh" -match "*"

// Release 5.052 reports each helper function of zl2_defs.vh as hiding
// itself once two instances of a unit share one parameter set, as the banks,
// agents and ring stops do. No name is actually hidden.
lint_off -rule VARHIDDEN -file "*/zl2_defs.vh" -match "*"

// zl2_mig_msg.vh holds the MIG message fields of all three swap-engine parts
lint_off -rule UNUSEDPARAM -file "*/zl2_mig_msg.vh" -match "*"

// The write bridge's drain-order and W queues are sized for every write slot
// and beat that can be in flight, so their s_ready and count are not needed.
lint_off -rule PINCONNECTEMPTY -file "*/zl2_mem_write_control.v"
