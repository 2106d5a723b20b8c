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
   * - page migration (zl2_heat, zl2_place, zl2_mig, zl2_mig_arb)
     - not written yet. Every page stays in its own frame, the remap tables
       stay empty, the MIG lane is idle and the migration and cancel counters
       read 0. The remap unit's table-change port and the agents' map-update
       handling are built and unit-tested only.
   * - engine operations in the tag pipeline
     - the line mover (zl2_mig_xfer) is built and tested in its own bench
       against a model of the pipeline. The pipeline parks requests to a
       locked frame, answers FILL_NACK for one, reports the lock drain and
       skips reserved ways, but it does not take engine operations yet, so
       zl2_bank ties the engine-operation port off. A swap that zl2_mig
       starts therefore waits for ever in its first mover command, and a pin
       to another bank stays BUSY until a clk reset. The demand hooks are
       only run idle (no lock is ever set in the bank and tag pipeline
       benches)
   * - swap engine connection
     - zl2_bank brings the mover's command ports and the migration control
       flits out to wires for zl2_mig, which are tied off until it is
       connected
   * - software pin and maintenance commands
     - no registers are defined for them yet, and a MAINT message is never
       sent. Poisoned lines therefore cannot be flushed.
   * - the three review rules for swaps (one-bank swap, one swap per ring
       link, partner quarantine)
     - specified in doc/architecture.rst, waiting for the swap engine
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
     - not measurable until the swap engine exists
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
     - -4201.7 ps before placement (``make synth-unit UNIT=zl2_data``). The
       register stage in front of the macros, with its extra read cycle
       through the bank pipeline, is not made yet
   * - tag stage C in one cycle
     - -123.7 ps before placement (``make synth-unit UNIT=zl2_tagdir_pipe``),
       38 cells from a stage C register to the tag write word. Not pipelined
       yet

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
       running is answered with the error flag and not repaired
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
       300-cycle bound. Not measured, because swaps do not run at the top
   * - line mover bench
     - the pipeline model answers every reservation, so a reservation that
       fails and the swap that zl2_mig then cancels are not exercised with
       a real pipeline, and the window's RAM read hold is only modelled by
       the behavioural RAM
   * - STATUS bit 1
     - always reads 0, because no migration runs
   * - top-level cover points never hit
     - an upgrade that misses in the L2, a downgrade snoop to a core in S,
       m_rsp_err, and RETRY at the ports (RETRY never reaches the cluster)
