Synthesis and timing
====================

We synthesize the full build (NUM_BANKS 16, BANK_BYTES 2097152,
RING_DATA_W 512, REMAP_ENTRIES 1024) with Yosys onto the ASAP7 RVT cells and
time it at the 400 MHz target with OpenSTA at the slow corner. The figures
are pre-placement estimates. They find long logic cones and oversized units
early, but they are no substitute for the layout run.

Flow
----

``make synth`` runs ``syn/synth.sh``, which synthesizes every unique module
of the full build once, two Yosys processes at a time, each under a 90-minute
limit. The modules differ between instances only in their ID parameters,
which change constants, so one instance of each is enough:

.. list-table::
   :header-rows: 1

   * - run
     - module and parameters
     - how
   * - top
     - zl2_top
     - ring stops, agents, banks, bridges and the register block as black
       boxes, so only the glue is left
   * - ring
     - zl2_ring, stop_id left free
     - flattened
   * - agent
     - zl2_agent, cluster_id left free
     - hierarchy kept, so the report gives each submodule
   * - bank
     - zl2_bank, bank_id left free
     - hierarchy kept (a flattened bank ran for more than 15 minutes in
       generic mapping without finishing)
   * - mem
     - zl2_mem, BRIDGE_ID 0
     - hierarchy kept
   * - csr
     - zl2_csr
     - flattened

Each run is ``syn/synth_unit.sh``, which ``make synth-unit UNIT=<module>``
also runs on its own (``PARAMS`` sets parameters in place of the full-build
values, ``HIER=1`` keeps the hierarchy, ``BLACKBOX`` names modules left
empty, and ``INPUT_DELAYS`` gives named inputs their own input delay). The
script does the following:

#. reads the whole file list with ``read_slang``, which defines
   ``SYNTHESIS``, and elaborates the module's tree at the full-build
   parameters;
#. runs ``synth``, then ``dfflibmap`` and ``abc`` onto the RVT slow-corner
   libraries (AO, OA, SIMPLE, INVBUF, SEQ), with the same dont-use list as
   the platform flow;
#. has abc size and buffer against a ``BUFx2_ASAP7_75t_R`` driver and a
   3.898 fF load, the values the platform flow uses;
#. times the netlist in OpenSTA at a 2500 ps period and writes the three
   worst endpoints and their logic depth.

After the units, ``syn/time_cluster.sh`` times cluster stop 1 with its real
endpoints. The wrapper ``syn/zl2_cluster_timing.v`` connects a ring stop, an
agent and two banks as the top level does. It is synthesized with the three
units as black boxes, and OpenSTA links it to the ring, agent and bank
netlists of the runs above (bank 1 uses the bank 0 netlist). The cluster and
ring-link ports of the wrapper get the same port delays as a unit.
Finally ``syn/time_stages.sh`` reads the bank netlist again and reports the
cells, area and worst incoming path of each bank submodule (Bank stages).
It runs only when the bank was part of the run.

Everything goes to ``build/synth/full/<run>/`` (``cells.txt``,
``timing.txt``, ``depth.txt``, the netlist and ``status``, and
``stages_summary.txt`` for the bank), and
``build/synth/full/summary.txt`` collects cells, area, macros, worst slack,
TNS and the worst endpoints of every run. ``make synth SYNTH_UNITS="ring
agent"`` runs the named units again and keeps the others. The logic depth
counts every cell on the path, buffers included.

Constraints
-----------

The clock is ideal, with no uncertainty. Every input except the clocks and
resets gets an input delay of 750 ps (30 percent of the period), and every
output an output delay of 750 ps. A unit therefore has 1750 ps for a path from
an input to a register or from a register to an output, and 1000 ps for a
path straight through. ``rst_n`` and ``presetn`` are left untimed, because
they are not buffered before placement and their fanout would otherwise
dominate every report. There is no wire load, so a net's delay comes from
pin capacitance only.

A unit with a ``pclk`` port (zl2_csr, and the glue of zl2_top) gets a second
clock of the same period, and its ``s_apb_*`` ports take their delays from
it. The crossing is bounded as in the layout (Layout constraints): every
path from one clock to the other must be shorter than one period, without
clock latency, and hold is not checked across. The timing report then lists
the worst path in each direction after the usual three.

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
a single-port macro, a write to the same tile row changes it. The behavioural
model behaves the same way in simulation: in every later cycle it returns the
word XORed with a pattern that changes each cycle, so a design that uses the
data late fails its tests. The flops that small arrays map to in synthesis
hold the word, which is harmless. The Liberty models say nothing about a read
and a write of one address in the same cycle, so the 1R1W mapping assumes
that the old word is returned, as in the behavioural model.

``zl2_ram_sp`` has the parameter INPUT_REG. When it is set, each macro row
gets its own register for the chip enable, write enable, address and write
data, and the macros take their inputs from those registers. The write
enable and address are loaded only when the row is addressed. The write data
is loaded in every cycle, because the macros ignore it unless the row writes,
and a load enable would put the user's late read valid in front of a buffer
tree over the whole row. A read then returns its data two cycles after the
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
builds (full, migration, make pnr, narrow).

Because ``read_slang`` defines ``SYNTHESIS`` by itself, any Yosys run that
reads the RAM wrappers must either read the macro Liberty files with
``read_liberty -lib`` first or pass ``--no-synthesis-define``. Otherwise the
macros are unknown modules.

Results
-------

The first table gives the latest run of each unit in ``make synth``. Area
is in square microns and includes the macros. Slack is the worst setup
slack and TNS its sum over endpoints. Cells count standard cells and
macros, summed over every submodule in a run with hierarchy. Only the bank
row was run on this version. The other rows come from earlier versions of
the RTL, the csr row from one timed before ``make synth`` clocked pclk.

.. list-table::
   :header-rows: 1

   * - run
     - make target
     - cells
     - macros
     - area
     - worst slack (ps)
     - TNS (ps)
   * - top (glue only)
     - ``make synth``
     - 43
     - none
     - 0.9
     - no path
     - 0
   * - ring
     - ``make synth``
     - 94,442
     - none
     - 12,694
     - +469.1
     - 0
   * - agent
     - ``make synth SYNTH_UNITS="bank agent" SYNTH_JOBS=2``
     - 118,849
     - 24 fakeregfile_32x46
     - 18,443
     - +5.0
     - 0
   * - bank
     - ``make synth SYNTH_UNITS=bank SYNTH_JOBS=1``
     - 701,263
     - 240 fakeram7_2048x39, 97 fakeregfile_32x46, 24 fakeram7_256x256,
       15 fakeregfile_128x64
     - 978,993
     - +87.7
     - 0
   * - csr
     - ``make synth``
     - 7,429
     - none
     - 1,272
     - +1,557.3
     - 0

The second table gives the latest run of the units that were synthesized on
their own with ``make synth-unit``, at the settings of their ``make synth``
run unless the target says otherwise, and says which were run on this
version. The second zl2_data row times the read ports that stage C drives
at their arrival in a ``make synth-unit UNIT=zl2_tagdir_pipe`` run, because
the flat 750 ps would hide the late read valid.

