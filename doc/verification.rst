Zarasai-L2 verification plan
============================

Every unit has a cocotb bench on Verilator that drives its ports against a
Python model of the unit, with the unit's checkers from dv/sva bound to it.
The top-level tests drive zl2_top from its ports only, with Python L1
models for the cores, AXI RAMs for memory and an APB driver, and check every
answer against a reference model written from the interface specification.
SymbiYosys proves at reduced sizes what simulation misses most easily, and
the rumur models check the ring protocol (Protocol models). Coverage, cover
points and mutants show how much of the RTL the tests see.

====================================== ============================= ===============================
what                                   where                         make target
====================================== ============================= ===============================
unit benches, storage check            dv/unit                       ``make test``
top-level tests, reference model       dv/top, dv/model              ``make test``, ``make test-long``
bound checkers                         dv/sva                        every bench that binds them
formal proofs                          dv/formal                     ``make formal``, ``formal-NAME``
protocol models                        models                        ``make model``
line and branch coverage, cover points dv/coverage_exclusions.txt    ``make coverage``
mutants                                dv/mutants.tsv                ``make mutants``
local share of hits with migration     dv/top/test_perf_migration.py ``make perf-migration``
reset from X on the layout netlists    dv/netlist                    ``make netlist``
====================================== ============================= ===============================

Every Verilator simulation starts from a random initial state
(``--x-initial unique``, ``+verilator+rand+reset+2``, seeded by the entry's
seed) with its assertions on. Measured figures go in the README (Measured
results), and failing entries are listed in Known issues (Failing tests).

Running the tests
-----------------

Each bench is a pytest entry that runs a group of cocotb tests in one
simulation. dv/zl2_sim.py builds every configuration once into its own
folder under build/sim, keyed by its sources, parameters and arguments.
``make test`` runs the entries that CI runs, and ``make test-long`` adds the
long entries, which run only with ZL2_SLOW=1 (Continuous integration). One
entry, or some tests of it, can be run with pytest:

.. code-block:: sh

   python3 -m pytest -q dv/unit/bank/test_zl2_bank.py::test_zl2_bank_half_ring_small
   ZL2_TESTCASES=test_upgrade,test_registers \
       python3 -m pytest -q dv/top/test_top.py::test_top_small
   ZL2_BUILD=$PWD/build/dv ZL2_SLOW=1 \
       python3 -m pytest -q dv/top/test_top.py -k "test_top_sweep and b8_64k_w512"

=================== ===============================================================
variable            effect
=================== ===============================================================
ZL2_BUILD           build root (build/sim), an absolute path because the cocotb
                    runner refuses a relative results file
ZL2_SLOW            1 runs the long entries as well
ZL2_TESTCASES       comma-separated cocotb tests that replace the entry's own
ZL2_BUILD_JOBS      compile jobs of one model (2)
ZL2_COVERAGE        1 builds with line and branch coverage, as ``make test`` does
ZL2_SCALE           stretches the operation and cycle counts of a top-level test
ZL2_LATENCY_DUMP    1 writes every request of the latency passes to a JSON file
ZL2_THROUGHPUT_BANK bank that test_bank_throughput streams to (0)
=================== ===============================================================

A top-level run writes its cover points to coverage_<test>.yml and its
figures to figures_<test>.json in the entry's folder, and every build and
run adds its times to build/sim/timing.tsv.

Configurations and seeds
------------------------

A unit entry names its parameters in its id, for example
test_zl2_remap[4-512-3] for 4 banks, 512 remap entries and bank 3. The
top-level entries use these configurations.

============================ ========= ========== =========== =============
name                         NUM_BANKS BANK_BYTES RING_DATA_W REMAP_ENTRIES
============================ ========= ========== =========== =============
b4_64k, b4_64k_w256          4         65536      512, 256    128
b4_256k_remap128             4         262144     512         128
b8_256k, b8_256k_w256        8         262144     512, 256    512
b8_64k_w512                  8         65536      512         128
b16_64k_w256, b16_64k_w512   16        65536      256, 512    128
full                         16        2097152    512         1024
============================ ========= ========== =========== =============

Every b4_64k entry runs on the one model that test_top_small builds. An
entry fixes its cocotb seed (ZL2_SEED, in parentheses below), which also
seeds the initial state, and the random tests take theirs from ZL2_SEEDS
and ZL2_MIGRATION_SEEDS. A random seed of the default entry is 400
operations long, and the long entries stretch theirs with ZL2_SCALE.

Unit benches
------------

Each bench checks its unit every cycle against its model, with random
backpressure on every handshake and resets in mid-traffic. Entries marked
long run only in ``make test-long``.

* dv/unit/common has the entries test_common_fifo, test_common_plru16,
  test_common_ram_sp, test_common_ram_1r1w, test_common_rr_arb,
  test_common_secded and test_common_sync, with the tests
  fifo_random_traffic, plru_random_states, plru_sequences, ram_sp_random,
  ram_1r1w_random, arb_random_requests, arb_fairness,
  secded_single_and_double and sync_latency.
* dv/unit/ring runs test_ring[4-256] and [16-512], and long [4-512],
  [8-256], [8-512] and [16-256], with test_zero_load_latency,
  test_lane_priority, test_random_traffic, test_starvation,
  test_bypass_starvation, test_far_saturation and test_mixed_saturation.
* dv/unit/agent runs test_zl2_agent[4-256-1] and [16-512-2], and long
  [4-512-0] and [16-256-5], with zero_load_latency, credits_and_blocking,
  remap_lookups_and_map_updates, retry_uses_current_mapping,
  snoops_per_bank, stray_snoop_answers, random_backpressure,
  random_with_resets and random_heavy_load.
* dv/unit/bank runs zl2_bank_tb in test_zl2_bank_full_ring (16 banks of 128
  KiB) and twelve of its tests in test_zl2_bank_half_ring_small (4 banks of
  64 KiB at 256 bits). Its tests are random_traffic,
  random_traffic_own_mshr, own_home_miss_burst, access_events,
  upgrades_and_writebacks, writeback_races_snoop, back_to_back_hits,
  fill_credit_deadlock, forward_queue_full, reset_mid_traffic,
  one_cycle_reset, fill_errors, refused_fill, writeback_on_open_miss,
  ecc_errors, ecc_repair_response_full, ecc_error_with_dirty_owner,
  ecc_repair_eviction_buffer_full, tag_parity, eviction_buffer_full,
  zero_load_latency, ecc_counted_once, two_errors_one_cycle,
  lost_victims_free_their_entries, one_line_four_cores, full_tracker_turns
  and stale_past_tracker_queue. test_zl2_bank_maint and test_zl2_bank_maint_small run
  zl2_bank_maint_tb on the same two builds, with by_address,
  repeated_clean, miss_in_flight, by_set_and_way, errors, remap_parity,
  ring_commands, under_traffic, full_eviction_buffer, kept_eviction_entry,
  repairs_queued and repair_queue_full. test_zl2_bank_ring_throughput runs
  zl2_bank_ring_tb on the 16-bank build.
* dv/unit/tagdir runs test_zl2_tagdir[8x128k_512] and [16x64k_256], with
  random_with_moved_pages, remap_errors, ecc_on_hits,
  victim_with_sharers_without_address, fill_to_moved_frame,
  victim_without_address, lock_record_count, setway_probe_in_locked_frame,
  the twelve engine_* tests of the line mover's operations and the 13
  lanes_* tests of both issue lanes together, three of them
  (lanes_install_in_lane_d, lanes_install_sub_bank_and_ports and
  lanes_hold_three_events) for installs in lane D.
* dv/unit/data runs test_zl2_data[65536] and [262144], with random_traffic,
  single_bit_scrub, scrub_queue_limits, double_bit_flag,
  two_subbanks_one_cycle, same_subbank_conflict_assertion,
  both_lanes_random and lane_e_poisoned_not_counted.
* dv/unit/mshr runs test_zl2_mshr[512] and [256], with random_traffic,
  heavy_merging and full_mshr.
* dv/unit/remap runs test_zl2_remap[2-128-1], [4-512-3] and [16-1024-14],
  and long [2-1024-0] and [16-128-5], with random_traffic,
  parity_quarantine, pin_and_full_set, empty_frame,
  homing_victims_skip_pinned_pages, swaps_keep_tables_symmetric,
  phantom_frames_never_victims, table_change_under_lookups and
  homing_victims_skip_remote_pins.
* dv/unit/mem runs test_zl2_mem[b16_w512] and [b4_w256], and long
  [b8_w512], with test_read_after_write_hold, test_read_passes_held_read,
  test_random_traffic, test_saturation, test_maintenance_writes and
  test_error_count.
