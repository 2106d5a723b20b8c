// Zarasai-L2 shared definitions.
// Included inside a module body after the parameters NUM_BANKS, BANK_BYTES,
// RING_DATA_W and REMAP_ENTRIES have been declared.

// Build geometry
localparam NUM_CLUSTERS = NUM_BANKS / 2;
localparam NUM_CORES = NUM_BANKS;
localparam NUM_BRIDGES = 2;
localparam NUM_STOPS = NUM_CLUSTERS + NUM_BRIDGES;
localparam BANK_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;
localparam CLUSTER_W = (NUM_CLUSTERS > 1) ? $clog2(NUM_CLUSTERS) : 1;
localparam CORE_W = 4;

// Addresses
localparam LINE_OFFSET_W = 6;
// The line mover's formal harness shrinks the addresses, the page, the line,
// the swap window and the request buffers with these macros. No shipped build
// defines them.
`ifndef ZL2_PA_W
`define ZL2_PA_W 44
`endif
`ifndef ZL2_LINE_BITS
`define ZL2_LINE_BITS 512
`endif
`ifndef ZL2_PAGE_OFFSET_W
`define ZL2_PAGE_OFFSET_W 12
`endif
`ifndef ZL2_SWAP_SEQ_W
`define ZL2_SWAP_SEQ_W 5
`endif
`ifndef ZL2_PARK_ENTRIES
`define ZL2_PARK_ENTRIES 16
`endif
localparam PA_W = `ZL2_PA_W;
localparam PAGE_OFFSET_W = `ZL2_PAGE_OFFSET_W;
localparam LINE_ADDR_W = PA_W - LINE_OFFSET_W;
localparam PAGE_W = PA_W - PAGE_OFFSET_W;
localparam CPN_W = PAGE_W + 1;
localparam LINE_IN_PAGE_W = PAGE_OFFSET_W - LINE_OFFSET_W;
localparam LINES_PER_PAGE = 1 << LINE_IN_PAGE_W;

// Error events: a cause mask with one bit per IRQ_STATUS bit, and a count of
// the events of one bank or bridge in one cycle
localparam ERR_CAUSES = 8;
localparam ERR_COUNT_W = 3;

// Bank array
localparam WAYS = 16;
localparam WAY_W = 4;
localparam LINE_BITS = `ZL2_LINE_BITS;
localparam LINE_BYTES = 64;
localparam SETS = BANK_BYTES / (WAYS * LINE_BYTES);
localparam SET_W = $clog2(SETS);
localparam PAGE_SET_W = SET_W - LINE_IN_PAGE_W;
localparam PAGE_SETS = 1 << PAGE_SET_W;
localparam TAG_W = CPN_W - BANK_W - PAGE_SET_W;
localparam ECC_WORD_W = 64;
localparam ECC_CODE_W = 72;
localparam ECC_WORDS = LINE_BITS / ECC_WORD_W;
localparam LINE_ECC_BITS = ECC_WORDS * ECC_CODE_W;
localparam TAG_SUBBANKS = 4;
localparam DATA_HALVES = 2;

// Remap tables. The remap proof shrinks the sets with ZL2_REMAP_WAYS, which
// no build defines.
`ifdef ZL2_REMAP_WAYS
localparam REMAP_WAYS = `ZL2_REMAP_WAYS;
`else
localparam REMAP_WAYS = 8;
`endif
localparam REMAP_SETS = REMAP_ENTRIES / REMAP_WAYS;
localparam REMAP_SET_W = (REMAP_SETS > 1) ? $clog2(REMAP_SETS) : 1;
localparam FWD_TAG_W = PAGE_W - BANK_W - REMAP_SET_W;
localparam INV_TAG_W = CPN_W - BANK_W - REMAP_SET_W;

// Heat and placement tables
localparam HEAT_SETS = PAGE_SETS;
localparam HEAT_WAYS = 16;
localparam HEAT_COUNT_W = 6;
localparam HEAT_SINCE_W = 8;
localparam PROX_ENTRIES = 1 << NUM_CLUSTERS;
localparam PROX_CANDIDATES = 4;

