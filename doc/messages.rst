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
     - first miss on a line; aux[1:0] request kind, cpn the live frame
   * - MERGE
     - REQ
     - live bank to OS home bank
     - later miss on a line whose pending-miss record is open
   * - MEM_RD
     - REQ
     - OS home bank to bridge
     - memory read of addr, txn the MSHR index
   * - MAINT
     - REQ
     - bank to bank
     - maintenance by address forwarded to the live bank (aux gives the
       operation)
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
     - memory write buffered; returns the writeback credit. The bridge keeps
       two line slots per bank and answers once the line is complete and the
       bank's other slot is free
   * - CREDIT
     - RSP
     - any
     - returns one credit of class aux[2:0]
   * - MAINT_DONE
     - RSP
     - bank to bank
     - maintenance by address finished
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
     - line write to memory at addr
   * - MAP_UPDATE, MAP_ACK
     - MIG
     - swap engine to agent, and back
     - one new mapping: addr holds the page at line 0, cpn the frame; the ack
       echoes txn
   * - MIG
     - MIG
     - swap engines
     - swap messages (not used yet)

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
