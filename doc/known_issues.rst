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
   * - park buffer and frame locks
     - they belong to the swap engine and are not built. No request parks.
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

Weaknesses found
----------------

.. list-table::
   :header-rows: 1

   * - weakness
     - detail
   * - misses to a bank's own home serialize
     - a bank sends its MISS and MERGE messages to itself through the stop
       bypass on one bank-to-bank credit, so a burst of misses to the
       bank's own pages is answered with many RETRYs (about three per request
       in the bank's own-MSHR test)
   * - agent tail latency under overload
     - with two REQ credits per bank shared by 32 outstanding requests, the
       longest wait from accept to injection was about 600 cycles at 4 banks
       in the agent's random test
   * - one uncorrectable-error repair at a time
     - a second clean line with a double-bit error found while a repair is
       running is answered with the error flag and not repaired
   * - victim with an unreadable inverse entry
     - an eviction whose inverse lookup hits a parity error has no OS
       address, so its data is dropped and its sharers are not
       back-invalidated; the event is logged with cause 2
   * - one error event per cycle
     - a tag and a remap error in the same cycle are both counted, but only
       one reaches the error log
   * - a set with every way busy or poisoned
     - refuses fills until a way frees; a set with 16 poisoned lines stays
       unusable until a clk reset, because no flush exists yet
   * - bridge read queue
     - a read waiting for an earlier write of its line to get its response
       holds up the reads behind it
   * - RAM read data hold
     - the behavioural RAM models hold read data until the next read, while
       the macros keep it for one cycle only. The single-port users take it
       in that cycle, and the 1R1W users (agent read buffers, MSHR data, bank
       landing buffers, bridge write buffer, remap tables) have not been
       checked for a later use
   * - STATUS bit 1
     - always reads 0, because no migration runs
   * - top-level cover points never hit
     - an upgrade that misses in the L2, a downgrade snoop to a core in S,
       m_rsp_err, and RETRY at the ports (RETRY never reaches the cluster)