* dv/unit/csr runs test_zl2_csr[b16_fast_clk] (clk 2.5 ns, pclk 7.3 ns)
  and [b4_fast_pclk] (clk 11.7 ns, pclk 3.1 ns), with
  test_registers_through_apb_master, test_unmapped_addresses,
  test_error_log_and_irq, test_two_events_of_one_bank,
  test_clk_reset_alone, test_pclk_reset_alone, test_random_mix,
  test_short_clk_reset, test_pins_and_queries, test_pclk_reset_during_pin,
  test_map_query_cut_by_pclk_reset, test_maintenance_commands,
  test_maintenance_pclk_reset, test_maintenance_clk_reset,
  test_clk_reset_meets_back_to_back, test_clk_reset_after_answer,
  test_second_clk_reset_after_short_one (not at [b4_fast_pclk]),
  test_one_cycle_clk_reset_in_wait, test_presetn_pulse_in_clk_reset_window
  and test_clk_reset_random_traffic. [b16_equal_clocks] (2.5 ns on both),
  [b4_slow_pclk] (clk 1 ns, pclk 37 ns) and [b16_slow_clk] (clk 37 ns,
  pclk 1 ns) run the last five alone, without the second-reset test where
  pclk is much faster, because there an access fails while the short reset
  still lasts.

  The clk reset tests check every answer against a model of the registers,
  every wait against the rules of the interface specification (Clocks and
  resets), and every side-band request and cfg change against the accesses
  open at the time. A write that ends with PSLVERR may show only when a clk
  reset fell after it got there. An access may fail for a clk reset until
  13 pclk and 9 clk cycles after the later of rst_n and presetn rising, or
  4 pclk and 3 clk cycles after init_done rises, which is the
  specification's window with a cycle of each clock for the setup phase and
  for the bench driving on the falling edge. The first access after each
  window must be served, within the wait of an access far from any reset.
  Each test also fails when too few of its rounds met the case it aims at.
* dv/unit/heat runs test_zl2_heat[16-2097152-5] and [4-65536-1], and long
  [8-262144-6], with phantom_frames, pinned_phantom_frame_not_chosen,
  lru_frame_choice, pinned_entries, solo_threshold, sharer_threshold,
  local_requests, back_to_back, entry_move, parity_errors, random_streams,
  commands_under_full_access_rate and pin_query.
* dv/unit/place runs test_zl2_place[16-2097152] and [4-65536], and long
  [8-262144], with solo_least_loaded, shared_candidates,
  proximity_examples, shared_lookup_contention, backpressure_and_drops and
  random_triggers.
* dv/unit/mig runs test_zl2_mig (the swap engines of four banks) with pins,
  pin_of_page_leaving_for_empty_frame, random_moves,
  partner_stream_outlasts_unlock, stream_starts_at_lock, reset_mid_swap,
  homing_swap, empty_frames and homing_skips_remote_pin, and
  test_zl2_mig_arb[4] and [16], and long [8], with random_permits,
  shared_links, rate_cap_and_enable and claimed_bank.
* dv/unit/xfer runs two line movers with models of their banks in
  test_zl2_mig_xfer[4x64k_256] and [16x128k_512], with
  swap_into_empty_frame, swap_two_banks, swaps_back_to_back,
  swap_under_backpressure, swap_late_line_and_errors,
  swap_records_at_both_ends, reserve_waits_for_record_store,
  swap_ends_before_eviction_acks, swap_parity_quarantine, swap_one_bank,
  swap_one_bank_under_backpressure, swap_one_bank_quarantine_and_late_line,
  swap_one_bank_two_ports, swap_one_bank_second_port_never_ready,
  scan_quarantine_and_abort and reset_mid_stream.
* dv/unit/storage runs test_storage_within_limit[full], [migration] and
  [pnr] and test_storage_sweep at six corners. Icarus evaluates the table
  sizes from the RTL's definitions, and a bank's forward, inverse and
  counter tables with its share of the proximity table must stay within 3
  percent of its SRAM.
* dv/netlist runs test_reset_from_x[<unit>] in ``make netlist`` only. Its
  test reset_from_x holds a make pnr netlist's inputs at zero and its resets
  low for 16 cycles, and then every valid, ready, pslverr and irq output
  must be known for 32 cycles.

The RAM models give read data only in the cycle after the read and a
changed word after it, so a late use of read data fails. No requester of the
round-robin arbiter may wait more than N-1 accepts. The register bench
takes its expected values from the register model, and the banks it does
not ask drive noise on their answers. In the bridge bench the memory returns
due B responses in random order. A maintenance write's WR_ACK must wait for
its B response and carry its result in aux[2], and a plain write's leaves
once its last beat is in. Every AXI error on R or B must show as one error
event in the next cycle, a read error first. A read may reach AR ahead of
the oldest waiting read only if it is the next one and their lines differ,
which the checker asserts for the parked read too (a_pass_other_line). In
test_read_passes_held_read the memory holds a write's B response for 200
cycles, and a read of another line sent two cycles after a read held behind
that write must be answered within 40 cycles, before the held read reaches
AR. In the random traffic at least one read must pass a held read. The
arbiter bench's claimed_bank keeps one bank claimed while every other bank
asks for a swap with it. The claimed bank's own permit must follow within
NUM_BANKS + 3 bench cycles of the end of the swap that held it, and at
sixteen banks a claim must keep the slot that the first of four releases
frees.

Top-level testbench
-------------------

The bench runs one cycle loop on clk. At each edge it samples every port,
updates the L1 models and the reference model, and drives the next cycle's
inputs. When a snoop and a grant of one line to one core first show in the
same cycle, the snoop is taken as the earlier.

Each cluster has two L1 models, fully associative MESI caches of 5 to 32
lines with a writeback buffer. A load is sent as read shared, a store as
read unique from I or upgrade from S, and a store to E turns the line to M
silently. A victim in M is written back and one in S or E is dropped. The
L1s keep the cluster rules of the interface specification (Coherence at the
cluster port). A snoop changes the core's state when it is shown and is
answered 0 to 6 cycles after it was taken, never waiting for the core's own
requests. A core has at most one request per line, and none while its
writeback of the line is unanswered. Writeback and snoop data go out as two
beats in order.

Ready is held back on rdat, rsp and snp in 20 percent of cycles, valid on
req and wdat comes after random gaps, and the AXI RAMs stall all five
channels at random. A RAM can answer the next access of a line with SLVERR,
and Bench.hold_read_data holds back all read data while addresses are still
taken.

No port can inject a RAM error, so a test places one in the bank's arrays
through the signals that dv/top/zl2_top_bench.vlt makes public. A data
error flips one or two bits of the first code word in every way of the
line's set, a tag parity error flips a tag bit of the way that holds the
line's frame, and a forward-table error flips a bit in each entry of the
page's forward set. An inverse-table error goes into the rows that the
page's pin wrote, found by comparing the RAM before and after the pin.

Reference model
---------------

The model (dv/model) keeps for every line its latest value and every core's
state: I, S, E, M, W (dirty in the writeback buffer and still the owner) or
D (in the writeback buffer after a snoop took the data). Lines are keyed by
OS address, so the checks hold while pages move.

========================= =====================================================
event                     checks
========================= =====================================================
first read-data beat      the state suits the request, an upgrade gets data only
                          after the core lost its copy, E and M only with no
                          other holder, S only with no other owner (none of
                          this on a beat with the error flag)
last read-data beat       the latest value, and m_rdat_err exactly for an
                          injected error (also on a request merged into the
                          failed miss) or a poisoned line
upgrade grant             the core still holds S and no other core holds the line
writeback go or ack       go only while the core owns the line, ack only after a
                          snoop took the data
snoop                     no grant of the line to the core in progress, a
                          downgrade only to the owner, nothing to a core whose
                          last answer for the line carried the error flag
state change              one owner (E, M or W) alone, or any number of S
AXI read or write address no core holds the line (inclusion), and no read of a
                          line whose write waits for its response
AXI write data            the latest value
AXI attributes            line-aligned INCR of two 32-byte beats, AxCACHE
                          4'b0011, no lock, prot or qos, WSTRB all ones, the
                          bridge chosen by PA[12]
end of test               every request completed, every line reads back
========================= =====================================================

A valid on rsp, rdat or snp must hold with a stable payload until taken,
rdat sends exactly two beats, and from the second cycle of a clk reset
every cluster ready and AXI valid is low. A cycle watchdog ends every test,
and a request watchdog fails any request older than 20,000 cycles. For the
maintenance tests the model keeps the poisoned lines, which must be read
with m_rdat_err and written to memory only as they are. WRITTEN must be set
when the latest value differs from memory, and only when some copy may be
dirty.

dv/model/registers.py holds the registers' reset values, field masks and a
model of a maintenance command. dv/model/heat.py predicts when a counter
entry's trigger fires (architecture description, Counter table and
placement), dv/model/page_map.py keeps the page maps (Page migration), and
dv/model/traffic.py plans the latency traffic. Their own tests feed them
hand-written sequences: dv/model/test_model.py (geometry, page maps, legal
sequences, the test_reject_* cases that the model must refuse, and poisoned
and quarantined lines), test_page_map.py, test_heat.py and test_traffic.py.

Top-level tests
---------------

The tests are in the dv/top/zl2_*_tests.py modules, and the entries of
dv/top/test_top*.py run them in groups on b4_64k in ``make test`` unless
noted.

