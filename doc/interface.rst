Zarasai-L2 interface specification
===================================

Zarasai-L2 is a shared, inclusive L2 cache for the cores of NUM_BANKS/2
two-core clusters. This page gives everything that can be seen at its ports:
the signals, the messages on each channel, the order in which things happen
where requests meet, what the resets do, and the registers. A testbench built
from this page alone should be able to drive the block and check every answer.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - values
     - default
     - meaning
   * - NUM_BANKS
     - 4, 8, 16
     - 16
     - banks, and also cores; clusters are NUM_BANKS/2
   * - BANK_BYTES
     - 65536 to 2097152, a power of two
     - 2097152
     - capacity of one bank
   * - RING_DATA_W
     - 256, 512
     - 512
     - payload bits of a data-ring flit
   * - REMAP_ENTRIES
     - 128 to 1024, a multiple of 8
     - min(1024, BANK_BYTES/512)
     - forward and inverse remap entries per bank

Core k belongs to cluster k/2 and is core k%2 within it. Banks 2c and 2c+1
sit at the ring stop of cluster c. Software and cores only ever see OS
physical addresses. Migration between banks changes latency and nothing else.

Inside the block, each bank, agent and ring stop has an identity port in
place of a number parameter, so that one hardened bank (or agent, or stop)
can be placed at every position. zl2_top ties each to a constant. The ports
must not change after reset, and make synth and make pnr set a false path
from them.

.. list-table::
   :header-rows: 1

   * - unit
     - port
     - width
     - value
   * - zl2_bank
     - bank_id
     - log2(NUM_BANKS)
     - bank number, 0 to NUM_BANKS-1
   * - zl2_agent
     - cluster_id
     - log2(NUM_BANKS/2)
     - cluster number, 0 to NUM_BANKS/2-1
   * - zl2_ring
     - stop_id
     - 4
     - stop number, 0 to NUM_BANKS/2+1 (bridge 0 at 0, bridge 1 at
       NUM_BANKS/4+1)

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - clk
     - in
     - clock of the cluster ports, the ring, the banks and the AXI masters
   * - rst_n
     - in
     - synchronous active-low reset of the clk domain
   * - pclk
     - in
     - APB clock, asynchronous to clk
   * - presetn
     - in
     - synchronous active-low reset of the pclk domain

Every port's ready (and every AXI valid) is low while the logic behind it is
in reset. After rst_n is released every bank clears the valid bits of its tag, remap
and counter arrays in one sweep. Until every bank has finished, all cluster ports
hold their ready outputs low and STATUS.INIT_DONE reads 0. The first request
can be accepted in the cycle after INIT_DONE rises.

A clk reset alone clears all cache state and every register of the clk
domain, and abandons outstanding AXI transactions. The memory side must be
reset with it, because a late AXI response is not expected. An APB access to a
clk-domain register while clk is in reset or in the init sweep completes with
PSLVERR set and read data zero. One in flight when rst_n falls completes,
normally or that way, within one clk cycle and four pclk cycles. One that
starts within one clk cycle and three pclk cycles after INIT_DONE rises, or
within twelve pclk cycles and eight clk cycles after rst_n rises (after
presetn rises, if a pclk reset ends later), can still complete that way.
This is because the register block serves nothing after a clk reset until
both its clock domains have seen the reset. At power-on presetn must be low
together with rst_n for at least one clk cycle and three pclk cycles.

A pclk reset alone abandons any APB access in flight. The clk-domain
registers and the cache are untouched, and traffic on the cluster and AXI
ports continues. The first APB access after presetn rises behaves normally,
unless a clk reset has just ended (above).
Note that an access to a clk-domain register that has had one access cycle
with presetn high is still carried out on clk, although it gets no pready,
unless it was still waiting behind an access cut by an earlier pclk reset.
A second pclk reset drops such an access. An APB access after presetn rises
waits until the cut access has finished.

Cluster port
------------

Each cluster has one coherent port made of seven channels. Every channel
transfers on a clock edge where valid and ready are both high, and a valid
once raised stays up with its payload stable until it is taken. Signals of
cluster c sit at bit c of the one-bit vectors and at bits [c*W +: W] of the
wider ones.

