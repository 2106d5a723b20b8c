# make pnr constraints, shared by every unit of the make pnr build.
#
# Every port belongs to one class below. A link between two units of the
# assembled block is budgeted once, by its arrival: the driving unit must
# have its output settled that long after the clock edge, so its maximum
# output delay is the period less the arrival, and the loading unit sees the
# link at the arrival, which is its maximum input delay. Inside a bank, an
# agent or the bridge's write path the loading side also gives up a wire and
# clock allowance (link_wire), so there the two units' shares add up to the
# period less that allowance. The minimum input delay is the fast clock-to-Q
# of the driving flop with no logic after it, and the minimum output delay is
# the negated hold time of a loading flop with no logic in front of it.
# Times are in picoseconds.
#
# Port delays are taken from the clock at one of the unit's own flops
# (-reference_pin), because the unit at the other end of a port is clocked
# through a tree of the same depth. Without this, every input that goes
# straight to a flop fails hold by the unit's own clock insertion delay
# after clock tree synthesis.

set period 2500
set clock_q_min 20
set flop_hold 20
set link_wire 100

create_clock -name clk -period $period [get_ports clk]
set clock_ports [get_ports clk]

# The register block's APB side runs on pclk, which the specification leaves
# unrated, so we time it at the core clock. The handshake levels cross
# through zl2_sync, but the request payload (write, word and data) is loaded
# on or before the pclk edge that raises the request and is read two clk
# synchronizer stages later, and the answer data and error go the same way
# back into prdata and pslverr. We bound every path between the two clocks
# to one period of the faster clock without clock latency (OpenSTA's
# -ignore_clock_latency, the -datapath_only of other tools), so that the
# payload has settled before the level that qualifies it is seen. Clock
# groups are not declared, because they would leave these paths untimed.
# Hold is not checked across, because the clocks have no phase relation.
if {[llength [get_ports -quiet pclk]]} {
  create_clock -name pclk -period $period [get_ports pclk]
  lappend clock_ports [get_ports pclk]
  foreach {launch capture} {pclk clk clk pclk} {
    set_max_delay -ignore_clock_latency -from [get_clocks $launch] -to [get_clocks $capture] $period
    set_false_path -hold -from [get_clocks $launch] -to [get_clocks $capture]
  }
}

# The ring stop's injection ports share the names of the cluster port, so
# they are told apart by the ring link ports. A ring channel alone (the
# stop's units) names its injection and ejection ports without the lane.
# Class: clock, arrival in, arrival out (driving side of an output), port
# names. An input's maximum delay is its arrival, and an output's maximum
# delay is the period less the arrival that the loading side expects.
set injection_data {}
set injection_ready {}
set ejection {}
if {[llength [get_ports -quiet s_cw_ctrl_slot*]]} {
  set injection_data {s_*_valid s_*_flit}
  set injection_ready {s_*_ready}
}
if {[llength [get_ports -quiet s_cw_slot*]]} {
  set injection_data {s_valid s_flit}
  set injection_ready {s_ready}
  set ejection {m_valid m_flit}
}
# The bridge's write buffer RAM on its own (a zl2_ram_1r1w) keeps the
# wrapper's port names, so they are classed only when a unit has waddr.
set buffer_write {}
set buffer_write_addr {}
if {[llength [get_ports -quiet waddr]]} {
  set buffer_write {we wdata}
  set buffer_write_addr {waddr}
}
set port_classes [subst -nocommands {
  {clk 500 1250 {rst_n init_done}}
  {pclk 500 {} {presetn}}
  {clk 400 400 {s_cw_* s_ccw_* m_cw_* m_ccw_*}}
  {clk 1100 1100 {$ejection s_ring_ctrl_* s_ring_data_* m_ctrl_* m_data_* s_write_arrive s_arrive_bank
    s_data_flit s_data_header $buffer_write}}
  {clk 1500 1500 {m_buffer_write_addr $buffer_write_addr}}
  {clk 1250 1250 {$injection_data m_ring_*_valid m_ring_*_flit}}
  {clk 1000 1000 {$injection_ready m_ring_*_ready}}
  {clk 750 1750 {s_req_* m_rsp_* m_rdat_* m_snp_* s_srsp_* s_wdat_* s_hint_*}}
  {clk 750 1750 {m_axi_* irq}}
  {pclk 750 1750 {s_apb_*}}
  {clk 1000 1000 {m_sb_* s_sb_* cfg_* m_pin_* s_pin_* m_query_* s_query_* m_maint_* s_maint_*
    m_err_* s_err_* m_pin_done_* s_pin_done_* m_maint_done_* s_maint_done_*}}
  {clk 1250 1250 {mig_running arb_* load load_vector prox_* m_acc_*}}
}]

