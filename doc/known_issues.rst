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
   * - homing of a phantom inverse victim
     - an inverse victim whose frame is phantom has no page to bring home,
       and its homing swap is dropped
   * - formal proofs (SymbiYosys) and coverage measurement
     - not started
   * - make pnr
     - written, and run on part of the build (Synthesis and timing, Layout).
       csr and place meet every layout target. bank_landing is routed with
       no DRC violation but fails setup by 365.2 ps and hold by 2.7 ps
       after two runs, and the tracker's first run is 973.5 ps short on
       the lock_frame to lock_records path (Synthesis and timing, Layout
       results). The agent (119,053 cells),
       the ring stop (95,066) and the bridge (98,288) are past the 60,000
       cells that a 24 GiB machine can lay out. The agent's own units stand
       in for it but have not been laid out, and make pnr has no units
       below the ring stop or the bridge. The bank's units run one after
       another, and those not listed under Layout results have not
       finished. The glue of
       zl2_bank, zl2_tagdir and zl2_top is in no unit. The synthesized
       netlist of the whole build has not been simulated, and no top-level
       test has run on a netlist. make netlist checks each unit's netlist
       from X through reset in Icarus. csr, ring, mem, agent,
       agent_lookup, place, tracker and bank_landing passed, the agent and bank_landing with
       the fakeregfile_32x46 model. The fakeram7 models have run in no test,
       because no unit with those macros has been synthesized by make pnr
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
     - service met and other-page gain not met at 4 banks of 64 KiB, after
       a second attempt. In test_mig_latency (dv/top/test_top_mig.py,
       ``make test``) requests to the page in test_swap_latency were
       answered within 284 cycles of their port handshake (437 before),
       test_r1_farthest_pair within 219 (292) and the last of a wave in
       test_r3_sixteen_parked within 199 (235). The pin between banks 0
       and 2 took 702 cycles from PIN_CMD to BUSY low (741). Requests to
       other pages of the two banks gained up to 37 cycles (31 before).
       These figures are from one run of each test in the ``make test`` of
       this version. Without the bank timing changes (engine operation
       queue, fill candidate, registered counter events) the same entry gave
       262, 214 and 185 cycles, a lock of 167 cycles in test_swap_latency
       (240 before), a pin of 663 cycles and a gain of up to 42 cycles.

       The post-unlock delay of the first attempt came from the agents.
       A map broadcast only rewrote remap cache entries that were present,
       and the cores of this test never hint, so after the swap every
       request to the moved page went to bank 0 as its home, which
       forwarded it over its single REQ credit to bank 2 and answered the
       rest RETRY once its forward queue was full. A log of the top level
       showed 72 forwards and 88 RETRYs in the 1,100 cycles after the
       unlock, and single requests were answered RETRY up to six times
       (the 437-cycle request among them). The second attempt
       installs the mapping on a map broadcast, parks requests to a locked
       frame straight from their ingress slots, skips the extractions of
       an empty frame, and keeps the presence scan and reservations to
       slots that demand leaves.

       The same log of the second attempt shows no gain during the scan any
       more (20 cycles before). The gain is at bank 2, the destination,
       and it is spent in the agent. The cluster of cores 0 and 1 keeps its
       two REQ credits toward bank 2 almost always in use at this traffic,
       and while bank 2 installs the page its requests there waited up to
       19 cycles for a credit before injection, against up to 8 without a
       swap (22 cycles gained). After the unlock the moved page, which kept
       the credits to bank 0 busy in the runs without a swap, shares the
       credits to bank 2 with its other pages, and those gain up to 42
       cycles before BUSY falls and up to 89 after it. The engine's slot
       rules cannot change that part.

       On the full build (test_mig_latency_targets[full], ``make
       test-long``, banks 0 and 8, five hops) the bound is not met either.
       In test_swap_latency 13 of 549 requests to the page took more than
       300 cycles (412 the longest), and other pages gained up to 81 cycles,
       although the two runs without a swap already differed by up to 107.
       In test_r1_farthest_pair 14 of 250 requests took more than 300
       cycles (609 the longest). The pins took 897 and 845 cycles. On the
       migration build (test_mig_latency_targets[b8_256k], banks 0 and 4,
       three hops) every request to the page was answered within 279 and
       257 cycles, and other pages gained up to 83 cycles. Why the full
       build is slower has not been analysed. The 16-bank entry of 64 KiB
       banks (test_mig_latency_b16) has not been run. After these two
       attempts the bound stays a missed target of this version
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
       their 16-bank models compile for up to an hour. They passed before
       this version's ring, bank and migration changes and have not been run
       since, except the full-build latency entry, which passed on this
       version (11 and 21 cycles, README). The 256-bit ring and agent benches at 8 and 16 banks moved to
       ``make test-long`` as well and were last run by ``make test`` before
       that move
   * - CI within ten minutes
     - not met after two attempts (one shared top model for the four-bank
       entries, then the CI time changes of this version). ``bash .ci/run``
       with an empty HOME, in a fresh clone pinned to two cores kept free
       for it, passed in 2643 s on commit 99acf5a, within the hour asked
       for a two-core machine but far from ten minutes. ``make test`` took
       1694 s of it, and the elab of the full build (about 700 s on one
       core) ended last (doc/verification.rst, CI time). On 8 cores with
       little other load ``make test TEST_JOBS=5`` took 790 s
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
       stage B is the next step. The agent passes at +5.0 ps (``make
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
     - strict expected failure: in test_swap_latency requests to other
       pages of the two banks gain up to 37 cycles, above 8 (Targets
       above). Requests to the page being swapped are answered within 284
       cycles, and test_r1_farthest_pair and test_r3_sixteen_parked pass
   * - test_mig_latency_targets[full], test_mig_latency_targets[b8_256k]
       (slow)
     - strict expected failures: on the full build requests to the page
       take up to 412 cycles in test_swap_latency and 609 in
       test_r1_farthest_pair, and other pages gain up to 81 cycles. On the
       migration build other pages gain up to 83 cycles (Targets above)
   * - test_mig_latency_b16 (slow)
     - not run on this version, marked as an expected failure (not strict)
       because the 4-bank entry misses the other-page bound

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
       happens under the migration traffic has not been measured. An empty
       entry whose own page is pinned elsewhere can be named as a victim,
       and its homing swap is then refused at the pinned page's holder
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
   * - pin outcomes in the random pin test
     - test_random_pins accepts any failure cause for a pin other than the
       one across the pclk reset, so a pin that fails with a wrong cause
       there is not noticed. A pin whose page left for an empty frame while
       the pin was on its way ended with cause 6 in seeds 6, 9 and 12 run
       by hand, and passed. That fault is fixed (cause 1 now, unit test
       pin_of_page_leaving_for_empty_frame), but the test still does not
       check causes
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
     - two error events of one bank in the same cycle, such as a tag and a
       remap parity error, or a tag parity error and an uncorrectable data
       error, are both counted, but only one reaches the error log and
       IRQ_STATUS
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
       row. Inverse-table parity, errors in a one-bank swap and an error
       that a demand read finds on a line during its swap are not tested
   * - top-level cover points never hit
     - an upgrade that misses in the L2, a downgrade snoop to a core in S,
       m_rsp_err, and RETRY at the ports (RETRY never reaches the cluster)
