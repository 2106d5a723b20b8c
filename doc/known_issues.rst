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
     - The properties hold over a whole swap to depth 104 under one
       schedule with every delay at its least (``make formal-mig_xfer``,
       swap task, 50 minutes) and to depth 48 with free delays on both
       engine ports (bmc task). A free-delay bmc reached only depth 49 in
       30 minutes (free task) and 46 with tighter delay bounds (free_tight)
       before the window head and a retried slot were looked up apart, so
       the swap bound of 260 cycles is not proved for every schedule. abc
       pdr proves own_frame without a bound (prove task) and leaves the
       other eight properties undecided after 30 minutes. The induction
       step is undecided within 30 minutes at k=1 (induct_cti) and k=3
       (induct). With the invariants task's fixed start and schedule, abc
       pdr proves own_frame, inv_phase and inv_retry without a bound and
       leaves the rest undecided after 30 minutes (invariants_pdr). The
       invariants that relate a mover to the harness's models have no
       simulation twin.
   * - installs in lane D and a second mover port
     - The second port waits in a cycle in which the first port retries a
       window operation, because the window RAM has one read port.
   * - two lost cycles in one pass
     - Engine writes at B in two data sub-banks can mask a fill and an
       ingress slot in one cycle, and the slot, after losing lane D to the
       fill, can meet the next engine write at B, so it waits two cycles in
       one pass (D2). The fix, both engine picks leaving out the sub-bank of
       every offered demand source, failed ``make synth-unit
       UNIT=zl2_tagdir_pipe`` by 268 ps on lane E's tag read address and is
       not built.
   * - bank units without a layout
     - mshr, mig, mig_xfer, tagdir_pipe, tagdir_egress, evict and data have
       no ``make pnr`` result. heat (36,581 cells after the flow's
       synthesis) met its budgets before placement with +758.6 ps (OpenSTA
       on the flow's netlist under the present SDC) but has not been laid
       out. Before placement (``make pnr-timing``), mig (24,182 cells)
       meets its budgets with +92.0 ps and mshr (28,276) with +322.3 ps.
       The layout of mig met setup (+54.5 ps at WC) and hold after global
       routing, and its run stopped during the first detail-routing pass.
       evict (36,140 cells) meets before placement with +274.7 ps, now that
       its acks, inverse answer, line lookup, maintenance release, lock
       flag and error report have link rows, but has not been laid out.
       tagdir_pipe (67,219 cells) fails by 880.9 ps, from ``trk_op_addr``
       to ``tag_le_rd_set``. The glue of zl2_bank, zl2_tagdir and zl2_top
       is in no unit.
   * - units too large for a layout
     - ring_data (72,780 cells) is past the 60,000 cells that a 24 GiB
       machine can lay out, and tagdir_array (99,897 cells after the flow's
       synthesis, with its write buffer of 12 entries) has no submodule to
       take its place. ring_ctrl (21,587 cells), the bridge's write buffer
       RAM (mem_write_ram, 21,548) and the agent's rdata unit (14,491) have
       not been laid out. Before placement (``make pnr-timing``) they meet
       their budgets with +146.9, +717.6 and +431.0 ps.
   * - agent units
     - agent_snoop and agent_lookup are laid out and meet their budgets,
       agent_lookup with +2.1 ps of setup slack at WC from ``hint_hit``.
       agent_table and agent_remap meet theirs before placement (``make
       pnr-timing``, +118.0 and +99.2 ps) but have not been laid out,
       because each needs about 12 GB and the machine had less free. The
       links of the request's remap lookup, of the cache's second port and
       of the lookups' issue split a cycle that the assembled agent runs
       through two units, so their margins are small. The request's
       own read port in the remap caches adds about 9,100 cells to
       agent_remap (52,309 against 43,210).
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
     - Not met. The page was answered within 251 cycles in swap_latency,
       296 in r1_farthest_pair, 274 in r3_sixteen_parked and 263 in the
       one-bank homing swap, but in up to 337 in the one-bank swap of two
       full frames (``make test``, test_mig_latency). The slowest request
       had waited 92 cycles for a REQ credit of its remote agent when the
       lock came, then 210 for the lock and 35 for its replay. With two
       credits per agent and bank the remote cluster's requests take 109 to
       122 cycles on average without any swap (architecture description,
       Swap lock).
   * - other pages within 8 cycles more, 4 banks of 64 KiB
     - Not met. Other pages gained up to 77, 25, 56, 12 and 10 cycles in
       swap_latency, r1_farthest_pair, r3_sixteen_parked,
       one_bank_sixteen_parked and one_bank_full_frames (``make test``,
       test_mig_latency). The largest gains fall on requests that the swap moved by a cycle or two
       in a queue that is full without the swap, the remote agent's REQ
       credits, the one SNP credit per bank and agent, which the tracker
       serves round robin, or the order of several cores' requests to one
       line (architecture description, Budgets). After the unlock the
       gains also carry the page's own traffic (Weaknesses, other-page
       gains include moved traffic).
   * - swap bounds on the migration build
     - Not met. On banks 0 and 4 the page was answered within 243, 270 and
       185 cycles in swap_latency, r1_farthest_pair and r3_sixteen_parked,
       but other pages gained up to 19, 36 and 58 cycles. The one-bank
       homing swap meets both bounds, with the page within 189 cycles and
       other pages at most 8 cycles later (``make test-long``,
       test_mig_latency_long, b8_256k).
   * - swap bounds on the full build and at 16 banks of 64 KiB
     - Not met. On banks 0 and 8 both builds answered the page within 343
       cycles in swap_latency (one request over 300) and 258 in
       r3_sixteen_parked, and within 298 in r1_farthest_pair on the full
       build and 259 at 64 KiB. Other pages gained up to 64, 85 and 82 (50
       at 64 KiB) cycles. The one-bank swap answered the page within 202
       cycles with gains up to 18 (``make test-long``,
       test_mig_latency_long). The three two-bank entries of each build
       also fail the load check, because one bank of the pair picks a
       lane-D operation in 0.603 to 0.617 of the cycles without the swap,
       above the test load's 0.60. In test_top_sweep_migration at 16 banks
       of 64 KiB, test_random_pins seed 6 answered one of 24 requests to a
       page being swapped in 350 cycles.
   * - local hits with migration, other seeds
     - The target is met at seed 41 with 81.7 percent of L2 hits local
       (``make perf-migration``), but no other seed has run, and the traffic
       sends no TLB-fill hints.
   * - long entries of ``make test-long``
     - All 65 long entries ran on this version with pytest, a few at a time
       and each large model alone, with the checkers bound and without
       coverage. ``make test-long`` has not run as one command. Every entry
       passed except the strict expected failures of Failing tests, eleven
       entries of test_mig_latency_long and
       test_top_sweep_migration[b16_64k_w512].
   * - CI on two cores
     - Not measured. The test stage of ``bash .ci/run`` took 3,932 CPU
       seconds of model builds and 2,605 of runs on 8 cores, so it would
       take at least 55 minutes on two, with mutants and formal after it,
       inside the CI limit of 120 minutes.
   * - 400 MHz for the whole bank
     - Met only before placement, with 87.7 ps to spare (Synthesis and
       timing, Results). The bank has not been laid out as a whole, and the
       synthesis run gives no buffer tree to a net that fans out into other
       modules.
   * - store-slot retires
     - zl2_tracker retires store slot k into the same vector as tracker
       entry k, so a request waiting on entry k also wakes when slot k's
       record leaves, and waits again.
   * - layout of tracker
     - Not finished. The look answer, from ``look_lane`` (due at 450)
       through the pick of the highest hit to ``look_txn`` (due at the half
       split), has +140.2 ps before placement and fails by 91.1 ps at WC
       after global routing. Detail routing had 17,923 violations left
       after its first pass and had not finished.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - test
     - reason
   * - test_mig_latency[b4_64k-swap_latency],
       test_mig_latency[b4_64k-r1_farthest_pair],
       test_mig_latency[b4_64k-r3_sixteen_parked],
       test_mig_latency[b4_64k-one_bank_sixteen_parked],
       test_mig_latency[b4_64k-one_bank_full_frames]
     - Strict expected failures on the two swap latency bounds (Targets).
       Every other check of these tests passes.
   * - test_mig_latency_long[b8_256k-swap_latency],
       test_mig_latency_long[b8_256k-r1_farthest_pair],
       test_mig_latency_long[b8_256k-r3_sixteen_parked] (slow)
     - Strict expected failures on the bound for other pages (Targets).
       Every other check of these tests passes.
   * - test_mig_latency_long[full-swap_latency],
       test_mig_latency_long[full-r1_farthest_pair],
       test_mig_latency_long[full-r3_sixteen_parked],
       and the same three at b16_64k_w512 (slow)
     - Strict expected failures. One bank of the pair is loaded above the
       range of the test load (Targets), and the bounds are missed as well.
       The runner ends every failed check alike, so the mark also takes any
       other failure of these entries.
   * - test_mig_latency_long[full-one_bank_sixteen_parked],
       test_mig_latency_long[b16_64k_w512-one_bank_sixteen_parked] (slow)
     - Strict expected failures on the bound for other pages (Targets).
       Every other check of these tests passes.
   * - test_top_sweep_migration[b16_64k_w512] (slow)
     - Strict expected failure. test_random_pins seed 6 answers a request to
       a page being swapped in 350 cycles, above the 300 of the swap
       service bound. test_random_migration seed 7 passes, but the mark
       would also take its failure.

