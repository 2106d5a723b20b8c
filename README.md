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
  back-invalidation, busy-line tracker with pending-miss records and a
  store for the records that a swap brings in, eviction buffer, tag parity
  with set quarantine, and a data array of four
  set-interleaved sub-banks on registered macro inputs with SECDED per 64
  bits, in-line correction, scrub on correct and poison. The tag pipeline
  has two issue lanes: demand, and the line mover's engine operations with
  their own stage registers, corrector, quotas and error holding register.
  Lane E takes the oldest queued engine operation that fits beside the
  demand pick, and operations of one line index keep their order. In a
  cycle without demand lane D may take an engine install beside it, so the
  line mover issues the install at the head of its window on a second port
  and takes answers on two channels. Requests
  to one line pass stage C in the order they reached the bank's slots, and
  requests that find no tracker entry are released by ticket, several at
  once, each against a promised entry, so a waiting request sees its line
  or a tracker entry granted to others a bounded number of times.
- MSHR of 16 misses at the OS home bank with merging, a direct queue for the
  bank's own pages, fills to the live bank and fill retry, and forward and
  inverse remap tables with parity. Homing swaps never name a victim whose
  page is pinned, wherever its pin is held, and every line found with an
  uncorrectable error ends poisoned or repaired, with only its holders in
  the directory.
- Page migration units, each unit-tested and wired into the bank and the
  top: page access counters with the solo and sharer triggers and the frame
  choice (zl2_heat), placement with one proximity table per chip (zl2_place,
  zl2_prox), the swap engine's control with table reservations, homing
  swaps, map broadcast, pins and page queries (zl2_mig), the line mover with
  frame locks, park and handoff buffers, a 32-line window, streams that
  start eight cycles after the lock (a line still in flight is retried) and
  split the line indexes between the two banks, and an exchange operation that extracts a line and installs its
  partner in one pass (zl2_mig_xfer), and the migration arbiter
  (zl2_mig_arb). At the top level pins, unpins, page queries and triggered
  migrations run their swaps to the end with the data checked, and data and
  parity errors that a swap meets are tested with errors placed in the RAM
  models. The two swap latency bounds are not met yet (Measured results).
- Maintenance commands (clean, invalidate, flush) by address and by set and
  way, with back-invalidation, write-back answered after the AXI write
  response, and removal of poisoned lines. A command by set and way on a
  line that a swap is moving acts on that line in its new frame.
- Two AXI4 256-bit bridges with 16 IDs each and a read-after-write hold per
  line, which reads of other lines pass, and an APB4 register block with
  error log, interrupt, pin, page-query and maintenance registers
  (sw/zl2_regs.h).

Bank, cluster and ring-stop numbers come in on ports tied off in zl2_top,
so every bank, agent and ring stop is one module, as a block hardened once
and placed at every position would be.

Partly built: formal proofs and layout. Of the four invariants, the
single writer or many readers with inclusion is proved at the tag block's
decisions and array, and the remap symmetry for two remap units under a
model of the swap engine, while the line mover's properties hold over a
whole swap under one schedule and only to depth 48 with free delays. Ten
units pass make pnr on this version's RTL (Measured results). The full list, with
every missed target and known weakness, is in doc/known_issues.rst.

## Measured results