.. list-table::
   :header-rows: 1

   * - unit
     - make target
     - RTL
     - cells
     - worst slack (ps)
   * - zl2_mem
     - ``make synth-unit UNIT=zl2_mem HIER=1``
     - this version
     - 78,939
     - +349.8 (TNS 0)
   * - zl2_mig_xfer
     - ``make synth-unit UNIT=zl2_mig_xfer HIER=1``
     - this version
     - 93,336
     - +460.0 (TNS 0)
   * - zl2_mig_xfer, flattened
     - ``make synth-unit UNIT=zl2_mig_xfer``
     - this version
     - 91,965
     - +447.4 (TNS 0)
   * - zl2_agent, hierarchy kept
     - ``make synth-unit UNIT=zl2_agent HIER=1``
     - this version
     - 131,826
     - +467.0
   * - zl2_agent, flattened
     - ``make synth-unit UNIT=zl2_agent``
     - this version
     - 127,222
     - +558.1
   * - zl2_ring
     - ``make synth-unit UNIT=zl2_ring PARAMS=STOP_ID=1``
     - earlier
     - not recorded (12,694 square microns)
     - +469.1
   * - zl2_data
     - ``make synth-unit UNIT=zl2_data``
     - earlier
     - 50,272
     - +1,041.2 (TNS 0)
   * - zl2_data, stage C inputs late
     - ``make synth-unit UNIT=zl2_data INPUT_DELAYS="rd_valid=1706
       rd_way*=1515 le_rd_valid=1267 le_rd_way*=1478 le_rd_poisoned=1146"``
     - earlier
     - 50,272
     - +402.7 (TNS 0)
   * - zl2_tagdir_pipe
     - ``make synth-unit UNIT=zl2_tagdir_pipe``
     - this version
     - 112,748 (16,865 square microns)
     - +31.4 (TNS 0)
   * - zl2_tracker
     - ``make synth-unit UNIT=zl2_tracker``
     - this version
     - 41,242
     - +117.1 (TNS 0)
   * - zl2_bank_landing
     - ``make synth-unit UNIT=zl2_bank_landing``
     - this version
     - 2,432 (2,485 square microns)
     - +763.1 (TNS 0)
   * - zl2_bank_ingress
     - ``make synth-unit UNIT=zl2_bank_ingress``
     - earlier
     - 43,257
     - +196.5 (TNS 0)
   * - zl2_csr
     - ``make synth-unit UNIT=zl2_csr``
     - this version
     - 10,687 (1,967 square microns)
     - +1,334.9 (TNS 0), crossing +1,773.1 from pclk and +2,200.6 from clk
   * - zl2_mig_arb
     - ``make synth-unit UNIT=zl2_mig_arb``
     - this version
     - 3,549
     - +825.3 (TNS 0)
   * - zl2_mig_arb, 8 banks
     - ``make synth-unit UNIT=zl2_mig_arb PARAMS=NUM_BANKS=8``
     - this version
     - 1,049
     - +1,080.9 (TNS 0)
   * - zl2_mig_arb, 4 banks
     - ``make synth-unit UNIT=zl2_mig_arb PARAMS=NUM_BANKS=4``
     - this version
     - 388
     - +1,125.0 (TNS 0)
   * - zl2_prox
     - ``make synth-unit UNIT=zl2_prox``
     - this version
     - 807
     - +1,615.6 (TNS 0)

Bank stages
-----------

``make synth`` also runs ``syn/time_stages.sh`` on the bank netlist. For each
submodule it counts the cells and area below it and reports the worst path
that ends inside it. The victim choice and the decision stage hold no
register, so no path ends in them. Stage C is the tag pipeline's own logic
(``u_tagdir/u_pipe``). The figures are of this version's bank row in
Results.

.. list-table::
   :header-rows: 1

   * - instance
     - cells
     - area
     - worst path into it
     - depth
     - slack (ps)
   * - ``u_heat``
     - 51,344
     - 9,681
     - the remap unit to the counters
     - 20
     - +87.7
   * - ``u_tagdir/u_array``
     - 98,488
     - 78,995
     - a register of the engine to a tag macro
     - 50
     - +124.1
   * - ``u_tagdir/u_tracker``
     - 43,149
     - 5,770
     - lane E's stage C through its decision to a tracker entry
     - 50
     - +142.1
   * - ``u_data``
     - 50,644
     - 811,494
     - stage C through the decision to a row's input register
     - 54
     - +165.3
   * - ``u_tagdir/u_landing``
     - 2,437
     - 2,484
     - stage C through the decision to a macro's read enable
     - 43
     - +165.8
   * - ``u_tagdir/u_pipe`` (``u_engine``)
     - 133,534 (89,305)
     - 19,333 (13,005)
     - lane E's stage C through its victim choice and decision to the
       pipe's set word bypass register
     - 48
     - +176.2
   * - ``u_ingress``
     - 55,790
     - 6,942
     - ``s_ring_ctrl_flit`` in to a request slot
     - 35
     - +250.7
   * - ``u_tagdir/u_egress``
     - 29,999
     - 4,314
     - stage C to the forward queue
     - 51
     - +268.8
   * - ``u_mig_xfer``
     - 93,239
     - 13,794
     - the request slots to the park buffer
     - 46
     - +442.2
   * - ``u_tagdir/u_evict``
     - 31,798
     - 4,702
     - stage C to an eviction entry
     - 47
     - +482.8
   * - ``u_tagdir/u_fill``
     - 17,881
     - 2,385
     - stage C to a fill buffer entry
     - 41
     - +534.5
   * - ``u_tagdir/u_pipe/u_readout``
     - 4,664
     - 896
     - stage C to a stage D register
     - 43
     - +582.8
   * - ``u_mshr``
     - 29,308
     - 5,886
     - the request slots to the MSHR's miss queue
     - 40
     - +604.9
   * - ``u_place``
     - 1,585
     - 177
     - ``load_vector`` in
     - 26
     - +619.4
   * - ``u_remap``
     - 20,619
     - 6,867
     - a register of the pipe to the forward table macro
     - 30
     - +733.6
   * - ``u_mig``
     - 30,724
     - 4,426
     - ``m_ring_mig_ready`` in
     - 20
     - +911.5
   * - ``u_tagdir/u_pipe/u_sched``
     - 926
     - 132
     - a register of the pipe to the stage A pick
     - 28
     - +1,085.6
   * - ``u_tagdir/u_pipe/u_victim``, ``u_decide``
     - 3,219, 3,764
     - 359, 392
     - no register
     -
     -

Every path of the bank meets. The worst path ends in zl2_heat, where one
net of high fanout that the remap unit drives has no buffer tree and takes
1,206 ps in one ``AO21x1``. In a run with hierarchy abc maps each
module alone, so a net that fans out into other modules gets no buffer
tree, and layout will buffer such nets. The paths from stage C into the
units that take its outcome have at least 142 ps to spare.

Bank long paths
---------------

These measures keep the paths from a tracker entry, from the request slots
and from stage C off the critical list. None of them adds a cycle to a read
hit at zero load.

#. zl2_heat registers each access event (valid, frame and cluster) before
   it issues, so stage C ends at a flop. The access issues one cycle later.
#. zl2_fill_buffer chooses the next entry to pass a cycle ahead into a
   candidate register, and the scheduler sees the candidate and one check
   that it still wants to pass (its state, and for a merged request the
   handoff bit of its tracker entry). A landed fill reaches stage A one
   cycle later.
#. zl2_bank_ingress picks the next request slot a cycle ahead into an offer
   register (valid, slot and a copy of the flit), so ``slot_valid`` and
   ``slot_flit`` leave the unit from flops and the park room, the
   round-robin pick and the 33-way flit select end there. A request that
   arrives while no other slot is ready is loaded from the port, so the
   zero-load hit keeps its latency. The slot states take the slot action of
   stage C from a register and apply the park hand-over last, because both
   come late from stage C.
#. zl2_bank_landing loads the port bits of the read entry in every cycle,
   because ``rd_valid`` comes late from the stage C decision.
#. zl2_tagdir_array makes the drain choice of each sub-bank from the write
   buffer alone, and the read only masks its own sub-bank at the end.
