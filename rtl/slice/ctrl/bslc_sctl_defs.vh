// Slice-control constants, included inside bslc_sctl module bodies.

// OP SOURCES
localparam [1:0] SCTL_SRC_DEMAND = 2'd0;
localparam [1:0] SCTL_SRC_REPLAY = 2'd1;
localparam [1:0] SCTL_SRC_PASS   = 2'd2;
localparam [1:0] SCTL_SRC_RELOC  = 2'd3;  // row capture or destination pass

// OP BUNDLE CARRIED FROM S0 TO S8
localparam SCTL_OP_REQ_LSB     = 0;   // line request, BSLC_REQ_W bits
localparam SCTL_OP_WSLOT_LSB   = 48;
localparam SCTL_OP_WFULL_BIT   = 53;  // write covers the whole line
localparam SCTL_OP_REF_LSB     = 54;  // retry slot, MSHR of a pass, tracker of a move
localparam SCTL_OP_REF_W       = 6;
localparam SCTL_OP_SRC_LSB     = 60;
localparam SCTL_OP_ROW_LSB     = 62;  // captured row of a relocation op
localparam SCTL_OP_ROW_W       = 10;
localparam SCTL_OP_SUB_LSB     = 72;  // kind of a pass
localparam SCTL_OP_SUB_W       = 3;
localparam SCTL_OP_DENT_LSB    = 75;  // data entry, decoupled build
localparam SCTL_OP_DENT_W      = 14;
localparam SCTL_OP_AUX_LSB     = 89;  // own tag location of an evict pass, bank of an entry step
localparam SCTL_OP_AUX_W       = 15;
localparam SCTL_OP_W           = 104;
localparam SCTL_OP_CAPTURE_BIT = SCTL_OP_REF_LSB + 5;  // of a relocation op, above a 5-bit tracker

// PASS KINDS
localparam [2:0] SCTL_PASS_INVAL     = 3'd0;  // invalidate after a failed fill, from an MSHR
localparam [2:0] SCTL_PASS_EVICT     = 3'd1;  // owner eviction of a drawn data entry, from an MSHR
localparam [2:0] SCTL_PASS_REDIRTY   = 3'd2;  // failed clean writeback, from a writeback tracker
localparam [2:0] SCTL_PASS_MNT_LINE  = 3'd3;  // maintenance lookup of one line address
localparam [2:0] SCTL_PASS_MNT_ROW   = 3'd4;  // maintenance read of one row of every bank
localparam [2:0] SCTL_PASS_MNT_ENTRY = 3'd5;  // maintenance step on one entry of a walked row

// OP KIND FLAGS OF THE SKEWED DECISION, REGISTERED BESIDE THE S7 OP
localparam SCTL_KIND_PASS    = 0;
localparam SCTL_KIND_INVAL   = 1;
localparam SCTL_KIND_REDIRTY = 2;
localparam SCTL_KIND_MNT     = 3;
localparam SCTL_KIND_CAPTURE = 4;
localparam SCTL_KIND_MOVE    = 5;
localparam SCTL_KIND_DEMAND  = 6;
localparam SCTL_KIND_REPLAY  = 7;
localparam SCTL_KIND_WRITE   = 8;
localparam SCTL_KIND_W       = 9;

// INPUT FIFO ENTRY
localparam SCTL_IN_W = 54;            // request, write slot, full-line flag

// DATA-OP KINDS
localparam [3:0] SCTL_DOP_RD_HIT    = 4'd0;
localparam [3:0] SCTL_DOP_WR_FULL   = 4'd1;
localparam [3:0] SCTL_DOP_WR_MERGE  = 4'd2;
localparam [3:0] SCTL_DOP_VICTIM_RD = 4'd3;
localparam [3:0] SCTL_DOP_MSHR_LOAD = 4'd4;
localparam [3:0] SCTL_DOP_WR_AROUND = 4'd5;
localparam [3:0] SCTL_DOP_RD_ERR    = 4'd6;
localparam [3:0] SCTL_DOP_SWAP_WR   = 4'd7;
localparam [3:0] SCTL_DOP_SWAP_RD   = 4'd8;

// RETRY HOLDER KINDS
localparam SCTL_HOLD_KIND_W = 3;
localparam SCTL_HOLD_IDX_W  = 11;     // wide enough for a row pointer
localparam [2:0] SCTL_HOLD_NONE     = 3'd0;  // replay at once and test again
localparam [2:0] SCTL_HOLD_MSHR     = 3'd1;
localparam [2:0] SCTL_HOLD_WBT      = 3'd2;
localparam [2:0] SCTL_HOLD_ENTRY    = 3'd3;  // an older retry entry of the same line
localparam [2:0] SCTL_HOLD_TRK_LINE = 3'd4;  // line lock of a relocation tracker
localparam [2:0] SCTL_HOLD_TRK_FREE = 3'd5;  // location lock of a relocation tracker
localparam [2:0] SCTL_HOLD_ROW      = 3'd6;  // the stopped row, held in the index
localparam SCTL_GEN_W = 2;                   // allocation generation of a holder

// COMMIT ACTIONS
localparam [1:0] SCTL_ACT_COMMIT = 2'd0;
localparam [1:0] SCTL_ACT_RETRY  = 2'd1;
localparam [1:0] SCTL_ACT_SQUASH = 2'd2;