.. list-table:: Channels
   :header-rows: 1

   * - channel
     - direction
     - carries
   * - req
     - cluster to L2
     - read shared, read unique, upgrade and writeback requests
   * - rsp
     - L2 to cluster
     - upgrade grants, writeback go and writeback acknowledgment
   * - rdat
     - L2 to cluster
     - read data, two 256-bit beats per line
   * - snp
     - L2 to cluster
     - invalidate and downgrade snoops
   * - srsp
     - cluster to L2
     - clean snoop acknowledgments
   * - wdat
     - cluster to L2
     - writeback data and dirty snoop data, two 256-bit beats per line
   * - hint
     - cluster to L2
     - TLB-fill hints

.. list-table:: Signals (widths per cluster)
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - s_req_valid / s_req_ready
     - in / out
     - 1
     - handshake
   * - s_req_core
     - in
     - 1
     - core within the cluster
   * - s_req_op
     - in
     - 2
     - 0 read shared, 1 read unique, 2 upgrade, 3 writeback
   * - s_req_id
     - in
     - 4
     - request tag, unique among the core's outstanding requests
   * - s_req_addr
     - in
     - 44
     - OS physical byte address; bits [5:0] are ignored
   * - m_rsp_valid / m_rsp_ready
     - out / in
     - 1
     - handshake
   * - m_rsp_core
     - out
     - 1
     - core within the cluster
   * - m_rsp_id
     - out
     - 4
     - tag of the request answered
   * - m_rsp_op
     - out
     - 2
     - 0 upgrade grant, 1 writeback go, 2 writeback acknowledgment
   * - m_rsp_err
     - out
     - 1
     - the request failed on an uncorrectable error
   * - m_rdat_valid / m_rdat_ready
     - out / in
     - 1
     - handshake
   * - m_rdat_core
     - out
     - 1
     - core within the cluster
   * - m_rdat_id
     - out
     - 4
     - tag of the request answered
   * - m_rdat_state
     - out
     - 2
     - state granted: 1 S, 2 E, 3 M
   * - m_rdat_beat
     - out
     - 1
     - 0 for bytes 0 to 31 of the line, 1 for bytes 32 to 63. The two beats
       of a line come in either order, and beats of different lines may
       interleave
   * - m_rdat_last
     - out
     - 1
     - marks the second beat of the line
   * - m_rdat_err
     - out
     - 1
     - the data is not trustworthy (uncorrectable error, poison, AXI error)
   * - m_rdat_data
     - out
     - 256
     - data, byte i of the beat at bits [8i+7:8i]
   * - m_snp_valid / m_snp_ready
     - out / in
     - 1
     - handshake
   * - m_snp_core
     - out
     - 1
     - core within the cluster
   * - m_snp_op
     - out
     - 1
     - 0 invalidate, 1 downgrade to S
   * - m_snp_id
     - out
     - 8
     - snoop tag, returned with the answer
   * - m_snp_addr
     - out
     - 44
     - OS physical address of the line, bits [5:0] zero
   * - s_srsp_valid / s_srsp_ready
     - in / out
     - 1
     - handshake
   * - s_srsp_core
     - in
     - 1
     - core within the cluster
   * - s_srsp_id
     - in
     - 8
     - tag of the snoop answered
   * - s_wdat_valid / s_wdat_ready
     - in / out
     - 1
     - handshake
   * - s_wdat_core
     - in
     - 1
     - core within the cluster
   * - s_wdat_kind
     - in
     - 1
     - 0 writeback data, 1 snoop data
   * - s_wdat_id
     - in
     - 8
     - request tag (writeback, bits [3:0]) or snoop tag (snoop data)
   * - s_wdat_beat / s_wdat_last
     - in
     - 1 / 1
     - as on rdat, except that the cluster sends the two beats of a line one
       after the other, with no beat of another line between them
   * - s_wdat_data
     - in
     - 256
     - data, as on rdat
   * - s_hint_valid / s_hint_ready
     - in / out
     - 1
     - handshake
   * - s_hint_core
     - in
     - 1
     - core within the cluster
   * - s_hint_page
     - in
     - 32
     - OS page number (PA[43:12]) just installed in the core's TLB

