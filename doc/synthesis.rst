Unit synthesis and timing
=========================

We synthesize each unit on its own at the full-build parameters
(NUM_BANKS 16, BANK_BYTES 2097152, RING_DATA_W 512, REMAP_ENTRIES 1024) and
time it at the 400 MHz target with OpenSTA at the ASAP7 slow corner. The
numbers below are pre-placement estimates. They are useful for finding long
logic cones early, but they are not a substitute for the layout run.

Flow
----

``make synth-unit UNIT=<module>`` runs ``syn/synth_unit.sh``. Extra parameters
are passed as ``PARAMS`` (for example ``PARAMS=STOP_ID=1``). The script does
the following:

#. reads the common blocks and the file list of the unit's own directory with
   ``read_slang``, which defines ``SYNTHESIS``;
#. runs ``synth -flatten``, then ``dfflibmap`` and ``abc`` onto the RVT
   slow-corner libraries (AO, OA, SIMPLE, INVBUF, SEQ), with the same
   dont-use list as the platform flow;
#. has abc size and buffer against a ``BUFx2_ASAP7_75t_R`` driver and a
   3.898 fF load, the values the platform flow uses;
#. times the netlist in OpenSTA at a 2500 ps period and writes the three
   worst endpoints and their logic depth.

Everything goes to ``build/synth/<module>/`` (``cells.txt``, ``timing.txt``,
``depth.txt`` and the netlist). The logic depth counts every cell on the path,
buffers included.

Constraints
-----------

The clock is ideal, with no uncertainty. Every input except ``clk`` and
``rst_n`` gets an input delay of 750 ps (30 percent of the period), and every
output an output delay of 750 ps. A unit therefore has 1750 ps for a path from
an input to a register or from a register to an output, and 1000 ps for a
path straight through. ``rst_n`` is left untimed, because it is not buffered
before placement and its fanout would otherwise dominate every report. There
is no wire load, so a net's delay comes from pin capacitance only.

RAM macros
----------

Under ``SYNTHESIS``, ``zl2_ram_sp`` and ``zl2_ram_1r1w`` map an array of more
than 4,096 bits to the platform's macros. Smaller arrays stay as flops, and
simulation always uses the behavioural array ``mem``. The single-port wrapper
uses the ``fakeram7`` macros and the 1R1W wrapper the ``fakeregfile`` macros.
A constant function picks the macro shape whose tiles cover the array with the
least footprint, counting each tile with its 2 um placement halo. The array is
then tiled in depth and width with generate loops. The ``fakeram7`` macros
have no write mask, so every tile column holds a fixed slice of every word.
The ``fakeregfile`` macros get an all-ones mask. Spare top bits of the last
column are written as zero.

The macros are black boxes to Yosys. The script reads their Liberty files with
``read_liberty -lib``, and OpenSTA times them from the same files.

In the macro build, read data is valid only in the cycle after the read. On
a single-port macro, a write to the same tile row changes it, whereas the
behavioural model holds it. Both single-port users (zl2_data and the tag
array) take the data in that cycle. The 1R1W users have not been checked for
a later use. The Liberty models say nothing about a read and a write of one
address in the same cycle, so the 1R1W mapping assumes that the old word is
returned, as in the behavioural model.

``zl2_ram_sp`` has the parameter INPUT_REG. When it is set, each macro row
gets its own register for the chip enable, write enable, address and write
data, loaded only when the row is addressed, and the macros take their inputs
from those registers. A read then returns its data two cycles after the
request, in the macro build and in the behavioural model alike. Only zl2_data
sets it. The stage registers have no reset, so the user holds ``en`` low in
reset, which clears the row enables.

The table lists the arrays that map to macros.

.. list-table::
   :header-rows: 1

   * - Array (width x depth)
     - Used by
     - Macro
     - Tiles (rows x columns)
   * - 576 x 16384
     - zl2_data, full build
     - fakeram7_2048x39
     - 8 x 15
   * - 576 x 2048
     - zl2_data, migration build
     - fakeram7_2048x39
     - 1 x 15
   * - 576 x 512
     - zl2_data, make pnr and narrow builds
     - fakeram7_128x64
     - 4 x 9
   * - 735 x 512
     - tag sub-bank, full build
     - fakeram7_256x256
     - 2 x 3
   * - 671 x 64, 655 x 16
     - tag sub-bank, smaller builds
     - fakeram7_64x28
     - 1 x 24
   * - 512 x 32, 512 x 16
     - agent read buffers, MSHR data, bank landing, bridge write buffer
     - fakeregfile_32x46
     - 1 x 12
   * - 456 x 128, 448 x 128
     - remap forward and inverse tables, full build
     - fakeregfile_128x64
     - 1 x 8, 1 x 7
   * - 472 x 64, 464 x 64
     - remap tables, migration build
     - fakeregfile_64x64
     - 1 x 8
   * - 496 x 16, 488 x 16, 256 x 32
     - remap tables at 64 KiB banks, narrow-ring buffers
     - fakeregfile_32x46
     - 1 x 11, 1 x 11, 1 x 6
   * - 256 x 64
     - agent read buffers, narrow ring
     - fakeregfile_64x64
     - 1 x 4