Weaknesses found
----------------

.. list-table::
   :header-rows: 1

   * - weakness
     - reason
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
   * - exchange without a reserved way
     - An EOP_EXCHANGE whose own line left the set after the scan places the
       carried line in way 0, so a later install of the same swap that
       expected that way evicts its line. No line is lost, and no test reaches
       this case.
   * - unused swap message fields
     - The line movers do not read the record counts of MIG_LOCKED and
       MIG_STREAM or xf_cmd_count, because they reserve store slots as the
       records arrive, but both are still sent and carried.
   * - swap start waits for the record store
     - XF_RESERVE ends only with the bank's record store empty, and that wait
       has no cycle bound of its own. The records drain as tracker entries
       retire, ahead of demand's new misses, so a bank whose every entry
       stays busy delays the start of its next swap, which meanwhile holds
       its permit and reservations. No request waits for it, and no
       top-level test measures it.
   * - record store in the proofs
     - The tag block and pipeline proofs take the store's lookup, its free
       and reserved slots and the fill's entry as free inputs, and the line
       mover proof ties the store to empty, so the wait at XF_RESERVE is
       checked only in simulation (zl2_tracker_checker, the line mover bench).
   * - maintenance wait on a traded record
     - A maintenance command that waits on a demand record is woken when
       that entry retires. If a fill trades the record into the store, the
       entry retires only with the fill's own completion ack, so the command
       wakes later than it would have, and then waits on the slot.
   * - even and odd roles of a split stream
     - The bank with the lower endpoint number extracts the even line
       indexes, not the initiator, because the mover's command carries no
       role bit.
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
     - A read held behind a write of its line waits in a park of one entry,
       which reads of other lines pass. A second held read waits at the
       queue head and holds up the reads behind it, and while a read is
       parked the head gets the hold compare only every other cycle.
   * - write acknowledgment with the AXI writes stopped
     - In test_f1_refused_head_of_tracker_queue, with AW and W stopped, the
       second of two victims of one bank was acknowledged and the frame's
       drain ended, so a third victim was needed to hold the lock. The
       message table says the bridge answers once the line is complete and
       the bank's other slot is free. Whether the first line had already
       left its slot was not traced.
   * - module size
     - No module is past the limit of about 600 lines of logic, but zl2_remap
       (586), zl2_tagdir_decide (535) and zl2_heat (528) come close
       (``python3 scripts/logic_lines.py``). The split register block repeats
       a few widths (IRQ, error and MAINT_ADDR) in two modules.
   * - layout margins
     - csr holds with +2.6 ps after layout. place meets setup with +5.7 ps
       at the slow corner, at ``mv_valid`` (a flop straight to the port,
       due at 150 ps), and agent_lookup with +2.1 ps, from the remap
       cache's second hit into the slot pages.
   * - port budgets inside a bank or an agent
     - A link between two units is split in half unless the SDC gives it an
       arrival of its own, and no timing of the assembled bank or agent
       backs those splits. A unit can therefore meet its budget while a path
       across units does not fit the cycle, and a unit whose through paths
       need another split fails until its links get rows (Synthesis and
       timing, Layout constraints). The eviction buffer's rows give
       zl2_tagdir_pipe's ``ev_look_set`` and ``ev_look_tag`` 450 ps, which
       no run of the pipe has timed, and the pipe takes ``err_port_busy``
       and drives ``err_valid`` from it, both at the half split. The
       ``m_err_*`` ports of zl2_remap and zl2_maint keep the register-link
       class, although they go into the bank's error select.
   * - timing of the top's glue from the units' ports
     - The top run of ``make synth`` keeps the banks, agents, ring stops,
       bridges and register block as black boxes, so it times no path from
       their outputs into the migration arbiter or the proximity table.
       Those two are timed only on their own (``make synth-unit``), with
       the script's flat 750 ps delay on every input (Synthesis and timing,
       Results).
   * - line mover harness scope
     - The proof covers one two-bank swap at 4 lines a page. The one-bank
       swap, pending-miss records, parity and data errors, parked requests and
       handoffs, and a second swap are checked by the unit bench only. The
       engine model holds three operations, fewer than the six of the
       engine queue.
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
   * - one unexplained assertion failure
     - One run of test_zl2_bank_half_ring_small stopped on
       a_grant_names_one_owner at 850 ns, on the model before the last stage
       C changes were complete. Eight reruns of the same model and a fresh
       build passed, and nothing random in the bench explains it.
   * - checkers outside the top-level models
     - The checkers of dv/sva are bound in every flat top-level model, except
       zl2_bank_checker, whose a_mig_idle assumes the bank bench's traffic
       without MIG flits, and zl2_mig_xfer_swap_checker, which watches both
       movers of a swap in the xfer bench. Every assertion is held off until
       the first clk reset ends, because flops start at random values.
   * - remap symmetry assertions in simulation
     - a_forward_has_inverse and a_inverse_has_forward run only in the remap
       bench's swap test, and they compare answers of one bank, so the
       cross-bank case is left to the proof.
   * - engine answer timing
     - The tag block bench (lanes_same_set) checks that no fill takes a way
       held in stages D to F, but no top-level test aims a fill at that
       window.
   * - line mover bench
     - The pipeline model answers every reservation, so a failed reservation
       and the cancelled swap that follows are not exercised with a real
       pipeline.
   * - requests queued before a lock
     - A request that still waits for its agent's request credits when the
       lock is set parks, and its earlier wait adds to the lock. This takes
       the one-bank swap of two full frames past 300 cycles (design review,
       D4). A third REQ credit per agent and bank shortens that wait at 4
       banks (Targets), and only replaying a parked request once its own
       line has moved would bound it.
   * - REQ credits at the test load
     - With two REQ credits per agent and bank the remote cluster of each
       bank of the latency tests' pair cannot deliver the test load, so the
       pair's banks reach 0.41 to 0.47 lane-D picks per cycle against the
       0.5 planned. The load check of the latency tests does not see this,
       because the port wait ends at the cluster port's handshake.
   * - look port before the drain ends
     - An extraction of a frame that has not drained needs the tracker's one
       look port, which lane E has only in a cycle without a lane-D pick.
       It cost the initiator's stream 31 cycles in test_mig_latency
       [b4_64k-swap_latency]. The same holds after the drain, for every
       later extraction of a frame into which the swap has installed a
       carried record, and while an eviction of its own waits for its write.
       A per-line busy report would need no lookup.
   * - commits behind the swap's own evictions
     - xf_drained also waits for the write of an eviction that the swap
       itself made before the drain ended, which holds the commits until its
       ack.
   * - other-page gains include moved traffic
     - The pass with the swap is compared with passes in which the page
       never moves, so after the unlock the destination bank carries the
       page's own requests and its other pages slow down while the source's
       speed up by about as much. A pass with the pages already in their new
       frames would separate that from the swap's own cost.
   * - latency figures and initial values
     - The latency figures change with the random initial values of state
       that reset does not clear (281 or 295 cycles for the page in one 4-bank
       test on one tree), so each figure holds for the model's seed as
       built.
   * - first edges of the bank bench
     - The bank bench runs every entry at Verilator seed 1. At seeds 2 and
       5 the ring throughput entry stops in the first clock edges, on
       a_quiet_in_reset and a_store_one_place, because the clock's first
       drive from a random start need not be an edge and those checkers
       then read flops that no reset edge has cleared yet. No check yet
       waits for the first edge in reset.
   * - agent lookup port
     - The request's remap lookup ORs the hits of all 64 entries of a
       cache, which is right only while a page sits in at most one entry.
       No assertion checks that.
   * - phantom frame counts under another pin
     - A phantom frame's counter entry lives only in the way its CPN names,
       so while that way holds another frame's pinned entry the phantom
       frame's accesses are not counted.
   * - swaps held back by a waiting pin
     - While a pin or unpin waits for its permit, triggered swaps with its
       bank are refused and counted as cancellations, and other pairs start
       only while two of the four slots are free.
   * - pins beside triggered swaps
     - A pin whose page's bank is the partner of a triggered swap when the
       pin arrives fails at once with cause 1, as specified, and its claim
       ends with it. Under steady triggers most pins of the bound test
       (test_trigger_pin_bound) fail so, and a software retry can keep
       failing for as long as the triggers keep the bank busy.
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
       passes ``make synth-unit UNIT=zl2_heat`` and the whole bank's
       synthesis (Synthesis and timing, Results). The remap proof's harness does not drive
       lk_hold, and no liveness property depends on it.
   * - forward queue in the bank bench
     - Every page of the bank testbench is homed in the bank, so its forward
       queue is filled only by stale requests (bank forward_queue_full).
   * - run after a clk reset against power-on
     - A read answered 4 cycles later after a clk reset than after power-on
       was once reported at 4 banks, seed 25, and test_reset_repeats_power_on
       has not reproduced it. The latency tests therefore run their setup and
       warm-up once before the passes they compare.
   * - pins at 16 banks
     - In test_top_sweep_migration at 16 banks, test_random_pins seed 6 runs
       its pins beside the triggers, and 9 or 10 of its 11 pins fail with
       cause 1 because a triggered swap holds a bank of the pair. Pins that
       complete are therefore tested at 16 banks only once or twice per run.
   * - swap traffic of the random pin tests
     - test_random_pins sets no least number of requests to pages being
       swapped, and that number follows the design's timing. Seed 2 with
       three times the pins made 467 such requests on an earlier version and
       284 on this one.
   * - timing table of parallel pytest runs
     - Every pytest run clears build/sim/timing.tsv and the coverage files
       when it starts, so two runs on one build root lose each other's
       earlier records. ZL2_BUILD gives a run a root of its own.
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
   * - grants from outside the slots
     - The bound of Waiting requests counts slot requests only. Merged
       requests of a fill, replays of parked or handed-over requests and the
       line mover can take a line or a tracker entry ahead of a waiting slot
       request, each within its own limits.
   * - tracker queue
     - The wait bound of Waiting requests holds for each stay in the queue.
       A member that stage C sends back for another resource (a busy line,
       a full response queue, eviction buffer, forward queue or park buffer)
       leaves the queue and takes a new ticket if it later finds no entry.
       A take by the record store of a swap can refuse a promised member,
       which then waits for the next free entry.
   * - a line behind a maintenance command
     - Requests to a line wait behind a maintenance command of that line
       that is refused for a full forward queue or park buffer, for as long
       as it stays refused, and behind one refused for a full eviction
       buffer until its pass after the next entry frees. A command by set
       and way is ordered by the address in its flit, which need not be the
       line it acts on.
   * - maintenance slot and free eviction entries
     - Only a command already sent back for a full eviction buffer is put
       first. Before its first pass a command waits behind the tracker
       queue and the fills at stage A as any slot request, with the entry
       kept meanwhile (in test_maint_refused_under_fills it passed 49 cycles
       after the first release, ``make test``, test_weak_maint_refused). A
       command sent back passes stage C within 16 cycles of the release only
       while stage A is open and the read-data queue has room. While a
       command waits in a slot, even for a busy line, the bank's other
       operations have one eviction entry fewer, and a fill that finds only
       the kept entry is sent back and offered again at once. A command
       replayed after a swap keeps its entry, but its retry is offered as
       any replay, so no cycle bound holds for it.
   * - second pclk reset during an abandoned access
     - The register block holds one access besides the one its request
       carries. After a pclk reset, until the access it cut has finished on
       clk, a new clk-domain access is not taken, so a second pclk reset that
       cuts it drops it (a MAP_QUERY write then does no lookup). No test
       reaches this case.
   * - skew inside the register block's synchronizers
     - Each synchronizer of the register block carries several levels, and
       no simulation lets them resolve in different cycles. The reset
       recovery was worked through by hand for a skew of one cycle only.