Coherence at the cluster port
-----------------------------

The L2 keeps a MESI directory for every line it holds, with one sharer bit
per core, and it is inclusive: a core can hold a line only while the L2 holds
it. A read shared is answered with data in S, or in E when no other core holds
the line. A read unique is answered with data in M after every other copy has
been invalidated. An upgrade is answered on rsp with an upgrade grant (the
core now holds M) when the core is still a sharer. If it has lost its copy,
the upgrade is handled as a read unique and answered on rdat with M.

A writeback is sent for a line in M. The L2 answers writeback go when the core
is still the owner, and the core then sends the line as two beats on wdat with
kind 0 and the request tag. When the core is no longer the owner (a snoop has
already taken the data), the L2 answers writeback acknowledgment and the core
sends nothing. Clean lines (E or S) are dropped silently. A snoop may later
find a core that has dropped the line, which then answers with a clean
acknowledgment.

A snoop is answered either with one transfer on srsp (no dirty data) or with
two beats on wdat with kind 1 and the snoop tag (dirty data). An invalidate
leaves the core in I. A downgrade leaves it in S, and a core that held E or M
keeps reading its copy. A downgrade goes only to the line's owner, the core
granted E or M, and the downgrade or a snoop of its writeback ends that
ownership. So a core that holds the line in S, or whose writeback buffer has
already given the data to a snoop, is never sent a downgrade.

Read data with m_rdat_err leaves the core in I, whatever state the beat
carries, and the L2 takes the core out of its directory. It sends that core no
snoop for the line until the core requests the line again.

The cluster must keep four rules, which the L2 relies on:

* It answers a snoop within 16 cycles of taking it, and never waits for one of
  its own requests before answering.
* It does not request a line while its writeback of that line has not been
  answered with writeback go or writeback acknowledgment, and it has at most
  one request outstanding per line per core.
* A line waiting in its writeback buffer answers snoops with its data, and
  the writeback then completes with whatever the L2 answers.
* It takes rdat, rsp and snp transfers without waiting on any request
  channel (it may stall them for backpressure, but not indefinitely).

A request is complete when its last rdat beat or its rsp transfer has been
taken. Requests of one core to different lines complete in any order.

Every request is answered exactly once, and never with a retry. A bank that
cannot take a request at once (a full forward, home or park queue, or a merge
that came after its fill) answers the cluster's agent with RETRY inside the
L2, and the agent sends the request again after a backoff, so the cluster
sees only a longer wait.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - two cores request the same line
     - served one at a time in an order the L2 chooses; every answer is
       coherent with that order
   * - a snoop and the data for the same line to the same core
     - the L2 sends no snoop for a line to a core between granting it and the
       cluster taking the last beat (or the rsp) of that grant
   * - a snoop for a line the core has requested but not yet been granted
     - the core holds I and answers with a clean acknowledgment; its request
       is answered later with fresh data
   * - a writeback and a snoop for the same line
     - the snoop takes the data from the writeback buffer, and the writeback
       is answered with writeback acknowledgment. After a downgrade the core
       stays in the directory as a sharer until it is snooped again, so
       another core's read shared is then answered in S
   * - an upgrade from a core that has lost its copy
     - handled as a read unique
   * - stores from two cores to one line
     - serialized by ownership; the final memory value is the last owner's
   * - a request to a page being migrated
     - parked and served after the move; the order of such requests is kept
       per core and line, and is free otherwise
   * - a TLB-fill hint and any request
     - hints change no data, state or order; a hint may be dropped
   * - a line written back and read again
     - memory never returns the old value: a read of a line waits until the
       write of that line has its AXI write response
   * - two AXI transactions to different lines
     - issued and completed in any order
   * - a fill that needs the way of a line whose inverse entry fails parity
     - the line is lost. It is not written back or back-invalidated, because
       its PA is unknown, so dirty data in the L2 is dropped and L1 copies are
       left where they are. The loss is logged with cause 0 and the line's
       cache address (frame and line) in ERR_ADDR, besides the remap parity
       error (cause 2). The inverse set is quarantined, so every later request
       to a page of it, the lost line included, is answered with the error
       flag, and a writeback of such a line is acknowledged with the error
       flag and dropped. No other line of that inverse set is chosen as a
       victim again