#. The line mover looks up the window head and a retried slot apart, in
   both the window and the line table, and only the final choice between
   them waits for the engine's ready. The head's lookup therefore starts at
   the issue pointer. With hierarchy kept, the unit's worst path went from
   -813.3 ps (from ``eop_ready`` through the window and line table to the
   operation register) to +460.0 ps.
#. zl2_tagdir_engine takes the mover's operations into a two-entry queue
   whose ready depends on its count only, and the scheduler leaves the slot
   after an engine pick to a waiting ingress slot.
#. The tag write of each lane is registered in zl2_tagdir_pipe before it is
   placed in the write buffer. It counts in ``wbuf_count`` and is merged into
   a read of its set like a buffered write.
#. The tracker registers the part of its retire vector that comes from a
   stage C free, so a slot or the repair register waiting for that entry
   wakes one cycle later. A completion ack still retires its entry in the
   same cycle.
#. The tracker chooses the entry it offers for a pass a cycle ahead into a
   candidate register, as the fill buffer does, and reads the offered
   entry's state and fields through the registered index. The choice is
   made from the entry states of the next cycle, leaving out the command
   of stage C, so an entry that acks or landed data make ready is offered
   in its first ready cycle. A replayed pass, which the command makes ready,
   is offered one cycle later than before. The choice also leaves out the
   snoop pick of the same cycle, which comes late from the snoop credits.
   An entry whose last snoop leaves in that cycle still has a core pending,
   so it is not ready in the next cycle anyway.
#. The tracker searches its record store at B for both values of
   ``cmd_valid``, which comes late from the stage C decision, and picks
   one result at the registers. A line has one record at most, so the slot
   found is the OR of the hit indexes (``a_store_search_current`` of
   zl2_tracker_checker compares it with a search at C).
#. zl2_evict registers the allocation of stage C and writes the entry one
   cycle later. Meanwhile the free choice, the line lookup, ``busy`` and
   ``lock_busy`` count the registered victim as if it were in its entry.
   An eviction starts its inverse lookup and its snoops one cycle later.
#. zl2_evict also registers its free vector a cycle ahead, from the
   releases and the allocation of the same cycle, so ``free_valid``,
   ``free_index`` and ``busy`` leave from flops. Before, the free scan took
   about 550 ps before ``maint_kept`` reached the ingress. No cycle moves.
#. The tracker compares each lane's line at B with what every entry will
   hold at C (the command or drain that writes it, or its own line unless
   an ack retires it) and registers one hit bit per entry and lane. Stage C
   only picks the highest hit, so the look answer starts from flops. No
   cycle moves, and ``a_line_search_current`` of zl2_tracker_checker
   compares the answer with a search at C.
#. zl2_tagdir_install hands its lane a bypass valid that already holds the
   set compare, together with the lane's own set, so the late demand write
   valid no longer selects the set in front of the lane's compare. No cycle
   moves.
#. zl2_tagdir_decide builds the tag entry that lane D writes from the
   operation's kind and its line entry alone, because the value only
   matters when ``dec_entry_write`` is set. The entry's parity, and the
   lane D write word that the install lane forwards, no longer wait for the
   resource checks at the end of the decision. No cycle moves.
#. zl2_tagdir_victim also gives the hit way as one bit per way (way 0 when
   nothing hits, as ``hit_way``), and the decision selects the line entry
   with it, so the way number is not encoded and decoded again in front of
   the whole decision. No cycle moves.
#. zl2_tagdir_decide decides a park (``park_valid``) from the remap answer,
   the lock match, the park room and the maintenance park alone, beside
   ``go``, because a park takes no resource. The request slots and the park
   buffer get it early. ``a_park_with_go`` (zl2_tagdir_checker) compares it
   with ``go`` and ``dec_park`` in every cycle, and the decision proof of
   ``make formal-tagdir`` proves that it equals a park of a request whose
   slot action is A_FREE. No cycle moves.
#. zl2_tracker builds each entry's next state and fields for both values of
   ``cmd_valid`` and lets ``cmd_valid`` choose at the flops, after the index
   decode and the drain choice. No cycle moves.
#. zl2_tagdir_pipe registers the select of the set word bypass in 17
   copies (Bank pipeline), and zl2_tagdir_lane does the same for its
   forward select in lane E and in the install lane. The copies carry the
   keep attribute, because Yosys merges identical flops otherwise.
#. zl2_bank_csr registers every event before counting it, so a counter
   takes an event one cycle later, and zl2_bank sends the access events
   (``m_acc_*``) from registers. The lane-E ECC events of zl2_data have
   their own outputs and are added to the demand events, so none is lost.

Counter, MSHR, remap and tracker paths
--------------------------------------

Only the MSHR's queue adds a cycle, on a miss (doc/architecture.rst, MSHR
and pending-miss records).

#. zl2_tracker counts a lock's open pending-miss records from a registered
   mark per entry and lock. A record opens and closes only through a
   tracker command, so the mark takes the command's entry in the same cycle
   and the count is exact. Only a new lock frame shows one cycle late,
   within the eight cycles that the line mover waits after a lock.
   ``a_lock_records_exact`` (zl2_tracker_checker) compares the count with
   the entries in every cycle after the frame's first.
#. zl2_tracker finds each entry's first eligible core beside the snoop
   arbiter and selects the core, the address and the downgrade bit with
   the grant.
#. zl2_rr_arb finds the lowest request of the masked and the unmasked
   vector side by side and chooses between them last, so the test for any
   masked request does not sit in front of the carry chain. The grant is
   the same in every case (a Yosys equivalence proof for 3, 4, 16 and 32
   requesters).
#. zl2_park keeps the held count (buffered plus in the pipeline) in its own
   register and registers the room from the count's next value, so
   ``s_ready``, and with it the park room that the request slots' pick
   reads, comes from a flop. The room equals what the count gives in every
   cycle.
#. zl2_bank_landing reports a completed line from the written entry's
   arrived beats, looked up by index, and not from the 32 entry decodes.
#. zl2_mshr takes MISS and MERGE into a two-entry queue whose ready depends
   on its count only. A miss reaches the MSHR one cycle later. A forward
   lookup is issued only from an empty request register, and the answer
   queue takes its index at issue.
#. zl2_heat compares the tag in each of the three rows that the decide
   stage may take and updates all 16 ways side by side.
#. zl2_remap chooses the port and table keys without the lookup and selects
   the lookup last, and the compare stage registers the lookup key and the
   other key apart, so the address net drives the table macros alone.

Cluster stop with its endpoints
-------------------------------

``syn/time_cluster.sh`` links cluster stop 1 with the agent and the two
banks, and ``make synth`` runs it after the units. The figures below come
from the netlists of an earlier version (the ring row of Results). The last
row comes from a run of the script by hand (``BUILD_DIR=build/synth/full
bash syn/time_cluster.sh``) on the same netlists. The wrapper leaves open the bank ports for the
migration arbiter, the load and proximity exchange, pins, page queries and
access events.
They run to chip-level blocks and never to the stop, so their paths are
timed only in the bank's own run. The linked design has the bank's own
worst path (-1,599.1 ps). The paths that cross the stop are as below.

.. list-table::
   :header-rows: 1

   * - paths
     - worst path
     - depth
     - slack (ps)
   * - through an injection ready of the stop
     - a queue count in the stop to ``s_wdat_ready`` through the agent
     - 4
     - +1,532.7
   * - through an ejection valid of the stop
     - ``s_cw_data_slot`` (the ring link, with its 750 ps input delay)
       through the data ejection of the stop (11 cells) to the read-data
       descriptor queue of the agent
     - 27
     - +4.4
   * - from a register of the stop through an ejection valid
     - a register of the stop through its data ejection (12 cells) to
       the same queue
     - 28
     - +603.2

