// Line request, response and acknowledge bundles and array entry fields.

// LINE REQUEST OPS
localparam [1:0] BSLC_OP_READ  = 2'd0;
localparam [1:0] BSLC_OP_WRITE = 2'd1;

// LINE REQUEST FIELDS (write data and byte mask travel beside it)
localparam BSLC_REQ_OP_LSB    = 0;
localparam BSLC_REQ_OP_W      = 2;
localparam BSLC_REQ_ALLOC_BIT = 2;
localparam BSLC_REQ_PART_LSB  = 3;
localparam BSLC_REQ_PORT_LSB  = 7;
localparam BSLC_REQ_TOKEN_LSB = 9;
localparam BSLC_REQ_TAG_LSB   = 16;
localparam BSLC_REQ_W         = 48;

// READ RESPONSE FIELDS (512 data bits travel beside it)
localparam BSLC_RSP_PORT_LSB  = 0;
localparam BSLC_RSP_TOKEN_LSB = 2;
localparam BSLC_RSP_RESP_LSB  = 9;
localparam BSLC_RSP_W         = 11;

// WRITE ACKNOWLEDGE FIELDS
localparam BSLC_ACK_PORT_LSB  = 0;
localparam BSLC_ACK_TOKEN_LSB = 2;
localparam BSLC_ACK_RESP_LSB  = 9;
localparam BSLC_ACK_W         = 11;

// TAG ENTRY FIELDS
localparam BSLC_TE_TAG_LSB   = 0;
localparam BSLC_TE_PART_LSB  = 32;
localparam BSLC_TE_EPOCH_BIT = 36;
localparam BSLC_TE_DIRTY_BIT = 37;
localparam BSLC_TE_VALID_BIT = 38;
localparam BSLC_TE_FPTR_LSB  = 39;      // decoupled build only
localparam BSLC_TE_W_SKEW    = 39;
localparam BSLC_TE_W_DEC     = 53;
localparam BSLC_TE_CHECK_W   = 7;       // SECDED check bits above the entry

// REVERSE-POINTER ENTRY FIELDS (decoupled build)
localparam BSLC_RP_WAY_LSB   = 0;
localparam BSLC_RP_ROW_LSB   = 4;
localparam BSLC_RP_SKEW_BIT  = 14;
localparam BSLC_RP_VALID_BIT = 15;
localparam BSLC_RP_W         = 16;
localparam BSLC_RP_CHECK_W   = 6;

// DATA WORD CODE
localparam BSLC_ECC_DATA_W   = 64;
localparam BSLC_ECC_CHECK_W  = 8;       // (72,64)
localparam BSLC_ECC_WORDS    = 4;       // per 256-bit beat
localparam BSLC_DATA_COL_W   = 288;     // stored beat width

// ECC LOG ARRAY CODES
localparam [1:0] BSLC_ARR_TAG   = 2'd0;
localparam [1:0] BSLC_ARR_DATA  = 2'd1;
localparam [1:0] BSLC_ARR_RPTR  = 2'd2;
localparam [1:0] BSLC_ARR_OWNER = 2'd3;