// Table entries, tag entry fields first
localparam E_VALID = 0;
localparam E_TAG_LSB = 1;
localparam E_SHARERS_LSB = E_TAG_LSB + TAG_W;
localparam E_OWNER = E_SHARERS_LSB + NUM_CORES;
localparam E_DIRTY = E_OWNER + 1;
localparam E_POISON = E_DIRTY + 1;
localparam E_PARITY = E_POISON + 1;
localparam TAG_ENTRY_W = E_PARITY + 1;
localparam FWD_ENTRY_W = 1 + FWD_TAG_W + CPN_W + 1 + 1;
localparam INV_ENTRY_W = 1 + INV_TAG_W + PAGE_W + 1;
localparam HEAT_ENTRY_W = 1 + TAG_W + NUM_CLUSTERS * HEAT_COUNT_W + 2 * HEAT_COUNT_W + CLUSTER_W
                        + NUM_CLUSTERS + HEAT_SINCE_W + 1 + 1;
localparam HEAT_LRU_W = HEAT_WAYS - 1;
localparam PROX_ENTRY_W = PROX_CANDIDATES * BANK_W;

// Queue and tracker sizes
localparam MSHR_ENTRIES = 16;
localparam TRACKER_ENTRIES = 16;
// Open pending-miss records of one locked frame, 0 to TRACKER_ENTRIES
localparam LOCK_RECORDS_W = 5;
localparam EVICT_ENTRIES = 8;
localparam PARK_ENTRIES = `ZL2_PARK_ENTRIES;
localparam FORWARD_ENTRIES = 4;
localparam MERGE_MAX = 4;
localparam CORE_OUTSTANDING = 16;
localparam REMAP_CACHE_ENTRIES = 64;
localparam SWAP_SEQ_W = `ZL2_SWAP_SEQ_W;
localparam SWAP_WINDOW = 1 << SWAP_SEQ_W;
localparam HANDOFF_ENTRIES = PARK_ENTRIES;

// Credits per sender and receiver pair
localparam CREDITS_AGENT_BANK = 2;
localparam CREDITS_BANK_BANK = 1;
localparam CREDITS_BANK_BRIDGE = 4;
localparam CREDITS_SNOOP = 1;
localparam CREDITS_FILL = 1;
localparam CREDITS_WRITEBACK = 1;

// Ring arbitration
localparam STARVE_CYCLES = 32;
localparam MIG_AGE_CYCLES = 4;

// Endpoints: {stop, port}
localparam STOP_W = 4;
localparam PORT_W = 2;
localparam EP_W = STOP_W + PORT_W;
localparam EP_PER_STOP = 3;
localparam PORT_AGENT = 2'd0;
localparam PORT_BRIDGE = 2'd0;
localparam PORT_BANK_EVEN = 2'd1;
localparam PORT_BANK_ODD = 2'd2;

// Lanes
localparam CTRL_LANE_W = 2;
localparam LANE_REQ = 2'd0;
localparam LANE_SNP = 2'd1;
localparam LANE_RSP = 2'd2;
localparam LANE_DAT = 1'b0;
localparam LANE_MIG = 1'b1;

// Opcodes, one space for every lane
localparam OP_W = 5;
// request lane
localparam OP_RD_SHARED = 5'd0;
localparam OP_RD_UNIQUE = 5'd1;
localparam OP_UPGRADE = 5'd2;
localparam OP_WRITEBACK = 5'd3;
localparam OP_REMAP_LOOKUP = 5'd4;
localparam OP_MISS = 5'd5;
localparam OP_MERGE = 5'd6;
localparam OP_MEM_RD = 5'd7;
localparam OP_MAINT = 5'd8;
// snoop lane
localparam OP_SNP_INV = 5'd9;
localparam OP_SNP_DOWN = 5'd10;
// response lane
localparam OP_SNP_ACK = 5'd11;
localparam OP_COMP_ACK = 5'd12;
localparam OP_GRANT = 5'd13;
localparam OP_WB_GO = 5'd14;
localparam OP_WB_ACK = 5'd15;
localparam OP_RETRY = 5'd16;
localparam OP_REMAP_FILL = 5'd17;
localparam OP_FILL_ACK = 5'd18;
localparam OP_FILL_NACK = 5'd19;
localparam OP_WR_ACK = 5'd20;
localparam OP_CREDIT = 5'd21;
localparam OP_MAINT_DONE = 5'd22;
// data lane
localparam OP_RD_DATA = 5'd23;
localparam OP_WB_DATA = 5'd24;
localparam OP_SNP_DATA = 5'd25;
localparam OP_MEM_DATA = 5'd26;
localparam OP_FILL = 5'd27;
localparam OP_MEM_WR = 5'd28;
// migration lane
localparam OP_MAP_UPDATE = 5'd29;
localparam OP_MAP_ACK = 5'd30;
localparam OP_MIG = 5'd31;