Every path through the stop passes with its real endpoints, and every path
from a register of the stop through an ejection valid has at least 603.2 ps
to spare. The worst ejection path comes in from the ring link, and most of
its delay is in the agent, where one ``AO21x1`` on a net of high fanout
takes 417 ps.

Ring stop
---------

Every lane of every endpoint enters the stop through a two-entry injection
queue, so a ready comes straight from a queue count and no path runs from an
injection valid to a ready (doc/architecture.rst, Ring). The flops of the
two data-ring entries per lane and endpoint are most of the stop's cells.

The bypass makes its two picks per endpoint side by side in
``zl2_ring_bypass_pick``, ahead of the ejection slot and flit multiplexers.
It counts, for each request, the requests ranked ahead of it (aged flits in
round-robin order, then lanes with their endpoints in turn), and the first
pick has none ahead and the second exactly one. The picks are the same as
those of two chained ``zl2_ring_pick`` instances (a simulation of both over
every request pattern and pointer value, with one in 37 of the aged
patterns, gave no difference), and no cycle is added to the local path. The
ring stop passes at +469.1 ps (Results), and its worst path runs from the
control slot input ``s_cw_ctrl_slot`` to the control ejection flit, 13
cells.

Agent size
----------

The remap caches are the largest part of the agent. Each cache has a read
port for requests and a second probe port, which a retried lookup, a write
and a hint take in that order (doc/architecture.rst, Remapping and stale
forwarding). A request reads its CPN in the cycle it is accepted, so a hit
adds no cycle. Every flop with a write enable costs a multiplexer as well, since the
library has no enable flop. No DAT queue sits in front of the stop, because
the stop's own injection queue gives a ready that depends on nothing else.
The remaining flop arrays are all small (at most 32 entries) and read by
several ports, or are queues of two entries, so the RAM wrappers would keep
them as flops anyway.

Timing fixes
------------

These changes keep the agent, the bridge and the data array inside the
period. The figures are in Results.

#. ``zl2_agent_table`` registers the choice of the round-robin arbiter over
   the entries that wait to look their page up again after a RETRY, and
   looks the page up in the next yield cycle. Otherwise the path from
   ``u_table.state_reg`` runs through the arbiter, the 32-way index mux and
   the remap cache into ``u_table.cpn_reg``. The entry enters ``ST_ISSUE``
   in the cycle of the grant but stays out of the issue pick until its new
   CPN is written.
#. The request reads both remap caches through a port of its own, and
   ``s_req_core`` only picks the answer, so nothing but ``s_req_addr``
   steers the request's CPN (doc/architecture.rst, Remapping and stale
   forwarding). A retry, a write and a hint use the second port in the
   yield cycle only, which holds requests off and repeats while one of them
   still waits and no request is presented. The map update at the head of its
   queue takes the probe ports in a yield cycle whether or not the MIG lane
   is free, and writes the caches only when the lane is free, so no input
   (``s_req_valid``, ``m_ring_mig_ready``) steers the probe select. An
   install or a hint waits behind a map update held up by the MIG lane. The
   agent's zero-load test (``dv/unit/agent``, test zero_load_latency)
   checks one cycle from accept to injection, hit or miss.
#. A hint is taken into a one-entry register (``hint_valid_reg``,
   ``hint_core_reg``, ``hint_page_reg``), and the register, not the port,
   probes the cache in the next yield cycle, because the cache output is
   shared with the request table. The port takes a new hint in the cycle
   the held one probes, so hints still go at one per yield cycle, and each
   one waits at least one cycle more. Requests do not pass through the
   register.
#. ``zl2_agent_table`` counts the credit returns of a cycle for both
   outcomes, with and without the request's credit, and the request's bank,
   decoded and ANDed with the bank's credit flag, only picks one of the two
   counts. The overflow flag is built the same way. The cache answer takes
   about 680 ps, so the decrement and the two returns cannot follow it.
   The agent's worst path with hierarchy runs from ``s_req_addr`` through
   the cache into the table, 28 cells.
#. The write arbiter of ``zl2_mem_write`` picks the next line into a
   candidate register (slot and address), and the AW issue looks only at
   the candidate, so the 32-way arbiter of the full write slots and the
   address mux end at a flop instead of running on through the
   write-after-read compare. A new candidate is picked in the cycle the last
   one issues, so AW can still go out every cycle, but a line waits one
   cycle more between its last beat and AW. The worst path of the unit is
   an input, ``s_ring_data_flit`` into the slot state of ``u_write``, 17
   cells.
#. The data array sets INPUT_REG on its two RAMs. In the full build each
   half is 120 macros in 8 rows of 15, and abc does not see the macro pin
   loads, so without the row registers every address bit and ``we_in``
   would drive 120 macro pins from a single gate. Each row register drives
   one row of 15 macro pins (75.5 fF), and the worst path into a macro pin
   is a single register at +2225.8 ps. The cost is about 9,500 flops and
   one more cycle on every data read, which the bank pipeline carries in
   its stage F (Bank pipeline).
#. zl2_data takes the read valid of stage C, which comes late from the
   decision, only where it must. A sub-bank's enable is the OR of its four
   lanes and of a scrub that is ready for that sub-bank, and its write
   enable takes the scrub only when no lane uses the sub-bank. The read
   valid therefore joins the row enables at the last OR and not through
   the scrub's check across all lanes. The row data registers load in
   every cycle (RAM macros). The scrub queue keeps its two slots as
   pointers into three line stores, and the corrected line of every read
   is written into the store that no slot holds, so only the valid bits
   and the pointers wait for the scrub issue. The queue behaves as a
   two-entry shift queue would, cycle for cycle. With the stage C ports at
   their arrival in the ``make synth-unit UNIT=zl2_tagdir_pipe`` run, the
   path from ``rd_valid`` takes 381 ps inside zl2_data and ends at a row
   address register with +402.7 ps (Results). With every input at 750 ps
   the worst path runs from ``le_wr_set`` to a row address register, 19
   cells at +1,041.2 ps.
#. zl2_bank_landing registers the write of each port (valid, index, beat
   and data) and writes its RAMs from that register one cycle later. The
   ports then drive the stage registers and the completion logic but no
   macro pin, so ``done_valid`` shares no net with the write enables and
   ``wr_data`` needs no hold buffer at a macro. A line must not be read in
   the cycle after one of its beats is written, because the RAM would
   still return the old word. The bank reads a landed line only at stage C
   of the operation that its completion starts, several cycles later, and
   zl2_bank_landing_checker asserts the rule. The worst path runs from
   ``wr_index`` to ``done_valid``, 7 cells at +763.1 ps.

Worst paths
-----------

The bank row of Results (``make synth SYNTH_UNITS=bank SYNTH_JOBS=1``)
meets with +87.7 ps, TNS 0. The worst path per endpoint unit is in Bank
stages. The three worst are:

* +87.7 ps, 20 cells: the remap unit to the counters of zl2_heat, through
  a net of high fanout that has no buffer tree before placement.
* +124.1 ps, 50 cells: a register of the engine to a tag macro.
* +142.1 ps, 50 cells: lane E's stage C through its decision to a tracker
  entry.

Outside the bank, mem passes on its own at +349.8 ps and the agent at
+467.0 ps with its hierarchy (Results). The bridge's worst path runs from a data flit on the ring
port into the write side's slot control.

Bank pipeline
-------------

The zl2_tagdir_pipe run holds stage C whole (way decode, parity,
pseudo-LRU victim, tracker and eviction lookups, directory decision and
commit) together with the scheduler, with its ports timed under the
constraints above. Its figures are under Victim choice and tag write words.