# Every other port joins two units of a bank, an agent or the bridge's write
# path. Such a link arrives at internal_arrival, unless internal_links gives
# it its own arrival. A row there names both ends of the link (module and
# port pattern), so the two units always take the same figure.
set internal_arrival 1250
set internal_links {
  {500 {zl2_tracker handoff zl2_fill_buffer handoff}}
  {150 {zl2_tracker wb_core zl2_tracker wb_txn}}
  {250 {zl2_bank_landing wr_beat zl2_bank_landing wr_core zl2_bank_landing wr_snoop}}
  {800 {zl2_tracker wb_match zl2_tracker wb_index}}
  {850 {zl2_bank_landing wr_valid zl2_bank_landing wr_index}}
  {450 {zl2_tagdir_pipe trk_look_set zl2_tagdir_pipe trk_look_tag zl2_tagdir_pipe trk_look_lane
    zl2_tracker look_set zl2_tracker look_tag zl2_tracker look_lane}}
  {250 {zl2_tagdir_pipe trk_busy_set zl2_tracker busy_set}}
  {250 {zl2_tagdir_egress snoop_credit zl2_tracker snoop_credit zl2_evict snoop_credit}}
  {250 {zl2_tracker ack_* zl2_evict ack_core}}
  {2000 {zl2_tracker lock_busy zl2_evict lock_busy}}
  {300 {zl2_mig fc_valid zl2_heat fc_valid}}
  {250 {zl2_mig_xfer park_ready zl2_bank_ingress park_room zl2_tagdir_pipe park_ready}}
  {400 {zl2_mem_write_control s_read_line}}
  {1800 {zl2_mem_write_control m_read_hold}}
  {2000 {zl2_mem_write_control m_write_error zl2_mem_write_control m_write_error_addr}}
}

