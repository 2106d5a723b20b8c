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
   * - page migration (zl2_mig, zl2_mig_arb)
     - not written yet, and zl2_heat and zl2_place are unit-tested but not
       connected in the bank. Every page stays in its own frame, the remap
       tables stay empty, the MIG lane is idle and the migration and cancel
       counters read 0. The remap unit's table-change port and the agents' map-update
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
   * - CI within ten minutes
     - not met: ``bash .ci/run`` took 38 minutes on 8 cores shared with other
       jobs, 22 of them in ``make test``
   * - 400 MHz on ASAP7
     - not closed; see doc/synthesis.rst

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
   * - ring bypass wait
     - a flit between two endpoints of one stop waits in a two-entry queue
       for an ejection slot that no ring flit uses, and the wait has no bound
       if both ring directions eject to that endpoint every cycle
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
   * - solo trigger of a page with one sharer
     - fires at the page's first access from a remote cluster, as the trigger
       rule is written, so a page read once from afar already asks for a
       migration. Only the rate cap and the arbiter hold such requests back
   * - counter commands wait for free slots
     - hx_rd, hx_wr, hx_pin and the frame choice go only in cycles without an
       access. The wait has no bound if the bank delivers an access every
       cycle, and a fifth command queued meanwhile is lost (the zl2_heat
       checker flags it)
   * - triggers dropped while zl2_place is busy
     - a trigger that arrives while a request waits for the swap engine is
       dropped and not counted. The page triggers again on a later access
   * - sharer-mode migration at four banks
     - every bank is among the four candidates, so every sharer-mode
       migration is cancelled in the four-bank builds
   * - counter parity
     - a parity error on a counter entry is not logged, and the parity paths
       of zl2_heat have no unit test
   * - top-level cover points never hit
     - an upgrade that misses in the L2, a downgrade snoop to a core in S,
       m_rsp_err, and RETRY at the ports (RETRY never reaches the cluster)
