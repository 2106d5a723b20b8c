Known issues
============

This list holds every feature not yet built or not yet working, every missed
or unmeasured target, every failing test and every weakness found so far, a
line and a reason each. Work lands with these open, and a release closes them.

Features not built or not working
---------------------------------

.. list-table::
   :header-rows: 1

   * - item
     - reason and effect
   * - swaps at the top level
     - pins, unpins, page queries and triggered migrations run their swaps
       to the end at the top level with the data checked, and a frame that a
       swap leaves empty keeps an empty inverse entry (doc/design_review.rst,
       B5). The service bound of a swap is not met (Targets)
   * - homing swaps
     - built in zl2_mig and run in its unit bench. The top tests that fill
       a remap set (test_r10_pinned_not_homed, test_r12_inverse_set_full,
       test_homing_of_hot_page) pass with the empty inverse entry. The
       remap unit skips an inverse victim whose own page is pinned, but it
       cannot see a pin that another bank holds. A forward victim whose
       frame holds a pinned page, or an inverse victim whose occupant is
       pinned, is still named when that page's pin bit lives at another
       bank, and its homing swap is refused there, which costs a cancelled
       attempt.
       The skipped victims are tested in the remap unit bench only
       (homing_victims_skip_pinned_pages), because no top-level test fills
       an inverse set around a pinned page
   * - homing of a phantom inverse victim
     - an inverse victim whose frame is phantom has no page to bring home,
       and its homing swap is dropped
   * - formal proofs (SymbiYosys)
     - partly built. ``make formal`` proves that the bridge never reuses a
       busy AXI ID and that the MSHR sends one memory read per line until
       its fill is acknowledged (both unbounded, abc pdr), and the bridge's
       read-after-write hold to depth 15 only (smtbmc, an unbounded run of
       36 minutes did not decide it). Of the requirements' four invariants
       two are proved in part. The single writer or many readers, with
       inclusion, is proved at the tag block only: its stage C decisions for
       every input and its array without a bound, but its pipeline to depth
       20 only (``make formal-tagdir_pipe``, outside ``make formal``,
       because abc pdr ran 56 minutes without deciding it). The tracker, the
       eviction buffer's back-invalidation snoops and the answers at the
       ring port are outside that proof. The remap symmetry is proved
       without a bound for two zl2_remap under a model of the swap engine,
       with one way per set, no pins and one swap at a time. It runs as
       ``make formal-remap`` and not in ``make formal``, because its cover
       task needs 30 minutes to reach a completed swap and the checks of an
       empty and a phantom frame, and its homing swap (about 95 steps) was
       not reached, so the target fails. The other two invariants rest on
       the swap engine and line mover. The line mover's harness (two movers
       of one two-bank swap, ``make formal-mig_xfer``, not in ``make
       formal``) passed to depth 48 with no failure, which reaches the first
       exchanges of the stream but not the end of a swap, and abc pdr proved
       only own_frame, so the target fails (top-level verification, Formal
       proofs and its Line mover section)
   * - make pnr
     - written, and run on part of the build (Synthesis and timing, Layout).
       csr, place, maint and fill_buffer meet every layout target.
       bank_landing is routed with no DRC violation but fails setup by
       365.2 ps and hold by 2.7 ps after two runs, and the tracker's first
       run is 973.5 ps short on the lock_frame to lock_records path
       (Synthesis and timing, Layout results). bank_ingress and remap
       were still running, and mshr, tagdir_egress, heat, evict and data
       (27,837 to 55,556 cells after synthesis) have not been laid out.
       tagdir_array (71,469 cells) is past the 60,000 cells that a 24 GiB
       machine can lay out, as are the agent (119,053), the ring stop
       (95,066) and the bridge (98,288). The agent's own units stand in for
       it but have not been laid out, and make pnr has no units below the
       ring stop, the bridge or the tag array. tagdir_pipe, mig and
       mig_xfer have not been through make pnr. The glue of zl2_bank,
       zl2_tagdir and zl2_top is in no unit. The synthesized netlist of the
       whole build has not been simulated, and no top-level test has run on
       a netlist. make netlist checks each unit's netlist from X through
       reset in Icarus. csr, ring, mem, agent, agent_lookup, place,
       tracker, bank_landing, maint and fill_buffer passed, the agent and
       bank_landing with the fakeregfile_32x46 model. The fakeram7 models
       have run in no test, because no unit with those macros has been
       laid out by make pnr
   * - mutants in CI
     - the rows of every unit run in CI (dv/mutants_enabled.txt). The
       eqy proofs of the four equivalent rows run only with
       ``scripts/run_mutants.py --eqy``, so CI does not notice an RTL change
       that makes one of them observable. M011 and M013, which no test can
       kill, were proved again with the second issue lane (commit ac5565f,
       doc/verification.rst). The set and way fix and the timing change of
       the victim choice both changed the tag pipeline afterwards, and the
       proofs of M011 and M013 on the merged RTL are described in
       doc/verification.rst. M012 and M023 stay waived, which is within the
       limit of two

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - state
   * - swap service within 300 cycles, other pages within 8 cycles
     - not met at 4 banks of 64 KiB, measured as doc/verification.rst
       describes (Swap latency measurement) in the four entries of
       test_mig_latency (dv/top/test_top_mig.py, ``make test``, seed 25)
       on the tree with the second issue lane and the split line mover.
       With the pair's banks at 0.42 to 0.46 operations per cycle:

       * test_swap_latency answered every request to the page within 295
         cycles, and other pages of the two banks gained up to 39 cycles
         (9 of 147 requests over 8);
       * test_r1_farthest_pair answered the page within 263 cycles, and
         other pages gained up to 39 (10 of 162 over 8);
       * test_r3_sixteen_parked, with 20 requests to the page held at once,
         answered the page in up to 309 cycles (1 of 89 over 300), and
         other pages gained up to 98 (17 of 130 over 8);
       * test_one_bank_sixteen_parked, a one-bank homing swap, answered the
         page in up to 403 cycles (8 of 78 over 300), while other pages of
         the bank gained at most 4 cycles.

       Before the second issue lane the same entries gave 336, 363, 388 and
       416 cycles for the page and gains of 68, 58, 62 and 57 cycles. The
       lane takes the gains of the lock down, so what is left of the 8-cycle
       miss comes mostly from queues around the swap: the 4-bank build
       cannot take the specified load below saturation. Each cluster has two
       REQ credits per bank, and in the passes without a swap the two-bank
       tests already waited 88 to 120 cycles on average at the cluster port,
       and a request to the remote bank of the pair took 119 to 197 cycles
       on average from its handshake to its data, so a gain measured there
       includes time spent in queues that the swap lengthened. The one-bank
       swap misses the 300-cycle bound as its lock budget predicts (Budgets,
       and the one-bank swap lock time below). After two attempts of the
       earlier versions and this third change, the bounds stay missed
       targets of this version.

       The setup and warm-up of every latency test run once before the
       passes they compare, because a pass straight after the power-on
       reset once differed from the same pass after a clk reset by 4 cycles
       (Weaknesses, run after a clk reset). Every pass after the first
       agreed cycle for cycle.

       On the migration build (test_mig_latency_long[b8_256k-...], ``make
       test-long``, commit fc627a4, banks 0 and 4 at 0.45 to 0.51 operations
       per cycle) the page was answered within 389, 483, 328 and 358 cycles,
       and other pages gained up to 170, 188, 125 and 70 cycles, against 440,
       466, 337 and 528 and 171, 204, 104 and 44 before the second issue
       lane. Its ports queue little without the swap (1 to 46 cycles on
       average), so these gains come mostly from the swap itself. On the
       full build (banks 0 and 8) test_swap_latency answered the page in up
       to 793 cycles (46 of 95 over 300) and other pages gained up to 495
       (165 of 335 over 8), with the ports already queueing 182 cycles on
       average without the swap. test_r1_farthest_pair gave 1115 and 302
       cycles there, and the one-bank homing swap 1151 and 193. Why the full
       build's swaps take two to three times as long as the migration
       build's has not been analysed. test_r3_sixteen_parked at the full
       build fails its load check (Failing tests), and 16 banks of 64 KiB
       have no result with this measurement,
       and the MIG share has been measured at 4 banks only (Failing tests)
   * - at least 75 percent local hits with migration
     - met on the migration build, seed 41. ``make perf-migration``
       (dv/top/test_perf_migration.py) counted 82.0 percent of L2 hits
       local with migration (89,264 local and 19,585 remote) and 30.7
       percent without (31,502 and 71,090), over 101,098 cycles (84.1 and
       30.8 percent in the second half). With migration there were 28 swaps
       and 17,510 cancellations, 2,884 of them refused permits, at T1 8, T2
       32 and a rate cap of 256. The counters count a hit where it is
       served. The traffic sends no TLB-fill hints, and map broadcasts
       install the moved pages in every remap cache. Before that install
       was built, the same run gave 81.0 and 30.8 percent, but with
       migration the banks served only 53,773 hits, because requests to a
       moved page went to its OS home first and were forwarded. On that
       version ``ZL2_PERF_HINTS=0.002`` (a hint for one of its own pages
       every 500 cycles per core) gave 81.8 and 30.7 percent, and the
       test's SEED set to 42 by hand 81.4 and 34.4 percent. Other seeds
       have not been run
   * - long entries outside CI
     - the parameter sweeps, the 16-bank throughput entry and the full-build
       latency entry run only in ``make test-long`` (ZL2_SLOW=1), because
       each needs a model of its own. A 16-bank model takes about 20 minutes
       and 1,500 s of CPU time to build with the lean flags on a quiet
       machine. On the loaded machine of the last run the migration build's
       model took 56 minutes and the full build's latency model 98 minutes
       (top-level verification, Long entries with the second issue lane).
       With the second issue lane (commit fc627a4) the migration build's four
       latency entries are strict expected failures on the bounds and
       test_gap_resets_migration_build passed, and the full build's
       test_swap_latency failed on the bounds alone. The other full-build
       latency entries, the 16-bank entries and the sweeps have no result
       with the lane yet, and test_top_latency_full has run only as its
       zero-load case on the full build's latency model (11 and 21 cycles,
       top-level verification, Long entries with the second issue lane). Before the lane
       (commit 17b48d9) the 16-bank throughput entry passed, the swaps and
       triggers entries at 16 banks of 64 KiB and at 8 banks of 256 KiB with
       the 256-bit ring failed (Failing tests), and the other entries at 4
       banks of 256 KiB, 8 banks of 64 KiB and 8 banks of 256 KiB passed. The
       entries at 16 banks with the 256-bit ring have not been run since the
       ring, bank and migration changes, and test_top_latency_full last
       passed before them (11 and 21 cycles). The 256-bit ring and agent
       benches at 8 and 16 banks moved to ``make test-long`` as well and were
       last run by ``make test`` before that move
   * - CI within half an hour
     - met on 8 cores at a light load (755 s for the six targets on commit
       78e5911, top-level verification, CI time), but on commit 12bbcf5,
       beside other builds at a load average of 8 to 40, the run took 2,926
       s, and the tag block's proofs added to make formal now take as long
       as the tests there. Not measured on two cores, where the CPU time
       points to well over half an hour
   * - 400 MHz on ASAP7, before placement
     - not met. The whole bank fails by 625.3 ps (``make synth``, bank, on
       commit f8d2eaf), from stage C through the decision, the engine and
       the tracker's retire into a request slot's state, and by 247.5 ps
       the same way into a stage D register. The tracker's retire has been
       registered since, which takes the stage C free off the retire
       outputs in the tracker alone (``make synth-unit UNIT=zl2_tracker``,
       doc/synthesis.rst, Bank long paths). On commit 60876e3, which has
       that change, the swap lock-time change, the maintenance and remap
       work and the swap latency changes, the bank fails by 579.6 ps
       (``make synth SYNTH_UNITS=bank SYNTH_JOBS=1``), from the line
       mover's park table into the mover's own registers. Into the units
       of doc/synthesis.rst (Counter, MSHR, remap and tracker paths), the
       home queue, the counters' decide stage and the path from the request
       slots into the MSHR now pass, and the tracker's record count passes
       alone (-18.8 ps left in zl2_tracker on an input-to-output snoop path).
       Still failing there: the park table through the scheduler to a remap
       table macro address (-347.0 ps) and into the MSHR's lookup answer
       queue (-264.1 ps, and -43.4 ps into one register after the answer
       queue change of commit 6ba8930, where the bank fails by 452.2 ps),
       a request slot to the remap address (-56.5 ps),
       and stage C to a tracker entry (-139.5 ps). The same run's bank
       stages (syn/time_stages.sh) give these other failing stages, worst
       path into each: the tag macros (-452.2 ps) and the eviction buffer
       (-307.4 ps) from the park table, the data rows (-211.8 ps), the
       request slots (-163.2 ps), the landing buffer (-106.3 ps) and the tag
       pipeline's own registers (-24.0 ps), which have not been worked on.
       The run before the fill, array, engine and counter changes failed
       by 1,599.1 ps (doc/synthesis.rst, Bank long paths).
       The agent passes at +5.0 ps (``make
       synth-unit UNIT=zl2_agent HIER=1``, commit b169900), with hints
       registered before they probe the remap cache and the REQ credit
       counts built for both outcomes ahead of the request's bank. It failed
       by 135.2 ps from s_hint_page before (-477.7 ps before the probe
       select changes), and its margin is thin, so wires will decide it. The ring stop passes alone at +469.1 ps
       (``make synth``, ring), and with its agent and banks every path
       through it passes, the worst at +4.4 ps (syn/time_cluster.sh in
       ``make synth``, -125.4 ps before the bypass picks were made side by
       side). The data macro inputs pass at +896.3 ps with a register stage
       per macro row (``make synth-unit UNIT=zl2_data``), zl2_mem at +337.2
       ps and zl2_csr pass. With the second issue lane, ``make synth-unit
       UNIT=zl2_tagdir_pipe`` failed by 266.1 ps on commit fc627a4 (210.8
       ps in an earlier run), from the tracker's busy ways and the mover's
       reserved ways through the victim choice of both lanes into the tag
       write words. With both lookups made at B and the tag write words
       registered in the pipe it fails by 159.8 ps on commit 7e5009c, from
       the tracker's registered busy ways, which the unit times as an input,
       through lane D's victim entry to ``ev_alloc_tag``, and by 2.1 ps from
       a register to ``event_local_hit`` (doc/synthesis.rst, Victim choice
       and tag write words). The tag write words now pass with 285.9 ps to
       spare. Moving the busy-ways register from the tracker into the pipe
       has not been done. The lock-frame compare (-574.6 ps before) now
       sits at stage B. The tracker's snoop path (-18.8 ps) has not been
       worked on, and zl2_tracker has not been synthesized alone since its
       busy-ways lookup moved to B. The bank has not been synthesized whole
       since the second issue lane. A run of ``make synth SYNTH_UNITS=bank
       SYNTH_JOBS=1`` on commit fc627a4 at nice 19 stopped at the script's
       90-minute limit in the generic optimization, with about ten minutes
       of processor time on a machine with a load average above 30.
       These figures are before placement. The units laid out by make pnr
       are listed under make pnr above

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
     - strict expected failures on the two swap latency bounds (Targets
       above). Every other check of these tests passes
   * - test_mig_latency_long[b8_256k-swap_latency],
       test_mig_latency_long[b8_256k-r1_farthest_pair],
       test_mig_latency_long[b8_256k-r3_sixteen_parked],
       test_mig_latency_long[b8_256k-one_bank_sixteen_parked] (slow)
     - strict expected failures on the two swap latency bounds (Targets
       above), on commit fc627a4. Every other check of these tests passes
   * - test_mig_latency_long[full-swap_latency],
       test_mig_latency_long[full-r1_farthest_pair],
       test_mig_latency_long[full-one_bank_sixteen_parked] (slow)
     - strict expected failures on the two swap latency bounds (Targets
       above), on commit fc627a4. Every other check passes
   * - test_mig_latency_long[full-r3_sixteen_parked] (slow)
     - fails on commit fc627a4, run on the full build's model without
       coverage: bank 0 took 0.375 operations per cycle in the passes
       without the swap, below the 0.40 that the measurement requires,
       besides missing both bounds (54 of 456 requests to the swapped pages
       over 300 cycles, the longest 1424, and other pages up to 572 cycles
       more). The schedule's rate for the page with 16 requests held is not
       yet set for 16 banks
   * - test_mig_latency_long[b16_64k_w512-...] (slow, four entries)
     - no result with the second issue lane, marked as expected failures
       (not strict) on the latency bounds alone
   * - test_top_sweep_migration[b16_64k_w512],
       test_top_sweep_migration[b8_256k_w256] (slow)
     - strict expected failures, run on the version before the second
       issue lane. In test_random_pins at seed 6 (cocotb seed
       52, pins beside the triggers) on 16 banks of 64 KiB at 512 bits,
       STATUS still showed a migration running 20,000 cycles after the
       pin at cycle 26057, and the bench gave up at cycle 46792. On 8 banks
       of 256 KiB at 256 bits the same happened after the pin at cycle
       1331, and the bench gave up at cycle 22196. The test
       waits for STATUS with the triggers still on and traffic running,
       and the banks counted 506 to 1,309 cancellations each in the seed 7
       run. test_random_migration at seed 7, which clears the trigger
       enable before it waits, passed in both entries, and the entries at 4
       banks of 256 KiB and 8 banks of 64 KiB passed whole. Neither entry
       has run with the second issue lane (long entries outside CI above).
       The same test and seeds on the migration build (8 banks of 256 KiB at
       512 bits, commit fc627a4), with STATUS, PIN_STATUS, BANK_MIGRATIONS
       and BANK_CANCELS read every 1,000 cycles of the STATUS wait after the
       fourth pin, show a stream of triggered swaps, not one swap that
       hangs. From the start of the wait at cycle 2872, STATUS bit 1 read
       high in 338 of 341 reads, BANK_MIGRATIONS of the eight banks rose
       from 32 to 91 in all (about three swaps finished every 1,000 cycles),
       BANK_CANCELS rose from 1,556 to 6,078, and PIN_STATUS kept 0x14 (the
       last pin FAILED with cause 1). The wait ended at cycle 14644 on its
       first two low reads in a row, inside the 20,000-cycle limit. The
       interface specification keeps STATUS bit 1 high until the last swap
       has released its permit, so with T1 2, T2 4, a rate cap of 32 and
       traffic running the bit falls only in short gaps, and whether the
       test's wait sees two low reads in 20,000 cycles depends on the seed
       and the build. The wait in test_random_pins should clear the enable
       first, as test_random_migration does

