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
a line with SLVERR. A test can also hold back the data of every AXI read for
as long as it likes (Bench.hold_read_data). The RAMs still take every read
address meanwhile, as a memory with a long latency would. Memory pages used
by a test are filled with random bytes before reset.

The busy-line test lets its cores ask for the line again as soon as writeback
go is taken, before the writeback data has gone out. The cluster rules allow
this, because a request is complete with its rsp transfer, and the model then
counts the writeback as answered.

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
       rsp) and its completion, and a downgrade goes only to the owner (a
       core in E, M or W, or with a request pending)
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
The counter entry of one frame and the triggers it fires are modelled in
dv/model/heat.py, from the rules of the architecture description (Counter
table and placement), so that a test can predict when a trigger fires and
what BANK_CANCELS counts.

Running
-------

The tests are pytest entries. Each configuration is built once through
dv/zl2_sim.py into a folder of its own under build/sim, and each entry runs
a group of cocotb tests in one simulation of it. ``make test`` runs the
entries that CI runs, and ``make test-long`` runs them and the long entries
(ZL2_SLOW=1). One entry or a few are run with pytest directly.

.. code-block:: sh

   make test
   make test-long
   ZL2_BUILD=$PWD/build/dv ZL2_SLOW=1 ZL2_BUILD_JOBS=3 \
       python3 -m pytest -q dv/top/test_top.py -k "test_top_sweep and b8_64k_w512"

ZL2_BUILD names the build root and must be an absolute path, because the
cocotb runner refuses a relative results file. ZL2_BUILD_JOBS sets the
compile jobs of one build, ZL2_COVERAGE=1 builds with line coverage, and
ZL2_SCALE stretches the iteration and cycle counts of a test. The model's
own checks (dv/model/test_model.py) feed it hand-written event sequences,
legal ones that must pass and broken ones that it must reject. Each run
writes its cover points as YAML next to its build (coverage_<test>.yml) and
its measured figures as figures_<test>.json.

The top-level entries of dv/top/test_top.py are listed below. The 16-bank
and full models are built without coverage (Build time of the large
models), and the latency entries of dv/top/test_top_mig.py share them.

.. list-table:: Top-level entries of dv/top/test_top.py
   :header-rows: 1
   :widths: 24 18 46 12

   * - entry
     - configuration
     - tests (cocotb seed)
     - target
   * - test_top_small
     - b4_64k
     - every directed, reset and demand-path test and random seed 1 (11)
     - make test
   * - test_top_small_more_seeds
     - b4_64k
     - random seed 2 (11)
     - test-long
   * - test_top_small_long
     - b4_64k
     - the tests of test_top_small four times longer, seeds 3 to 5 (12)
     - test-long
   * - test_top_sweep[<configuration>]
     - b4_256k_remap128, b8_256k_w256, b8_64k_w512, b16_64k_w256
     - the demand-path tests and random seeds 6 and 7 at twice the length
       (51)
     - make test for b4_256k_remap128, test-long for the others
   * - test_top_sweep_migration[<configuration>]
     - the four above and b16_64k_w512
     - test_random_pins seed 6 (pins beside the triggers) and
       test_random_migration seed 7 (triggered swaps while THRESH, CTRL
       and RATE_CAP are rewritten) from dv/top/zl2_mig_tests.py (52)
     - make test for b4_256k_remap128, test-long for the others
   * - test_top_disjoint_swaps
     - b8_256k_w256
     - test_disjoint_swaps from dv/top/zl2_swap_race_tests.py (53)
     - test-long
   * - test_top_bank_throughput
     - b16_64k_w512
     - test_bank_throughput and test_latency (61)
     - test-long
   * - test_top_latency_full
     - full
     - test_latency (71)
     - test-long

The sweep covers every bank count (4, 8 and 16), banks of 64 and 256 KiB,
both ring widths and remap tables of 128 and 512 entries, against the same
reference model as the default entry. The full build's table of 1,024
entries runs only in test_top_latency_full.

Simulation is slow. At 4 banks the design runs about 450 cycles a second on
an idle machine, so the default entry keeps every test short (400
operations per random seed) and the long entries stretch theirs with
ZL2_SCALE.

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
   * - b4_64k_w256
     - 4
     - 65536
     - 256
     - default (128)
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
   :widths: 20 40 20 8

   * - test
     - what it checks
     - cover points
     - finding
   * - test_read_miss_then_hit
     - a first read makes one AXI read and is granted E; after a silent drop
       the same core and then another core read the line without memory
     - request hit and miss, grant E
     -
   * - test_read_shared_two_cores
     - the first reader gets E, the second S while the first is downgraded
     - grant S and E, snoop downgrade of E
     -
   * - test_read_unique_invalidates_sharers
     - a read unique invalidates every sharer before M is granted, and a
       later reader gets the writer's data
     - snoop invalidate of S, snoop data from M
     -
   * - test_upgrade
     - an upgrade from S is answered by an upgrade grant on rsp and the
       other sharer is invalidated
     - upgrade answered by grant
     -
   * - test_upgrade_after_losing_copy
     - two sharers upgrade at once (zero to three cycles apart); the loser
       is invalidated and gets M with the winner's data on rdat
     - upgrade answered by data, snoop of a pending request
     -
   * - test_writeback_races_snoop
     - a writeback of an M line meets a read or store by another core at
       offsets of zero to seven cycles; go and ack are each checked against
       ownership, and no data is lost
     - writeback go and ack, snoop of a line in the writeback buffer
     -
   * - test_eviction_back_invalidate
     - sixteen dirty lines held in M by four cores fill one set, then 32
       more lines pass through it; every holder is back-invalidated, and
       memory ends with every dirty value
     - snoop invalidate of M, AXI writes on both bridges
     - R13
   * - test_axi_read_error
     - a fill answered with SLVERR reaches the requester with m_rdat_err,
       IRQ_STATUS bit 3, ERR_INFO and ERR_ADDR are set, irq follows
       IRQ_ENABLE, and the next read fetches the line again
     - error m_rdat_err, AXI read error, irq
     - R9
   * - test_axi_write_error
     - a dirty eviction answered with SLVERR sets IRQ_STATUS bit 4, ERR_INFO
       (bank 16, cause 4), ERR_ADDR and irq; clearing works
     - AXI write error, irq
     -
   * - test_registers
     - ID, VERSION and CONFIG values, read-write reset values and field
       masks, STATUS and BANK_STATUS init done, zero counters after reset,
       PSLVERR on unmapped reads and writes
     -
     -
   * - test_random_traffic
     - loads, stores and evictions from every core over three lines in each
       of six pages per bank, with collisions in every set; every line is
       read back at the end
     - all request, snoop and writeback points
     - R13
   * - test_clk_reset_mid_traffic
     - clk reset alone in traffic; ID reads and CONFIG gives PSLVERR and
       zero during it; a request held from reset is served once the ports
       are ready, within the init bound; INIT_DONE, registers back to reset
       values, traffic and read-back afterwards
     - reset cases
     -
   * - test_pclk_reset_mid_access
     - pclk reset during an APB read while traffic runs; the first access
       after presetn rises works, clk-domain registers keep their values,
       counters do not go back, traffic is unaffected
     - reset cases
     -
   * - test_latency
     - zero-load read hit from four cores to a bank at their stop and to the
       farthest bank, at most 12 and 28 cycles from request taken to first
       rdat beat
     -
     -
   * - test_bank_throughput
     - every core streams reads that hit in one bank, to random sets, 16
       outstanding per core; the bank must serve at least 0.8 per cycle
     -
     - R5
   * - test_two_home_banks
     - every core keeps 16 requests in flight to lines of two home banks,
       far more misses than the two banks' MSHRs, under the watchdogs
     - request miss, memory reads
     - R6
   * - test_second_miss_races_fill
     - a second core reads or stores a line zero to 23 cycles after a first
       core's miss, while six other misses load the same bank
     - request miss
     - R7
   * - test_evict_and_reread
     - 24 lines per bank in one set, stored, evicted and read again from
       every core; every fill must come after the write response of the
       same line, and memory must hold the latest value
     - AXI write and read on both bridges
     - R13
   * - test_exchange_open_misses
     - with memory read data held, one line index misses in page A (two
       merged reads) and in page B, which live away from home in banks 0
       and 2, and a pin of B to bank 0 swaps their frames; the pin ends DONE,
       each line is read from memory once, or again only after an AXI write
       or an invalidating snoop of it shows that the L2 evicted it, and
       later reads hit
     - request miss, pin moved
     -
   * - test_swap_records_meet_full_tracker
     - with memory read data held, 32 reads of 16 lines of a page of bank 3
       that lives in bank 1, then 16 misses of other bank-3 pages, then a pin
       of the page home; memory answers 200 to 600 cycles after the pin, and
       the pin and every read must finish within 4,000 cycles, with each line
       read from memory as in test_exchange_open_misses
     - request miss, pin moved
     -
   * - test_busy_line_starvation
     - every core loops read unique, store and writeback on one line, asking
       again once writeback go is taken; no request may see the line granted
       to other cores more than once per other core while it waits
     - writeback go and ack
     -
   * - test_upgrade_miss
     - two cores share a line, and a third refills its set with 24 lines
       until the line is evicted; as soon as one sharer has been
       back-invalidated, the other stores, so that its upgrade reaches the
       bank during the eviction. The upgrade must be served as a read
       unique that misses (one AXI read, M on rdat with the latest data),
       from a core at the bank's stop and from one at the other stop
     - upgrade that misses, local and remote
     -
   * - test_upgrade_error
     - two cores share a line, one tag bit of its way is flipped, and one of
       them stores; the upgrade must be answered on rsp with m_rsp_err, the
       core keeps no copy, and BANK_STATUS shows the quarantined set. Run at
       the bank of each cluster
     - m_rsp_err
     -
   * - test_owner_reads_again
     - the only holder of an E line drops it silently and reads it again;
       it must get E again, and a later reader downgrades it to S
     - snoop downgrade of E
     -

The last three tests are in dv/top/zl2_cover_tests.py, and the entry
test_cover_upgrades (dv/top/test_top_cover.py) runs them on the
test_top_small model at seed 91.

The three tests before them are in dv/top/zl2_hazard_tests.py, with entries
in dv/top/test_top_hazards.py. test_hazard_exchange_open_misses runs
test_exchange_open_misses on the narrow build (b4_64k_w256) at seeds 1 to 8,
one simulation per seed. Odd seeds miss on line 0x35 and even ones on line
0x36, so that each bank of the pair extracts the line in some seed
(architecture description, Line mover), and memory answers after the pin in seeds 1, 4, 5 and 8 and
during the swap in the others. test_hazard_full_tracker runs
test_swap_records_meet_full_tracker on b4_64k at seeds 1, 2, 3, 4, 10 and 13.
test_hazard_starvation runs test_busy_line_starvation on b4_64k for 2,500
cycles with a line of bank 2, and test_hazard_starvation_sixteen_cores runs it
in make test-long on b16_64k_w512 with a line of bank 8. Neither the
architecture nor the interface specification bounds how often a busy line
may be granted to others while a request waits, so the test allows one grant
per other core (GRANTS_PER_OTHER_CORE), 3 at four cores and 15 at sixteen.

Register block and bridge benches
---------------------------------

Two unit benches check the register side of maintenance and the bridge's
answered write at their own ports, and both run in ``make test``.

The register block bench (dv/unit/csr) drives APB by hand on pclk and stands
in for the banks on clk. Its expected values come from the register model
(dv/model/registers.py), which holds MAINT_ADDR_LO, MAINT_ADDR_HI, MAINT_CMD
and MAINT_STATUS and a model of one maintenance command (MaintModel): the
bank it goes to, when MAINT_CMD is refused, and what MAINT_STATUS and
IRQ_STATUS bit 7 show after the bank's answer. The banks that do not answer
drive noise on their flag and cause fields.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it checks
   * - test_maintenance_commands
     - reset values and field masks of the address registers; MAINT_CMD with
       operation 0, or while BUSY, completes with PSLVERR and sends nothing;
       an accepted command reaches exactly one bank (the OS home bank of the
       address, or the named bank with the ignored bank and set bits set)
       with its operation and its line or set and way; nine shapes of answer
       give DONE or ERROR with the flags and the cause; every finish sets
       bit 7, which RW1C clears and IRQ_ENABLE masks from irq; an answer
       while no command runs changes nothing; an error event and a finish
       in one cycle both land
   * - test_maintenance_pclk_reset
     - presetn falls while a command runs and the bank answers during the
       reset; the first reads after presetn rises show the outcome and bit
       7, and irq stays high; a MAINT_CMD write cut by the reset starts its
       command whole or not at all
   * - test_maintenance_clk_reset
     - a clk reset while a command runs; afterwards the MAINT registers and
       bit 7 read 0, answers for the abandoned command during and after the
       reset are ignored, and the next command goes to bank 0 (the address
       is 0 again) and ends normally
   * - test_random_mix
     - the MAINT registers, random MAINT_CMD writes and bank answers among
       the other register and bank accesses and error events

In the bridge bench (dv/unit/mem) the AXI RAM's write side holds every B
response for some cycles and, of those that are due, returns a random one
first, so B responses overtake each other across IDs. Writes to three of the
24 lines of a test end with SLVERR. A MEM_WR sets aux[0] with a probability
of one in four, and its other aux bits carry noise. The bench's model makes a
maintenance write's WR_ACK due at the write's B response and a plain one's
once its last beat is in. Every WR_ACK must answer the bank's outstanding
write, must not leave before it is due, and must carry aux[2] equal to the B
result for a maintenance write and 0 for a plain one. The read-after-write
hold is checked too, so no read of a line goes to AXI before the B response
of an earlier write of it. The bridge's checker requires every AXI error on
R or B to appear as one error event in the next cycle, with a read error
ahead of a write error and the failed burst's line as the address.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it checks
   * - test_maintenance_writes
     - twelve rounds in which half of the banks send maintenance writes and
       the others plain ones, some to the failing lines, with every B
       response held 40 to 160 cycles; plain WR_ACKs leave within 8 cycles
       of the last beat while their own B is still held, at least one B
       response overtakes another, and the write error is logged
   * - test_random_traffic, test_saturation, test_read_after_write_hold
     - the bridge's traffic, saturation and ordering checks, with
       maintenance writes mixed in and B responses held up to 4 cycles for
       plain writes and up to 24 for maintenance writes
   * - test_error_count
     - Every line fails. The memory holds every B response to the next
       multiple of 48 cycles and then returns them one per cycle while reads
       keep R busy. The error events of each cause must equal the AXI errors
       seen on R and B, and the first event must be the first AXI error. At
       least 8 B errors must come back to back, and at least 3 cycles must
       have both a read and a write error.

Both benches run with ``python3 -m pytest -q -n 2 dv/unit/csr dv/unit/mem``.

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
     - M011, M013
     - M012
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

Six rows are killed only by checks written for them: M004 (one-cycle reset
during traffic), M010 (ECC repair under response backpressure), M014
(refused fill), M015 (writeback on an open miss, with the lane of every flit
checked), M019 (stray snoop answers) and M028 (register block ready in its
first cycle out of reset).

Five rows change nothing that a test can see, so they are proved equivalent
or waived. ``scripts/run_mutants.py --eqy`` writes an eqy
configuration for each proved row into build/mutants/<id>/ and runs it. The
row's module is read with the row's file and any files it names, every other
module of the unit is a black box, the design is flattened at the row's
parameters (4 banks, 64 KiB, 256-bit ring, 128 remap entries), and the
mutated signal is left unmatched so that only its consumers are compared.
Each partition is first tried by SAT k-induction of up to four steps, with
two minutes per solver call. A partition still open after that goes to
SymbiYosys with bitwuzla at the same depth, which settles wide address
comparators that minisat does not finish in that time. The proofs take
from minutes to hours, so they run outside CI, and CI reports these rows as
eqy rows without running them. ``--eqy-jobs`` sets how many partitions a proof
runs side by side. A proof that was stopped can be carried on with
``--resume``, which keeps the partitions already settled as long as the
committed RTL, the row and its configuration are the ones the proof was set
up from, and otherwise starts again.

