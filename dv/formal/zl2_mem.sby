[tasks]
ids
order
cover

[options]
ids: mode prove
order: mode prove
order: depth 4
cover: mode cover
cover: depth 30
timeout 900

[engines]
ids: abc scorr; dc2; pdr
order: smtbmc yices
cover: smtbmc yices

[script]
ids: read_verilog -formal -D ZL2_FORMAL_IDS -I include zl2_rr_arb.v zl2_fifo.v zl2_ram_1r1w.v zl2_mem_write_control.v zl2_mem_write.v zl2_mem.v zl2_mem_formal.sv
order: read_verilog -formal -D ZL2_MEM_ORDER -I include zl2_rr_arb.v zl2_fifo.v zl2_ram_1r1w.v zl2_mem_write_control.v zl2_mem_write.v zl2_mem.v zl2_mem_formal.sv
cover: read_verilog -formal -I include zl2_rr_arb.v zl2_fifo.v zl2_ram_1r1w.v zl2_mem_write_control.v zl2_mem_write.v zl2_mem.v zl2_mem_formal.sv
prep -flatten -top zl2_mem_formal
memory_map -formal
# Probes of the order proof
order: connect -set slot_valid_probe[7:0] dut.u_write.u_control.slot_valid_reg
order: connect -set slot_issued_probe[7:0] dut.u_write.u_control.slot_issued_reg
order: connect -set slot_beats_probe[0:0] dut.u_write.u_control.slot_beats_reg[0]
order: connect -set slot_beats_probe[1:1] dut.u_write.u_control.slot_beats_reg[1]
order: connect -set slot_beats_probe[2:2] dut.u_write.u_control.slot_beats_reg[2]
order: connect -set slot_beats_probe[3:3] dut.u_write.u_control.slot_beats_reg[3]
order: connect -set slot_beats_probe[4:4] dut.u_write.u_control.slot_beats_reg[4]
order: connect -set slot_beats_probe[5:5] dut.u_write.u_control.slot_beats_reg[5]
order: connect -set slot_beats_probe[6:6] dut.u_write.u_control.slot_beats_reg[6]
order: connect -set slot_beats_probe[7:7] dut.u_write.u_control.slot_beats_reg[7]
order: connect -set slot_addr_probe[37:0] dut.u_write.u_control.slot_addr_reg[0]
order: connect -set slot_addr_probe[75:38] dut.u_write.u_control.slot_addr_reg[1]
order: connect -set slot_addr_probe[113:76] dut.u_write.u_control.slot_addr_reg[2]
order: connect -set slot_addr_probe[151:114] dut.u_write.u_control.slot_addr_reg[3]
order: connect -set slot_addr_probe[189:152] dut.u_write.u_control.slot_addr_reg[4]
order: connect -set slot_addr_probe[227:190] dut.u_write.u_control.slot_addr_reg[5]
order: connect -set slot_addr_probe[265:228] dut.u_write.u_control.slot_addr_reg[6]
order: connect -set slot_addr_probe[303:266] dut.u_write.u_control.slot_addr_reg[7]
order: connect -set fill_half_probe[3:0] dut.u_write.u_control.fill_half_reg
order: connect -set ack_owed_probe[3:0] dut.u_write.u_control.ack_owed_reg
order: connect -set ack_half_probe[3:0] dut.u_write.u_control.ack_half_reg
order: connect -set write_id_busy_probe[3:0] dut.u_write.u_control.write_busy_reg
order: connect -set write_id_addr_probe[37:0] dut.u_write.u_control.write_addr_reg[0]
order: connect -set write_id_addr_probe[75:38] dut.u_write.u_control.write_addr_reg[1]
order: connect -set write_id_addr_probe[113:76] dut.u_write.u_control.write_addr_reg[2]
order: connect -set write_id_addr_probe[151:114] dut.u_write.u_control.write_addr_reg[3]
order: connect -set read_id_busy_probe[3:0] dut.read_busy_reg
order: connect -set read_id_addr_probe[37:0] dut.read_addr_reg[0]
order: connect -set read_id_addr_probe[75:38] dut.read_addr_reg[1]
order: connect -set read_id_addr_probe[113:76] dut.read_addr_reg[2]
order: connect -set read_id_addr_probe[151:114] dut.read_addr_reg[3]
order: connect -set candidate_valid_probe[0:0] dut.u_write.u_control.candidate_valid_reg
order: connect -set candidate_slot_probe[2:0] dut.u_write.u_control.candidate_slot_reg
order: connect -set candidate_addr_probe[37:0] dut.u_write.u_control.candidate_addr_reg
order: connect -set drain_slot_probe[2:0] dut.u_write.u_control.u_drain_order.slot_reg[0]
order: connect -set drain_slot_probe[5:3] dut.u_write.u_control.u_drain_order.slot_reg[1]
order: connect -set drain_slot_probe[8:6] dut.u_write.u_control.u_drain_order.slot_reg[2]
order: connect -set drain_slot_probe[11:9] dut.u_write.u_control.u_drain_order.slot_reg[3]
order: connect -set drain_slot_probe[14:12] dut.u_write.u_control.u_drain_order.slot_reg[4]
order: connect -set drain_slot_probe[17:15] dut.u_write.u_control.u_drain_order.slot_reg[5]
order: connect -set drain_slot_probe[20:18] dut.u_write.u_control.u_drain_order.slot_reg[6]
order: connect -set drain_slot_probe[23:21] dut.u_write.u_control.u_drain_order.slot_reg[7]
order: connect -set drain_read_probe[2:0] dut.u_write.u_control.u_drain_order.read_ptr_reg
order: connect -set drain_write_probe[2:0] dut.u_write.u_control.u_drain_order.write_ptr_reg
order: connect -set drain_count_probe[3:0] dut.u_write.u_control.u_drain_order.count_reg
setundef -anyseq
setundef -zero -init
opt -full
techmap
opt -fast

[files]
include rtl/include
rtl/common/zl2_rr_arb.v
rtl/common/zl2_fifo.v
rtl/common/zl2_ram_1r1w.v
rtl/mem/zl2_mem_write_control.v
rtl/mem/zl2_mem_write.v
rtl/mem/zl2_mem.v
dv/formal/zl2_mem_formal.sv
