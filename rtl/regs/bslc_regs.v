// APB4 register file with configuration, counters, error log and interrupt.
module bslc_regs (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    blk_init_done,
    kc_epoch,
    key_ready,
    st_transition,
    st_reloc_ptr,
    st_epoch_count,
    st_epoch_done,
    mnt_done,
    mnt_slice_done,
    mnt_wb_error,
    ev_hit_valid,
    ev_hit_part,
    ev_miss_valid,
    ev_miss_part,
    occ,
    ev_ecc_valid,
    ev_ecc_uncorr,
    ev_ecc_array,
    ev_ecc_loc,
    ev_ecc_line_valid,
    ev_ecc_line,
    ev_ecc_syndrome,
    ev_ecc_refetch,
    ev_refetch_err,
    ev_wb_err,
    ev_poison_ovf,
    ev_fill_loss,
    cfg_rekey_en,
    cfg_reloc_period,
    cfg_part_weight,
    cfg_part_cap_slice,
    mnt_valid,
    mnt_op,
    mnt_scope,
    mnt_part,
    mnt_lo,
    mnt_hi,
    irq
);

  parameter BUILD = 0;
  parameter ROWS = 1024;
  parameter MSHRS = 64;
  parameter WBTS = 64;
  parameter RETRY_DEPTH = 32;
  parameter MNT_ENGINE = 0;  // 0 refuses every maintenance start

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_req.vh"
  `include "bslc_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NS = BSLC_NUM_SLICES;
  localparam NP = BSLC_PARTS;
  localparam WEIGHT_W = 8;
  localparam CAP_W = 17;
  localparam CNT_W = 32;
  localparam PTR_W = 11;
  localparam LOC_W = 16;
  localparam ECC_LOC_W = 15;
  localparam ENTRY_W = 14;
  localparam BANK_W = 5;
  localparam REG_ROW_W = 10;
  localparam SYN_W = 8;
  localparam PERIOD_W = 16;
  localparam ROWS_LOG2_INT = $clog2(ROWS);
  localparam TAG_SYN_W = 7;
  localparam RPTR_SYN_W = 6;
  localparam [3:0] ROWS_LOG2 = ROWS_LOG2_INT[3:0];
  localparam [7:0] MSHRS_FIELD = MSHRS;
  localparam [7:0] WBTS_FIELD = WBTS;
  localparam [7:0] RETRY_FIELD = RETRY_DEPTH;
  localparam [31:0] BUILD_VALUE = {
    RETRY_FIELD, WBTS_FIELD, MSHRS_FIELD, ROWS_LOG2, 3'b000, BUILD[0]
  };

  // ECC_INFO FIELDS
  localparam ECC_VALID_BIT = 0;
  localparam ECC_UNCORR_BIT = 1;
  localparam ECC_ARRAY_LSB = 2;
  localparam ECC_SLICE_LSB = 4;
  localparam ECC_LINE_VALID_BIT = 6;
  localparam ECC_OVERFLOW_BIT = 7;
  localparam ECC_SYNDROME_LSB = 8;

  // MNT_STATUS FIELDS
  localparam MNT_BUSY_BIT = 0;
  localparam MNT_DONE_BIT = 1;
  localparam MNT_REJECTED_BIT = 2;
  localparam MNT_WB_ERROR_BIT = 3;
  localparam MNT_SLICE_DONE_LSB = 4;

  // ECC_INFO ARRAY CODES
  localparam [1:0] ARRAY_TAG = 2'd0;
  localparam [1:0] ARRAY_DATA = 2'd1;
  localparam [1:0] ARRAY_RPTR = 2'd2;
  localparam DATA_BEAT_BIT = 14;

  // ADDRESS WINDOWS OF THE PARTITION ARRAYS
  localparam [5:0] WEIGHT_WINDOW = BSLC_REG_PART_WEIGHT[11:6];
  localparam [5:0] CAP_WINDOW = BSLC_REG_PART_CAP[11:6];
  localparam [3:0] CNT_WINDOW = BSLC_REG_PART_CNT[11:8];
  localparam [1:0] CNT_HIT_SEL = BSLC_REG_PART_HIT_OFS[3:2];
  localparam [1:0] CNT_MISS_SEL = BSLC_REG_PART_MISS_OFS[3:2];
  localparam [1:0] CNT_OCC_SEL = BSLC_REG_PART_OCC_OFS[3:2];

  input clk;
  input rst_n;

  // APB4
  input apb_psel;
  input apb_penable;
  input apb_pwrite;
  input [BSLC_APB_ADDR_W-1:0] apb_paddr;
  input [BSLC_APB_DATA_W-1:0] apb_pwdata;
  input [3:0] apb_pstrb;
  output [BSLC_APB_DATA_W-1:0] apb_prdata;
  output apb_pready;
  output apb_pslverr;

  // status
  input blk_init_done;
  input kc_epoch;
  input key_ready;
  input st_transition;
  input [PTR_W-1:0] st_reloc_ptr;
  input [CNT_W-1:0] st_epoch_count;
  input st_epoch_done;

  // maintenance engine
  input mnt_done;
  input [NS-1:0] mnt_slice_done;
  input mnt_wb_error;

  // slice events, slice s in field s
  input [NS-1:0] ev_hit_valid;
  input [NS*BSLC_PART_W-1:0] ev_hit_part;
  input [NS-1:0] ev_miss_valid;
  input [NS*BSLC_PART_W-1:0] ev_miss_part;
  input [NS*NP*BSLC_OCC_W-1:0] occ;
  input [NS-1:0] ev_ecc_valid;
  input [NS-1:0] ev_ecc_uncorr;
  input [NS*2-1:0] ev_ecc_array;
  input [NS*LOC_W-1:0] ev_ecc_loc;
  input [NS-1:0] ev_ecc_line_valid;
  input [NS*BSLC_LA_W-1:0] ev_ecc_line;
  input [NS*SYN_W-1:0] ev_ecc_syndrome;
  input [NS-1:0] ev_ecc_refetch;
  input [NS-1:0] ev_refetch_err;
  input [NS-1:0] ev_wb_err;
  input [NS-1:0] ev_poison_ovf;
  input [NS-1:0] ev_fill_loss;

  // configuration
  output cfg_rekey_en;
  output [PERIOD_W-1:0] cfg_reloc_period;
  output [NP*WEIGHT_W-1:0] cfg_part_weight;
  output [NP*BSLC_OCC_W-1:0] cfg_part_cap_slice;
  output mnt_valid;
  output [1:0] mnt_op;
  output [1:0] mnt_scope;
  output [BSLC_PART_W-1:0] mnt_part;
  output [BSLC_LA_W-1:0] mnt_lo;
  output [BSLC_LA_W-1:0] mnt_hi;
  output irq;


  // STATE
  reg                         regs_rekey_en_q;
  reg  [        PERIOD_W-1:0] regs_reloc_period_q;
  reg  [      BSLC_IRQ_W-1:0] regs_irq_status_q;
  reg  [      BSLC_IRQ_W-1:0] regs_irq_enable_q;
  reg                         regs_irq_q;
  reg                         regs_mnt_start_q;
  reg  [                 1:0] regs_mnt_op_q;
  reg  [                 1:0] regs_mnt_scope_q;
  reg  [     BSLC_PART_W-1:0] regs_mnt_part_q;
  reg                         regs_mnt_busy_q;
  reg                         regs_mnt_done_q;
  reg                         regs_mnt_rejected_q;
  reg                         regs_mnt_wb_error_q;
  reg  [              NS-1:0] regs_mnt_slice_done_q;
  reg  [                31:6] regs_mnt_lo_l_q;
  reg  [                 7:0] regs_mnt_lo_h_q;
  reg  [                31:6] regs_mnt_hi_l_q;
  reg  [                 7:0] regs_mnt_hi_h_q;
  reg  [           CNT_W-1:0] regs_ecc_corr_q;
  reg  [           CNT_W-1:0] regs_ecc_uncorr_q;
  reg                         regs_ecc_valid_q;
  reg                         regs_ecc_uncorr_flag_q;
  reg  [                 1:0] regs_ecc_array_q;
  reg  [    BSLC_SLICE_W-1:0] regs_ecc_slice_q;
  reg                         regs_ecc_line_valid_q;
  reg                         regs_ecc_overflow_q;
  reg  [           SYN_W-1:0] regs_ecc_syndrome_q;
  reg  [       ECC_LOC_W-1:0] regs_ecc_loc_q;
  reg  [       BSLC_LA_W-1:0] regs_ecc_line_q;
  reg  [        WEIGHT_W-1:0] regs_weight_q            [0:NP-1];
  reg  [           CAP_W-1:0] regs_cap_q               [0:NP-1];
  reg  [           CNT_W-1:0] regs_hit_q               [0:NP-1];
  reg  [           CNT_W-1:0] regs_miss_q              [0:NP-1];
  reg  [BSLC_OCC_TOTAL_W-1:0] regs_occ_q               [0:NP-1];
  reg  [ BSLC_APB_DATA_W-1:0] regs_prdata_q;
  reg                         regs_pslverr_q;

  // EVENT INPUT REGISTERS
  reg  [              NS-1:0] regs_ev_ecc_valid_q;
  reg  [              NS-1:0] regs_ev_ecc_uncorr_q;
  reg  [            NS*2-1:0] regs_ev_ecc_array_q;
  reg  [        NS*LOC_W-1:0] regs_ev_ecc_loc_q;
  reg  [              NS-1:0] regs_ev_ecc_line_valid_q;
  reg  [    NS*BSLC_LA_W-1:0] regs_ev_ecc_line_q;
  reg  [        NS*SYN_W-1:0] regs_ev_ecc_syndrome_q;
  reg  [      BSLC_IRQ_W-1:0] regs_irq_set_q;

  // MAINTENANCE COMPLETION
  // Engine reports count only while an accepted operation runs.
  wire                        regs_mnt_finish;

  assign regs_mnt_finish = mnt_done && regs_mnt_busy_q;

  // IRQ SOURCES
  // Comparisons and sums over the slices are continuous assignments, so they
  // also settle at time 0 in simulation when an input is tied off.
  wire [BSLC_IRQ_W-1:0] regs_irq_set;

  // A clean line refetched after an uncorrectable data error lost nothing. It
  // counts as uncorrectable but sets the corrected status, and only a failed
  // refetch sets the uncorrectable one.
  wire regs_ecc_lost = |(ev_ecc_valid & ev_ecc_uncorr & ~ev_ecc_refetch) || |ev_refetch_err;
  wire regs_ecc_fixed = |(ev_ecc_valid & (~ev_ecc_uncorr | ev_ecc_refetch));

  assign regs_irq_set[BSLC_IRQ_ECC_UNCORR_BIT] = regs_ecc_lost;
  assign regs_irq_set[BSLC_IRQ_ECC_CORR_BIT]   = regs_ecc_fixed;
  assign regs_irq_set[BSLC_IRQ_WB_ERR_BIT]     = |ev_wb_err;
  assign regs_irq_set[BSLC_IRQ_POISON_OVF_BIT] = |ev_poison_ovf;
  assign regs_irq_set[BSLC_IRQ_FILL_LOSS_BIT]  = |ev_fill_loss;
  assign regs_irq_set[BSLC_IRQ_MNT_DONE_BIT]   = regs_mnt_finish;
  assign regs_irq_set[BSLC_IRQ_EPOCH_DONE_BIT] = st_epoch_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_ev_ecc_valid_q      <= {NS{1'b0}};
      regs_irq_set_q           <= {BSLC_IRQ_W{1'b0}};
      regs_ev_ecc_uncorr_q     <= {NS{1'b0}};
      regs_ev_ecc_array_q      <= {NS * 2{1'b0}};
      regs_ev_ecc_loc_q        <= {NS * LOC_W{1'b0}};
      regs_ev_ecc_line_valid_q <= {NS{1'b0}};
      regs_ev_ecc_line_q       <= {NS * BSLC_LA_W{1'b0}};
      regs_ev_ecc_syndrome_q   <= {NS * SYN_W{1'b0}};
    end else begin
      regs_ev_ecc_valid_q      <= ev_ecc_valid;
      regs_irq_set_q           <= regs_irq_set;
      regs_ev_ecc_uncorr_q     <= ev_ecc_uncorr;
      regs_ev_ecc_array_q      <= ev_ecc_array;
      regs_ev_ecc_loc_q        <= ev_ecc_loc;
      regs_ev_ecc_line_valid_q <= ev_ecc_line_valid;
      regs_ev_ecc_line_q       <= ev_ecc_line;
      regs_ev_ecc_syndrome_q   <= ev_ecc_syndrome;
    end
  end

  // ADDRESS DECODE
  wire regs_aligned = (apb_paddr[1:0] == 2'b00);
  wire [3:0] regs_arr_part = apb_paddr[5:2];
  wire [3:0] regs_cnt_part = apb_paddr[7:4];
  wire [1:0] regs_cnt_sel = apb_paddr[3:2];
  wire regs_in_weight = regs_aligned && (apb_paddr[11:6] == WEIGHT_WINDOW);
  wire regs_in_cap = regs_aligned && (apb_paddr[11:6] == CAP_WINDOW);
  wire                   regs_in_cnt = regs_aligned && (apb_paddr[11:8] == CNT_WINDOW) &&
      (regs_cnt_sel == CNT_HIT_SEL || regs_cnt_sel == CNT_MISS_SEL || regs_cnt_sel == CNT_OCC_SEL);
  reg regs_mapped;
  reg regs_writable;
  reg [BSLC_APB_DATA_W-1:0] regs_rdata;

  always @(*) begin
    regs_mapped   = 1'b1;
    regs_writable = 1'b0;
    regs_rdata    = {BSLC_APB_DATA_W{1'b0}};
    if (regs_in_weight) begin
      regs_writable = 1'b1;
      regs_rdata[WEIGHT_W-1:0] = regs_weight_q[regs_arr_part];
    end else if (regs_in_cap) begin
      regs_writable = 1'b1;
      regs_rdata[CAP_W-1:0] = regs_cap_q[regs_arr_part];
    end else if (regs_in_cnt) begin
      if (regs_cnt_sel == CNT_HIT_SEL) begin
        regs_rdata = regs_hit_q[regs_cnt_part];
      end else if (regs_cnt_sel == CNT_MISS_SEL) begin
        regs_rdata = regs_miss_q[regs_cnt_part];
      end else begin
        regs_rdata[BSLC_OCC_TOTAL_W-1:0] = regs_occ_q[regs_cnt_part];
      end
    end else begin
      case (apb_paddr)
        BSLC_REG_ID:          regs_rdata = BSLC_ID_VALUE;
        BSLC_REG_BUILD:       regs_rdata = BUILD_VALUE;
        BSLC_REG_CTRL: begin
          regs_writable = 1'b1;
          regs_rdata[BSLC_CTRL_REKEY_EN_BIT] = regs_rekey_en_q;
        end
        BSLC_REG_STATUS: begin
          regs_rdata[BSLC_STATUS_INIT_DONE_BIT]  = blk_init_done;
          regs_rdata[BSLC_STATUS_EPOCH_BIT]      = kc_epoch;
          regs_rdata[BSLC_STATUS_TRANSITION_BIT] = st_transition;
          regs_rdata[BSLC_STATUS_MNT_BUSY_BIT]   = regs_mnt_busy_q;
          regs_rdata[BSLC_STATUS_KEY_READY_BIT]  = key_ready;
        end
        BSLC_REG_RELOC_PERIOD: begin
          regs_writable = 1'b1;
          regs_rdata[PERIOD_W-1:0] = regs_reloc_period_q;
        end
        BSLC_REG_RELOC_PTR: begin
          if (st_transition) begin
            regs_rdata[PTR_W-1:0] = st_reloc_ptr;
          end
        end
        BSLC_REG_EPOCH_COUNT: regs_rdata = st_epoch_count;
        BSLC_REG_IRQ_STATUS: begin
          regs_writable = 1'b1;
          regs_rdata[BSLC_IRQ_W-1:0] = regs_irq_status_q;
        end
        BSLC_REG_IRQ_ENABLE: begin
          regs_writable = 1'b1;
          regs_rdata[BSLC_IRQ_W-1:0] = regs_irq_enable_q;
        end
        BSLC_REG_MNT_CTRL: begin
          regs_writable = 1'b1;
          regs_rdata[BSLC_MNT_OP_LSB+:2] = regs_mnt_op_q;
          regs_rdata[BSLC_MNT_SCOPE_LSB+:2] = regs_mnt_scope_q;
          regs_rdata[BSLC_MNT_PART_LSB+:BSLC_PART_W] = regs_mnt_part_q;
        end
        BSLC_REG_MNT_STATUS: begin
          regs_rdata[MNT_BUSY_BIT] = regs_mnt_busy_q;
          regs_rdata[MNT_DONE_BIT] = regs_mnt_done_q;
          regs_rdata[MNT_REJECTED_BIT] = regs_mnt_rejected_q;
          regs_rdata[MNT_WB_ERROR_BIT] = regs_mnt_wb_error_q;
          regs_rdata[MNT_SLICE_DONE_LSB+:NS] = regs_mnt_slice_done_q;
        end
        BSLC_REG_MNT_LO_L: begin
          regs_writable = 1'b1;
          regs_rdata[31:6] = regs_mnt_lo_l_q;
        end
        BSLC_REG_MNT_LO_H: begin
          regs_writable   = 1'b1;
          regs_rdata[7:0] = regs_mnt_lo_h_q;
        end
        BSLC_REG_MNT_HI_L: begin
          regs_writable = 1'b1;
          regs_rdata[31:6] = regs_mnt_hi_l_q;
        end
        BSLC_REG_MNT_HI_H: begin
          regs_writable   = 1'b1;
          regs_rdata[7:0] = regs_mnt_hi_h_q;
        end
        BSLC_REG_ECC_CORR:    regs_rdata = regs_ecc_corr_q;
        BSLC_REG_ECC_UNCORR:  regs_rdata = regs_ecc_uncorr_q;
        BSLC_REG_ECC_INFO: begin
          regs_writable = 1'b1;
          regs_rdata[ECC_VALID_BIT] = regs_ecc_valid_q;
          regs_rdata[ECC_UNCORR_BIT] = regs_ecc_uncorr_flag_q;
          regs_rdata[ECC_ARRAY_LSB+:2] = regs_ecc_array_q;
          regs_rdata[ECC_SLICE_LSB+:BSLC_SLICE_W] = regs_ecc_slice_q;
          regs_rdata[ECC_LINE_VALID_BIT] = regs_ecc_line_valid_q;
          regs_rdata[ECC_OVERFLOW_BIT] = regs_ecc_overflow_q;
          regs_rdata[ECC_SYNDROME_LSB+:SYN_W] = regs_ecc_syndrome_q;
        end
        BSLC_REG_ECC_LOC:     regs_rdata[ECC_LOC_W-1:0] = regs_ecc_loc_q;
        BSLC_REG_ECC_ADDR_L:  regs_rdata = {regs_ecc_line_q[25:0], 6'b000000};
        BSLC_REG_ECC_ADDR_H:  regs_rdata[7:0] = regs_ecc_line_q[BSLC_LA_W-1:26];
        default:              regs_mapped = 1'b0;
      endcase
    end
  end

  // APB PHASES
  // Read data and the error are captured in the setup phase and presented in
  // the access phase, so no path runs from the APB inputs to its outputs.
  // PREADY is low only in reset. An access phase that waited through reset is
  // captured again in its first cycle out of reset and completes in the next.
  reg  regs_ready_q;

  wire regs_setup = apb_psel && !apb_penable;
  wire regs_access = apb_psel && apb_penable;
  wire regs_capture = regs_setup || (regs_access && !regs_ready_q);
  wire regs_error = !regs_mapped || (apb_pwrite && !regs_writable);
  wire regs_wr = regs_access && regs_ready_q && apb_pwrite && regs_mapped && regs_writable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_ready_q   <= 1'b0;
      regs_prdata_q  <= {BSLC_APB_DATA_W{1'b0}};
      regs_pslverr_q <= 1'b0;
    end else begin
      regs_ready_q <= 1'b1;
      if (regs_capture) begin
        regs_prdata_q  <= apb_pwrite ? {BSLC_APB_DATA_W{1'b0}} : regs_rdata;
        regs_pslverr_q <= regs_error;
      end
    end
  end

  // WRITE DATA UNDER STROBES
  wire [BSLC_APB_DATA_W-1:0] regs_bytes = {
    {8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}
  };
  wire [BSLC_APB_DATA_W-1:0] regs_set_bits = apb_pwdata & regs_bytes;

  wire regs_wr_ctrl = regs_wr && (apb_paddr == BSLC_REG_CTRL);
  wire regs_wr_period = regs_wr && (apb_paddr == BSLC_REG_RELOC_PERIOD);
  wire regs_wr_irq_status = regs_wr && (apb_paddr == BSLC_REG_IRQ_STATUS);
  wire regs_wr_irq_enable = regs_wr && (apb_paddr == BSLC_REG_IRQ_ENABLE);
  wire regs_wr_mnt_ctrl = regs_wr && (apb_paddr == BSLC_REG_MNT_CTRL);
  wire regs_wr_mnt_lo_l = regs_wr && (apb_paddr == BSLC_REG_MNT_LO_L);
  wire regs_wr_mnt_lo_h = regs_wr && (apb_paddr == BSLC_REG_MNT_LO_H);
  wire regs_wr_mnt_hi_l = regs_wr && (apb_paddr == BSLC_REG_MNT_HI_L);
  wire regs_wr_mnt_hi_h = regs_wr && (apb_paddr == BSLC_REG_MNT_HI_H);
  wire regs_wr_ecc_info = regs_wr && (apb_paddr == BSLC_REG_ECC_INFO);
  wire regs_wr_weight = regs_wr && regs_in_weight;
  wire regs_wr_cap = regs_wr && regs_in_cap;

  // A write merges into the current read value of the addressed register.
  wire [BSLC_APB_DATA_W-1:0] regs_wvalue = (regs_rdata & ~regs_bytes) | regs_set_bits;

  // MAINTENANCE START
  // A refused start leaves MNT_CTRL as it was and only sets REJECTED.
  wire [1:0] regs_start_op = regs_wvalue[BSLC_MNT_OP_LSB+:2];
  wire [1:0] regs_start_scope = regs_wvalue[BSLC_MNT_SCOPE_LSB+:2];
  wire regs_start_req = regs_wr_mnt_ctrl && regs_set_bits[BSLC_MNT_START_BIT];
  wire regs_start_legal = (MNT_ENGINE != 0) && !regs_mnt_busy_q && (regs_start_op != 2'd0) &&
      (regs_start_scope != 2'd3);
  wire regs_mnt_start = regs_start_req && regs_start_legal;
  wire regs_mnt_refuse = regs_start_req && !regs_start_legal;

  // CONTROL AND CONFIGURATION
  always @(posedge clk or negedge rst_n) begin : b_config
    integer i;
    if (!rst_n) begin
      regs_rekey_en_q     <= 1'b0;
      regs_reloc_period_q <= BSLC_RELOC_PERIOD_RESET;
      regs_irq_enable_q   <= {BSLC_IRQ_W{1'b0}};
      regs_mnt_start_q    <= 1'b0;
      regs_mnt_op_q       <= 2'd0;
      regs_mnt_scope_q    <= 2'd0;
      regs_mnt_part_q     <= {BSLC_PART_W{1'b0}};
      regs_mnt_lo_l_q     <= 26'd0;
      regs_mnt_lo_h_q     <= 8'd0;
      regs_mnt_hi_l_q     <= 26'd0;
      regs_mnt_hi_h_q     <= 8'd0;
      for (i = 0; i < NP; i = i + 1) begin
        regs_weight_q[i] <= BSLC_PART_WEIGHT_RESET;
        regs_cap_q[i]    <= BSLC_PART_CAP_RESET;
      end
    end else begin
      regs_mnt_start_q <= regs_mnt_start;
      if (regs_wr_ctrl) begin
        regs_rekey_en_q <= regs_wvalue[BSLC_CTRL_REKEY_EN_BIT];
      end
      if (regs_wr_period) begin
        regs_reloc_period_q <= regs_wvalue[PERIOD_W-1:0];
      end
      if (regs_wr_irq_enable) begin
        regs_irq_enable_q <= regs_wvalue[BSLC_IRQ_W-1:0];
      end
      if (regs_wr_mnt_ctrl && !regs_mnt_refuse) begin
        regs_mnt_op_q    <= regs_start_op;
        regs_mnt_scope_q <= regs_start_scope;
        regs_mnt_part_q  <= regs_wvalue[BSLC_MNT_PART_LSB+:BSLC_PART_W];
      end
      if (regs_wr_mnt_lo_l) begin
        regs_mnt_lo_l_q <= regs_wvalue[31:6];
      end
      if (regs_wr_mnt_lo_h) begin
        regs_mnt_lo_h_q <= regs_wvalue[7:0];
      end
      if (regs_wr_mnt_hi_l) begin
        regs_mnt_hi_l_q <= regs_wvalue[31:6];
      end
      if (regs_wr_mnt_hi_h) begin
        regs_mnt_hi_h_q <= regs_wvalue[7:0];
      end
      for (i = 0; i < NP; i = i + 1) begin
        if (regs_wr_weight && regs_arr_part == i[3:0]) begin
          regs_weight_q[i] <= regs_wvalue[WEIGHT_W-1:0];
        end
        if (regs_wr_cap && regs_arr_part == i[3:0]) begin
          regs_cap_q[i] <= regs_wvalue[CAP_W-1:0];
        end
      end
    end
  end

  // MAINTENANCE STATUS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_mnt_busy_q       <= 1'b0;
      regs_mnt_done_q       <= 1'b0;
      regs_mnt_rejected_q   <= 1'b0;
      regs_mnt_wb_error_q   <= 1'b0;
      regs_mnt_slice_done_q <= {NS{1'b0}};
    end else if (regs_mnt_start) begin
      regs_mnt_busy_q       <= 1'b1;
      regs_mnt_done_q       <= 1'b0;
      regs_mnt_rejected_q   <= 1'b0;
      regs_mnt_wb_error_q   <= 1'b0;
      regs_mnt_slice_done_q <= {NS{1'b0}};
    end else begin
      if (regs_mnt_finish) begin
        regs_mnt_busy_q <= 1'b0;
        regs_mnt_done_q <= 1'b1;
      end
      if (regs_mnt_refuse) begin
        regs_mnt_rejected_q <= 1'b1;
      end
      if (mnt_wb_error && regs_mnt_busy_q) begin
        regs_mnt_wb_error_q <= 1'b1;
      end
      if (regs_mnt_busy_q) begin
        regs_mnt_slice_done_q <= regs_mnt_slice_done_q | mnt_slice_done;
      end
    end
  end

  // INTERRUPT
  // A source event in the cycle of a write-one-to-clear wins, so no event is lost.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_irq_status_q <= {BSLC_IRQ_W{1'b0}};
      regs_irq_q        <= 1'b0;
    end else begin
      regs_irq_status_q <= (regs_irq_status_q & ~({BSLC_IRQ_W{regs_wr_irq_status}} &
          regs_set_bits[BSLC_IRQ_W-1:0])) | regs_irq_set_q;
      regs_irq_q <= |(regs_irq_status_q & regs_irq_enable_q);
    end
  end

  // PARTITION COUNTERS
  // Per-partition increments are counted from the slice events and registered
  // ahead of the 32-bit adders.
  wire [2:0] regs_hit_inc[0:NP-1];
  wire [2:0] regs_miss_inc[0:NP-1];
  wire [BSLC_OCC_TOTAL_W-1:0] regs_occ_sum[0:NP-1];
  reg [2:0] regs_hit_inc_q[0:NP-1];
  reg [2:0] regs_miss_inc_q[0:NP-1];

  function [2:0] count_part;
    input [NS-1:0] valid;
    input [NS*BSLC_PART_W-1:0] part;
    input [BSLC_PART_W-1:0] want;
    integer k;
    begin
      count_part = 3'd0;
      for (k = 0; k < NS; k = k + 1) begin
        if (valid[k] && part[k*BSLC_PART_W+:BSLC_PART_W] == want) begin
          count_part = count_part + 3'd1;
        end
      end
    end
  endfunction

  function [2:0] count_ones;
    input [NS-1:0] valid;
    integer k;
    begin
      count_ones = 3'd0;
      for (k = 0; k < NS; k = k + 1) begin
        count_ones = count_ones + {2'b00, valid[k]};
      end
    end
  endfunction

  function [BSLC_OCC_TOTAL_W-1:0] sum_occ;
    input [NS*NP*BSLC_OCC_W-1:0] slice_occ;
    input integer part;
    integer k;
    begin
      sum_occ = {BSLC_OCC_TOTAL_W{1'b0}};
      for (k = 0; k < NS; k = k + 1) begin
        sum_occ = sum_occ + {2'b00, slice_occ[(k*NP+part)*BSLC_OCC_W+:BSLC_OCC_W]};
      end
    end
  endfunction

  genvar q;
  generate
    for (q = 0; q < NP; q = q + 1) begin : g_part_inc
      localparam [BSLC_PART_W-1:0] PART_ID = q;
      assign regs_hit_inc[q]  = count_part(ev_hit_valid, ev_hit_part, PART_ID);
      assign regs_miss_inc[q] = count_part(ev_miss_valid, ev_miss_part, PART_ID);
      assign regs_occ_sum[q]  = sum_occ(occ, q);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin : b_counters
    integer j;
    if (!rst_n) begin
      for (j = 0; j < NP; j = j + 1) begin
        regs_hit_inc_q[j]  <= 3'd0;
        regs_miss_inc_q[j] <= 3'd0;
        regs_hit_q[j]      <= {CNT_W{1'b0}};
        regs_miss_q[j]     <= {CNT_W{1'b0}};
        regs_occ_q[j]      <= {BSLC_OCC_TOTAL_W{1'b0}};
      end
    end else begin
      for (j = 0; j < NP; j = j + 1) begin
        regs_hit_inc_q[j]  <= regs_hit_inc[j];
        regs_miss_inc_q[j] <= regs_miss_inc[j];
        regs_hit_q[j]      <= regs_hit_q[j] + {29'd0, regs_hit_inc_q[j]};
        regs_miss_q[j]     <= regs_miss_q[j] + {29'd0, regs_miss_inc_q[j]};
        regs_occ_q[j]      <= regs_occ_sum[j];
      end
    end
  end

  // ECC LOG
  // Events of the clearing cycle are applied after the clear. Among slices
  // reporting in one cycle the lowest-numbered one is captured.
  wire [2:0] regs_corr_inc = count_ones(ev_ecc_valid & ~ev_ecc_uncorr);
  wire [2:0] regs_uncorr_inc = count_ones(ev_ecc_valid & ev_ecc_uncorr);
  reg [2:0] regs_corr_inc_q;
  reg [2:0] regs_uncorr_inc_q;
  reg [BSLC_SLICE_W-1:0] regs_ecc_first;

  always @(*) begin : b_ecc_first
    integer i;
    regs_ecc_first = {BSLC_SLICE_W{1'b0}};
    for (i = NS - 1; i >= 0; i = i - 1) begin
      if (regs_ev_ecc_valid_q[i]) begin
        regs_ecc_first = i[BSLC_SLICE_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_corr_inc_q   <= 3'd0;
      regs_uncorr_inc_q <= 3'd0;
    end else begin
      regs_corr_inc_q   <= regs_corr_inc;
      regs_uncorr_inc_q <= regs_uncorr_inc;
    end
  end

  // CAPTURED LOCATION AND SYNDROME
  // A slice packs a tag location as bank above a ROW_W-bit row. The register
  // always shows the row in [9:0] and the bank in [14:10].
  wire [          1:0] regs_sel_array = regs_ev_ecc_array_q[regs_ecc_first*2+:2];
  wire [    LOC_W-1:0] regs_sel_loc = regs_ev_ecc_loc_q[regs_ecc_first*LOC_W+:LOC_W];
  wire [    SYN_W-1:0] regs_sel_syndrome = regs_ev_ecc_syndrome_q[regs_ecc_first*SYN_W+:SYN_W];
  reg  [REG_ROW_W-1:0] regs_tag_row;
  reg  [ECC_LOC_W-1:0] regs_cap_loc;
  reg  [    SYN_W-1:0] regs_cap_syndrome;

  always @(*) begin
    regs_tag_row = {REG_ROW_W{1'b0}};
    regs_tag_row[ROWS_LOG2_INT-1:0] = regs_sel_loc[ROWS_LOG2_INT-1:0];
    regs_cap_loc = {ECC_LOC_W{1'b0}};
    regs_cap_syndrome = {SYN_W{1'b0}};
    case (regs_sel_array)
      ARRAY_TAG: begin
        regs_cap_loc = {regs_sel_loc[ROWS_LOG2_INT+:BANK_W], regs_tag_row};
        regs_cap_syndrome[TAG_SYN_W-1:0] = regs_sel_syndrome[TAG_SYN_W-1:0];
      end
      ARRAY_DATA: begin
        regs_cap_loc = {regs_sel_loc[DATA_BEAT_BIT], regs_sel_loc[ENTRY_W-1:0]};
        regs_cap_syndrome = regs_sel_syndrome;
      end
      ARRAY_RPTR: begin
        regs_cap_loc[ENTRY_W-1:0] = regs_sel_loc[ENTRY_W-1:0];
        regs_cap_syndrome[RPTR_SYN_W-1:0] = regs_sel_syndrome[RPTR_SYN_W-1:0];
      end
      default: ;
    endcase
  end

  wire regs_ecc_found = |regs_ev_ecc_valid_q;

  // The clear selects after the saturating add, because the write decode
  // arrives late. A cleared count restarts at the events of that cycle.
  wire [CNT_W:0] regs_corr_sum = {1'b0, regs_ecc_corr_q} + {30'd0, regs_corr_inc_q};
  wire [CNT_W:0] regs_uncorr_sum = {1'b0, regs_ecc_uncorr_q} + {30'd0, regs_uncorr_inc_q};
  wire [CNT_W-1:0] regs_corr_sat = regs_corr_sum[CNT_W] ? {CNT_W{1'b1}} : regs_corr_sum[CNT_W-1:0];
  wire [CNT_W-1:0] regs_uncorr_sat = regs_uncorr_sum[CNT_W] ? {CNT_W{1'b1}} :
      regs_uncorr_sum[CNT_W-1:0];
  wire [CNT_W-1:0] regs_corr_restart = {{(CNT_W - 3) {1'b0}}, regs_corr_inc_q};
  wire [CNT_W-1:0] regs_uncorr_restart = {{(CNT_W - 3) {1'b0}}, regs_uncorr_inc_q};
  wire regs_log_full = regs_ecc_valid_q && !regs_wr_ecc_info;
  wire regs_log_capture = regs_ecc_found && !regs_log_full;
  wire regs_log_overflow = regs_ecc_found && (regs_log_full || (regs_corr_inc_q + regs_uncorr_inc_q > 3'd1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_ecc_corr_q        <= {CNT_W{1'b0}};
      regs_ecc_uncorr_q      <= {CNT_W{1'b0}};
      regs_ecc_valid_q       <= 1'b0;
      regs_ecc_uncorr_flag_q <= 1'b0;
      regs_ecc_array_q       <= 2'd0;
      regs_ecc_slice_q       <= {BSLC_SLICE_W{1'b0}};
      regs_ecc_line_valid_q  <= 1'b0;
      regs_ecc_overflow_q    <= 1'b0;
      regs_ecc_syndrome_q    <= {SYN_W{1'b0}};
      regs_ecc_loc_q         <= {ECC_LOC_W{1'b0}};
      regs_ecc_line_q        <= {BSLC_LA_W{1'b0}};
    end else begin
      regs_ecc_corr_q   <= regs_wr_ecc_info ? regs_corr_restart : regs_corr_sat;
      regs_ecc_uncorr_q <= regs_wr_ecc_info ? regs_uncorr_restart : regs_uncorr_sat;
      if (regs_log_capture) begin
        regs_ecc_valid_q <= 1'b1;
        regs_ecc_uncorr_flag_q <= regs_ev_ecc_uncorr_q[regs_ecc_first];
        regs_ecc_array_q <= regs_sel_array;
        regs_ecc_slice_q <= regs_ecc_first;
        regs_ecc_line_valid_q <= regs_ev_ecc_line_valid_q[regs_ecc_first];
        regs_ecc_syndrome_q <= regs_cap_syndrome;
        regs_ecc_loc_q <= regs_cap_loc;
        regs_ecc_line_q        <= regs_ev_ecc_line_valid_q[regs_ecc_first] ?
            regs_ev_ecc_line_q[regs_ecc_first*BSLC_LA_W+:BSLC_LA_W] : {BSLC_LA_W{1'b0}};
      end else if (regs_wr_ecc_info) begin
        regs_ecc_valid_q       <= 1'b0;
        regs_ecc_uncorr_flag_q <= 1'b0;
        regs_ecc_array_q       <= 2'd0;
        regs_ecc_slice_q       <= {BSLC_SLICE_W{1'b0}};
        regs_ecc_line_valid_q  <= 1'b0;
        regs_ecc_syndrome_q    <= {SYN_W{1'b0}};
        regs_ecc_loc_q         <= {ECC_LOC_W{1'b0}};
        regs_ecc_line_q        <= {BSLC_LA_W{1'b0}};
      end
      if (regs_log_overflow) begin
        regs_ecc_overflow_q <= 1'b1;
      end else if (regs_wr_ecc_info) begin
        regs_ecc_overflow_q <= 1'b0;
      end
    end
  end

  // OUTPUTS
  // A period of 0 is used as 1 while the register still reads 0.
  wire [PERIOD_W-1:0] regs_period_used = (regs_reloc_period_q == {PERIOD_W{1'b0}}) ?
      {{(PERIOD_W - 1) {1'b0}}, 1'b1} : regs_reloc_period_q;

  genvar g;
  generate
    for (g = 0; g < NP; g = g + 1) begin : g_part_cfg
      assign cfg_part_weight[g*WEIGHT_W+:WEIGHT_W] = regs_weight_q[g];
      assign cfg_part_cap_slice[g*BSLC_OCC_W+:BSLC_OCC_W] = regs_cap_q[g][CAP_W-1:2];
    end
  endgenerate

  assign apb_prdata       = regs_prdata_q;
  assign apb_pready       = regs_ready_q;
  assign apb_pslverr      = regs_pslverr_q;
  assign cfg_rekey_en     = regs_rekey_en_q;
  assign cfg_reloc_period = regs_period_used;
  assign mnt_valid        = regs_mnt_start_q;
  assign mnt_op           = regs_mnt_op_q;
  assign mnt_scope        = regs_mnt_scope_q;
  assign mnt_part         = regs_mnt_part_q;
  assign mnt_lo           = {regs_mnt_lo_h_q, regs_mnt_lo_l_q};
  assign mnt_hi           = {regs_mnt_hi_h_q, regs_mnt_hi_l_q};
  assign irq              = regs_irq_q;

endmodule