============================= ========================= ========================================
entry of dv/top/test_top.py   configuration             tests (seed)
============================= ========================= ========================================
test_top_small                b4_64k                    the demand-path tests but test_latency and
                                                        test_bank_throughput, test_random_traffic
                                                        seed 1 (11)
test_top_small_more_seeds     b4_64k                    long, test_random_traffic seed 2 (11)
test_top_small_long           b4_64k                    long, as test_top_small four times
                                                        longer, seeds 3 to 5 (12)
test_top_sweep                b4_256k_remap128, and     test_two_home_banks,
                              long b8_256k_w256,        test_second_miss_races_fill,
                              b8_64k_w512, b16_64k_w256 test_evict_and_reread, test_random_traffic
                                                        seeds 6 and 7, twice as long (51)
test_top_sweep_migration      the above and             test_random_pins seed 6,
                              b16_64k_w512              test_random_migration seed 7 (52)
test_top_disjoint_swaps       b8_256k_w256              long, test_disjoint_swaps (53)
test_top_bank_throughput      b16_64k_w512              long, test_bank_throughput,
                                                        test_latency (61)
test_top_latency_full         full                      long, test_latency (71)
test_top_bank_throughput_full full                      long, test_bank_throughput at bank 5 (72)
============================= ========================= ========================================

Demand path
~~~~~~~~~~~

The tests of dv/top/zl2_top_tests.py.

==================================== ==========================================
test                                 checks
==================================== ==========================================
test_read_miss_then_hit              one AXI read and E, then hits after a
                                     silent drop
test_read_shared_two_cores           E to the first reader, then S to both
test_read_unique_invalidates_sharers every sharer invalidated before M
test_upgrade                         an upgrade granted on rsp
test_upgrade_after_losing_copy       two upgrades 0 to 3 cycles apart, the
                                     loser gets M with data
test_writeback_races_snoop           a writeback meets another core 0 to 7
                                     cycles apart
test_eviction_back_invalidate        16 M lines of four cores in one set, then
                                     32 more lines through it
test_axi_read_error                  m_rdat_err, IRQ_STATUS bit 3, ERR_INFO
                                     and ERR_ADDR, and a refetch
test_axi_write_error                 IRQ_STATUS bit 4, ERR_INFO bank 16 and
                                     cause 4
test_registers                       IDs, reset values, field masks and
                                     PSLVERR on unmapped addresses
test_random_traffic                  every core over three lines of six pages
                                     per bank, colliding in every set
test_clk_reset_mid_traffic           clk reset alone, PSLVERR during it, a
                                     request held from reset served after init
test_pclk_reset_mid_access           pclk reset in an APB read, clk-domain
                                     registers kept
test_latency                         zero-load hit in at most 12 cycles at the
                                     core's stop and 28 at the farthest bank
test_bank_throughput                 every core streams hits to one bank, at
                                     least 0.8 served per cycle
test_two_home_banks                  16 requests per core in flight to two
                                     home banks
test_second_miss_races_fill          a second core 0 to 23 cycles after a
                                     miss, beside six other misses
test_evict_and_reread                24 lines per bank stored, evicted and
                                     read, each fill after its write response
==================================== ==========================================

Hazards and cover tests
~~~~~~~~~~~~~~~~~~~~~~~

The hazard tests (dv/top/zl2_hazard_tests.py) run from
dv/top/test_top_hazards.py, and the cover tests (dv/top/zl2_cover_tests.py)
from test_cover_upgrades (dv/top/test_top_cover.py) at seed 91.

* test_exchange_open_misses (test_hazard_exchange_open_misses[seed1] to
  [seed8], b4_64k_w256) holds memory read data while one line index misses
  in two pages that live away from home in banks 0 and 2, then swaps their
  frames with a pin. Each line must be read from memory once, or again only
  after the L2 visibly evicted it. Odd seeds miss on line 0x35 and even ones
  on 0x36, so each bank extracts the line in some seed.
* test_swap_records_meet_full_tracker (test_hazard_full_tracker[seed1] to
  [seed4], [seed10], [seed13]) opens 16 misses on a page of bank 3 that
  lives in bank 1 and 16 more on other pages of bank 3, then pins the page
  home. Memory answers 200 to 600 cycles after the pin, and everything must
  finish within 4,000 cycles.
* test_busy_line_starvation (test_hazard_starvation, a line of bank 2 for
  2,500 cycles, and long test_hazard_starvation_sixteen_cores on
  b16_64k_w512) has every core loop read unique, store and writeback on one
  line. Neither specification bounds how often a busy line goes to others
  while a request waits, so the test allows one grant per other core
  (GRANTS_PER_OTHER_CORE).
* test_tracker_queue_stress (test_top_tracker_queue in
  dv/top/test_top_queue.py, seeds 1 to 3, each at bank seed % 4, entry seed
  94) keeps the tracker of one bank full for 12,000 cycles. Each core holds
  up to 8 requests to three hot lines, drawn 12 times as often as the others,
  and to 72 lines that overflow three sets plus 16 quieter ones, with read
  shared, read unique, upgrades, writebacks and silent drops, and 30 percent
  backpressure on rsp, rdat, snp and every AXI channel. Every request must
  be answered within 6,664 cycles of being taken. We allow 48 requests
  ahead of it (the 16 tracker entries, the bank's 7 other slots in ticket
  order, 3 between the offer and stage C, one grant of the line per other
  slot and 15 earlier requests of its cluster) and its own turn, each
  holding an entry for 136 cycles (two farthest hits, a 16-cycle snoop
  answer and 64 cycles that the bench allows a memory read). More than 20
  requests must be open in half the cycles, and every request kind and a
  memory write must occur. The long entry test_top_tracker_queue_full runs
  seeds 1 and 5 with 16 cores on the full build, where the same sum gives
  13,192 cycles.
* test_upgrade_miss serves an upgrade that meets the eviction of its line as
  a read unique that misses, from both stops. test_upgrade_error answers an
  upgrade to a set with a tag parity error with m_rsp_err.
  test_owner_reads_again gives E again to a core that dropped E silently.

Page migration
~~~~~~~~~~~~~~

The model learns the page maps from the pin and page-query registers. A
pin of page Q to bank D that ends DONE is followed by a MAP_QUERY of Q,
whose frame must lie in bank D and be pinned, and the model then swaps Q
with whatever held that frame, a page or nothing. An unpin must leave the
page in place, and a failed pin must leave it where it was and raise
IRQ_STATUS bit 6. The interface specification does not say whether a page
pinned elsewhere keeps its pin after a failed pin, so the model takes that
flag from the answer. Homing swaps and triggered migrations are not
announced, so the bench waits until STATUS shows no migration, queries every
page it saw move (every page where triggers run) and rebuilds the maps
(PageMap.sync). The answers must give every page one frame and flag exactly
the moved pages, and a page that an answer displaces is queried too.

Before a pin the model names the outcomes it allows (PageMap.pin_outcomes).
Without triggers this is exactly one of DONE, cause 3 for a page pinned
elsewhere, cause 2 when every counter entry of the destination is pinned,
and cause 6 for a forward entry that fails parity. It also allows cause 1
or 4 when triggers run, cause 4 beside DONE once a table set the pin needs
holds 8 live entries (7 in a forward table), and cause 2 beside DONE when
every counter entry of the destination may be valid. The R10 test takes
pages that agree in the 16 bits above the bank bits, so they share a
forward set at every table size.

The tests are in dv/top/zl2_mig_tests.py and zl2_swap_race_tests.py, with
entries in dv/top/test_top_mig.py.

=============================== =================================================================
test                            entry (seed), checks
=============================== =================================================================
test_pin_in_place               test_mig_in_place (20), pins in place, PSLVERR while BUSY, cause 3
                                elsewhere, a pin cut by a clk reset
test_pin_directed               test_mig_pins (21), a page in M, E, S and in the L2 alone pinned
                                to the far bank and back with every L1 state kept
test_pin_same_bank_and_busy     test_mig_pins, a pin in place moves nothing, pins beside triggers
test_partial_frame              test_mig_pins, pages with part of their lines moved twice
test_refill_after_move          test_mig_corners (22), a miss outstanding while its page moves
test_writeback_races_transfer   test_mig_corners, writebacks from 40 cycles before to 300 after
                                the PIN_CMD
test_two_swaps_same_destination test_mig_same_destination (121), triggers and pins aimed at one
                                bank
test_swap_into_occupied_frame   test_mig_occupied_frame (28), the pin takes another page's frame,
                                never a phantom one
test_homing_of_hot_page         test_mig_homing_hot_page (28), a candidate's homing swap before a
                                pin that needs table space
test_random_pins                test_mig_random (23), seeds 1 and 3, and long
                                test_mig_random_more_seeds and test_mig_random_long (seed 2, three
                                times the pins) and test_mig_random_seeds[seed4] and [seed7] to
                                [seed25]. Random pins and unpins with a clk and a pclk reset,
                                every outcome and BANK_CANCELS as predicted, every request to a
                                swapped page within 300 cycles, triggers in seeds that are a
                                multiple of 3
test_random_migration           test_mig_random_triggers (29), seed 4, and long
                                test_mig_random_triggers_more_seeds, seed 5. THRESH, CTRL and
                                RATE_CAP rewritten in twelve periods, BANK_MIGRATIONS never falls