The row registers of zl2_data (Timing fixes) add a cycle that moves the read
data from stage E to a stage F in zl2_tagdir_readout. The scheduler counts F
with B to E when it reserves room in the read-data queue, and the queue
holds 7 entries, so that a stream of hits still finds room at every pick. A
local read hit at zero load takes 7 cycles in the bank from ejection to read
data on the ring (dv/unit/bank, zero_load_latency).

Stage C must pick either the word read from the array or the new word of the
operation one cycle ahead in the same set. The sets are compared while the
operation is at B, and C starts from a registered select, because a compare
at C would delay the tag compare. The select is kept in one flop per way and
one for the pseudo-LRU bits (``g_word_select``), because a single flop
driving all 736 bits took about 460 ps of buffers.

Victim choice and tag write words
---------------------------------

The busy ways of the tracker and the mover's reserved ways feed the victim
choice of both lanes, and in the bank they come from the stage C set
through the tracker's and the mover's set compares. The set word also
leaves the unit late, because the parity of the new entry and the way select
come at the end of stage C. Three changes move these paths onto flops:

#. zl2_tracker looks up the busy ways of each lane's set at B and
   registers them (``busy_set``, ``busy_ways``). A line only becomes busy
   through a tracker command, so the lookup adds the command of the same
   cycle, and the registered ways hold every way that is busy at C. A way
   freed in that cycle stays busy for one cycle more.
#. zl2_tagdir_pipe asks the line mover for the reserved ways of the set at
   B (``rsv_set``) and registers the answer. The mover's table takes a
   way one cycle after the engine's answer at F, so zl2_tagdir_engine holds
   that way from lane D's victim choice for one cycle after F (the G
   registers in zl2_tagdir_engine_answer). Lane E never reads the table.
#. zl2_tagdir_pipe registers the tag write of each lane, and
   zl2_tagdir_array takes the registers as its staged write. The write
   reaches the write buffer and counts in ``wbuf_count`` in the same cycle
   as it would from a staged write of the array's own, so the scheduler's
   room check is the same.

No demand operation takes a cycle more for these changes, and the local
read hit keeps its latency (dv/unit/bank, zero_load_latency). The same-set rule holds, because each lane's victim choice
skips every busy and reserved way. ``a_fill_skips_reserved``
(zl2_mig_lock_checker) rebuilds the mover's table at C from the lookup at B and the way that
an answer at F added, and checks that the lookup's set is the set at C.

``make synth-unit UNIT=zl2_tagdir_pipe`` on an earlier version fails by
159.8 ps (TNS -5,569.5 ps, 82,383 cells, 12,299 square microns). abc's result
for this unit moves by tens of picoseconds between runs, so we timed the
worst path of each kind in its netlist with ``report_checks -from`` and
``-to`` in OpenSTA:

