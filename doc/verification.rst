Zarasai-L2 top-level verification
=================================

The top-level testbench drives zl2_top from its ports only. Python L1 models
stand in for the cores, cocotbext-axi AXI RAMs stand in for memory on
m_axi0 and m_axi1, and cocotbext-apb drives the register port. Every answer
the L2 gives is checked against a transaction-level reference model written
from the interface specification. The tests run in cocotb on Verilator, with
assertions on and with Verilator's random initial state.

Testbench
---------

The bench runs one cycle loop on clk. At each rising edge it samples every
port (cocotb gives the values from before the edge), works out which
transfers happened, updates the L1 models and the reference model, and then
drives the next cycle's inputs. Doing everything in one loop keeps the
order of events within a cycle fixed. When a snoop and a grant for the same
line and core are first shown in one cycle, the bench takes the snoop as the
earlier of the two.

Each cluster has two L1 models. An L1 is a small fully associative cache
(five to thirty-two lines, set per test) with MESI states and a writeback
buffer. Loads are sent as read shared, stores as read unique from I or
upgrade from S, and a store to E turns the line to M silently. A victim in M
is written back, and a victim in S or E is dropped without a request. The
L1s keep the cluster rules of the interface specification (section Coherence
at the cluster port):

* a snoop changes the core's state as soon as it is shown, and is answered
  a random zero to six cycles after it was taken, never waiting for one of
  the core's own requests;
* a core never requests a line while its writeback of that line is
  unanswered, and has at most one request per line;
* a line in the writeback buffer answers snoops with its data, and the
  writeback then finishes with whatever the L2 answers;
* writeback and snoop data go out as two beats in order, and the beats of
  one line are never interleaved with another line's.

Backpressure is random on every channel. The bench holds back ready on rdat,
rsp and snp (20 percent of cycles by default), leaves gaps before raising
valid on req and wdat, and uses the AXI RAMs' pause generators on all five
AXI channels. The AXI RAMs can be armed to answer the next read or write of
a line with SLVERR. Memory pages used by a test are filled with random bytes
before reset.

Reference model
---------------

The model (dv/model) keeps, per 64-byte line, its latest value and every
core's state. A core's state is one of I, S, E, M, W (dirty in the
writeback buffer and still the owner) or D (in the writeback buffer after a
snoop has taken the data). The latest value of a line is the last store by
its owner, or the memory contents when no store has happened since the last
clk reset. The page maps are kept as forward and inverse tables, which the
model learns from the registers as described under Page migration tests
below. Because the model keys every line by its OS address, the data, state
and inclusion checks hold unchanged while pages move.

The model checks the following at every event.

.. list-table::
   :header-rows: 1

   * - event
     - checks
   * - read data, first beat shown
     - the state suits the request (S or E for read shared, M otherwise),
       an upgrade is answered with data only after the core lost its copy,
       E and M only while no other core holds the line, S only while no
       other core owns it
   * - read data, last beat taken
     - the data equals the latest value, m_rdat_err is set exactly when an
       AXI read error was injected for that fill
   * - upgrade grant
     - the core still holds S and no other core holds the line
   * - writeback go or acknowledgment
     - go only while the core still owns the line, acknowledgment only after
       a snoop has taken the data (an acknowledgment to an owner would lose
       the line)
   * - snoop shown
     - no grant of that line to that core is between its first beat (or
       rsp) and its completion
   * - every state change
     - one owner (E, M or W) and nothing else, or any number of S holders
   * - AXI read or write address
     - no core holds the line, which is how inclusion shows from outside:
       a line that a core holds must never be fetched or written back
   * - AXI write data
     - the data equals the latest value of the line
   * - AXI read
     - no write of that line is waiting for its response
   * - AXI attributes
     - line-aligned INCR burst of two 32-byte beats, AxCACHE 4'b0011, no
       lock, prot or qos, WSTRB all ones, and the bridge chosen by PA[12]
   * - end of test
     - every request has completed, and a read of every line returns its
       latest value

Ports are checked as well. A valid on rsp, rdat or snp must stay up with a
stable payload until it is taken, rdat must send exactly two beats with
last on the second, and during clk reset every cluster ready and every AXI
valid must be low (from the second reset cycle, since the reset is
synchronous). A cycle watchdog ends every test, and a request watchdog
fails any request older than 20,000 cycles.

Registers are checked against a small register model (dv/model/registers.py)
that holds the reset values and field masks of the read-write registers.

Running
-------

The tests are pytest entries in dv/top/test_top.py. Each configuration is
built once through dv/zl2_sim.py, and each entry runs a group of cocotb tests
from dv/top/zl2_top_tests.py in one simulation of it. The default entry,
test_top_small, runs every directed, reset and demand-path test and random
seeds 1 and 2 at 4 banks of 64 KiB. The entries marked slow run only in
``make test-long`` (ZL2_SLOW=1): test_top_small_long (the same tests four
times longer, seeds 3 to 5), test_top_sweep (demand-path tests and seeds 6
and 7 on four other configurations), test_top_bank_throughput and
test_top_latency_full.

.. code-block:: sh

   ZL2_BUILD=build/dv python3 -m pytest -q dv/model dv/top
   ZL2_BUILD=build/dv ZL2_SLOW=1 python3 -m pytest -q dv/top