A matched net is a cut point, so a partition sees it as a free input. A
mutated value that is ignored whenever its qualifier is false can therefore
only be proved if the qualifier is left unmatched as well, so that both sit
in one partition. eqy matches a net by any of its names, including the port
names of flattened modules, so every name of such a net is listed in the row,
and a black box must never read one (its inputs are always cut points).

M018 is proved equivalent, and its gold and gate netlists of zl2_agent agree
in all 128 partitions.

M027 sets the bridge's default write ID, taken when every ID is busy, to 15
instead of 0. The ID is read only on an AW issue (the ID register, the busy
table and the write address table), and an AW issues only when a free ID was
found. The issue strobe (aw_issue) also drives the drain-order FIFO and the
AW arbiter, and with those as black boxes it would be a cut point, so the
solver could raise it with every ID busy. The row therefore flattens
zl2_fifo and zl2_rr_arb too and leaves the strobe unmatched under its port
names (u_drain_order.s_valid, u_aw_arb.accept). The ID register (aw_id_reg)
then needs no common initial value, because its next value depends only on
the free-ID search and on its own output, which is matched at the port
(m_axi_awid). ``scripts/run_mutants.py --eqy M027`` proves all 186
partitions. 185 of them close by SAT induction of length one, the ID
register among them, and the write-after-read hold (war_hold), which
compares the AW address with 16 read addresses, closes by bitwuzla.

M011 sets the upper bits of the source field that the tag scheduler gives a
ring request to ones instead of zeros. The field is six bits wide and a
request fills only its slot index into the low bits. The pipe reads the
field at stage C as the slot index of the ingress response
(res_slot_index) and, for fills, as the fill index (the fill result, the
tracker's link and the landing read). The bank always has more slots than
banks, so the fill index is never wider than the slot index and nothing
reads the upper bits. At 4 banks the slot index has four bits (9 slots) and
the fault sets bits 4 and 5. At 16 banks it has six bits, the replication is
empty and the fault changes nothing.

The proof is at zl2_tagdir at the 4-bank parameters, with the bank's slot
index width of four, the scheduler and the pipe flattened, and every other
module as a black box. The source field (a_src, b_src and its register,
c_src_reg) and the operation kind that goes with it (a_kind, b_kind and its
register, c_kind_reg) are unmatched. The pipe's fill and slot qualifiers
are named after ports (fill_res_valid, res_slot_valid), so they stay
matched. That does no harm here, because no logic reads the upper bits of
the source field, and the inputs of the tracker, the fill buffer and the
landing buffer, which are black boxes, are compared in every cycle.

The second issue lane sits inside the engine, which is a black box here,
and no input of the engine carries the source field, so the lane file is not
needed. ``scripts/run_mutants.py --eqy --eqy-jobs 1 M011`` proves every
partition by SAT induction, so M011 counts as proved equivalent on the RTL
of this version. Two partitions need length two, the block's slot index
output and the kind as the decide stage reads it, both through the unmatched
registers. The proof holds only for the RTL it ran on, so it must be run
again after any change to the scheduler or the pipe.

We also checked the 16-bank case by hand with Yosys (equiv_make,
equiv_simple and equiv_induct on zl2_tagdir_sched alone, slot index of six
bits), which proves the mutated scheduler equivalent at its ports. The same
check at 4 banks fails on bits 4 and 5 of b_src and its register, as
expected.

M013 sets the tracker's lookup index, taken when no entry matches the line,
to 15 instead of 0. The core, transaction and kind read out beside the index
then come from entry 15 as well. Every reader in the tag pipeline qualifies
them with the lookup's match bit:

* zl2_tagdir_decide gates them with the match everywhere but in an install,
  which passes the index on as its tracker index. Without a match the
  install is refused (RES_NACK). The tracker write is then not enabled, the
  fill buffer stores the index only for RES_INSTALLED, and the readout stage
  carries it to its ECC repair register only for a read checked for ECC,
  which an install never asks for. A maintenance command reads the index
  only to wait on the matching entry.
* zl2_tagdir_engine runs its operations in lane E beside demand and
  decides them at its own stage C (zl2_tagdir_engine_decide). It reads them
  only for an extraction or an exchange that finds an open miss record,
  which needs the match. The lookup serves lane E only while lane D leaves
  stage C empty, so the engine takes the match bit only then. In every
  other operation its tracker index is a reserved or free entry's. No value
  that the pipe reads changes.

No operation uses an unmatched index, so no test can kill M013, and the row
is cleared by a proof. The proof is at zl2_tagdir with the tracker, the pipe,
the decide stage and its maintenance decision, the engine with its decision
and its lane (zl2_tagdir_lane), the readout stage, the fill buffer and the
eviction buffer flattened, and the scheduler, victim choice, egress, tag
array and landing as black boxes. The eviction buffer has to be flattened
because the decided tracker index also goes to it, as the entry to wake
after a maintenance clean. A refused install drives that pin with the
unmatched index, which the buffer ignores because nothing is allocated, but
the inputs of a black box are always compared. The lane is flattened for the
same reason, because lane E's eviction strobe is one of its inputs.
Left unmatched are the nets that carry the index (lookup index and fields,
both decided tracker indices, tracker write index, fill result tracker, the
eviction buffer's wake index, the readout's tracker field at C, D, E and F)
and the qualifiers that make it harmless (lookup match and miss record, the
engine's open-record bit, record match, tracker write valid and replay, fill
result code, eviction allocation and the victim bits behind it, the ECC
check bit at C, D, E and F and its capture strobe).
The readout's fields reach the repair queue three stages after the
decision, so those partitions need induction of length four, the longest
the script tries.

Lane E adds one hazard. Its eviction strobe (``le_ev_valid``) joins lane D's
in one allocation, whose wake index is always lane D's decided tracker
index. If lane E allocated in the cycle in which lane D refused an install,
the buffer would store the unmatched index in an entry that wakes nothing.
That never happens, because lane E retries every operation that needs the
tracker or the eviction buffer while lane D holds stage C (``port_busy``).
For the proof to see this, the nets from lane D's valid bit to the strobe
are unmatched too: the engine's ``own_ports``, ``port_busy``, ``c_retry``
and ``c_go`` (also under their names as ports of u_answer), and ``commit``
under both of its names (``u_engine.commit``, ``u_lane.commit``), because
Yosys builds the go from the commit net.

Three more groups of nets are unmatched because a matched one lets a
partition show a difference the pipe cannot make. With the engine's
open-record bit (``record_open``) matched, a partition could raise it with
no entry matching and pass the mutated fields on. Matched, the readout's
F-stage tracker field and check bit would be free inputs, although the field
takes the decided index in every cycle. With the
decide stage's valid input and the engine's go matched, SAT could have both
decide in one cycle, which the pipe never does.

``scripts/run_mutants.py --eqy --eqy-jobs 3 --timeout 5400 M013`` proves all
2,352 partitions, so M013 counts as proved equivalent on the RTL of this
version. The proof holds only for the RTL it ran on, so it must be run again
after any change to the tracker or to the tag pipeline, and CI will not
notice such a change.

Two rows are waived, because the fault lives in a state or value that an
eqy proof at module level would have to follow through several pipeline
stages or across a reset.

* M012 drops the reset of a slot's wait counter in the bank ingress. The
  counter is read only in the two wait states, and every entry into them
  writes it in the same cycle, so its value after reset is never read.
* M023 drops the reset of a bypass port's aged pointer in the ring stop.
  Because the bypass picks are made side by side from the ranks of the
  requests (zl2_ring_bypass_pick), every value of the pointer gives a legal
  round-robin order (a value at or above the number of candidates orders
  them as 0 does), so the mutant changes only which of several aged flits
  goes first after a reset, an order the ring does not promise.

The mutant rows of every unit run in CI (dv/mutants_enabled.txt).

Coverage
--------

Every model that ``make test`` builds is compiled with Verilator's
``--coverage-line``, so the test run itself collects the coverage and no
test runs twice. Verilator counts two kinds of point. A line point is a
block of statements, such as the body of an always block or a case item,
and a branch point is one arm of an if, else or ?: operator. dv/zl2_sim.py
gives each simulation its own coverage file in build/sim/coverage and names
it in manifest.txt there before the simulation starts. A top-level run also
writes its cover point file beside it. A new pytest session clears the
folder, so ``make coverage`` always reports the last session. ``make
mutants`` builds with the same setting (ZL2_COVERAGE=1), so a mutant's model
compiles over the coverage model that the tests left, and
scripts/run_mutants.py needs ZL2_COVERAGE=1 for that when it is called by
hand.

``make coverage`` (scripts/coverage_report.py) fails when a file named in
the manifest is missing, cannot be read, holds a line it cannot parse or
holds no point. It keeps the points of the files in rtl/, and merges each
source point over every model, instance and parameter set, so a point is
covered when any bench reaches it. The functions of rtl/include count only
where an RTL module calls them, never in a checker. After the exclusions
it writes build/coverage/rtl.dat, lets ``verilator_coverage --report``
count the line and branch points per rtl/ folder and in total, and writes
annotated sources to build/coverage/annotate. It fails when the total of
either kind is below 90 percent (COVERAGE_TARGET). The cover point files
are merged with cocotb-coverage, and every bin must be hit or excluded.

Every exclusion is one line of dv/coverage_exclusions.txt with its reason.
A point is excluded by the text of its line, or by the name of the function
that holds it, and a bin by its name. A point may be excluded only when no
legal stimulus at the block's ports reaches it. The report fails when an
excluded point or bin was hit, when an exclusion matches nothing, and when
the text of a line exclusion no longer occurs exactly once in its file.

The RTL exclusions are the constant functions of the RAM wrappers' macro
tiling, the ring channel's stop mask and the proximity table, 68 points
that Verilator evaluates at elaboration and never at run time. The excluded
bins are listed under Cover points below.

``make coverage`` prints a table of line and branch points hit per unit
(agent, bank, common, csr, heat, include, mem, mig, ring, top) and in total,
and fails below the target of 90 percent in total. The README gives the
totals of the last run.

The points left unhit are mostly arms of the swap engine's state machines
(zl2_mig_source, zl2_mig_dest) and of the tag pipeline's decisions
(zl2_tagdir_decide, zl2_tagdir_maint_decide) for rare combinations such as
an abort or a maintenance command meeting a busy line. None is excluded, and
build/coverage/annotate shows each of them.

Coverage makes a build take about a quarter more CPU time and a run a
quarter to a half more, which is why the tests collect it in their own run
rather than in a second one.

Formal proofs
-------------

SymbiYosys proves, at reduced sizes, the properties that simulation misses
most easily. Each harness in dv/formal instantiates the shipped modules by
their ports and replaces their neighbours (ring, cores, tag pipeline, swap
engine, memory) with free inputs constrained to what those neighbours may
do. Yosys proves immediate assertions and clocked assertions of one
expression, so every property is written that way in the harness and again
as a concurrent assertion in the module's bound checker in dv/sva, which
runs in the module's unit bench under ``make test`` (Simulation twins).

Every harness holds rst_n low in the first cycle only. Registers without a
reset start at zero (``setundef -zero -init``), except in the tag block's
harnesses, whose registers and RAM start from any value. The watched line,
page or frame of a property is a free constant, so a proof holds for all of
them. A bounded proof covers every trace of its depth from reset.

``make formal`` runs the bridge, MSHR, tag block and remap harnesses, one
sby file per harness and two files at a time, in about ten minutes. It fails
on a failed, undecided or timed-out proof and on an unreached cover point,
and each task has a time limit in its sby file. The line mover (about 75
minutes) and the tag pipeline (about 6) would take ``make formal`` past the
time CI gives it, so their targets (``make formal-mig_xfer``,
``make formal-tagdir_pipe``) stay outside it.

.. list-table:: Proofs and their targets
   :header-rows: 1
   :widths: 20 22 30 14 14

   * - target, task
     - module under proof
     - properties
     - engine
     - result
   * - formal-mem, ids
     - zl2_mem
     - ar_id_unique, aw_id_unique
     - abc pdr
     - proved, unbounded
   * - formal-mem, order
     - zl2_mem
     - read_not_over_write, write_not_over_read, read_after_write_hold, and
       the two ID properties again
     - smtbmc yices, 4-induction
     - proved, unbounded
   * - formal-mshr, prove
     - zl2_mshr
     - one_read_per_line, fill_of_watched_line
     - abc pdr
     - proved, unbounded
   * - formal-tagdir, decide
     - zl2_tagdir_decide, zl2_tagdir_maint_decide, zl2_tagdir_engine_decide,
       zl2_tagdir_victim
     - the nine decision properties (Tag block)
     - abc pdr
     - proved for every input (no state)
   * - formal-tagdir, array
     - zl2_tagdir_array
     - read_word_legal, lane_e_read_word_legal, not_ready_after_reset,
       ready_stays
     - abc pdr
     - proved, unbounded
   * - formal-tagdir_pipe, bmc
     - zl2_tagdir_pipe
     - lane_d_word_legal, lane_e_word_legal and the array port rules
     - smtbmc yices
     - bounded to 20
   * - formal-remap, prove
     - two zl2_remap
     - forward_has_inverse, inverse_has_forward, forward_as_map,
       inverse_as_map, check_answered, commit_accepted
     - smtbmc bitwuzla, 1-induction
     - proved, unbounded
   * - formal-mig_xfer, bmc
     - two zl2_mig_xfer
     - one_place, install_in_flight, install_once, one_line_per_set,
       data_with_line, own_frame, done_nothing_in_flight, done_pages_moved
     - abc bmc3
     - bounded to 48
   * - formal-mig_xfer, swap
     - two zl2_mig_xfer, least delays
     - the eight above and swap_in_bound (100 cycles)
     - smtbmc yices
     - bounded to 104, every swap to its end
   * - formal-mig_xfer, induct
     - two zl2_mig_xfer
     - the eight above and the harness invariants (Line mover)
     - smtbmc yices, 3-induction
     - not proved, the induction step undecided

Requirement invariants
~~~~~~~~~~~~~~~~~~~~~~

The requirements name four invariants, to be proved at two banks and two
pages. Each is stated below with the module under proof and what the proof
leaves to its assumptions. The sizes of every harness are listed in Reduced
sizes, and its assumptions in Assumptions.

**Each OS line lives in at most one bank.** Two proofs share it. The remap
proof (two zl2_remap, unbounded) shows that the forward tables answer
exactly the swap model's map, which gives every page one frame
(forward_as_map), and that the inverse tables answer the same map
(inverse_as_map). The line mover proof (two zl2_mig_xfer) shows that during
a swap no line of the two pages is in two of frame 0, frame 1 and flight
(one_place). It is checked over whole swaps under the swap task's least
delays, and with free delays only to depth 48, into the first exchanges of
a swap. The lines of pages outside the swap are not modelled.

**A mapping P to Q sits at P's home exactly when Q to P sits at Q's home.**
The remap proof shows forward_has_inverse and inverse_has_forward, without a
bound, for two zl2_remap (banks 0 and 1) with one way in each of two table
sets, 8 pages and 16 frames. A check reads the watched page's forward entry and the watched frame's
inverse entry while no swap runs, and the two properties compare the
answers. The proof is a 1-induction over 17 invariants that state what
every register of both units holds against the swap model's map (Remap
tables).

**A single writer or many readers, with inclusion.** The tag block keeps
the directory in its set words, and its proof (Tag block) shows that every
set word it holds is legal (an owner goes with exactly one sharer) and that
a core leaves an entry only through a snoop, a back-invalidation or its own
give-up. The block is taken at two banks (two cores) with 64 sets. The
decisions of both lanes and the array are proved without a bound, and
zl2_tagdir_pipe, which joins them, to depth 20.