| figure | target | result | measured by |
|---|---|---|---|
| storage of the counter, remap and placement tables, full / migration / make pnr build | 3 % of bank SRAM | 0.93 / 2.87 / 2.98 %, at most 3.00 % over the sweep | `make test` (dv/unit/storage) |
| local share of L2 hits after 100,000 cycles, migration build, with / without migration | 75 % with migration | met: 81.7 % / 30.6 %, seed 41 | `make perf-migration` |
| request to a page being swapped, and other pages of the two banks, 4 banks of 64 KiB | 300 cycles, 8 cycles more | not met: up to 296 cycles in the two-bank tests and 337 in the one-bank swap of two full frames, other pages up to 77 more | `make test` (test_mig_latency) |
| the same on the migration build, banks 0 and 4 | 300 cycles, 8 cycles more | not met: page within 270 cycles, other pages up to 58 more in the two-bank swaps, and the one-bank swap meets both (189 cycles, 8 more) | `make test-long` (test_mig_latency_long) |
| the same on the full build (banks 0 and 8) and at 16 banks of 64 KiB | 300 cycles, 8 cycles more | not met: page up to 343 cycles on both builds, other pages up to 85 more, one-bank swap 202 and 18 at both, and the two-bank entries also fail their load check (doc/known_issues.rst) | `make test-long` (test_mig_latency_long) |
| line and branch coverage of rtl/, over the tests of `make test` | 90 % | met: 99.2 % of lines, 99.2 % of branches, 187 of 189 cover bins and 2 excluded | `make coverage` |
| formal proofs of the four invariants at two banks and two pages | proved | partly met: remap symmetry unbounded, single writer or many readers at the tag block, the line mover, with both engine ports driven, over a whole swap under one schedule (depth 104, swap task) and to depth 48 with free delays (bmc task), own_frame unbounded with `FORMAL_TASKS_mig_xfer=prove` and its other eight properties undecided there after 30 minutes, and the induction step undecided after 30 minutes (`FORMAL_TASKS_mig_xfer=induct_cti`) | `make formal`, `make formal-tagdir_pipe`, `make formal-remap`, `make formal-mig_xfer` |
| bridge read-after-write hold and ID use | proved | met: unbounded (4-induction) | `make formal` (formal-mem) |
| read-data flits per cycle, back-to-back hits in one bank | 1 per cycle | 1.000 (300 in 299 cycles) | `make test` (dv/unit/bank, back_to_back_hits) |
| bank, ejection to read data on the ring at zero load | | 7 cycles | `make test` (dv/unit/bank, zero_load_latency) |
| ring hop and stop bypass at zero load | one register per hop | 1 cycle per hop plus 1 in the injection queue, bypass 1 cycle | `make test` (dv/unit/ring) |
| local read hit at zero load, full build | 12 cycles | 11 cycles | `make test-long` (test_top_latency_full) |
| farthest bank at zero load, full build (5 hops) | 28 cycles | 21 cycles | `make test-long` (test_top_latency_full) |
| read hits served by one bank, 16 banks of 64 KiB | | 0.812 per cycle (325 in 400 cycles), above the 0.8 that the test asks for | `make test-long` (test_top_bank_throughput) |
| the same in the bank bench, with each agent's ring trip of the 16-bank build | | 0.848 per cycle (339 in 400 cycles), above the same 0.8 | `make test` (dv/unit/bank, ring_hit_throughput) |
| whole bank at the ASAP7 slow corner, before placement | 400 MHz (2.5 ns) | met: +87.7 ps (TNS 0), and zl2_tagdir_pipe alone +31.4 ps (TNS 0) | `make synth SYNTH_UNITS=bank SYNTH_JOBS=1`, `make synth-unit UNIT=zl2_tagdir_pipe` |
| read hits served by bank 5 of the full build | | 0.807 per cycle (323 in 400 cycles), above the same 0.8 | `make test-long` (test_top_bank_throughput_full) |
| zl2_csr at the ASAP7 slow corner, before placement | 400 MHz (2.5 ns) | met: +1,296.6 ps (TNS 0), from `s_apb_paddr` through the address decode to the request payload. The pclk/clk crossing meets its 2.5 ns bound with +1,781.7 ps from pclk and +2,219.1 ps from clk | `make synth-unit UNIT=zl2_csr` |
| zl2_mig_arb at the ASAP7 slow corner, before placement, 16 / 8 / 4 banks | 400 MHz (2.5 ns) | met: +825.3 / +1,080.9 / +1,125.0 ps | `make synth-unit UNIT=zl2_mig_arb` (`PARAMS=NUM_BANKS=8`, `4`) |
| zl2_mig_xfer (line mover) at the ASAP7 slow corner, before placement | 400 MHz (2.5 ns) | met: +460.0 ps with hierarchy, +447.4 ps flattened | `make synth-unit UNIT=zl2_mig_xfer HIER=1`, `make synth-unit UNIT=zl2_mig_xfer` |
| zl2_agent at the ASAP7 slow corner, before placement | 400 MHz (2.5 ns) | met: +467.0 ps with hierarchy, +558.1 ps flattened | `make synth-unit UNIT=zl2_agent HIER=1`, `make synth-unit UNIT=zl2_agent` |
| layout of the make pnr build, unit by unit: nets routed, router DRC, worst setup / hold slack at WC and BC | every net, 0, no negative slack | partly met: place, maint, agent_lookup, fill_buffer, csr, bank_ingress, bank_landing, remap, agent_snoop and mem_write_control (next table). tracker has not finished and fails setup after global routing, mig did not finish, agent_table, agent_remap and evict meet before placement but have not been laid out, and the other units have not been laid out | `make pnr`, `make pnr-timing` |
| `.ci/run` wall time, six targets | half an hour (CI limit 120) | met on 8 cores shared with a layout run: 1,534 s, with lint, test, coverage, elab, mutants and formal done 315, 1,095, 1,114, 1,169, 1,275 and 1,534 s after the start (227 passed, 5 strict expected failures, 30 of 30 mutants); on two cores not measured, and the test stage took 3,932 CPU seconds of builds and 2,605 of runs, so about 55 minutes at best | `bash .ci/run` (fresh clone) |

The `make test-long` rows and the local share were measured on this
version's RTL before its last stage C timing changes, which keep every
cycle, and the register block's changes for pclk and clk resets, with the long entries
run a few at a time with pytest rather than as one `make test-long`
command. The 4-bank swap latency row comes from the same RTL.

The layouts below ran under the port budgets of syn/pnr/constraint.sdc
(Synthesis and timing, Layout constraints), one unit at a time with
`make pnr UNIT=<unit>`. Slack is in picoseconds, and every unit has the
same target as the make pnr row above.