The model's own checks (dv/model/test_model.py) feed it hand-written event
sequences, legal ones that must pass and broken ones that it must reject.
Coverage is written as YAML next to each build (coverage_<test>.yml), and
the measured figures as figures_<test>.json.

.. list-table:: Configurations
   :header-rows: 1

   * - name
     - NUM_BANKS
     - BANK_BYTES
     - RING_DATA_W
     - REMAP_ENTRIES
   * - b4_64k
     - 4
     - 65536
     - 512
     - default (128)
   * - b4_256k_remap128
     - 4
     - 262144
     - 512
     - 128 (default 512)
   * - b8_256k_w256
     - 8
     - 262144
     - 256
     - default (512)
   * - b8_64k_w512
     - 8
     - 65536
     - 512
     - default (128)
   * - b16_64k_w256
     - 16
     - 65536
     - 256
     - default (128)
   * - b16_64k_w512
     - 16
     - 65536
     - 512
     - default (128)
   * - full
     - 16
     - 2097152
     - 512
     - default (1024)

Test plan
---------

Every test runs from Verilator's random initial state with backpressure on
all channels, under the cycle and request watchdogs, and checks every event
against the model. The finding column names the design review finding that
the test covers (see the design review page).

.. list-table::
   :header-rows: 1
   :widths: 20 40 20 8 12

   * - test
     - what it checks
     - cover points
     - finding
     - status
   * - test_read_miss_then_hit
     - a first read makes one AXI read and is granted E; after a silent drop
       the same core and then another core read the line without memory
     - request hit and miss, grant E
     -
     - passed
   * - test_read_shared_two_cores
     - the first reader gets E, the second S while the first is downgraded
     - grant S and E, snoop downgrade of E
     -
     - passed
   * - test_read_unique_invalidates_sharers
     - a read unique invalidates every sharer before M is granted, and a
       later reader gets the writer's data
     - snoop invalidate of S, snoop data from M
     -
     - passed
   * - test_upgrade
     - an upgrade from S is answered by an upgrade grant on rsp and the
       other sharer is invalidated
     - upgrade answered by grant
     -
     - passed
   * - test_upgrade_after_losing_copy
     - two sharers upgrade at once (zero to three cycles apart); the loser
       is invalidated and gets M with the winner's data on rdat
     - upgrade answered by data, snoop of a pending request
     -
     - passed
   * - test_writeback_races_snoop
     - a writeback of an M line meets a read or store by another core at
       offsets of zero to seven cycles; go and ack are each checked against
       ownership, and no data is lost
     - writeback go and ack, snoop of a line in the writeback buffer
     -
     - passed
   * - test_eviction_back_invalidate
     - sixteen dirty lines held in M by four cores fill one set, then 32
       more lines pass through it; every holder is back-invalidated, and
       memory ends with every dirty value
     - snoop invalidate of M, AXI writes on both bridges
     - R13
     - passed
   * - test_axi_read_error
     - a fill answered with SLVERR reaches the requester with m_rdat_err,
       IRQ_STATUS bit 3, ERR_INFO and ERR_ADDR are set, irq follows
       IRQ_ENABLE, and the next read fetches the line again
     - error m_rdat_err, AXI read error, irq
     - R9
     - passed
   * - test_axi_write_error
     - a dirty eviction answered with SLVERR sets IRQ_STATUS bit 4, ERR_INFO
       (bank 16, cause 4), ERR_ADDR and irq; clearing works
     - AXI write error, irq
     -
     - fails (ERR_INFO bank)
   * - test_registers
     - ID, VERSION and CONFIG values, read-write reset values and field
       masks, STATUS and BANK_STATUS init done, zero counters after reset,
       PSLVERR on unmapped reads and writes
     -
     -
     - passed
   * - test_random_traffic
     - loads, stores and evictions from every core over three lines in each
       of six pages per bank, with collisions in every set; every line is
       read back at the end
     - all request, snoop and writeback points
     - R13
     - passed (seeds 1 to 7 at 4 banks, 6 and 7 at 8 banks)
   * - test_clk_reset_mid_traffic
     - clk reset alone in traffic; ID reads and CONFIG gives PSLVERR and
       zero during it; a request held from reset is served once the ports
       are ready, within the init bound; INIT_DONE, registers back to reset
       values, traffic and read-back afterwards
     - reset cases
     -
     - passed
   * - test_pclk_reset_mid_access
     - pclk reset during an APB read while traffic runs; the first access
       after presetn rises works, clk-domain registers keep their values,
       counters do not go back, traffic is unaffected
     - reset cases
     -
     - passed
   * - test_latency
     - zero-load read hit from four cores to a bank at their stop and to the
       farthest bank, at most 12 and 28 cycles from request taken to first
       rdat beat
     -
     -
     - passed on the full build (10 and 18 cycles)
   * - test_bank_throughput
     - every core streams reads that hit in one bank, to random sets, 16
       outstanding per core; the bank must serve at least 0.8 per cycle
     -
     - R5
     - passed at 16 banks of 64 KiB (0.94 per cycle)
   * - test_two_home_banks
     - every core keeps 16 requests in flight to lines of two home banks,
       far more misses than the two banks' MSHRs, under the watchdogs
     - request miss, memory reads
     - R6
     - passed
   * - test_second_miss_races_fill
     - a second core reads or stores a line zero to 23 cycles after a first
       core's miss, while six other misses load the same bank
     - request miss
     - R7
     - passed
   * - test_evict_and_reread
     - 24 lines per bank in one set, stored, evicted and read again from
       every core; every fill must come after the write response of the
       same line, and memory must hold the latest value
     - AXI write and read on both bridges
     - R13
     - passed