**Every swap finishes within its bound, with no line lost or duplicated.**
The line mover proof (two zl2_mig_xfer, banks 0 and 1, 4 lines a page)
states it as nine properties (Line mover). A line leaves its frame only into
flight, leaves flight only once, into the partner's frame or the eviction
path, and at the unlock nothing is in flight or left behind. own_frame is
proved without a bound. The swap task checks all nine to depth 104 with
every delay at its least and the pipelines answering in order as early as
they may, while the frames' lines and ways, an empty frame, the initiator
and the reserved ways stay free. Its SWAP_BOUND of 100 cycles ends every
swap inside that depth, so each one is checked to its end. With free
delays the harness is bounded to depth 48 only, which takes a swap into
the first exchanges of its stream, and the 260-cycle bound of the full
harness is not proved. An induction over invariants of both movers
(Line mover) is not proved yet.

Bridge ordering
~~~~~~~~~~~~~~~

The order task proves the bridge's three ordering properties and its two ID
properties without a bound, by k-induction of depth 4. On their own the
properties are not inductive, because the solver may start the induction
from a state the bridge never reaches, for example a held write of the
watched line that no buffer slot and no write ID remembers. The harness
therefore also asserts the invariants below, which tie the write buffer,
the drain order, the AW candidate and both ID tables to the harness's own
view of the banks and of AXI. They are proved along with the properties.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - invariant
     - holds when
   * - inv_slot_flags
     - every issued slot is valid, and every valid slot has its one beat
   * - inv_candidate
     - the AW candidate names a valid, issued slot and carries its line
   * - inv_drain_count
     - the drain order holds at most 8 entries and its pointers agree with
       its count
   * - inv_drain_once
     - a valid slot whose AW has been issued is in the drain order once,
       and no other slot is in it
   * - inv_next_slot_free
     - the slot a bank fills next is free unless the bank is owed a WR_ACK
   * - inv_ack_half
     - an owed WR_ACK belongs to the slot the bank filled last
   * - inv_ack_held, inv_ack_once
     - a WR_ACK is owed or waiting on the ring port only while the harness
       counts the bank's line as held, and never both at once
   * - inv_write_ids_seen, inv_read_ids_seen
     - an ID that the harness sees busy on AXI is busy in the bridge's table
   * - inv_write_id_pending, inv_read_id_pending, inv_aw, inv_ar
     - an ID busy in the table but not yet on AXI is the one of the pending
       AW or AR, which carries the line of its table entry
   * - inv_write_watch_flags, inv_read_watch_flags
     - the harness's watch flag of a busy ID agrees with the line in the
       table
   * - inv_write_pending
     - while a write of the watched line is held (old_write_reg), a slot not
       yet given an ID or a busy write ID holds that line

The invariants read the bridge's registers through probe wires that the sby
script connects after flattening: slot_valid_reg, slot_issued_reg,
slot_beats_reg, slot_addr_reg, fill_half_reg, ack_owed_reg, ack_half_reg,
write_busy_reg, write_addr_reg, candidate_valid_reg, candidate_slot_reg,
candidate_addr_reg and the drain order FIFO's slot_reg, read_ptr_reg,
write_ptr_reg and count_reg in zl2_mem_write_control, and read_busy_reg and
read_addr_reg in zl2_mem. A renamed register stops the task with a connect
error instead of leaving a probe free.

Three faults made by hand in copies of the write path show that the task
catches what it is about. With the read hold blind to busy write IDs it
fails on read_after_write_hold, with the hold blind to slots that are not
yet issued it fails on read_after_write_hold, and with the AW hold blind to
busy read IDs it fails on write_not_over_read.

Line mover
~~~~~~~~~~

The harness runs one two-bank swap through two zl2_mig_xfer instances
(banks 0 and 1) joined by a model of the MIG lane. Each bank has a model of
its tag pipeline's engine port, and the harness plays the swap engine. The
pipeline model keeps, for every line index of its bank's frame, whether the
frame holds a line there, which page it belongs to, its way and the way
reserved for an arriving line. An extraction gives the line the data
{1, page, index} in its low bits, so a line that is installed with another
line's data or in another set is caught. Ghost registers record the lines in
flight (extracted and not yet installed or evicted) and those installed in
this swap.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - property
     - holds when
   * - one_place
     - no line of the two pages is in two of frame 0, frame 1 and flight
   * - install_in_flight
     - an install, exchange or eviction carries only a line in flight
   * - install_once
     - no line is installed twice in the swap
   * - one_line_per_set
     - an install never places a line in a set that still holds a line of
       the frame
   * - data_with_line
     - the carried data names the line of its address, at the set of its
       own index
   * - own_frame
     - every line operation of a bank names the bank's own frame
   * - done_nothing_in_flight
     - once both banks have unlocked, no line is in flight
   * - done_pages_moved
     - once both banks have unlocked, no line of a page is left in its old
       frame
   * - swap_in_bound
     - both banks have unlocked within SWAP_BOUND (260) cycles of the first
       command

SWAP_BOUND adds up the worst case of each phase under the environment's
bounds. A command is taken within 3 cycles of the previous one. A scan or a
reservation of 4 lines is done within 19 cycles, because one operation is
issued every 3 cycles at worst and answered within 4. A lock is done within
13 cycles. In the stream each bank issues at most 6 operations, and the
longest chain alternates between the banks, so we allow 12 operations at 8
cycles, 6 lane crossings at 8 cycles and 4 retries at 8 cycles (176). The
unlock of both banks takes at most 18. With the command gaps that is
22 + 22 + 16 + 179 + 18 = 257 cycles.

The bounded run of the full harness (bmc) stops at depth 48, in the first
exchanges of the stream (the scan is done at step 14 and the reservations at
step 21), because each further step takes minutes. done_nothing_in_flight
and done_pages_moved therefore hold only vacuously there, and swap_in_bound
is not checked at all. abc pdr proves own_frame without a bound and left
the other seven undecided after 30 minutes on the full harness and after 32
minutes with least delays and the fixed start (quick_pdr).

The induct task aims at an unbounded proof with free delays. It asserts,
with the properties, the invariants of
dv/formal/zl2_mig_xfer_invariants.vh over both movers, the MIG lane and
the pipeline models, and runs a 3-induction with SYNTHESIS defined as in
the swap task. The invariants read the movers' registers through probe
wires that the sby script connects after flattening, so a renamed register
stops the task with a connect error. They state that:

* a line of the two pages is in at most one place, and in flight exactly
  when an answer, the outgoing queue, the lane or a window slot whose
  operation the pipeline has not taken carries it;
* the engine step, the mover's phase and the operations, queues, flits and
  window contents that each step may leave agree;
* a window fills, issues and frees its slots in order, holds at most one
  operation a slot, and that operation is the one the mover would build
  now, with the data and set of the slot's line;
* at most one operation takes out each own line, it is taken out once,
  and a partner line is installed only where the own line has left;
* per direction, the window credits, the answers to a split stream's own
  extractions and the closing marker add up exactly, and nothing follows
  the marker;
* fixes, reservations and the end of the handoffs come once and in order.

The induction step is not proved. While the list grew, every run found a
state that meets each invariant for three cycles and breaks one in the
fourth, naming a further fact the list lacked. With the present list the
induction step did not finish in two runs, stopped after 30 and 40
minutes, short of the task's limit of an hour. Until it closes, own_frame is
the only line mover property proved without a bound, and swap_in_bound is
not attempted for free delays. The invariants and invariants_empty tasks check the same
invariants from reset on the whole-swap reach tasks' trace (least delays,
fixed start, ordered answers, frame 1 empty in the second) with abc bmc3
to depth 104, past the end of the swap at steps 83 and 86.

The swap task runs the properties over whole swaps under one schedule.
Every delay is held at its least (ZL2_XFER_QUICK), the oldest operation is
answered first and as early as it may be (ZL2_XFER_ORDERED), and no way
outside a reservation is free (ZL2_XFER_SCHEDULE). The start is left free:
the lines each frame holds and their ways, which frame is empty if any,
which bank initiates, and the ways EOP_RESERVE picks. SWAP_BOUND is 100
there, above the 83 and 86 cycles of the reach tasks. The first command is
taken at step 2, so swap_in_bound fails every trace whose swap has not
ended by step 103, and depth 104 takes every passing trace to the end of
its swap, where done_nothing_in_flight and done_pages_moved are checked. No
demand fill, retry, lane or ready stall, or drain cycle occurs in this task,
and the answer times, free between 2 and 4 cycles in the full harness, are
fixed. The task reads the RAM wrapper with SYNTHESIS defined, as the remap
proof does, so the window's read data stay as read and the scrambler flops
drop out. The unit bench, whose RAM model scrambles read data after the
read cycle, covers a late use of them.

A whole swap takes about 80 cycles even with every delay at its least, so
the two whole-swap reach tasks narrow the harness further, to one trace.
Every delay is held at its least (ZL2_XFER_QUICK). Both frames start full,
with line i in way i, bank 0 initiates, and index i is reserved in way 8 + i
(ZL2_XFER_FIXED). The oldest operation is answered first (ZL2_XFER_ORDERED),
as early as it may be, and no way outside a reservation is free
(ZL2_XFER_SCHEDULE). These only remove choices, so a trace found there is a
trace of the full harness. The other reach tasks run on the full harness.
Each reach task turns one cover point into a failing assertion for abc bmc3,
which finds a deep trace far sooner than smtbmc's cover search.

The quick task bounds the proof under least delays, with the fixed start
and ordered answers but free answer times and free ways. It sets SWAP_BOUND
to 108, so that a bounded run to depth 110 would show every such swap ending
and every property holding over it. It got to depth 55 in 11 minutes, with
each step then taking about a minute and a half, so it is short of the end
of a swap and was stopped.

.. list-table:: Line mover tasks
   :header-rows: 1
   :widths: 22 42 14 22

   * - task
     - what it checks
     - engine
     - result
   * - bmc
     - the first eight properties, full harness
     - abc bmc3
     - bounded to 48
   * - swap
     - all nine properties, least delays, ordered answers, free start
     - smtbmc yices
     - bounded to 104, every swap to its end
   * - reach_swap
     - a whole swap of two full frames, both banks unlocked
     - abc bmc3
     - reached at step 83
   * - reach_empty
     - a whole swap into an empty frame
     - abc bmc3
     - reached at step 86
   * - reach_exchange
     - an exchange of a present line for a carried one
     - abc bmc3
     - reached at step 45
   * - reach_evict
     - a carried line evicted, by EOP_EVICT or for want of a free way
     - abc bmc3
     - reached at step 45
   * - reach_backpressure
     - m_mig_valid held against a full lane
     - abc bmc3
     - reached at step 42
   * - reach_late
     - a line of the frame filled after its scan
     - abc bmc3
     - reached at step 15
   * - prove, bound
     - the first eight properties, and swap_in_bound, full harness
     - abc pdr
     - own_frame proved, the rest undecided
   * - quick_pdr
     - the first eight properties, least delays, fixed start
     - abc pdr
     - own_frame proved, the rest undecided
   * - quick
     - all nine properties, least delays, fixed start, ordered answers
     - abc bmc3
     - no failure to depth 55, stopped
   * - induct
     - the first eight properties and the invariants, full harness
     - smtbmc yices, 3-induction
     - base case passes, induction step undecided after 40 minutes, stopped
   * - invariants, invariants_empty
     - the invariants from reset, on the trace of reach_swap and of
       reach_empty
     - abc bmc3
     - no failure to depth 104, about 11 and 12 minutes

``make formal-mig_xfer`` runs the bmc, swap and reach tasks, about 75
minutes in all, of which the swap task takes about 55. It stays out of
``make formal``. The other tasks, induct and invariants among them, are run
by naming them, as in ``make formal-mig_xfer FORMAL_TASKS_mig_xfer=induct``.

Remap tables
~~~~~~~~~~~~

The remap proof drives two zl2_remap (banks 0 and 1) from a model of the
swap engine. A swap of frames A and B, which hold pages X and Y or nothing,
reserves the four table changes in any order, then commits them all or
releases those it holds. The model keeps its own map of the 8 pages, and the
properties compare the tables' answers with it.

Its invariants state what every register of both units holds against the
model's map and its progress: each table word, the read and row registers of
a change under way, the table-change state and every reservation. With the
properties they hold in every state that follows one in which they hold
(1-induction), and they hold after reset. Yosys reads no hierarchical names,
so the harness declares probe wires that the proof script connects to the
flattened registers (``connect -set``). A change to those registers of
zl2_remap therefore needs the same change in the harness. bitwuzla decides
the induction step, which yices did not within 14 minutes.

The remap harness has no cover task, because smtbmc's cover search needs
several minutes a step past step 40 and a swap takes about 50 steps.
Instead five reach tasks each turn one cover point into a failing assertion
for abc bmc3 under a fixed schedule. The schedule leaves out other port
traffic, stalls and cancels, swaps two given frames a given number of times
and only then lets the check run. These only remove behaviour, so a trace
found there is a trace of the proof's harness too.

.. list-table:: Remap reach tasks
   :header-rows: 1
   :widths: 20 50 30

   * - task
     - schedule and point reached
     - step
   * - homing
     - frames 0 and 2 swapped twice, so that pages 0 and 2 return to their
       home frames and their forward entries are removed
     - 122
   * - refusal
     - frames 0 and 4, whose pages share bank 0 and table set 0 (one way),
       so a reservation is refused and the held ones are released
     - 20
   * - moved_page
     - frames 0 and 10 (frame 2 with the phantom bit set) swapped once, then
       page 0 is read at frame 10
     - 49
   * - empty_frame
     - as moved_page, then frame 0 reads as empty
     - 49
   * - phantom_frame
     - as moved_page, then phantom frame 10 reads as holding page 0
     - 49

``make formal-remap``, part of ``make formal``, runs the prove task and the
five reach tasks.

Tag block
~~~~~~~~~

The tag block keeps the directory in its set words, and we prove the
requirements' single writer or many readers, with inclusion, on them. A
directory entry is legal when its owner flag (E or M) goes with exactly one
sharer and an invalid entry names no sharer and no owner. A valid entry
without the owner flag is S, or I for the L1s when it names no sharer.

The proof is split at the tag array's ports into three tasks. The decide
task shows that every stage C decision of either lane that starts from
legal entries writes legal ones. The array task shows that the array gives
back only legal words while it is written only legal ones, and that its
ready signal is low after reset and never falls. The pipe task shows that
zl2_tagdir_pipe, with its stage B bypass, its engine queue and both lanes,
writes only legal words while it reads legal ones and while the ready signal
behaves so, and that it reads and writes only once the array is ready. Each
of the array and pipe tasks assumes only what the other proves about
earlier cycles. The decide and array tasks are proved without a bound and
run in ``make formal``. The pipe task is bounded to depth 20, because abc
pdr did not decide it in 56 minutes, and ``make formal-tagdir_pipe`` runs it
apart from ``make formal``. Together the three show that every entry the tag block holds is
legal in every trace of 20 cycles from reset, and that every decision keeps
a legal set word legal at any time.

The decide task states the rest of the invariant on each decision, with the
set word, the tags and every lookup free:

* grant_names_one_owner: a grant of M or E, whether answered now or left to a
  snooping tracker entry, goes with a written entry that is valid, owned and
  names the requester alone.
* grant_shared_no_owner: a grant of S without the error flag goes with a
  written entry that has no owner and, except for a maintenance clean, names
  the requester.
* complete_keeps_directory: the completion pass of a snooping request
  changes no valid, sharer or owner bit, so its grant meets the entry that
  the first pass wrote.
* lane_d_inclusion, lane_e_inclusion: a core leaves a line's entry (its bit
  is cleared, or the way is invalidated or given to another line) only when
  the decision snoops it, hands the line to the eviction buffer with that
  core among its sharers for a back-invalidation, or returns it to the mover
  with an extracted line. The one exception is the requester giving up its
  own copy, by the data of its write-back or because its read was answered
  with the error flag.
* lane_d_downgrade_snooped: an owner that stays a sharer when the owner flag
  is cleared is snooped down (SNP_DOWN). A write-back's data pass is left
  out, because it comes from the owner.
