# Zarasai-L2

Zarasai-L2 is a shared, inclusive L2 cache for a 16-core SoC: 32 MiB in 16
banks of 16 ways, with a MESI directory for the cores' private L1s. Eight
ring stops each carry a two-core cluster and two 2 MiB banks, and two more
stops carry the AXI4 memory bridges. Cores only see OS physical addresses.
Inside the cache every page lives in a frame named by a cache address, and a
swap of two frames moves a page between banks toward the cores that use it. The RTL is hand-written Verilog-2005.

```
             clockwise ring (control and data, both directions)
   +----+   +---------+   +---------+   +---------+   +---------+
   | M0 |---| C0      |---| C1      |---| C2      |---| C3      |---+
   |AXI0|   | A B0 B1 |   | A B2 B3 |   | A B4 B5 |   | A B6 B7 |   |
   +----+   +---------+   +---------+   +---------+   +---------+   |
     |                                                              |
   +---------+   +---------+   +-----------+   +-----------+   +----+
   | C7      |---| C6      |---| C5        |---| C4        |---| M1 |
   |A B14 B15|   |A B12 B13|   | A B10 B11 |   | A B8 B9   |   |AXI1|
   +---------+   +---------+   +-----------+   +-----------+   +----+

   Cn = stop of cluster n: A = agent with the cluster port of cores 2n and
   2n+1, Bk = bank k. Mn = memory stop with AXI4 bridge n.
   zl2_csr (APB, pclk) reaches every bank over a registered side-band.
```

## Features

Built and tested in this version:

- Cluster port per two-core cluster with request, response, read-data,
  snoop, snoop-response, write-data and TLB-fill-hint channels
  (doc/interface.rst).
- Agent with a 64-entry remap cache per core that adds no cycle on a hit,
  16 outstanding requests per core, read-data buffers, REQ credits, RETRY
  with backoff, completion acks and map updates.
- Bidirectional slotted ring with five lanes (REQ, SNP, RSP on the control
  ring, DAT and MIG on the data ring), shortest-direction routing, one
  register per hop, a two-entry injection queue per lane, local bypass with
  a bounded wait, lane priorities and starvation reservations, at 256- or
  512-bit data width.
- Banks with a four-way set-interleaved tag and directory array, 16-way
  pseudo-LRU, MESI directory with a sharer bit per core, inclusion with
  back-invalidation, busy-line tracker with pending-miss records, eviction
  buffer, tag parity with set quarantine, and a data array of four
  set-interleaved sub-banks on registered macro inputs with SECDED per 64
  bits, in-line correction, scrub on correct and poison. The tag pipeline
  has two issue lanes: demand, and the line mover's engine operations with
  their own stage registers, corrector, quotas and error holding register.
- MSHR of 16 misses at the OS home bank with merging, a direct queue for the
  bank's own pages, fills to the live bank and fill retry, and forward and
  inverse remap tables with parity.
- Page migration units, each unit-tested and wired into the bank and the
  top: page access counters with the solo and sharer triggers and the frame
  choice (zl2_heat), placement with one proximity table per chip (zl2_place,
  zl2_prox), the swap engine's control with table reservations, homing
  swaps, map broadcast, pins and page queries (zl2_mig), the line mover with
  frame locks, park and handoff buffers, a 32-line window, streams that
  start at each bank's own drain and split the line indexes between the two
  banks, and an exchange operation that extracts a line and installs its
  partner in one pass (zl2_mig_xfer), and the migration arbiter
  (zl2_mig_arb). At the top level
  pins, unpins, page queries and triggered migrations run their swaps to
  the end with the data checked, and a frame that a swap leaves empty keeps
  an empty inverse entry. Data and parity errors that a swap meets are
  tested at the top with errors placed in the RAM models, and a poisoned
  line that a swap must evict is reported like a flushed one. The two swap
  latency bounds are not met yet (Measured results).
- Maintenance commands (clean, invalidate, flush) by address and by set and
  way, with back-invalidation, write-back answered after the AXI write
  response, and removal of poisoned lines. A command by set and way on a
  line that a swap is moving acts on that line in its new frame.
- Two AXI4 256-bit bridges with 16 IDs each and a read-after-write hold per
  line, and an APB4 register block with error log, interrupt, pin,
  page-query and maintenance registers (sw/zl2_regs.h).

Partly built: formal proofs and layout. Of the four invariants, the single
writer or many readers with inclusion is proved at the tag block's
decisions and array, and the remap symmetry for two remap units under a
model of the swap engine, while the line mover's harness runs only to
depth 48. Four units pass make pnr. Line and branch coverage and the cover points are
measured by make coverage. The full list, with every missed target and
known weakness, is in doc/known_issues.rst.

## Measured results