Results
-------

The paragraphs below give the run of the previous version. The present
version's unit benches, the default top entry and the migration entries run
in ``make test`` as listed in doc/known_issues.rst, and the migration results
follow under Results of the migration tests.

``make test`` ran every unit bench and the default top entry
(test_top_small, 4 banks of 64 KiB, RING_DATA_W 512) on the integrated RTL:
64 passed, 3 expected failures (the storage sweep points over the limit),
7 skipped (the slow top entries below), and one failure, in
ecc_error_with_dirty_owner of the bank bench. That failure came from the
test's first version, which expected the error to be found on a line whose
owner was dirty. The owner's data replaces the bad copy before anything
reads it, so no error is found, and the specification asks for the eviction
only when an error is found. The test now checks both cases (a dirty owner,
and a clean owner whose bad copy must be evicted) and passes at both bank
builds. The run took 24 minutes on 8 cores shared with other jobs.

The slow entries ran with ``ZL2_SLOW=1 make test`` (dv/top/test_top.py).
All six passed, in 78 minutes on a shared 8-core machine, most of it
compiling the 16-bank models: the four sweep configurations (4 banks of 256
KiB with 128 remap entries, 8 banks of 256 KiB at RING_DATA_W 256, 8 banks of
64 KiB at 512, 16 banks of 64 KiB at 256), the throughput entry at 16 banks
of 64 KiB, and test_latency on the full build.

.. list-table:: Measured figures
   :header-rows: 1

   * - figure
     - build
     - value
     - limit
   * - local read hit, request taken to first rdat beat
     - full
     - 10 cycles (cores 0, 7, 9 and 15)
     - 12
   * - farthest bank read hit (5 hops)
     - full
     - 18 cycles
     - 28
   * - read hits served by one bank
     - 16 banks of 64 KiB
     - 0.94 per cycle (377 hits in 400 cycles)
     - 0.8 per cycle

Simulation is slow. At 4 banks the design runs about 450 cycles a second on
an idle machine, and the top bench compiles at -O1, about five times faster
to build than -O0. The default entry therefore keeps every test short (400
operations per random seed), and ZL2_SCALE stretches the iteration and cycle
counts for the slow entries.

Mutants
-------

dv/mutants.tsv holds 30 one-line faults drawn by scripts/draw_mutants.sh
across the units. They are deliberate test bugs, applied only to copies of
the repository (build/mutants/<id>/) by scripts/run_mutants.py. Each row
names the test that must fail with the fault applied, an eqy proof that the
fault changes nothing the unit's consumers see, or a waiver. A kill is a
failed test case, a failed assertion or the testbench's cycle watchdog. A
build error or a wall-clock time-out never counts as one.

The script finds a row's line by its old text, taking the occurrence nearest
the recorded line within 60 lines, so rows survive edits that move lines. If
the file or the text is gone it stops with an error, and the row must then be
moved by hand. A mutant's model is compiled with ccache beside the
unmutated model that make test built, so only the generated files that
change are compiled again, and the bench stops at its first failed case.

.. list-table::
   :header-rows: 1

   * - unit
     - rows
     - killed
     - proved equivalent (eqy)
     - waived
   * - common blocks
     - M001 to M003
     - 3
     -
     -
   * - bank (tags, directory, data, MSHR, remap)
     - M004 to M015
     - 9
     - M013
     - M011, M012
   * - agent
     - M016 to M020
     - 4
     - M018
     -
   * - ring
     - M021 to M024
     - 3
     -
     - M023
   * - bridge
     - M025 to M027
     - 2
     - M027
     -
   * - register block
     - M028 to M030
     - 3
     -
     -

Eleven rows survived the first run of all 30. Six of them were then killed by
new checks: M004 (one-cycle reset during traffic), M010 (ECC repair under
response backpressure, which also found a double RETRY that is now fixed),
M014 (refused fill), M015 (writeback on an open miss, with the lane of every
flit checked), M019 (stray snoop answers) and M028 (register block ready in
its first cycle out of reset).

The other five change nothing that a test can see, so they are proved
equivalent or waived. ``scripts/run_mutants.py --eqy`` writes an eqy
configuration for each proved row into build/mutants/<id>/ and runs it. The
row's module is read with the row's file and any files it names, every other
module of the unit is a black box, the design is flattened at the row's
parameters (4 banks, 64 KiB, 256-bit ring, 128 remap entries), and the
mutated signal is left unmatched so that only its consumers are compared.
Each partition is first tried by SAT k-induction of up to four steps, with
two minutes per solver call. A partition still open after that goes to
SymbiYosys with bitwuzla at the same depth, which settles wide address
comparators that minisat does not finish in that time. The proofs take from minutes to hours on a
shared machine, so they run outside CI, and CI reports these rows as eqy
rows without running them.

