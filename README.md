# Zarasai-L2

Zarasai-L2 is a shared, inclusive L2 cache for a 16-core SoC: 32 MiB in 16
banks of 16 ways, with a MESI directory for the cores' private L1s. Eight
ring stops each carry a two-core cluster and two 2 MiB banks, and two more
stops carry the AXI4 memory bridges. Cores only see OS physical addresses.
Inside the cache every page lives in a frame named by a cache address, which
is what will let the design move pages between banks toward the cores that
use them. The RTL is hand-written Verilog-2005.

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
  with backoff and completion acks.
- Bidirectional slotted ring with five lanes (REQ, SNP, RSP on the control
  ring, DAT and MIG on the data ring), shortest-direction routing, one
  register per hop, local bypass, lane priorities and starvation
  reservations, at 256- or 512-bit data width.
- Banks with a four-way set-interleaved tag and directory array, 16-way
  pseudo-LRU, MESI directory with a sharer bit per core, inclusion with
  back-invalidation, busy-line tracker with pending-miss records, eviction
  buffer, tag parity with set quarantine, and a data array with SECDED per
  64 bits, in-line correction, scrub on correct and poison.
- MSHR of 16 misses at the OS home bank with merging, fills to the live bank
  and fill retry, and forward and inverse remap tables with parity (not yet
  filled by migration).
- Two AXI4 256-bit bridges with 16 IDs each and a read-after-write hold per
  line, and an APB4 register block with error log and interrupt
  (sw/zl2_regs.h).

Not built yet: page migration (counters, placement, swap engine, arbiter),
software pin and maintenance commands, formal proofs, coverage and place and
route. The full list, with every missed target and known weakness, is in
doc/known_issues.rst.

## Measured results

| figure | target | result | measured by |
|---|---|---|---|
| storage of the migration tables, full / migration / make pnr build | 3 % of bank SRAM | 0.95 / 2.88 / 2.98 % | `make test` (dv/unit/storage) |
| read-data flits per cycle, back-to-back hits in one bank | 1 per cycle | 0.955 | `make test` (dv/unit/bank, back_to_back_hits) |
| bank, ejection to read data on the ring at zero load | | 7 cycles | `make test` (dv/unit/bank, zero_load_latency) |
| ring hop, and stop bypass, at zero load | one register per hop | 1 cycle each | `make test` (dv/unit/ring) |
| local read hit at zero load, full build | 12 cycles | 10 cycles, before the data array's input registers added one (11 since, measured at 4 banks of 64 KiB) | `ZL2_SLOW=1 make test` (dv/top, test_top_latency_full) |
| farthest bank (5 hops) at zero load, full build | 28 cycles | 18 cycles, before the data array's input registers added one | `ZL2_SLOW=1 make test` (dv/top, test_top_latency_full) |
| read hits served by one bank, 16 banks of 64 KiB | | 0.94 per cycle | `ZL2_SLOW=1 make test` (dv/top, test_top_bank_throughput) |
| `.ci/run` wall time on 8 cores shared with other jobs | 10 minutes | 38 minutes | `bash .ci/run` |

The entries run with ZL2_SLOW=1 (the full build, the 16-bank builds and the
parameter sweeps) all passed, in 78 minutes on a shared 8-core machine, most
of it compiling the 16-bank models, so CI leaves them out.

## Using it

The top is `zl2_top` with the parameters NUM_BANKS (4, 8, 16), BANK_BYTES,
RING_DATA_W (256, 512) and REMAP_ENTRIES. rtl/zl2.f lists every RTL file in
compile order, with rtl/include on the include path.

| command | what it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the full, migration, make-pnr and 256-bit builds |
| `make test` | every unit and top-level test (pytest over dv/, cocotb 2.1 on Verilator) |
| `make elab` | Yosys elaboration of each build, failing on latches, loops, undriven or multiply driven nets |
| `make model` | the rumur protocol models (outside CI) |
| `make mutants` | the mutation runs of the enabled units |
| `make synth-unit UNIT=name` | synthesis and timing of one unit on ASAP7 |

The test command is `make test`. `.ci/run` installs the Python packages it
needs (cocotb 2.1, cocotbext-axi, cocotbext-apb, cocotb-coverage, pytest,
pytest-xdist) and runs lint, test and elab. Verilator, slang, Yosys and rumur
come from the machine image.

## Documents

- doc/interface.rst: ports, cluster protocol, ordering, resets, registers
- doc/architecture.rst: the design, as for a new colleague
- doc/messages.rst: ring messages, credits and unit ports
- doc/protocol_models.rst: the rumur models and the rules they gave the RTL
- doc/verification.rst: the test plan and its state
- doc/design_review.rst: review findings, fixes and their tests
- doc/synthesis.rst: unit synthesis results
- doc/known_issues.rst: what is missing, failing or weak