* lane_e_extract_carries: an extraction answers the sharers and owner of the
  entry it removes.

Some parts of the protocol lie outside the tag pipeline and are not proved
here. The tracker is free in every task, so that the snoops a tracker entry
names are sent and the line stays busy until they are answered is not
proved, and neither is the rule that a completion or write-back pass meets
the entry its first pass left. The eviction buffer's back-invalidation
snoops, the answers leaving at the ring port and the line data are not
covered. Only the legality of the set words is proved, not that a read
returns the latest word of its set. Lane E's install takes its sharers and
owner from the mover, which the harnesses assume legal.

Reduced sizes
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - harness
     - parameters
     - other reductions
   * - zl2_mem_formal
     - NUM_BANKS 4, RING_DATA_W 512 (one flit per line), AXI_ID_W 2 (4 IDs
       per direction instead of 16)
     - Line addresses differ in bit 0 only, and the other 37 bits are tied
       to zero. Reads and writes come from banks 0 and 1.
   * - zl2_mshr_formal
     - NUM_BANKS 4, RING_DATA_W 512, ENTRIES 2 (instead of 16, the fewest
       in which two entries could hold one line)
     - Line addresses differ in bit 0 and in the bridge bit (line bit 6,
       PA[12]) only. Forward answers name frames of the four banks, and the
       line data is zero.
   * - zl2_tagdir_formal
     - NUM_BANKS 2 (two cores), BANK_BYTES 65536 (64 sets, the fewest that
       hold a page), REMAP_ENTRIES 16
     - none. WAYS stays 16 and every tag (32 bits) is free, so the ways of a
       set can hold lines of any pages.
   * - zl2_tagdir_array_formal
     - as zl2_tagdir_formal, and SET_WORD_W 4 (instead of 639)
     - The word is one entry's valid bit, two sharer bits and owner flag.
   * - zl2_tagdir_pipe_formal
     - as zl2_tagdir_formal, with SLOT_W 3, LAND_W 5, DAT_DEPTH 7 and
       WBUF_DEPTH 12, as zl2_bank and zl2_tagdir set them for two banks
     - none
   * - zl2_remap_formal
     - NUM_BANKS 2, REMAP_ENTRIES 2 with ZL2_REMAP_WAYS 1 (one way in each
       of two sets instead of 8 ways, the fewest in which two pages
       collide)
     - Pages differ in bits 0 to 2 (bank, table set and one tag bit) and
       frames also in the phantom bit, so there are 8 pages and 16 frames,
       half of them phantom. The other 29 address bits are zero. No pin is
       set.
   * - zl2_mig_xfer_formal
     - NUM_BANKS 2, BANK_BYTES 8192 (8 sets), RING_DATA_W 64, and the
       formal-only macros of rtl/include/zl2_defs.vh: ZL2_PA_W 14,
       ZL2_LINE_BITS 64, ZL2_PAGE_OFFSET_W 8 (4 lines a page),
       ZL2_SWAP_SEQ_W 2 (a window of 4 lines) and ZL2_PARK_ENTRIES 2
     - One two-bank swap of frames 0 and 1 (page set 0, tag 0) holding
       pages 0 and 1. No pending-miss records, no parity or data errors,
       no parked requests, and at most three engine operations outstanding
       at a bank's pipeline.

The bridge and the MSHR compare line addresses only for equality and read no
other address bit, except the MSHR's bridge bit, which is kept free. So the
watched line and lines that differ from it in the free bits show every
behaviour of the ordering logic. AXI_ID_W and ENTRIES are parameters of zl2_mem and zl2_mshr whose
defaults are the shipped values, and no shipped build sets them.

zl2_tagdir_array stores and merges whole set words and never looks inside
them, so every bit of a word takes the same path, and a four-bit word shows
what the array does to the valid, sharer and owner bits of each entry of the
real one. SET_WORD_W is a parameter of zl2_tagdir_array that the shipped
builds set to the full word.

The remap unit reads the bank and set bits of a key and compares its tag
bits only for equality, so one free tag bit gives two pages and four frames
in every table set, enough for a full set, a victim and an empty entry. The
way count comes from zl2_defs.vh, where the define ZL2_REMAP_WAYS, set only
by the remap proof, overrides the 8 ways of every build. That proof also
reads the RAM wrapper with SYNTHESIS defined, so read data stay as read
instead of being scrambled after the read cycle. The remap unit uses read
data only in the cycle after the read, which the simulations check with the
scrambling model.

The line mover is built from the shared definitions, so its sizes shrink
through macros there. Each macro defaults to the shipped value, and the
MIG_LINE aux fields are computed from the line-index and window widths, so
they keep their bit positions at the shipped sizes. Four
lines a page is the fewest the mover's split stream allows (two indexes for
each bank), and a window of four lines keeps a half window of two for each
direction of a split stream.

Assumptions
~~~~~~~~~~~

Registers without a reset start at zero because the proofs need it to drop
the tied address bits. The simulations start from random initial state and
cover the other case.

The line mover's flow runs ``opt -full`` before ``setundef``, so that the
don't-care values of the RTL (chiefly the write data of a memory write that
is not enabled) are resolved as synthesis would resolve them. Left as free
inputs they add about 1,200 free bits a cycle to the harness's 42. Anything
still undriven after that becomes a free input.

.. list-table::
   :header-rows: 1

   * - harness
     - assumptions on the inputs
   * - zl2_mem_formal
     - Every ejected control flit is a MEM_RD and every ejected data flit a
       MEM_WR, sent by bank 0 or 1. A bank holds at most CREDITS_BANK_BRIDGE
       reads between their arrival and their CREDIT, and at most one line of
       write-back between its arrival and its WR_ACK, so the two ejection
       ports never carry the same bank's line in one cycle. R and B answer
       only IDs with an outstanding read or write, and R carries two beats
       per read with RLAST on the second. Ready inputs and response codes
       are free.
   * - zl2_mshr_formal
     - A MISS or MERGE is held with its payload until taken. MEM_DATA
       answers only an index with an outstanding MEM_RD, once. FILL_ACK and
       FILL_NACK answer only an index whose FILL was sent and not yet
       answered, once. CREDIT returns only credits that were used, and fwd_rsp
       answers only outstanding lookups. Ready inputs, merges and error flags
       are free.
   * - zl2_tagdir_formal
     - Every entry of both set words is legal. The lane-D core is below
       NUM_CORES, and the sharers and owner that lane E installs (carried
       by the mover from an extraction) would form a legal entry. The
       operation kind, opcode, tracker, eviction buffer, remap, lock, queue
       and repair inputs are free, and so are the busy and reserved ways.
   * - zl2_tagdir_array_formal
     - No read or write before init_done, and every written word is legal.
       The RAM starts with any contents.
   * - zl2_tagdir_pipe_formal
     - A tag word read back in the cycle after its read is legal (what the
       array task proves). array_ready is low in the cycle after reset and
       stays high once it rises (also proved there). The cores of slot
       flits, tracker and fill passes and engine flits are below NUM_CORES,
       and the mover's sharers and owner would form a legal entry. The tracker, eviction buffer, fill buffer, remap,
       data array, lock and queue inputs are free.
   * - zl2_remap_formal
     - One swap runs at a time. A swap of frames A and B, which hold pages
       X and Y or nothing, reserves the changes forward X to B, forward Y
       to A, inverse A to Y (or no occupant) and inverse B to X in any
       order and with any delay, then commits them all, or releases those
       it holds after a refusal or at will. The model takes the occupants
       from its own map of the 8 pages, which is what the inverse tables
       answer (inverse_as_map). A check reads the watched page's forward
       entry and the watched frame's inverse entry in one cycle while no
       swap runs. Other fwd and inv reads and pipeline lookups come with
       free keys in any cycle. No parity error is injected.
   * - zl2_mig_xfer_formal
     - The swap engine gives both banks XF_SCAN, then XF_RESERVE with the
       partner's presence vector once both scans are done, then XF_LOCK once
       both reservations are done. Each bank gets XF_STREAM once its own
       lock is done and XF_UNLOCK once its own stream is done, and the
       partner (a free constant picks the initiator) not before the
       initiator's XF_UNLOCK. A command waits at most 2 cycles once due.
       Scans and reservations succeed. Either frame, not both, may be empty.
       The frames' lines and their ways at the start are free constants.
       Until its lock, demand may fill a line of the bank's own page into
       any way except a reserved one, or evict one. lock_busy may stay high
       for 10 cycles after the lock. The pipeline takes an operation when
       one of its three answer slots is free, with ready low for at most
       2 cycles in a row, and answers each within 2 to 4 cycles, one answer
       a cycle, in any order. At most 2 operations a bank are answered
       with retry. EOP_RESERVE picks any way not reserved, and a line of
       the frame filled since the scan may be its victim. A carried line
       is placed in a reserved way, in the way vacated by an exchange, or
       in another way when a free choice says it is free, but never over
       the frame's own line, and is evicted otherwise. Each MIG lane
       direction holds two flits, with ready low for at most 2 cycles in
       a row, and delivers them in order, each within 3 cycles of its
       arrival.

Depth and cover points
~~~~~~~~~~~~~~~~~~~~~~

Every harness has a cover task, or for the line mover and the remap tables
reach tasks, that reaches the situations its properties are about, so that
an over-constrained harness cannot pass unnoticed. A reach task fails the
target unless its point is reached, and the properties are left out of it,
so that nothing else can fail there.

The bridge's cover task reaches a read of the watched line arriving behind
a write of it at step 4, the read going out on AR after the write's B at
step 8, and a write arriving while a read of the line is on AXI at step 5.

The MSHR cover task reaches the FILL of the watched line at step 12, its
FILL_ACK at step 13, a second MEM_RD of the line after the ack at step 16,
and a MISS of the line that waits behind its open entry at step 5.

The tag block's decide task has no state, so its cover task reaches in one
step a grant of M with SNP_INV to the other sharers, a grant of E on a hit,
an owner snooped down for a read shared, an install whose victim goes to the
eviction buffer with sharers, a maintenance flush or invalidate that does
the same, a lane-E reservation that evicts a shared line, and an extraction
of an owned line. The array cover task reads an owned entry back from the
staged write at step 20, from a sub-bank after the buffer has drained at
step 22, and through the lane-E port at step 19. The pipe cover task writes
an owned entry from each lane at step 5, and at step 6 writes a set that was
written in the cycle before, through the bypass, once from each lane. Depth
20 therefore takes in about fifteen cycles of picks in both lanes, but not
an engine queue or tracker pass that waits longer than that before it
reaches stage C.

Two faults made by hand in a copy of zl2_tagdir_decide.v show that the
decide task catches what it is about. With the owner flag left set when a
read shared snoops the owner down, it fails on lane_d_entry_legal and
grant_shared_no_owner. With only dirty install victims handed to the
eviction buffer, it fails on lane_d_inclusion.

Not proved yet
~~~~~~~~~~~~~~

* The line mover's properties over a whole swap with free delays, and
  swap_in_bound at 260 cycles. They are checked over whole swaps only under
  the swap task's schedule. The full harness is bounded to depth 48, short
  of the end of a swap, and abc pdr leaves seven of the eight properties
  undecided. Its one-bank swap
  (EOP_EXCHANGE on two frames of one bank), pending-miss records, parity and
  data errors and parked requests are left out of the harness.
* The remap symmetry at more than one way per set, with pins, with parity
  errors, and with two swaps at once (two one-bank swaps may run together in
  a 2-bank build). The swap engine (zl2_mig) itself has no harness, because
  with its ring messages and the line mover it is far out of the solvers'
  reach.
* The MSHR at more than two entries. abc pdr did not decide four entries in
  4 minutes.
* The tag pipeline without a bound. abc pdr did not decide it in 56
  minutes. The model has 4,346 latches, most of them the four 639-bit set
  words of the two lanes' stage C registers and bypasses.
* The parts of the single writer or many readers invariant that lie outside
  the tag pipeline: that the tracker sends the snoops a decision names and
  holds the line busy until they are answered, that the eviction buffer
  sends its back-invalidations, and that the answers at the ring port carry
  the decided state.

Simulation twins
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - proof property
     - checker assertion
     - how the checker picks the watched line
   * - ar_id_unique, aw_id_unique
     - a_ar_id_unique, a_aw_id_unique (zl2_mem_checker)
     - none needed
   * - read_not_over_write, write_not_over_read
     - a_read_not_over_write, a_write_not_over_read
     - every ID's line is kept
   * - read_after_write_hold
     - a_read_after_write_hold
     - the line of a MEM_WR that arrives while no write of the last watched
       line is held
   * - inv_slot_flags, inv_candidate, inv_ack_half, inv_next_slot_free,
       inv_aw, inv_ar (bridge order invariants, the parts about the bridge
       alone)
     - a_issued_slot_valid, a_full_slot_valid, a_candidate_slot, a_ack_half,
       a_next_slot_not_full, a_aw_entry (zl2_mem_write_checker), a_ar_entry
       (zl2_mem_read_checker). With two beats a line, the slot a bank fills
       next may hold a first beat, so the checker asks only that it is not
       full.
     - none needed
   * - one_read_per_line, fill_of_watched_line
     - a_one_read_per_line, a_fill_of_read_line (zl2_mshr_checker)
     - every index's line is kept
   * - forward_as_map (remap)
     - a_fwd_after_commit (zl2_remap_checker)
     - the page of the latest committed forward change
   * - lane_d_entry_legal, lane_e_entry_legal, grant_names_one_owner,
       grant_shared_no_owner, complete_keeps_directory, lane_d_inclusion,
       lane_e_inclusion, lane_d_downgrade_snooped, lane_e_extract_carries
     - ``a_`` and the same name (zl2_tagdir_checker)
     - none needed, every stage C decision is checked
   * - read_word_legal, lane_d_word_legal and the lane-E pair
     - a_stage_c_word_legal, a_lane_e_word_legal: every entry of the set
       word at stage C of each lane is legal
     - none needed
   * - forward_has_inverse, inverse_has_forward
     - a_forward_has_inverse, a_inverse_has_forward
     - the latest fwd and inv answers taken while no change is reserved or
       under way, within one bank, only in a bench that sets the checker's
       swaps_only (the swap test)
   * - commit_accepted (remap)
     - a_commit_accepted (zl2_remap_checker)
     - none needed, every commit answered while swaps_only is set
   * - one_place, install_in_flight, install_once, one_line_per_set,
       data_with_line, own_frame, done_nothing_in_flight, done_pages_moved,
       swap_in_bound (line mover)
     - a_one_place, a_install_in_flight, a_install_once, a_one_line_per_set,
       a_line_in_own_set, a_own_frame, a_done_nothing_in_flight,
       a_done_pages_moved, a_swap_in_bound (zl2_mig_xfer_swap_checker,
       bound in the xfer unit bench)
     - every line of the two pages of a swap is kept, named by mover a's
       page_out and page_in
   * - the line mover invariants about one mover alone: window pointers and
       order, the held line of a window operation, the set of an item
       operation, fixes, line numbers and markers
     - a_window_pointers, a_window_issued_full, a_window_done_issued,
       a_window_in_order, a_window_read, a_item_set, a_fix_fixed,
       a_seq_in_stream, a_markers_once (zl2_mig_xfer_checker)
     - none needed

Every flat top-level model binds the checkers of dv/sva except two.
zl2_mig_xfer_swap_checker is bound to the xfer bench, and zl2_bank_checker's
a_mig_idle holds only in the bank bench, which sends no MIG flits.
dv/top/zl2_top_assert_gate.sv keeps the assertions off until the
first clk reset, because the flops start at random values. The 16-bank and
full models bind them too, but have not run with them yet.
Each checker has been shown to catch a fault: with one of its assertions
negated, the module's unit bench fails on it. The line mover invariants
that relate the movers to the harness's models of the pipeline, the lane
and the swap engine have no twin, and the nine mover assertions above have
not been tried against a fault.

Waiting requests
~~~~~~~~~~~~~~~~