// DATA-OP QUEUE ENTRY (shared by the data-op and fetch channels)
localparam SCTL_Q_DOP_BIT     = 0;
localparam SCTL_Q_KIND_LSB    = 1;
localparam SCTL_Q_KIND_W      = 4;
localparam SCTL_Q_LOC_LSB     = 5;
localparam SCTL_Q_WSLOT_LSB   = 19;
localparam SCTL_Q_PORT_LSB    = 24;
localparam SCTL_Q_TOKEN_LSB   = 26;
localparam SCTL_Q_MSHR_LSB    = 33;
localparam SCTL_Q_TAG_LSB     = 39;
localparam SCTL_Q_DIRTY_BIT   = 71;
localparam SCTL_Q_PART_LSB    = 72;
localparam SCTL_Q_RESP_LSB    = 76;
localparam SCTL_Q_FETCH_BIT   = 78;
localparam SCTL_Q_INSTALL_BIT = 79;
localparam SCTL_Q_FWD_BIT     = 80;
localparam SCTL_Q_MERGE_BIT   = 81;
localparam SCTL_Q_LOCK_BIT    = 82;   // the op allocates a writeback tracker for tag
localparam SCTL_Q_WRITE_BIT   = 83;   // the request is a write
localparam SCTL_Q_TRK_LSB     = 84;
localparam SCTL_Q_LOC2_LSB    = 88;
localparam SCTL_Q_W           = 102;
// A victim read carries its maintenance flags in the tracker field, which
// only swap ops use otherwise.
localparam SCTL_Q_MNT_BIT     = SCTL_Q_TRK_LSB;      // the writeback belongs to maintenance
localparam SCTL_Q_KEEP_BIT    = SCTL_Q_TRK_LSB + 1;  // a clean, the line stays resident
localparam SCTL_Q_DEPTH       = 16;

// PIPELINE
localparam SCTL_S4_DEPTH = 5;         // IDF output buffer, S4 is its head
localparam SCTL_BANKS    = 16;
localparam SCTL_WAY_W    = 4;
localparam SCTL_POISON_W = 3;

// RELOCATION
localparam SCTL_TRACKERS   = 16;      // one per source bank
localparam SCTL_PTR_W      = 11;      // relocation pointer, 0 to ROWS
localparam SCTL_PTR_GROUPS = 4;       // pointer copies, one per four banks
localparam SCTL_RELOC_WAIT = 20;      // cycles from a stop or a pointer step to a capture
localparam SCTL_OWNER_W    = 5;       // owner record of a location, valid and partition

// TAG REPAIR
localparam SCTL_REP_LIMIT = 4;        // repeats for tag errors before an op excludes what fails
localparam SCTL_REP_CNT_W = 3;

// MAINTENANCE
localparam [1:0] SCTL_MNT_CLEAN     = 2'd1;
localparam [1:0] SCTL_MNT_INVAL     = 2'd2;
localparam [1:0] SCTL_MNT_CLEAN_INV = 2'd3;
localparam [1:0] SCTL_MNT_RANGE     = 2'd0;
localparam [1:0] SCTL_MNT_PART      = 2'd1;
localparam [1:0] SCTL_MNT_ALL       = 2'd2;
localparam SCTL_MNT_WALK_GROUPS = 1024;  // address walk up to this many groups of four lines
localparam SCTL_MNT_QUEUE       = 16;    // lines of the address walk in flight or to retry
localparam SCTL_MNT_LOCKS       = 8;     // cleans whose line stays resident, per slice
localparam SCTL_MNT_URGENT      = 15;    // cycles of waiting before maintenance goes first
// DECOUPLED BUILD
localparam SCTL_DEC_BANKS     = 24;
localparam SCTL_DEC_BANK_W    = 5;
localparam SCTL_DEC_TRACKERS  = 24;   // one per source bank
localparam SCTL_DEC_TRK_W     = 5;
localparam SCTL_DEC_PTR_COPIES = 2;   // pointer copies, one per skew
localparam SCTL_AUX_ROW_LSB   = 0;    // fields of the own tag location in the AUX field
localparam SCTL_AUX_WAY_LSB   = 10;
localparam SCTL_AUX_SKEW_BIT  = 14;
localparam SCTL_RPI_ENTRY_LSB = 0;    // decoded reverse pointer carried with an evict pass
localparam SCTL_RPI_SYN_LSB   = 16;
localparam SCTL_RPI_SINGLE_BIT = 22;
localparam SCTL_RPI_DOUBLE_BIT = 23;
localparam SCTL_RPI_W         = 24;
// holder picked by the decoupled decision, one-hot
localparam SCTL_DEC_HSEL_W        = 7;
localparam SCTL_DEC_HSEL_ENTRY    = 0;
localparam SCTL_DEC_HSEL_LINE     = 1;  // MSHR of the line
localparam SCTL_DEC_HSEL_WBT      = 2;
localparam SCTL_DEC_HSEL_TRK_LINE = 3;
localparam SCTL_DEC_HSEL_LOC      = 4;  // MSHR of the location
localparam SCTL_DEC_HSEL_TRK_LOC  = 5;
localparam SCTL_DEC_HSEL_ROW      = 6;
// bank vector that the decoupled commit writes, one-hot
localparam SCTL_DEC_WSEL_W     = 6;
localparam SCTL_DEC_WSEL_OWN   = 0;  // own tag of an evict pass
localparam SCTL_DEC_WSEL_OWNER = 1;  // owner of an evict pass
localparam SCTL_DEC_WSEL_HIT   = 2;
localparam SCTL_DEC_WSEL_MNT   = 3;
localparam SCTL_DEC_WSEL_MOVE  = 4;  // destination and source of a move
localparam SCTL_DEC_WSEL_PICK  = 5;