// Migration-lane sub-operations, aux[MIG_SUB_LSB +: MIG_SUB_W] of an OP_MIG flit.
// The first group goes to the swap engine's control, the second to its line mover.
localparam MIG_SUB_W = 5;
localparam MIG_SUB_LSB = 0;
localparam MIG_FRAME_REQ = 5'd0;
localparam MIG_FRAME_RSP = 5'd1;
localparam MIG_TBL_RESERVE = 5'd2;
localparam MIG_TBL_RSP = 5'd3;
localparam MIG_TBL_COMMIT = 5'd4;
localparam MIG_TBL_RELEASE = 5'd5;
localparam MIG_TBL_DONE = 5'd6;
localparam MIG_PRESENCE = 5'd7;
localparam MIG_LOCK = 5'd8;
localparam MIG_LOCKED = 5'd9;
localparam MIG_STREAM = 5'd10;
localparam MIG_HEAT = 5'd11;
localparam MIG_UNLOCK = 5'd12;
localparam MIG_FINISH = 5'd13;
localparam MIG_CANCEL = 5'd14;
localparam MIG_PIN = 5'd15;
localparam MIG_LINE = 5'd16;
localparam MIG_LINE_CREDIT = 5'd17;
localparam MIG_HANDOFF = 5'd18;
localparam MIG_XFER_END = 5'd19;
localparam MIG_SUB_DATAPATH_MIN = 5'd16;
localparam MIG_CTRL_ENTRIES = 16;

// Line mover commands from the swap engine
localparam XF_OP_W = 3;
localparam XF_SCAN = 3'd0;
localparam XF_RESERVE = 3'd1;
localparam XF_LOCK = 3'd2;
localparam XF_STREAM = 3'd3;
localparam XF_UNLOCK = 3'd4;
localparam XF_ABORT = 3'd5;

// Engine operations of the line mover on the tag pipeline
localparam EOP_KIND_W = 4;
localparam EOP_SCAN = 4'd0;
localparam EOP_RESERVE = 4'd1;
localparam EOP_EXTRACT = 4'd2;
localparam EOP_INSTALL = 4'd3;
localparam EOP_EVICT = 4'd4;
localparam EOP_QUARANTINE = 4'd5;
localparam EOP_TRK_RESERVE = 4'd6;
localparam EOP_TRK_RELEASE = 4'd7;
localparam EOP_REPLAY = 4'd8;
localparam EOP_EXCHANGE = 4'd9;
localparam EOP_ID_W = 7;

// Second issue lane (lane E) of the tag pipeline
localparam DATA_SUBBANKS = 4;
localparam ENGINE_QUEUE = 6;
localparam LANE_E_EV_QUOTA = 2;
localparam LANE_E_TRK_QUOTA = 2;
localparam LANE_E_HOLD = 9;

// Bank loads: valid counter entries of a bank
localparam LOAD_W = $clog2(HEAT_SETS * HEAT_WAYS + 1);

// Pin failure causes, PIN_STATUS[7:4]
localparam PIN_CAUSE_W = 4;
localparam PIN_CAUSE_NONE = 4'd0;
localparam PIN_CAUSE_BUSY_BANK = 4'd1;
localparam PIN_CAUSE_NO_FRAME = 4'd2;
localparam PIN_CAUSE_PINNED = 4'd3;
localparam PIN_CAUSE_TABLE_FULL = 4'd4;
localparam PIN_CAUSE_QUARANTINE = 4'd5;
localparam PIN_CAUSE_ERROR = 4'd6;