test_pin_beside_trigger         test_mig_pin_beside_trigger (40), a pin of another page of a
                                triggered bank ends within 5,000 cycles
test_pin_of_triggered_page      test_mig_pin_beside_trigger, the same for the triggered page
test_command_after_failed_pin   test_mig_after_failed_pin (41), an unpin or pin right after a
                                cause-3 failure ends DONE
test_clk_reset_mid_swap         test_mig_resets (24), a clk reset 10 to 250 cycles into a pin
                                leaves every page home
test_pclk_reset_during_pin      test_mig_resets, the pin keeps running
test_clk_reset_mid_stream       test_mig_reset_mid_stream (32), a clk reset after 0 to 7 and 16
                                to 47 MIG flits
test_pin_beside_locked_swap     test_mig_pin_beside_lock (33), a pin beside a locked triggered
                                swap
test_unpin_beside_locked_swap   test_mig_unpin_beside_lock (34), an unpin in a locked
                                destination ends DONE
test_disjoint_swaps             test_top_disjoint_swaps, two swaps in disjoint groups of banks
                                lock in the same cycle
test_r10_pinned_not_homed       test_mig_tables (26), a page pinned away from home is never sent
                                home, and the ninth pinned mapping of a set fails with cause 4
test_homing_skips_remote_pin    test_mig_homing_remote_pin (26), a page pinned into another
                                page's own frame keeps it while that page's forward set fills
test_r12_inverse_set_full       long test_mig_tables_inverse_full (26), a full inverse set
                                refuses a pin, which ends DONE within three retries
=============================== =================================================================

The cover point top.pin.outcome counts every pin of these tests, the swap
error tests and the parity, cancel and reset tests by outcome.

Swap errors
~~~~~~~~~~~

The tests of dv/top/zl2_swap_error_tests.py (entries in
dv/top/test_top_swap_errors.py) place errors in the two banks of a pinned
swap and predict every counter, cause and answer.

============================= =================================================================
test                          entry (seed), checks
============================= =================================================================
test_corrected_both_banks     test_swap_ecc_corrected (81), single-bit errors in every kind of
                              line of both frames are corrected and counted
test_uncorrectable_source     test_swap_ecc_uncorrectable (81), double-bit errors in the pinned
                              page, where dirty lines arrive poisoned and clean ones are read
                              again
test_uncorrectable_partner    test_swap_ecc_uncorrectable, the same in the partner frame
test_tag_parity_source        test_swap_parity (82), a tag bit flipped while the frame streams
                              quarantines that set in both banks, and the frame is never
                              swapped again
test_directory_parity_partner test_swap_parity, the same for a sharer bit of the partner frame
test_remap_parity_before_lock test_swap_parity, a forward row that fails parity before the lock
                              cancels the swap with cause 4 or 6
test_remap_parity_after_lock  test_swap_parity, the same after the lock lets the swap complete
============================= =================================================================

Migration triggers
~~~~~~~~~~~~~~~~~~

The tests of dv/top/zl2_trigger_tests.py (entries in
dv/top/test_top_trigger.py) have core 0 read a private page homed at bank 2
and read BANK_CANCELS after every access. At four banks a solo trigger with
the enable clear is refused, and placement cancels every sharer trigger, so
the exact access at which a trigger fires is seen.

============================= ==================================================================
test                          entry (seed), checks
============================= ==================================================================
test_disabled_no_move         test_trigger_path (31), with CTRL 0xE the trigger is refused and
                              nothing moves
test_solo_trigger_asks_permit test_trigger_path, with CTRL 0xF a permit shows within 40 loads
test_thresholds_mid_traffic   test_trigger_thresholds (31), the sharer trigger follows THRESH
                              written in traffic
test_sharer_threshold         test_trigger_thresholds, the sharer trigger fires on reads T2 + 2
                              and T2 + 3 at T2 = 3 and 6
test_solo_threshold           test_trigger_solo_threshold (31), the solo trigger fires on reads
                              T1 + 1 and T1 + 2 at T1 = 2 and 5, never on local reads
test_solo_trigger_moves_page  test_trigger_move (32), the page moves to a bank of the reader
test_least_loaded_choice      test_trigger_move, to the less loaded one, the even one on a tie
test_pinned_pages_stay        test_trigger_pinned (33), a pinned page never triggers or moves,
                              and a pin into a bank with every entry pinned fails with cause 2
test_pin_bound_under_triggers test_trigger_pin_bound (34), pins and unpins of two cold pages of
                              bank 0 while triggers keep naming bank 0 (below)
============================= ==================================================================

In test_pin_bound_under_triggers cluster 0 reads 40 pages homed at banks 2
and 3 and cluster 1 reads eight homed at bank 0, with the rate cap at 1, and
bank 1's 16 counter entries make bank 0 the less loaded bank of cluster 0.
Meanwhile 16 pins in place and 16 unpins run, one at a time, and the test
reads the arbiter's wires in zl2_top. After a command's first permit
request no other grant may name its bank, at most one may from the PIN_CMD
write on, and a waiting unpin must have its permit within NUM_BANKS + 2
cycles of the end of the swap that held the bank. Every command must end
within its idle time plus the longest swap seen plus 64 cycles, and a pin
that moves its page also within its own swap. At least 20 triggered swaps
must be granted and one command must wait more than 20 cycles. Unpins must
end with DONE and pins with DONE or cause 1, as MAP_QUERY confirms.

``make perf-migration`` (test_perf_migration) runs test_local_share on
b8_256k twice at seed 41, with CTRL 0xE and 0xF. Every core keeps four
private pages at random homes and shares eight with all others, with 80
percent of its accesses private. After 100,000 cycles the local share of L2
hits with migration must be at least 75 percent, and the L1s are drained so
every answer is checked. ZL2_PERF_HINTS sets a rate of TLB-fill hints (0)
and ZL2_PERF_CYCLES the length.

Maintenance
~~~~~~~~~~~

The tests of dv/top/zl2_maint_tests.py (entries in
dv/top/test_top_maint.py) run a command, poll MAINT_STATUS until BUSY falls
and check its flags and cause, IRQ_STATUS bits 5 and 7, ERR_INFO, the snoops,
the AXI traffic, memory, and whether a later load hits. Each line sits alone
in its set, so a command by set and way walks ways 0, 1, 2 and on, and every
way before the line must end DONE with FOUND clear. The line states are
absent, l2_clean, l2_dirty, E, M, S3 (three readers), S3_dirty and M_dirty.

=========================== ======================================================================
test                        entry (seed), checks
=========================== ======================================================================
test_clean                  test_maint_commands (81), every state by address and by set and way
test_invalidate             test_maint_commands, the same
test_flush                  test_maint_commands, the same
test_poisoned               test_maint_errors (82), POISONED and ERROR cause 1
test_errors                 test_maint_errors, ERROR causes 2 and 4
test_error_answer_directory test_maint_errors, no snoop of a core answered with the error flag
test_remap_parity           test_maint_remap_parity (82), a forward set that fails parity ends a
                            command with cause 3
test_registers_and_busy     test_maint_control (83), field masks, refused writes and BUSY
test_pclk_reset             test_maint_control, a flush across a pclk reset
test_clk_reset              test_maint_control, a flush across a clk reset
test_traffic                test_maint_traffic (84), 32 cleans and flushes beside random traffic
test_invalidate_traffic     test_maint_invalidate_traffic (84), 14 invalidates beside random
                            traffic, none writes
test_moved_page             test_maint_moved_page (85), commands on a page moved elsewhere
test_during_swap            test_maint_moved_page, commands during the page's swap
test_setway_across_swap     test_maint_moved_page, flushes by set and way at twelve delays around
                            the table change
test_setway_during_lock     test_maint_setway_during_lock (86), flushes whose probes meet a
                            locked frame act on their line
test_setway_ops_during_lock test_maint_setway_ops_during_lock (86), the same for cleans and
                            invalidates
=========================== ======================================================================

Counters, parity, cancels and resets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The counter tests (dv/top/zl2_counter_tests.py, entries in
dv/top/test_top_counters.py) run one request at a time and predict the
exact change of every BANK counter. The tests of dv/top/zl2_gap_tests.py
(entries in dv/top/test_top_gaps.py) cover inverse parity, cancel counts,
one-bank swap errors and single-domain resets.

====================================== ===============================================================
test                                   entry (seed), checks
====================================== ===============================================================
test_hit_miss_counts                   test_counters (91), every counter after 160 random requests
test_ecc_corrected                     test_counters, corrected errors with and without scrub
test_ecc_dirty_line                    test_counters, a poisoned dirty line counts once
test_irq_causes                        test_counters, IRQ_STATUS against five IRQ_ENABLE values
test_cancel_counts                     test_counters, 13 cancelled sharer triggers
test_ecc_clean_line                    test_counter_ecc (91), a clean shared line counts once
test_migration_counts                  test_counter_migrations (92), only a move counts, at both banks
test_setway_inverse_parity             test_gap_inverse_parity (140), a clean by set and way ends with
                                       cause 3