| unit | cells | nets routed | router DRC | setup WC / BC | hold WC / BC | result |
|---|---|---|---|---|---|---|
| place | 759 | 722 of 722 | 0 | +5.7 / +85.2 | +48.1 / +34.8 | met, with the least margin at `mv_valid`, due at 150 |
| maint | 2,908 | 3,019 of 3,019 | 0 | +282.8 / +746.5 | +35.0 / +25.2 | met, laid out before the eviction buffer's rows and timed again on its layout under them with the same figures (`syn/pnr/retime.tcl`) |
| agent_lookup | 2,958 | 2,899 of 2,899 | 0 | +2.1 / +179.9 | +60.6 / +36.9 | met, with the worst path from the remap cache's second hit (`hint_hit`) into the slot pages |
| fill_buffer | 6,169 | 6,076 of 6,076 | 0 | +256.9 / +471.6 | +38.6 / +31.2 | met |
| csr | 6,492 | 6,723 of 6,723 | 0 | +844.0 / +926.7 | +9.2 / +11.7 | met, with the pclk/clk crossing at +1,630.3 / +2,101.0 |
| bank_ingress | 16,561 | 16,177 of 16,177 | 0 | +90.3 / +616.5 | +19.5 / +18.0 | met, with the tracker's busy vector and the mover's park room at their own arrivals |
| tracker | | | | | | not finished: in detail routing, with 17,923 violations after the first pass. After global routing setup fails by 91.1 ps at WC from `look_lane` to `look_txn` (TNS -1,003.7 ps) with no hold violation. Before placement it meets by 49.1 ps (41,055 cells, `make pnr-timing UNIT=tracker`) |
| bank_landing | 8,769 | 9,285 of 9,285 | 0 | +65.4 / +189.4 | +13.5 / +5.3 | met, with the data landing chain at its own arrivals |
| remap | 23,935 | 22,832 of 22,832 | 0 | +79.0 / +171.0 | +7.2 / +10.9 | met, with the port readies at their own arrivals. Laid out with +181.6 / +363.6 setup before its inverse answer had to settle by 250 ps, and timed again on its layout under that row (`syn/pnr/retime.tcl`), with the worst path at `inv_rsp_page` |
| mig | | | | | | not met: its run stopped during the first detail-routing pass (1,263 violations at 40 %) and did not finish; after global routing it met setup (+54.5 ps at WC) with no hold violation |
| mem_write_control | 19,860 | 19,997 of 19,997 | 0 | +143.6 / +282.2 | +36.4 / +27.8 | met, at 20 percent core utilization |
| agent_snoop | 14,319 | 13,688 of 13,688 | 0 | +155.2 / +714.5 | +52.4 / +30.9 | met |
| agent_table | | | | | | not met: not laid out, meets its budgets before placement (38,556 cells, +118.0 ps) |
| agent_remap | | | | | | not met: not laid out, meets its budgets before placement (52,309 cells, +99.2 ps) |
| evict | | | | | | not met: not laid out, meets its budgets before placement (36,140 cells, +274.7 ps at `wake_valid`, `make pnr-timing UNIT=evict`) |

`make netlist` passes on the netlists of place, maint, agent_lookup,
fill_buffer, csr, bank_ingress, bank_landing, remap, agent_snoop and
mem_write_control, and on those of evict and tracker from `make pnr-timing`. The figures before
placement are timed on the netlist of the flow's synthesis, and doc/known_issues.rst gives their paths. fill_buffer
ran before the hold margin of syn/pnr/config.mk.

Every missed target and every failing entry of `make test-long` is listed in
doc/known_issues.rst with its reason.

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
| `make pnr-timing` | worst setup paths of the make pnr units before placement, on the netlist of the flow's synthesis (`UNIT=name` for one), outside CI |
| `make netlist` | reset-from-X check of the make pnr netlists in Icarus, after `make pnr`, outside CI |

The test command is `make test`. It runs one pytest worker per core, hands
out the entries one at a time, longest first, and builds each Verilator model
once per configuration (a key file in each build folder under build/sim).
Every compile goes through ccache in build/ccache, and the build and run
times of each model go to build/sim/timing.tsv. The 16-bank and full-build
models are flat and build in about 40 minutes, with one module for all banks,
agents and ring stops (doc/verification.rst, Build time of the large models). The entries that only
`make test-long` runs are listed in doc/verification.rst (Continuous
integration).

`.ci/run` installs what it needs (ccache from Debian; cocotb 2.1,
cocotbext-axi, cocotbext-apb, cocotb-coverage, pytest and pytest-xdist from
PyPI), runs lint and elab beside `make test`, then the coverage report,
the mutants of the enabled units, each mutant compiled through ccache
beside the model that the tests built, and last the formal proofs, alone,
because their tasks have wall-clock limits. Verilator, slang,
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