Latency
-------

At zero load in the full build a read hit in a bank at the requesting
cluster's own stop returns its first rdat beat at most 12 cycles after the
request is taken, and a hit in the farthest bank at most 28 cycles after.

Memory ports
------------

Two AXI4 masters, m_axi0 and m_axi1, with 44-bit addresses, 256-bit data and
4-bit IDs carry every line that leaves or enters the L2, as one INCR burst of
two beats (AxLEN 1, AxSIZE 5) at the line's OS address. The line with OS
address bit 12 clear uses m_axi0, the others use m_axi1. All signals of AXI4
are present with the prefix m_axiN\_ (awid, awaddr, awlen, awsize, awburst,
awlock, awcache, awprot, awqos, awvalid, awready, wdata, wstrb, wlast, wvalid,
wready, bid, bresp, bvalid, bready, arid, araddr, arlen, arsize, arburst,
arlock, arcache, arprot, arqos, arvalid, arready, rid, rdata, rresp, rlast,
rvalid, rready). AxCACHE is 4'b0011, AxPROT 3'b000, AxLOCK 0, AxQOS 0, WSTRB
all ones. Writes and reads may be outstanding on every ID at once. A read
response other than OKAY makes the L2 answer the request that missed with
m_rdat_err set and not keep the line. Every request merged into that miss is
answered the same way. A read or upgrade of the line that reaches its bank
while the miss is open merges into it if the OS home takes it before the fill
has left and fewer than four have merged, and is otherwise retried inside the
L2.

AXI read and write errors are logged by their bridge, as source 16 + n, and
set IRQ_STATUS bit 3 or 4. A read burst counts as one error however many of
its beats fail. When a bridge meets a read error and a write error in the
same cycle, both are counted and the read error is the one logged.

APB port
--------

APB4 slave with the prefix s_apb\_ on pclk: psel, penable, pwrite,
paddr (16 bits, [1:0] ignored), pwdata (32), pstrb (4, writes of fewer than
four bytes are taken whole), pprot (3, ignored), pready, prdata (32),
pslverr. Register accesses to the clk domain cross the clock boundary and
hold pready low for a few cycles of both clocks. Accesses to an address not
listed complete with PSLVERR. A write to a read-only register changes
nothing, apart from the ERR_INFO clear by ERR_ADDR_HI, and a read of a
write-only register returns 0. Neither sets PSLVERR.

The interrupt output irq is level, synchronous to clk, and high while any bit
of IRQ_STATUS & IRQ_ENABLE is set.

