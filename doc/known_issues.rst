Known issues
============

This list holds every feature not yet built, every missed or unmeasured
target, every failing or skipped test and every weakness found so far, a line
and a reason each. Work lands with these open, and a release closes them.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - item
     - reason and effect
   * - swaps at the top level
     - zl2_mig, zl2_mig_arb and the pin and query registers are in the top,
       but a swap that must move lines waits at its first scan, because the
       tag pipeline does not serve the line mover yet (next row). A pin
       command that needs a swap therefore stays BUSY. Pins and unpins of a
       page in the bank that holds it and page queries also run at the top
       (test_pin_in_place), while the permits and the table changes run end
       to end only in the swap engine's unit bench
       command that needs a swap therefore stays BUSY, and with CTRL bit 0
       set the first trigger of a bank starts a swap that keeps its permit
       for good (test_trigger_move in dv/top/test_top_trigger.py, an
       expected failure). Pins and unpins of a page in the bank that holds
       it, page queries, the permits and the table changes run end to end
       only in the swap engine's unit bench
   * - engine operations in the tag pipeline
     - the line mover (zl2_mig_xfer) is built and tested in its own bench
       against a model of the pipeline, but the pipeline does not yet take
       its engine operations, compare the lock frames, park requests, answer
       FILL_NACK for a locked frame, report the lock drain or skip reserved
       ways. zl2_bank ties that side off, so the mover stays idle and no
       request parks
     - a pin to another bank now runs its swap to the end at the top (scan,
       reservations, lock, stream, unlock and replay of parked and
       handed-over requests). After a swap into an empty phantom frame,
       however, a request that still names the vacated frame is served there
       as a miss instead of being forwarded (see the phantom frame row
       below), so a core's copy outlives the L2 line or a fill is refused for
       ever at the new live bank. Every entry of dv/top/test_top_mig.py fails
       this way. test_r10_pinned_not_homed and test_r12_inverse_set_full
       also stayed BUSY because the line mover's receive window kept its
       sequence position across swaps. That is fixed (line mover bench,
       swaps_back_to_back), but the top entries have not been run again
   * - maintenance commands
     - no registers are defined for them yet, and a MAINT message is never
       sent. Poisoned lines therefore cannot be flushed.
   * - partner quarantine
     - the one-bank swap and the one swap per ring link are built (swap
       engine and arbiter unit benches), and the pipeline serves
       EOP_QUARANTINE with a moved record (tag block bench,
       engine_tracker_and_quarantine). No top-level test injects a parity
       error during a swap
   * - homing swaps
     - built in zl2_mig, but no homing swap has run. The top tests that fill
       a remap set (test_r10_pinned_not_homed, test_r12_inverse_set_full)
       stop at their first pin, and no unit test fills one
   * - stale forwarding at the top level
     - built and tested in the tag pipeline bench with moved pages, but no
       stale request can arise at the top until migration runs
   * - formal proofs (SymbiYosys) and coverage measurement
     - not started
   * - mutants in CI
     - the rows of the common blocks, ring, bank, agent and bridge run in CI
       (dv/mutants_enabled.txt). The register block's rows are not enabled
       yet. The eqy proofs of the equivalent rows run only with
       ``scripts/run_mutants.py --eqy``, so CI does not notice an RTL change
       that makes one of them observable (doc/verification.rst, Mutants)
   * - make pnr and make synth
     - not written. Unit synthesis results so far are in doc/synthesis.rst.
     - all 30 rows are drawn and were run once (doc/verification.rst,
       Mutants). Only the units whose rows were all killed run in CI
       (dv/mutants_enabled.txt); the survivors of the other units are listed
       there
   * - make pnr
     - not written. The full build is synthesized and timed by make synth
       (doc/synthesis.rst).

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - state
   * - slow top-level entries outside CI
     - the parameter sweeps, the 16-bank throughput entry and the full-build
       latency entry run only with ZL2_SLOW=1, because their 16-bank models
       compile for up to an hour. All of them passed before the ring stop got
       its injection queues (78 minutes on a shared 8-core machine), and they
       have not been run since
   * - zero-load latency in the full build after the injection queues
     - not measured again (test_top_latency_full was not run). A ring flit
       now spends one cycle in the injection queue of its stop, and a bypass
       flit none, so we expect the local read hit to stay at 10 cycles
       (limit 12) and the farthest bank to go from 18 to 20 cycles (limit
       28)
   * - swap service within 300 cycles, other pages within 8 cycles
     - not measured yet. The tests are written (test_swap_latency,
       test_r1_farthest_pair and test_r3_sixteen_parked in
       dv/top/test_top_mig.py) and fail because no swap between two banks
       completes
   * - at least 75 percent local hits with migration
     - not measured. ``make perf-migration`` (dv/top/test_perf_migration.py)
       runs the traffic on the migration build with and without migration
       and is marked as an expected failure, because no swap finishes at
       the top while the tag pipeline does not serve the line mover. It has
       not been run to the end yet
   * - CI within ten minutes
     - not measured to the end. On the 8-core machine, shared with other
       jobs at a load average of 37 to 77, ``bash .ci/run`` had finished 70
       of the 75 test entries after 84 minutes, and the same run pinned to
       two cores (``taskset -c 0,1``) 5 of them. The last entries to finish
       are the 16-stop and 8-stop ring models and the top-level model. An
       earlier run, before the model reuse and the scheduling of long
       entries first, took 38 minutes. A figure on an idle machine is needed
       to know whether the two-core run keeps within the 120-minute CI limit
   * - 400 MHz on ASAP7
     - not closed; see doc/synthesis.rst
   * - zl2_data macro inputs
     - met before placement only. The macro inputs failed by 4201.7 ps and
       pass at +896.3 ps with a register stage per macro row
       (``make synth-unit UNIT=zl2_data``), at the cost of one read cycle.
       No layout has been run, so wire load and the clock tree are not in
       these figures
   * - local read hit within 12 cycles
     - the register stage adds a cycle, so the bank takes 7 cycles from
       ejection to read data (dv/unit/bank, zero_load_latency). test_latency,
       run alone on the test_top_small build (4 banks of 64 KiB), measured
       11 cycles for a local hit and 13 for the farthest bank (2 hops). The
       full-build entry (test_top_latency_full), which measured 10 before,
       was not rerun and is counted at 11. One more cycle anywhere on the
       path would reach the 12-cycle limit
   * - tag stage C in one cycle
     - -123.7 ps before placement (``make synth-unit UNIT=zl2_tagdir_pipe``),
       38 cells from a stage C register to the tag write word. Not pipelined
       yet
     - not closed. make synth gives the bank -4706.0 ps on the inputs of the
       data macros (zl2_data) and the ring stop -173.0 ps on the bypass
       ejection path. The agent fails by 135.2 ps from s_hint_page
       through the remap cache into the request table, after two changes to
       the probe select (make synth-unit UNIT=zl2_agent PARAMS=CLUSTER_ID=0
       HIER=1; -477.7 ps in make synth). The ring stop's two bypass picks
       are now made side by side, which has not been synthesized yet.
       zl2_mem passes after its fix (+337.2 ps, make synth-unit
       UNIT=zl2_mem HIER=1) and zl2_csr passes (doc/synthesis.rst)
   * - cluster stop timed with its agent and banks
     - the injection ready paths pass (+87.6 ps), and the bypass ejection
       into a bank's ingress fails by 125.4 ps (syn/time_cluster.sh, run by
       hand after make synth stopped at the wrapper, doc/synthesis.rst). Not
       run again after the agent and ring changes

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - test
     - reason
   * - the entries test_mig_pins, test_mig_corners, test_mig_random,
       test_mig_resets, test_mig_latency, test_mig_tables and the slow
       test_mig_latency_b16 of dv/top/test_top_mig.py
     - marked as expected failures (strict). The swap engine, the arbiter
       and the pin registers are in zl2_top, but the tag pipeline does not
       serve the line mover yet, so a pin that needs a swap between two
       banks never ends (PIN_STATUS stays BUSY and STATUS bit 1 stays set,
       even for a page that was never accessed), and every one of these
       tests needs such a pin
     - -141.9 ps before placement (``make synth-unit UNIT=zl2_tagdir_pipe``),
       from the tracker's busy ways through victim choice to the tag write
       word, 26 cells with 1000 ps between the unit's port delays. The paths
       from a stage C register to the tag write word went from -186.0 ps to
       +95.7 ps once the write-back bypass was compared at B. Looking the
       tracker up at B is the next step and is not made
   * - every entry of dv/top/test_top_mig.py (test_mig_pins,
       test_mig_corners, test_mig_random, test_mig_resets,
       test_mig_latency, test_mig_tables, and the slow
       test_mig_latency_b16)
     - marked as expected failures (strict). Swaps run end to end, but a
       request that names the frame a swap left empty is served there
       (swap into an empty phantom frame, below): an AXI read of a line that
       a core still holds, a WB_ACK to the owner of dirty data, or a fill
       refused for ever at the new live bank (test_pin_directed,
       test_random_pins, test_writeback_races_transfer, test_r3_sixteen_parked
       and the others of the same entries)