Weaknesses found
----------------

.. list-table::
   :header-rows: 1

   * - weakness
     - detail
   * - one-bank swap lock time
     - a one-bank swap of two full frames takes three lane-E operations per
       line index (extraction, exchange, install), 192 in all, through an
       engine port that takes one operation a cycle. The lock budget plans
       275 cycles at zero load and 376 at the test load with the worst
       drain (Budgets), so the 300-cycle bound cannot be met that way.
       Closing it needs a second engine operation a cycle, which is not
       built. A homing swap from an empty frame, the one-bank swap the top
       tests reach, streams only one frame
   * - lane-E pick
     - lane E takes only the operation at the head of its queue, not the
       oldest one that fits beside the lane-D pick, and engine operations
       other than replays never take an idle lane-D cycle. Budgets counts
       the slots this loses (about one in four at the test load)
   * - lane-E ECC counts
     - the ECC events of lane-E reads join the bank's corrected and
       uncorrectable counts through a two-bit saturating count, so under
       demand ECC events in every cycle some lane-E counts can be lost. The
       error log itself loses no event
   * - exchange without a reserved way
     - an EOP_EXCHANGE whose own line left the set after the scan carries
       way 0. The carried line takes way 0 if it is free and is evicted
       otherwise, so no line is lost, but a later install of the same swap
       that expected that way then evicts its line. No test reaches it
   * - MIG share of the data ring
     - the lock budget at the test load assumes that the path toward the
       partner leaves the MIG lane two slots in three, while the aging rule
       alone guarantees one in five, at which a direction's 64 lines take
       about 320 cycles instead of 96. The swap latency tests check the
       share at the test load, and at 4 banks DAT left MIG at least 0.774 of
       the slots. A load with more DAT on the path than the tests offer can
       still stretch the lock
   * - swap window margin
     - each half of the 32-line window covers 12 outstanding extractions at
       zero load and about 16 at the test load (Budgets), so the window has
       no margin left at the test load
   * - unused swap message fields
     - the line movers no longer read MIG_STREAM's record count or
       xf_cmd_count since the partner-record reservations run beside the
       stream, but both are still sent and carried
   * - even and odd roles of a split stream
     - the bank with the lower endpoint number extracts the even line
       indexes, not the initiator, because the mover's command carries no
       role bit. The specification says so in Line mover
   * - poisoned line evicted by a swap
     - written as it is and reported with cause 5, as a flush would be, and
       tested only in the tag block bench (engine_evict_poisoned). No
       top-level test reaches it, because a dirty line must meet an
       uncorrectable error while it moves and then find its set filled after
       the presence exchange
   * - engine answer timing
     - the pipeline holds the ways of the lane-E operations in stages D, E
       and F until the mover's table shows them. The tag block bench
       (lanes_same_set) runs demand fills in the sets where lane E
       extracts, reserves and installs, and checks that no fill takes a held
       way, but no top-level test aims a fill at that window
   * - line mover bench
     - the pipeline model answers every reservation, so a reservation that
       fails and the swap that zl2_mig then cancels are not exercised with
       a real pipeline
   * - swap outcomes seen only through registers
     - the top tests learn the page maps from MAP_QUERY after each pin and
       after the swaps have gone quiet, so a page that moves and comes back
       between two queries is not seen, and the latency tests bound a swap
       only by the PIN_CMD write and the PIN_STATUS read
   * - empty entries take inverse ways
     - a non-phantom frame that a swap into a phantom frame leaves empty
       keeps its empty entry until another page arrives or its own page
       comes back, so such migrations fill inverse sets and cause refusals
       and homing swaps that identity frames would not. How often this
       happens under the migration traffic has not been measured
   * - map updates fill the remap caches
     - a map broadcast installs both mappings of a swap in both remap caches
       of every cluster, also in cores that never touch the pages, and each
       install can push out a hinted entry of its set. How much this costs
       in forwarded requests under the migration traffic has not been
       measured
   * - parking from the ingress slots
     - a request parked from its slot skips stage C, so a request to a
       locked frame that is also stale (its page is no longer the frame's
       occupant) parks until the unlock instead of being forwarded at once.
       It replays then and is forwarded as before
   * - solo trigger of a page with one sharer
     - fires at the page's first access from a remote cluster, as the trigger
       rule is written, so a page read once from afar already asks for a
       migration. Only the rate cap and the arbiter hold such requests back
   * - forwarded hits counted as local
     - BANK_LOCAL_HITS counts a hit where it is served, so a request that a
       stale remap entry sent to the OS home and that was forwarded to a
       bank local to its core counts as local, although it took two more
       trips. Since map broadcasts install the moved pages, such requests
       are rare in ``make perf-migration``, which served 108,849 hits with
       migration and 102,592 without
   * - pin causes in the random pin test
     - the model gives the set of causes a pin may fail with, not one
       cause, because the frame the destination picks and the state of the
       remap sets are not seen at the ports. It allows cause 1 while
       triggered or homing swaps may hold a bank, cause 4 only once some
       bank's remap table has had six keys since the clk reset, cause 2
       only when every frame of the destination holds a pinned page and
       cause 3 only for a page pinned in another bank. Seeds 1, 2, 3, 6, 9
       and 12 of test_random_pins met no failure outside those sets, and
       every failure they had was cause 1 with the triggers on
   * - accesses dropped from the counts
     - a counter command or frame choice that has waited eight cycles behind
       accesses takes the slot, and that cycle's access is not counted
   * - sharer-mode migration at four banks
     - every bank is among the four candidates, so every sharer-mode
       migration is cancelled in the four-bank builds
   * - counter parity
     - a parity error on a counter entry restarts or drops the entry and is
       not logged
   * - storage margin
     - 16 banks of 64 KiB come to 2.997 percent of bank SRAM (dv/unit/storage),
       so any field added to the tables must be costed there first
   * - agent tail latency under overload
     - with two REQ credits per bank shared by 32 outstanding requests, the
       longest wait from accept to injection was about 600 cycles at 4 banks
       in the agent's random test
   * - repair queue full
     - the uncorrectable-error repair queue holds four lines. Demand reads
       and the copies of clean commands wait for an entry, but a read that
       finishes a snoop or serves a merged fill does not, so if four repairs
       are held up at once (each waiting for a tracker entry, an eviction
       entry or room for its RETRY) such a read that finds an error is
       answered with the error flag and its line is not repaired. A dirty
       line then stays unpoisoned and keeps the reader in its directory
       until a later read finds the error again. No test reaches it
   * - access events of merges
     - a MERGE that the MSHR answers with RETRY is counted again when its
       request returns
   * - forward queue in the bank bench
     - every page of the bank testbench is homed in the bank, so its forward
       queue is filled only by stale requests (bank forward_queue_full)
   * - a set with every way busy, poisoned or held
     - refuses fills until a busy way frees. A fill to a set whose ways are
       all poisoned or held is answered with the error flag until a
       maintenance flush or invalidate removes a poisoned line, and a held
       way stays until a clk reset
   * - bridge read queue
     - a read waiting for an earlier write of its line to get its response
       holds up the reads behind it
   * - module size
     - no module is past the house limit of about 600 lines of logic, but
       zl2_remap (586), zl2_tagdir_decide (535) and zl2_heat (528) come
       close to it. A line of logic is any line that is neither blank nor a
       comment and lies outside the module's port list, its port
       declarations and the by-name connections of its instances, and reg
       and wire declarations count. The figures are from
       ``python3 scripts/logic_lines.py`` on commit 76b4a14. The engine now
       holds 356 lines in zl2_tagdir_engine and 318 in
       zl2_tagdir_engine_answer, against 648 for zl2_tagdir_engine alone at
       commit 12bbcf5. The line mover and the swap engine stay well under
       the limit, at 502 lines for zl2_mig_source, 438 for zl2_mig_xfer and
       341 for zl2_mig (635, 623 and 392 by the same count at commit
       fc627a4). The split register block repeats a few widths (IRQ and
       error widths, MAINT_ADDR widths) in two modules
   * - remap table changes behind lookups
     - a table change of the swap engine can wait behind inverse-port and
       lookup traffic, by the existing arbitration order. The random phase
       of the remap bench's homing_victims_skip_pinned_pages met the bench's
       40-cycle limit for a waiting table change, and that limit was taken
       out of that one test. How long a change can wait is not bounded in
       the specification
   * - formal build read through read_slang
     - Yosys's read_slang gave a model of the MSHR harness whose cover
       traces disagree with its source (fill_acked reached at step 5 against
       13 with read_verilog, although the harness forbids an ack before its
       fill). The proofs therefore read the sources with read_verilog.
       make elab and make synth also read through read_slang, and whether
       the harness or the front end is at fault has not been narrowed down
   * - line mover proof undecided
     - ``make formal-mig_xfer`` fails. abc pdr left seven of the line
       mover's eight properties undecided after 23 minutes, and abc bmc3
       reached depth 48, where a whole swap needs about 74 cycles. So
       each line in at most one bank, install only from flight and once,
       one line per set and the data checks hold for the scan,
       reservation, lock and early stream only, and nothing in flight at
       the unlock, every line moved and the 260-cycle swap bound are not
       checked by the proof. The time bound's own task has not been run,
       and the reach tasks found no whole swap in the harness (abc bmc3
       from frame 60 did not finish that frame in 22 minutes), so it is
       not yet shown that the harness lets a swap end (top-level
       verification, Line mover)
   * - line mover harness scope
     - the proof covers one two-bank swap at 4 lines a page. The one-bank
       swap (EOP_EXCHANGE on two frames of one bank), pending-miss records,
       parity and data errors, parked requests and handoffs, and a second
       swap after the first are outside the harness, and only the unit
       bench checks them
   * - new checkers outside their unit benches
     - the bridge, MSHR and remap checkers that carry the formal
       properties' twins are compiled only into their unit benches, not
       into the bank or top-level tests. The tag checker, with the
       directory properties' twins, runs in the tag and bank unit benches
       but not in the top-level tests, where it passed only in one build
       made by hand (top-level verification, Simulation twins). The line
       mover's swap checker (zl2_mig_xfer_swap_checker) is bound into the
       xfer unit bench only, because it watches both movers of a swap
   * - remap symmetry assertions in simulation
     - a_forward_has_inverse and a_inverse_has_forward run only in the remap
       bench's swap test, which sets the checker's swaps_only, because the
       other tests drive table changes that do not form swaps. They compare
       answers of one bank, so the cross-bank case is left to the proof
   * - error flag of an upgrade in the L1 model
     - the bench's L1 model (dv/top/cluster.py) ignores m_rsp_err on an
       upgrade. The cover point tests of upgrades replace that handler per
       core, and the reference model still fails any later use of such a
       line, but other tests would not notice an unexpected error flag on an
       upgrade at the port
   * - layout margins
     - the agent passes 2.5 ns with 5.0 ps to spare before placement, csr
       holds at the slow corner with +2.0 ps after layout, and the port
       delays of units inside a bank or an agent are a fixed share of the
       cycle from make synth, not a budget per link
   * - set and way command on a way that a swap reserved
     - a way that the line mover reserved for an arriving line before the
       lock looks, to a command by set and way under the lock, like a way
       that the swap has emptied, so the command follows the line of the
       same index of the page leaving the frame. That page had no such line
       at the scan, so the command normally finds nothing, but if a request
       parked during the swap brings the line in before the command's last
       pass, the command acts on it although it never sat in the named way.
       No test reaches this case
   * - errors placed through the bank's RAM rows
     - the top-level tests flip bits in the data, tag and forward table RAM
       rows of a bank by their hierarchical names, as the bank and remap
       benches do, so a renamed
       instance or a new row layout stops those tests (they fail, they do
       not pass silently). The swap error tests find the rows by walking the
       simulator's hierarchy and check every bank's row count and width
       before they place an error
   * - errors during a swap
     - dv/top/test_top_swap_errors.py runs one pin per case at 4 banks of
       64 KiB, where a bank has one page set, so a quarantined set takes a
       line index out of every frame of both banks, and the destination
       always gave up the same filler frame. The interface specification
       does not say what a remap parity error found after the lock does
       besides letting the swap complete, so test_remap_parity_after_lock
       checks only the completion, the partner page's frame and the other
       pages' data, and it does not read the pinned page through its bad
       row. test_inverse_parity_after_lock, the same case for the inverse
       entry of the page's frame, likewise checks only the completion, the
       page maps, the counters and the data of every line but the partner
       page's (BANK_PARITY of the holder rose by one in its run). The
       one-bank swap with errors is a homing swap from an empty frame, so
       only one of its frames streams
   * - run after a clk reset against the same run after power-on
     - a difference was reported from another test at 4 banks, seed 25,
       with the same setup, warm-up and traffic after power-on and after a
       clk reset: a read answered 280 cycles into the traffic instead of
       276. It has not been reproduced from the ports.
       test_reset_repeats_power_on (dv/top/test_top_gaps.py) runs quiet
       traffic after power-on and again after a clk reset and compares every
       cluster and AXI port event, counted from the first request taken.
       No event differed at seed 144 with only the first run before the
       reset (one core on one set, and every core at once), or with random
       traffic, TLB-fill hints, a pin and unpin, or the trigger counters
       between the runs, nor at seeds 144 and 25 with backpressure, hints,
       triggered swaps and a pin together between them. The testbench
       cannot replay backpressured traffic exactly, because its random
       stream drives the stalls and its traffic tasks can start a cycle
       apart in the two runs, so a difference of a few cycles under
       backpressure can come from the testbench alone. State that the next
       fills of a set overwrite, such as tree pseudo-LRU bits after 16
       fills, cannot be seen this way. No failing test could be written,
       so the two entries pass
   * - top-level cover points not hit
     - a pin that fails with cause 6 (a remap parity error before the
       lock) is not known to be reached by any test, and an invalidate
       under random traffic is not run. Pin failures with cause 2 and 5
       are checked by tests that do not sample top.pin.outcome. These bins
       and the ones that cannot be reached are listed with their reasons in
       dv/coverage_exclusions.txt (top-level verification, Cover points)
   * - coverage of the last session only
     - ``make coverage`` reports the coverage files of the last pytest
       session, because every session clears build/sim/coverage. After a
       partial run it reports that run's coverage, which falls short of the
       target, so CI must run it right after the whole of ``make test``
   * - coverage cost
     - every model of ``make test`` is built with line coverage, which adds
       about a quarter to the CPU time of the builds and a quarter to a half
       to that of the runs (top-level verification, Coverage). ``COVERAGE=0
       make test`` builds without it, and ``make coverage`` then fails