Registers
---------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x000
     - ID
     - RO
     - 0x5A4C3200, readable in every reset state of clk
   * - 0x004
     - VERSION
     - RO
     - 0x00010000, readable in every reset state of clk
   * - 0x008
     - CONFIG
     - RO
     - [4:0] log2 NUM_BANKS, [12:8] log2 BANK_BYTES, [16] RING_DATA_W is 512,
       [27:20] REMAP_ENTRIES/8
   * - 0x00C
     - STATUS
     - RO
     - [0] INIT_DONE, [1] a swap holds its permit. A trigger, pin or homing
       swap that waits to ask for its permit does not set it, so the bit can
       read 0 between two swaps
   * - 0x010
     - CTRL
     - RW
     - [0] migration enable, [1] solo trigger enable, [2] sharer trigger
       enable, [3] scrub on correct enable; reset 0x0000000E
   * - 0x014
     - THRESH
     - RW
     - [5:0] T1, [15:8] T2; reset T1 = 8, T2 = 32
   * - 0x018
     - RATE_CAP
     - RW
     - [15:0] least cycles between two migration starts on the chip; reset 256
   * - 0x020
     - IRQ_STATUS
     - RW1C
     - [0] ECC uncorrectable, [1] tag parity, [2] remap parity, [3] AXI read
       error, [4] AXI write error, [5] poisoned line left the cache (flushed,
       invalidated, or evicted by a swap), [6] pin failed, [7] maintenance
       command finished
   * - 0x024
     - IRQ_ENABLE
     - RW
     - the same bits; reset 0
   * - 0x028
     - ERR_INFO
     - RO
     - first error since the last clear: [31] valid, [30] MULTIPLE (more
       than one error since the last clear), [20:16] source (the bank
       number, or 16 plus the bridge number for a bridge), [15:8] errors
       since the last clear, saturating at 255, [3:0] cause, the bit number
       of IRQ_STATUS
   * - 0x02C
     - ERR_ADDR_LO
     - RO
     - PA[31:0] of the first error's line. For a victim lost to an inverse
       parity error it is the line's cache address (frame and line), because
       the PA is unknown
   * - 0x030
     - ERR_ADDR_HI
     - RO
     - [11:0] PA[43:32]; writing any value clears ERR_INFO
   * - 0x040
     - PIN_PAGE
     - RW
     - [31:0] OS page number (PA[43:12]) for the next pin command; reset 0
   * - 0x044
     - PIN_CMD
     - WO
     - a write starts a command on PIN_PAGE: [3:0] destination bank (bits
       at and above log2(NUM_BANKS) are ignored), [8] unpin instead of pin;
       completes with PSLVERR while PIN_STATUS.BUSY
   * - 0x048
     - PIN_STATUS
     - RO
     - [0] BUSY, [1] DONE, [2] FAILED, [7:4] cause of a failure (1 no
       permit for the swap, or the page moved while the command was on its
       way, 2 no frame, 3 the page or the frame's occupant is
       pinned elsewhere, 4 no table space or a quarantined table set,
       5 a quarantined set in a frame, or a destination set whose every
       way is reserved or poisoned, 6 a remap parity error on the page or
       its frame); DONE and FAILED clear when a command starts; reset 0
   * - 0x04C
     - MAP_QUERY
     - WO
     - a write of an OS page number looks up where the page lives now; the
       write completes once the answer is in MAP_RESULT and MAP_FRAME
   * - 0x050
     - MAP_RESULT
     - RO
     - [0] DONE, [1] moved (the page's frame is not its own frame), [2]
       pinned, [3] parity error, [16] CPN[32]; DONE clears when a query
       starts; reset 0
   * - 0x054
     - MAP_FRAME
     - RO
     - CPN[31:0] of the page's frame; its low log2(NUM_BANKS) bits are the
       bank that holds the page
   * - 0x060
     - MAINT_ADDR_LO
     - RW
     - [31:6] PA[31:6] of the line for a maintenance command by address;
       reset 0
   * - 0x064
     - MAINT_ADDR_HI
     - RW
     - [11:0] PA[43:32]; reset 0
   * - 0x068
     - MAINT_CMD
     - WO
     - a write starts a maintenance command: [1:0] operation (1 clean,
       2 invalidate, 3 flush), [2] by set and way instead of by address,
       [7:4] way, [11:8] bank, [26:16] set (bank and set bits at and above
       log2(NUM_BANKS) and log2(sets per bank) are ignored). Completes with
       PSLVERR, starting nothing, while MAINT_STATUS.BUSY or for operation 0
   * - 0x06C
     - MAINT_STATUS
     - RO
     - [0] BUSY, [1] DONE, [2] ERROR, [3] FOUND (a valid line was there),
       [4] WRITTEN (the command wrote the line to memory, clear when the
       write failed), [5] POISONED (the line was poisoned), [11:8] cause of
       an error (1 uncorrectable data error, 2 tag parity error in the set,
       3 remap parity error, 4 AXI write error). A command ends with DONE or
       with ERROR, never both. DONE, ERROR and the flags clear when a command
       starts; reset 0
   * - 0x100 + 0x40*b
     - BANK_LOCAL_HITS
     - RO
     - read shared and read unique hits (an upgrade handled as read unique
       included) and upgrade grants at bank b for a core at the bank's stop.
       Writebacks, requests merged into a miss and requests to a poisoned line
       are not counted
   * - 0x104 + 0x40*b
     - BANK_REMOTE_HITS
     - RO
     - the same for cores at other stops
   * - 0x108 + 0x40*b
     - BANK_MISSES
     - RO
     - requests that missed at bank b and went to memory, counted at the
       bank where they missed and not at the OS home
   * - 0x10C + 0x40*b
     - BANK_MIGRATIONS
     - RO
     - swaps completed with bank b as source or destination
   * - 0x110 + 0x40*b
     - BANK_CANCELS
     - RO
     - migrations started at bank b and cancelled, and triggers at bank b
       dropped because placement held an earlier one
   * - 0x114 + 0x40*b
     - BANK_ECC_CORRECTED
     - RO
     - single-bit errors corrected
   * - 0x118 + 0x40*b
     - BANK_ECC_UNCORRECTABLE
     - RO
     - double-bit errors found
   * - 0x11C + 0x40*b
     - BANK_PARITY
     - RO
     - tag and remap parity errors found
   * - 0x120 + 0x40*b
     - BANK_STATUS
     - RO
     - [0] init done, [1] a set is quarantined

Counters are 32 bits, wrap, and are cleared by a clk reset only. A C header
with these offsets is in sw/zl2_regs.h.

Every error event sets its IRQ_STATUS bit and adds one to the count in
ERR_INFO, also when several events arrive in the same cycle, from one bank or
from several. ERR_INFO and ERR_ADDR keep the first event since the last clear,
and any later one sets MULTIPLE. Of the events of one cycle, the one logged
comes from the lowest source (banks before bridges). Within a bank the order
is tag parity, uncorrectable data error, a victim lost to an inverse-table
parity error, remap parity, and a removed poisoned line last. An error met
by the bank's second issue lane waits for a cycle in which the bank has no
other error event, so it is logged on its own. For example, a tag parity error and an
uncorrectable data error found by one bank in the same cycle set IRQ_STATUS
bits 0 and 1, log the tag parity error, and leave ERR_INFO with MULTIPLE set
and a count of 2.

Pins and page queries
---------------------

A pin moves one OS page to a chosen bank and keeps it there. Software writes
the page to PIN_PAGE and the bank to PIN_CMD, and polls PIN_STATUS until BUSY
falls. On DONE the page lives in the chosen bank and is pinned: no trigger,
frame choice, counter replacement or remap victim choice moves it until an
unpin (PIN_CMD with bit 8) clears the pin bit. Pinning a page to the bank
that already holds it only sets the bit. A pin that cannot complete ends with
FAILED and its cause, sets IRQ_STATUS bit 6, and leaves the page where it was
with its pin bit as before. Only one pin command runs at a time. An unpin
ignores the bank field and ends with DONE, also for a page that was not
pinned. If the page's bank is in another swap, the unpin waits for that
swap to end, because software expects an unpin to take effect whatever the
triggers are doing. Once a pin or unpin has reached the bank that holds its
page, no other swap may start with that bank and one of the four swap slots
is kept for it. An unpin therefore waits for at most one swap, the one
that holds its bank or that the bank's swap engine has already begun when it
arrives (or, with four swaps running elsewhere, the first of them to end),
and then at most NUM_BANKS + 2 cycles for its permit. A pin asks for its
permit once and waits only for a swap that its page's bank has started, as
described below. A pin refused for table
space (cause 4) has made the full table set name a victim mapping whose
homing swap moves no pinned page, wherever that page's home is, and the
mapping is sent home. A retry of the pin before that homing swap has run
meets the full set again, and STATUS bit 1 can read 0 while the homing swap
still waits. A set in which every mapping
would move a pinned page names no victim, and pins into it fail until one of
those pages is unpinned.

A write to MAP_QUERY looks the page up at its OS home bank, and MAP_RESULT
and MAP_FRAME give the answer once MAP_RESULT.DONE is set. The answer is
exact between swaps. During a swap of that page it gives the old or the new
frame. A page pinned in its own frame keeps a forward entry for the pin bit,
so it reads pinned and not moved.

A pin runs as a forced swap, which neither the migration enable (CTRL bit 0)
nor the rate cap holds back. A pin waits for a swap that its page's bank has
started, and then fails with cause 1 if either bank of the pair is in another
swap or the page has moved. It also fails with cause 1 when four swaps are
running or a running swap streams over a ring link that the pair would use.
A pin is counted in BANK_MIGRATIONS of both banks when it moves the page. A
pin that fails after asking for its swap counts in BANK_CANCELS of the bank
that held the page, and every pin failing with cause 1 or 4 has asked. A pin
whose page is pinned to another bank fails with cause 3 before asking, and
one failed at the page's home with cause 6 never reaches that bank, so
neither is counted. A pin that only sets or clears the pin bit is never
counted in BANK_MIGRATIONS.

The enable and the rate cap are read only when a swap asks for its permit.
Clearing the enable or raising the rate cap while swaps run lets those swaps
finish, and STATUS bit 1 stays high until the last of them has released its
permit. The rate cap counts the cycles since the last swap start on the chip,
forced ones included, and counts as met out of reset. A swap asking earlier
is refused and counted in BANK_CANCELS.

A bank's placement logic holds one trigger at a time, from the access that
fires it until its cancellation or until the bank's swap engine takes its
request. A trigger that fires at the bank in that time is dropped and counted
in BANK_CANCELS of the bank, so a burst of accesses to a hot page counts one
cancellation for every trigger that placement could not take.

Once both frames are locked the table changes are committed, so a swap always
completes from there. An uncorrectable data error or a tag parity error on a
line in transfer does not stop it. The line is handled as described below, and
a pin that moved the page reports DONE. A parity error found in a remap table
row before the lock cancels the swap, and a pin ends with FAILED. The cause
is 6 when one of the swap's lookups (the page's home row or the frame's
occupant) reads the bad row, and 4 when the error is met while the swap
reserves its table entries, because a set that fails parity is quarantined
and a reservation that finds no usable entry reports no table space. Which of
the two a pin sees depends on whether its lookups had passed the row before
the error appeared.