The mapped wrappers were elaborated with ``read_slang -DSYNTHESIS`` and
``hierarchy -check`` for zl2_agent, zl2_bank and zl2_mem at all four shipped
builds (full, migration, make pnr, narrow), with the same ports as before.

Because ``read_slang`` defines ``SYNTHESIS`` by itself, any Yosys run that
reads the RAM wrappers must either read the macro Liberty files with
``read_liberty -lib`` first or pass ``--no-synthesis-define``. Otherwise the
macros are unknown modules.

Results
-------

Each unit was measured with ``make synth-unit UNIT=<module>``, and the ring
stop with ``make synth-unit UNIT=zl2_ring PARAMS=STOP_ID=1``. Area is in
square microns and includes the macros. Slack is the worst setup slack.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area
     - Worst slack (ps)
     - TNS (ps)
   * - zl2_agent
     - 141531
     - 24 fakeregfile_32x46
     - 20811
     - +242.3
     - 0
   * - zl2_data
     - 63100
     - 240 fakeram7_2048x39
     - 813894
     - +896.3
     - 0
   * - zl2_remap
     - 14332
     - 15 fakeregfile_128x64
     - 6176
     - +879.4
     - 0
   * - zl2_mshr
     - 27802
     - 24 fakeregfile_32x46
     - 5634
     - +249.4
     - 0
   * - zl2_ring (STOP_ID 1)
     - 71011
     - none
     - 9256
     - -672.4
     - -8686.9

The three worst endpoints of each unit follow.

.. list-table::
   :header-rows: 1

   * - Unit
     - Start
     - End
     - Depth
     - Slack (ps)
   * - zl2_agent
     - ``s_req_addr[14]``
     - ``u_table.credit_reg[0][15]``
     - 31
     - +242.3
   * - zl2_agent
     - ``s_req_addr[14]``
     - ``u_table.credit_reg[0][3]``
     - 31
     - +258.6
   * - zl2_agent
     - ``s_req_addr[12]``
     - ``u_table.credit_reg[0][13]``
     - 30
     - +261.7
   * - zl2_data
     - ``g_half[1].u_ram`` ``read_row_reg[0]``
     - ``scrub_data_reg[0][481]``
     - 28
     - +896.3
   * - zl2_data
     - ``g_half[1].u_ram`` ``read_row_reg[0]``
     - ``scrub_data_reg[0][482]``
     - 28
     - +896.3
   * - zl2_data
     - ``g_half[1].u_ram`` ``read_row_reg[0]``
     - ``scrub_data_reg[0][483]``
     - 28
     - +896.3
   * - zl2_remap
     - ``lk_valid``
     - ``inv_ready``
     - 3
     - +879.4
   * - zl2_remap
     - ``lk_valid``
     - ``fwd_ready``
     - 3
     - +892.3
   * - zl2_remap
     - ``lk_valid``
     - ``inv_stage_index[0]``
     - 7
     - +1166.9
   * - zl2_mshr
     - ``s_miss_flit[78]``
     - ``s_miss_ready``
     - 16
     - +249.4
   * - zl2_mshr
     - ``s_miss_flit[55]``
     - ``merge_reg[10][29]``
     - 19
     - +789.9
   * - zl2_mshr
     - ``s_miss_flit[55]``
     - ``merge_reg[10][28]``
     - 19
     - +789.9
   * - zl2_ring
     - ``s_req_valid[2]``
     - ``s_rsp_ready[0]``
     - 31
     - -672.4
   * - zl2_ring
     - ``s_req_valid[2]``
     - ``s_rsp_ready[2]``
     - 31
     - -661.5
   * - zl2_ring
     - ``s_req_valid[2]``
     - ``s_snp_ready[0]``
     - 32
     - -648.8

Timing fixes
------------

The first zl2_agent run failed by 69.8 ps (TNS -19341.6 ps). The worst paths
ran from ``u_table.state_reg`` through the round-robin arbiter of the entries
waiting to look their page up again after a RETRY, the 32-way index mux, the
second port of the remap cache and into ``u_table.cpn_reg``, 48 cells deep.
We now register the arbiter's choice in ``zl2_agent_table`` and look the page
up in the following cycle. The entry still enters ``ST_ISSUE`` in the cycle of
the grant, and since an entry joins the issue pick only in its second waiting
cycle, the new CPN is written before the entry can be picked. A hint is
refused in the lookup cycle instead of the grant cycle. The only change seen
at the unit's ports is that a retried request leaves one cycle later, which
its backoff already covers.

