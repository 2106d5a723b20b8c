[tasks]
prove
homing reach
refusal reach
moved_page reach
empty_frame reach
phantom_frame reach

[options]
prove: mode prove
prove: depth 1
prove: timeout 1800
reach: mode bmc
reach: expect fail
reach: depth 180
reach: timeout 900

[engines]
prove: smtbmc bitwuzla
reach: abc bmc3

[script]
prove: read_verilog -formal -defer -D SYNTHESIS -D ZL2_REMAP_WAYS=1 -I include zl2_ram_1r1w.v zl2_remap_pins.v zl2_remap.v zl2_remap_formal.sv
homing: read_verilog -formal -defer -D SYNTHESIS -D ZL2_REMAP_WAYS=1 -D ZL2_REMAP_COVER -D ZL2_REMAP_SCHEDULE -D ZL2_REMAP_SWAP_A=0 -D ZL2_REMAP_SWAP_B=2 -D ZL2_REMAP_SWAPS=2 -D ZL2_REMAP_REACH=1 -I include zl2_ram_1r1w.v zl2_remap_pins.v zl2_remap.v zl2_remap_formal.sv
refusal: read_verilog -formal -defer -D SYNTHESIS -D ZL2_REMAP_WAYS=1 -D ZL2_REMAP_COVER -D ZL2_REMAP_SCHEDULE -D ZL2_REMAP_SWAP_A=0 -D ZL2_REMAP_SWAP_B=4 -D ZL2_REMAP_SWAPS=1 -D ZL2_REMAP_REACH=2 -I include zl2_ram_1r1w.v zl2_remap_pins.v zl2_remap.v zl2_remap_formal.sv
moved_page: read_verilog -formal -defer -D SYNTHESIS -D ZL2_REMAP_WAYS=1 -D ZL2_REMAP_COVER -D ZL2_REMAP_SCHEDULE -D ZL2_REMAP_SWAP_A=0 -D ZL2_REMAP_SWAP_B=10 -D ZL2_REMAP_SWAPS=1 -D ZL2_REMAP_REACH=3 -I include zl2_ram_1r1w.v zl2_remap_pins.v zl2_remap.v zl2_remap_formal.sv
empty_frame: read_verilog -formal -defer -D SYNTHESIS -D ZL2_REMAP_WAYS=1 -D ZL2_REMAP_COVER -D ZL2_REMAP_SCHEDULE -D ZL2_REMAP_SWAP_A=0 -D ZL2_REMAP_SWAP_B=10 -D ZL2_REMAP_SWAPS=1 -D ZL2_REMAP_REACH=4 -I include zl2_ram_1r1w.v zl2_remap_pins.v zl2_remap.v zl2_remap_formal.sv
phantom_frame: read_verilog -formal -defer -D SYNTHESIS -D ZL2_REMAP_WAYS=1 -D ZL2_REMAP_COVER -D ZL2_REMAP_SCHEDULE -D ZL2_REMAP_SWAP_A=0 -D ZL2_REMAP_SWAP_B=10 -D ZL2_REMAP_SWAPS=1 -D ZL2_REMAP_REACH=5 -I include zl2_ram_1r1w.v zl2_remap_pins.v zl2_remap.v zl2_remap_formal.sv
prep -flatten -top zl2_remap_formal
memory_map -formal
prove: connect -set fwd_word_probe[65:0] g_bank[0].dut.u_fwd_ram.mem[0]
prove: connect -set inv_word_probe[64:0] g_bank[0].dut.u_inv_ram.mem[0]
prove: connect -set fwd_word_probe[131:66] g_bank[0].dut.u_fwd_ram.mem[1]
prove: connect -set inv_word_probe[129:65] g_bank[0].dut.u_inv_ram.mem[1]
prove: connect -set fwd_read_probe[65:0] g_bank[0].dut.u_fwd_ram.rdata_reg
prove: connect -set inv_read_probe[64:0] g_bank[0].dut.u_inv_ram.rdata_reg
prove: connect -set fwd_change_probe[65:0] g_bank[0].dut.tbl_fwd_row_reg
prove: connect -set inv_change_probe[64:0] g_bank[0].dut.tbl_inv_row_reg
prove: connect -set tbl_state_probe[2:0] g_bank[0].dut.tbl_state_reg
prove: connect -set tbl_op_probe[1:0] g_bank[0].dut.tbl_op_reg
prove: connect -set tbl_inverse_probe[0:0] g_bank[0].dut.tbl_inverse_reg
prove: connect -set tbl_key_probe[32:0] g_bank[0].dut.tbl_key_reg
prove: connect -set tbl_value_probe[32:0] g_bank[0].dut.tbl_value_reg
prove: connect -set tbl_pin_probe[0:0] g_bank[0].dut.tbl_pin_reg
prove: connect -set tbl_index_probe[0:0] g_bank[0].dut.tbl_index_reg
prove: connect -set tbl_quarantined_probe[0:0] g_bank[0].dut.tbl_quarantined_reg
prove: connect -set fwd_quarantine_probe[1:0] g_bank[0].dut.fwd_quarantine_reg
prove: connect -set inv_quarantine_probe[1:0] g_bank[0].dut.inv_quarantine_reg
prove: connect -set init_index_probe[0:0] g_bank[0].dut.init_index_reg
prove: connect -set res_valid_probe[3:0] g_bank[0].dut.res_valid_reg
prove: connect -set res_inverse_probe[3:0] g_bank[0].dut.res_inverse_reg
prove: connect -set res_write_probe[3:0] g_bank[0].dut.res_write_reg
prove: connect -set res_remove_probe[3:0] g_bank[0].dut.res_remove_reg
prove: connect -set res_pin_probe[3:0] g_bank[0].dut.res_pin_reg
prove: connect -set res_key_probe[32:0] g_bank[0].dut.res_key_reg[0]
prove: connect -set res_value_probe[32:0] g_bank[0].dut.res_value_reg[0]
prove: connect -set res_way_probe[2:0] g_bank[0].dut.res_way_reg[0]
prove: connect -set res_key_probe[65:33] g_bank[0].dut.res_key_reg[1]
prove: connect -set res_value_probe[65:33] g_bank[0].dut.res_value_reg[1]
prove: connect -set res_way_probe[5:3] g_bank[0].dut.res_way_reg[1]
prove: connect -set res_key_probe[98:66] g_bank[0].dut.res_key_reg[2]
prove: connect -set res_value_probe[98:66] g_bank[0].dut.res_value_reg[2]
prove: connect -set res_way_probe[8:6] g_bank[0].dut.res_way_reg[2]
prove: connect -set res_key_probe[131:99] g_bank[0].dut.res_key_reg[3]
prove: connect -set res_value_probe[131:99] g_bank[0].dut.res_value_reg[3]
prove: connect -set res_way_probe[11:9] g_bank[0].dut.res_way_reg[3]
prove: connect -set fwd_word_probe[197:132] g_bank[1].dut.u_fwd_ram.mem[0]
prove: connect -set inv_word_probe[194:130] g_bank[1].dut.u_inv_ram.mem[0]
prove: connect -set fwd_word_probe[263:198] g_bank[1].dut.u_fwd_ram.mem[1]
prove: connect -set inv_word_probe[259:195] g_bank[1].dut.u_inv_ram.mem[1]
prove: connect -set fwd_read_probe[131:66] g_bank[1].dut.u_fwd_ram.rdata_reg
prove: connect -set inv_read_probe[129:65] g_bank[1].dut.u_inv_ram.rdata_reg
prove: connect -set fwd_change_probe[131:66] g_bank[1].dut.tbl_fwd_row_reg
prove: connect -set inv_change_probe[129:65] g_bank[1].dut.tbl_inv_row_reg
prove: connect -set tbl_state_probe[5:3] g_bank[1].dut.tbl_state_reg
prove: connect -set tbl_op_probe[3:2] g_bank[1].dut.tbl_op_reg
prove: connect -set tbl_inverse_probe[1:1] g_bank[1].dut.tbl_inverse_reg
prove: connect -set tbl_key_probe[65:33] g_bank[1].dut.tbl_key_reg
prove: connect -set tbl_value_probe[65:33] g_bank[1].dut.tbl_value_reg
prove: connect -set tbl_pin_probe[1:1] g_bank[1].dut.tbl_pin_reg
prove: connect -set tbl_index_probe[1:1] g_bank[1].dut.tbl_index_reg
prove: connect -set tbl_quarantined_probe[1:1] g_bank[1].dut.tbl_quarantined_reg
prove: connect -set fwd_quarantine_probe[3:2] g_bank[1].dut.fwd_quarantine_reg
prove: connect -set inv_quarantine_probe[3:2] g_bank[1].dut.inv_quarantine_reg
prove: connect -set init_index_probe[1:1] g_bank[1].dut.init_index_reg
prove: connect -set res_valid_probe[7:4] g_bank[1].dut.res_valid_reg
prove: connect -set res_inverse_probe[7:4] g_bank[1].dut.res_inverse_reg
prove: connect -set res_write_probe[7:4] g_bank[1].dut.res_write_reg
prove: connect -set res_remove_probe[7:4] g_bank[1].dut.res_remove_reg
prove: connect -set res_pin_probe[7:4] g_bank[1].dut.res_pin_reg
prove: connect -set res_key_probe[164:132] g_bank[1].dut.res_key_reg[0]
prove: connect -set res_value_probe[164:132] g_bank[1].dut.res_value_reg[0]
prove: connect -set res_way_probe[14:12] g_bank[1].dut.res_way_reg[0]
prove: connect -set res_key_probe[197:165] g_bank[1].dut.res_key_reg[1]
prove: connect -set res_value_probe[197:165] g_bank[1].dut.res_value_reg[1]
prove: connect -set res_way_probe[17:15] g_bank[1].dut.res_way_reg[1]
prove: connect -set res_key_probe[230:198] g_bank[1].dut.res_key_reg[2]
prove: connect -set res_value_probe[230:198] g_bank[1].dut.res_value_reg[2]
prove: connect -set res_way_probe[20:18] g_bank[1].dut.res_way_reg[2]
prove: connect -set res_key_probe[263:231] g_bank[1].dut.res_key_reg[3]
prove: connect -set res_value_probe[263:231] g_bank[1].dut.res_value_reg[3]
prove: connect -set res_way_probe[23:21] g_bank[1].dut.res_way_reg[3]
prove: connect -set fwd_source_probe[1:0] g_bank[0].dut.fwd_stage_source_reg
prove: connect -set inv_source_probe[1:0] g_bank[0].dut.inv_stage_source_reg
prove: connect -set fwd_stage_probe[31:0] g_bank[0].dut.fwd_stage_other_reg
prove: connect -set inv_stage_probe[32:0] g_bank[0].dut.inv_stage_other_reg
prove: connect -set fwd_source_probe[3:2] g_bank[1].dut.fwd_stage_source_reg
prove: connect -set inv_source_probe[3:2] g_bank[1].dut.inv_stage_source_reg
prove: connect -set fwd_stage_probe[63:32] g_bank[1].dut.fwd_stage_other_reg
prove: connect -set inv_stage_probe[65:33] g_bank[1].dut.inv_stage_other_reg
setundef -anyseq
setundef -zero -init
opt -full
techmap
opt -fast

[files]
include rtl/include
rtl/common/zl2_ram_1r1w.v
rtl/bank/zl2_remap_pins.v
rtl/bank/zl2_remap.v
dv/formal/zl2_remap_formal.sv
