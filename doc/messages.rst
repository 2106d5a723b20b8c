Ring messages and unit interfaces
=================================

Every unit of Zarasai-L2 talks to the others through ring messages, even
between two endpoints of one stop, where the stop's bypass carries them. This
page lists the messages, their fields and the ports between the ring stops
and their endpoints. Field positions and codes are the localparams of
rtl/include/zl2_defs.vh, which is the reference when the two disagree.

Flits
-----

A control flit (CF_W bits) has the fields lane, dst, src, op, core, txn,
addr, cpn and aux. A data flit (DF_W bits) has a header with the fields
lane, dst, src, op, core, txn, addr, cpn, beat and aux, and RING_DATA_W bits
of payload above nothing: the payload is bits [RING_DATA_W-1:0] and the
header sits above it. At RING_DATA_W = 256 a line is two flits with beat 0
and beat 1, which may arrive in either order and need not be adjacent.

* addr is always the OS line address PA[43:6].
* cpn is the cache page number the message is about (the frame a request was
  sent to, the frame being filled, the mapping in a remap fill).
* core is the global number of the core that issued the original request.
  Together with txn it names the agent's transaction.
* txn is the requester's tag. For agent transactions it is the core's
  request tag in bits [3:0]. A remap lookup uses 0x80 plus the agent's lookup
  slot. For bank snoops it is {3'b0, kind, index}, with kind at bit 4: the
  tracker (kind 0) or the eviction buffer (kind 1). The agent echoes it
  unchanged in the answer. For memory reads and fills it is the MSHR index.

Endpoints are numbered {stop, port}. The stop order is bridge 0, the first
half of the clusters, bridge 1, then the rest. Port 0 is the agent (or the
bridge at a memory stop), port 1 the even bank and port 2 the odd bank.

Messages
--------

.. list-table::
   :header-rows: 1

   * - op
     - lane
     - from, to
     - meaning and fields
   * - RD_SHARED, RD_UNIQUE, UPGRADE, WRITEBACK
     - REQ
     - agent to bank, or bank to bank when forwarded
     - core request; cpn is the frame it was sent to; a forwarded request
       keeps the original core and txn
   * - REMAP_LOOKUP
     - REQ
     - agent to OS home bank
     - TLB-fill hint that missed the remap cache; addr holds the page with
       line 0
   * - MISS
     - REQ
     - live bank to OS home bank
     - first miss on a line; aux[1:0] request kind, cpn the live frame. When
       both banks are one, it goes through the bank's home queue and never
       reaches the ring
   * - MERGE
     - REQ
     - live bank to OS home bank
     - later miss on a line whose pending-miss record is open, through the
       home queue like MISS
   * - MEM_RD
     - REQ
     - OS home bank to bridge
     - memory read of addr, txn the MSHR index
   * - MAINT
     - REQ
     - bank to bank
     - maintenance command by address, from the OS home bank to the live bank
       (cpn the frame), or sent back to the OS home by a bank that finds
       itself stale; aux[1:0] the operation, txn 0
   * - SNP_INV, SNP_DOWN
     - SNP
     - bank to agent
     - snoop of core for addr; txn names the tracker or eviction entry
   * - SNP_ACK
     - RSP
     - agent to bank
     - clean snoop answer
   * - COMP_ACK
     - RSP
     - agent to bank
     - the cluster has taken the last beat or the grant
   * - GRANT
     - RSP
     - bank to agent
     - upgrade granted, aux[2] error
   * - WB_GO, WB_ACK
     - RSP
     - bank to agent
     - writeback answers
   * - RETRY
     - RSP
     - bank to agent
     - re-issue the request after a backoff; a retried remap lookup (txn bit
       7 set) is dropped
   * - REMAP_FILL
     - RSP
     - OS home bank to agent
     - answer to REMAP_LOOKUP, cpn the page's frame
   * - FILL_ACK, FILL_NACK
     - RSP
     - live bank to OS home bank
     - fill installed, or refused and to be retried; txn the MSHR index;
       both return the fill credit. FILL_ACK leaves only once the last merged
       request has left the fill buffer entry
   * - WR_ACK
     - RSP
     - bridge to bank
     - memory write buffered, or for a MEM_WR with aux[0] written, with
       aux[2] set when the write response was not OKAY; returns the
       writeback credit. The bridge keeps
       two line slots per bank and answers once the line is complete and the
       bank's other slot is free
   * - CREDIT
     - RSP
     - any
     - returns one credit of class aux[2:0]
   * - MAINT_DONE
     - RSP
     - bank to bank
     - maintenance by address finished, from the live bank to the OS home
       bank; aux[2:0] the FOUND, WRITTEN and POISONED flags and txn[3:0] the
       error cause of MAINT_STATUS
   * - RD_DATA
     - DAT
     - bank to agent
     - read data, aux[1:0] state, aux[2] error
   * - WB_DATA, SNP_DATA
     - DAT
     - agent to bank
     - writeback data after WB_GO, dirty snoop data
   * - MEM_DATA
     - DAT
     - bridge to OS home bank
     - memory read data, aux[0] AXI error
   * - FILL
     - DAT
     - OS home bank to live bank
     - line for a pending miss; aux carries the first requester's kind, the
       error flag, the MSHR index and up to four merged requests
   * - MEM_WR
     - DAT
     - bank to bridge
     - line write to memory at addr; aux[0] asks for WR_ACK only after the
       AXI write response (a maintenance write)
   * - MAP_UPDATE, MAP_ACK
     - MIG
     - swap engine to agent, and back
     - one new mapping: addr holds the page at line 0, cpn the frame; the ack
       echoes txn
   * - MIG
     - MIG
     - swap engines
     - swap messages, the sub-operation in aux (see Migration messages)

Credits
-------

.. list-table::
   :header-rows: 1

   * - class
     - sender to receiver
     - credits
     - returned by
   * - REQ
     - agent to bank
     - 2
     - CREDIT when the ingress slot frees
   * - REQ
     - bank to bank
     - 1
     - CREDIT when the ingress slot frees
   * - MEM_RD
     - bank to bridge
     - 4
     - CREDIT when AXI has accepted the read address
   * - SNP
     - bank to agent
     - 1
     - CREDIT when the agent has delivered the snoop
   * - FILL
     - OS home bank to live bank
     - 1
     - FILL_ACK or FILL_NACK
   * - WRITEBACK
     - bank to bridge
     - 1
     - WR_ACK

RD_DATA, WB_DATA, SNP_DATA, MEM_DATA and every RSP message land in an entry
the receiver reserved before the message that caused them was sent.

Ring stop ports
---------------

zl2_ring has, for each of its three endpoint positions e, one injection port
per lane and two ejection ports per ring. An injection port is valid, ready
and a flit. The ejection ports are valid and a flit, with no ready, because a
receiver always takes what reaches it: bit e*2+d carries what arrives from
direction d (0 clockwise, 1 counter-clockwise) in this cycle, and a flit
between two endpoints of the same stop is delivered in an ejection slot that
is free in that cycle. Every injection port feeds a two-entry queue, and its
ready is asserted exactly while that queue has room, whatever the other ports
offer. An endpoint must hold valid and the flit until ready.

A flit for another endpoint of the same stop reaches it no later than
STARVE_CYCLES + 1 + 3 (NUM_STOPS + 2) cycles after it becomes the head of its
queue, even when ring flits arrive for that endpoint from both sides in every
cycle (doc/architecture.rst, Ring).

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - s_req_valid, s_req_ready / s_req_flit
     - 3 / 3*CF_W
     - request-lane injection
   * - s_snp_valid, s_snp_ready / s_snp_flit
     - 3 / 3*CF_W
     - snoop-lane injection
   * - s_rsp_valid, s_rsp_ready / s_rsp_flit
     - 3 / 3*CF_W
     - response-lane injection
   * - s_dat_valid, s_dat_ready / s_dat_flit
     - 3 / 3*DF_W
     - data-lane injection
   * - s_mig_valid, s_mig_ready / s_mig_flit
     - 3 / 3*DF_W
     - migration-lane injection
   * - m_ctrl_valid / m_ctrl_flit
     - 6 / 6*CF_W
     - control ejection, two per endpoint
   * - m_data_valid / m_data_flit
     - 6 / 6*DF_W
     - data ejection, two per endpoint
   * - s_cw_ctrl_slot, m_cw_ctrl_slot, s_ccw_ctrl_slot, m_ccw_ctrl_slot
     - CTRL_SLOT_W
     - ring links, s\_ from the upstream stop, m\_ to the downstream stop
   * - s_cw_data_slot, m_cw_data_slot, s_ccw_data_slot, m_ccw_data_slot
     - DATA_SLOT_W
     - data ring links

Clockwise goes from stop i to stop i+1 (mod NUM_STOPS). The m\_cw slot of
stop i connects to the s\_cw slot of stop i+1, and the m\_ccw slot of stop i
to the s\_ccw slot of stop i-1.

Side-band between zl2_csr and each bank
---------------------------------------

.. list-table::
   :header-rows: 1

   * - port (bank side)
     - width
     - meaning
   * - s_sb_valid
     - 1
     - register access, one cycle, registered at both ends
   * - s_sb_write / s_sb_addr / s_sb_wdata
     - 1 / 6 / 32
     - word offset in the bank's 0x40-byte window, write data
   * - m_sb_valid / m_sb_rdata
     - 1 / 32
     - answer, exactly one per access, any number of cycles later
   * - cfg_ctrl / cfg_thresh / cfg_rate_cap
     - 32 / 32 / 16
     - copies of CTRL, THRESH and RATE_CAP
   * - m_err_valid / m_err_cause / m_err_addr
     - 1 / 4 / 38
     - error event, cause as in IRQ_STATUS, OS line address
   * - init_done
     - 1
     - the bank's init sweep has finished

Bank events
-----------

Besides its ring messages, a bank reports every demand request it serves as
the live bank on an access-event output, which the bank's page counters take.
A read shared, read unique, upgrade or writeback gives exactly one event, in
the cycle its tag pass commits. A stale request gives its event only when it
comes back to the bank where the page lives, and a request answered with
RETRY or with the error flag gives none. A MERGE that the MSHR later answers
with RETRY is counted again when the request returns.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - m_acc_valid
     - 1
     - one-cycle pulse per served demand request, one cycle after its stage C
   * - m_acc_cpn
     - CPN_W
     - the frame the line lives in
   * - m_acc_core
     - CORE_W
     - the requesting core
   * - m_acc_hit
     - 1
     - the tag lookup hit (0 for a miss sent to the OS home and for a
       writeback of a line the bank no longer holds)

Migration messages
------------------

Swap engines talk on the MIG lane with OP_MIG data flits. The sub-operation
sits in aux[4:0] (MIG_SUB_LSB, MIG_SUB_W), and the txn field carries the
number of the swap's source bank so that every message names its swap. The
line mover's messages (MIG_LINE and above) carry the sending bank instead,
which names the swap just as well because a bank runs one swap at a time. Wide
fields (table keys and values, presence vectors, counter entries, parked
requests) travel in the payload. In a swap, B is the bank that holds frame P
with occupant Q and starts the swap, and D the destination bank with frame
P' and occupant Q'. A homing swap and a pin start the same way, with a fixed
frame or a fixed bank.

.. list-table::
   :header-rows: 1

   * - sub-op
     - from, to
     - meaning
   * - MIG_FRAME_REQ
     - B to D
     - ask for a frame; addr is page Q, cpn is P; aux flags a pin (fixed
       bank) or a fixed frame (homing swap, frame in payload word 0 and the
       page expected in it in word 1), and an empty P (a homing swap into
       an empty frame, where no page leaves and addr names none)
   * - MIG_FRAME_RSP
     - D to B
     - frame P' (cpn) with occupant Q' (payload word 0, top bit set when
       the frame has none), or refused with a cause; D has reserved its own
       inverse change
   * - MIG_TBL_RESERVE
     - B to a holder bank
     - reserve one forward or inverse change at HOME(Q), HOME(Q') or B;
       key and value in payload words 0 and 1
   * - MIG_TBL_RSP
     - holder to B
     - reserved, or refused with the victim mapping (words 0 and 1, the key
       itself when there is none) that the holder will home later, and
       whether the entry found is pinned
   * - MIG_TBL_COMMIT, MIG_TBL_RELEASE
     - B to holder
     - write the reserved change, or drop it
   * - MIG_TBL_DONE
     - holder to B
     - the change is written or dropped
   * - MIG_PRESENCE
     - B to D and D to B
     - the 64-bit line-presence vector of the sender's frame, and whether
       its scan and way reservation succeeded
   * - MIG_LOCK, MIG_LOCKED
     - B to D, D to B
     - lock P'; P' is locked and drained, with D's count of pending-miss
       records
   * - MIG_STREAM
     - B to D
     - start moving lines, with B's count of pending-miss records
   * - MIG_HEAT
     - B to D and D to B
     - the counter entry of the page that leaves the sender
   * - MIG_UNLOCK, MIG_FINISH
     - B to D, D to B
     - unlock and hand over parked requests; D has finished (also the
       answer to MIG_CANCEL)
   * - MIG_CANCEL
     - B to D
     - drop the swap before any lock; D drops its scan and way
       reservations and answers MIG_FINISH
   * - MIG_PIN
     - OS home to B
     - software pin or unpin of page Q (addr) to bank aux[8 +: BANK_W],
       forwarded from the page's home to the bank that holds it
   * - MIG_LINE
     - line mover to line mover
     - one line: payload data, addr the OS line address, cpn the receiving
       frame, aux the line in page, MESI directory, dirty and poison bits,
       any pending-miss record, the window sequence number and three flags
       (data present, last of this direction, set quarantined)
   * - MIG_LINE_CREDIT
     - line mover to line mover
     - returns window credits, count in aux
   * - MIG_HANDOFF
     - line mover to line mover
     - one parked request (its control flit in the payload) for the page
       that left the sender's frame, sent behind the last line
   * - MIG_XFER_END
     - line mover to line mover
     - last line and last handoff of this direction sent

The small fields sit in aux above the sub-operation, at the localparams of
rtl/include/zl2_mig_msg.vh.

.. list-table::
   :header-rows: 1

   * - aux bits
     - field
   * - 5
     - the message goes to the initiator side (B) of the receiving engine
   * - 6
     - ok (MIG_FRAME_RSP, MIG_TBL_RSP, MIG_TBL_DONE, MIG_PRESENCE)
   * - 7
     - pin (MIG_FRAME_REQ, MIG_TBL_RESERVE)
   * - 8 to 11
     - destination bank of MIG_PIN
   * - 12
     - fixed frame (MIG_FRAME_REQ), inverse table (MIG_TBL_*)
   * - 13
     - unpin (MIG_PIN), P is empty (MIG_FRAME_REQ)
   * - 14, 15
     - which of the four changes (MIG_TBL_*): the forward entries of Q and
       Q', the inverse entries of P and P'
   * - 16 to 19
     - cause of a refusal (MIG_FRAME_RSP), as in PIN_STATUS
   * - 20 to 24
     - pending-miss record count (MIG_LOCKED, MIG_STREAM)
   * - 25
     - the entry is pinned (MIG_TBL_RSP), the page is pinned now (MIG_PIN)

B keeps its permit until every MIG_TBL_DONE and the partner's MIG_FINISH
have arrived, also when it cancels. A release or cancel still in flight
could otherwise drop a reservation or a frame of the next swap at the same
bank, because messages from different sources are not ordered.

Every bank receives MIG flits into a control queue of MIG_CTRL_ENTRIES (16)
and a line window of SWAP_WINDOW lines plus HANDOFF_ENTRIES requests. One
swap per bank and four per chip bound the control messages that can be in
flight to one bank, and the credits bound the rest, so a MIG flit is always
taken on arrival. MAP_UPDATE and MAP_ACK carry the new mappings to the
agents.

Migration unit ports
--------------------

The swap is split between two units of each bank. zl2_mig runs the swap's
steps and owns every MIG control message, the permit, the table changes, the
map broadcast and the pin command. zl2_mig_xfer moves the lines. It owns the
frame locks, the park and handoff buffers, the presence scan, the way
reservations and the line stream, and it reaches the tag pipeline through
engine operations of its own. zl2_heat keeps the page counters and makes the
frame choice, zl2_place picks destinations, and zl2_mig_arb sits in zl2_top.
Every port below is valid and ready where it has both, and a rsp or done
port is a one-cycle pulse that is always taken.

zl2_mig to zl2_mig_xfer, one command at a time:

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - xf_cmd_valid / xf_cmd_ready
     - 1 / 1
     - command handshake
   * - xf_cmd_op
     - XF_OP_W
     - XF_SCAN, XF_RESERVE, XF_LOCK, XF_STREAM, XF_UNLOCK, XF_ABORT
   * - xf_cmd_frame / xf_cmd_partner_frame
     - CPN_W / CPN_W
     - this bank's frame and the partner's frame
   * - xf_cmd_partner_ep
     - EP_W
     - partner bank's endpoint; equal to the own endpoint for a one-bank swap
   * - xf_cmd_page_out / xf_cmd_page_in
     - PAGE_W / PAGE_W
     - OS page that leaves this bank's frame, and the page that arrives
   * - xf_cmd_vector / xf_cmd_count
     - 64 / 5
     - partner's presence vector (XF_RESERVE) and pending-miss record count
       (XF_STREAM)
   * - xf_cmd_empty
     - 2
     - (XF_STREAM) bit 0 set when this bank's frame holds no page, bit 1 when
       the partner's frame holds none
   * - xf_done_valid
     - 1
     - the command has finished
   * - xf_done_ok
     - 1
     - 0 when a scan finds a quarantined set in the frame's page set, or a
       reservation cannot be made
   * - xf_done_vector / xf_done_count
     - 64 / 5
     - own presence vector (XF_SCAN), own record count (XF_LOCK)
   * - xf_drained
     - 1
     - every frame the mover has locked has drained. Set after XF_LOCK once
       the lock report has been clear for two cycles, cleared by XF_UNLOCK
       and XF_ABORT

XF_SCAN reads the 64 sets of the frame. XF_RESERVE reserves one way in every
set where the partner has a line and the own frame has none. XF_LOCK locks
the frame and finishes eight cycles later, when no request that passed the
pipeline before the lock can still open a tracker entry. The drain of the
transactions in flight is reported on xf_drained. XF_STREAM reserves a tracker entry for each of the partner's
records, sends the own 64 lines and installs the partner's, and finishes
when both directions are complete. A frame marked empty is not extracted,
and its direction carries only the closing MIG_LINE. XF_UNLOCK unlocks, replays the parked
requests for the arrived page and hands the others to the partner. XF_ABORT
drops locks and reservations of a cancelled swap. In a one-bank swap the
commands name both frames and the mover runs both sides itself.

zl2_mig_xfer also sends and receives the sub-operations MIG_LINE and above
on the MIG lane. zl2_bank sorts received MIG flits by sub-operation (below
MIG_SUB_DATAPATH_MIN to zl2_mig, the rest to zl2_mig_xfer) and merges the
two units' injections.

zl2_heat and zl2_place to zl2_mig:

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - mv_valid / mv_ready
     - 1 / 1
     - zl2_place asks for a migration
   * - mv_frame / mv_dest
     - CPN_W / BANK_W
     - frame P in this bank and the destination bank
   * - fc_valid / fc_ready
     - 1 / 1
     - zl2_mig, as destination, asks for a frame
   * - fc_rsp_valid / fc_rsp_ok / fc_rsp_frame
     - 1 / 1 / CPN_W
     - the chosen frame P' (phantom for an invalid counter entry), or no
       frame; pinned entries are never chosen
   * - hx_rd_valid / hx_rd_frame
     - 1 / CPN_W
     - read and invalidate the counter entry of a frame that is leaving
   * - hx_rd_rsp_valid / hx_rd_rsp_entry
     - 1 / HEAT_ENTRY_W
     - the entry, valid bit 0 when the frame had none
   * - hx_wr_valid / hx_wr_frame / hx_wr_entry
     - 1 / CPN_W / HEAT_ENTRY_W
     - write the arriving page's entry under the new frame
   * - hx_pin_valid / hx_pin_frame / hx_pin_value
     - 1 / CPN_W / 1
     - set or clear the pin bit of a frame's entry
   * - load
     - LOAD_W
     - valid counter entries, to zl2_mig_arb

zl2_heat takes the access events of the tag pipeline (acc_valid, acc_cpn,
acc_core, acc_hit) and the configuration (CTRL, THRESH), and its triggers
(trig_*) go to zl2_place. zl2_place takes the load vector broadcast by the
arbiter and looks shared pages up in the chip's proximity table (zl2_prox in
zl2_top) through its prox_req and prox_rsp ports, described in
doc/architecture.rst. Its cancellations count in BANK_CANCELS with the swap
engine's.

zl2_mig to zl2_mig_arb (one set per bank b, at bit b or bits [b*W +: W]):

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - arb_req_valid / arb_req_partner
     - 1 / BANK_W
     - ask for a permit for the pair (b, partner), held until answered and
       low in the cycle after the answer
   * - arb_req_forced
     - 1
     - a pin or a homing swap, which the migration enable and the rate cap
       do not hold back
   * - arb_rsp_valid / arb_rsp_ok
     - 1 / 1
     - permit granted, or refused (counted as a cancellation at b)
   * - arb_release
     - 1
     - the swap has finished or been cancelled, the permit returns
   * - arb_claim
     - 1
     - a pin or unpin waits at b, from its arrival until its permit answer

The arbiter also takes every bank's load and CTRL, RATE_CAP, broadcasts the
load vector (NUM_BANKS x LOAD_W) to every bank, and drives STATUS bit 1
while any permit is held. It decides one request per cycle, round-robin over
the waiting banks, and answers in the next cycle. A pair is granted when
neither bank holds or is partner of a permit, the partner is not claimed by
another bank, fewer than four permits are held (three while another bank is
claimed), the directed data-ring links of both directions of the pair (each the
shorter way, clockwise on a tie) are used by no held permit, and, unless the
request is forced, CTRL bit 0 is set and at least RATE_CAP cycles have passed
since the last grant. A one-bank pair, or two banks of one stop, uses no
link. For example, in the full build C0 (stop 1) and C2 (stop 3) use the
clockwise links out of stops 1 and 2 and the counter-clockwise links out of
stops 3 and 2, so a pair between C1 and C3 is refused while it runs, as is
any second pair between C0 and C2.

The swap engine also uses the remap unit's table-change port for its
lookups: tbl_op 3 reads the forward (or inverse) entry of tbl_key and answers
its value in tbl_rsp_victim_value (identity when absent, top bit set for an
empty frame: a phantom frame without an entry, or a non-phantom frame whose
entry names its own page), tbl_rsp_ok 0 on a parity error, and the entry's
pin bit in tbl_rsp_pin. An inverse change whose value has the top bit set
(no occupant) removes the entry of a phantom frame and writes the empty
entry (the frame's own page) for any other frame; one that names the frame's
own page removes the entry. The pipeline lookup (lk_rsp_no_occupant) and the
inverse port (inv_rsp_no_occupant) report an empty frame of either kind, and
a refusal that names an empty entry as its victim gives the victim's value
with the top bit set too. The counter unit takes one of hx_rd, hx_wr and
hx_pin per cycle, so the engine never raises two in one cycle.

zl2_csr to the banks, for the pin and page queries of doc/interface.rst:

.. list-table::
   :header-rows: 1

   * - port (bank side)
     - width
     - meaning
   * - s_pin_valid
     - 1
     - one-cycle command to the page's OS home bank
   * - s_pin_unpin / s_pin_page / s_pin_bank
     - 1 / PAGE_W / BANK_W
     - pin or unpin, the page, the destination bank
   * - m_pin_done_valid / m_pin_done_ok / m_pin_done_cause
     - 1 / 1 / PIN_CAUSE_W
     - the pin finished, from the bank that ran it
   * - s_query_valid / s_query_page
     - 1 / PAGE_W
     - look up a page at its OS home bank
   * - m_query_valid / m_query_cpn / m_query_pin / m_query_err
     - 1 / CPN_W / 1 / 1
     - the page's frame (identity when it has no forward entry), its pin bit
       and a parity error

zl2_csr to the banks, for maintenance commands:

.. list-table::
   :header-rows: 1

   * - port (bank side)
     - width
     - meaning
   * - s_maint_valid
     - 1
     - one-cycle command: by address to the line's OS home bank, by set and
       way to the named bank
   * - s_maint_op / s_maint_setway / s_maint_addr / s_maint_set / s_maint_way
     - 2 / 1 / LINE_ADDR_W / SET_W / WAY_W
     - the operation, by set and way, the line's PA[43:6], the set and way
   * - m_maint_done_valid / m_maint_done_flags / m_maint_done_cause
     - 1 / 3 / MAINT_CAUSE_W
     - the command finished, from the bank that took it: FOUND, WRITTEN and
       POISONED in flags [0], [1], [2], and the cause of an error (0 none)