A matched net is a cut point, so a partition sees it as a free input. A
mutated value that is ignored whenever its qualifier is false can therefore
only be proved if the qualifier is left unmatched as well, so that both sit
in one partition. eqy matches a net by any of its names, including the port
names of flattened modules, so every name of such a net is listed in the row,
and a black box must never read one (its inputs are always cut points).

M018 is proved equivalent. Its gold and gate netlists of zl2_agent agree in
all 128 partitions.

M027 sets the bridge's default write ID, taken when every ID is busy, to 15
instead of 0. The ID is read only on an AW issue (the ID register, the busy
table and the write address table), and an AW issues only when a free ID was
found. The earlier proof stopped at the AW ID register (aw_id_reg), but the
missing reset was not the cause. The issue strobe (aw_issue) also drives the
drain-order FIFO and the AW arbiter, and with those as black boxes it was a
cut point, so the solver could raise it with every ID busy. The row now
flattens zl2_fifo and zl2_rr_arb too and leaves the strobe unmatched under
its port names (u_drain_order.s_valid, u_aw_arb.accept). The ID register
then needs no common initial value, because its next value depends only on
the free-ID search and on its own output, which is matched at the port
(m_axi_awid). All 186 partitions are proved (``scripts/run_mutants.py --eqy
M027``, 379 s on the shared machine). 185 of them close by SAT induction of
length one, the ID register among them, and the write-after-read hold
(war_hold), which compares the AW address with 16 read addresses, closes by
bitwuzla.

