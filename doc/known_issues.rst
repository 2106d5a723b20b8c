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
     - a pin to another bank, and a triggered migration with CTRL bit 0 set,
       run their swap to the end (scan, reservations, lock, commit, map
       broadcast, line stream, unlock, replay of parked and handed-over
       requests). A swap into an empty phantom frame corrupts state, though.
       The inverse change of the source frame is then a removal, and a
       non-phantom frame without an inverse entry reads as holding its own
       page, which has left. A request that still names the vacated frame is
       served there as a miss instead of being forwarded, so memory is read
       while a core holds the line, the owner of dirty data can get WB_ACK,
       or a fill is refused for ever at the new live bank. The inverse entry
       needs a way to say that a non-phantom frame is empty. Because of it,
       zl2_bank holds zl2_place's requests back from the swap engine, so no
       triggered migration starts even with CTRL bit 0 set (with them
       connected, the existing test_pclk_reset_mid_access, which sets CTRL
       to 0x3, failed on an AXI read of a line a core held). A pin to
       another bank is still exposed to the fault
   * - maintenance commands
     - not built. No registers are defined for them, and a MAINT message is
       never sent, so poisoned lines cannot be flushed
   * - homing swaps
     - built in zl2_mig and run in its unit bench, but the top tests that
       fill a remap set (test_r10_pinned_not_homed,
       test_r12_inverse_set_full) fail on the phantom frame row above. The
       remap unit can still name a victim whose homing swap would move a
       pinned page; the holder then refuses the change and the homing swap
       is dropped, which costs a cancelled attempt
   * - partner quarantine
     - built in the line mover and the pipeline (tag block bench,
       engine_tracker_and_quarantine), but no top-level test injects a
       parity error during a swap
   * - homing of a phantom inverse victim
     - an inverse victim whose frame is phantom has no page to bring home,
       and its homing swap is dropped
   * - formal proofs (SymbiYosys) and coverage measurement
     - not started
   * - make pnr
     - not written. The full build is synthesized and timed by make synth
       (doc/synthesis.rst)
   * - mutants in CI
     - the rows of the common blocks, ring, bank, agent and bridge run in CI
       (dv/mutants_enabled.txt), the register block's rows do not yet. The
       eqy proofs of the four equivalent rows run only with
       ``scripts/run_mutants.py --eqy``, so CI does not notice an RTL change
       that makes one of them observable. M013 was proved before the line
       mover's engine operations were added to the tag pipeline. Run again
       on commit 6d58f23 it is not proved, because zl2_tagdir_engine, a
       black box in the row, reads the mutated lookup index
       (doc/verification.rst), so M013 counts as a survivor

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - state
   * - swap service within 300 cycles, other pages within 8 cycles
     - not measured. test_swap_latency, test_r1_farthest_pair and
       test_r3_sixteen_parked (dv/top/test_top_mig.py) are written and fail
       on the phantom frame row above
   * - at least 75 percent local hits with migration
     - not measured. ``make perf-migration`` (dv/top/test_perf_migration.py)
       runs the traffic on the migration build with and without migration
       and is an expected failure for the same reason. It has not been run
       to the end
   * - local read hit within 12 cycles, farthest bank within 28, full build
     - test_latency, run by hand on the test_top_small build (4 banks of
       64 KiB), gave 11 cycles for a local hit and 13 for the farthest bank
       (2 hops) after the data array's input registers. The full-build entry
       (``ZL2_SLOW=1 make test``, test_top_latency_full) measured 10 and 18
       before the ring's injection queues and the data array's input
       registers and has not been run since. One more cycle on the local
       path would reach the limit
   * - slow top-level entries outside CI
     - the parameter sweeps, the 16-bank throughput entry and the full-build
       latency entry run only with ZL2_SLOW=1, because their 16-bank models
       compile for up to an hour. They passed before this version's ring,
       bank and migration changes and have not been run since
   * - CI within ten minutes
     - not met, and not measured to the end in this version. The last
       ``bash .ci/run`` on 8 cores, partly shared with other jobs, was still
       in ``make test`` after 33 minutes, with the two four-bank top-level
       models compiling for about 20 minutes each, when it was stopped to
       fix the failure it found. The previous version's run took 38 minutes.
       No run pinned to two cores has been finished, so whether CI keeps
       within its 120-minute limit there is not known
   * - 400 MHz on ASAP7, before placement
     - not met. The whole bank fails by 627.2 ps (``make synth``, bank, on
       commit 5044b19), from stage C through the decision, the engine and
       the tracker's retire into a request slot's state, and by 247.5 ps
       the same way into a stage D register. Other bank paths still
       failing there are stage C into the tag write buffer (-330.0 ps,
       since moved behind a register and not yet timed in the bank), inside
       the page counters' decide stage (-144.5 ps), a slot through the miss
       pick and the MSHR to the home queue (-140.1 ps), stage C into the
       data rows (-108.9 ps), the remap lookup (-72.8 ps), the MSHR
       (-51.9 ps), the eviction buffer (-50.4 ps) and the tracker
       (-47.6 ps). The run before the fill, array, engine and counter
       changes failed by 1,599.1 ps (doc/synthesis.rst, Bank long paths). The tag stage C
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
       ps and zl2_csr pass. No layout has been run, so wire load and the
       clock tree are in none of these figures

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - test
     - reason
   * - every entry of dv/top/test_top_mig.py but test_mig_in_place
       (test_mig_pins, test_mig_corners, test_mig_random, test_mig_resets,
       test_mig_latency, test_mig_tables and the slow test_mig_latency_b16)
     - marked as expected failures (strict): the phantom frame row above
       (an AXI read of a line a core holds, a WB_ACK to the owner of dirty
       data, or a fill refused for ever), as read in a run before the line
       mover's receive-window fix and the data array's extra read cycle. On
       the final build they fail again, and their messages were not read
   * - test_trigger_move (dv/top/test_top_trigger.py) and
       test_perf_migration (``make perf-migration``)
     - marked as expected failures (strict), for the same reason
   * - test_trigger_path (dv/top/test_top_trigger.py: a refused request
       with migration disabled, and a permit asked for by a remote
       cluster's reads)
     - marked as an expected failure (strict), because placement requests
       are held back from the swap engine, so none reaches the arbiter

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
   * - placement held back
     - zl2_bank ties zl2_place's mv_ready low, so the first request that is
       not cancelled waits for ever, and zl2_place drops every later
       trigger of that bank, including sharer triggers that would otherwise
       be cancelled and counted in BANK_CANCELS. Taking and dropping the
       requests instead would keep the counts live, but it has not been run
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
       all poisoned or held is answered with the error flag, and the set
       stays unusable until a clk reset, because no flush exists yet
   * - bridge read queue
     - a read waiting for an earlier write of its line to get its response
       holds up the reads behind it
   * - module size
     - zl2_mig_xfer, zl2_mig_source, zl2_mig and zl2_tagdir_engine hold 707,
       654, 651 and 620 lines beyond their port lists and by-name
       connections, declarations included, against the house limit of about
       600 lines of logic. zl2_mig_xfer at least should be split
   * - top-level cover points never hit
     - an upgrade that misses in the L2, a downgrade snoop to a core in S,
       m_rsp_err, and RETRY at the ports (RETRY never reaches the cluster)