The bound of Waiting requests (doc/architecture.rst) is checked in the bank
bench. zl2_bank_checker keeps its own record of the slots from their claims,
the stage C results and the parks, with the line and placing order of each
request and the members of the tracker queue, and asserts three properties.

.. list-table::
   :header-rows: 1

   * - assertion
     - what it checks
   * - a_line_order
     - a slot taken into the pipeline has no earlier held request of its
       line
   * - a_line_grant_bound
     - while a request is held, the requests of its line that finish at C or
       park are no more than those held when it was placed
   * - a_tracker_queue_order
     - an offer loaded while requests wait for a tracker entry is the one
       that waits longest

Two bank tests drive these cases. one_line_four_cores has four cores loop
read unique, store and writeback on one line, each asking again at once,
and checks that before each answer at most one answer went to others for
each request of the line outstanding when it was sent. On the ingress
before the line order it fails within its first 110 cycles, and with the
checker bound a_line_order fires first. full_tracker_turns fills the
tracker with 48 misses to slow memory, checks that every miss completes,
and checks that requests did wait in the tracker queue. With the queue's
hold on the pick removed from the ingress, a_tracker_queue_order fires in
full_tracker_turns. a_line_grant_bound has not yet been shown to fail on
its own, because the one fault tried (the ingress before the line order)
trips a_line_order first.

Equivalence of module splits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When logic moves into new submodules and nothing else changes, we check the
module against its own version at the commit before the split with
``syn/eqy_split.sh COMMIT TOP INSTANCE...``. Both versions are read with
read_verilog (the RAM wrappers take their simulation models), flattened at
the given parameters, and their memories are mapped to flip-flops. Outputs,
registers and memory words are matched by name, and a register that moved
into one of the named instances is matched to the gold register of the
same name one level up. Below an instance only registers and memory words
are matched, because a port of a flattened module is just another name of
its parent's net, and eqy would take the two names as two free inputs of a
partition. A net marked ``!`` is left unmatched for the same reason. Each
partition is tried by SAT induction of up to four steps and then by
SymbiYosys with bitwuzla, as for the mutant rows (Mutants).

The split of the line mover and the swap engine is checked this way
against commit fc627a4, at the make pnr build's parameters (4 banks of
64 KiB, RING_DATA_W 512, REMAP_ENTRIES 128) and BANK_ID 1, with two eqy
jobs. The gold design is the whole tree of the module at fc627a4, so zl2_mig
also covers the split of zl2_mig_source inside it. The engine split, which
moved lane E's stages D to F, the repair register with its backlog and the
held-way masks into zl2_tagdir_engine_answer, is checked against commit
12bbcf5 with ``PARAMS="NUM_BANKS=4 BANK_BYTES=65536 RING_DATA_W=512
REMAP_ENTRIES=128 BANK_ID=1 SET_WORD_W=655"`` (655 is the set word of the
make pnr build) and two eqy jobs.

.. list-table::
   :header-rows: 1

   * - top (instances matched one level up)
     - partitions
     - result
   * - zl2_mig_source (u_changes, u_mailbox, u_mover, ``!partner_ep``)
     - 100
     - proved equivalent
   * - zl2_mig (u_receive, u_source.u_changes, u_source.u_mailbox,
       u_source.u_mover)
     - 328
     - proved equivalent
   * - zl2_mig_xfer (u_lines, u_eop)
     - 527
     - proved equivalent
   * - zl2_tagdir_engine (u_answer, ``!commit``), gold at 12bbcf5
     - 329
     - proved equivalent, every partition by SAT induction
   * - zl2_mem_write (u_control and seven alias nets unmatched), gold at
       1594cbb, at the make pnr build and again at RING_DATA_W 256
     - 148 and 164
     - proved equivalent

The largest partition of the line mover is the read data of the receive
window's RAM (u_window.g_beat[0].u_ram.rdata_reg), which takes in the whole
cone of the read slot as well as the RAM words, about 1.7 million variables.
SAT induction needs about 19 minutes for it.

partner_ep of zl2_mig_source is unmatched because at fc627a4 it is the same
net as the output xf_cmd_partner_ep. The net ``commit`` of the engine is
unmatched because at 12bbcf5 Yosys builds part of the repair register's
update from it, the inverse of ``c_retry``, while u_answer builds it from
``c_retry``. Matched, both nets would be free inputs of the repair-register
partitions, and the ``fix_*`` and ``backlog_*`` registers would fail their
base case. Each proof holds only for its parameters.

The remap bench's swap test (swaps_keep_tables_symmetric) drives 300 swap
attempts between frames of the bank, each reserved, then committed or
released, and reads both ports between them. Run once with its inverse
commits turned into releases after 20 swaps, it was stopped by
a_forward_has_inverse. The three entries of dv/unit/remap run in ``make
test``.

The line mover's checker sees only the ports of the two movers, not the
bank models of the unit bench, so its twins are a little narrower than the
proof properties. A line is in flight from the answer of the extraction or
exchange that takes it out to the answer of the install, exchange or
eviction that carries it, and it is named by its page and index.
a_one_place fails when a line is taken out while in flight or after it was
installed, or when the own line of an index is taken out twice.
a_one_line_per_set fails when an install reaches an index whose own line
has not been taken out, unless the frame was marked empty.
a_done_pages_moved checks at the end of each XF_STREAM that every index of
the own frame (both frames in a one-bank swap) was extracted or exchanged.
The bench's pipeline model has no bound on retries, so a_swap_in_bound
uses 4,000 cycles from XF_SCAN to the unlock of each mover, the same order
as the bench's own limit per command. The twins also run on the one-bank
swaps, records, errors and parked requests of the bench, which the proof
leaves out. With a_install_in_flight negated, test_zl2_mig_xfer[4x64k_256]
fails on it. The checker runs in both entries of the bench
(test_zl2_mig_xfer[4x64k_256] and [16x128k_512]).

Continuous integration
----------------------

``.ci/run`` runs six make targets. It installs the Debian and Python
packages it needs, starts ``make lint``, ``make elab`` (two builds at a
time) and ``make formal`` at low priority, and runs ``make test`` beside
them. When the tests end it runs ``make coverage`` on the tests' coverage
files and then ``make mutants``, beside whatever is left of lint, elab and
formal. A target that fails or is missing fails the run, and the run's last
line repeats pytest's summary. The requirements aim at half an hour for the
whole run. The CI machine stops a
run after 120 minutes, and it may have only two cores, so the run is planned
for two.

``make test`` runs one pytest worker per core. The workers take one entry at
a time (``--maxschedchunk 1``), longest first by the weights in
dv/conftest.py, so the largest models start compiling at once and the small
unit benches fill the other cores around them. A model is compiled once per
configuration. dv/zl2_sim.py keys each build folder by its sources,
parameters and arguments and reuses it, and every top-level entry of the
four-bank build (test_top_small and the maintenance, counter, migration and
trigger entries) runs on the one model in top_small.

Every compile goes through ccache in build/ccache, also in the mutant runs.
A mutant's model starts from a copy of the unmutated one, so only the
generated files that the fault changes are compiled again. The code that
runs every cycle is compiled at -O1 (Verilator's OPT_FAST) and the code that
runs once at -O0. Tracing is off. ``--x-assign unique`` and ``--x-initial
unique`` stay, because every bench starts from Verilator's random initial
state.

The cocotb runner passes ``--public-flat-rw``, which keeps every net of the
design visible to VPI. The ring and top-level benches turn it off again
(``--no-public-flat-rw``) and name what they touch in a Verilator control
file: the harness ports in dv/unit/ring/zl2_ring_tb.vlt, and the top's ports
and the RAM arrays that the error tests flip in dv/top/zl2_top_bench.vlt. A
top-level test that reads another internal signal must add it there. The
other unit benches keep the runner's default.

dv/zl2_sim.py writes the wall and CPU time of every build and run to
build/sim/timing.tsv. ``.ci/run`` prints the longest of them, the CPU total,
the ccache hits, the end time of every target, and the load average at its
start and end.

The entries below run only in ``make test-long`` (ZL2_SLOW=1), which runs
everything that ``make test`` runs as well. Each case that they check is
also checked in ``make test`` at one configuration or seed, and the test of
every mutant row stays in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - entry
     - why it is not in make test
   * - test_ring[4-512], test_ring[8-512] (dv/unit/ring)
     - make test keeps the smallest ring at 256 bits (test_ring[4-256], the
       narrow build) and the largest at 512 (test_ring[16-512], the full
       build). The four-bank 512-bit ring is also the ring of every
       top-level entry, and eight banks lie between the two
   * - test_ring[8-256], test_ring[16-256] (dv/unit/ring)
     - the 256-bit ring is shipped at four banks only (the narrow build),
       which test_ring[4-256] covers
   * - test_zl2_agent[4-512-0] (dv/unit/agent)
     - the agent of every top-level entry, with test_zl2_agent[4-256-1] and
       test_zl2_agent[16-512-2] in make test
   * - test_zl2_agent[16-256-5] (dv/unit/agent)
     - a 256-bit ring at 16 banks, as for the ring
   * - test_zl2_mem[b8_w512], test_zl2_heat[8-262144-6],
       test_zl2_place[8-262144], test_zl2_mig_arb[8]
     - eight banks, between the four and sixteen that make test runs
   * - test_zl2_remap[2-1024-0], test_zl2_remap[16-128-5]
     - make test runs every remap size and every bank count once (2 banks
       with 128 entries, 4 with 512, 16 with 1,024)
   * - test_top_small_more_seeds, test_mig_random_more_seeds,
       test_mig_random_triggers_more_seeds (dv/top)
     - the second random seed of test_top_small (seed 2),
       test_mig_random (seed 2, pins alone, as seed 1) and
       test_mig_random_triggers (seed 5)
   * - test_top_small_long, test_top_sweep and test_top_sweep_migration
       beyond b4_256k_remap128, test_top_bank_throughput,
       test_top_latency_full (dv/top/test_top.py)
     - four times the cycles, and a model of its own for each swept
       configuration at 8 and 16 banks and for the full build (Build time
       of the large models)
   * - test_mig_tables_inverse_full (dv/top/test_top_mig.py)
     - more pins than one bank's inverse table holds, several minutes
   * - test_mig_random_seeds[seed<n>] (dv/top/test_top_mig.py)
     - twenty more seeds of test_random_pins (4 and 7 to 25), one entry
       each, while make test runs seeds 1 and 3 (test_mig_random)
   * - test_top_disjoint_swaps (dv/top/test_top.py)
     - needs the 8-bank sweep model, so that two pairs of neighbouring
       clusters have ring links of their own
   * - test_mig_latency_long (dv/top/test_top_mig.py)
     - the four latency tests on the migration build, the full build and 16
       banks of 64 KiB
   * - test_perf_migration (dv/top/test_perf_migration.py)
     - 100,000 cycles twice on the migration build; ``make perf-migration``
       runs it alone
   * - test_hazard_starvation_sixteen_cores (dv/top/test_top_hazards.py)
     - needs the 16-bank model (Build time of the large models), while
       test_hazard_starvation runs the same test at four cores

Build time of the large models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every bank, agent and ring stop takes its number on a port (interface
specification, Parameters), so Verilator makes one class for the bank, one
for the agent and one for the ring stop of a configuration and instantiates
them 16, 8 and 10 times. The 16-bank and full models are therefore flat
builds with the bench's probes (zl2_top_bench.vlt) and without coverage.
The top-level entries on them and the latency entries of
dv/top/test_top_mig.py share one model per configuration, so the latency
probes see every bank. The hierarchical builds used before hid those
probes and are no longer used.

The bank class still holds most of the code, 185 MB of C++ in 210 files at
16 banks, against 73 MB for the rest of the model, so the compile stays
long. The table gives one build with ZL2_BUILD_JOBS=2 on a shared machine,
and one run on each model.

.. list-table::
   :header-rows: 1

   * - model
     - build, wall and CPU
     - entry
     - run, wall
   * - top_b16_64k_w512
     - 42 and 26 minutes
     - test_mig_latency_long[b16_64k_w512-r1_farthest_pair]
     - 3.5 minutes
   * - top_full
     - 37 and 21 minutes
     - test_mig_latency_long[full-swap_latency]
     - 3.5 minutes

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
     - invalidate by the core's state (I, S, E, M, W, D, or a request
       pending), downgrade by the same states but S and D, answered by ack
       or data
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

The maintenance tests add top.maint.op_mode_state (operation by mode by
line state) and top.maint.outcome, and the migration, swap error and gap
tests top.pin.outcome (a move, a pin in place, an unpin, or a failure by
cause).

Retries are not a cover point, because a RETRY never reaches the cluster
port. The agent sends a retried request again itself (interface
specification, Coherence at the cluster port), and the bench fails on any
m_rsp_op that the port does not define. A downgrade snoop of a core in S or
D is not a bin either, because a downgrade goes only to the line's owner
(same section), and the model fails on one.

``make coverage`` merges the cover point files of every top-level run and
fails on any bin that no run hit and dv/coverage_exclusions.txt does not
list. The only bins listed there are an invalidate by address or by set and
way that finds an uncorrectable error, which cannot happen because an
invalidate never reads the line.

The pin failures with causes 2, 5 and 6 are sampled by
test_cancel_failed_pin, the quarantine cases of the swap error tests and
test_remap_parity_at_pin_start. An invalidate under traffic is hit by
test_invalidate_traffic, and a clean and an invalidate by set and way on a
line being swapped by test_setway_ops_during_lock. The upgrade that misses in the L2 and m_rsp_err are
hit by test_upgrade_miss and test_upgrade_error (Test plan). m_rsp_err needs
a tag parity error, which the test places in the bank's tag RAM row as the
maintenance tests do.

Not tested yet
--------------

* Swaps started by the heat triggers are run beside pins in three tests,
  and their outcome is checked only through the page maps, the counters and
  the data. Whether two of them ever competed for one destination frame in
  test_two_swaps_same_destination is not seen at the ports. The sharer-mode
  placement that does not cancel needs more than four banks and is not run.
  Remap fills after TLB-fill hints are not checked.
* ECC errors, poison and parity errors cannot be provoked from the cluster,
  AXI or APB ports. The top tests place them in the bank's RAMs, so they
  run only on flat models.
* The interrupt and log of an inverse-table parity error found after a
  swap's lock. The cases that are tested are under Inverse parity, cancel,
  one-bank swap and reset tests.
* TLB-fill hints are sent at random and checked only for changing nothing.

Page migration tests
--------------------

Software sees a swap only through the pin and page-query registers, so the
model learns the page maps from them. A pin of page Q to bank D that ends
with DONE is followed by a MAP_QUERY of Q. Its frame must lie in bank D and
be marked pinned, and no other pinned page may hold it. The model then moves
Q into that frame and moves whatever it had there (a page, or nothing) into
Q's old frame, which is the swap of the architecture description. An unpin
must leave the page in place and clear the pin flag, and a failed pin must
leave the page where it was and raise IRQ_STATUS bit 6.

A frame holds at most one page (architecture description, Addresses). The
model keeps an inverse entry of None for a non-phantom frame whose page left
in a swap with an empty frame, and no entry for an empty phantom frame. So a
pin of page Q into an empty phantom frame leaves frame Q empty, and a later
swap that takes frame Q moves nothing back. Every request that names an
empty frame is stale. The tests reach that case whenever a core without a
remap entry for a moved page sends a request, because the request then names
the page's own frame, which the swap emptied. After every change the model
checks its own maps: a forward entry exactly where an inverse entry names
the page, an empty entry only in a non-phantom frame whose page lives
elsewhere, and a page outside its own frame only while that frame has an
inverse entry. dv/model/test_page_map.py runs these rules on hand-written
sequences.

Homing swaps and trigger migrations are not announced at the ports. The
bench therefore waits until STATUS shows no migration running, queries every
page the model has seen move (plus, where triggers run, every page of the
test), and rebuilds the maps from the answers (PageMap.sync). Such a set of
answers must give every page its own frame, keep every pinned page in the
frame it was pinned to, show the moved flag exactly on pages outside their
own frame, and show no parity error. A page the model never saw move must
answer its own frame, because homing only ever moves pages that have already
moved. When an answer puts a page into the own frame of a page that was not
asked about, that page is queried too, and so is a page that the model had
in a frame that an answer gives to another page. The maps change only once
the set is closed, and a frame that no page answers is then empty.