# Reasons, in the order of the classes above:
# - Resets come from the chip's reset synchronizer flop over a wire to the
#   unit, and the buffer tree after the port is the unit's own. An agent's
#   or the register block's init_done comes from zl2_top's own flop, and a
#   bank's init_done goes through the AND of all banks into that flop.
# - Ring slots go from one stop's hop register straight to the next stop,
#   so they arrive after clock-to-Q and one stop pitch of repeated wire.
# - Ejection flits leave the stop through its bypass and ejection select,
#   combinational from the slot inputs, so they arrive after the slot (400)
#   and that select. The agent, bank or bridge registers them in its
#   ingress. The bridge's write unit takes the data ejection through the
#   bridge's source decode alone (s_write_arrive, s_arrive_bank,
#   s_data_flit). Its slot control takes the flit headers and its write
#   buffer RAMs the write enable and payload (we, wdata) from the same
#   decode.
# - A write buffer RAM's write address is the ejected flit's bank and that
#   bank's fill half, one select in the slot control after the ejection.
#   The fill half also feeds the slot state, so the port shares a buffer
#   tree of about 30 loads (280 ps before placement). We give the control
#   400 ps for it and leave 1000 ps for the RAM's row decode and write
#   enables, which took 260 ps before placement.
# - Injection valid and flit come from the agent's, bank's or bridge's lane
#   arbiter and are loaded into the stop's two-entry injection queue, so we
#   split the cycle in half.
# - Injection ready is the stop's queue state gated by the reset, and it
#   drives the unit's lane arbiter and queue pop.
# - The cluster port is driven and loaded by the cores' L1 controllers
#   outside the block. We give each side 30 percent of the cycle, the same
#   share as make synth, and the remaining 70 percent to the agent.
# - The AXI masters and the interrupt face the SoC interconnect and the
#   interrupt controller, with the same 30 percent share outside.
# - The APB port faces the SoC's APB bridge, also with 30 percent outside.
# - The side-band, configuration, pin, query, maintenance and error links
#   run between the register block and every bank across the die. Both
#   ends register them, so most of the budget goes to the wire.
# - Migration arbitration, load, proximity and access-event links run
#   between a bank and the top-level arbiter and proximity table, with logic
#   at both ends, so we split the cycle in half.
# - Every other port joins two units of a bank, an agent or the bridge's
#   write path. Paths there run through several units in one cycle, and
#   only the assembled block knows how much of the cycle each end takes, so
#   a link without a row of its own is split in half. The bank, agent and
#   bridge runs of make synth time the paths that cross units.
# - The tracker's handoff flags are a decode of its entry states, and the
#   fill buffer's offer takes them with its candidate check.
# - A data flit is landed and completed in the cycle after the tag block's
#   data register. The core and transaction that the tracker's writeback
#   lookup takes are plain fields of that register (150). The landing
#   buffer's fields take 250, with the op compare. The lookup compares the
#   two fields with every entry and must answer by 800, 550 ps after the
#   allowance (509 ps before placement). The match
#   goes through the tag block's route select, two gates that we give
#   50 ps, so the landing write arrives at 850. The landing buffer then has
#   300 ps for its completion, which must settle at the half split, where
#   the tracker and the fill buffer take it.
# - Stage C asks the tracker for its line from the stage registers through
#   the lane select (look_set, look_tag, look_lane). The select drives a
#   large buffer tree, and the pipe settles the request at 436 ps before
#   placement, so it arrives at 450. The answer keeps the half split,
#   because the pipe's decision takes about 1,120 ps after the answer (from
#   look_kind to the new tag word register), so it can take the answer no
#   later than about 1,270. The tracker's entry compare and select take
#   782 ps, so its look answer fails by about 80 ps before placement. No
#   split of this cycle fits both ends.
# - The busy-way lookup's sets (busy_set) are the registered sets of
#   stage B, which the pipe must settle by 250, and the pipe registers the
#   answer at the half split.
# - The egress's snoop credit flags are its credit counters compared with
#   zero. The tracker and the eviction buffer pick a snoop with them, which
#   the egress loads at the half split.
# - An ack's core and transaction are fields of the tag block's control
#   register, and its valid and kind (ack_valid, ack_comp) add the op
#   compare, so they arrive at 250. The tracker retires the acked entry by
#   the half split.
# - The tracker's and the eviction buffer's lock_busy go through an OR and
#   an AND into a register of the tag block, so they may settle at 2000.
# - The swap engine's frame choice request (fc_valid) is a decode of its
#   destination state and a sent flag, and the counters hold pq_ready low
#   for it in the same cycle.
# - The mover's park room (park_ready) is the park buffer's room flop ANDed
#   with a decode of the lock state. The request slots make m_park_valid
#   from it with one gate, and a half split leaves that gate less than the
#   allowance. The mover must settle it by 250, and the pipe takes it at the
#   same arrival.
# - The bridge's read queue head (s_read_line) is a read of the queue's
#   flops, and the write path compares it with every write slot to make
#   m_read_hold, which gates the read issue and the loads it enables in the
#   bridge. We give the head 400 ps, the bridge 600 ps after the allowance
#   for the issue, and the compare the rest.
# - A write error (m_write_error and its address) is the AXI write response
#   with its ID's slot address, and the bridge only registers it for the
#   error report, so it may settle at 2000.

# Tracker queue

# The tracker's busy vector is a decode of its entry states. The request
# slots count its free entries and compare the count with their promises
# to make tracker_spare, which the tag block ANDs into the tracker's free
# flag for stage C at the half split.
lappend internal_links {200 {zl2_tracker busy zl2_bank_ingress tracker_busy}}