| figure | target | result | measured by |
|---|---|---|---|
| storage of the counter, remap and placement tables, full / migration / make pnr build | 3 % of bank SRAM | 0.93 / 2.87 / 2.98 %, and at most 3.00 % (16 banks of 64 KiB) over the sweep, with one proximity table per chip | `make test` (dv/unit/storage) |
| local share of L2 hits after 100,000 cycles, migration build, with / without migration | 75 % with migration | met: 82.0 % with migration (28 swaps), 30.7 % without, seed 41, counted where each hit is served, with no TLB-fill hints (doc/known_issues.rst) | `make perf-migration` (dv/top/test_perf_migration.py) |
| request to a page being swapped, and other pages of the two banks | 300 cycles, 8 cycles more | not met. 4 banks of 64 KiB, with the banks of the pair at 0.42 to 0.46 operations per cycle: the page within 295 cycles and other pages up to 39 more in test_swap_latency, 263 and 39 in test_r1_farthest_pair, 309 and 98 with 20 requests held in test_r3_sixteen_parked, and 403 and 4 in the one-bank homing swap. On the migration build (banks 0 and 4, three hops) the page took up to 389, 483, 328 and 358 cycles in the same four tests and other pages gained up to 170, 188, 125 and 70. On the full build (banks 0 and 8) test_swap_latency gave 793 and 495, test_r1_farthest_pair 1115 and 302 and the one-bank swap 1151 and 193, while test_r3_sixteen_parked there fails its load check (bank 0 at 0.375 operations per cycle) and 16 banks of 64 KiB have no result on this version (doc/known_issues.rst). The data ring left MIG at least 0.774 of the slots on the swap's path at 4 banks, above the two thirds that the lock budget assumes | `make test` (dv/top/test_top_mig.py, test_mig_latency, seed 25, commit fc627a4), `make test-long` (test_mig_latency_long, commit fc627a4) |
| line and branch coverage of rtl/, over the tests of `make test` | 90 % | met: 99.2 % of lines and 98.9 % of branches, every unit above 96 %, with constant functions excluded, in the `bash .ci/run` of commit 12bbcf5, and 180 of 191 cover bins hit, the other 11 listed with their reasons | `make coverage` (doc/verification.rst, Coverage) |
| formal proofs of the four invariants at two banks and two pages | proved | partly met. Single writer or many readers with inclusion: the tag block's stage C decisions of both lanes for every input and its array without a bound, its pipeline to depth 20 only, with the tracker and eviction buffer outside the proof. Remap symmetry: proved without a bound at one way per set, but its cover task has not reached a homing swap, so the target fails. Line mover (no line lost or duplicated, swap bound): no failure to depth 48, short of a whole swap. Also proved without a bound: the bridge never reuses a busy AXI ID, and the MSHR sends one memory read per line until its fill is acknowledged. The bridge's read-after-write hold is proved to depth 15 | `make formal` (515 s, commit 4983097), `make formal-tagdir_pipe`, `make formal-remap`, `make formal-mig_xfer` |
| read-data flits per cycle, back-to-back hits in one bank | 1 per cycle | 0.955 | `make test` (dv/unit/bank, back_to_back_hits) |
| bank, ejection to read data on the ring at zero load | | 7 cycles | `make test` (dv/unit/bank, zero_load_latency) |
| ring hop and stop bypass at zero load | one register per hop | 1 cycle per hop plus 1 in the injection queue; bypass 1 cycle | `make test` (dv/unit/ring) |
| local read hit at zero load, full build | 12 cycles | 11 cycles, commit fc627a4 | `make test-long` (test_top_latency_full's case, run on the full build's latency model) |
| farthest bank at zero load, full build (5 hops) | 28 cycles | 21 cycles, commit fc627a4 | `make test-long` (test_top_latency_full's case, run on the full build's latency model) |
| clock at the ASAP7 slow corner, before placement | 400 MHz (2.5 ns) | not met. The tag pipeline fails by 159.8 ps on commit 7e5009c (from -266.1 ps), and the whole bank has not been synthesized since the second issue lane. Worst paths in doc/synthesis.rst | `make synth`, `make synth-unit UNIT=zl2_tagdir_pipe` |
| zl2_agent at the ASAP7 slow corner, before placement | 400 MHz (2.5 ns) | met: +5.0 ps with hierarchy (118,849 cells), +257.6 ps flattened, commit b169900 | `make synth-unit UNIT=zl2_agent HIER=1`, `make synth-unit UNIT=zl2_agent` |
| layout of the make pnr build, unit by unit: nets routed, router DRC, worst setup / hold slack at WC and BC | every net, 0, no negative slack | partly met: met by csr (5,848 cells, 0 DRC, setup +841.4 / +928.1 ps, hold +2.0 / +9.0 ps), place, maint (1,935 cells, setup +861.7 / +936.5 ps, hold +41.0 / +30.0 ps) and fill_buffer (6,326 cells, setup +649.4 / +840.1 ps, hold +44.2 / +27.9 ps), each with 0 DRC. Not met by bank_landing (setup -365.2 ps, hold -2.7 ps, routed with 0 DRC). Not laid out: agent, ring stop, bridge and tagdir_array (past 60,000 cells), the tracker, whose lock path must be fixed in the RTL first, and the other bank units, not finished or not started (doc/synthesis.rst, Layout results) | `make pnr` (commit fc627a4 for maint and fill_buffer) |
| `.ci/run` wall time, six targets | half an hour (CI limit 120) | met on 8 cores at a light load: 755 s (12.6 minutes) and 3,685 s of CPU time on commit 78e5911, in a fresh clone with an empty HOME, beside other jobs (load average 5 to 11): `make test` 497 s (134 passed, 37 skipped, 5 expected failures), coverage 506 s, mutants 599 s (30 of 30 killed, proved or waived), lint 612 s, formal 265 s, elab 753 s. That run failed only its coverage step, on an excluded cover bin that a new test now hits, and the exclusion was removed. On commit 12bbcf5, beside other builds at a load average of 8 to 40, it took 2,926 s, with every target passing but one `make test` entry, test_maint_setway_during_lock, fixed in commit bf62d79 (doc/verification.rst, CI time). Not measured on two cores | `bash .ci/run` (fresh clone) |