test_inverse_parity_in_swap            test_gap_inverse_parity, a pin fails with cause 4 or 6
test_inverse_parity_after_lock         test_gap_inverse_parity, the pin still ends DONE
test_remap_parity_at_pin_start         test_gap_inverse_parity, a forward row fails a pin with cause 6
test_cancel_refused_permit             test_gap_cancels (141), one BANK_CANCELS per refused permit
test_cancel_failed_pin                 test_gap_cancels, one at the holder of a page without a frame
test_clk_reset_alone                   test_gap_resets (142), and long
                                       test_gap_resets_migration_build, rst_n alone in traffic
test_pclk_reset_alone                  the same entries, presetn alone in traffic
test_demand_read_uncorrectable_in_swap test_gap_swap_read_error (143), a parked load of a line
                                       corrupted after its install gets m_rdat_err
test_reset_repeats_power_on            test_gap_reset_power_on and test_gap_reset_power_on_busy
                                       (144), the same port events after power-on and after a clk
                                       reset (ZL2_PROBE_TRAFFIC, ZL2_PROBE_WARM)
test_homing_swap_ecc                   test_gap_homing_errors (145), ECC errors met by a one-bank swap
test_homing_swap_tag_parity            test_gap_homing_errors, a tag parity error met by it
====================================== ===============================================================

Cases no other test reached
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests of dv/top/zl2_weak_tests.py (one entry each in
dv/top/test_top_weak.py) run on the four-bank model.

=============================== ===============================================================
test                            checks
=============================== ===============================================================
test_ecc_lanes_same_cycles      errors in the lines of both frames as they stream, beside demand
                                reads with single-bit and dirty lines with double-bit errors;
                                each bank's ECC counts rise by exactly the errors placed there,
                                and ERR_INFO counts every uncorrectable one
test_ecc_lanes_dense            48 streaming lines and 48 demand reads of one bank with
                                single-bit errors at once, so BANK_ECC_CORRECTED rises by 96
test_resets_mid_swap            rst_n alone and then presetn alone while both banks of a pin
                                stream, with an access in the first cycle after each reset
test_maint_refused_under_fills  a flush refused for a full eviction buffer while fills with dirty
                                victims wait for entries takes the first entry that frees (no
                                other operation takes the last free one before it) and ends
                                with its specified outcome
test_poisoned_line_without_way  a dirty line that meets a double-bit error while it moves and
                                then finds its destination set full is written back as it is
                                and logged, in two runs (error found in the stream, and by a
                                read before the lock)
test_setway_on_reserved_way     a flush by set and way of a way reserved for an arriving line,
                                beside a parked load of the leaving page's line of that index,
                                does not act on that line, in six rounds that each end the
                                command under the lock or fill the line before it ends
=============================== ===============================================================

Promises where requests meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests of dv/top/zl2_promise_tests.py run on the four-bank model from
test_promise in dv/top/test_top_promises.py, two seeds each (201 to 240).

======================================= ===============================================================
test                                    checks
======================================= ===============================================================
test_read_error_reaches_merged_requests three cores read or store a line whose miss waits on a read
                                        that fails. The miss and every request served by that fill get
                                        m_rdat_err, a request served good data needs a second AXI read,
                                        and ERR_INFO counts one error for the burst
test_error_count_under_bursts           270 read errors in bursts on both bridges. ERR_INFO keeps the
                                        first, counts every burst once up to 255, and starts afresh
                                        after a write to ERR_ADDR_HI
test_maint_waits_for_open_miss          a clean, invalidate or flush by address written while the
                                        line's fill is held stays BUSY, then ends DONE with FOUND, the
                                        right WRITTEN and the core's copy snooped as the operation says
test_pins_ignore_enable_and_rate_cap    with CTRL 0 and RATE_CAP 0xFFFF pins still move pages back to
                                        back, PIN_CMD bank bits above the bank number are ignored, and
                                        BANK_MIGRATIONS rises by exactly the moves
test_read_only_writes                   writes to every read-only register change nothing, reads of
                                        the write-only ones give 0, neither sets PSLVERR, and the
                                        ERR_ADDR_HI write clears ERR_INFO and leaves IRQ_STATUS and the
                                        other read-only registers as they were
test_partial_strobes_write_whole        writes with fewer than four PSTRB bits set are taken whole
test_map_query_across_pclk_reset        a MAP_QUERY write cut by presetn while pready is low still
                                        gives the page's frame and flags
test_apb_during_init_sweep              reads across a clk reset and its init sweep. ID and VERSION
                                        always answer, other reads that end before INIT_DONE get
                                        PSLVERR and zero, and those that start one clk and three pclk
                                        cycles after it are served
test_downgraded_writeback_keeps_sharer  core 0 writes a line back while core 1 reads it, in 48 rounds.
                                        Where a downgrade took the writeback's data (about half the
                                        rounds, at least 4 required), core 1 is granted S, and S again
                                        after it drops the line silently
test_read_and_write_error_same_cycle    a read whose last beat fails and a failed clean meet at one
                                        bridge, with B released one cycle before to two after RLAST.
                                        ERR_INFO counts 2 and logs the read unless B came first, and at
                                        least 3 of 16 rounds must put both in one cycle
test_lost_victim_writeback_dropped      a moved page's dirty line is a victim after its inverse row
                                        fails parity. It is lost without a write or snoop, logged with
                                        cause 0 or 2 and a count of 2 (cause 0 with its cache address),
                                        the owner's writeback gets an acknowledgment with m_rsp_err and
                                        writes nothing, reads of the page get m_rdat_err, and 20 fills
                                        never take another line of the page
test_hints_change_nothing               pins and 240 single requests without hints and again after a clk
                                        reset with a hint on every cluster in every cycle. Each
                                        request's answer, its snoops and AXI accesses (in any order) and
                                        every BANK counter must match, and at least 2,000 hints must be
                                        taken
test_maint_meets_writeback              a clean, flush or invalidate by address begun 40 cycles before
                                        to 4 after the owner's writeback request. Clean and flush write
                                        the latest data once with WRITTEN, invalidate writes nothing,
                                        and the line stays only after a clean. At least 4 rounds must
                                        snoop the writing core and 4 must not
test_snoop_waits_for_taken_grant        a grant held by rdat or rsp backpressure for 300 cycles while
                                        another core asks for the line. The first core is snooped only
                                        after taking its grant, the second request completes after it,
                                        and both end in the states their requests ask for
test_merged_requests_not_counted        three requests wait behind a held miss. BANK_MISSES of the bank
                                        rises by 1, no hit counter moves, memory is read once, and four
                                        later hits count as local or remote by the core's stop
test_reread_waits_for_write_response    dirty lines are pushed out while memory holds every B response
                                        and read again at once by other cores. No AXI read of a line may
                                        come before its write response, and every read returns the
                                        written data
test_maint_waits_for_failed_miss        a clean, invalidate or flush by address beside a miss whose
                                        read fails stays BUSY, then ends DONE with FOUND clear and no
                                        write, the miss gets m_rdat_err and the next load reads memory
test_snoop_meets_pending_request        a core that dropped E silently asks for the line as another core
                                        stores to it. Where the store goes first, the waiting core is
                                        snooped in I and then gets the stored data (at least 4 of 40
                                        rounds)
test_bridge_errors_same_cycle           reads whose last beat fails at both bridges, released a cycle
                                        apart or together. ERR_INFO counts 2 and logs the earlier, or
                                        bridge 0 on a tie, and at least 3 of 12 rounds must tie
test_back_to_back_meets_clk_reset       a MAP_QUERY write, a bank counter read, a THRESH write or a
                                        PIN_CMD write right behind a RATE_CAP write, with clk at 2.5 ns,
                                        pclk at 3.5 ns and rst_n falling from 2 clk cycles before to 3
                                        after the access phase, in 24 rounds. The reset lasts 300 clk
                                        cycles, and 3,000 in one round. Every access open at the reset
                                        edge ends within one clk and four pclk cycles, with PSLVERR and
                                        zero if its access phase began in the reset. After the init
                                        sweep the registers and the bank's counters read their reset
                                        values, no dropped command runs, and an access of the same kind
                                        works. At least half the rounds must meet the reset
======================================= ===============================================================

Design review cases
~~~~~~~~~~~~~~~~~~~

The tests of dv/top/zl2_review_tests.py (one entry each in
dv/top/test_top_review.py) reach review cases that no other top-level test
reaches. They run on the four-bank model without random stalls, and each
checks that its case was reached before it judges the outcome.

===================================== ================================================================
test                                  entry (seed), checks
===================================== ================================================================
test_r11_phantom_frame_reused         test_review_r11_phantom_reused (171), page A sits in the phantom
                                      frame of way 0 after G took its counter entry and left, so a pin
                                      of page B names that frame again and must move A into B's old
                                      frame, with every map, L1 state, line and BANK_MIGRATIONS kept
