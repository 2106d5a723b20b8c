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
   * - placement (zl2_place) and access events
     - zl2_place is not written and the tag pipeline does not report
       accesses to zl2_heat, so no trigger fires and no migration starts on
       its own. zl2_mig's placement port is tied off in the bank
   * - swaps at the top level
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
     - built in zl2_mig, but no unit or top test fills a remap set, so no
       victim is ever named and no homing swap has run
   * - stale forwarding at the top level
     - built and tested in the tag pipeline bench with moved pages, but no
       stale request can arise at the top until migration runs
   * - formal proofs (SymbiYosys) and coverage measurement
     - not started
   * - mutants in CI
     - all 30 rows are drawn and were run once (doc/verification.rst,
       Mutants). Only the units whose rows were all killed run in CI
       (dv/mutants_enabled.txt); the survivors of the other units are listed
       there
   * - make pnr and make synth
     - not written. Unit synthesis results so far are in doc/synthesis.rst.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - state
   * - slow top-level entries outside CI
     - the parameter sweeps, the 16-bank throughput entry and the full-build
       latency entry run only with ZL2_SLOW=1, because their 16-bank models
       compile for up to an hour. All of them passed at this landing
       (78 minutes on a shared 8-core machine)
   * - swap service within 300 cycles, other pages within 8 cycles
     - not measured yet. The tests are written (test_swap_latency,
       test_r1_farthest_pair and test_r3_sixteen_parked in
       dv/top/test_top_mig.py) and wait for the swap engine
   * - at least 75 percent local hits with migration
     - not measurable until migration exists
   * - storage within 3 percent at every sweep point
     - met at the named builds; 16 banks of 64, 128 and 256 KiB come to
       3.66, 3.27 and 3.05 percent with a proximity table per bank
       (storage test_storage_sweep, marked as expected failures)
   * - CI within ten minutes
     - not met: ``bash .ci/run`` took 38 minutes on 8 cores shared with other
       jobs, 22 of them in ``make test``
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
     - -141.9 ps before placement (``make synth-unit UNIT=zl2_tagdir_pipe``),
       from the tracker's busy ways through victim choice to the tag write
       word, 26 cells with 1000 ps between the unit's port delays. The paths
       from a stage C register to the tag write word went from -186.0 ps to
       +95.7 ps once the write-back bypass was compared at B. Looking the
       tracker up at B is the next step and is not made

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - test
     - reason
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
   * - ring bypass wait
     - a flit between two endpoints of one stop waits in a two-entry queue
       for an ejection slot that no ring flit uses, and the wait has no bound
       if both ring directions eject to that endpoint every cycle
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
   * - top-level cover points never hit
     - an upgrade that misses in the L2, a downgrade snoop to a core in S,
       m_rsp_err, and RETRY at the ports (RETRY never reaches the cluster)
