// Port ingress sizes and record layouts, included inside module bodies.

// TRANSACTION TABLES
localparam PORT_RD_TXNS  = 32;
localparam PORT_RD_TXN_W = 5;
localparam PORT_WR_TXNS  = 16;
localparam PORT_WR_TXN_W = 4;
localparam PORT_RD_CNT_W = 6;           // 0..32 reads outstanding
localparam PORT_WR_CNT_W = 5;           // 0..16 writes outstanding

// QUEUES
localparam PORT_AR_DEPTH     = 2;       // accepted AR waiting for the splitter
localparam PORT_AW_DEPTH     = 4;       // accepted AW waiting for its W beats
localparam PORT_VOQ_DEPTH    = 4;       // line requests per slice
localparam PORT_VOQ_DATA_DEP = 2;       // write lines per slice
localparam PORT_WISS_DEPTH   = 4;       // completed write lines waiting for launch
localparam PORT_ROUT_DEPTH   = 4;       // R beats between the ROB read and the bus
localparam PORT_PTW_LINES    = 4;       // pass-through W lines read ahead
localparam PORT_PTQ_DEPTH    = 16;      // buffered pass-through writes

// PASS-THROUGH READ BUFFER
// Beats are reserved in pairs, so a pair index runs parallel to a ROB slot.
localparam PORT_PTB_PAIRS  = 128;       // 256 beats, one longest burst
localparam PORT_PTB_PAIR_W = 7;
localparam PORT_PTB_BEAT_W = 8;

// RAM COLUMNS
// A ROB column holds one beat and its response, a write-buffer column one
// beat and its strobes.
localparam PORT_ROB_COL_W  = 258;
localparam PORT_WBUF_COL_W = 288;
localparam PORT_SLOT_CNT_W = 8;         // 0..128 lines

// LINE COUNTS
localparam PORT_LINES_W = 7;            // up to 64 lines in one cacheable burst
