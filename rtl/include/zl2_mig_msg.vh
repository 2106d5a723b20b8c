// Fields of the swap engine's MIG messages, included after zl2_defs.vh.
// aux[4:0] holds the sub-operation, the flags and small fields sit above it,
// and wide fields travel as payload words of CPN_W bits.
localparam MIG_TO_SOURCE_BIT = 5;
localparam MIG_OK_BIT = 6;
localparam MIG_PIN_BIT = 7;
localparam MIG_BANK_LSB = 8;
localparam MIG_FIXED_BIT = 12;
localparam MIG_INVERSE_BIT = 12;
localparam MIG_UNPIN_BIT = 13;
localparam MIG_EMPTY_BIT = 13;
localparam MIG_CHANGE_LSB = 14;
localparam MIG_CAUSE_LSB = 16;
localparam MIG_COUNT_LSB = 20;
localparam MIG_PINNED_BIT = 25;
localparam MIG_COUNT_W = 5;
localparam MIG_CHANGE_W = 2;

// The four table changes of a swap between initiator I and partner D
localparam [1:0] CHANGE_FWD_OUT = 2'd0;  // forward entry of the page leaving I
localparam [1:0] CHANGE_FWD_IN = 2'd1;  // forward entry of the page leaving D
localparam [1:0] CHANGE_INV_OWN = 2'd2;  // inverse entry of I's frame
localparam [1:0] CHANGE_INV_PARTNER = 2'd3;  // inverse entry of D's frame

// Remap table-change operations
localparam [1:0] TBL_OP_RESERVE = 2'd0;
localparam [1:0] TBL_OP_COMMIT = 2'd1;
localparam [1:0] TBL_OP_RELEASE = 2'd2;
localparam [1:0] TBL_OP_LOOKUP = 2'd3;

// Payload: two CPN words, or a counter entry, or a presence vector
localparam MIG_PAY_W = (HEAT_ENTRY_W > 2 * CPN_W) ? HEAT_ENTRY_W : 2 * CPN_W;
