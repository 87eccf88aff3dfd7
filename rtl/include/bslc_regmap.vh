// Register offsets and fields of the APB4 register port.

localparam BSLC_APB_ADDR_W = 12;
localparam BSLC_APB_DATA_W = 32;

// IDENTIFICATION AND CONTROL
localparam [11:0] BSLC_REG_ID           = 12'h000;   // RO, reads BSLC_ID_VALUE
localparam [11:0] BSLC_REG_BUILD        = 12'h004;   // RO, build and sizes
localparam [11:0] BSLC_REG_CTRL         = 12'h008;   // RW
localparam [11:0] BSLC_REG_STATUS       = 12'h00C;   // RO
localparam [11:0] BSLC_REG_RELOC_PERIOD = 12'h010;   // RW, accesses per relocated row
localparam [11:0] BSLC_REG_RELOC_PTR    = 12'h014;   // RO, lowest relocation pointer over slices
localparam [11:0] BSLC_REG_EPOCH_COUNT  = 12'h018;   // RO, finished transitions

// INTERRUPT
localparam [11:0] BSLC_REG_IRQ_STATUS   = 12'h020;   // W1C
localparam [11:0] BSLC_REG_IRQ_ENABLE   = 12'h024;   // RW

// MAINTENANCE
localparam [11:0] BSLC_REG_MNT_CTRL     = 12'h030;   // RW, START self-clears
localparam [11:0] BSLC_REG_MNT_STATUS   = 12'h034;   // RO
localparam [11:0] BSLC_REG_MNT_LO_L     = 12'h038;   // RW, range start PA[31:0]
localparam [11:0] BSLC_REG_MNT_LO_H     = 12'h03C;   // RW, range start PA[39:32]
localparam [11:0] BSLC_REG_MNT_HI_L     = 12'h040;   // RW, range end PA[31:0], inclusive
localparam [11:0] BSLC_REG_MNT_HI_H     = 12'h044;   // RW, range end PA[39:32]

// ECC LOG
localparam [11:0] BSLC_REG_ECC_CORR     = 12'h050;   // RO, saturating count
localparam [11:0] BSLC_REG_ECC_UNCORR   = 12'h054;   // RO, saturating count
localparam [11:0] BSLC_REG_ECC_INFO     = 12'h058;   // RW, any write clears the log and counts
localparam [11:0] BSLC_REG_ECC_LOC      = 12'h05C;   // RO
localparam [11:0] BSLC_REG_ECC_ADDR_L   = 12'h060;   // RO, PA[31:0] of the line
localparam [11:0] BSLC_REG_ECC_ADDR_H   = 12'h064;   // RO, PA[39:32] of the line

// PER-PARTITION ARRAYS
localparam [11:0] BSLC_REG_PART_WEIGHT  = 12'h100;   // RW, +4 per partition
localparam [11:0] BSLC_REG_PART_CAP     = 12'h140;   // RW, +4 per partition
localparam [11:0] BSLC_REG_PART_CNT     = 12'h200;   // RO, +16 per partition
localparam [11:0] BSLC_REG_PART_HIT_OFS  = 12'h000;
localparam [11:0] BSLC_REG_PART_MISS_OFS = 12'h004;
localparam [11:0] BSLC_REG_PART_OCC_OFS  = 12'h008;

// FIELD VALUES
localparam [31:0] BSLC_ID_VALUE = 32'h42534C43;

// CTRL FIELDS
localparam BSLC_CTRL_REKEY_EN_BIT = 0;

// STATUS FIELDS
localparam BSLC_STATUS_INIT_DONE_BIT  = 0;
localparam BSLC_STATUS_EPOCH_BIT      = 1;
localparam BSLC_STATUS_TRANSITION_BIT = 2;
localparam BSLC_STATUS_MNT_BUSY_BIT   = 3;
localparam BSLC_STATUS_KEY_READY_BIT  = 4;

// INTERRUPT STATUS FIELDS
localparam BSLC_IRQ_ECC_UNCORR_BIT  = 0;
localparam BSLC_IRQ_WB_ERR_BIT      = 1;
localparam BSLC_IRQ_MNT_DONE_BIT    = 2;
localparam BSLC_IRQ_POISON_OVF_BIT  = 3;
localparam BSLC_IRQ_FILL_LOSS_BIT   = 4;
localparam BSLC_IRQ_ECC_CORR_BIT    = 5;
localparam BSLC_IRQ_EPOCH_DONE_BIT  = 6;
localparam BSLC_IRQ_W               = 7;

// MAINTENANCE CONTROL FIELDS
localparam BSLC_MNT_START_BIT  = 0;
localparam BSLC_MNT_OP_LSB     = 1;     // 1 clean, 2 invalidate, 3 clean-invalidate
localparam BSLC_MNT_SCOPE_LSB  = 3;     // 0 range, 1 partition, 2 whole cache
localparam BSLC_MNT_PART_LSB   = 8;
localparam [1:0] BSLC_MNT_OP_CLEAN      = 2'd1;
localparam [1:0] BSLC_MNT_OP_INVAL      = 2'd2;
localparam [1:0] BSLC_MNT_OP_CLEAN_INV  = 2'd3;
localparam [1:0] BSLC_MNT_SCOPE_RANGE   = 2'd0;
localparam [1:0] BSLC_MNT_SCOPE_PART    = 2'd1;
localparam [1:0] BSLC_MNT_SCOPE_ALL     = 2'd2;

// RESET VALUES
localparam [15:0] BSLC_RELOC_PERIOD_RESET = 16'd64;
localparam [7:0]  BSLC_PART_WEIGHT_RESET  = 8'd1;
localparam [16:0] BSLC_PART_CAP_RESET     = 17'd65536;
