// Slice data side constants, included inside module bodies.

// DATA-OP KINDS ON THE COMMIT CHANNEL
localparam [3:0] BSLC_DOP_RD_HIT    = 4'd0;
localparam [3:0] BSLC_DOP_WR_FULL   = 4'd1;
localparam [3:0] BSLC_DOP_WR_MERGE  = 4'd2;
localparam [3:0] BSLC_DOP_VICTIM_RD = 4'd3;
localparam [3:0] BSLC_DOP_MSHR_LOAD = 4'd4;
localparam [3:0] BSLC_DOP_WR_AROUND = 4'd5;
localparam [3:0] BSLC_DOP_RD_ERR    = 4'd6;
localparam [3:0] BSLC_DOP_SWAP_WR   = 4'd7;
localparam [3:0] BSLC_DOP_SWAP_RD   = 4'd8;
localparam BSLC_DOP_KIND_W = 4;

// COMMIT CHANNEL FIELD WIDTHS
localparam BSLC_SDAT_LOC_W   = 14;
localparam BSLC_SDAT_MSHR_W  = 6;
localparam BSLC_SDAT_TRK_W   = 6;
localparam BSLC_SDAT_ENT_W   = 4;   // writeback line-data entry index
localparam BSLC_SDAT_CNT_W   = 7;   // data-op sequence counters
localparam BSLC_SDAT_SWAP_W  = 4;   // swap entry, one per relocation tracker
localparam BSLC_SDAT_SWAPS   = 16;

// DATA-OP QUEUE ENTRY
localparam BSLC_DQ_KIND_LSB  = 0;
localparam BSLC_DQ_LOC_LSB   = 4;
localparam BSLC_DQ_WSLOT_LSB = 18;
localparam BSLC_DQ_PORT_LSB  = 23;
localparam BSLC_DQ_TOKEN_LSB = 25;
localparam BSLC_DQ_MSHR_LSB  = 32;
localparam BSLC_DQ_TAG_LSB   = 38;
localparam BSLC_DQ_DIRTY_BIT = 70;
localparam BSLC_DQ_RESP_LSB  = 71;
localparam BSLC_DQ_TRK_LSB   = 73;
localparam BSLC_DQ_WRITE_BIT = 79;   // an error answer goes to a write
localparam BSLC_DQ_W         = 80;

// PIPE OP WORD
// A queue entry with its source and the resources it uses. A swap op updates
// a swap entry instead of the array.
localparam BSLC_PW_FWD       = BSLC_DQ_W;
localparam BSLC_PW_MERGE     = BSLC_DQ_W + 1;
localparam BSLC_PW_FILL      = BSLC_DQ_W + 2;
localparam BSLC_PW_REFILL    = BSLC_DQ_W + 3;
localparam BSLC_PW_WLOC      = BSLC_DQ_W + 4;
localparam BSLC_PW_RAMRD     = BSLC_DQ_W + 5;
localparam BSLC_PW_RSP       = BSLC_DQ_W + 6;
localparam BSLC_PW_WBE       = BSLC_DQ_W + 7;
localparam BSLC_PW_ACK       = BSLC_DQ_W + 8;
localparam BSLC_PW_WDB       = BSLC_DQ_W + 9;
localparam BSLC_PW_DOP       = BSLC_DQ_W + 10;
localparam BSLC_PW_SWAP      = BSLC_DQ_W + 11;
localparam BSLC_PW_W         = BSLC_DQ_W + 12;

// FETCH RECORD KEPT IN RAM PER MSHR
localparam BSLC_FR_TAG_LSB     = 0;
localparam BSLC_FR_PORT_LSB    = 32;
localparam BSLC_FR_TOKEN_LSB   = 34;
localparam BSLC_FR_INSTALL_BIT = 41;
localparam BSLC_FR_W           = 42;

// STORED DATA BEAT
// A 288-bit column word holds data words w0..w3 in bits 255:0 (w0 lowest) and
// their (72,64) check bytes c0..c3 in bits 287:256 (c0 lowest).
localparam BSLC_COL_CHECK_LSB = 256;

// Poisoned words are stored as data zero with check bits 1:0 inverted from the
// code of zero. Two flipped check bits always decode as a double error.
localparam [7:0] BSLC_POISON_FLIP = 8'h03;

// DOWNSTREAM BURST OF ONE LINE
localparam [7:0] BSLC_SDAT_LEN   = 8'd1;
localparam [2:0] BSLC_SDAT_SIZE  = 3'd5;
localparam [3:0] BSLC_SDAT_CACHE = 4'b0011;