A clk reset abandons every swap in flight with the rest of the cache state.
The remap tables come back empty, so every page is in its own frame again and
unpinned, and PIN_STATUS and MAP_RESULT read 0. A pin in progress is lost
without an interrupt. A pclk reset alone does not touch a pin or a query in
progress, because their registers are in the clk domain. The pin runs to its
end, and PIN_STATUS shows the outcome at the first read after presetn rises.
A MAP_QUERY write abandoned by the pclk reset still completes its lookup.

Maintenance
-----------

A maintenance command acts on one line of the L2 and every L1 copy of it.
Software writes the line's PA to MAINT_ADDR_LO and MAINT_ADDR_HI (or names a
bank, set and way in MAINT_CMD itself), writes the operation to MAINT_CMD and
polls MAINT_STATUS until BUSY falls. Only one command runs at a time. Every
finished command sets IRQ_STATUS bit 7, whatever its outcome.

.. list-table::
   :header-rows: 1

   * - operation
     - effect on a line found in the L2
   * - clean (1)
     - an L1 that holds the line in E or M is snooped down to S and gives up
       its dirty data; the line, if dirty, is written to memory and kept
       clean. Every copy stays valid
   * - invalidate (2)
     - every L1 copy is invalidated and the line leaves the L2. No data is
       written to memory, dirty data included
   * - flush (3)
     - every L1 copy is invalidated, a dirty L1 copy giving up its data, the
       line is written to memory if dirty and leaves the L2

