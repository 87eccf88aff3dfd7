// Index derivation function constants and round function.

// STRUCTURE
localparam BSLC_IDF_BLOCK_W   = 64;
localparam BSLC_IDF_HALF_W    = 32;
localparam BSLC_IDF_ROUNDS    = 6;
localparam BSLC_IDF_STAGES    = 3;      // two rounds per stage, output registered
localparam BSLC_IDF_LATENCY   = 3;
localparam BSLC_IDF_LANE_W    = 2;
localparam BSLC_IDF_LANES_SKEW = 3;     // 192 bits, 160 used as sixteen row fields
localparam BSLC_IDF_LANES_DEC  = 1;     // two row fields
localparam [1:0] BSLC_IDF_LANE_PRNG = 2'd3;

// ROUND CONSTANTS
localparam [31:0] BSLC_IDF_RC0 = 32'h243F6A88;
localparam [31:0] BSLC_IDF_RC1 = 32'h85A308D3;
localparam [31:0] BSLC_IDF_RC2 = 32'h13198A2E;
localparam [31:0] BSLC_IDF_RC3 = 32'h03707344;
localparam [31:0] BSLC_IDF_RC4 = 32'hA4093822;
localparam [31:0] BSLC_IDF_RC5 = 32'h299F31D0;

// ROTATIONS
localparam BSLC_IDF_KEY_ROT = 13;
localparam BSLC_IDF_MIX_ROT_A = 5;
localparam BSLC_IDF_MIX_ROT_B = 17;