// Maintenance operations (MAINT_CMD[1:0], MAINT aux[1:0]) and error causes
// (MAINT_STATUS[11:8], MAINT_DONE txn[3:0])
localparam MAINT_OP_W = 2;
localparam MAINT_CLEAN = 2'd1;
localparam MAINT_INVALIDATE = 2'd2;
localparam MAINT_FLUSH = 2'd3;
localparam MAINT_FLAGS_W = 3;
localparam MAINT_FLAG_FOUND = 0;
localparam MAINT_FLAG_WRITTEN = 1;
localparam MAINT_FLAG_POISONED = 2;
localparam MAINT_CAUSE_W = 4;
localparam MAINT_CAUSE_NONE = 4'd0;
localparam MAINT_CAUSE_DATA = 4'd1;
localparam MAINT_CAUSE_TAG_PARITY = 4'd2;
localparam MAINT_CAUSE_REMAP_PARITY = 4'd3;
localparam MAINT_CAUSE_AXI_WRITE = 4'd4;

// Request kinds carried in MISS, MERGE and FILL (the low bits of the core opcode)
localparam REQ_KIND_W = 2;
localparam KIND_RD_SHARED = 2'd0;
localparam KIND_RD_UNIQUE = 2'd1;
localparam KIND_UPGRADE = 2'd2;

// Line states granted to a core
localparam STATE_W = 2;
localparam STATE_I = 2'd0;
localparam STATE_S = 2'd1;
localparam STATE_E = 2'd2;
localparam STATE_M = 2'd3;

// Credit classes in a CREDIT message
localparam CREDIT_CLASS_W = 3;
localparam CREDIT_REQ = 3'd0;
localparam CREDIT_SNP = 3'd1;
localparam CREDIT_FILL = 3'd2;
localparam CREDIT_WRITEBACK = 3'd3;
localparam CREDIT_MEM_RD = 3'd4;

// Control flit: lane, dst, src, op, core, txn, line address, cpn, aux
localparam TXN_W = 8;
localparam CTRL_AUX_W = 16;
localparam CF_AUX_LSB = 0;
localparam CF_CPN_LSB = CF_AUX_LSB + CTRL_AUX_W;
localparam CF_ADDR_LSB = CF_CPN_LSB + CPN_W;
localparam CF_TXN_LSB = CF_ADDR_LSB + LINE_ADDR_W;
localparam CF_CORE_LSB = CF_TXN_LSB + TXN_W;
localparam CF_OP_LSB = CF_CORE_LSB + CORE_W;
localparam CF_SRC_LSB = CF_OP_LSB + OP_W;
localparam CF_DST_LSB = CF_SRC_LSB + EP_W;
localparam CF_LANE_LSB = CF_DST_LSB + EP_W;
localparam CF_W = CF_LANE_LSB + CTRL_LANE_W;

// Control aux bits
localparam AUX_ERR_BIT = 2;
localparam AUX_STATE_LSB = 0;
localparam AUX_KIND_LSB = 0;
localparam AUX_CREDIT_LSB = 0;
localparam AUX_MSHR_LSB = 8;

// Data flit header: lane, dst, src, op, core, txn, line address, cpn, beat, aux
localparam DATA_AUX_W = 64;
localparam DH_AUX_LSB = 0;
localparam DH_BEAT_LSB = DH_AUX_LSB + DATA_AUX_W;
localparam DH_CPN_LSB = DH_BEAT_LSB + 1;
localparam DH_ADDR_LSB = DH_CPN_LSB + CPN_W;
localparam DH_TXN_LSB = DH_ADDR_LSB + LINE_ADDR_W;
localparam DH_CORE_LSB = DH_TXN_LSB + TXN_W;
localparam DH_OP_LSB = DH_CORE_LSB + CORE_W;
localparam DH_SRC_LSB = DH_OP_LSB + OP_W;
localparam DH_DST_LSB = DH_SRC_LSB + EP_W;
localparam DH_LANE_LSB = DH_DST_LSB + EP_W;
localparam DH_W = DH_LANE_LSB + 1;
localparam DF_W = DH_W + RING_DATA_W;
localparam BEATS_PER_LINE = LINE_BITS / RING_DATA_W;