The invariants of the requirements show at the ports as follows.

.. list-table::
   :header-rows: 1

   * - invariant
     - how the tests check it
   * - each OS line lives in at most one bank
     - a second copy would show as stale data at a later read (every read
       data, AXI write and read-back is compared with the model), as an AXI
       read of a line that a core holds, or as two pages answering one frame
   * - P maps to Q at P's home exactly when Q maps to P at Q's home
     - MAP_QUERY reads the forward table at the page's home, and the
       answers must close as above. The inverse table cannot be read at the
       ports, so it is checked only through its effect, a stale request that
       must be forwarded and served with the right data
   * - single writer or many readers, with inclusion
     - the model at every grant, snoop and AXI transfer
   * - every swap within its bound, nothing lost or duplicated
     - the service time of requests to a page being swapped (300 cycles)
       in the latency tests and in test_random_pins, every pin polled to
       its end within 20,000 cycles, and the data checks above

The tests are in dv/top/zl2_mig_tests.py, with pytest entries in
dv/top/test_top_mig.py that build each configuration once and run the tests
in groups. The latency tests are in dv/top/zl2_latency_tests.py and follow
Swap latency measurement below. Every entry uses the 4-bank build of 64 KiB
banks (b4_64k), except the slow latency entries. These and
test_mig_tables_inverse_full, which takes several minutes, run only with
``ZL2_SLOW=1`` (``ZL2_SLOW=1 make test`` runs them with the rest).
test_mig_latency_long runs the four latency tests on the migration
performance build (8 banks of 256 KiB, banks 0 and 4, three hops apart), on
the full build (banks 0 and 8) and on 16 banks of 64 KiB at RING_DATA_W 512,
both five hops apart as in the design review. Each builds its own model, the
full build for well over an hour on a shared machine.

.. code-block:: sh

   ZL2_BUILD=build/dv python3 -m pytest -q -n 2 dv/top/test_top_mig.py

