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
     - not started. ``make formal`` does not exist yet, so the formal step
       of ``.ci/run`` fails
   * - make pnr
     - not written. The full build is synthesized and timed by make synth
       (doc/synthesis.rst)
   * - mutants in CI
     - the rows of every unit run in CI (dv/mutants_enabled.txt). The
       eqy proofs of the four equivalent rows run only with
       ``scripts/run_mutants.py --eqy``, so CI does not notice an RTL change
       that makes one of them observable. M011 and M013, which no test can
       kill, were proved again on this version's tag pipeline (commit
       fed5fae, doc/verification.rst). M012 and M023 stay waived, which is
       within the limit of two

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - state
   * - swap service within 300 cycles, other pages within 8 cycles
     - not met at 4 banks of 64 KiB, in any of the four latency tests of
       test_mig_latency (dv/top/test_top_mig.py, ``make test``), measured
       as doc/verification.rst describes (Swap latency measurement). With
       the pair's banks at 0.41 to 0.45 operations per cycle, requests to
       the swapped pages were answered in up to 336 cycles in
       test_swap_latency, 363 in test_r1_farthest_pair, 388 in
       test_r3_sixteen_parked and 416 in the one-bank homing swap of
       test_one_bank_sixteen_parked, and requests to other pages of the
       pair's banks gained up to 68, 58, 62 and 57 cycles. The passes
       without the swap agreed cycle for cycle in every test, so these
       gains are the swap's own.

       The 4-bank build cannot take the specified load below saturation.
       Each cluster has two REQ credits per bank, and in the passes without
       a swap the two-bank tests already waited 88 to 120 cycles on average
       at the cluster port, and a request to the remote bank of the pair
       then took 119 to 197 cycles on average and up to 392 cycles from
       its handshake to its data. Asked for 0.8 operations per cycle, the
       banks took only 0.43 to 0.48. A gain measured there includes time spent in queues
       that the swap lengthened, which the one-bank test, with a port wait
       of 9 cycles on average, shows less of.

       A clk reset leaves some state in place that changes the timing of
       later traffic. The same setup, warm-up and traffic run straight after
       the power-on reset and run after an earlier pass differ (a read
       answered at 280 cycles against 276 into the traffic, with the setup
       of test_r1_farthest_pair at ZL2_SEED 25), while every pass after the first agrees cycle for cycle,
       also when Verilator's random initial state changes. The interface
       specification says that a clk reset clears all cache state. The
       latency tests therefore run their setup and warm-up once before the
       passes they compare.

       On the migration build (test_mig_latency_long[b8_256k-...],
       ``make test-long``, banks 0 and 4) the swapped pages' requests took
       up to 440, 466, 337 and 528 cycles in the same four tests and other
       pages gained up to 171, 204, 104 and 44 cycles, at 0.45 to 0.50
       operations per cycle. There the one-bank test's ports did not queue
       without the swap (1 cycle on average), so its 44 cycles are the
       swap's alone. The full build and 16 banks of 64 KiB have not been
       run with this measurement. The figures of the earlier closed-loop
       measurement (up to 412 cycles and 81 cycles on the full build) are
       not comparable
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
       each needs a model of its own, and a 16-bank model still takes about
       20 minutes and 1,500 s of CPU time to build with the lean flags
       (top-level verification, Build time of the large models). On this
       version the 16-bank throughput entry passed, the swaps and triggers
       entry at 16 banks of 64 KiB fails (Failing tests) and the entries at
       4 banks of 256 KiB with 128 remap entries passed. At 8 banks of 256 KiB
       with the 256-bit ring test_top_sweep passed and the swaps and
       triggers entry fails in the same way. Both entries at 8 banks of
       64 KiB passed. The entries at 16 banks with the 256-bit ring have not
       been run since the ring, bank and migration changes. The full-build latency entry passed in its last
       run (11 and 21 cycles, README) and was not run again on this version. The 256-bit ring and agent benches at 8 and 16 banks moved to
       ``make test-long`` as well and were last run by ``make test`` before
       that move
   * - CI within half an hour
     - not met and not measured on free cores. With coverage and the six
       targets, ``bash .ci/run`` on commit 775c38d took 3797 s on the
       shared 8-core machine under a load average of 20 to 40 from other
       jobs, and failed on elab (stopped by hand for memory), formal (not
       there yet) and coverage (a report fault, since fixed)
       (top-level verification, CI time). Before coverage, ``bash .ci/run``
       passed in 2643 s on commit 99acf5a on two cores kept free for it, and
       ``make test TEST_JOBS=5`` took 790 s on 8 cores with little other
       load
   * - 400 MHz on ASAP7, before placement
     - not met. The whole bank fails by 625.3 ps (``make synth``, bank, on
       commit f8d2eaf), from stage C through the decision, the engine and
       the tracker's retire into a request slot's state, and by 247.5 ps
       the same way into a stage D register. The tracker's retire has been
       registered since, which takes the stage C free off the retire
       outputs in the tracker alone (``make synth-unit UNIT=zl2_tracker``,
       doc/synthesis.rst, Bank long paths). The bank has not been
       synthesized again with that change, the swap lock-time change, the
       maintenance and remap work or the swap latency changes, so its worst
       slack on this tree is not known. In the tracker alone the per-frame
       record count of the swap engine (lock_frame to lock_records) fails
       by 423.0 ps. Other bank paths failing in that run are inside the
       page counters' decide stage (-144.5 ps), a slot through the miss
       pick and the MSHR to the home queue (-140.1 ps), stage C into the
       data rows (-108.9 ps), stage C into the eviction buffer (-80.6 ps),
       the remap lookup (-72.8 ps), a slot through the scheduler to a tag
       macro address (-56.2 ps), the MSHR (-51.9 ps) and the tracker
       (-34.0 ps). The run before the fill, array, engine and counter
       changes failed by 1,599.1 ps (doc/synthesis.rst, Bank long paths).
       The tag stage C
       alone fails by 141.9 ps from the tracker's busy ways through victim
       choice to the tag write word (``make synth-unit
       UNIT=zl2_tagdir_pipe``, after two changes). Looking the tracker up at
       stage B is the next step. The agent fails by 135.2 ps from
       s_hint_page through the remap cache into the request table (``make
       synth-unit UNIT=zl2_agent PARAMS=CLUSTER_ID=0 HIER=1``, and ``make
       synth`` with ``SYNTH_UNITS=agent``), after two changes to the probe
       select (-477.7 ps before). The ring stop passes alone at +469.1 ps
       (``make synth``, ring), and with its agent and banks every path
       through it passes, the worst at +4.4 ps (syn/time_cluster.sh in
       ``make synth``, -125.4 ps before the bypass picks were made side by
       side). The data macro inputs pass at +896.3 ps with a register stage
       per macro row (``make synth-unit UNIT=zl2_data``), zl2_mem at +337.2
       ps and zl2_csr pass. With the maintenance decision in stage C, ``make
       synth-unit UNIT=zl2_tagdir_pipe`` gave 39,855 cells and -574.6 ps, the
       worst path running from the lock_frame input through a frame compare
       to the tag write word, and the bank has not been synthesized whole
       since. No layout has been run, so wire load and the clock tree are in
       none of these figures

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
   * - test_mig_latency_long[b8_256k-...] (slow, four entries)
     - strict expected failures on the two bounds (Targets above)
   * - test_mig_latency_long[full-...], test_mig_latency_long[b16_64k_w512-...]
       (slow, eight entries)
     - not run on this version, marked as expected failures (not strict)
       on the latency bounds alone, because every 4-bank and 8-bank entry
       misses them
   * - test_top_sweep_migration[b16_64k_w512],
       test_top_sweep_migration[b8_256k_w256] (slow)
     - strict expected failures. In test_random_pins at seed 6 (cocotb seed
       52, pins beside the triggers) on 16 banks of 64 KiB at 512 bits,
       STATUS still showed a migration running 20,000 cycles after the
       pin at cycle 26057, and the bench gave up at cycle 46792. On 8 banks
       of 256 KiB at 256 bits the same happened after the pin at cycle
       1331, and the bench gave up at cycle 22196. The test
       waits for STATUS with the triggers still on and traffic running,
       and the banks counted 506 to 1,309 cancellations each in the seed 7
       run, so a stream of new triggered swaps may be keeping the bit up
       rather than one swap hanging. Which of the two it is has not been
       found. test_random_migration at seed 7, which clears the trigger enable
       before it waits, passed in both entries, and the entries at 4 banks of
       256 KiB and 8 banks of 64 KiB passed whole

