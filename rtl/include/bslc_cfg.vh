// Block-wide sizes and build selection, included inside module bodies.

// BUILDS
localparam BSLC_BUILD_SKEWED    = 0;
localparam BSLC_BUILD_DECOUPLED = 1;

// PORTS AND SLICES
localparam BSLC_NUM_PORTS  = 4;
localparam BSLC_NUM_SLICES = 4;
localparam BSLC_PORT_W     = 2;
localparam BSLC_SLICE_W    = 2;

// LINE GEOMETRY
localparam BSLC_LINE_BYTES  = 64;
localparam BSLC_LINE_OFS_W  = 6;
localparam BSLC_LINE_W      = 512;
localparam BSLC_LINE_MASK_W = 64;
localparam BSLC_BEAT_W      = 256;
localparam BSLC_BEAT_BYTES  = 32;
localparam BSLC_BEATS       = 2;
localparam BSLC_LA_W        = 34;   // line address, PA[39:6]
localparam BSLC_TAG_W       = 32;   // slice-local line address, la[33:2]

// ARRAY SIZES AT FULL SIZE
localparam BSLC_FULL_ROWS       = 1024;
localparam BSLC_ROW_FIELD_W     = 10;   // row field of the IDF output; low ROW_W bits used
localparam BSLC_SKEW_BANKS      = 16;   // skewed build: one way per bank
localparam BSLC_DEC_SKEWS       = 2;    // decoupled build
localparam BSLC_DEC_WAYS        = 12;   // tag ways per skew
localparam BSLC_DEC_BANKS       = 24;
localparam BSLC_DATA_ENTRIES    = 16384;
localparam BSLC_DATA_IDX_W      = 14;

// SLICE QUEUES AT FULL SIZE
localparam BSLC_FULL_MSHRS      = 64;
localparam BSLC_FULL_WBTS       = 64;   // writeback trackers
localparam BSLC_WB_DATA_LINES   = 16;   // writeback line-data entries
localparam BSLC_FULL_RETRY      = 32;
localparam BSLC_FILL_BUF_LINES  = 64;
localparam BSLC_RELOC_TRK_SKEW  = 16;
localparam BSLC_RELOC_TRK_DEC   = 24;
localparam BSLC_SWAP_LINES      = 16;
localparam BSLC_POISON_LINES    = 8;
localparam BSLC_SLICE_REQ_DEPTH = 16;   // slice input FIFO, credited by the crossbar
localparam BSLC_SLICE_WD_LINES  = 32;   // slice write-data buffer, credited by the crossbar
localparam BSLC_SLICE_WD_IDX_W  = 5;
localparam BSLC_DOP_DEPTH       = 32;   // data-op queue, two entries reserved per admitted op
localparam BSLC_RSP_DEPTH       = 4;    // slice read-response output FIFO

// PORT INGRESS
localparam BSLC_ROB_LINES   = 128;
localparam BSLC_ROB_IDX_W   = 7;
localparam BSLC_WBUF_LINES  = 128;
localparam BSLC_WBUF_IDX_W  = 7;
localparam BSLC_MAX_RD_OUT  = 32;
localparam BSLC_MAX_WR_OUT  = 16;
localparam BSLC_TOKEN_W     = 7;        // ROB slot for reads, write-buffer line for writes

// PARTITIONS
localparam BSLC_PARTS       = 16;
localparam BSLC_PART_W      = 4;
localparam BSLC_OCC_W       = 15;       // per-slice occupancy counter, up to 16,384
localparam BSLC_OCC_TOTAL_W = 17;       // whole-cache occupancy, up to 65,536

// KEYS
localparam BSLC_KEY_W       = 128;
localparam BSLC_KEY_SLOTS   = 2;