By address, the command goes to the page's OS home bank, which reads its
forward table and sends it on to the bank that holds the page now. A command
that meets a frame being swapped waits for the swap and then acts on the
page wherever the swap left it, and one that finds the page gone (a swap
finished while it was on its way) is sent on again, as a stale request is.
By set and way, the command acts on whatever line sits in that way of that
set of that bank, and reads the line's PA from the inverse table of its
frame. A swap that runs meanwhile does not change which line the command
acts on. Once the command has read the way, it follows that line: if a swap
moves the line before the command has acted on it, the command goes after
the line to its new frame as a command by address and acts on it there. A
command that names a way of a frame that a swap holds locked acts on the
line that the way held when the lock was set, even if the swap has already
taken the line out of the way. It waits for the swap as a request to the
page being swapped does, and then acts on the line in its new frame, so it
can take longer by as much as such a request is held (Swaps and
maintenance). For example, a flush of way 0 of set 2 written while a swap
moves that dirty line to another bank ends after the unlock with FOUND and
WRITTEN set, and the line is then in memory and no longer in the L2. The
one exception is a swap between two frames of the same bank that share the
set. An emptied way there could have held a line of either frame, so the
command waits for the unlock and then acts on whatever the way holds.
A way that the swap reserved for an arriving line held no line when the lock
was set, so a command on it ends at once with FOUND clear, even after the
arriving line has been placed there.