Weaknesses found
----------------

.. list-table::
   :header-rows: 1

   * - weakness
     - detail
   * - one-bank swap lock time
     - a one-bank swap takes four pipeline slots per line index (two
       extractions and two installs) against two in a two-bank swap, so at
       one slot in two it can hold its frames about 512 cycles and miss the
       300-cycle bound
   * - poisoned line evicted by a swap
     - written as it is and reported with cause 5, as a flush would be, and
       tested only in the tag block bench (engine_evict_poisoned). No
       top-level test reaches it, because a dirty line must meet an
       uncorrectable error while it moves and then find its set filled after
       the presence exchange
   * - engine answer timing
     - the pipeline holds the ways of its last engine operations in stages
       D, E and F until the mover's table shows them. No test forces a
       demand fill into that window, so the hold is checked only by reading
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
   * - poisoned line moved again
     - by reading of the extraction path, a swap that extracts a line which
       is already poisoned and whose check bits are still bad (poisoned in
       place, not written since) logs cause 0 and counts an uncorrectable
       error again. Whether a later read of a poisoned line is a new error
       event is not settled by the interface specification, and no test
       moves such a line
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
     - zl2_mig_xfer, zl2_mig_source and zl2_mig hold about 730, 655 and 655
       lines beyond their port lists and by-name
       connections, declarations included, against the house limit of about
       600 lines of logic. zl2_mig_xfer at least should be split, and has
       not been. zl2_tagdir_decide is within the limit at about 530, because
       its maintenance decision is a module of its own
       (zl2_tagdir_maint_decide, about 160). zl2_tagdir_engine grew to about
       600 with its operation queue, so its stage C decision is a module of
       its own too (zl2_tagdir_engine_decide), which leaves about 420 and 230
   * - set and way command across a swap
     - the probe passes do not wait for a locked frame. A swap that has
       locked the frame when the probes run can move the line before the
       second probe checks the way, or commit its tables before that probe
       reads the inverse entry, and the command then ends with FOUND clear
       although the line exists in the partner frame. A swap that changes
       the tables after the probes is followed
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