.. list-table::
   :header-rows: 1
   :widths: 22 44 10

   * - test (entry)
     - what it checks
     - finding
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
   * - test_pin_directed (test_mig_pins)
     - a page with lines in M, E, S in three L1s, dirty and clean in the L2
       alone, is pinned to the far bank; every L1 keeps its state and data;
       every core then reads and writes it; a pin back while pinned fails
       with cause 3; unpin, pin back, unpin, a pin to the bank already
       holding the page leaves its frame; BANK_MIGRATIONS rises by at least
       two at both banks
     -
   * - test_pin_same_bank_and_busy (test_mig_pins)
     - a pin in place moves nothing; a second PIN_CMD while BUSY completes
       with PSLVERR and the first pin still ends with DONE; pins while
       trigger migrations run in the same banks end legally and lose no
       data; whether cause 1 was reached is reported
     -
   * - test_partial_frame (test_mig_pins)
     - pages A and B, each with part of its lines, go to one bank, then A
       home and B to a third bank, with reads and writes from every core
       between the steps and a read of every line at the end
     -
   * - test_swap_into_occupied_frame (test_mig_occupied_frame)
     - sixteen pages of the destination bank, four lines each (in M and in
       S or E in L1s near the bank, dirty and clean in the L2 alone), give
       every one of its 16 counter entries a frame, so a pin of a page with
       eight such lines must take one of those sixteen frames, never a
       phantom one; that frame's page must then answer the pinned page's old
       frame, no L1 state may change, every core reads and writes both
       pages, twice, and every line reads back
     -
   * - test_refill_after_move (test_mig_corners)
     - with the AXI read data held back, a miss (read shared, read unique,
       or two merged reads) is outstanding while its page is pinned away;
       after the data is released the requester gets the right data, the
       line was read from memory once, and another core then hits
     -
   * - test_writeback_races_transfer (test_mig_corners)
     - dirty L1 lines of a page are written back from 40 cycles before to
       300 cycles after the PIN_CMD write; every pin ends with DONE and
       every line reads back its last value
     -
   * - test_two_swaps_same_destination (test_mig_same_destination)
     - cores at the destination's stop make pages of two other banks hot,
       so that solo-trigger migrations aim at the bank that the pins also
       target; pin outcomes are legal, the maps close, no data is lost,
       and the destination's BANK_MIGRATIONS covers the pins that moved a
       page into it
     -
   * - test_homing_of_hot_page (test_mig_homing_hot_page)
     - eight pages of one home and forward set are pinned away and
       unpinned, which fills the set; cores of every cluster then read and
       write them with the solo trigger at T1 = 1, so they are migration
       candidates (BANK_CANCELS must rise while the enable is clear); two
       more pages of the set are pinned, the first with the enable clear,
       so that a refusal for table space and the homing swap of a candidate
       must come first; the maps close and every line reads back
     -
   * - test_pin_beside_trigger (test_mig_pin_beside_trigger)
     - with CTRL 0xF and no backpressure, cluster 0 reads a page of bank 2
       (then of bank 3) once, so that its solo trigger fires, and a store
       puts a line of another page of the same bank in the L2; that page is
       then pinned to bank 0 (then 1), which must end within 5,000 cycles;
       the maps close and the lines read back
     -
   * - test_pin_of_triggered_page (test_mig_pin_beside_trigger)
     - as above, but the pin is of the page whose solo trigger fired
     -
   * - test_random_pins (test_mig_random, seeds 1 and 3, and in make
       test-long test_mig_random_more_seeds, seed 2,
       test_mig_random_long, seed 2 with three times the pins, and
       test_mig_random_seeds, seeds 4 and 7 to 25)
     - random traffic with backpressure on every port, and pins and unpins
       to random pages and banks one after another. A pinned page is
       unpinned, pinned again in place, or pinned to another bank, which
       must fail with cause 3. Halfway through, a clk reset lands 10 to 250
       cycles into a pin (every page must then answer its own frame, and
       data is memory's), and later a pclk reset hits a PIN_STATUS read of a
       running pin, which must still end with DONE. Seed 3 also runs the
       triggers, and seeds 1 and 2 clear the trigger enables, so that only
       pins count in BANK_CANCELS. Before every pin the model
       (PageMap.pin_outcomes) names the outcomes it allows, and the pin must
       end with one of them. Without triggers BANK_CANCELS must then rise
       as PageMap.pin_cancels says, by one at the holder for a failed pin
       and nowhere for the others. The counts are not checked for a pin of
       a page pinned elsewhere, where the interface does not say which bank
       refuses it, nor for a refusal for table space, whose homing swap may
       be cancelled in the same window. The maps are synced every four pins
       (with the trigger enables cleared for the wait when the triggers
       run) and after a refusal for table space, every line is read back,
       BANK_MIGRATIONS rises by at least two per pin that moved a page since
       the clk reset, and every request to the two pages of a pin, taken
       while the pin ran, is answered within 300 cycles
     -
   * - test_random_migration (test_mig_random_triggers, seed 4, and
       test_mig_random_triggers_more_seeds, seed 5, in make test-long)
     - random traffic with backpressure and the triggers on (T1 = 2, T2 = 4,
       rate cap 32 to start); twelve periods of 200 to 700 cycles, each
       ending with a write of THRESH, CTRL (enable on or off, trigger enables
       mixed) or RATE_CAP (1 to 2,000), or every fourth one with the enable
       cleared, STATUS bit 1 awaited low, and the maps read back and closed;
       BANK_MIGRATIONS never goes back, at least one swap runs, and every
       line reads back
     -
   * - test_command_after_failed_pin (test_mig_after_failed_pin)
     - a page pinned in bank 2 is pinned to bank 3, which must fail with
       cause 3, and at once unpinned or another page pinned to bank 0,
       eight times with the gap growing by 3 cycles; the second command
       must end with DONE, PIN_STATUS must read the same 300 cycles later,
       and the lines read back
     -
   * - test_clk_reset_mid_swap (test_mig_resets)
     - clk reset 10 to 250 cycles after a PIN_CMD write, twice, under
       traffic; PIN_STATUS gives PSLVERR and zero during reset, and
       PIN_STATUS, MAP_RESULT and PIN_PAGE read 0 after it; every page seen
       moved answers its own frame, unpinned;
       the next pin completes and every line reads back memory's value
     -
   * - test_pclk_reset_during_pin (test_mig_resets)
     - pclk reset during a PIN_STATUS read while a pin runs under traffic;
       the pin still ends with DONE in the page's new bank, and PIN_PAGE
       keeps its value
     -
   * - test_clk_reset_mid_stream (test_mig_reset_mid_stream)
     - all 64 lines of a page of bank 0 are stored (a third left in L1s),
       and the page is pinned to the far bank under traffic; clk is reset
       0 to 7 cycles after bank 0's mover has sent its first MIG flit, and
       in a second round after 16 to 47 flits. After each reset every map
       is identity and the page reads memory's values, then the same pin
       must end with DONE and raise BANK_MIGRATIONS at both banks, and
       every line of the page and of the traffic reads back
     -
   * - test_pin_beside_locked_swap (test_mig_pin_beside_lock)
     - with CTRL 0xB and no backpressure, a store from cluster 0 fires the
       solo trigger of a page of bank 2 or 3; once the swap has locked its
       source and a bank of cluster 0, a page living in that destination is
       pinned to the other bank of cluster 1 (every third round to the
       swap's source); the outcome must be one the model allows with a
       busy pair, and every line the rounds stored reads back
     -
   * - test_unpin_beside_locked_swap (test_mig_unpin_beside_lock)
     - as above, with a page pinned in place in each of banks 0 and 1; the
       one in the triggered swap's destination is unpinned while the swap
       holds that bank locked, in odd rounds right after a pin of another
       page refused for the busy pair, and the unpin must end with DONE
     -
   * - test_disjoint_swaps (test_top_disjoint_swaps, 8 banks)
     - cluster 0 stores to and reads pages of cluster 1's banks, and the
       last cluster those of the second-last, with the solo trigger at
       T1 = 1 and a rate cap of 1; two swaps, one in each group of banks,
       must hold their locks in the same cycle, pages of both groups must
       move, and every line reads back
     -
   * - test_swap_latency (test_mig_latency)
     - a page of bank 0, all 64 lines clean in the L2, pinned to the
       farthest bank, whose frame choice gives an empty frame, under the
       traffic of Swap latency measurement (below)
     -
   * - test_r1_farthest_pair (test_mig_latency)
     - as above with half the page dirty, and the destination's counter
       table filled first, so that the page takes a frame that holds
       another page and both pages move
     - R1
   * - test_r3_sixteen_parked (test_mig_latency)
     - as test_swap_latency with the page read by every core, 0.2 reads
       per cycle in all, and 16 divided by the cores, plus one, outstanding
       per core, so that 16 requests wait on the locked frame; the test
       fails unless 16 were outstanding at once
     - R3
   * - test_one_bank_sixteen_parked (test_mig_latency)
     - a one-bank swap with 16 requests waiting: the setup of every pass
       pins the page away and back into another frame of its own home,
       unpins it, and pins seven pages of its forward set in place; the
       pin in place of an eighth page must then fail with cause 4 and send
       the page home to its own frame by a homing swap inside bank 0, which
       a page query afterwards confirms. A pin of a page to the bank that
       holds it only sets the pin bit, so a homing swap is the only one-bank
       swap the ports can start
     -
   * - test_one_bank_full_frames (test_mig_latency, 4 banks only)
     - as test_one_bank_sixteen_parked, but the far bank's counter table is
       filled first, so that the page's first pin leaves another page in
       its own frame, and the warm-up reads all 64 lines of that page too.
       The homing swap then exchanges two full frames, 192 engine
       operations; the setup fails if the frame is empty
     - E2, D4
   * - test_r10_pinned_not_homed (test_mig_tables)
     - a page pinned away from home, then fifteen pages of the same home
       and forward set pinned and unpinned, which forces homing swaps; the
       first page keeps its frame and pin after every step; with eight
       pinned mappings in the set the next pin fails with cause 4
     - R10
   * - test_r12_inverse_set_full (test_mig_tables_inverse_full)
     - REMAP_ENTRIES + 8 pages from the other banks pinned into one bank and
       unpinned, so an inverse set must fill; a pin refused with cause 4 is
       retried after the homing swap and must then end with DONE, three
       retries at most
     - R12
   * - test_homing_skips_remote_pin (test_mig_homing_remote_pin)
     - a page of bank 2 is pinned into the own frame of a page Q of bank 0,
       whose counter entry is the least recently used of a full counter
       table, so the pin takes that frame; nine more pages of Q's forward
       set are then pinned away and unpinned, which fills the forward set
       and the inverse set of frame Q. Every pin refused with cause 4 must
       succeed on a later try, the pinned page keeps frame Q, Q is not sent
       home and another page of the set comes home. BANK_CANCELS is
       recorded and not checked, because it also counts refused permits
     - R10

The cover point top.pin.outcome counts every pin command of these tests by
its outcome: a move, a pin in place, an unpin, or a failure by cause. The
swap error tests and the tests of Inverse parity, cancel, one-bank swap and
reset tests sample it too.

Before a pin of test_random_pins, test_cancel_failed_pin or
test_remap_parity_at_pin_start, the model names the outcomes the pin may
have (PageMap.pin_outcomes). Without triggers it names exactly one in every
case that these tests reach. That is DONE, cause 3 for a page pinned in
another bank, cause 2 when every counter entry of the destination is
pinned, or cause 6 for a page whose forward entry was made to fail parity
before the pin. Three cases still allow a set.

* With the triggers on (seed 3), any pin may also fail with cause 1,
  because a triggered swap can take a bank of the pair in any cycle, and no
  register read before the pin tells whether one will start before the pin
  asks for its permit. The maps are not exact there either, so cause 4 is
  allowed as well.
* Once a table that the pin adds a key to holds 8 live entries (7 for a
  forward table, which can get two keys), DONE and cause 4 are both
  allowed, because the index of a remap table set is not part of the
  interface specification.
* When every counter entry of the destination may be valid (it holds 16
  accessed pages per page set), the frame choice can fall on a page set
  whose entries are all pinned, so DONE and cause 2 are both allowed where
  some page sets are full of pins and others are not.

After a refusal for table space without triggers, the test waits 300 cycles
and syncs the maps, so that the homing swap of the named victim is over and
the next prediction is exact again.

Forward sets are indexed by the page bits just above the bank bits
(FWD_TAG_W in zl2_defs.vh). The R10 test takes pages that agree in the 16
bits above the bank bits, so they share one set at every table size.

Measured figures go to figures_<test>.json in the entry's folder under the
build (build/sim/mig_b4_64k/<entry>/ by default). random_pins_seed<n> gives
the pin outcomes, how many pins had one outcome or a set predicted, and the
longest service time of a request to a page while it was swapped. The
latency figures are described below.

Swap latency measurement
------------------------

Every latency test measures a swap the same way. We run the same planned
traffic three times from reset, once with the swap and twice without it,
and compare the pass with the swap with a pass without it request by
request. A few bench probes of internal signals count the load and time the
swap's steps. They only observe, and every bound is checked at the ports
against the reference model.

Traffic
~~~~~~~

Every core gets its own schedule of loads and stores, each at a planned
cycle from the start of the traffic, drawn once from the test's seed
(dv/model/traffic.py). The schedule is open loop. A request is handed to its
core at its planned cycle whatever happened to earlier ones, and waits only
while its core has fewer than two free tags or has a request or writeback
outstanding on that line. The cores of a cluster share one request channel,
so a request handed over while s_req_ready is low waits in the cluster's
queue and goes when the port takes it. The port wait runs from the hand-over
to the port handshake, and the time a request waits for its core before the
hand-over is reported apart as the core wait. The L1 models keep no line. A
clean line is dropped as soon as its data arrives and a dirty one is written
back, so every request reaches the L2 and every store adds a writeback.

Each bank of the swapping pair has six traffic pages and every other bank
two, with 16 random lines of each page in use. Half of the requests are
stores, and a quarter go instead to lines that no request has used before,
so they miss. The rate per bank is set from a target number of lane-D picks
per cycle, 0.5 at the test load, 0.8 at the high load and 0.05 on banks
outside the pair. The plan counts one pick for a load, three for a store
(the request, the writeback and the tracker pass of its data) and two more
for a miss (the fill and a tracker pass). A request that meets a busy line
is picked again, so the measured load can differ from the plan.

The page being swapped has its own schedule. Every core asks for one of its
64 lines with a fixed probability per cycle, 0.08 requests per cycle in all
(0.2 in the two tests with 16 waiting), and a request to the page is
dropped, not delayed, when its core already has its limit of them
outstanding (two, or 16 divided by the cores plus one). The page's requests
therefore never hold the tags that other requests need. Drops are counted.

Load and saturation
~~~~~~~~~~~~~~~~~~~

The load of a bank is the share of cycles in which stage A of its tag
pipeline picks a lane-D operation of any kind: a core request, completion
ack, writeback, snoop answer or maintenance command from an ingress slot, a
tracker pass, a fill, a replay or a repair. A probe counts these picks over
the traffic of a pass without the swap, and lane E's picks beside them. The
passes must measure the swap below saturation. At the test load the test
fails unless the pass without the swap keeps the first four figures below
within their limits, and the pass with a two-bank swap keeps the last.

.. list-table::
   :header-rows: 1

   * - figure
     - limit
   * - lane-D load of each bank of the pair
     - 0.40 to 0.60
   * - cycles with rvalid and rready on each bridge's AXI R channel
     - at most half
   * - MSHR entries in use, mean over the pass, in each bank
     - at most half (8 of 16)
   * - port wait, mean over every request
     - at most 3 cycles
   * - DAT slots on each data ring link that carries the swap's MIG flits,
       from the PIN_CMD write to the STATUS read
     - at most a third

The last limit is the share of the lock budget (architecture description,
Budgets). The figures also give the port load, which counts one operation
per request taken at a port, one per fill and one per writeback's data. It
cannot see the tracker passes of completions and snoop answers, so it is
lower than the lane-D count.

Passes
~~~~~~

Each pass starts with a clk reset of ten cycles at the same phase of pclk
(the two clocks line up every 130 ns), with the bench's random state set
back to the test's seed. It then runs the same setup and warm-up: the pins
of its setup if any, a write of PIN_PAGE, and a load of every traffic line
and every line of the page (with the fillers of the destination's counter
table in test_r1_farthest_pair), after which every L1 line is dropped.
Before the first pass the test runs the setup and warm-up once without
traffic, because a pass run straight after the power-on reset is not
identical to the same pass run after another one (doc/known_issues.rst,
Targets). The pass with the swap writes PIN_CMD 200 cycles into the
traffic, polls PIN_STATUS until BUSY falls and then STATUS until bit 1
reads low, and stops the traffic 100 cycles after that read. The two passes
without the swap run the same traffic to the same cycle. They must agree
cycle for cycle in every request's issue, handshake and answer, counted
from the traffic start, and in its path. The pass with the swap must agree
with them in the handshake of every request taken before the PIN_CMD write
and in the answer of every request answered before it. The test fails
otherwise.

Comparison
~~~~~~~~~~

A request belongs to the swap when the port takes it between the start of
the PIN_CMD write and the STATUS read that shows bit 1 low. The permit is
released after the unlock and the handoff of the parked requests
(architecture description, Migration, step 6), so the read falls after the
swap. A handed-over request may still replay at the partner after the read.
It arrived earlier and is compared. For the homing swap, which starts after
its refused pin has ended, bit 1 must first be seen high.

Serve time is counted from the cluster port handshake to the first rdat
beat. Requests to the swapped pages (the page, and the page that held its
new frame) must be served within 300 cycles. A request to another page whose
bank in the pass without the swap is one of the pair is compared with the
same request of that pass. When both took the same path (both a hit or both
a miss, the model marking a miss when an AXI read of the line was seen
while it was outstanding), its gain is the difference of the two serve
times and must be at most 8 cycles. A request that hit without the swap and
missed with it went to a line that the swap evicted. These are counted,
their longest serve time is reported, and they are not held to the 8-cycle
bound. Writebacks are answered on rsp and are not timed.

The gains are also given per bank of the pair for requests taken before
the bank's lock, under the lock and after the last unlock. After the
commit the swapped page's own requests go to the destination and leave the
source, which the pass without the swap does not see, so the gains after
the unlock include that move of load as well as the swap's own cost.

Every pass checks every answer, AXI write and L1 state against the model.
The swap pass also reads back every fourth line of the page, and checks the
page maps and BANK_MIGRATIONS afterwards. The same three passes then run at
the high load, and their figures are reported with no bound or limit. An
entry that fails only on the two bounds raises LatencyMiss, which is what
its expected-failure marker takes, so a failure of any other check fails
the entry.

Swap phases
~~~~~~~~~~~

In the pass with the swap, probes of each bank of the pair record the
events below in cycles from the PIN_CMD write. The table of dv/top/bench.py
(PROBES) holds every probed path, and zl2_top_bench.vlt makes those signals
public.

.. list-table::
   :header-rows: 1

   * - event
     - seen at
   * - permit asked, granted and released
     - arb_req_valid, arb_rsp_valid and arb_rsp_ok, arb_release in zl2_top
   * - start and end of XF_SCAN, XF_RESERVE, XF_LOCK (its end is the end
       of the settle), XF_STREAM and XF_UNLOCK
     - the command and done ports of zl2_mig_xfer
   * - end of the drain, and the last cycle in which a tracker entry or an
       eviction entry held a line of a locked frame
     - xf_drained of zl2_mig_xfer, trk_frame_busy and ev_frame_busy of
       zl2_tagdir
   * - lock and unlock
     - lock_valid of zl2_mig_xfer
   * - first and last lane-E pick of the stream
     - le_take of zl2_tagdir_sched
   * - first and last MIG flit of each sub-operation sent and received by
       the mover and by the swap engine (the last MIG_LINE received, the
       handoffs, the table and lock messages)
     - the MIG ports of zl2_mig_xfer and zl2_mig
   * - parked requests, first and last replay
     - park_valid and park_ready of zl2_mig_xfer, eng_take of
       zl2_tagdir_sched

While XF_STREAM runs, every cycle of each bank is sorted. Lane E picks, or
an operation is offered and not picked, or operations are queued but none
fits, or nothing is queued. An offered operation that is not picked is put
down to the first rule of the pick that fails, in this order: the write
buffer lacks room for three (le_wbuf_room low), demand holds lane E (a
replay pick, or a demand source held back by a lane-E write), and the
holding register or repair backlog is busy (le_room low). A queued
operation that is not offered lost its cycle to the sub-bank of the lane-D
pick or of a stage B write, or needs the shared ports beside a lane-D pick,
and is counted as sub-bank or ports. A cycle with nothing queued is put
down to the mover: eight
operations outstanding, a retry waiting, no send credit while its own
sequence runs, or no line at the head of the receive window. Retry answers
are counted by operation. The lock time of each bank is split into the
settle, the wait for the first lane-E pick, the stream, the end of the
stream, the wait for the unlock and the unlock itself, and the longest of
these is named. The drain runs beside these phases and is given apart. Each data ring link that carries the swap's MIG flits is
also sampled from the PIN_CMD write to the STATUS read, and its DAT flits
are split into those from or to a bank of the pair and those in transit.

The figures go to figures_<test>.json in the entry's folder under the
build, with the phase table as text, and the pytest entry prints them. With
ZL2_LATENCY_DUMP=1 every request of the swap pass and of the first pass
without it also goes to passes_<test>_<load>.json.

.. code-block:: sh

   python3 -m pytest -n 2 -s dv/top/test_top_mig.py -k test_mig_latency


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

The counter checks read BANK_CANCELS after every access. A solo trigger
with the enable clear is refused by the arbiter, and at four banks every
sharer trigger is cancelled by placement, because the page's bank is always
among the four candidates, so both count there and the exact access at which
a trigger fires can be seen.

.. list-table::
   :header-rows: 1
   :widths: 22 54

   * - test (entry)
     - what it checks
   * - test_disabled_no_move (test_trigger_path)
     - with CTRL 0xE the solo trigger fires and the arbiter refuses the
       request; BANK_CANCELS of bank 2 rises, STATUS bit 1 stays low,
       BANK_MIGRATIONS stays 0, MAP_QUERY gives the page's own frame and
       the data reads back unchanged
   * - test_solo_trigger_asks_permit (test_trigger_path)
     - with CTRL 0xF the same reads make the swap engine ask for a permit,
       which STATUS bit 1 shows within 40 loads
   * - test_thresholds_mid_traffic (test_trigger_thresholds)
     - cores 0 and 2 share a page with only the sharer trigger enabled, so
       placement cancels every trigger at four banks; THRESH is rewritten
       during the traffic: T1 = 0 gives no cancellation, T1 = 63 with T2 = 0
       gives cancellations at the page's bank only, T2 = 255 stops them; no
       migration and the data read back
   * - test_solo_trigger_moves_page (test_trigger_move)
     - with CTRL 0xF the page must move to bank 0 or 1, as MAP_QUERY and
       BANK_MIGRATIONS of both banks show, with its data unchanged from
       cores of both clusters
   * - test_solo_threshold (test_trigger_solo_threshold)
     - solo trigger only, enable clear: cluster 1 reads a page at its own
       bank 2 once, then cluster 0 reads it one line load at a time, and
       BANK_CANCELS of bank 2 is read after each. At T1 = 2 and T1 = 5 it
       must stay on reads 1 to T1 and rise by one on reads T1 + 1 and
       T1 + 2 (the gap reaches T1, and one above). A page with one remote
       sharer fires on the first remote read, and local reads of a page at
       bank 0 never count; no migration, no page moves
   * - test_sharer_threshold (test_trigger_thresholds)
     - sharer trigger only, T1 = 63: cluster 1 reads a page at bank 2, then
       cluster 0 joins and reads on; at T2 = 3 (enable clear) and T2 = 6
       (enable set) BANK_CANCELS of bank 2 must stay on cluster 0's reads 1
       to T2 + 1 and rise by one on reads T2 + 2 and T2 + 3. At four banks
       every bank is a candidate, so this is the cancellation for a page
       whose bank is among the candidates: STATUS bit 1 stays low,
       BANK_MIGRATIONS stays 0 and the page keeps its frame
   * - test_least_loaded_choice (test_trigger_move)
     - solo trigger with the enable set: a page at bank 2 or 3 that cluster
       0 reads must move to bank 0 with both loads equal (a tie goes to the
       even bank), to bank 1 after three more pages have counter entries at
       bank 0, and to bank 0 after six more at bank 1; data read back from
       cluster 0
   * - test_pinned_pages_stay (test_trigger_pinned)
     - a page pinned in place at bank 2 and read by cluster 0 raises no
       BANK_CANCELS with the enable clear and does not move with it set;
       with bank 0's 16 counter entries given to 16 pages and 15 of them
       pinned in place, a pin into bank 0 must take the one unpinned page's
       frame, and the next pin into bank 0 must fail with cause 2 (no
       frame); the pinned pages keep their frames and every line reads back

The migration-pays-off measurement, ``make perf-migration``
(dv/top/test_perf_migration.py), runs the migration build (8 banks of 256
KiB) twice with the same seed, once with CTRL 0xE and once with 0xF. Every
core keeps four private pages at random home banks and shares eight pages
with all others, and 80 percent of its accesses go to its private pages.
After 100,000 cycles it reads BANK_LOCAL_HITS and BANK_REMOTE_HITS of every
bank and prints the local share of both runs. The local share with
migration must be at least 75 percent. Each run also prints the share of the
second half, the swaps, the cancellations, the permits that the migration
arbiter refused (counted on its answer wires, which the bench reads in
zl2_top) and the simulated cycles per second. Then it stops the traffic and
drains the L1 models, so every answer is still checked against the model.
ZL2_PERF_HINTS sets a rate of TLB-fill hints for each core's own pages, which
is 0 by default, and ZL2_PERF_CYCLES the length.

The model is built with only zl2_top public (dv/top/zl2_top_public.vlt)
instead of the runner's --public-flat-rw, and with functions cut at 1,000
statements. On this version, whose map broadcasts install the moved pages
in the remap caches, ``make perf-migration`` with seed 41 gives a local
share of 82.0 percent with migration and 30.7 percent without
(doc/known_issues.rst, Targets). The bench runs at about 100 to 300 cycles
per second, depending on the load from other jobs, so each run of 100,000
cycles takes 6 to 16 minutes.

Maintenance tests
-----------------

These tests drive MAINT_ADDR_LO, MAINT_ADDR_HI and MAINT_CMD through the APB
port, poll MAINT_STATUS until BUSY falls and then check the command's outcome
against the model: the flags and cause in MAINT_STATUS, IRQ_STATUS bits 5
and 7 with irq under IRQ_ENABLE, ERR_INFO and ERR_ADDR, the snoops the L1
models received, the AXI traffic of the line during the command, what memory
holds afterwards and whether a later load finds the line in the L2 (no AXI
read) or not (exactly one). They are in dv/top/zl2_maint_tests.py, with the
helpers in dv/top/maint.py and pytest entries in dv/top/test_top_maint.py.
Every entry reuses the test_top_small model (4 banks of 64 KiB, RING_DATA_W
512), so ``make test`` builds it once.

Each line under test sits alone in its set of its bank, so a command by set
and way can find it as the interface specification allows: the command is
sent to ways 0, 1, 2 and so on of the line's set (from the address mapping of
the architecture description, with the page's frame from the model's page
maps), and every way before the line's must end with DONE and FOUND clear,
make no port traffic and still set IRQ_STATUS bit 7. The set of a line that
was never read is tried in all 16 ways.

The model adds three things for these tests. It keeps a poisoned set, whose
lines must be read with m_rdat_err and may be written to memory only as they
are (differing from the latest value in no more bits than were flipped). It
notes whether any copy of a line may be dirty (a writeback or dirty snoop
data since the last AXI write), which decides WRITTEN: the flag must be set
when the latest value differs from memory and may be set only when some copy
may be dirty. While a command runs on a line, an AXI write of it is allowed
beside S copies (a clean keeps them), but never while a core owns the line.

Errors are placed in a bank's arrays as the bank and remap benches do it. A
data error flips two bits (or one) of the first 72-bit code word in every way
of the line's set, which only the line's own way notices. A tag parity error
flips one tag bit of the way whose valid entry holds the line's frame, and
the test fails if no such entry is there. A forward table error flips one bit
of each of the eight entries of the row that holds the page's forward set.

The line states are: absent (never read), l2_clean (read and dropped),
l2_dirty (stored and written back), E, M, S3 (three readers in both
clusters), S3_dirty (written back, then three readers) and M_dirty (written
back, then stored again by another core).

.. list-table::
   :header-rows: 1
   :widths: 22 54

   * - test (entry)
     - what it checks
   * - test_clean, test_invalidate, test_flush (test_maint_commands)
     - each operation by address and by set and way on a line in each state;
       FOUND clear and nothing touched for an absent line. A clean snoops E
       and M holders down to S and sends no invalidate, every holder keeps
       S, memory holds the latest value, WRITTEN follows the rule above,
       a second clean finds the line and writes nothing, and a later load
       from another core hits. An invalidate sends every holder an
       invalidate, writes nothing, and the next load reads memory's old
       value. A flush invalidates every holder, leaves the latest value in
       memory and the line out of the L2. IRQ_STATUS holds bit 7 alone, irq
       follows it, and ERR_INFO stays empty
   * - test_poisoned (test_maint_errors)
     - a dirty line with a double-bit error is read by a core (m_rdat_err,
       BANK_ECC_UNCORRECTABLE +1, bit 0, ERR_INFO cause 0 with the bank and
       the line). Then by address and by set and way: a clean reports
       POISONED, writes nothing and leaves the line poisoned; an invalidate
       reports POISONED, writes nothing, sets bit 5 and logs cause 5 with the
       line, and the next load reads memory; a flush does the same but
       writes the line as it is. A clean and a flush of a dirty line whose
       error they find themselves end with ERROR cause 1, count in
       BANK_ECC_UNCORRECTABLE and log cause 0; the flush still writes the
       line and removes it, the clean leaves it poisoned
   * - test_errors (test_maint_errors)
     - a flush whose AXI write gets SLVERR ends with ERROR cause 4, sets bit
       4 and logs cause 4 with the bridge and the line; a flush of a line in
       a set with a tag parity error ends with ERROR cause 2, touches
       nothing, sets bit 1, logs cause 1 with the bank and raises
       BANK_STATUS bit 1
   * - test_remap_parity (test_maint_remap_parity)
     - a clean by address of a dirty line whose page (pinned in place, so
       it has a forward entry) has its forward set fail parity at the OS
       home bank ends with ERROR cause 3 and touches nothing; BANK_PARITY
       +1, bits 2 and 7, ERR_INFO cause 2 with the bank, and BANK_STATUS
       bit 1
   * - test_registers_and_busy (test_maint_control)
     - MAINT_ADDR field masks, MAINT_STATUS 0 after reset, MAINT_CMD with
       operation 0 refused with PSLVERR and starting nothing, a flush held on
       its AXI write response reads BUSY and refuses two more commands with
       PSLVERR, bit 7 with irq masked and then unmasked, and bank and set
       bits above the build's fields ignored
   * - test_pclk_reset (test_maint_control)
     - a flush by address and one by set and way held on the write
       response, presetn falling during a MAINT_STATUS read; the response is
       released during the reset, and the first read after presetn rises
       must show the finished flush; MAINT_ADDR_LO keeps its value
   * - test_clk_reset (test_maint_control)
     - a clk reset while a flush waits for its write response; MAINT_STATUS
       reads 0 with PSLVERR during the reset and 0 afterwards, MAINT_ADDR and
       IRQ_STATUS read 0, the same address is then not found and a new
       flush works
   * - test_traffic (test_maint_traffic)
     - 32 cleans and flushes on lines that random traffic of all four cores
       keeps loading, storing and evicting, half by address and half by set
       and way at a random way of such a line's set (where any line may be
       written meanwhile); every event of the traffic and the commands is
       checked by the model, and every line reads back its latest value
   * - test_invalidate_traffic (test_maint_invalidate_traffic)
     - 14 invalidates, by address and by set and way, of lines in seven
       states (clean or dirty in the L2, E, M, shared by three cores over a
       clean or a dirty L2 copy, M over a dirty L2 copy) while random loads
       and stores of all four cores run on other sets of the same pages. Each
       line is alone in its set and the traffic never stores to it or
       evicts on its own. Every command must end with DONE and FOUND and
       without WRITTEN or any AXI write, invalidate every L1 copy, set only
       IRQ_STATUS bit 7, and leave the line out of the L2 (the next load
       reads memory once and gets memory's old value), and every line
       reads back at the end
   * - test_moved_page (test_maint_moved_page)
     - a page with lines in six states is pinned to a bank of the other
       cluster; then clean, flush and invalidate by address and by set and
       way (in the new bank, at the set of the new frame) as in
       test_maint_commands, and a flush of a poisoned line of the page,
       logged with the bank that holds it
   * - test_during_swap (test_maint_moved_page)
     - a flush, a clean and an invalidate by address written one APB access
       after the PIN_CMD that swaps the line's page to another bank; the pin
       must end with DONE, the command as in test_maint_commands, and every
       line of the page reads back
   * - test_setway_across_swap (test_maint_moved_page)
     - a flush by set and way of a dirty line written at twelve delays
       around the moment a pin of its page changes the tables, on lines that
       move late in the lock. A command whose probes ran before the lock
       must act on the line wherever the swap took it, and at least one
       command must have followed the line across the table change
   * - test_setway_during_lock (test_maint_setway_during_lock)
     - the same on lines that move early in the lock, so that the probes
       meet the locked frame, and every command must act on its line
   * - test_setway_ops_during_lock (test_maint_setway_ops_during_lock)
     - the same with cleans and invalidates, alternately, in eight rounds.
       A clean must write the line and leave it in the L2 at its new frame
       (the next load hits), and an invalidate must drop it without a write
       (the next load reads memory's old value)

.. code-block:: sh

   python3 -m pytest -q -n 2 dv/top/test_top_maint.py dv/top/test_top_counters.py

Counter and interrupt tests
---------------------------

These tests predict the exact change of each BANK counter from the traffic
they drive, and check each IRQ_STATUS cause under IRQ_ENABLE and the first
error capture of ERR_INFO. They are in dv/top/zl2_counter_tests.py with
pytest entries in dv/top/test_top_counters.py, on the same model. Requests
run one at a time, so each one is exactly a hit or a miss: the model calls a
request a miss when an AXI read of its line was seen while it was
outstanding, local when the requesting core sits at the stop of the page's
live bank, and counts writebacks in neither.

.. list-table::
   :header-rows: 1
   :widths: 22 54

   * - test (entry)
     - what it checks
   * - test_hit_miss_counts (test_counters)
     - a miss, local and remote read hits, an upgrade grant, a read unique
       hit and a writeback to one line, then 160 random loads, stores and
       evictions from all cores over 36 lines; the change of every counter
       of every bank equals the model's count (triggers off, so the others
       stay 0)
   * - test_ecc_corrected (test_counters)
     - a single-bit error read twice counts once in BANK_ECC_CORRECTED with
       scrub on correct and twice without, the reads count as hits, and
       nothing is raised or logged
   * - test_ecc_clean_line (test_counter_ecc)
     - a double-bit error on a clean line held in S invalidates the holders,
       refetches the line once without m_rdat_err, counts once in
       BANK_ECC_UNCORRECTABLE, sets bit 0 and logs cause 0 with the bank and
       the line
   * - test_ecc_dirty_line (test_counters)
     - a double-bit error on a dirty line poisons it: one count in
       BANK_ECC_UNCORRECTABLE, no miss, bit 0 and cause 0 logged, and every
       read returns m_rdat_err
   * - test_irq_causes (test_counters)
     - an AXI read error with every cause masked (irq low), then an ECC error:
       IRQ_STATUS holds bits 3 and 0, ERR_INFO and ERR_ADDR keep the first;
       irq against five IRQ_ENABLE values; clearing bit 0 leaves bit 3 and
       ERR_INFO; after ERR_INFO is cleared a tag parity error is captured
       (bank, cause 1), counts once in BANK_PARITY and raises BANK_STATUS bit
       1; a failed pin sets bit 6, masked and then unmasked
   * - test_cancel_counts (test_counters)
     - only the sharer trigger enabled (T1 63, T2 3), cluster 1 and then
       cluster 0 read a page homed at bank 2, one access at a time; the
       model applies the counter entry rules of the architecture description
       to every access and counts the remote accesses that meet the sharer
       trigger, each of which placement cancels at four banks. BANK_CANCELS
       of bank 2 must rise by exactly that count (13), the other banks' by 0
   * - test_migration_counts (test_counter_migrations)
     - a pin in place and an unpin leave BANK_MIGRATIONS as it was; a pin
       that moves a page from bank 1 to bank 3 adds one at both and nothing
       elsewhere; the page's data reads back

BANK_CANCELS for a refused permit and for a failed pin, and a parity error
in an inverse entry met by a command by set and way, are checked in the
tests of the next section.

Inverse parity, cancel, one-bank swap and reset tests
------------------------------------------------------

These tests close cases that the other top tests leave open. They are in
dv/top/zl2_gap_tests.py with pytest entries in dv/top/test_top_gaps.py, on
the four-bank model of test_top_small. An inverse-table error is placed in
the rows that the pin of its page wrote, found by comparing the bank's
inverse RAM before and after the pin, so the test needs no index function
of the table. Every expected count, cause and flag comes from the interface
specification and the model.

.. list-table::
   :header-rows: 1
   :widths: 22 54

   * - test (entry)
     - what it checks
   * - test_setway_inverse_parity (test_gap_inverse_parity)
     - a dirty line of a page pinned to the far bank, cleaned by set and way
       after its frame's inverse rows are flipped: ERROR cause 3, no snoop
       and no AXI write of the line, BANK_PARITY +1 at that bank only,
       IRQ_STATUS bits 2 and 7, ERR_INFO cause 2 from that bank, and memory
       still without the line's latest value
   * - test_inverse_parity_in_swap (test_gap_inverse_parity)
     - a page pinned away and unpinned is pinned to a third bank, and its
       frame's inverse rows are flipped as the PIN_CMD write completes: the
       pin fails with cause 4 or 6, BANK_PARITY +1 and BANK_CANCELS +1 at
       the holder only, BANK_MIGRATIONS unchanged, IRQ_STATUS bits 2 and 6,
       ERR_INFO cause 2 from the holder
   * - test_inverse_parity_after_lock (test_gap_inverse_parity)
     - a page pinned away and unpinned is pinned to the far bank, and its
       frame's inverse rows are flipped once both frames stream: the pin
       ends DONE, the partner page answers the page's old frame and the page
       its new one, pinned; every counter moves as for a plain swap except
       BANK_PARITY of the holder, which may rise by one (the specification
       does not say whether the commit finds the error); every line but the
       partner's reads back
   * - test_remap_parity_at_pin_start (test_gap_inverse_parity)
     - a page pinned to the far bank and unpinned keeps its forward entry,
       whose row at the home bank is then flipped, and the page is pinned
       to a third bank: the pin must end with the outcome the model gives
       (FAILED, cause 6), BANK_PARITY +1 at the home only, BANK_CANCELS and
       BANK_MIGRATIONS unchanged everywhere (the pin never asks for a
       swap), IRQ_STATUS bits 2 and 6, ERR_INFO cause 2 from the home, and
       a later MAP_QUERY of the page shows the parity flag
   * - test_cancel_refused_permit (test_gap_cancels)
     - a pin starts a swap, RATE_CAP is 0xFFFF and the enable is set;
       cluster 1 reads a page of bank 2 once and cluster 0 then reads it
       T1 + 2 times (T1 = 3). Every trigger that the model's counter entry
       fires is refused its permit, so BANK_CANCELS of bank 2 must rise by
       one at each such read (0, 0, 0, 0, 1, 1) and nowhere else, and
       BANK_MIGRATIONS stays
   * - test_cancel_failed_pin (test_gap_cancels)
     - 16 pages of bank 0 take its 16 counter entries and are pinned in
       place (no count anywhere); the model must then predict cause 2
       alone for a pin of a bank-3 page into bank 0, which must fail so and
       count +1 in BANK_CANCELS of bank 3 only; data read back
   * - test_homing_swap_ecc (test_gap_homing_errors)
     - a page of bank 0 is pinned away, unpinned, pinned back into another
       frame of bank 0 and unpinned, and seven pages of its forward set are
       pinned away, so the next pin into the set fails with cause 4 and the
       page's homing swap exchanges two frames of bank 0. Once that frame
       streams, a single-bit error is placed in a dirty line and double-bit
       errors in a dirty and a clean line: the page ends in its own frame,
       BANK_MIGRATIONS +1, BANK_ECC_CORRECTED +1 and BANK_ECC_UNCORRECTABLE
       +2 at bank 0 only, IRQ_STATUS bit 0, ERR_INFO cause 0 from bank 0 at
       one of the two lines, the dirty line reads back with m_rdat_err, the
       clean one without it after one AXI read, and every other line with
       its latest value
   * - test_homing_swap_tag_parity (test_gap_homing_errors)
     - the same swap with a tag bit flipped in a line of the streaming
       frame: BANK_PARITY +1 and BANK_STATUS bit 1 at bank 0 only,
       IRQ_STATUS bit 1, ERR_INFO cause 1 from bank 0, a read of the line
       gets m_rdat_err, and the other lines read back
   * - test_demand_read_uncorrectable_in_swap (test_gap_swap_read_error)
     - a load of a dirty line of the page being pinned is issued once both
       frames stream and is parked; two bits of the line are flipped in the
       destination after its install there, before the load is answered:
       the pin ends DONE, the load and a later one get m_rdat_err,
       BANK_ECC_UNCORRECTABLE +1 at the destination only, IRQ_STATUS bit 0,
       ERR_INFO cause 0 from the destination with the line's PA
   * - test_clk_reset_alone (test_gap_resets, and
       test_gap_resets_migration_build in make test-long)
     - random traffic with the triggers on (T1 2, T2 4, rate cap 48), a pin
       and a flush by address running; rst_n alone falls 10 to 120 cycles
       after the flush is written. During the reset PIN_STATUS, MAINT_STATUS
       and a counter read 0 with PSLVERR. A load presented through the
       reset must be taken in the cycle the cluster ports first show ready.
       Afterwards every read-write register is at its reset value,
       PIN_STATUS, MAINT_STATUS, MAP_RESULT, IRQ_STATUS and ERR_INFO read 0,
       STATUS reads INIT_DONE alone, every counter reads 0 (the hit and miss
       counters at most 1, for the first load), every page answers its own
       frame, and new traffic reads back memory's data
   * - test_pclk_reset_alone (test_gap_resets, and
       test_gap_resets_migration_build in make test-long)
     - the same traffic, pin and flush; presetn alone falls during an APB
       read of MAINT_STATUS and is held 12 pclk cycles. The first access
       after presetn rises reads THRESH as written before; cluster requests
       were taken during the reset; the flush ends without ERROR and sets
       IRQ_STATUS bit 7; the pin ends DONE or with a cause the model allows;
       CTRL, RATE_CAP, IRQ_ENABLE and PIN_PAGE keep their values;
       BANK_MIGRATIONS never goes back; the maps close and every line reads
       back
   * - test_reset_repeats_power_on (test_gap_reset_power_on)
     - the same one-core traffic to 20 lines of one set of bank 2, run right
       after power-on and again after a clk reset, gives the same port
       events (cluster requests and answers, snoops, AXI reads and writes)
       at the same cycles, counted from the first request taken.
       ZL2_PROBE_TRAFFIC and ZL2_PROBE_WARM choose other traffic and what
       runs between the two
   * - test_reset_repeats_power_on (test_gap_reset_power_on_busy)
     - the same with every core running a fixed list of loads and stores
       at once, and between the runs random traffic with backpressure on
       every channel, TLB-fill hints, the triggers on (so swaps run) and a
       pin, after which the quiet options are restored

test_homing_swap_ecc and test_homing_swap_tag_parity reach the one-bank
swap as a homing swap from the page's empty own frame, so only the frame it
lives in streams. The entries run with ``python3 -m pytest -q -n 2
dv/top/test_top_gaps.py``, and ZL2_SLOW=1 adds the one on the migration
build (8 banks of 256 KiB).

The power-on comparison was also run by hand with other traffic and warm-up
runs (doc/known_issues.rst, Weaknesses). Two things in the testbench are
allowed for. The traffic tasks of the two runs can start one cycle apart,
so event cycles count from the first request taken. Clearing an AXI pause
generator of cocotbext-axi leaves its channel paused if it was paused at
that moment, so the busy warm-up clears every channel's pause itself.

Planned swap tests
------------------

These cases were planned as directed top tests against the model with its
page maps. Five of them are written (above): the farthest pair as
test_r1_farthest_pair, the full park buffer as test_r3_sixteen_parked, the
pinned page as test_r10_pinned_not_homed, the full inverse set as
test_r12_inverse_set_full and the misses meeting a full tracker as
test_swap_records_meet_full_tracker. The others are not written yet, because the ports
cannot choose the frame, the set or the ring links that they need. The last
one in particular needs a tag parity error, and no port or register of the
interface specification can inject one, so a parity error during a swap is
tested only in the tag block bench (engine_tracker_and_quarantine) and not
at the top.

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