test_r2_warm_phantom_lock             test_review_r2_warm_lock (172), a page of 64 lines pinned into a
                                      phantom frame of a bank whose 64 sets are full must end its
                                      reservations before the lock, evict one line per set and hold
                                      the lock at most 144 cycles, and 16 loads taken from the lock on
                                      must be served within 300 cycles
test_f1_refused_head_of_tracker_queue test_review_f1_refused_head (173), a clean with the first ticket
                                      of the tracker queue passes the pipeline again while its frame is
                                      locked for 1,500 more cycles and the park buffer is full, and
                                      four loads of other pages behind it must be served within 300
                                      cycles of the release of the misses' data
===================================== ================================================================

The 144 cycles are the zero-load phases of the two-bank lock budget from
MIG_LOCK to the handoff (7, 8, 96, 25 and 8 cycles, architecture
description, Swap lock). They are planned at five hops, so the two-hop pair
has a margin. The architecture gives no cycle count for the tracker queue,
only that a head sent back for the park buffer gives up its turn. The F1
test therefore asks the waiting loads for the bound that even a request to
the page being swapped has. It holds the lock with a line of the page in the
eviction buffer, whose write cannot leave while the AW and W channels of its
bridge are stopped and the bridge's two slots for the bank are taken.

Swap latency measurement
------------------------

The latency tests (dv/top/zl2_latency_tests.py) run the same planned
traffic three times from reset, once with a swap and twice without, and
compare the pass with the swap with a pass without it request by request.
Bench probes only count load and time the swap's steps, and every bound is
checked at the ports.

============================ ==================================================
test                         swap
============================ ==================================================
test_swap_latency            a page of bank 0, 64 clean lines, pinned to the
                             farthest bank into an empty frame
test_r1_farthest_pair        the same, half dirty, into a frame that holds
                             another page, so both pages move
test_r3_sixteen_parked       the same as test_swap_latency with 16 requests
                             outstanding at once, or the test fails
test_one_bank_sixteen_parked a one-bank homing swap with 16 requests waiting,
                             started by a pin in place that fails with cause 4
test_one_bank_full_frames    the same between two full frames (4 banks only)
============================ ==================================================

test_mig_latency runs the five on b4_64k (banks 0 and 2) at seed 25.
test_mig_latency_long runs the first four on b8_256k (banks 0 and 4) and on
full and b16_64k_w512 (banks 0 and 8, five hops). An entry that fails only
on the two bounds raises LatencyMiss, which its expected-failure marker
takes, so any other failed check fails the entry. The exception is the
two-bank entries at 16 banks, which fail the load check, so their markers
take any failed check (Known issues, Failing tests).

Every core gets an open-loop schedule of loads and stores drawn from the seed
(dv/model/traffic.py). A request is handed to its core at its planned cycle and
waits only while the core has fewer than two free tags or a request or
writeback on that line, and the L1 models keep no line. Each bank of the pair
has six traffic pages and every other bank two, with 16 lines of each in use,
half of the requests stores and a quarter to new lines. The rate per bank
targets 0.5 lane-D picks per cycle at the test load, 0.8 at the high load and
0.05 outside the pair, counting one pick for a load, three for a store and two
more for a miss. Every core asks for the swapped page with a fixed probability,
0.08 requests per cycle in all (0.2 with 16 waiting), and drops a request when
it already has two outstanding (16 divided by the cores, plus one, with 16
waiting).

The load of a bank is the share of cycles in which stage A picks a lane-D
operation. At the test load the test fails unless the pass without the swap
keeps the first four limits and the pass with a two-bank swap the last.

=========================================================== ================
figure                                                      limit
=========================================================== ================
lane-D load of each bank of the pair                        0.40 to 0.60
cycles with an R transfer on each bridge                    at most half
mean MSHR entries in use in each bank                       at most 8 of 16
mean port wait, from hand-over to the port handshake        at most 3 cycles
DAT slots in the swap on each link that carries MIG flits   at most a third
=========================================================== ================

Each pass starts with a clk reset of ten cycles at the same phase of pclk
and the bench's random state set back to the seed, and runs the same
setup, warm-up and L1 drop. The setup runs once before the first pass,
because a pass straight after power-on is not identical to one after
another pass (Known issues). The swap pass writes PIN_CMD 200 cycles into
the traffic, polls PIN_STATUS and then STATUS until bit 1 reads low, and
stops 100 cycles later. The two passes without the swap must agree cycle for
cycle, and the swap pass must agree with them until the PIN_CMD write.

A request belongs to the swap when the port takes it between the PIN_CMD
write and the STATUS read that shows bit 1 low. Serve time runs from the
port handshake to the first rdat beat. Requests to the swapped pages must be
served within 300 cycles. A request to another page of the pair's banks
that took the same path in both passes (both hits or both misses) may gain
at most 8 cycles, and one that missed only with the swap met a line the
swap evicted and is reported apart. Writebacks are not timed. The same
passes then run at the high load without a bound.

Probes of both banks (PROBES in dv/top/bench.py) time each step of the
swap and put every cycle of the stream down to a cause, which the figures
file gives as a phase table.

Checkers
--------

Each unit bench binds its unit's checkers, and every flat top-level model binds
all of them except zl2_mig_xfer_swap_checker, which needs the xfer bench, and
zl2_bank_checker, whose a_mig_idle holds only in the bank bench.
dv/top/zl2_top_assert_gate.sv keeps the assertions off until the first clk
reset. Every checker must be shown to catch a fault, so its unit bench must
fail on it with one of its assertions negated.

The formal properties are also written as concurrent assertions of the
checkers, their simulation twins, which watch every line, ID or decision
instead of one. A twin mostly takes the property's name with ``a_`` in front
(zl2_mem_checker, zl2_tagdir_checker, zl2_mig_xfer_swap_checker), and a few are
renamed, such as a_fill_of_read_line (zl2_mshr_checker), a_fwd_after_commit
(zl2_remap_checker) and a_line_in_own_set. The remap twins run in
swaps_keep_tables_symmetric, 300 swap attempts between frames of the bank. The
line mover's twins allow a_swap_in_bound 4,000 cycles, because the bench's
retries are unbounded, and also run on the one-bank swaps, records, errors and
parked requests that the proof leaves out.
The invariants about one mover alone (window pointers and order, the held
line of a window operation, one window read a cycle, the set of an item
operation, fixes, line numbers and markers, the finished stream and the
idle window) are also asserted in zl2_mig_xfer_checker (a_window_pointers
to a_markers_once), and have not been tried against a fault.

The bound on waiting requests (architecture description, Waiting requests)
is checked in the bank bench by zl2_bank_checker. a_line_order requires
that a slot taken into the pipeline has no earlier held request of its line.
a_line_grant_bound requires that the requests of its line that finish or
park while a request is held are no more than those held when it was
placed. a_tracker_queue_order requires that the members released in a cycle
are the earliest joined of those not yet released, and that none is
released while a member is refused. a_tracker_spare_only requires that a
slot request without a promise takes a tracker entry only while the free
entries outnumber the promises and no member is refused. a_tracker_queue_bound
counts, for each stay in the queue, the tracker entries given to other slot
requests, and a_promise_count compares the promise count with the promise
bits. one_line_four_cores, full_tracker_turns and zl2_bank_ring_tb drive
these cases, and stale_past_tracker_queue requires that stale requests,
which need no tracker entry, leave their slots while members wait.

zl2_bank_ring_tb measures the read hits that one bank serves when the
bench's agents see the ring of the 16-bank build. Each agent's requests,
credits, answers and completion acks arrive hops + 2 cycles after they
leave, counted from its stop to the bank's, which gives the top-level
zero-load latencies (7 cycles in the bank, 11 at the local stop, 21 at five
hops). Every core reads eight lines of its own, which hit, each again as
soon as its last read is answered, so up to 128 reads are outstanding.
The test asks for 0.8 hits per cycle over 400 cycles after 100 cycles of
warm-up, the figure that test_bank_throughput asks of bank 0. Because the
trips give the top-level latencies, this test stands in for
test_bank_throughput in ``make test``, whose 16-bank model takes about an
hour to build.

Formal proofs
-------------

Each harness in dv/formal instantiates the shipped modules by their ports
and replaces their neighbours with free inputs constrained to what those
neighbours may do. rst_n is low in the first cycle only, and registers
without a reset start at zero (``setundef -zero -init``), except in the tag
block's harnesses, which start from any value. The watched line, page or
frame is a free constant, and a bounded proof covers every trace of its
depth from reset.

``make formal`` runs the bridge, MSHR, tag block and remap proofs. A
failed, undecided or timed-out proof or an unreached cover point fails the
target, and each task has a time limit in its sby file. The line mover and
the tag pipeline would take ``make formal`` past its CI time, so ``make
formal-mig_xfer`` and ``make formal-tagdir_pipe`` run them alone, and
their other tasks run by name, as in ``make formal-mig_xfer
FORMAL_TASKS_mig_xfer=quick``.

============================== ========================== ==========================================
target, task                   module under proof         properties, engine and depth
============================== ========================== ==========================================
formal-mem, ids                zl2_mem                    ar_id_unique, aw_id_unique, abc pdr
formal-mem, order              zl2_mem                    read_not_over_write, write_not_over_read,
                                                          read_after_write_hold, 4-induction