M013 sets the tracker's lookup index, taken when no entry matches the line,
to 15 instead of 0. zl2_tagdir_decide gates the index, core, transaction and
kind of the lookup with its match bit everywhere but in an install, which
passes the index on as its tracker index. Without a match the install is
refused (RES_NACK). The tracker write is then not enabled, the fill buffer
stores the index only for RES_INSTALLED, and the readout stage carries it to
its ECC repair register only for a read checked for ECC, which an install
never asks for. The proof is at zl2_tagdir with the tracker, the pipe, the
decide stage, the readout stage and the fill buffer flattened, and the
scheduler, victim choice, egress, tag array, landing and eviction buffer as
black boxes. Left unmatched are the nets that carry the index (lookup index
and fields, decided tracker index, tracker write index, fill result tracker,
the readout's C, D and E tracker fields) and the qualifiers that make it
harmless (lookup match and miss record, record match, tracker write valid
and replay, fill result code, the ECC check bit through the readout's C, D
and E stages and its capture strobe). The readout's fields reach the repair
register two stages after the decision, so that partition needs induction
of length three. All 1,037 partitions are proved, in 1,404 s with two eqy
jobs on the shared machine, using the configuration that
``scripts/run_mutants.py --eqy M013`` writes. SAT induction closes 1,036 of
them (1,024 at length one, 2 at length two and 10 at length three, the ECC
repair register among them), and bitwuzla closes the pipe's copy of the
busy-way lookup.

Two rows are waived, because the fault lives in a state or value that an
eqy proof at module level would have to follow through several pipeline
stages or across a reset.

* M011 sets the upper source bits of a ring request in the tag scheduler.
  Those bits are read only for fill operations, which take their source from
  the fill branch, so a request never carries them to an output.
* M012 drops the reset of a slot's wait counter in the bank ingress. The
  counter is read only in the two wait states, and every entry into them
  writes it in the same cycle, so its value after reset is never read.
* M023 drops the reset of a bypass port's aged pointer in the ring stop.
  Since the bypass picks were made side by side from the ranks of the
  requests (zl2_ring_bypass_pick), every value of the pointer gives a legal
  round-robin order (a value at or above the number of candidates orders
  them as 0 does), so the mutant changes only which of several aged flits
  goes first after a reset, an order the ring does not promise. It was
  killed by test_ring[4-256] before that change and survived the first CI
  run after it.

The mutant rows of common, ring, bank, agent and bridge run in CI
(dv/mutants_enabled.txt). The register block's rows join when its unit is
enabled.

Continuous integration
----------------------

``.ci/run`` installs the Python packages, starts ``make lint`` and ``make
elab`` at low priority, runs ``make test`` beside them and then ``make
mutants``. The requirements aim at ten minutes for the whole run. The CI
machine stops a run after 120 minutes, and it may have only two cores, so
the run is planned for two.

``make test`` runs one pytest worker per core. The workers take one entry at
a time (``--maxschedchunk 1``), longest first by the weights in
dv/conftest.py, so the largest models start compiling at once and the small
unit benches fill the other cores around them. A model is compiled once per
configuration. dv/zl2_sim.py keys each build folder by its sources,
parameters and arguments and reuses it, and the top-level entries of one
configuration share one folder (top_small for 4 banks of 64 KiB, which the
maintenance and counter entries use as well). The migration and trigger
entries still build the same model in a folder of their own (mig_b4_64k), so
dv/conftest.py builds top_small before them, and their build then takes
every object from ccache.

Every compile goes through ccache in build/ccache, also in the mutant runs.
A mutant's model starts from a copy of the unmutated one, so only the
generated files that the fault changes are compiled again. The unit benches
compile the code that runs every cycle at -O1 (Verilator's OPT_FAST) and
leave the code that runs once at -O0. The top model keeps ``-CFLAGS -O1``
for all of its code, because the migration entries build it with that
argument. Tracing is off. ``--x-assign unique`` and ``--x-initial unique``
stay, because every bench starts from Verilator's random initial state.
dv/zl2_sim.py writes the wall and CPU time of every build and run to
build/sim/timing.tsv, and ``.ci/run`` prints the longest of them, the CPU
total, the ccache hits and the load average at its start and end.

The entries below run only in ``make test-long`` (ZL2_SLOW=1), which runs
everything that ``make test`` runs as well.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - entry
     - why it is not in make test
   * - test_ring[8-256], test_ring[16-256] (dv/unit/ring)
     - the 256-bit ring is shipped at four banks only (the narrow build),
       which test_ring[4-256] covers
   * - test_zl2_agent[16-256-5] (dv/unit/agent)
     - the same, with test_zl2_agent[4-256-1] in make test
   * - test_top_small_long, test_top_sweep, test_top_bank_throughput,
       test_top_latency_full (dv/top/test_top.py)
     - four times the cycles, and the 8- and 16-bank and full builds, which
       compile for up to an hour each
   * - test_mig_latency_b16 (dv/top/test_top_mig.py)
     - a 16-bank build
   * - test_perf_migration (dv/top/test_perf_migration.py)
     - 100,000 cycles twice on the migration build; ``make perf-migration``
       runs it alone

CI time
~~~~~~~

The last complete ``bash .ci/run`` before this version's changes, on the
8-core CI machine, took 2185 s: ``make test`` 1880 s (86 passed, 9 skipped,
8 expected failures) and the mutants about 290 s, with lint and elab beside
the tests.

This version's ``.ci/run`` was started with an empty HOME in a fresh clone,
pinned to two cores (``taskset -c 0,1``, nice 5 for its first 18 minutes
and 0 after that) on an 8-core machine whose load average stayed between 18
and 33 from other jobs. Under that load each compile or simulation got only
a quarter to a third of a core. ``make test`` inside it took 6714 s (83
passed, 12 skipped, 8 expected failures, the three more skipped than before
being the entries moved to ``make test-long``). Lint and elab, at lower
priority, passed after 7541 s. The mutants, one row at a time on two cores
and every object from ccache but the changed ones, had cleared 17 of their
21 test rows 580 s later, when these figures were written. The builds took 5424 s of CPU time and the
runs that dv/zl2_sim.py logs 675 s. The migration and trigger simulations,
which are not in timing.tsv, took about 1,400 s of wall time. On an idle
two-core machine ``make test`` would therefore take about an hour, which
was not measured.

.. list-table:: Builds and runs of make test on two cores (build/sim/timing.tsv)
   :header-rows: 1

   * - model
     - build, CPU s
     - run, CPU s
     - build, wall s
   * - top_small (4 banks of 64 KiB)
     - 3013
     - 120
     - 5552
   * - ring_16_512
     - 697
     - 95
     - 1561
   * - ring_8_512
     - 294
     - 64
     - 615
   * - ring_4_512, ring_4_256
     - 214, 187
     - 46, 45
     - 396, 338
   * - zl2_bank_16x128k_512, zl2_bank_4x64k_256
     - 108, 106
     - 29, 10
     - 91, 189
   * - the other 42 unit models together
     - 806
     - 265
     -

The four-bank top is most of the cost, and most of its build is code that
runs once. Compiled one file at a time on one core, the 8.6 MB class header
takes 250 s at -O0 and 281 s at -O1 to become a precompiled header (the
build makes two, for the per-cycle and the run-once code). One of the twelve
VPI table files (Vtop__Syms__ctor, up to 1.3 MB each, written because the cocotb
runner passes --public-flat-rw) takes 203 s at -O1 and 3 s at -O0, and one
2.9 MB file of initial-value code 48 s and 6 s. ``-CFLAGS -O1`` compiles all
of them at -O1. The migration entries' second build of the same model took
about three minutes, because every object came from ccache. Without
--public-flat-rw the generated code of the same model shrinks from 94 MB to
64 MB and the header to 2.8 MB (Verilator alone, not compiled), but the
maintenance tests read tag RAMs inside the banks, so the top keeps it.

Cover points
------------

.. list-table::
   :header-rows: 1

   * - cover point
     - bins
   * - top.request.op_hit_local
     - request type (read shared, read unique, upgrade, writeback) by hit or
       miss by local or remote bank; a miss is a request during which an AXI
       read of its line was seen
   * - top.grant.state, top.grant.upgrade_answer
     - S, E, M granted; upgrade answered by grant or by data
   * - top.snoop.kind_state, top.snoop.answer
     - invalidate or downgrade by the core's state (I, S, E, M, W, D, or a
       request pending), answered by ack or data
   * - top.writeback.answer, top.writeback.race
     - go with no snoop of the writeback buffer, ack after such a snoop
   * - top.error.kind
     - m_rdat_err, m_rsp_err, AXI read error, AXI write error, irq
   * - top.memory.kind_bridge
     - reads and writes on each bridge
   * - top.reset.case
     - clk reset in traffic, pclk reset in an APB access, request in the
       first cycle after init, first APB access after presetn, APB access
       during clk reset

Retries are not a cover point, because a RETRY never reaches the ports.
Over all the runs so far, three kinds of bin were never hit: an upgrade
that misses in the L2, a downgrade snoop of a core in S or D, and
m_rsp_err, which needs an uncorrectable error that the ports cannot cause.

Not tested yet
--------------

* Swaps started by the heat triggers are run beside pins in three tests,
  but their outcome is checked only through the page maps and the data.
  Remap fills after TLB-fill hints are not checked.
* Maintenance by address and by set and way, ECC errors, poison and parity
  quarantine. None of them can be provoked from the cluster or AXI ports,
  and the registers that would start them are not defined yet.
* The counters are checked only for zero after reset and for not going
  backwards across a pclk reset. Their exact counts are not predicted.
* TLB-fill hints are sent at random and checked only for changing nothing.

Page migration tests
--------------------

Software sees a swap only through the pin and page-query registers, so the
model learns the page maps from them. A pin of page Q to bank D that ends
with DONE is followed by a MAP_QUERY of Q. Its frame must lie in bank D and
be marked pinned, and no other pinned page may hold it. The model then moves
Q into that frame and moves the page it had there into Q's old frame, which
is the swap of the architecture description. An unpin must leave the page in
place and clear the pin flag, and a failed pin must leave the page where it
was and raise IRQ_STATUS bit 6.

Homing swaps and trigger migrations are not announced at the ports. The
bench therefore waits until STATUS shows no migration running, queries every
page the model has seen move (plus, where triggers run, every page of the
test), and rebuilds the maps from the answers (PageMap.sync). Such a set of
answers must give every page its own frame, keep every pinned page in the
frame it was pinned to, show the moved flag exactly on pages outside their
own frame, and show no parity error. A page the model never saw move must
answer its own frame, because homing only ever moves pages that have already
moved. When an answer puts a page into the own frame of a page that was not
asked about, that page is queried too, until the set is closed.

The tests are in dv/top/zl2_mig_tests.py, with pytest entries in
dv/top/test_top_mig.py that build each configuration once and run the tests
in groups. Every entry uses the 4-bank build of 64 KiB banks (b4_64k), except
test_mig_latency_b16, which runs the latency tests on 16 banks of 64 KiB at
RING_DATA_W 512 with ``ZL2_SLOW=1``, where the farthest pair is five hops
apart as in the design review.

.. code-block:: sh

   ZL2_BUILD=build/dv python3 -m pytest -q -n 2 dv/top/test_top_mig.py

.. list-table::
   :header-rows: 1
   :widths: 22 44 10 24

   * - test (entry)
     - what it checks
     - finding
     - status
   * - test_pin_in_place (test_mig_in_place)
     - under random traffic with backpressure, pages are pinned to the bank
       that holds them (DONE, own frame, pinned, once with a second PIN_CMD
       refused with PSLVERR while BUSY); a pin of such a page to another
       bank fails with cause 3, leaves the page in place, sets IRQ_STATUS
       bit 6 and irq until cleared; an unpin clears the pin flag;
       BANK_MIGRATIONS stays 0; then a pin to another bank is cut by a clk
       reset 10 to 250 cycles after its PIN_CMD write, after which
       PIN_STATUS, MAP_RESULT and PIN_PAGE read 0, every page answers its
       own frame unpinned, a pin in place works and every line reads back
       memory's value
     -
     - passed
   * - test_pin_directed (test_mig_pins)
     - a page with lines in M, E, S in three L1s, dirty and clean in the L2
       alone, is pinned to the far bank; every L1 keeps its state and data;
       every core then reads and writes it; a pin back while pinned fails
       with cause 3; unpin, pin back, unpin, a pin to the bank already
       holding the page leaves its frame; BANK_MIGRATIONS rises by at least
       two at both banks
     -
     - fails, marked as an expected failure
   * - test_pin_same_bank_and_busy (test_mig_pins)
     - a pin in place moves nothing; a second PIN_CMD while BUSY completes
       with PSLVERR and the first pin still ends with DONE; pins while
       trigger migrations run in the same banks end legally and lose no
       data; whether cause 1 was reached is reported
     -
     - fails, marked as an expected failure
   * - test_partial_frame (test_mig_pins)
     - pages A and B, each with part of its lines, go to one bank, then A
       home and B to a third bank, with reads and writes from every core
       between the steps and a read of every line at the end
     -
     - fails, marked as an expected failure
   * - test_refill_after_move (test_mig_corners)
     - with the AXI read data held back, a miss (read shared, read unique,
       or two merged reads) is outstanding while its page is pinned away;
       after the data is released the requester gets the right data, the
       line was read from memory once, and another core then hits
     -
     - fails, marked as an expected failure
   * - test_writeback_races_transfer (test_mig_corners)
     - dirty L1 lines of a page are written back from 40 cycles before to
       300 cycles after the PIN_CMD write; every pin ends with DONE and
       every line reads back its last value
     -
     - fails, marked as an expected failure
   * - test_two_swaps_same_destination (test_mig_corners)
     - cores at the destination's stop make pages of two other banks hot,
       so that solo-trigger migrations aim at the bank that the pins also
       target; pin outcomes are legal, the maps close, no data is lost,
       and the destination's BANK_MIGRATIONS covers the pins that moved a
       page into it
     -
     - fails, marked as an expected failure
   * - test_random_pins (test_mig_random, seeds 1 to 3)
     - random traffic with backpressure on every port, and pins and unpins
       to random pages and banks one after another; halfway through, a clk
       reset lands 10 to 250 cycles into a pin (every page must then answer
       its own frame, and data is memory's), and later a pclk reset hits a
       PIN_STATUS read of a running pin, which must still end with DONE;
       seed 3 also runs the triggers; maps synced every four pins,
       read-back of every line, BANK_MIGRATIONS at least two per pin that
       moved a page since the clk reset
     -
     - fails, marked as an expected failure
   * - test_clk_reset_mid_swap (test_mig_resets)
     - clk reset 10 to 250 cycles after a PIN_CMD write, twice, under
       traffic; PIN_STATUS gives PSLVERR and zero during reset, and
       PIN_STATUS, MAP_RESULT and PIN_PAGE read 0 after it; every page seen
       moved answers its own frame, unpinned;
       the next pin completes and every line reads back memory's value
     -
     - fails, marked as an expected failure
   * - test_pclk_reset_during_pin (test_mig_resets)
     - pclk reset during a PIN_STATUS read while a pin runs under traffic;
       the pin still ends with DONE in the page's new bank, and PIN_PAGE
       keeps its value
     -
     - fails, marked as an expected failure
   * - test_swap_latency (test_mig_latency)
     - one fixed schedule of L2 read hits from every core, run twice
       without a swap and once with a pin of one page between the two
       farthest banks; requests to the page taken during the pin are
       answered within 300 cycles, and requests to other pages of the two
       banks gain at most 8 cycles over the larger of the two runs without
       a swap
     -
     - fails, marked as an expected failure
   * - test_r1_farthest_pair (test_mig_latency)
     - a full page, half dirty, pinned between the farthest pair under
       background traffic and 10 percent backpressure, while every core
       keeps two reads of the page in flight; each is answered within
       300 cycles, including the one parked at lock start
     - R1
     - fails, marked as an expected failure
   * - test_r3_sixteen_parked (test_mig_latency)
     - waves of 16 reads of the page, four from each core, issued together
       until the pin ends; the last of each wave is answered within 300
       cycles
     - R3
     - fails, marked as an expected failure
   * - test_r10_pinned_not_homed (test_mig_tables)
     - a page pinned away from home, then fifteen pages of the same home
       and forward set pinned and unpinned, which forces homing swaps; the
       first page keeps its frame and pin after every step; with eight
       pinned mappings in the set the next pin fails with cause 4
     - R10
     - fails, marked as an expected failure
   * - test_r12_inverse_set_full (test_mig_tables)
     - REMAP_ENTRIES + 8 pages from the other banks pinned into one bank and
       unpinned, so an inverse set must fill; a pin refused with cause 4 is
       retried after the homing swap and must then end with DONE, three
       retries at most
     - R12
     - fails, marked as an expected failure

The cover point top.pin.outcome counts every pin command of these tests by
its outcome: a move, a pin in place, an unpin, or a failure by cause.

Forward sets are indexed by the page bits just above the bank bits
(FWD_TAG_W in zl2_defs.vh). The R10 test takes pages that agree in the 16
bits above the bank bits, so they share one set at every table size.

Measured figures go to figures_<test>.json in the entry's folder under the
build (build/sim/mig_b4_64k/<entry>/ by default): swap_latency gives the pin
time, the longest service time of a request to the swapped page, and the
largest and mean gain of requests to other pages with the baseline jitter;
r1_farthest_pair and r3_sixteen_parked give the longest service times;
random_pins_seed<n> gives the pin outcomes and the longest service time of a
request to a page while it was swapped. No figure has been measured yet,
because no swap between two banks has completed yet (see Results of the
migration tests).

Results of the migration tests
------------------------------

The tests ran on the first integration of the swap engine, the counters and
the migration arbiter into the bank and the top, at b4_64k, one cocotb run
per entry group (the same test lists and seeds as the pytest entries). The
build took 31 minutes on the shared machine. They ran again, except the
random, reset and table groups, once the line mover was in the bank too
(43 minutes to build), with the same results.

test_pin_in_place passed. Every other test failed at its first pin to a
bank other than the one holding the page: PIN_STATUS stayed at BUSY (0x1)
and STATUS bit 1 stayed set for 20,000 cycles, the page kept its own frame,
and no later pin could start. A directed run without traffic showed the same
for a page that was never accessed, while pins in place and unpins ended
with DONE about 52 cycles after the PIN_CMD write. These entries are marked
as expected failures and listed in doc/known_issues.rst, and none of the
latency figures could be measured.

Once the tag pipeline served the line mover's operations, the entries ran
again (``python3 -m pytest --runxfail dv/top/test_top_mig.py``, b4_64k).
Pins to another bank now ran their swaps to the end, and test_pin_in_place
still passed, but the other six entries failed. The cause is a swap into an
empty phantom frame, which leaves the vacated frame reading as holding the
page that left (doc/known_issues.rst). In test_pin_directed (seed 21) a load
that still named the vacated frame was served there as a miss and read
memory while another core held the line in E. Other entries saw a WB_ACK to
the owner of dirty data or a fill refused for ever at the new live bank.
These entries stay expected failures. That run was made before the line
mover's receive-window fix and the data array's extra read cycle. On the
final build of this version the six entries failed again and
test_mig_in_place passed (``python3 -m pytest dv/top/test_top_mig.py``), but
their failure messages were not read again.

Migration trigger tests
-----------------------

These tests follow a trigger from the tag pipeline's access events through
the counters, placement and the swap engine to the arbiter, on the 4-bank
build of 64 KiB banks that the page migration tests also use (one build for
both). They are in dv/top/zl2_trigger_tests.py with pytest entries in
dv/top/test_top_trigger.py. Core 0 (cluster 0) reads a private page whose
OS home is bank 2 of cluster 1, and each line is evicted after its load so
that the next load reaches the L2 again.

.. code-block:: sh

   python3 -m pytest -q -rxX dv/top/test_top_trigger.py

That run, with placement requests connected to the swap engine, gave one
pass (test_trigger_path) and one expected failure (test_trigger_move) in 58
minutes on a shared 8-core machine, nearly all of it compiling the build.
Placement requests are now held back from the swap engine (doc/known_issues.rst,
swaps at the top level), so the first two checks below no longer see a
request at the arbiter. They form the entry test_trigger_path, which is now
an expected failure, and the threshold check runs alone in
test_trigger_thresholds. The status column gives the earlier run.

.. list-table::
   :header-rows: 1
   :widths: 22 54 24

   * - test (entry)
     - what it checks
     - status
   * - test_disabled_no_move (test_trigger_path)
     - with CTRL 0xE the solo trigger fires and the arbiter refuses the
       request; BANK_CANCELS of bank 2 rises, STATUS bit 1 stays low,
       BANK_MIGRATIONS stays 0, MAP_QUERY gives the page's own frame and
       the data reads back unchanged
     - passed
   * - test_solo_trigger_asks_permit (test_trigger_path)
     - with CTRL 0xF the same reads make the swap engine ask for a permit,
       which STATUS bit 1 shows within 40 loads
     - passed
   * - test_thresholds_mid_traffic (test_trigger_path)
     - cores 0 and 2 share a page with only the sharer trigger enabled, so
       placement cancels every trigger at four banks; THRESH is rewritten
       during the traffic: T1 = 0 gives no cancellation, T1 = 63 with T2 = 0
       gives cancellations at the page's bank only, T2 = 255 stops them; no
       migration and the data read back
     - passed
   * - test_solo_trigger_moves_page (test_trigger_move)
     - with CTRL 0xF the page must move to bank 0 or 1, as MAP_QUERY and
       BANK_MIGRATIONS of both banks show, with its data unchanged from
       cores of both clusters
     - expected failure: STATUS bit 1 stays high for 20,000 cycles, because
       the swap waits at its first scan

The migration-pays-off measurement, ``make perf-migration``
(dv/top/test_perf_migration.py), runs the migration build (8 banks of 256
KiB) twice with the same seed, once with CTRL 0xE and once with 0xF. Every
core keeps four private pages at random home banks and shares eight pages
with all others, and 80 percent of its accesses go to its private pages.
After 100,000 cycles it reads BANK_LOCAL_HITS and BANK_REMOTE_HITS of every
bank and prints the local share of both runs. The local share with
migration must be at least 75 percent. The entry is an expected failure while swaps
cannot finish at the top, and it has not been run to the end yet, so no
figure is given.

Planned swap tests
------------------

These cases were planned as directed top tests against the model with its
page maps. Four of them are now written (above): the farthest pair as
test_r1_farthest_pair, the full park buffer as test_r3_sixteen_parked, the
pinned page as test_r10_pinned_not_homed and the full inverse set as
test_r12_inverse_set_full. The others are not written yet, because the ports
cannot choose the frame, the set or the ring links that they need.

.. list-table::
   :header-rows: 1

   * - case
     - what the test must show
   * - a swap between the farthest bank pair
     - lock time, and the service time of a request parked at lock start,
       within 300 cycles
   * - a swap into a full destination page set with dirty, shared victims
     - lock time within budget, no line lost
   * - a full park buffer during a swap
     - the last parked request served within 300 cycles
   * - a page pinned away from home, then its home's forward set filled
     - the pinned mapping is never the victim
   * - a phantom frame reused after its counter entry was vacated
     - the page already in the frame keeps every line
   * - an inverse set filled, then another migration
     - one homing swap, then the migration succeeds
   * - a homing swap whose two frames sit in one bank
     - the one-bank swap completes within the lock budget
   * - 16 pending misses to a page being swapped into a bank whose tracker
       is full of other misses
     - the swap completes and every miss is filled once
   * - four swaps whose shortest paths share a ring link
     - only one runs on the link at a time, and every lock stays within 300
       cycles
   * - a tag parity error in a set of a frame under a committed swap
     - the partner's set is quarantined too, and a later read of the line
       gets the error flag, never stale data