A line with a transaction in flight (a miss, a snoop, an eviction) is acted
on once the transaction has finished. A line that is not there ends the
command with DONE and FOUND clear. A command that finds the eviction buffer
of the line's bank full takes the next entry that frees there, so it waits
for at most one earlier eviction of that bank to finish.

A command that writes a line waits for the AXI write response before it
ends, so on DONE with WRITTEN set the line is in memory for every other
master. A write response other than OKAY ends it with ERROR, cause 4, and
is logged as any AXI write error. A poisoned line is never cleaned (clean
leaves it as it is and reports POISONED). Flush writes its data to memory as
it is and invalidate drops it; both set IRQ_STATUS bit 5 and log the line's
PA. These two commands are the only way software can remove a poisoned line,
and the only other way out of the cache is an eviction by a swap (Swaps and
maintenance), which is reported in the same way. An uncorrectable data error
found while the command reads a dirty line makes it poisoned, as on any
read, and the command ends with ERROR, cause 1; a flush then still writes it
and removes it. A set that is
quarantined for a tag parity error is not touched, and the command ends with
ERROR, cause 2. A remap parity error, at the OS home bank by address or in
the frame's inverse entry by set and way, leaves the line where it is and
ends the command with ERROR, cause 3. Each error is also logged in ERR_INFO
with its own cause bit.

A clk reset abandons a command in flight with the rest of the cache state,
and MAINT_STATUS reads 0 afterwards. A pclk reset alone does not touch a
command in progress: it runs to its end and MAINT_STATUS shows the outcome
at the first read after presetn rises.

Swaps and maintenance
---------------------

A swap changes no data and no order that a core can see, and an L1 keeps
its copies of the two pages across it. To make room, a swap can evict lines
of other pages from the destination sets, as a fill would. A moving line that
still finds no way in its destination set (the set gained lines after the
presence exchange) is evicted too, with back-invalidation, so its L1 copies
are invalidated and a dirty one is written back first. A poisoned moving line
evicted this way is treated as a flush of it. A dirty one is written to
memory as it is (unless an L1 gives up dirty data, which replaces it),
IRQ_STATUS bit 5 is set, and the bank that evicts it logs cause 5 with the
line's PA. The AXI write carries no poison, so a later read of the
line returns the written data without m_rdat_err, and the interrupt is how
software learns that the line was bad.
An uncorrectable data error found on a line while it moves is treated as on
any read. A dirty line arrives poisoned, so every later read of it returns
m_rdat_err. A clean line is invalidated in every L1 that holds it (an L1 copy
in M is written back) and the next request for it reads memory again. Both
count in BANK_ECC_UNCORRECTABLE of the bank that held the line and set
IRQ_STATUS bit 0. A tag parity error in a set of either frame quarantines the
set with the same index in both banks, and BANK_STATUS bit 1 rises in both.
Requests to a page that is being swapped are held and served after the move,
in order per core and line, and each is served within 300 cycles of its
arrival at the bank. Requests to other pages of the two banks take at most 8 cycles longer
than they would without the swap.