formal-mshr, prove             zl2_mshr                   one_read_per_line, fill_of_watched_line,
                                                          abc pdr
formal-tagdir, decide          the decide modules and     the decision properties, abc pdr
                               zl2_tagdir_victim
formal-tagdir, array           zl2_tagdir_array           read_word_legal, lane_e_read_word_legal,
                                                          not_ready_after_reset, ready_stays, abc pdr
formal-tagdir_pipe, bmc        zl2_tagdir_pipe            lane_d_word_legal, lane_e_word_legal,
                                                          depth 20
formal-remap, prove            two zl2_remap              forward_has_inverse, inverse_has_forward,
                                                          forward_as_map, inverse_as_map,
                                                          check_answered, commit_accepted,
                                                          1-induction
formal-mig_xfer, bmc           two zl2_mig_xfer           every mover property but swap_in_bound,
                                                          free delays, depth 48
formal-mig_xfer, swap          two zl2_mig_xfer           all ten, SWAP_BOUND 100, depth 104
formal-mig_xfer, by name       two zl2_mig_xfer           prove, bound and quick_pdr (abc pdr),
                                                          quick (SWAP_BOUND 108, depth 110),
                                                          free and free_tight (depth 120 in 30
                                                          minutes), invariants and
                                                          invariants_empty (depth 104),
                                                          invariants_pdr (abc pdr)
formal-mig_xfer, induct        two zl2_mig_xfer           the properties and the mover
                                                          invariants, 3-induction, and
                                                          induct_cti, the same at k=1
============================== ========================== ==========================================

Requirement invariants
~~~~~~~~~~~~~~~~~~~~~~

The requirements name four invariants, to be proved at two banks and two
pages. The top-level tests check them at the ports as well.

========================================= ================================= =================================
invariant                                 proof                             top-level tests
========================================= ================================= =================================
each OS line in at most one bank          forward_as_map and inverse_as_map stale data, an AXI read of a held
                                          (remap), one_place (line mover)   line, or two pages in one frame
remap symmetry at the two homes           forward_has_inverse and           MAP_QUERY answers must close, and
                                          inverse_has_forward (remap)       stale requests are served
single writer or many readers, inclusion  legal set words and the decide    the model at every grant, snoop
                                          properties (tag block)            and transfer
every swap in its bound, no line lost     the nine line mover properties    swapped pages served within 300
                                                                            cycles, every pin within 20,000
========================================= ================================= =================================

Harnesses
~~~~~~~~~

**Bridge.** The order properties are not inductive alone, so the harness
also proves seventeen invariants (inv_*) that tie the write buffer, drain
order, AW candidate and ID tables to its own view of the banks and of AXI.
They read the registers through probe wires that the sby script connects,
so a renamed register stops the task with a connect error.

**Line mover.** One two-bank swap runs through two zl2_mig_xfer joined by a
model of the MIG lane, with a model of each bank's engine ports, and the
harness plays the swap engine. An extracted line carries the data {1, page,
index}, so a line installed with the wrong data or in the wrong set is
caught. The properties are one_place, install_in_flight, install_once,
one_line_per_set, data_with_line, own_frame, done_nothing_in_flight,
done_pages_moved and swap_in_bound, which requires both banks to unlock
within SWAP_BOUND (260) cycles of the first command.

Both engine ports and both answer channels are driven. The engine model
takes an operation from each port in a cycle into three answer slots, and
the second port is ready only while two of them are free. The second channel
answers installs only, from either port, beside the first channel's answer,
and both ports may be retried. The model applies the two operations of a
cycle one after the other, which is exact only when they name different
sets, so a tenth assertion (ports_apart) checks that. That bound adds the
worst case of each phase: commands taken within 3 cycles, a scan or
reservation of 4 lines within 19, a lock within 13, a stream of 12
operations, 6 lane crossings and 4 retries at 8 cycles, and an unlock of 18,
so 22 + 22 + 16 + 179 + 18 = 257 cycles. The swap task holds every delay
at its least, answers the oldest operation first and frees no way outside a
reservation (ZL2_XFER_QUICK, ZL2_XFER_ORDERED, ZL2_XFER_SCHEDULE) while the
frames' contents, the initiator and the reserved ways stay free. Its
SWAP_BOUND of 100 lies above the 83 and 86 cycles of the whole-swap reach
tasks and the first command comes at step 2, so depth 104 takes every
passing swap to its end.

The bmc task leaves every delay free within the bounds below and stops at
depth 48, where the stream has just started. The free task runs the same
harness with SYNTHESIS defined, and free_tight also narrows the delay bounds
(ANSWER_MAX 3, READY_STALL_MAX 1, LANE_MAX 2, CMD_DELAY_MAX 1, BUSY_MAX 4,
RETRY_MAX 1). Both aim at depth 120 within 30 minutes to show how far a
free-delay bmc gets. Each step past the start of the stream costs several
times the one before, while a whole swap under free delays may take up to
257 cycles, so bmc alone cannot cover one.