// MIG_LINE aux fields above the sub-operation, and the MIG_LINE_CREDIT count
localparam ML_LINE_BIT = 5;
localparam ML_LAST_BIT = 6;
localparam ML_QUARANTINE_BIT = 7;
localparam ML_INDEX_LSB = 8;
localparam ML_SEQ_LSB = ML_INDEX_LSB + LINE_IN_PAGE_W;
localparam ML_DIRTY_BIT = ML_SEQ_LSB + SWAP_SEQ_W;
localparam ML_POISON_BIT = ML_DIRTY_BIT + 1;
localparam ML_OWNER_BIT = ML_POISON_BIT + 1;
localparam ML_RECORD_BIT = ML_OWNER_BIT + 1;
localparam ML_RECORD_KIND_LSB = ML_RECORD_BIT + 1;
localparam ML_RECORD_CORE_LSB = ML_RECORD_KIND_LSB + REQ_KIND_W;
localparam ML_RECORD_TXN_LSB = ML_RECORD_CORE_LSB + CORE_W;
localparam ML_SHARERS_LSB = ML_RECORD_TXN_LSB + TXN_W;
localparam MIG_CREDIT_LSB = 8;
localparam MIG_CREDIT_W = SWAP_SEQ_W + 1;

// Fill aux: requester kind, error, MSHR index, merged requests {kind, core, id}
localparam FILL_KIND_LSB = 0;
localparam FILL_ERR_BIT = 2;
localparam FILL_MSHR_LSB = 4;
localparam FILL_MERGE_COUNT_LSB = 8;
localparam FILL_MERGE_LSB = 12;
localparam FILL_MERGE_ENTRY_W = REQ_KIND_W + CORE_W + 4;

// Ring slots: {valid, reserved, reserving stop, flit}
localparam CTRL_SLOT_W = CF_W + 2 + STOP_W;
localparam DATA_SLOT_W = DF_W + 2 + STOP_W;

localparam integer HALF_STOP_I = NUM_CLUSTERS / 2 + 1;
localparam [STOP_W-1:0] HALF_STOP = HALF_STOP_I[STOP_W-1:0];

// Stop of cluster c: M0, first half of the clusters, M1, second half.
// Bank and cluster numbers are passed zero-extended to STOP_W bits.
function automatic [STOP_W-1:0] cluster_stop;
  input [STOP_W-1:0] cluster;
  begin
    if ({28'd0, cluster} < NUM_CLUSTERS / 2) cluster_stop = cluster + 4'd1;
    else cluster_stop = cluster + 4'd2;
  end
endfunction

// Identity ports widened to STOP_W bits
function automatic [STOP_W-1:0] widen_bank;
  input [BANK_W-1:0] bank;
  begin
    widen_bank = {STOP_W{1'b0}};
    widen_bank[BANK_W-1:0] = bank;
  end
endfunction

function automatic [STOP_W-1:0] widen_cluster;
  input [CLUSTER_W-1:0] cluster;
  begin
    widen_cluster = {STOP_W{1'b0}};
    widen_cluster[CLUSTER_W-1:0] = cluster;
  end
endfunction

function automatic [CLUSTER_W-1:0] bank_cluster;
  input [BANK_W-1:0] bank;
  reg [STOP_W-1:0] wide;
  begin
    wide = widen_bank(bank);
    bank_cluster = wide[CLUSTER_W:1];
  end
endfunction

function automatic [STOP_W-1:0] bridge_stop;
  input bridge;
  begin
    if (bridge) bridge_stop = HALF_STOP;
    else bridge_stop = 4'd0;
  end
endfunction

function automatic [EP_W-1:0] bank_ep;
  input [STOP_W-1:0] bank;
  begin
    bank_ep = {cluster_stop(bank >> 1), (bank[0] ? PORT_BANK_ODD : PORT_BANK_EVEN)};
  end
endfunction

function automatic [EP_W-1:0] agent_ep;
  input [STOP_W-1:0] cluster;
  begin
    agent_ep = {cluster_stop(cluster), PORT_AGENT};
  end
endfunction

function automatic [EP_W-1:0] bridge_ep;
  input bridge;
  begin
    bridge_ep = {bridge_stop(bridge), PORT_BRIDGE};
  end
endfunction

// OS home bank of a line address
function automatic [BANK_W-1:0] home_bank;
  input [LINE_ADDR_W-1:0] line_addr;
  begin
    home_bank = line_addr[LINE_IN_PAGE_W +: BANK_W];
  end
endfunction

// Bridge serving a line address (PA[12])
function automatic line_bridge;
  input [LINE_ADDR_W-1:0] line_addr;
  begin
    line_bridge = line_addr[LINE_IN_PAGE_W];
  end
endfunction
