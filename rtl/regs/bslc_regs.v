// APB4 register file with configuration, status, maintenance control and counters.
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
    st_epoch_count,
    st_epoch_done,
    sl_reloc_ptr,
    sl_loss,
    sl_mnt_done,
    sl_mnt_wb_err,
    ev_hit_valid,
    ev_hit_part,
    ev_miss_valid,
    ev_miss_part,
    occ,
    ev_tecc_valid,
    ev_tecc_uncorr,
    ev_tecc_array,
    ev_tecc_loc,
    ev_tecc_line_valid,
    ev_tecc_line,
    ev_tecc_syndrome,
    ev_decc_valid,
    ev_decc_uncorr,
    ev_decc_array,
    ev_decc_loc,
    ev_decc_line_valid,
    ev_decc_line,
    ev_decc_syndrome,
    ev_decc_refetch,
    ev_refetch_err,
    ev_wb_err,
    ev_poison_ovf,
    ev_fill_loss,
    cfg_rekey_en,
    cfg_reloc_period,
    cfg_part_weight,
    cfg_part_cap_slice,
    cfg_loss_clear,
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

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NS = BSLC_NUM_SLICES;
  localparam NP = BSLC_PARTS;
  localparam DATA_W = BSLC_APB_DATA_W;
  localparam WEIGHT_W = BSLC_PART_WEIGHT_WEIGHT_W;
  localparam CAP_W = BSLC_PART_CAP_CAP_W;
  localparam CNT_W = 32;
  localparam PTR_W = BSLC_RELOC_PTR_PTR_W;
  localparam PERIOD_W = BSLC_RELOC_PERIOD_PERIOD_W;
  localparam LOC_W = 16;
  localparam SYN_W = 8;
  localparam IRQ_W = BSLC_IRQ_STATUS_W;
  localparam OP_W = BSLC_MNT_CTRL_OP_W;
  localparam SCOPE_W = BSLC_MNT_CTRL_SCOPE_W;
  localparam ADDR_L_LSB = BSLC_MNT_LO_L_ADDR_LSB;
  localparam ADDR_L_W = BSLC_MNT_LO_L_ADDR_W;
  localparam ADDR_H_W = BSLC_MNT_LO_H_ADDR_W;
  localparam ROWS_LOG2_INT = $clog2(ROWS);
  localparam [BSLC_BUILD_ROW_W_W-1:0] ROWS_LOG2 = ROWS_LOG2_INT[BSLC_BUILD_ROW_W_W-1:0];
  localparam [BSLC_BUILD_MSHRS_W-1:0] MSHRS_FIELD = MSHRS;
  localparam [BSLC_BUILD_WBTS_W-1:0] WBTS_FIELD = WBTS;
  localparam [BSLC_BUILD_RETRY_DEPTH_W-1:0] RETRY_FIELD = RETRY_DEPTH;
  localparam [DATA_W-1:0] BUILD_VALUE = {
    RETRY_FIELD, WBTS_FIELD, MSHRS_FIELD, ROWS_LOG2, 3'b000, BUILD[0]
  };

  // ADDRESS WINDOWS OF THE PARTITION ARRAYS
  localparam [5:0] WEIGHT_WINDOW = BSLC_REG_PART_WEIGHT[11:6];
  localparam [5:0] CAP_WINDOW = BSLC_REG_PART_CAP[11:6];
  localparam [3:0] CNT_WINDOW = BSLC_REG_PART_HIT[11:8];
  localparam [1:0] CNT_HIT_SEL = BSLC_REG_PART_HIT[3:2];
  localparam [1:0] CNT_MISS_SEL = BSLC_REG_PART_MISS[3:2];
  localparam [1:0] CNT_OCC_SEL = BSLC_REG_PART_OCC[3:2];

  // WRITE SELECT BITS
  localparam SEL_CTRL = 0;
  localparam SEL_PERIOD = 1;
  localparam SEL_LOSS = 2;
  localparam SEL_IRQ_STATUS = 3;
  localparam SEL_IRQ_ENABLE = 4;
  localparam SEL_MNT_CTRL = 5;
  localparam SEL_MNT_LO_L = 6;
  localparam SEL_MNT_LO_H = 7;
  localparam SEL_MNT_HI_L = 8;
  localparam SEL_MNT_HI_H = 9;
  localparam SEL_ECC_INFO = 10;
  localparam SEL_W = 11;

  input clk;
  input rst_n;

  // APB4
  input apb_psel;
  input apb_penable;
  input apb_pwrite;
  input [BSLC_APB_ADDR_W-1:0] apb_paddr;
  input [DATA_W-1:0] apb_pwdata;
  input [DATA_W/8-1:0] apb_pstrb;
  output [DATA_W-1:0] apb_prdata;
  output apb_pready;
  output apb_pslverr;

  // status
  input blk_init_done;
  input kc_epoch;
  input key_ready;
  input st_transition;
  input [CNT_W-1:0] st_epoch_count;
  input st_epoch_done;
  input [NS*PTR_W-1:0] sl_reloc_ptr;
  input [NS-1:0] sl_loss;

  // maintenance reports of the slices
  input [NS-1:0] sl_mnt_done;
  input [NS-1:0] sl_mnt_wb_err;

  // slice events, slice s in field s
  input [NS-1:0] ev_hit_valid;
  input [NS*BSLC_PART_W-1:0] ev_hit_part;
  input [NS-1:0] ev_miss_valid;
  input [NS*BSLC_PART_W-1:0] ev_miss_part;
  input [NS*NP*BSLC_OCC_W-1:0] occ;
  input [NS-1:0] ev_tecc_valid;
  input [NS-1:0] ev_tecc_uncorr;
  input [NS*2-1:0] ev_tecc_array;
  input [NS*LOC_W-1:0] ev_tecc_loc;
  input [NS-1:0] ev_tecc_line_valid;
  input [NS*BSLC_LA_W-1:0] ev_tecc_line;
  input [NS*SYN_W-1:0] ev_tecc_syndrome;
  input [NS-1:0] ev_decc_valid;
  input [NS-1:0] ev_decc_uncorr;
  input [NS*2-1:0] ev_decc_array;
  input [NS*LOC_W-1:0] ev_decc_loc;
  input [NS-1:0] ev_decc_line_valid;
  input [NS*BSLC_LA_W-1:0] ev_decc_line;
  input [NS*SYN_W-1:0] ev_decc_syndrome;
  input [NS-1:0] ev_decc_refetch;
  input [NS-1:0] ev_refetch_err;
  input [NS-1:0] ev_wb_err;
  input [NS-1:0] ev_poison_ovf;
  input [NS-1:0] ev_fill_loss;

  // configuration
  output cfg_rekey_en;
  output [PERIOD_W-1:0] cfg_reloc_period;
  output [NP*WEIGHT_W-1:0] cfg_part_weight;
  output [NP*BSLC_OCC_W-1:0] cfg_part_cap_slice;
  output [NS-1:0] cfg_loss_clear;
  output mnt_valid;
  output [OP_W-1:0] mnt_op;
  output [SCOPE_W-1:0] mnt_scope;
  output [BSLC_PART_W-1:0] mnt_part;
  output [BSLC_LA_W-1:0] mnt_lo;
  output [BSLC_LA_W-1:0] mnt_hi;
  output irq;

  // STATE
  reg regs_rekey_en_q;
  reg [PERIOD_W-1:0] regs_reloc_period_q;
  reg [PTR_W-1:0] regs_reloc_ptr_q;
  reg [NS-1:0] regs_loss_clear_q;
  reg [OP_W-1:0] regs_mnt_op_q;
  reg [SCOPE_W-1:0] regs_mnt_scope_q;
  reg [BSLC_PART_W-1:0] regs_mnt_part_q;
  wire regs_mnt_busy_q;
  wire regs_mnt_done_q;
  wire regs_mnt_rejected_q;
  wire regs_mnt_wb_error_q;
  wire [NS-1:0] regs_mnt_slice_done_q;
  reg [ADDR_L_W-1:0] regs_mnt_lo_l_q;
  reg [ADDR_H_W-1:0] regs_mnt_lo_h_q;
  reg [ADDR_L_W-1:0] regs_mnt_hi_l_q;
  reg [ADDR_H_W-1:0] regs_mnt_hi_h_q;
  reg [WEIGHT_W-1:0] regs_weight_q[0:NP-1];
  reg [CAP_W-1:0] regs_cap_q[0:NP-1];
  reg [DATA_W-1:0] regs_prdata_q;
  reg regs_pslverr_q;
  reg regs_ready_q;
  reg [DATA_W-1:0] regs_wbase_q;  // value under a write, from the setup phase
  reg [SEL_W-1:0] regs_sel_q;  // write select, one bit per register
  reg [NP-1:0] regs_sel_weight_q;
  reg [NP-1:0] regs_sel_cap_q;

  // SUB-BLOCK READ VALUES
  wire [CNT_W-1:0] regs_ecc_corr;
  wire [CNT_W-1:0] regs_ecc_uncorr;
  wire [BSLC_ECC_INFO_W-1:0] regs_ecc_info;
  wire [BSLC_ECC_LOC_W-1:0] regs_ecc_loc;
  wire [BSLC_LA_W-1:0] regs_ecc_line;
  wire [IRQ_W-1:0] regs_irq_status;
  wire [IRQ_W-1:0] regs_irq_enable;
  wire [CNT_W-1:0] regs_cnt_hit;
  wire [CNT_W-1:0] regs_cnt_miss;
  wire [BSLC_OCC_TOTAL_W-1:0] regs_cnt_occ;

  // LOWEST RELOCATION POINTER
  // Registered, because the pointers come from the four slices.
  wire [PTR_W-1:0] regs_ptr0 = sl_reloc_ptr[0*PTR_W+:PTR_W];
  wire [PTR_W-1:0] regs_ptr1 = sl_reloc_ptr[1*PTR_W+:PTR_W];
  wire [PTR_W-1:0] regs_ptr2 = sl_reloc_ptr[2*PTR_W+:PTR_W];
  wire [PTR_W-1:0] regs_ptr3 = sl_reloc_ptr[3*PTR_W+:PTR_W];
  wire [PTR_W-1:0] regs_ptr01 = (regs_ptr1 < regs_ptr0) ? regs_ptr1 : regs_ptr0;
  wire [PTR_W-1:0] regs_ptr23 = (regs_ptr3 < regs_ptr2) ? regs_ptr3 : regs_ptr2;
  wire [PTR_W-1:0] regs_ptr_low = (regs_ptr23 < regs_ptr01) ? regs_ptr23 : regs_ptr01;

  // ADDRESS DECODE
  wire regs_aligned = (apb_paddr[1:0] == 2'b00);
  wire [BSLC_PART_W-1:0] regs_arr_part = apb_paddr[5:2];
  wire [BSLC_PART_W-1:0] regs_cnt_part = apb_paddr[7:4];
  wire [1:0] regs_cnt_sel = apb_paddr[3:2];
  wire regs_in_weight = regs_aligned && (apb_paddr[11:6] == WEIGHT_WINDOW);
  wire regs_in_cap = regs_aligned && (apb_paddr[11:6] == CAP_WINDOW);
  wire regs_in_cnt = regs_aligned && (apb_paddr[11:8] == CNT_WINDOW) &&
      (regs_cnt_sel == CNT_HIT_SEL || regs_cnt_sel == CNT_MISS_SEL || regs_cnt_sel == CNT_OCC_SEL);
  reg regs_mapped;
  reg regs_writable;
  reg [DATA_W-1:0] regs_rdata;

  always @(*) begin
    regs_mapped   = 1'b1;
    regs_writable = 1'b0;
    regs_rdata    = {DATA_W{1'b0}};
    if (regs_in_weight) begin
      regs_writable = 1'b1;
      regs_rdata[WEIGHT_W-1:0] = regs_weight_q[regs_arr_part];
    end else if (regs_in_cap) begin
      regs_writable = 1'b1;
      regs_rdata[CAP_W-1:0] = regs_cap_q[regs_arr_part];
    end else if (regs_in_cnt) begin
      if (regs_cnt_sel == CNT_HIT_SEL) begin
        regs_rdata = regs_cnt_hit;
      end else if (regs_cnt_sel == CNT_MISS_SEL) begin
        regs_rdata = regs_cnt_miss;
      end else begin
        regs_rdata[BSLC_OCC_TOTAL_W-1:0] = regs_cnt_occ;
      end
    end else begin
      case (apb_paddr)
        BSLC_REG_ID:          regs_rdata = BSLC_ID_RESET;
        BSLC_REG_BUILD:       regs_rdata = BUILD_VALUE;
        BSLC_REG_CTRL: begin
          regs_writable = 1'b1;
          regs_rdata[BSLC_CTRL_REKEY_EN_LSB] = regs_rekey_en_q;
        end
        BSLC_REG_STATUS: begin
          regs_rdata[BSLC_STATUS_INIT_DONE_LSB]  = blk_init_done;
          regs_rdata[BSLC_STATUS_EPOCH_LSB]      = kc_epoch;
          regs_rdata[BSLC_STATUS_TRANSITION_LSB] = st_transition;
          regs_rdata[BSLC_STATUS_MNT_BUSY_LSB]   = regs_mnt_busy_q;
          regs_rdata[BSLC_STATUS_KEY_READY_LSB]  = key_ready;
        end
        BSLC_REG_RELOC_PERIOD: begin
          regs_writable = 1'b1;
          regs_rdata[PERIOD_W-1:0] = regs_reloc_period_q;
        end
        BSLC_REG_RELOC_PTR: begin
          if (st_transition) begin
            regs_rdata[PTR_W-1:0] = regs_reloc_ptr_q;
          end
        end
        BSLC_REG_EPOCH_COUNT: regs_rdata = st_epoch_count;
        BSLC_REG_LOSS: begin
          regs_writable = 1'b1;
          regs_rdata[BSLC_LOSS_SLICE_LSB+:NS] = sl_loss;
        end
        BSLC_REG_IRQ_STATUS: begin
          regs_writable = 1'b1;
          regs_rdata[IRQ_W-1:0] = regs_irq_status;
        end
        BSLC_REG_IRQ_ENABLE: begin
          regs_writable = 1'b1;
          regs_rdata[IRQ_W-1:0] = regs_irq_enable;
        end
        BSLC_REG_MNT_CTRL: begin
          regs_writable = 1'b1;
          regs_rdata[BSLC_MNT_CTRL_OP_LSB+:OP_W] = regs_mnt_op_q;
          regs_rdata[BSLC_MNT_CTRL_SCOPE_LSB+:SCOPE_W] = regs_mnt_scope_q;
          regs_rdata[BSLC_MNT_CTRL_PART_LSB+:BSLC_PART_W] = regs_mnt_part_q;
        end
        BSLC_REG_MNT_STATUS: begin
          regs_rdata[BSLC_MNT_STATUS_BUSY_LSB] = regs_mnt_busy_q;
          regs_rdata[BSLC_MNT_STATUS_DONE_LSB] = regs_mnt_done_q;
          regs_rdata[BSLC_MNT_STATUS_REJECTED_LSB] = regs_mnt_rejected_q;
          regs_rdata[BSLC_MNT_STATUS_WB_ERROR_LSB] = regs_mnt_wb_error_q;
          regs_rdata[BSLC_MNT_STATUS_SLICE_DONE_LSB+:NS] = regs_mnt_slice_done_q;
        end
        BSLC_REG_MNT_LO_L: begin
          regs_writable = 1'b1;
          regs_rdata[ADDR_L_LSB+:ADDR_L_W] = regs_mnt_lo_l_q;
        end
        BSLC_REG_MNT_LO_H: begin
          regs_writable = 1'b1;
          regs_rdata[ADDR_H_W-1:0] = regs_mnt_lo_h_q;
        end
        BSLC_REG_MNT_HI_L: begin
          regs_writable = 1'b1;
          regs_rdata[ADDR_L_LSB+:ADDR_L_W] = regs_mnt_hi_l_q;
        end
        BSLC_REG_MNT_HI_H: begin
          regs_writable = 1'b1;
          regs_rdata[ADDR_H_W-1:0] = regs_mnt_hi_h_q;
        end
        BSLC_REG_ECC_CORR:    regs_rdata = regs_ecc_corr;
        BSLC_REG_ECC_UNCORR:  regs_rdata = regs_ecc_uncorr;
        BSLC_REG_ECC_INFO: begin
          regs_writable = 1'b1;
          regs_rdata[BSLC_ECC_INFO_W-1:0] = regs_ecc_info;
        end
        BSLC_REG_ECC_LOC:     regs_rdata[BSLC_ECC_LOC_W-1:0] = regs_ecc_loc;
        BSLC_REG_ECC_ADDR_L:  regs_rdata[ADDR_L_LSB+:ADDR_L_W] = regs_ecc_line[ADDR_L_W-1:0];
        BSLC_REG_ECC_ADDR_H:  regs_rdata[ADDR_H_W-1:0] = regs_ecc_line[BSLC_LA_W-1:ADDR_L_W];
        default:              regs_mapped = 1'b0;
      endcase
    end
  end

  // SETUP-PHASE WRITE DECODE
  wire regs_dec_ctrl = apb_pwrite && (apb_paddr == BSLC_REG_CTRL);
  wire regs_dec_period = apb_pwrite && (apb_paddr == BSLC_REG_RELOC_PERIOD);
  wire regs_dec_loss = apb_pwrite && (apb_paddr == BSLC_REG_LOSS);
  wire regs_dec_irq_status = apb_pwrite && (apb_paddr == BSLC_REG_IRQ_STATUS);
  wire regs_dec_irq_enable = apb_pwrite && (apb_paddr == BSLC_REG_IRQ_ENABLE);
  wire regs_dec_mnt_ctrl = apb_pwrite && (apb_paddr == BSLC_REG_MNT_CTRL);
  wire regs_dec_mnt_lo_l = apb_pwrite && (apb_paddr == BSLC_REG_MNT_LO_L);
  wire regs_dec_mnt_lo_h = apb_pwrite && (apb_paddr == BSLC_REG_MNT_LO_H);
  wire regs_dec_mnt_hi_l = apb_pwrite && (apb_paddr == BSLC_REG_MNT_HI_L);
  wire regs_dec_mnt_hi_h = apb_pwrite && (apb_paddr == BSLC_REG_MNT_HI_H);
  wire regs_dec_ecc_info = apb_pwrite && (apb_paddr == BSLC_REG_ECC_INFO);
  wire [SEL_W-1:0] regs_dec = {
    regs_dec_ecc_info,
    regs_dec_mnt_hi_h,
    regs_dec_mnt_hi_l,
    regs_dec_mnt_lo_h,
    regs_dec_mnt_lo_l,
    regs_dec_mnt_ctrl,
    regs_dec_irq_enable,
    regs_dec_irq_status,
    regs_dec_loss,
    regs_dec_period,
    regs_dec_ctrl
  };
  reg [NP-1:0] regs_dec_weight;
  reg [NP-1:0] regs_dec_cap;

  always @(*) begin : b_dec_part
    integer i;
    for (i = 0; i < NP; i = i + 1) begin
      regs_dec_weight[i] = apb_pwrite && regs_in_weight && (regs_arr_part == i[BSLC_PART_W-1:0]);
      regs_dec_cap[i] = apb_pwrite && regs_in_cap && (regs_arr_part == i[BSLC_PART_W-1:0]);
    end
  end

  // APB PHASES
  // The read data, the error, the write selects and the value under a write
  // are taken in the setup phase, so the access phase decodes no address.
  // PREADY is low only in reset. An access phase that waited through reset is
  // captured again in its first cycle out of reset and completes in the next.
  // A select is kept for the one cycle after its capture, which is always the
  // access phase, so the write needs no PREADY term.
  wire regs_setup = apb_psel && !apb_penable;
  wire regs_access = apb_psel && apb_penable;
  wire regs_capture = regs_setup || (regs_access && !regs_ready_q);
  wire regs_error = !regs_mapped || (apb_pwrite && !regs_writable);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_ready_q      <= 1'b0;
      regs_prdata_q     <= {DATA_W{1'b0}};
      regs_pslverr_q    <= 1'b0;
      regs_wbase_q      <= {DATA_W{1'b0}};
      regs_sel_q        <= {SEL_W{1'b0}};
      regs_sel_weight_q <= {NP{1'b0}};
      regs_sel_cap_q    <= {NP{1'b0}};
    end else begin
      regs_ready_q      <= 1'b1;
      regs_sel_q        <= regs_capture ? regs_dec : {SEL_W{1'b0}};
      regs_sel_weight_q <= regs_capture ? regs_dec_weight : {NP{1'b0}};
      regs_sel_cap_q    <= regs_capture ? regs_dec_cap : {NP{1'b0}};
      if (regs_capture) begin
        regs_prdata_q  <= apb_pwrite ? {DATA_W{1'b0}} : regs_rdata;
        regs_pslverr_q <= regs_error;
        regs_wbase_q   <= regs_rdata;
      end
    end
  end

  // WRITE DATA UNDER STROBES
  wire [DATA_W-1:0] regs_bytes = {
    {8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}
  };
  wire [DATA_W-1:0] regs_set_bits = apb_pwdata & regs_bytes;

  // ACCESS-PHASE WRITES
  wire regs_wr_ctrl = regs_access && regs_sel_q[SEL_CTRL];
  wire regs_wr_period = regs_access && regs_sel_q[SEL_PERIOD];
  wire regs_wr_loss = regs_access && regs_sel_q[SEL_LOSS];
  wire regs_wr_irq_status = regs_access && regs_sel_q[SEL_IRQ_STATUS];
  wire regs_wr_irq_enable = regs_access && regs_sel_q[SEL_IRQ_ENABLE];
  wire regs_wr_mnt_ctrl = regs_access && regs_sel_q[SEL_MNT_CTRL];
  wire regs_wr_mnt_lo_l = regs_access && regs_sel_q[SEL_MNT_LO_L];
  wire regs_wr_mnt_lo_h = regs_access && regs_sel_q[SEL_MNT_LO_H];
  wire regs_wr_mnt_hi_l = regs_access && regs_sel_q[SEL_MNT_HI_L];
  wire regs_wr_mnt_hi_h = regs_access && regs_sel_q[SEL_MNT_HI_H];
  wire regs_wr_ecc_info = regs_access && regs_sel_q[SEL_ECC_INFO];
  wire [NP-1:0] regs_wr_weight = {NP{regs_access}} & regs_sel_weight_q;
  wire [NP-1:0] regs_wr_cap = {NP{regs_access}} & regs_sel_cap_q;

  // A write merges into the value the addressed register had in the setup
  // phase. Only APB writes change the writable fields, so that value still
  // holds in the access phase.
  wire [DATA_W-1:0] regs_wvalue = (regs_wbase_q & ~regs_bytes) | regs_set_bits;

  // MAINTENANCE SEQUENCER
  // A refused start leaves MNT_CTRL as it was and only sets REJECTED.
  wire [OP_W-1:0] regs_start_op = regs_wvalue[BSLC_MNT_CTRL_OP_LSB+:OP_W];
  wire [SCOPE_W-1:0] regs_start_scope = regs_wvalue[BSLC_MNT_CTRL_SCOPE_LSB+:SCOPE_W];
  wire regs_start_req = regs_wr_mnt_ctrl && regs_set_bits[BSLC_MNT_CTRL_START_LSB];
  // Only an accepted start is acted on.
  /* verilator lint_off UNUSEDSIGNAL */
  wire regs_mnt_start;
  /* verilator lint_on UNUSEDSIGNAL */
  wire regs_mnt_refuse;
  wire regs_mnt_valid;
  wire regs_mnt_finish;

  bslc_regs_mnt u_mnt (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_req     (regs_start_req),
      .start_op      (regs_start_op),
      .start_scope   (regs_start_scope),
      .sl_mnt_done   (sl_mnt_done),
      .sl_mnt_wb_err (sl_mnt_wb_err),
      .mnt_start     (regs_mnt_start),
      .mnt_refuse    (regs_mnt_refuse),
      .mnt_valid     (regs_mnt_valid),
      .mnt_busy      (regs_mnt_busy_q),
      .mnt_done      (regs_mnt_done_q),
      .mnt_rejected  (regs_mnt_rejected_q),
      .mnt_wb_error  (regs_mnt_wb_error_q),
      .mnt_slice_done(regs_mnt_slice_done_q),
      .mnt_finish    (regs_mnt_finish)
  );

  // CONTROL AND CONFIGURATION
  always @(posedge clk or negedge rst_n) begin : b_config
    integer i;
    if (!rst_n) begin
      regs_rekey_en_q     <= BSLC_CTRL_RESET[BSLC_CTRL_REKEY_EN_LSB];
      regs_reloc_period_q <= BSLC_RELOC_PERIOD_RESET[PERIOD_W-1:0];
      regs_reloc_ptr_q    <= {PTR_W{1'b0}};
      regs_loss_clear_q   <= {NS{1'b0}};
      regs_mnt_op_q       <= {OP_W{1'b0}};
      regs_mnt_scope_q    <= {SCOPE_W{1'b0}};
      regs_mnt_part_q     <= {BSLC_PART_W{1'b0}};
      regs_mnt_lo_l_q     <= {ADDR_L_W{1'b0}};
      regs_mnt_lo_h_q     <= {ADDR_H_W{1'b0}};
      regs_mnt_hi_l_q     <= {ADDR_L_W{1'b0}};
      regs_mnt_hi_h_q     <= {ADDR_H_W{1'b0}};
      for (i = 0; i < NP; i = i + 1) begin
        regs_weight_q[i] <= BSLC_PART_WEIGHT_RESET[WEIGHT_W-1:0];
        regs_cap_q[i]    <= BSLC_PART_CAP_RESET[CAP_W-1:0];
      end
    end else begin
      regs_reloc_ptr_q  <= regs_ptr_low;
      regs_loss_clear_q <= regs_wr_loss ? regs_set_bits[BSLC_LOSS_SLICE_LSB+:NS] : {NS{1'b0}};
      if (regs_wr_ctrl) begin
        regs_rekey_en_q <= regs_wvalue[BSLC_CTRL_REKEY_EN_LSB];
      end
      if (regs_wr_period) begin
        regs_reloc_period_q <= regs_wvalue[PERIOD_W-1:0];
      end
      if (regs_wr_mnt_ctrl && !regs_mnt_refuse) begin
        regs_mnt_op_q    <= regs_start_op;
        regs_mnt_scope_q <= regs_start_scope;
        regs_mnt_part_q  <= regs_wvalue[BSLC_MNT_CTRL_PART_LSB+:BSLC_PART_W];
      end
      if (regs_wr_mnt_lo_l) begin
        regs_mnt_lo_l_q <= regs_wvalue[ADDR_L_LSB+:ADDR_L_W];
      end
      if (regs_wr_mnt_lo_h) begin
        regs_mnt_lo_h_q <= regs_wvalue[ADDR_H_W-1:0];
      end
      if (regs_wr_mnt_hi_l) begin
        regs_mnt_hi_l_q <= regs_wvalue[ADDR_L_LSB+:ADDR_L_W];
      end
      if (regs_wr_mnt_hi_h) begin
        regs_mnt_hi_h_q <= regs_wvalue[ADDR_H_W-1:0];
      end
      for (i = 0; i < NP; i = i + 1) begin
        if (regs_wr_weight[i]) begin
          regs_weight_q[i] <= regs_wvalue[WEIGHT_W-1:0];
        end
        if (regs_wr_cap[i]) begin
          regs_cap_q[i] <= regs_wvalue[CAP_W-1:0];
        end
      end
    end
  end

  // ECC LOG
  wire regs_ecc_lost;
  wire regs_ecc_fixed;

  bslc_regs_ecc #(
      .ROWS(ROWS)
  ) u_ecc (
      .clk               (clk),
      .rst_n             (rst_n),
      .ev_tecc_valid     (ev_tecc_valid),
      .ev_tecc_uncorr    (ev_tecc_uncorr),
      .ev_tecc_array     (ev_tecc_array),
      .ev_tecc_loc       (ev_tecc_loc),
      .ev_tecc_line_valid(ev_tecc_line_valid),
      .ev_tecc_line      (ev_tecc_line),
      .ev_tecc_syndrome  (ev_tecc_syndrome),
      .ev_decc_valid     (ev_decc_valid),
      .ev_decc_uncorr    (ev_decc_uncorr),
      .ev_decc_array     (ev_decc_array),
      .ev_decc_loc       (ev_decc_loc),
      .ev_decc_line_valid(ev_decc_line_valid),
      .ev_decc_line      (ev_decc_line),
      .ev_decc_syndrome  (ev_decc_syndrome),
      .ev_decc_refetch   (ev_decc_refetch),
      .ecc_clear         (regs_wr_ecc_info),
      .ecc_corr_count    (regs_ecc_corr),
      .ecc_uncorr_count  (regs_ecc_uncorr),
      .ecc_info          (regs_ecc_info),
      .ecc_loc           (regs_ecc_loc),
      .ecc_line          (regs_ecc_line),
      .ecc_lost          (regs_ecc_lost),
      .ecc_fixed         (regs_ecc_fixed)
  );

  // INTERRUPT
  bslc_regs_irq u_irq (
      .clk             (clk),
      .rst_n           (rst_n),
      .ecc_lost        (regs_ecc_lost),
      .ecc_fixed       (regs_ecc_fixed),
      .ev_refetch_err  (ev_refetch_err),
      .ev_wb_err       (ev_wb_err),
      .ev_poison_ovf   (ev_poison_ovf),
      .ev_fill_loss    (ev_fill_loss),
      .sl_loss         (sl_loss),
      .mnt_finish      (regs_mnt_finish),
      .st_epoch_done   (st_epoch_done),
      .irq_clear       (regs_wr_irq_status),
      .irq_clear_bits  (regs_set_bits[IRQ_W-1:0]),
      .irq_enable_write(regs_wr_irq_enable),
      .irq_enable_value(regs_wvalue[IRQ_W-1:0]),
      .irq_status      (regs_irq_status),
      .irq_enable      (regs_irq_enable),
      .irq             (irq)
  );

  // PARTITION COUNTERS
  bslc_regs_cnt u_cnt (
      .clk          (clk),
      .rst_n        (rst_n),
      .ev_hit_valid (ev_hit_valid),
      .ev_hit_part  (ev_hit_part),
      .ev_miss_valid(ev_miss_valid),
      .ev_miss_part (ev_miss_part),
      .occ          (occ),
      .cnt_rd_part  (regs_cnt_part),
      .cnt_rd_hit   (regs_cnt_hit),
      .cnt_rd_miss  (regs_cnt_miss),
      .cnt_rd_occ   (regs_cnt_occ)
  );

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
  assign cfg_loss_clear   = regs_loss_clear_q;
  assign mnt_valid        = regs_mnt_valid;
  assign mnt_op           = regs_mnt_op_q;
  assign mnt_scope        = regs_mnt_scope_q;
  assign mnt_part         = regs_mnt_part_q;
  assign mnt_lo           = {regs_mnt_lo_h_q, regs_mnt_lo_l_q};
  assign mnt_hi           = {regs_mnt_hi_h_q, regs_mnt_hi_l_q};

endmodule