# Agent units

# Install slot picked from the lookups' own flops
lappend internal_links {700 {zl2_agent_lookup install_pending zl2_agent_lookup install_core
  zl2_agent_lookup install_page zl2_agent_lookup install_cpn zl2_agent_remap install_core
  zl2_agent_remap install_page zl2_agent_remap install_cpn}}
# The glue compares the install core with a retry's core, and the lookups
# turn the hold into install_valid in the same cycle
lappend internal_links {900 {zl2_agent_lookup install_hold}}
# Flags read only by the agent's bound checker
lappend internal_links {2400 {zl2_agent_lookup fill_unexpected zl2_agent_snoop slot_overflow
  zl2_agent_snoop answer_unexpected zl2_agent_table event_unexpected zl2_agent_table data_unexpected
  zl2_agent_table writeback_unexpected zl2_agent_table credit_overflow zl2_agent_rdata beat_unexpected
  zl2_agent_rdata buffer_overflow}}
# The cluster port's write-data ID, driven by the L1 at 750 like the rest
lappend internal_links {750 {zl2_agent_snoop data_tracker zl2_agent_table writeback_entry}}
# Write-data header read by that ID, which the agent registers with the
# first beat at 512 bits after its kind select (50 ps)
lappend internal_links {2300 {zl2_agent_snoop data_dst zl2_agent_snoop data_core
  zl2_agent_snoop data_txn zl2_agent_snoop data_addr zl2_agent_snoop data_cpn
  zl2_agent_table writeback_dst zl2_agent_table writeback_addr zl2_agent_table writeback_cpn}}
# Lookup slot flops and a state decode
lappend internal_links {300 {zl2_agent_lookup pending zl2_agent_lookup pending_page
  zl2_agent_lookup pending_core zl2_agent_table lookup_pending zl2_agent_table lookup_page
  zl2_agent_table lookup_core}}
# The table's age pick (about 690 ps) ends in the lookups' slot state alone
lappend internal_links {1900 {zl2_agent_table lookup_issued zl2_agent_lookup issued}}
# The glue's yield flop, which holds requests and grants retried lookups
lappend internal_links {150 {zl2_agent_table request_hold zl2_agent_table relookup_ready}}
# The cluster port's request page and core, wired straight to the caches
lappend internal_links {750 {zl2_agent_remap lookup_page zl2_agent_remap lookup_core}}
# A hit adds no cycle, so the cache answer and the table's credit check and
# injection load share the cycle after the allowance
lappend internal_links {1700 {zl2_agent_remap lookup_cpn zl2_agent_table request_cpn}}
# A retried entry's page, read from the table by its registered index
lappend internal_links {650 {zl2_agent_table relookup_page zl2_agent_table relookup_core}}
# That page or the hint register, through the glue's select
lappend internal_links {700 {zl2_agent_remap second_page zl2_agent_remap second_core}}
# The map queue heads and the yield flop, through the glue's select
lappend internal_links {250 {zl2_agent_remap update_select zl2_agent_remap update_page}}
# Install slot pending and not held by a retry of its core
lappend internal_links {800 {zl2_agent_remap install_probe}}
# The second port's answer ends in the table's CPN, and its hit in the
# lookups' hint filter and slot loads (about 290 ps)
lappend internal_links {2100 {zl2_agent_remap second_cpn zl2_agent_table relookup_cpn}}
lappend internal_links {2050 {zl2_agent_remap second_hit zl2_agent_lookup hint_hit}}

# Remap port readies. The remap turns the tag pipe's lk_valid into fwd_ready
# and inv_ready in the same cycle, so both settle late. The MSHR only loads
# fwd_ready into its lookup request flop. The eviction buffer pushes its
# inverse order queue and sets the entry's sent flag with inv_ready, which
# needs a few gates more.
lappend internal_links {2000 {zl2_remap fwd_ready zl2_mshr fwd_ready}}
lappend internal_links {1800 {zl2_remap inv_ready zl2_evict inv_ready}}