zl2_data first failed by 4201.7 ps (TNS -5381582.5 ps, 31689 cells) on the
inputs of the data macros. In the full build each half is 120 macros in 8
rows of 15, so every address bit and ``we_in`` drove 120 macro pins and each
row's ``ce_in`` 15, all from a single gate (3.9 ns on one ``AO21x1``), because
abc does not see the macro pin loads and builds no buffer tree for them. The
data array now sets INPUT_REG on its two RAMs, so every row has its own
register for the enable, write enable, address and write data. Each of those
registers drives one row of 15 macro pins (75.5 fF), and the worst path into
a macro pin is now a single register at +2225.8 ps. The cost is about 9,500
flops (31,400 cells with their load enables and buffers, 5,300 square microns
beside 808,000 of macros) and one more cycle on every data read, which the
bank pipeline carries in its stage F (see Bank pipeline below). The worst
path is now on the read side, from the row select register through the row
mux and SECDED correction into the scrub queue, 28 cells at +896.3 ps. Timed
with ``report_checks -from`` the macro instances, the worst path from a macro
output has +907.2 ps.

What still fails
----------------

The ring stop fails on paths that enter as a valid and leave as a ready in
the same cycle. The injection pick of a stop looks at every lane's valid, so
``s_rsp_ready`` and ``s_snp_ready`` depend on ``s_req_valid`` through about 30
cells, and such a path has only 1000 ps under the port delays above. The
estimate is pessimistic where the endpoint drives its valid from a register,
but the dependence of ready on valid is the thing to remove.

Yosys also reports conflicting drivers on ``u_ctrl.candidate`` and
``u_data.slot`` in the ring channel. Both are module-level integers used as
loop indices in more than one always block.

Bank pipeline
-------------

These figures were taken after the tag pipeline was split into its own
modules. The zl2_tagdir_pipe run holds stage C whole (way decode, parity,
pseudo-LRU victim, tracker and eviction lookups, directory decision and
commit) together with the scheduler, with its ports timed under the
constraints above.

.. list-table::
   :header-rows: 1

   * - unit
     - version
     - cells
     - worst slack (ps)
     - make target
   * - zl2_data
     - macros driven straight from the bank's inputs
     - 31689
     - -4201.7
     - ``make synth-unit UNIT=zl2_data``
   * - zl2_data
     - a register stage per macro row
     - 63100
     - +896.3
     - ``make synth-unit UNIT=zl2_data``
   * - zl2_tagdir_pipe
     - write-back bypass compared at C
     - 25782
     - -186.0
     - ``make synth-unit UNIT=zl2_tagdir_pipe``
   * - zl2_tagdir_pipe
     - write-back bypass compared at B
     - 25947
     - -141.9
     - ``make synth-unit UNIT=zl2_tagdir_pipe``

The zl2_data change is described under Timing fixes. Its extra cycle moves
the read data from stage E to a new stage F in zl2_tagdir_readout. The
scheduler counts F with B to E when it reserves room in the read-data queue,
and the queue grew from 6 to 7 entries, so that a stream of hits still finds
room at every pick. A local read hit at zero load therefore takes one cycle
more than before, 7 cycles in the bank from ejection to read data on the ring
(dv/unit/bank, zero_load_latency).

Stage C used to start by comparing its set with the set written by the
operation one cycle ahead, to pick either the word read from the array or
that operation's new word. The compare and the select's fanout to 736 bits
took 470 ps before the tag compare could start, and the worst paths ran from
a stage C address register to ``tag_wr_word`` (the set word written back to
the tag array), 39 cells at -186.0 ps. The same unit had measured -123.7 ps
(25657 cells) before stage F and the scheduler's extra count were added.
Neither is on these paths, and the difference was not looked into. The sets
are now compared while the operation is at B, and C starts from one
registered select (``last_wr_hit_reg``). The worst path from a
register to ``tag_wr_word`` now has +95.7 ps. What still fails is a path from
the input ``trk_look_busy_ways`` (the tracker's busy ways in the set, looked
up at C) through the victim choice and the pseudo-LRU update to
``tag_wr_word``, 26 cells at -141.9 ps. Under the unit's port delays it has
1000 ps. In the bank it starts at the stage C registers and runs through the
tracker's set compare, so its slack there is not known until the whole bank
is timed. Before the held-victim mask and the access events were added, the
same run gave 24088 cells and -178.1 ps.

Not run
-------

The whole bank (``make synth-unit UNIT=zl2_bank PARAMS=BANK_ID=0``) was
started but stopped after 15 minutes, still in the generic mapping step, so
there are no figures for it. No unit has been through placement, so none of
the numbers above include wires or a buffered reset.