Weaknesses found
----------------

.. list-table::
   :header-rows: 1

   * - weakness
     - detail
   * - agent tail latency under overload
     - with two REQ credits per bank shared by 32 outstanding requests, the
       longest wait from accept to injection was about 600 cycles at 4 banks
       in the agent's random test
   * - one uncorrectable-error repair at a time
     - a second clean line with a double-bit error found while a repair is
       running is answered with the error flag and not repaired. The tag
       pipeline bench's ecc_on_hits reads a dirty and a clean bad line at
       once and passes only because the clean line's read data arrives no
       earlier than the cycle the dirty line's repair finishes
   * - victims held for inverse parity errors
     - each such victim keeps an eviction buffer entry until a clk reset.
       Victims already in flight when the inverse set is recorded can each
       take one more, and with all 8 held, fills that need an eviction are
       answered with the error flag
   * - access events of merges
     - a MERGE that the MSHR answers with RETRY is counted again when its
       request returns
   * - forward queue in the bank bench
     - every page of the bank testbench is homed in the bank, so its forward
       queue is filled only by stale requests (bank forward_queue_full)
   * - one error event per cycle
     - a tag and a remap error in the same cycle are both counted, but only
       one reaches the error log
   * - a set with every way busy or poisoned
     - refuses fills until a busy way frees. A fill to a set whose ways are
       all poisoned or held is answered with the error flag, and the set
       stays unusable until a clk reset, because no flush exists yet
   * - bridge read queue
     - a read waiting for an earlier write of its line to get its response
       holds up the reads behind it
   * - RAM read data hold
     - the behavioural RAM models hold read data until the next read, while
       the macros keep it for one cycle only. The single-port users take it
       in that cycle, and the 1R1W users (agent read buffers, MSHR data, bank
       landing buffers, bridge write buffer, remap tables) have not been
       checked for a later use
   * - one-bank swap lock time
     - a one-bank swap takes four pipeline slots per line index (two
       extractions and two installs) against two in a two-bank swap, so at
       one slot in two it can hold its frames about 512 cycles and miss the
       300-cycle bound. Not measured, because no top-level swap test passes
       yet
   * - poisoned line without a place
     - EOP_EVICT of a dirty line with its poison bit set writes the data to
       memory like any dirty line, because the eviction buffer and MEM_WR
       carry no poison mark, so the error is lost at the memory boundary
   * - engine answer timing
     - the pipeline holds the ways of its last operations in D, E and F
       until the mover's table shows them. No test forces a demand fill into
       that three-cycle window, so the hold is checked only by reading
   * - line mover bench
     - the pipeline model answers every reservation, so a reservation that
       fails and the swap that zl2_mig then cancels are not exercised with
       a real pipeline, and the window's RAM read hold is only modelled by
       the behavioural RAM
   * - STATUS bit 1
     - driven by the arbiter, but at the top it rises only for the short
       permit of a pin that sets or clears the pin bit, or stays up while a
       swap waits at its scan
   * - swap into an empty phantom frame
     - when D gives a phantom frame with no occupant, the inverse change of
       B's frame P is a removal, and a non-phantom frame without an inverse
       entry reads as holding its own page Q, which has left. A stale
       request for Q that still reaches P is then served there instead of
       being forwarded, and a homing swap of Q finds Q in both frames and is
       refused. The inverse entry needs a way to say that a non-phantom
       frame is empty; the swap engine unit bench takes phantom frames, so
       these swaps run there, but no test sends a stale request after one
   * - swap outcomes seen only through registers
     - the page maps are learned from MAP_QUERY after each pin and after
       the swaps have gone quiet, so a page that moves and comes back
       between two queries is not seen, and the latency tests can only
       bound the swap by the PIN_CMD write and the PIN_STATUS read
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
       accesses takes the slot, and that cycle's access is not counted. The
       counters then lag by one access, which can delay a trigger by one
   * - sharer-mode migration at four banks
     - every bank is among the four candidates, so every sharer-mode
       migration is cancelled in the four-bank builds
   * - counter parity
     - a parity error on a counter entry is not logged, and the parity paths
       of zl2_heat have no unit test
   * - top-level cover points never hit
     - an upgrade that misses in the L2, a downgrade snoop to a core in S,
       m_rsp_err, and RETRY at the ports (RETRY never reaches the cluster)