# Placement move request. zl2_place drives mv_valid straight from its flop,
# so the swap engine can take it early and answer mv_ready by the half split.
lappend internal_links {150 {zl2_place mv_valid zl2_mig mv_valid}}

# Eviction buffer links

# Inverse answer, from the remap's flops into the release and the error report
lappend internal_links {250 {zl2_remap inv_rsp_* zl2_evict inv_rsp_*}}

# Line lookup from stage C's registers without the tracker's lane select
lappend internal_links {450 {zl2_tagdir_pipe ev_look_set zl2_tagdir_pipe ev_look_tag
  zl2_evict look_set zl2_evict look_tag}}

# Write acks, decoded from the tag block's control register like the other acks
lappend internal_links {250 {zl2_evict wr_ack_*}}

# Maintenance release, 475 ps after the acks, into the tracker and zl2_maint
lappend internal_links {1100 {zl2_evict wake_* zl2_evict maint_done_* zl2_tracker wake_*
  zl2_maint ev_valid zl2_maint ev_written zl2_maint ev_cause}}

# Error valid, turned into holds at the half split by the tag block's select
lappend internal_links {1000 {zl2_evict m_err_valid}}

# Error cause and address, through two selects into the bank's error register
lappend internal_links {2000 {zl2_evict m_err_cause zl2_evict m_err_addr}}

# A link row wins over the port classes, because a few ports inside a bank
# carry a class name (zl2_evict's m_err_*) but join two units of the bank.
proc delay_class {name} {
  global port_classes internal_arrival internal_links link_wire
  set base [regsub {\[[0-9]+\]$} $name {}]
  set arrival {}
  foreach link $internal_links {
    foreach {module pattern} [lindex $link 1] {
      if {$module == [current_design] && [string match $pattern $base]} {
        set arrival [lindex $link 0]
      }
    }
  }
  if {$arrival != {}} {
    return [list clk [expr {$arrival + $link_wire}] $arrival]
  }
  foreach class $port_classes {
    foreach pattern [lindex $class 3] {
      if {[string match $pattern $base]} {
        return $class
      }
    }
  }
  return [list clk [expr {$internal_arrival + $link_wire}] $internal_arrival]
}

# A RAM macro's clock pin is no reference, because the tree reaches it at
# another latency than the flops (212 ps against the flops' own in
# bank_landing), so we take the first flop.
proc reference_pin {clock} {
  global reference_pins
  if {![info exists reference_pins($clock)]} {
    foreach pin [all_registers -clock $clock -clock_pins] {
      if {![string match fake* [get_property [get_cells -of_objects $pin] ref_name]]} {
        set reference_pins($clock) $pin
        break
      }
    }
    if {![info exists reference_pins($clock)]} {
      error "no flop on clock $clock to take port delays from"
    }
  }
  return $reference_pins($clock)
}

foreach port [all_inputs] {
  if {[lsearch -exact $clock_ports $port] >= 0} {
    continue
  }
  lassign [delay_class [get_full_name $port]] clock arrival_in
  set pin [reference_pin $clock]
  set_input_delay -max $arrival_in -clock $clock -reference_pin $pin $port
  set_input_delay -min $clock_q_min -clock $clock -reference_pin $pin $port
}

foreach port [all_outputs] {
  lassign [delay_class [get_full_name $port]] clock arrival_in arrival_out
  if {$arrival_out == {}} {
    error "output [get_full_name $port] is in an input-only class"
  }
  set pin [reference_pin $clock]
  set_output_delay -max [expr {$period - $arrival_out}] -clock $clock -reference_pin $pin $port
  set_output_delay -min [expr {-$flop_hold}] -clock $clock -reference_pin $pin $port
}

# Identity ports (bank_id, cluster_id, stop_id) are tied to constants in
# zl2_top and never change after reset, so no path starts at them. We use a
# false path and not set_case_analysis, because the one laid-out unit is
# placed for every bank, cluster or stop number and must meet timing for all
# of them.
set identity_ports [get_ports -quiet {bank_id* cluster_id* stop_id*}]
if {[llength $identity_ports]} {
  set_false_path -from $identity_ports
}
