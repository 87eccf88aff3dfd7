// AXI4 widths and encodings shared by the ports, pass-through and slices.

// WIDTHS
localparam BSLC_AXI_ADDR_W  = 40;
localparam BSLC_AXI_DATA_W  = 256;
localparam BSLC_AXI_STRB_W  = 32;
localparam BSLC_AXI_ID_W    = 8;
localparam BSLC_AXI_MID_W   = 8;        // downstream ID
localparam BSLC_AXI_LEN_W   = 8;
localparam BSLC_AXI_SIZE_W  = 3;
localparam BSLC_AXI_BURST_W = 2;
localparam BSLC_AXI_CACHE_W = 4;
localparam BSLC_AXI_PROT_W  = 3;
localparam BSLC_AXI_QOS_W   = 4;
localparam BSLC_AXI_USER_W  = 4;
localparam BSLC_AXI_RESP_W  = 2;

// BURST TYPES
localparam [1:0] BSLC_BURST_FIXED = 2'd0;
localparam [1:0] BSLC_BURST_INCR  = 2'd1;
localparam [1:0] BSLC_BURST_WRAP  = 2'd2;

// RESPONSES, ORDERED SO THAT A LARGER CODE IS WORSE EXCEPT EXOKAY
localparam [1:0] BSLC_RESP_OKAY   = 2'd0;
localparam [1:0] BSLC_RESP_EXOKAY = 2'd1;
localparam [1:0] BSLC_RESP_SLVERR = 2'd2;
localparam [1:0] BSLC_RESP_DECERR = 2'd3;

// AXCACHE BITS
localparam BSLC_CACHE_BUFFERABLE = 0;
localparam BSLC_CACHE_MODIFIABLE = 1;   // 0 means Device
localparam BSLC_CACHE_RALLOC     = 2;   // read-allocate on ARCACHE
localparam BSLC_CACHE_WALLOC     = 3;   // write-allocate on AWCACHE

// DOWNSTREAM ID SPACE
// Slice reads use the MSHR index, slice writes the writeback tracker index.
// The clean-line refetch uses BSLC_MID_REFETCH. Pass-through uses BSLC_MID_PASS.
localparam [7:0] BSLC_MID_REFETCH = 8'h40;
localparam [7:0] BSLC_MID_ERROUT  = 8'h41;  // masked write-out after a failed fill
localparam [7:0] BSLC_MID_PASS    = 8'h80;
