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
       remap unit can still name a victim whose homing swap would move a
       pinned page; the holder then refuses the change and the homing swap
       is dropped, which costs a cancelled attempt
   * - partner quarantine
     - built in the line mover and the pipeline (tag block bench,
       engine_tracker_and_quarantine). No top-level test injects a parity
       error during a swap, because no port or register of the interface
       specification can cause a tag or remap parity error
   * - homing of a phantom inverse victim
     - an inverse victim whose frame is phantom has no page to bring home,
       and its homing swap is dropped
   * - formal proofs (SymbiYosys) and coverage measurement
     - not started
   * - make pnr
     - not written. The full build is synthesized and timed by make synth
       (doc/synthesis.rst)
   * - mutants in CI
     - the rows of every unit run in CI (dv/mutants_enabled.txt). The
       eqy proofs of the four equivalent rows run only with
       ``scripts/run_mutants.py --eqy``, so CI does not notice an RTL change
       that makes one of them observable. M013 was proved before the line
       mover's engine operations were added to the tag pipeline. No
       operation uses the lookup index without a match, so no test can kill
       it, but its proof with the engine and the eviction buffer flattened
       (commit 91b8582) had not finished when this was written, with 353 of
       1,584 partitions proved and none failed. Until it finishes with every
       partition proved, M013 counts as a survivor (doc/verification.rst).
       M011 is proved on commit 7569f5d in all 565 partitions (239 s with
       two eqy jobs), at 4 banks only, where the fault sets source bits
       that nothing reads. Its proof must be run again after a change to
       the scheduler or the tag pipeline. M012 and M023 stay waived, which
       is within the limit of two

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - state
   * - swap service within 300 cycles, other pages within 8 cycles
     - not met at 4 banks of 64 KiB, after one attempt (the line stream
       starts once both frames are locked, with the commits and map updates
       alongside, and the partner's pending-miss count comes from the
       tracker instead of a second scan). In test_mig_latency
       (dv/top/test_top_mig.py, ``make test``) a pin between banks 0 and 2
       (2 hops) took 663 to 741 cycles from PIN_CMD to BUSY low, against
       741 to 871 before. test_r1_farthest_pair and test_r3_sixteen_parked
       stay within the bound (longest 292 and 235 cycles, 390 and 308
       before), but in test_swap_latency requests to the page were answered
       up to 437 cycles after their port handshake (12 of 115 over 300, 608
       before), and requests to other pages of the two banks gained up to
       31 cycles (29 before). The frames stay locked for about 240 cycles
       there. About 210 of them are the line stream, because the partner's
       pipeline runs 64 extractions (of an empty frame) and 64 installs
       while it leaves every other slot to demand, and requests already wait
       up to 70 cycles in front of the bank before they park. The longest
       waits are not parked requests (at most 331 cycles) but requests that
       reach the page after the unlock, before BUSY falls. Requests to the
       moved page take 50 to 560 cycles for several hundred cycles after
       the unlock, and why has not been analysed. The other-page gain comes
       from the engine's share of pipeline slots while several demand
       requests queue, which the one-slot-in-two rule does not hold to 8
       cycles, and it already reaches 20 cycles during the presence scan
       before the lock. The same tests on the full build and on the
       migration build (test_mig_latency_targets, ``ZL2_SLOW=1 make test``)
       and at 16 banks of 64 KiB (test_mig_latency_b16) have not been run
   * - at least 75 percent local hits with migration
     - not measured. ``make perf-migration`` (dv/top/test_perf_migration.py)
       runs the traffic on the migration build with and without migration.
       It has not been run to the end, and it is marked as an expected
       failure (not strict) until it has
   * - local read hit within 12 cycles, farthest bank within 28, full build
     - test_latency, run by hand on the test_top_small build (4 banks of
       64 KiB), gave 11 cycles for a local hit and 13 for the farthest bank
       (2 hops) after the data array's input registers. The full-build entry
       (``make test-long``, test_top_latency_full) measured 10 and 18
       before the ring's injection queues and the data array's input
       registers and has not been run since. One more cycle on the local
       path would reach the limit
   * - long entries outside CI
     - the parameter sweeps, the 16-bank throughput entry and the full-build
       latency entry run only in ``make test-long`` (ZL2_SLOW=1), because
       their 16-bank models compile for up to an hour. They passed before
       this version's ring, bank and migration changes and have not been run
       since. The 256-bit ring and agent benches at 8 and 16 banks moved to
       ``make test-long`` as well and were last run by ``make test`` before
       that move
   * - CI within ten minutes
     - not met. ``bash .ci/run`` with an empty HOME took 1464 s on the
       8-core machine shared with other jobs (load average 12 to 17), of
       which ``make test`` took 1164 s, on the tree before the swap
       lock-time change. Its builds took 1380 s of CPU time and its
       simulations 1541 s, so an idle two-core machine should run
       ``make test`` in about 25 minutes, but no pinned run of this version
       was finished. The last pinned run, before the top-level entries
       shared one model, took 6714 s under a load average of 18 to 33
   * - 400 MHz on ASAP7, before placement
     - not met. The whole bank fails by 625.3 ps (``make synth``, bank, on
       commit f8d2eaf), from stage C through the decision, the engine and
       the tracker's retire into a request slot's state, and by 247.5 ps
       the same way into a stage D register. The tracker's retire has been
       registered since, which takes the stage C free off the retire
       outputs in the tracker alone (``make synth-unit UNIT=zl2_tracker``,
       doc/synthesis.rst, Bank long paths). The bank has not been
       synthesized again with that change, the swap lock-time change or the
       maintenance and remap work, so its worst slack on this tree is not
       known. Other bank paths
       failing in that run are inside the page counters' decide stage
       (-144.5 ps), a slot through the miss pick and the MSHR to the home
       queue (-140.1 ps), stage C into the data rows (-108.9 ps), stage C
       into the eviction buffer (-80.6 ps), the remap lookup (-72.8 ps), a
       slot through the scheduler to a tag macro address (-56.2 ps), the
       MSHR (-51.9 ps) and the tracker (-34.0 ps). The run before the fill,
       array, engine and counter changes failed by 1,599.1 ps
       (doc/synthesis.rst, Bank long paths). The tag stage C alone fails by 141.9 ps from the tracker's busy ways through victim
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
   * - test_mig_latency (dv/top/test_top_mig.py: test_swap_latency,
       test_r1_farthest_pair, test_r3_sixteen_parked)
     - strict expected failure: in test_swap_latency requests to a page
       being swapped are answered up to 437 cycles after their port
       handshake, above the 300-cycle limit, and requests to other pages of
       the two banks gain up to 31 cycles, above 8 (Targets above)
   * - test_mig_random (test_random_pins, seeds 1 to 3)
     - strict expected failure: in seed 3 one of 45 requests to a page
       being swapped waits 483 cycles, above the 300-cycle limit. Seeds 1
       and 2 stay within it on this version. No other check fails
   * - test_perf_migration (``make perf-migration``)
     - marked as an expected failure (not strict): not run to the end
   * - test_mig_latency_b16, test_mig_latency_targets (slow)
     - not run on this version, marked as expected failures (not strict)
       because the 4-bank entry misses the same bound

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
   * - poisoned line without a place
     - an engine eviction of a dirty poisoned line writes its data to memory
       like any dirty line, because the eviction buffer and MEM_WR carry no
       poison mark, so the error is lost at the memory boundary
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
       happens under the migration traffic has not been measured. An empty
       entry whose own page is pinned elsewhere can be named as a victim,
       and its homing swap is then refused at the pinned page's holder
   * - solo trigger of a page with one sharer
     - fires at the page's first access from a remote cluster, as the trigger
       rule is written, so a page read once from afar already asks for a
       migration. Only the rate cap and the arbiter hold such requests back
   * - triggers dropped while zl2_place is busy
     - a trigger that arrives while a proximity lookup runs or a request
       waits for the swap engine is dropped and not counted. The page
       triggers again on a later access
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
   * - one uncorrectable-error repair at a time
     - a second clean line with a double-bit error found while a repair is
       running is answered with the error flag and not repaired
   * - victims held for inverse parity errors
     - each such victim keeps an eviction buffer entry until a clk reset.
       With all 8 held, fills that need an eviction are answered with the
       error flag
   * - access events of merges
     - a MERGE that the MSHR answers with RETRY is counted again when its
       request returns
   * - forward queue in the bank bench
     - every page of the bank testbench is homed in the bank, so its forward
       queue is filled only by stale requests (bank forward_queue_full)
   * - one error event per cycle
     - a tag and a remap error in the same cycle are both counted, but only
       one reaches the error log
   * - a set with every way busy, poisoned or held
     - refuses fills until a busy way frees. A fill to a set whose ways are
       all poisoned or held is answered with the error flag until a
       maintenance flush or invalidate removes a poisoned line, and a held
       way stays until a clk reset
   * - bridge read queue
     - a read waiting for an earlier write of its line to get its response
       holds up the reads behind it
   * - module size
     - zl2_mig_xfer, zl2_mig_source, zl2_mig and zl2_tagdir_engine hold 707,
       654, 651 and 620 lines beyond their port lists and by-name
       connections, declarations included, against the house limit of about
       600 lines of logic. zl2_mig_xfer at least should be split.
       zl2_tagdir_decide holds about 610 with the maintenance decision
   * - maintenance command spinning in its slot
     - a command that finds no free eviction entry, a full forward queue or
       a full park buffer goes back to its slot as ready and is offered
       again at every scheduler slot that nothing else takes, until it fits
   * - clean that finds an uncorrectable error
     - the line is poisoned by the usual repair pass, which takes one line
       at a time. With the repair register busy the line stays dirty and
       unpoisoned, though the command reports cause 1 and POISONED
   * - directory after an error answer
     - a read that hits a dirty line and then finds an uncorrectable error
       leaves its core in the directory as owner, although the core got the
       error flag and holds nothing, so a later clean or removal snoops it
       (seen in the maintenance bank test). No data is affected
   * - set and way command across a swap
     - a swap that takes the page away between the probe passes and the
       last pass ends the command with FOUND clear, although the line still
       exists in the partner frame
   * - maintenance and counter cases not tested at the top
     - a command by set and way that meets a parity error in its frame's
       inverse entry (cause 3), because only pages that moved have inverse
       entries and pins to another bank fail, and BANK_CANCELS for a refused
       permit or a failed pin
   * - errors placed through the bank's RAM rows
     - the top-level tests flip bits in the data, tag and forward table RAM
       rows of a bank by their hierarchical names, as the bank and remap
       benches do, so a renamed
       instance or a new row layout stops those tests (they fail, they do
       not pass silently)
   * - top-level cover points never hit
     - an upgrade that misses in the L2, a downgrade snoop to a core in S,
       m_rsp_err, and RETRY at the ports (RETRY never reaches the cluster)
