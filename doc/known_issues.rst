Known issues
============

Every feature not built, missed target, failing test and weakness of this
version has one row below, with the reason in a sentence or two. Work lands
with these open, and a release closes them.

Features not built or not working
---------------------------------

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - formal proof of single writer or many readers with inclusion
     - Proved at the tag block only, for its stage C decisions and its array
       without a bound and for its pipeline to depth 20
       (``make formal-tagdir_pipe``). The tracker, the eviction buffer's
       back-invalidation snoops and the answers at the ring port are outside
       the proof.
   * - formal proof of the remap symmetry
     - Proved without a bound in ``make formal`` for two zl2_remap under a
       model of the swap engine, with one way per set, no pins and one swap
       at a time. Its reach tasks show a homing swap, a refusal and a swap
       into a moved, an empty and a phantom frame under fixed schedules.
   * - formal proof of the line mover
     - Only own_frame is proved without a bound. The other properties of
       ``make formal-mig_xfer`` hold to depth 48, while a whole swap takes
       about 83 cycles, so nothing in flight at the unlock, every line moved
       and the swap bound are not proved, and abc pdr left seven properties
       undecided after 30 minutes.
   * - bank units without a layout
     - mshr, tagdir_egress, heat, evict and data have no ``make pnr`` result,
       remap's layout was stopped in detail routing to free memory and the
       tracker's has not run, and tagdir_pipe, mig and mig_xfer are not units of ``make
       pnr``. The glue of zl2_bank, zl2_tagdir and zl2_top is in no unit.
   * - units too large for a layout
     - The ring stop and the bridge go through ``make pnr`` by their channel
       and write-path units, but ring_data (72,780 cells) and mem_write
       (60,838) are still past the 60,000 cells that a 24 GiB machine can lay
       out, and ring_ctrl (21,426) has not run. tagdir_array (71,469) has no
       submodule to take its place, and the agent's units other than
       agent_lookup have not been laid out.
   * - gate-level simulation
     - No top-level test has run on a netlist. The make pnr build comes to
       about 2.8 million cells, which Icarus would need about 28 GB to
       elaborate (scaled from the agent's netlist), so ``make netlist`` only
       checks that each laid-out unit's netlist comes out of reset from X.
       The fakeram7 models have run in no test.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - result and reason
   * - swap service within 300 cycles, 4 banks of 64 KiB
     - Not met. The page was answered within 314 cycles in the one-bank
       homing swap and 310 in test_r1_farthest_pair, and within 281 and 262
       cycles in the other two tests (``make test``, test_mig_latency). The
       lock is set by the initiator's drain and the receive window
       (doc/architecture.rst, Budgets).
   * - other pages within 8 cycles more, 4 banks of 64 KiB
     - Not met. Other pages gained up to 68 cycles in test_r3_sixteen_parked,
       36 and 23 in the other two-bank tests and 4 in the one-bank swap
       (``make test``, test_mig_latency), with the pair's banks at 0.42 to
       0.48 lane-D picks per cycle and a port wait of about one cycle. Most
       of the gains fall at the destination bank from the end of its lock
       through the replays and about 200 cycles after.
   * - swap bounds on the migration build
     - Not met. On banks 0 and 4 the page took up to 293 cycles and other
       pages gained up to 105 cycles (``make test-long``,
       test_mig_latency_long, b8_256k), measured before the oldest-fit pick
       of lane E and not run again after it.
   * - swap bounds on the full build and at 16 banks of 64 KiB
     - No result with the lane-D load count. The hierarchical models that
       make these builds practical hide the bank signals that the latency
       probes read, and a flat 16-bank model takes over an hour to build.
       Every earlier run of these entries missed a bound.
   * - local hits with migration, other seeds
     - The target is met at seed 41 with 82.0 percent of L2 hits local
       (``make perf-migration``), but no other seed has run on this version,
       and the traffic sends no TLB-fill hints.
   * - long entries of ``make test-long``
     - On hierarchical models test_top_latency_full (11 and 21 cycles) and
       test_top_bank_throughput (0.843 hits per cycle) passed, and the sweeps
       at 8 banks of 64 KiB passed on flat ones. The sweeps at 8 banks of
       256 KiB with the 256-bit ring and at 16 banks with the 256-bit ring
       have not run on this version.
   * - CI on two cores
     - ``bash .ci/run`` passed in 948 s on 8 cores, but it has not been
       measured on two cores, where its CPU time points to well over half an
       hour.
   * - 400 MHz for the whole bank
     - Fails by 893.1 ps (``make synth SYNTH_UNITS=bank``), from the line
       mover's park room through the request slots' pick and the stage A
       pick to a tag macro's write data, and by 585.3 to 139.4 ps on nine
       more paths (doc/synthesis.rst, Worst paths). The bank was not
       synthesized again after the lane-E and pin changes.
   * - 400 MHz for zl2_tagdir_pipe
     - Fails by 142.1 ps (``make synth-unit UNIT=zl2_tagdir_pipe``), from the
       write buffer count to lane E's tag read address, a path of the
       oldest-fit pick.
   * - zl2_tracker in layout
     - It passes alone with +105.5 ps before placement (``make synth-unit
       UNIT=zl2_tracker``), but it has not been laid out since its lock path
       was fixed.
   * - layout of bank_landing
     - Its second run was routed with no DRC violation but failed setup by
       365.2 ps and hold by 2.7 ps, and its third stopped in clock tree
       synthesis at the flow's limit of hold buffers on 1,024 macro data
       pins (``make pnr``).

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - test
     - reason
   * - test_mig_latency[b4_64k-swap_latency],
       test_mig_latency[b4_64k-r1_farthest_pair],
       test_mig_latency[b4_64k-r3_sixteen_parked],
       test_mig_latency[b4_64k-one_bank_sixteen_parked]
     - Strict expected failures on the two swap latency bounds (Targets).
       Every other check of these tests passes.
   * - test_mig_latency_long[b8_256k-swap_latency],
       test_mig_latency_long[b8_256k-r1_farthest_pair],
       test_mig_latency_long[b8_256k-r3_sixteen_parked],
       test_mig_latency_long[b8_256k-one_bank_sixteen_parked] (slow)
     - Strict expected failures on the two swap latency bounds (Targets).
       Every other check of these tests passes.
   * - test_mig_latency_long[full-swap_latency],
       test_mig_latency_long[full-r1_farthest_pair],
       test_mig_latency_long[full-r3_sixteen_parked],
       test_mig_latency_long[full-one_bank_sixteen_parked] (slow)
     - Expected failures (not strict), not run with the lane-D load count
       (Targets).
   * - test_mig_latency_long[b16_64k_w512-swap_latency],
       test_mig_latency_long[b16_64k_w512-r1_farthest_pair],
       test_mig_latency_long[b16_64k_w512-r3_sixteen_parked],
       test_mig_latency_long[b16_64k_w512-one_bank_sixteen_parked] (slow)
     - Expected failures (not strict), never run (Targets).
   * - test_mig_random_long (slow)
     - Strict expected failure. test_random_pins at seed 2 with three times
       the pins (ZL2_SEED 23) answered 3 of 467 requests to swapped pages in
       more than 300 cycles, the longest in 318, with random backpressure on
       every port.
   * - test_top_sweep_migration[b16_64k_w512],
       test_top_sweep_migration[b8_256k_w256] (slow)
     - Strict expected failures, not run on this version. test_random_pins at
       seed 6 waits for STATUS bit 1 to fall with the triggers on and traffic
       running, which on the migration build shows a stream of triggered
       swaps rather than a hang, so the wait should clear the enable first as
       test_random_migration does.

Weaknesses found
----------------

.. list-table::
   :header-rows: 1

   * - weakness
     - reason
   * - second engine operation per cycle
     - Lane E takes the oldest queued operation that fits, but engine
       operations other than replays still never take an idle lane-D cycle,
       and the mover issues and takes one operation a cycle. A one-bank swap
       of two full frames therefore needs 192 operations through one port,
       about 333 cycles at the test load in Budgets, over the 300-cycle bound.
   * - swap window margin
     - Each half of the 32-line window covers 12 outstanding extractions at
       zero load and about 16 at the test load, so the window has no margin
       left at the test load.
   * - MIG share of the data ring
     - The lock budget assumes that the swap's path leaves MIG two slots in
       three, while the aging rule alone guarantees one in five, at which a
       direction's 64 lines take about 320 cycles instead of 96. The share
       has been measured at 4 banks only (at least 0.774), so more DAT on the
       path can still stretch the lock.
   * - lane-E ECC counts
     - The ECC events of lane-E reads join the bank's corrected and
       uncorrectable counts through a two-bit saturating count, so some can be
       lost under demand ECC events in every cycle. The error log loses none.
   * - exchange without a reserved way
     - An EOP_EXCHANGE whose own line left the set after the scan places the
       carried line in way 0, so a later install of the same swap that
       expected that way evicts its line. No line is lost, and no test reaches
       this case.
   * - unused swap message fields
     - The line movers do not read the record counts of MIG_LOCKED and
       MIG_STREAM or xf_cmd_count, because they reserve tracker entries as
       the records arrive, but both are still sent and carried.
   * - even and odd roles of a split stream
     - The bank with the lower endpoint number extracts the even line
       indexes, not the initiator, because the mover's command carries no
       role bit.
   * - set and way command on a way that a swap reserved
     - Under the lock such a way looks like one the swap has emptied, so the
       command follows the line of the same index of the leaving page. If a
       parked request brings that line in before the command's last pass, the
       command acts on a line that never sat in the named way, and no test
       reaches this case.
   * - parking from the ingress slots
     - A request parked from its slot skips stage C, so a request to a locked
       frame that is also stale parks until the unlock instead of being
       forwarded at once.
   * - empty entries take inverse ways
     - A non-phantom frame that a swap into a phantom frame leaves empty keeps
       its empty entry until a page arrives, which fills inverse sets and
       causes refusals and homing swaps. How often this happens under the
       migration traffic has not been measured.
   * - map updates fill the remap caches
     - A map broadcast installs both mappings of a swap in every remap cache,
       also for cores that never touch the pages, and can push out a hinted
       entry. The cost in forwarded requests has not been measured.
   * - solo trigger of a page with one sharer
     - It fires at the page's first access from a remote cluster, as the rule
       is written, so only the rate cap and the arbiter hold back a page read
       once from afar.
   * - sharer-mode migration at four banks
     - Every bank is among the four candidates, so every sharer-mode
       migration is cancelled in the four-bank builds.
   * - forwarded hits counted as local
     - BANK_LOCAL_HITS counts a hit where it is served, so a request forwarded
       by a stale remap entry to a bank local to its core counts as local.
       Such requests are rare in ``make perf-migration``.
   * - accesses dropped from the counts
     - A counter command or frame choice that has waited eight cycles behind
       accesses takes the slot, and that cycle's access is not counted.
   * - access events of merges
     - A MERGE that the MSHR answers with RETRY is counted again when its
       request returns.
   * - counter parity
     - A parity error on a counter entry restarts or drops the entry and is
       not logged.
   * - storage margin
     - 16 banks of 64 KiB come to 2.997 percent of bank SRAM
       (dv/unit/storage), so any field added to the tables must be costed
       first.
   * - agent tail latency under overload
     - With two REQ credits per bank shared by 32 outstanding requests, the
       longest wait from accept to injection was about 600 cycles at 4 banks
       in the agent's random test.
   * - a set with every way busy, poisoned or held
     - Fills wait until a busy way frees, and a fill to a set whose ways are
       all poisoned or held is answered with the error flag until a flush or
       invalidate removes a poisoned line. A held way stays until a clk reset.
   * - bridge read queue
     - A read waiting for an earlier write of its line to get its response
       holds up the reads behind it.
   * - module size
     - No module is past the limit of about 600 lines of logic, but zl2_remap
       (586), zl2_tagdir_decide (535) and zl2_heat (528) come close
       (``python3 scripts/logic_lines.py``). The split register block repeats
       a few widths (IRQ, error and MAINT_ADDR) in two modules.
   * - layout margins
     - The agent passes 2.5 ns with 5.0 ps to spare before placement, csr
       holds with +2.0 ps after layout, and the port delays of units inside a
       bank or an agent are a fixed share of the cycle, not a budget per link.
   * - bridge read-after-write hold proof
     - ``make formal`` proves the hold to depth 15 only, because an unbounded
       run of 36 minutes did not decide it.
   * - line mover harness scope
     - The proof covers one two-bank swap at 4 lines a page. The one-bank
       swap, pending-miss records, parity and data errors, parked requests and
       handoffs, and a second swap are checked by the unit bench only.
   * - formal sources read through read_slang
     - Yosys's read_slang gave an MSHR harness model whose cover traces
       disagree with its source, so the proofs read the sources with
       read_verilog. make elab and make synth still use read_slang, and the
       fault has not been placed in the harness or the front end.
   * - mutants proved equivalent outside CI
     - The eqy proofs of the four equivalent rows run only with
       ``scripts/run_mutants.py --eqy``, so CI does not notice an RTL change
       that makes one of them observable. M012 and M023 are waived, which is
       the limit of two.
   * - checkers outside their unit benches
     - The bridge, MSHR and remap checkers run only in their unit benches, and
       the tag checker runs in the tag and bank benches but not in the
       top-level tests. zl2_mig_xfer_swap_checker is bound into the xfer unit
       bench only, because it watches both movers of a swap.
   * - remap symmetry assertions in simulation
     - a_forward_has_inverse and a_inverse_has_forward run only in the remap
       bench's swap test, and they compare answers of one bank, so the
       cross-bank case is left to the proof.
   * - poisoned line evicted by a swap
     - It is reported with cause 5 as a flush would be, but only the tag block
       bench tests it (engine_evict_poisoned). No top-level test makes a
       dirty line meet an uncorrectable error while it moves and then find its
       set full.
   * - engine answer timing
     - The tag block bench (lanes_same_set) checks that no fill takes a way
       held in stages D to F, but no top-level test aims a fill at that
       window.
   * - line mover bench
     - The pipeline model answers every reservation, so a failed reservation
       and the cancelled swap that follows are not exercised with a real
       pipeline.
   * - swap outcomes seen only through registers
     - The top tests read the page maps from MAP_QUERY after each pin and
       after the swaps have gone quiet, so a page that moves and comes back
       between two queries is not seen. The latency tests bound a swap only by
       the PIN_CMD write and the PIN_STATUS read.
   * - errors during a swap, one page set
     - dv/top/test_top_swap_errors.py runs one pin per case at 4 banks of
       64 KiB, where a bank has one page set, so a quarantined set takes a
       line index out of every frame and the destination always gives up the
       same filler frame.
   * - remap parity error after the lock
     - The interface specification does not say what such an error does
       besides letting the swap complete, so test_remap_parity_after_lock and
       test_inverse_parity_after_lock check only the completion, the page
       maps and the data of the other lines.
   * - one-bank swap with errors
     - The one-bank swap of the error tests is a homing swap from an empty
       frame, so only one of its frames streams.
   * - errors placed through the bank's RAM rows
     - The top-level tests flip bits in RAM rows by their hierarchical names,
       so a renamed instance or a new row layout makes those tests fail.
   * - pin causes in the random pin test
     - The model names one outcome for a pin except in three cases, where it
       allows a set: with the triggers on (cause 1 always, and cause 4), for
       a remap set that already holds eight live entries (DONE or cause 4,
       because the table's set index is not specified) and for a destination
       whose counter table may be full (DONE or cause 2).
   * - pin of a frame whose counter set is all pinned
     - A frame pinned while every entry of its counter set already held a
       pin has no counter entry, so the pin query cannot report it, and a
       homing swap that would move it can still be named and then refused.
   * - lane E under demand on one sub-bank
     - Lane E never takes a sub-bank that demand picks in every cycle, so an
       engine operation can wait as long as such a stream lasts. The tag
       block bench leaves demand gaps for that reason.
   * - pin query timing and the remap harness
     - The counter table's pin query compares 8 tags against 16 ways and
       passes ``make synth-unit UNIT=zl2_heat``, but the whole bank has not
       been synthesized with it. The remap proof's harness does not drive
       lk_hold, and no liveness property depends on it.
   * - error flag of an upgrade in the L1 model
     - dv/top/cluster.py ignores m_rsp_err on an upgrade, so only the cover
       point tests, which replace that handler, and later uses of the line
       would notice an unexpected error flag.
   * - forward queue in the bank bench
     - Every page of the bank testbench is homed in the bank, so its forward
       queue is filled only by stale requests (bank forward_queue_full).
   * - run after a clk reset against power-on
     - A read answered 4 cycles later after a clk reset than after power-on
       was once reported at 4 banks, seed 25, and test_reset_repeats_power_on
       has not reproduced it. The latency tests therefore run their setup and
       warm-up once before the passes they compare.
   * - coverage of the last session only
     - ``make coverage`` reports the coverage files of the last pytest
       session, so CI must run it right after the whole of ``make test``.
   * - coverage cost
     - Line coverage adds about a quarter to the CPU time of the builds and a
       quarter to a half to that of the runs. ``COVERAGE=0 make test`` builds
       without it, and ``make coverage`` then fails.
   * - high load at 4 banks
     - The latency tests' high-load pass cannot take the pair's banks past
       about half their cycles at 4 banks, because the four cores' own
       request tags run out first, so the 4-bank high-load figures are near
       the test load.
