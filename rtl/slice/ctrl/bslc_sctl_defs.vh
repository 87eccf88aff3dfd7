// Slice-control constants, included inside bslc_sctl module bodies.

// OP SOURCES
localparam [1:0] SCTL_SRC_DEMAND = 2'd0;
localparam [1:0] SCTL_SRC_REPLAY = 2'd1;
localparam [1:0] SCTL_SRC_PASS   = 2'd2;

// OP BUNDLE CARRIED FROM S0 TO S8
localparam SCTL_OP_REQ_LSB   = 0;     // line request, BSLC_REQ_W bits
localparam SCTL_OP_WSLOT_LSB = 48;
localparam SCTL_OP_WFULL_BIT = 53;    // write covers the whole line
localparam SCTL_OP_REF_LSB   = 54;    // retry slot of a replay, MSHR of a pass
localparam SCTL_OP_REF_W     = 6;
localparam SCTL_OP_SRC_LSB   = 60;
localparam SCTL_OP_W         = 62;

// INPUT FIFO ENTRY
localparam SCTL_IN_W = 54;            // request, write slot, full-line flag

// DATA-OP KINDS
localparam [2:0] SCTL_DOP_RD_HIT    = 3'd0;
localparam [2:0] SCTL_DOP_WR_FULL   = 3'd1;
localparam [2:0] SCTL_DOP_WR_MERGE  = 3'd2;
localparam [2:0] SCTL_DOP_VICTIM_RD = 3'd3;
localparam [2:0] SCTL_DOP_MSHR_LOAD = 3'd4;
localparam [2:0] SCTL_DOP_WR_AROUND = 3'd5;
localparam [2:0] SCTL_DOP_RD_ERR    = 3'd6;

// RETRY HOLDER KINDS
localparam [1:0] SCTL_HOLD_NONE  = 2'd0;  // replay at once and test again
localparam [1:0] SCTL_HOLD_MSHR  = 2'd1;
localparam [1:0] SCTL_HOLD_WBT   = 2'd2;
localparam [1:0] SCTL_HOLD_ENTRY = 2'd3;  // an older retry entry of the same line
localparam SCTL_GEN_W = 2;                // allocation generation of a holder

// COMMIT ACTIONS
localparam [1:0] SCTL_ACT_COMMIT = 2'd0;
localparam [1:0] SCTL_ACT_RETRY  = 2'd1;
localparam [1:0] SCTL_ACT_SQUASH = 2'd2;

// DATA-OP QUEUE ENTRY (shared by the data-op and fetch channels)
localparam SCTL_Q_DOP_BIT     = 0;
localparam SCTL_Q_KIND_LSB    = 1;
localparam SCTL_Q_LOC_LSB     = 4;
localparam SCTL_Q_WSLOT_LSB   = 18;
localparam SCTL_Q_PORT_LSB    = 23;
localparam SCTL_Q_TOKEN_LSB   = 25;
localparam SCTL_Q_MSHR_LSB    = 32;
localparam SCTL_Q_TAG_LSB     = 38;
localparam SCTL_Q_DIRTY_BIT   = 70;
localparam SCTL_Q_PART_LSB    = 71;
localparam SCTL_Q_RESP_LSB    = 75;
localparam SCTL_Q_FETCH_BIT   = 77;
localparam SCTL_Q_INSTALL_BIT = 78;
localparam SCTL_Q_FWD_BIT     = 79;
localparam SCTL_Q_MERGE_BIT   = 80;
localparam SCTL_Q_LOCK_BIT    = 81;   // the op allocates a writeback tracker for tag
localparam SCTL_Q_WRITE_BIT   = 82;   // the request is a write
localparam SCTL_Q_W           = 83;
localparam SCTL_Q_DEPTH       = 16;

// PIPELINE
localparam SCTL_S4_DEPTH = 4;         // IDF output buffer, S4 is its head
localparam SCTL_BANKS    = 16;
localparam SCTL_WAY_W    = 4;
localparam SCTL_POISON_W = 3;