The long top-level entries of `make test-long` (the full build, the 16-bank
builds and the parameter sweeps) passed before this version's ring, bank and
migration changes. On the tree just before the second issue lane of the
bank pipeline the 16-bank throughput entry passed (0.845 hits per cycle),
the sweep entries at 4 banks of 256 KiB and 8 banks of 64 KiB and the 8-bank
256 KiB demand-path entry passed, and the swap and trigger entries at 16
banks of 64 KiB and at 8 banks of 256 KiB are strict expected failures
(Known issues, Failing tests). With the second issue lane only the swap
latency entries of the migration build and the full build's
test_swap_latency have run (above), and test_gap_resets_migration_build
passed. The zero-load latency case of the full build gave 11 and 21 cycles
on the model of those latency entries. The sweeps and the 16-bank entries
have not run on this version.

## Using it

The top is `zl2_top` with the parameters NUM_BANKS (4, 8, 16), BANK_BYTES,
RING_DATA_W (256, 512) and REMAP_ENTRIES. rtl/zl2.f lists every RTL file in
compile order, with rtl/include on the include path.

| command | what it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the full, migration, make-pnr and 256-bit builds |
| `make test` | the unit and top-level tests that CI runs (pytest over dv/, cocotb 2.1 on Verilator) |
| `make test-long` | the same and the long entries: more configurations, seeds and cycles (ZL2_SLOW=1, outside CI) |
| `make elab` | Yosys elaboration of each build, failing on latches, loops, undriven or multiply driven nets |
| `make coverage` | line and branch coverage per unit and the cover points, from the coverage files of the last `make test` |
| `make formal` | the SymbiYosys proofs of dv/formal at reduced sizes |
| `make formal-NAME` | one proof file of dv/formal, among them the three outside `make formal` (tagdir_pipe, remap, mig_xfer), which fail as things stand because a task is undecided or a cover point unreached |
| `make model` | the rumur protocol models (outside CI) |
| `make mutants` | the mutation runs of the enabled units |
| `make synth` | synthesis and timing of every unique module of the full build on ASAP7 |
| `make synth-unit UNIT=name` | synthesis and timing of one unit on ASAP7 |
| `make perf-migration` | local share of L2 hits in the migration build, with and without migration |
| `make pnr` | layout of the make pnr build on ASAP7, unit by unit (`UNIT=name` for one), outside CI |
| `make netlist` | reset-from-X check of the make pnr netlists in Icarus, after `make pnr`, outside CI |

The test command is `make test`. It runs one pytest worker per core, hands
out the entries one at a time, longest first, and builds each Verilator model
once per configuration (a key file in each build folder under build/sim).
Every compile goes through ccache in build/ccache, and the build and run
times of each model go to build/sim/timing.tsv. The entries that only
`make test-long` runs are listed in doc/verification.rst (Continuous
integration).
`.ci/run` installs what it needs (ccache from Debian; cocotb 2.1,
cocotbext-axi, cocotbext-apb, cocotb-coverage, pytest and pytest-xdist from
PyPI), runs lint, elab and the formal proofs beside `make test`, then the
coverage report and the mutants of the enabled units, each mutant compiled
through ccache beside the model that the tests built. Verilator, slang,
Yosys, SymbiYosys, eqy and rumur come from the machine image.

## Documents

- doc/interface.rst: ports, cluster protocol, ordering, resets, registers
- doc/architecture.rst: the design, as for a new colleague
- doc/messages.rst: ring messages, credits and unit ports
- doc/protocol_models.rst: the rumur models and the rules they gave the RTL
- doc/verification.rst: the test plan and its state
- doc/design_review.rst: review findings, fixes and their tests
- doc/synthesis.rst: synthesis and timing results
- doc/known_issues.rst: what is missing, failing or weak