.. list-table::
   :header-rows: 1

   * - path
     - slack (ps)
   * - ``trk_busy_ways`` (the tracker's registered busy ways) through lane
       D's victim entry to ``ev_alloc_tag``, 24 cells
     - -159.8
   * - ``trk_busy_ways`` to ``ev_alloc_sharers``, 25 cells
     - -147.6
   * - a register to an output (``event_local_hit``)
     - -2.1
   * - an input other than ``trk_busy_ways`` to an output
     - +143.5
   * - an input to a register, the worst being ``trk_busy_ways`` into the
       tag write registers
     - +285.9
   * - a register to a register
     - +527.6

The tag write words of both lanes end at flops with 285.9 ps to spare, and
the mover's reserved ways do not reach an output. What still
fails is the eviction allocation. ``trk_busy_ways`` is a register in the
tracker, but the unit times it as an input with 750 ps outside, so its
path through the victim choice and the victim entry to ``ev_alloc_tag``
and ``ev_alloc_sharers`` has only 1000 ps. Moving the register from the
tracker into zl2_tagdir_pipe would give that path the 1750 ps of a
register to an output. On an earlier version a register to
``ev_alloc_tag`` had +17.4 ps, so the margin would still be thin. The tracker would then send its combinational lookup
of ``busy_set``, and the pipe would add the command of the same cycle
itself. That change has not been made. ``event_local_hit`` misses by 2.1
ps from a register through the decision.

Layout
------

``make pnr`` lays out the make pnr build (NUM_BANKS 4, BANK_BYTES 65536,
RING_DATA_W 512, REMAP_ENTRIES 128) with the stock OpenROAD flow on ASAP7.
The whole build is far past what one flow run can take, so every unit goes
through the flow on its own, from one config (``syn/pnr/config.mk``) and
one SDC (``syn/pnr/constraint.sdc``). ``make pnr UNIT=csr`` (or
``UNIT=zl2_csr``, or a list) runs the named units, and ``make pnr`` alone
runs them all in turn. Each unit takes its parameters as the make pnr build
instantiates it:

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - parameters besides the build's
   * - csr
     - zl2_csr
     - none
   * - mem
     - zl2_mem
     - BRIDGE_ID 0
   * - ring
     - zl2_ring
     - none
   * - agent
     - zl2_agent
     - none
   * - agent_remap, agent_lookup, agent_table, agent_rdata, agent_snoop
     - the module of that name with the zl2\_ prefix, as an agent holds it
     - LOOKUP_SLOTS 4 (table and lookups)
   * - ring_ctrl, ring_data
     - zl2_ring_channel, the control and the data channel of a cluster stop
     - the values that zl2_ring gives each channel (flit width, lanes,
       destination field and age limits)
   * - mem_write
     - zl2_mem_write, the write path of bridge 0
     - none
   * - mem_write_control, mem_write_ram
     - zl2_mem_write_control, the slot control of that write path, and
       zl2_ram_1r1w, one of its two write buffer RAMs
     - WIDTH 512 and DEPTH 8 (the RAM)
   * - place, bank_landing, tracker, fill_buffer, remap, maint, mshr,
       tagdir_egress, evict, bank_ingress, mig, heat, tagdir_pipe,
       tagdir_array, data, mig_xfer
     - the module of that name with the zl2\_ prefix, as a bank holds it
     - the local parameters of zl2_bank and zl2_tagdir that a unit takes:
       SLOT_W 4, SET_WORD_W 655, WBUF_DEPTH 12 (read from zl2_tagdir),
       LAND_W 5 (LAND_ENTRIES 32) and DAT_DEPTH 7

The agent (119,053 cells after the flow's synthesis), the ring stop (95,066)
and the bridge (98,288) are past PNR_MAX_CELLS, so their submodules go
through make pnr in their place: the agent's five units, the two channels
of the ring stop (ring_ctrl, ring_data) and the bridge's write path
(mem_write). The write path (60,838 cells) is itself past the limit, so
its slot control and one of its write buffer RAMs go in its place. The two
RAMs are the same module with the same parameters, so one layout stands for
both. Their ports take the class of the ports they face in the assembled
unit (Layout constraints). The glue of zl2_agent (its map queues
and ejection decode), of zl2_ring (none beyond the two channels), of
zl2_mem (the read path and the ejection decode), of zl2_bank and zl2_tagdir
(their output arbiters and wiring) and of zl2_top (the migration arbiter,
the proximity table and the init flop) is not laid out on its own.

zl2_mem_write keeps only its two write buffer RAMs and the slot control
(zl2_mem_write_control) beside them. At the make pnr build each RAM holds 8
entries of 512 bits, which is not over the 4,096 bits that go to a macro,
so the RAMs are flops and take most of the write path's cells. The split
was checked with ``syn/eqy_split.sh`` (Equivalence of module splits in the
verification plan) against the module before it, at the make pnr build's
parameters and again with RING_DATA_W 256 (two beats a line), with
``u_control`` matched one level up. The nets
``arrive_slot``, ``arrive_ram_addr``, ``data_header``, ``data_flit``,
``drain_head``, ``drain_slot`` and ``wb_read*`` are left unmatched, because
each is another name of a port or of part of another net, and eqy would
otherwise take the two names as two free inputs. All partitions were
proved equivalent (148 at RING_DATA_W 512 and 164 at 256), three of them
by bitwuzla after SAT induction timed out.

zl2_tagdir_array (71,469 cells) has no submodule but its RAM wrappers, so it
can go through make pnr only once its write buffer and drain choice are a
module of their own.

The flow reads the RTL with slang (SYNTH_HDL_FRONTEND) and skips abc in
the generic synthesis (SYNTH_ARGS = -noabc, and an empty ADDER_MAP_FILE).
Because the flow defines SYNTHESIS, the RAM wrappers take their macro path,
and the fakeram7 and fakeregfile LEF and Liberty files are added to the flow
and to both corners' libraries. The flow optimizes at the slow corner
(CORNER WC) and times both (CORNERS WC BC). The core is filled to 40
percent (25 percent for the units with RAM macros, and 20 percent for
mem_write_control, which has 2,606 port bits), placement density is 0.55,
macros get a 2 um halo, the macros' empty GDS cells are allowed
(GDS_ALLOW_EMPTY = fake.*), and every step runs on two threads unless
NUM_CORES in the environment says otherwise (``NUM_CORES=3 make pnr``).
Hold is repaired to a margin of 10 ps (HOLD_SLACK_MARGIN), because the
routed parasitics of bank_landing took up to 3.2 ps more from macro data
pins than the estimate that the repair works on. The macros hold for
50 ps, so nearly every macro data pin takes hold buffers, and
``syn/pnr/hold_buffers.tcl`` raises the flow's limit of new buffers in
clock tree synthesis and global routing from 20 to 60 percent of the
cells.

The flow refuses any inferred memory over 4,096 bits (SYNTH_MEMORY_MAX_BITS),
because it expects such arrays to be RAM macros. Two flop arrays of the bank
are past that and stay flops, as in ``make synth``: the read-data queue of
zl2_tagdir_egress (7 entries of 598 bits, 4,186 bits), whose depth fits no
macro, and the write buffer of zl2_tagdir_array (12 entries of 655 bits),
which every read searches by set. The limit is raised to their size for
those two units only. The flow counts the write buffer over its whole
address range, 16 entries or 10,480 bits, so its limit is the depth that
``syn/pnr/config.mk`` reads from zl2_tagdir, rounded up to a power of two.

``make pnr`` runs the flow at nice 10 (PNR_NICE) with its work folders in
``build/pnr/<unit>``. It synthesizes first and stops a unit that is past
PNR_MAX_CELLS (60,000 cells), because its layout would take more memory
than a 24 GiB machine has. After the flow, ``syn/pnr/corners.tcl`` loads
the final database with its extracted parasitics and writes the worst setup
and hold slack at each corner and the number of routed signal nets
(``zl2_corners.rpt`` beside the flow's reports). ``syn/pnr/report.py`` reads
that report and the flow's metrics (cells and area after finishing, DRC
count of the detailed router) into one table row, in
``build/pnr/<unit>/summary.txt``. It fails on a missing report or metric, a
missing corner or an unparsed line, and the target fails on an unrouted net,
a DRC violation or a negative slack. ``python3 syn/pnr/report.py
build/pnr/<unit> ...`` prints the table of any units run so far.

A unit that was laid out before its link rows changed can be timed again
on its routed layout under the present SDC, with ``syn/pnr/retime.tcl``
run from the flow on the unit's work folder::

    make -C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/pnr/config.mk PNR_UNIT=remap \
      WORK_HOME=$PWD/build/pnr/remap RUN_SCRIPT=$PWD/syn/pnr/retime.tcl \
      RUN_LOG_NAME_STEM=zl2_retime run

It writes the worst setup and hold slack at each corner and the 20 worst
setup endpoints at WC to ``zl2_retime.rpt`` beside the flow's reports.
Under the SDC of the run it gives the figures of ``zl2_corners.rpt`` again
(remap: +181.6 / +363.6 ps setup, +7.2 / +10.9 ps hold).

``make pnr-timing`` (``UNIT`` as for ``make pnr``) runs the flow's
synthesis of each unit and times its netlist before placement, with ideal
clocks and no wires, under the same SDC (``syn/pnr/synth_timing.tcl``). It
writes the worst setup slack and the 20 worst endpoints to
``build/pnr/<unit>/synth_timing.txt`` and fails on a negative slack. A
through path that cannot fit its ports' budgets shows there in minutes,
before a layout of an hour or more.

``make netlist`` (``UNIT`` as for ``make pnr``) simulates each unit's
synthesized netlist from its make pnr run in Icarus, with the platform's
RVT cell models and our models of the fakeram7 and fakeregfile macros
(``dv/netlist/zl2_macro_models.v``). The netlist starts from X, with every
input at zero and the resets low for 16 cycles, and the test fails if any
control output (a valid, a ready, ``pslverr`` or ``irq``) is X or Z in the
32 cycles after the resets rise. The macro models return read data only in
the cycle after a read and X otherwise.

A netlist of the whole zl2_top at the make pnr build is beyond Icarus on a
24 GiB machine, so the check stays per unit. We measured Icarus 13 with the
same cell and macro models and a testbench that holds every input at zero
(``iverilog -gno-specify``, then ``vvp``):

.. list-table::
   :header-rows: 1

   * - netlist
     - cells
     - elaboration
     - 1,000 cycles
   * - bank_ingress, make pnr synthesis
     - 11,435
     - 3.1 s, 137 MB
     - 2.3 s, 50 MB
   * - zl2_agent, ``make synth`` (full build, hierarchy kept)
     - 118,849
     - 32 s, 1.2 GB
     - 41 s, 434 MB

The make pnr build holds four banks of about 510,000 cells each (the make
pnr synthesis of the bank's units, and the full-build figures of
tagdir_pipe, mig_xfer and mig, which make pnr has not synthesized), two
agents, four ring stops, two bridges and the register block, about 2.8
million cells in all. At the agent's 10 KB per cell the elaboration alone
would need about 28 GB, and at its 0.35 ms per thousand cells and cycle an
idle cycle of the whole build would take about one second, so a top-level
test of a few thousand cycles with traffic would run for hours. A
synthesis of the whole top was therefore not run.

Layout constraints
~~~~~~~~~~~~~~~~~~

The clock is 2500 ps. The register block's pclk is timed at the same period,
because the specification gives it no rate. The two clocks are asynchronous,
and the handshake levels cross through zl2_sync. The request payload
(write, word and data) is loaded on or before the pclk edge that raises the
request and is read two clk synchronizer stages later, and the answer data and
error go back into ``prdata`` and ``pslverr`` the same way behind the
acknowledge. Every path from one clock to the other is therefore bounded to
2500 ps, one period of the faster clock, with ``set_max_delay
-ignore_clock_latency`` (OpenSTA's form of ``-datapath_only``), and hold is
not checked across. No clock groups are declared, because they would leave
these paths untimed. The bounded paths form their own group in the reports
(``path delay``), and in ``make synth-unit UNIT=zl2_csr`` the worst runs
from the request word through the register decode into the answer data.

Every port belongs to one class. A link between two units of the assembled
block is budgeted once, by its arrival. The driving unit must settle its
output that long after the clock edge, so its maximum output delay is the
period less the arrival, and the loading unit sees the link at the arrival,
which is its maximum input delay. Inside a bank, an agent or the bridge's
write path the loading unit also gives up a wire and clock allowance of
100 ps, so the two units' shares add up to 2400 ps. For example, the
tracker must settle ``handoff`` 500 ps after the edge, and the fill buffer
takes it at 600 ps and has 1900 ps left for its own logic. The minimum input
delay is 20 ps, the clock-to-Q of a driving flop with no logic after it,
and the minimum output delay is -20 ps, the hold time of a loading flop with
no logic in front of it. Port delays
refer to the clock at one of the unit's own flops (``-reference_pin``),
because the unit at the other end is clocked through a tree of the same
depth. Taken from the ideal clock, the delays would fail hold at every input
by the unit's own clock insertion delay and run the flow into its limit of
hold buffers.

.. list-table::
   :header-rows: 1

   * - class
     - ports
     - input max / min (ps)
     - output max / min (ps)
     - what drives or loads them in the assembled block
   * - reset and init
     - ``rst_n``, ``presetn``, ``init_done``
     - 500 / 20
     - 1250 / -20 (a bank's ``init_done``)
     - the chip's reset synchronizer over a wire, and zl2_top's init flop.
       A bank's own ``init_done`` goes through the AND of all banks into
       that flop
   * - ring slots
     - ``s_cw_*``, ``s_ccw_*``, ``m_cw_*``, ``m_ccw_*``
     - 400 / 20
     - 2100 / -20
     - the hop register of the neighbouring stop, straight over one stop
       pitch of wire
   * - ejection
     - ``m_ctrl_*``, ``m_data_*`` of the stop, ``s_ring_ctrl_*``,
       ``s_ring_data_*`` of a unit, the write path's ``s_write_arrive``,
       ``s_arrive_bank``, ``s_data_flit`` and ``s_data_header``, and
       ``we`` and ``wdata`` of its write buffer RAM
     - 1100 / 20
     - 1400 / -20
     - the stop's bypass and ejection select after its slot inputs, into
       the agent's, bank's or bridge's ingress register. The bridge's
       write path takes the data ejection through the bridge's source
       decode alone
   * - write buffer address
     - ``m_buffer_write_addr`` of the slot control, ``waddr`` of the write
       buffer RAM
     - 1500 / 20
     - 1000 / -20
     - the ejected flit's bank and that bank's fill half, one select after
       the ejection with a buffer tree it shares with the slot state, into
       the RAM's row write enables
   * - injection
     - ``s_*_valid``, ``s_*_flit`` of the stop, ``m_ring_*_valid``,
       ``m_ring_*_flit`` of a unit
     - 1250 / 20
     - 1250 / -20
     - the unit's lane arbiter, into the stop's two-entry injection queue
   * - injection ready
     - ``s_*_ready`` of the stop, ``m_ring_*_ready`` of a unit
     - 1000 / 20
     - 1500 / -20
     - the queue state gated by the reset, into the unit's lane arbiter
   * - cluster port
     - ``s_req_*``, ``m_rsp_*``, ``m_rdat_*``, ``m_snp_*``, ``s_srsp_*``,
       ``s_wdat_*``, ``s_hint_*``
     - 750 / 20
     - 750 / -20
     - the cores' L1 controllers outside the block, with 30 percent of the
       cycle, as in ``make synth``
   * - AXI and interrupt
     - ``m_axi_*``, ``irq``
     - 750 / 20
     - 750 / -20
     - the SoC interconnect and interrupt controller, likewise
   * - APB (pclk)
     - ``s_apb_*``
     - 750 / 20
     - 750 / -20
     - the SoC's APB bridge, likewise
   * - register links
     - side-band (``m_sb_*``, ``s_sb_*``), ``cfg_*``, pin, query,
       maintenance and error ports
     - 1000 / 20
     - 1500 / -20
     - registered at both ends, between the register block and every bank
       across the die, so most of the cycle is wire
   * - migration links
     - ``mig_running``, ``arb_*``, ``load``, ``load_vector``, ``prox_*``,
       ``m_acc_*``
     - 1250 / 20
     - 1250 / -20
     - logic at both ends, between a bank and the top-level migration
       arbiter or proximity table
   * - inside a bank, an agent or the bridge's write path
     - every other port of a unit of these
     - arrival plus 100 / 20
     - period less arrival / -20
     - another unit of the same block. The arrival is 1250 ps, half the
       cycle, unless the link has its own row in the next table

Paths inside a bank or an agent run through several units in one cycle,
and only a timing of the assembled block could say how much of the cycle
each end needs. A link is therefore split in half unless both of its ends
are known to need another split. These links have their own arrival, named
at both ends in the SDC so that the two units always take the same figure.
A row wins over the port classes, because a few ports inside a bank carry a
class name. The eviction buffer's error report (``m_err_*``), for example,
goes into the tag block's error select and not to the register block.

.. list-table::
   :header-rows: 1

   * - link
     - arrival (ps)
     - reason
   * - ``handoff`` of zl2_tracker into zl2_fill_buffer
     - 500
     - a decode of the tracker's entry states, which the fill buffer's offer
       takes with its candidate check in the same cycle
   * - ``wb_core`` and ``wb_txn`` of zl2_tracker
     - 150
     - plain fields of the tag block's data register
   * - ``wr_beat``, ``wr_core`` and ``wr_snoop`` of zl2_bank_landing
     - 250
     - fields of the same register, with the op compare
   * - ``wb_match`` and ``wb_index`` of zl2_tracker
     - 800
     - the tracker's writeback lookup, a compare against every entry, which
       has 550 ps after the allowance and took 509 ps before placement
   * - ``wr_valid`` and ``wr_index`` of zl2_bank_landing
     - 850
     - the lookup's match through the tag block's route select (two gates,
       50 ps). The landing buffer then has 300 ps until its completion
       (``done_*``) settles at the half split, where the tracker and the
       fill buffer take it
   * - ``look_set``, ``look_tag`` and ``look_lane`` of zl2_tracker, from
       zl2_tagdir_pipe
     - 450
     - stage C's registers through the lane select, whose select drives a
       large buffer tree. The pipe settles them at 436 ps before placement.
       The answer keeps the half split, because the pipe's decision needs
       about 1,120 ps after it. The tracker compares the lines at B, so the
       answer only selects a registered hit and meets with 140.2 ps to
       spare (``make pnr-timing UNIT=tracker``)
   * - ``busy_set`` of zl2_tracker, from zl2_tagdir_pipe
     - 250
     - the registered sets of stage B. The pipe registers the busy ways at
       the half split
   * - ``snoop_credit`` of zl2_tagdir_egress into zl2_tracker and
       zl2_evict
     - 250
     - the egress's credit counters compared with zero. The snoop that the
       tracker picks with them keeps the half split
   * - ``ack_valid``, ``ack_comp``, ``ack_core`` and ``ack_txn`` of
       zl2_tracker, ``ack_core`` of zl2_evict
     - 250
     - fields of the tag block's control register, and the op compare for
       the valid and the kind. The tracker retires the entry by the half
       split
   * - ``lock_busy`` of zl2_tracker and zl2_evict
     - 2000
     - an OR of the two flags and an AND into a register of the tag block
   * - ``park_ready`` of zl2_mig_xfer into zl2_bank_ingress (``park_room``)
       and zl2_tagdir_pipe
     - 250
     - the park buffer's room flop and a decode of the lock state. The
       request slots make ``m_park_valid`` from it with one gate, which
       keeps the half split
   * - ``fc_valid`` of zl2_mig into zl2_heat
     - 300
     - a decode of the swap engine's destination state and a sent flag,
       which zl2_heat turns into ``pq_ready`` in the same cycle
   * - ``s_read_line`` of zl2_mem_write_control
     - 400
     - the head of the bridge's read queue, a read of the queue's flops
   * - ``m_read_hold`` of zl2_mem_write_control
     - 1800
     - the compare of the read queue head with every write slot. It gates
       the bridge's read issue, which has 600 ps after the allowance for the
       loads that it enables
   * - ``m_write_error`` and ``m_write_error_addr`` of
       zl2_mem_write_control
     - 2000
     - the AXI write response with its slot's address, which the bridge
       only registers for the error report
   * - ``fwd_ready`` of zl2_remap into zl2_mshr
     - 2000
     - the remap's read arbitration, which takes the tag pipe's
       ``lk_valid`` at the half split. The MSHR only loads it into its
       lookup request flop (59 ps before placement)
   * - ``inv_ready`` of zl2_remap into zl2_evict
     - 1800
     - the same arbitration for the inverse port. The eviction buffer pushes
       its inverse order queue and sets the entry's sent flag with it, with
       359 ps to spare before placement
   * - ``mv_valid`` of zl2_place into zl2_mig
     - 150
     - a flop of zl2_place (101 ps before placement). The swap engine
       answers ``mv_ready`` in the same cycle, by the half split
   * - ``busy`` of zl2_tracker into ``tracker_busy`` of zl2_bank_ingress
     - 200
     - a decode of the tracker's entry states. The request slots count the
       free entries and compare the count with their promises to make
       ``tracker_spare``, which the tag block takes at the half split
   * - ``inv_rsp_*`` of zl2_remap into zl2_evict
     - 250
     - the remap's answer flops. The eviction buffer releases the entry and
       builds its error report from the answer in the same cycle
   * - ``ev_look_set`` and ``ev_look_tag`` of zl2_tagdir_pipe into
       ``look_set`` and ``look_tag`` of zl2_evict
     - 450
     - the stage C registers that the tracker's lookup also reads, without
       its lane select. The answer keeps the half split for the pipe's
       decision, as the tracker's does
   * - ``wr_ack_*`` of zl2_evict
     - 250
     - decoded from the tag block's control register, like the tracker's
       acks
   * - ``wake_*`` and ``maint_done_*`` of zl2_evict into ``wake_*`` of
       zl2_tracker and ``ev_valid``, ``ev_written`` and ``ev_cause`` of
       zl2_maint
     - 1100
     - the release of a maintenance entry. The acked bridge's owner entry
       is looked up and its flags are selected (475 ps after the acks
       before placement). The tracker sets its entry done and the
       maintenance unit finishes its command
   * - ``m_err_valid`` of zl2_evict
     - 1000
     - the tag block's error select turns it into the buffer's own
       ``poison_ready`` and the pipe's ``err_port_busy``, which take it at
       the half split
   * - ``m_err_cause`` and ``m_err_addr`` of zl2_evict
     - 2000
     - they pass only the tag block's and the bank's error selects into the
       bank's error register

The agent's links have rows of their own, because three paths of the
assembled agent run through two units in one cycle. A request is translated
by the remap cache and checked for a credit by the table in the cycle it is
accepted, the table's age pick sends a waiting lookup and frees its slot in
the lookups, and the header of a write-data flit is read from the snoop
unit or the table by the ID on the cluster port. At 512 bits the agent
registers that header with a line's first beat, so the read ends in a flop
and not on the ring. The request's remap lookup has a read port of its
own, which compares the tag with all 64 entries of a cache at once, so
nothing but the request page and core steers it. In the make pnr synthesis
the answer takes 678 ps (1,084 ps with a set select in front of the
compare), and the table's credit check and injection load take about
390 ps after it.

.. list-table::
   :header-rows: 1

   * - link
     - arrival (ps)
     - reason
   * - ``lookup_page`` and ``lookup_core`` of zl2_agent_remap
     - 750
     - the cluster port's request page and core, wired straight to the
       caches
   * - ``lookup_cpn`` of zl2_agent_remap into ``request_cpn`` of
       zl2_agent_table
     - 1700
     - the request's CPN. The table has 700 ps after the allowance for its
       credit check and injection load
   * - ``data_tracker`` of zl2_agent_snoop and ``writeback_entry`` of
       zl2_agent_table
     - 750
     - the cluster port's write-data ID, driven by the L1 like the rest of
       the port
   * - the write-data header (``data_dst``, ``data_core``, ``data_txn``,
       ``data_addr`` and ``data_cpn`` of zl2_agent_snoop,
       ``writeback_dst``, ``writeback_addr`` and ``writeback_cpn`` of
       zl2_agent_table)
     - 2300
     - registered by the agent with the first beat after its kind select
       (50 ps)
   * - ``pending``, ``pending_page`` and ``pending_core`` of
       zl2_agent_lookup into the table's ``lookup_*``
     - 300
     - the lookups' slot flops and a state decode (230 ps before
       placement)
   * - ``lookup_issued`` of zl2_agent_table into ``issued`` of
       zl2_agent_lookup
     - 1900
     - the table's age pick (about 690 ps), which the lookups load into
       their slot state alone
   * - ``request_hold`` and ``relookup_ready`` of zl2_agent_table
     - 150
     - the agent's yield flop
   * - ``relookup_page`` and ``relookup_core`` of zl2_agent_table
     - 650
     - a retried entry's page, read by its registered index (532 ps before
       placement)
   * - ``second_page`` and ``second_core`` of zl2_agent_remap
     - 700
     - that page or the hint register, through the agent's select
   * - ``update_select`` and ``update_page`` of zl2_agent_remap
     - 250
     - the map queue heads and the yield flop, through the agent's select
   * - ``install_pending``, ``install_core``, ``install_page`` and
       ``install_cpn`` of zl2_agent_lookup, into zl2_agent_remap and the
       agent
     - 700
     - picked from the lookups' own flops
   * - ``install_probe`` of zl2_agent_remap
     - 800
     - a pending install that no retry of its core holds off. It steers the
       second port in place of ``install_valid``, which also takes the
       yield and map-update terms
   * - ``install_hold`` into zl2_agent_lookup
     - 900
     - the agent's compare of the install core with a retry's core, which
       the lookups turn into ``install_valid`` in the same cycle
   * - ``second_cpn`` of zl2_agent_remap into ``relookup_cpn`` of
       zl2_agent_table
     - 2100
     - the second port's answer, which ends in the table's CPN
   * - ``second_hit`` of zl2_agent_remap into ``hint_hit`` of
       zl2_agent_lookup
     - 2050
     - the lookups' hint filter and slot loads take about 290 ps after it
   * - the unexpected-event and overflow flags of the agent units
       (``fill_unexpected``, ``slot_overflow``, ``event_unexpected`` and
       the like)
     - 2400
     - read only by the agent's bound checker

Layout figures
~~~~~~~~~~~~~~

``syn/pnr/report.py`` gives one row per unit after ``make pnr
UNIT=<unit>``. Cells are the standard cells after the flow, with tap cells
and clock and repair buffers but without fillers. Area is theirs and the
macros', in square microns. Nets are the signal nets with two or more pins,
and routed nets those of them with wires. DRC is the count of the detailed
router. Slack is the worst over the clock groups at each corner, timed with
the parasitics extracted from the routed layout. A unit meets the layout
targets when every net is routed, the router reports no DRC violation and
no slack is negative at either corner.

The figures of every unit laid out under these constraints are in the
README (Measured results). The units that fail, that were laid out only
under earlier constraints or that have not been laid out are listed in
Known issues.

Not run
-------

None of the ``make synth`` figures include wires or a buffered reset. mem,
csr and top have not been run by ``make synth`` since its first full run,
and the cluster stop was last timed on an earlier version (Cluster stop
with its endpoints). The units
of ``make pnr`` that have not been through the flow are listed in Known
issues. The whole zl2_top netlist has not been simulated (Layout, the
paragraph after ``make netlist``).