The induct task aims at an unbounded proof with free delays. It adds the
invariants of dv/formal/zl2_mig_xfer_invariants.vh over both movers, the
MIG lane and the pipeline models (where each line is, the engine steps, the
window's order, the credits, answers and markers of a split stream, both
retry queues and the second port's install) and runs a 3-induction. The
properties are asserted on the clock edge, so each checks the cycle before,
which an induction step leaves free. The invariants therefore state them
again on the current cycle (inv_properties). The induct_cti task runs the
step at k=1, which fails within minutes while an invariant is missing, and
its trace shows the unreachable state that the next invariant has to rule
out. The invariants and invariants_empty tasks check the same invariants
from reset to depth 104 along the two whole-swap reach traces, and
invariants_pdr tries to prove them without a bound under that schedule.

**Remap tables.** A model of the swap engine drives two zl2_remap. A swap of
frames A and B reserves its four table changes in any order, then commits
them all or releases those it holds. The harness reads the registers
through probe wires that the script connects (``connect -set``), so a
change to them needs the same change in the harness.

**Tag block.** A directory entry is legal when an owner flag goes with
exactly one sharer and an invalid entry names nobody. The decide task shows
that every stage C decision of either lane that starts from legal entries
writes legal ones, and states grant_names_one_owner, grant_shared_no_owner,
complete_keeps_directory, lane_d_inclusion, lane_e_inclusion,
lane_d_downgrade_snooped, lane_e_extract_carries, lane_d_entry_legal and
lane_e_entry_legal. The array task shows that the array returns only legal
words while written only legal ones and that its ready never falls. The
pipe task shows that zl2_tagdir_pipe writes only legal words while it reads
legal ones. Its harness offers nothing on the mover's second port, but
installs from the first port still take lane D and answer on the second
channel. The array and pipe tasks each assume only what the other proves
about earlier cycles.

Sizes and assumptions
~~~~~~~~~~~~~~~~~~~~~

======================= ================================================================
harness                 sizes and assumptions
======================= ================================================================
zl2_mem_formal          4 banks, 512 bits, AXI_ID_W 2, lines differ in bit 0 only, from
                        banks 0 and 1 within their credits
zl2_mshr_formal         4 banks, ENTRIES 2, lines differ in bit 0 and the bridge bit
zl2_tagdir_formal       2 banks, 64 sets, REMAP_ENTRIES 16, legal set words
zl2_tagdir_array_formal the same with SET_WORD_W 4, legal writes after init_done
zl2_tagdir_pipe_formal  the same, with legal words read back
zl2_remap_formal        2 banks, REMAP_ENTRIES 2 with ZL2_REMAP_WAYS 1, 8 pages and 16
                        frames, no pin or parity error, one swap at a time
zl2_mig_xfer_formal     2 banks, 4 lines a page (ZL2_PAGE_OFFSET_W 8), a window of 4
                        (ZL2_SWAP_SEQ_W 2), ZL2_PARK_ENTRIES 2, one swap of frames 0
                        and 1 without records, errors or parked requests. Commands come
                        in order within 2 cycles of being due, the pipeline holds 3
                        operations and answers each within 2 to 4 cycles in any order
                        on two channels, with at most 2 retries a bank, and each lane
                        direction holds two flits and delivers them within 3 cycles.
======================= ================================================================

The reductions are chosen to keep every behaviour of the logic under proof,
because addresses and tags are only compared for equality and the tag array
never looks inside a set word. The reduced parameters and macros default to the
shipped values. The swap task and the remap proof read the RAM wrapper with
SYNTHESIS defined, so read data stay as read, and the unit benches cover a
late use.

Every harness has a cover task, or reach tasks that turn a cover point into
a failing assertion for abc bmc3, for the situations its properties are
about, so an over-constrained harness cannot pass unnoticed. The line mover
reaches a whole swap of two full frames and into an empty frame, an
exchange, an eviction of a carried line, a full lane, a line filled after
its scan, both ports issuing in one cycle with a line on the second, and an
install answered on the second channel. The remap proof reaches a homing, a refused reservation, a
moved page, an empty frame and a phantom frame, each under a fixed
schedule. The bridge's cover task reaches, at step 7, a read of another line
taken on AR while a read held behind a write waits with no read ahead of it
(read_passes_held). Faults made by hand in copies of zl2_tagdir_decide.v and of the
bridge's write path fail the decide and order tasks.

Equivalence of module splits
----------------------------

When logic moves into new submodules and nothing else changes, the module is
checked against its version before the split with ``syn/eqy_split.sh COMMIT
TOP INSTANCE...``. Both versions are flattened at the given parameters with
memories as flip-flops. Outputs, registers and memory words are matched by
name, a register moved into a named instance is matched one level up, and
below an instance only registers and memory words are matched, because a
port of a flattened module is another name of its parent's net. A net marked
``!`` is left unmatched. Each partition is tried by SAT induction of up to
four steps and then by SymbiYosys with bitwuzla. The splits of
zl2_mig_source, zl2_mig, zl2_mig_xfer, zl2_tagdir_engine and zl2_mem_write
were checked this way at the make pnr build, and a proof holds only for its
parameters.

The same script checks a change that keeps a module's registers and their
behaviour. The parallel permit check of zl2_mig_arb was proved equivalent
to the arbiter before it at 4 banks (``PARAMS=NUM_BANKS=4``), with ten
internal nets left unmatched (``pick``, ``grant``, ``swaps``, ``partner``,
``claim_kept``, ``partner_claimed``, ``chip_free``, ``links_free``,
``policy_ok`` and ``pick_links``). Some of them changed meaning, and the
others, as free partition inputs, would lose the one-hot pick and the range
of the swap count.

Coverage
--------

Every model of ``make test`` is built with ``--coverage-line``, so the test
run itself collects line and branch points. Each simulation writes its own
file under build/sim/coverage and names it in manifest.txt first. ``make
coverage`` fails when a named file is missing, unreadable or empty, merges
each point of rtl/ over every model and instance, and fails when the line
or branch total is below 90 percent. Every bin of the cover points must be
hit or excluded. An exclusion in dv/coverage_exclusions.txt gives its reason
and is allowed only when no legal stimulus at the block's ports reaches the
point, and the report fails when an excluded point is hit or an exclusion
matches nothing.

============================================ ==============================================
cover point                                  bins
============================================ ==============================================
top.request.op_hit_local                     request type by hit or miss by local or remote
top.grant.state, top.grant.upgrade_answer    S, E or M, and an upgrade answered by grant
                                             or data
top.snoop.kind_state, top.snoop.answer       invalidate by core state (I, S, E, M, W, D or
                                             request pending), downgrade by the same but S
                                             and D, answered by ack or data
top.writeback.answer, top.writeback.race     go, and ack after a snoop of the buffer
top.error.kind                               m_rdat_err, m_rsp_err, AXI read and write
                                             error, irq
top.memory.kind_bridge                       reads and writes on each bridge
top.reset.case                               the five reset cases of the reset tests
top.maint.op_mode_state, top.maint.outcome   operation by mode by line state, and outcome
top.pin.outcome                              move, pin in place, unpin, failure by cause
============================================ ==============================================

A RETRY never reaches the cluster port and a downgrade of a core in S or D
is illegal, so neither is a bin. The only excluded bins are an invalidate
that finds an uncorrectable error, which cannot happen because an
invalidate never reads the line.

Mutants
-------

dv/mutants.tsv holds one-line faults drawn by scripts/draw_mutants.sh. They
are deliberate test bugs, applied only to copies of the repository
(build/mutants/<id>/) by scripts/run_mutants.py, and ``make mutants`` runs
the rows of the units in dv/mutants_enabled.txt. Each row names the pytest
entry that must fail, an eqy proof that the fault changes nothing the
unit's consumers see, or a waiver whose reason is below.

* A kill is a failed test case, a failed assertion or the cycle watchdog,
  never a build error or a wall-clock time-out.
* A row's line is found by its old text, nearest the recorded line within
  60 lines, and the script stops with an error when the text is gone.
* A mutant compiles with ccache over a copy of the model that ``make test``
  built (ZL2_COVERAGE=1), and its bench stops at the first failed case.
* eqy rows run with ``scripts/run_mutants.py --eqy`` outside CI, which
  reports them without running them. A proof holds only for the RTL it ran
  on and must be run again after a change to the modules it reads.

========================================= ============== =========== ======
unit                                      rows           eqy         waived
========================================= ============== =========== ======
common blocks                             M001 to M003
bank (tags, directory, data, MSHR, remap) M004 to M015   M011, M013  M012
agent                                     M016 to M020   M018
ring                                      M021 to M024               M023
bridge                                    M025 to M027   M027
register block                            M028 to M030
========================================= ============== =========== ======

M004, M010, M014, M015, M019 and M028 are killed only by checks written for
them. An eqy row flattens the row's module, keeps the unit's other modules
as black boxes and leaves the mutated signal unmatched. A matched net is a
cut point, so a qualifier of the mutated value is left unmatched too, under
every name the row lists. M011 sets upper bits of a source field that
nothing reads at 4 banks, M013 a lookup index that every reader qualifies
with its match bit, and M027 a default write ID that is never used. M018
replaces STATE_W by STATE_E, which has the same value.

M012 is waived because it drops the reset of a slot's wait counter that is
written on every entry to the states that read it. M023 is waived because it
drops the reset of a ring bypass port's aged pointer, and every value of the
pointer gives a legal round-robin order, which the ring does not promise.

Continuous integration
----------------------

``.ci/run`` starts ``make lint`` and ``make elab`` at low priority beside
``make test``, then runs ``make coverage``, ``make mutants`` and, last and
alone, ``make formal``, whose tasks have wall-clock limits. A target that
fails or is missing fails the run. The whole run
should take half an hour, the CI machine stops it after 120 minutes, and it
may have only two cores.

The workers of ``make test`` take one entry at a time, longest first by the
weights in dv/conftest.py. Every compile goes through ccache in
build/ccache, the per-cycle code at -O1. The ring and top-level benches
turn off ``--public-flat-rw`` and name what they touch in
dv/unit/ring/zl2_ring_tb.vlt and dv/top/zl2_top_bench.vlt, so a top-level
test that reads another internal signal must add it there.

The long entries below run only in ``make test-long``. Every case they check
is also checked in ``make test`` at one configuration or seed, and every
mutant's test stays in ``make test``.

============================ ======================================================
reason                       long entries
============================ ======================================================
other ring widths and sizes  test_ring[4-512], [8-256], [8-512], [16-256],
                             test_zl2_agent[4-512-0], [16-256-5],
                             test_zl2_remap[2-1024-0], [16-128-5]
eight banks                  test_zl2_mem[b8_w512], test_zl2_heat[8-262144-6],
                             test_zl2_place[8-262144], test_zl2_mig_arb[8]
more seeds, cycles or pins   test_top_small_more_seeds, test_top_small_long,
                             test_mig_random_more_seeds, test_mig_random_long,
                             test_mig_random_seeds, test_mig_tables_inverse_full,
                             test_mig_random_triggers_more_seeds
a large model of their own   test_top_sweep and test_top_sweep_migration beyond
                             b4_256k_remap128, test_top_disjoint_swaps,
                             test_top_bank_throughput, test_top_latency_full,
                             test_top_bank_throughput_full,
                             test_top_tracker_queue_full,
                             test_mig_latency_long,
                             test_hazard_starvation_sixteen_cores,
                             test_gap_resets_migration_build
100,000 cycles twice         test_perf_migration (``make perf-migration``)
============================ ======================================================

Build time of the large models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every bank, agent and ring stop takes its number on a port, so Verilator
builds one class each for the bank, agent and stop. The 16-bank and full
models are flat builds with the bench's probes and without coverage, shared
by every entry on that configuration, and the bank class holds most of
their code, so they take long to compile.

Not verified
------------

Missing features, missed targets, failing tests and weaknesses are listed in
Known issues. The plan leaves these cases open:

* The line mover over a whole swap with free delays, and swap_in_bound. The
  full harness stops at depth 48 and leaves out the one-bank swap, records,
  errors and parked requests.
* The remap symmetry at more than one way, with pins, parity errors or two
  swaps at once, and the swap engine, which has no harness.
* The MSHR at more than two entries, and the tag pipeline without a bound.
* Single writer or many readers outside the tag pipeline: the tracker's
  snoops, the eviction buffer's back-invalidations and the ring answers.
* a_line_grant_bound has not been shown to fail on its own, nor have
  a_tracker_queue_order, a_tracker_spare_only and a_tracker_queue_bound.
* The 16-bank and full models bind the checkers but have not run with them.
* At the top level, four swaps sharing a ring link, because the ports
  cannot choose the links, the lock time of a swap into a warm destination
  at the test load, and a command at the head of the tracker queue refused
  for a full eviction buffer or forward queue.
* Whether two triggered swaps competed for one frame, and the sharer-mode
  placement that does not cancel, which needs more than four banks.
* TLB-fill hints beyond changing nothing, and remap fills after them.
* The wrap of the 32-bit counters, because no test reaches 2^32 events from the
  ports and the counters cannot be preset.
