// Tag-pipeline issue: input FIFO, S0 arbitration and the credit counters behind it.
module bslc_sctl_issue #(
    parameter BUILD       = 0,
    parameter MSHRS       = 64,
    parameter WBTS        = 64,
    parameter RETRY_DEPTH = 32,
    parameter ROW_W       = 10,
    parameter DENT_W      = 14,
    parameter TRK_W       = (BUILD == 1) ? 5 : 4,
    parameter MNT_BANK_W  = (BUILD == 1) ? 5 : 4
) (
    input clk,
    input rst_n,

    // requests from the crossbar
    input         xsl_req_valid,
    input  [47:0] xsl_req,
    input         xsl_wfull,
    input  [ 4:0] sdat_in_wslot,
    output        sl_req_credit,

    // pipeline occupancy, all registered
    input       run_enable,
    input       v_i1,
    input       v_i2,
    input       v_i3,
    input [2:0] s4_count,
    input       v_s5,
    input       v_s6,
    input       v_s7,
    input       v_s8,
    input [4:0] dopq_count,

    // op sources
    input             mshr_pass_req,
    input [      5:0] mshr_pass_idx,
    input [     31:0] mshr_pass_line,
    input             retry_sel_valid,
    input [      4:0] retry_sel_slot,
    input [     47:0] retry_sel_req,
    input [      4:0] retry_sel_wslot,
    input             retry_sel_wfull,
    input             reloc_req,
    input             reloc_overdue,
    input             reloc_capture,
    input [TRK_W-1:0] reloc_trk,
    input [     31:0] reloc_tag,
    input [      3:0] reloc_part,
    input [ROW_W-1:0] reloc_row,

    // redirty passes and maintenance
    input             wbt_pass_req,
    input [      5:0] wbt_pass_idx,
    input [     31:0] wbt_pass_line,
    input             mnt_req,
    input [      2:0] mnt_kind,
    input [     31:0] mnt_tag,
    input [ROW_W-1:0] mnt_row,
    input [MNT_BANK_W-1:0] mnt_bank,
    input             mnt_data,
    // pass and move fields of the decoupled build
    input [       2:0] mshr_pass_sub,
    input [DENT_W-1:0] mshr_pass_dent,
    input [      14:0] mshr_pass_aux,
    input [      47:0] mshr_pass_reqw,
    input [       4:0] mshr_pass_wslot,
    input              mshr_pass_wfull,
    input [DENT_W-1:0] reloc_dent,
    input [      14:0] reloc_aux,

    // credit returns
    input       mshr_ret_s8,
    input       wbt_ret_s8,
    input [1:0] dop_ret_s8,
    input       retry_ret_s8,
    input [1:0] mshr_release_count,
    input       sdat_wbt_credit,
    input       sdat_dop_credit,

    // S0 outputs
    output        take_pass,       // any pass
    output        take_mshr_pass,
    output        take_wbt_pass,
    output        take_mnt,
    output        take_replay,
    output        take_demand,
    output        take_reloc,
    output        take_any,
    output [103:0] op_s0,
    output [31:0] tag_s0
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_req.vh"
  `include "bslc_sctl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [6:0] MSHR_CREDITS = MSHRS;
  localparam [6:0] WBT_CREDITS = WBTS - 1;  // one kept for the failed-fill write-out
  localparam [6:0] DOP_CREDITS = BSLC_DOP_DEPTH;
  localparam [5:0] RETRY_CREDITS = RETRY_DEPTH;

  // INPUT FIFO
  wire                 issue_in_empty;
  wire [SCTL_IN_W-1:0] issue_in_head;
  // Status outputs kept for the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 issue_in_full;
  wire [          4:0] issue_in_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bslc_fifo #(
      .WIDTH(SCTL_IN_W),
      .DEPTH(BSLC_SLICE_REQ_DEPTH)
  ) u_in_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (xsl_req_valid),
      .push_data({xsl_wfull, sdat_in_wslot, xsl_req}),
      .pop      (take_demand),
      .pop_data (issue_in_head),
      .empty    (issue_in_empty),
      .full     (issue_in_full),
      .count    (issue_in_count)
  );

  // The credit leaves one cycle after the pop, from a flop, so that no path
  // runs from S0 to the crossbar.
  reg issue_req_credit_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_req_credit_q <= 1'b0;
    end else begin
      issue_req_credit_q <= take_demand;
    end
  end

  assign sl_req_credit = issue_req_credit_q;

  // CREDITS
  reg [6:0] issue_mshr_avail_q;
  reg [6:0] issue_wbt_avail_q;
  reg [6:0] issue_dop_avail_q;
  reg [5:0] issue_retry_avail_q;

  // ROOM
  // Only registered state decides admission. The S4 buffer has room for
  // every op between S0 and S4 without counting this cycle's S4 pop, and the
  // commit-order queue for two entries of every op in flight.
  wire [3:0] issue_front_ops = {3'd0, v_i1} + {3'd0, v_i2} + {3'd0, v_i3} + {1'b0, s4_count};
  wire [4:0] issue_inflight = {1'b0, issue_front_ops} + {4'd0, v_s5} + {4'd0, v_s6} +
      {4'd0, v_s7} + {4'd0, v_s8};
  wire issue_space = (issue_front_ops < SCTL_S4_DEPTH) &&
      (({1'b0, dopq_count} + {1'b0, issue_inflight} + 6'd2) <= SCTL_Q_DEPTH);
  wire issue_run = run_enable && issue_space;

  // A demand or a replay may need an MSHR, a writeback tracker and two queue
  // entries. A destination pass needs the last two, a row capture none.
  wire issue_data_credits = (issue_wbt_avail_q != 7'd0) && (issue_dop_avail_q >= 7'd2);
  wire issue_credits = (issue_mshr_avail_q != 7'd0) && issue_data_credits;
  wire issue_reloc_credits = reloc_capture || issue_data_credits;

  // S0 ARBITRATION
  // The order is MSHR passes, ready retries, overdue relocation, demand and
  // relocation. A candidate that lacks credits blocks the ones below it, so
  // an MSHR freed while the oldest ready retry entry waits is kept for it.
  wire issue_reloc_first = reloc_req && reloc_overdue;

  // An evict pass may hand its owner to a writeback tracker and queue the
  // victim read and the fill or write, so it reserves like a demand op.
  wire issue_pass_evict = (BUILD == BSLC_BUILD_DECOUPLED) && (mshr_pass_sub == SCTL_PASS_EVICT);
  wire [4:0] issue_reloc_trk;  // tracker of a relocation op, five bits in both builds

  // MAINTENANCE SHARE
  // Maintenance that has waited SCTL_MNT_URGENT cycles goes ahead of replays,
  // relocation and demand, and holds them back until its credits are there.
  // Otherwise it takes only a slot that nothing else wants.
  reg  [3:0] issue_mnt_wait_q;
  wire issue_mnt_credits = !mnt_data || issue_data_credits;
  wire issue_pass_any = mshr_pass_req || wbt_pass_req;
  wire issue_mnt_urgent = mnt_req && (issue_mnt_wait_q == SCTL_MNT_URGENT[3:0]);
  wire issue_open = issue_run && !issue_pass_any && !issue_mnt_urgent;

  // The op is chosen without the room check and the credits, so the
  // in-flight count only reaches the grant and never the tag that enters the
  // IDF. Whenever a choice is not taken for lack of room or credits, nothing
  // below it in the order is taken either.
  wire issue_demand_ready = !issue_in_empty && issue_credits && (issue_retry_avail_q != 6'd0);
  wire issue_sel_mnt = mnt_req &&
      (issue_mnt_urgent || (!retry_sel_valid && !reloc_req && issue_in_empty));
  wire issue_sel_reloc = reloc_req && (issue_reloc_first || !issue_demand_ready);

  assign take_mshr_pass = issue_run && mshr_pass_req && (!issue_pass_evict || issue_data_credits);
  assign take_wbt_pass = issue_run && !mshr_pass_req && wbt_pass_req;
  assign take_replay = issue_open && retry_sel_valid && issue_credits;
  assign take_demand = issue_open && !retry_sel_valid && !issue_reloc_first && issue_demand_ready;
  assign take_reloc = issue_open && !retry_sel_valid && issue_sel_reloc && issue_reloc_credits;
  assign take_mnt = issue_run && !issue_pass_any && issue_sel_mnt && issue_mnt_credits;
  assign take_pass = take_mshr_pass || take_wbt_pass || take_mnt;
  assign take_any = take_pass || take_replay || take_demand || take_reloc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_mnt_wait_q <= 4'd0;
    end else if (!mnt_req || take_mnt) begin
      issue_mnt_wait_q <= 4'd0;
    end else if (!issue_mnt_urgent) begin
      issue_mnt_wait_q <= issue_mnt_wait_q + 4'd1;
    end
  end

  wire issue_take_mshr = take_replay || take_demand;
  wire issue_take_data = take_replay || take_demand || (take_reloc && !reloc_capture) ||
      (take_mnt && mnt_data) || (take_mshr_pass && issue_pass_evict);

  // S0 OP
  // The replay head's valid is known late, because an older entry of its
  // line can block it at the offer. The ops above and below it in the order
  // are therefore built without it, and it only makes the final select.
  wire issue_sel_high = mshr_pass_req || wbt_pass_req || issue_mnt_urgent;
  wire issue_low_mnt = mnt_req && !reloc_req && issue_in_empty;
  reg [SCTL_OP_W-1:0] issue_op_high;
  reg [SCTL_OP_W-1:0] issue_op_replay;
  reg [SCTL_OP_W-1:0] issue_op_low;
  reg [SCTL_OP_W-1:0] issue_op_mnt;
  always @* begin
    // The reference bit tells S8 whether the op holds data credits.
    issue_op_mnt = {SCTL_OP_W{1'b0}};
    issue_op_mnt[SCTL_OP_SRC_LSB+:2]                           = SCTL_SRC_PASS;
    issue_op_mnt[SCTL_OP_SUB_LSB+:SCTL_OP_SUB_W]               = mnt_kind;
    issue_op_mnt[SCTL_OP_REF_LSB+:SCTL_OP_REF_W]               = {5'd0, mnt_data};
    issue_op_mnt[SCTL_OP_REQ_LSB+BSLC_REQ_TAG_LSB+:BSLC_TAG_W] = mnt_tag;
    issue_op_mnt[SCTL_OP_ROW_LSB+:ROW_W]                       = mnt_row;
    issue_op_mnt[SCTL_OP_AUX_LSB+:MNT_BANK_W]                  = mnt_bank;

    // PASSES AND URGENT MAINTENANCE
    issue_op_high = issue_op_mnt;
    if (mshr_pass_req) begin
      issue_op_high = {SCTL_OP_W{1'b0}};
      issue_op_high[SCTL_OP_SRC_LSB+:2]                           = SCTL_SRC_PASS;
      issue_op_high[SCTL_OP_SUB_LSB+:SCTL_OP_SUB_W]               = SCTL_PASS_INVAL;
      issue_op_high[SCTL_OP_REF_LSB+:SCTL_OP_REF_W]               = mshr_pass_idx;
      issue_op_high[SCTL_OP_REQ_LSB+BSLC_REQ_TAG_LSB+:BSLC_TAG_W] = mshr_pass_line;
    end else if (wbt_pass_req) begin
      issue_op_high = {SCTL_OP_W{1'b0}};
      issue_op_high[SCTL_OP_SRC_LSB+:2]                           = SCTL_SRC_PASS;
      issue_op_high[SCTL_OP_SUB_LSB+:SCTL_OP_SUB_W]               = SCTL_PASS_REDIRTY;
      issue_op_high[SCTL_OP_REF_LSB+:SCTL_OP_REF_W]               = wbt_pass_idx;
      issue_op_high[SCTL_OP_REQ_LSB+BSLC_REQ_TAG_LSB+:BSLC_TAG_W] = wbt_pass_line;
    end

    // REPLAY
    issue_op_replay = {SCTL_OP_W{1'b0}};
    issue_op_replay[SCTL_OP_SRC_LSB+:2]             = SCTL_SRC_REPLAY;
    issue_op_replay[SCTL_OP_REF_LSB+:SCTL_OP_REF_W] = {1'b0, retry_sel_slot};
    issue_op_replay[SCTL_OP_REQ_LSB+:BSLC_REQ_W]    = retry_sel_req;
    issue_op_replay[SCTL_OP_WSLOT_LSB+:5]           = retry_sel_wslot;
    issue_op_replay[SCTL_OP_WFULL_BIT]              = retry_sel_wfull;

    // IDLE MAINTENANCE, RELOCATION AND DEMAND
    issue_op_low = {SCTL_OP_W{1'b0}};
    if (issue_low_mnt) begin
      issue_op_low = issue_op_mnt;
    end else if (issue_sel_reloc) begin
      issue_op_low[SCTL_OP_SRC_LSB+:2]                             = SCTL_SRC_RELOC;
      issue_op_low[SCTL_OP_REF_LSB+:SCTL_OP_REF_W]                 = {reloc_capture, issue_reloc_trk};
      issue_op_low[SCTL_OP_REQ_LSB+BSLC_REQ_TAG_LSB+:BSLC_TAG_W]   = reloc_tag;
      issue_op_low[SCTL_OP_REQ_LSB+BSLC_REQ_PART_LSB+:BSLC_PART_W] = reloc_part;
      issue_op_low[SCTL_OP_ROW_LSB+:ROW_W]                         = reloc_row;
    end else begin
      issue_op_low[SCTL_OP_SRC_LSB+:2]  = SCTL_SRC_DEMAND;
      issue_op_low[SCTL_OP_WFULL_BIT:0] = issue_in_head;
    end
  end

  wire [SCTL_OP_W-1:0] issue_op = issue_sel_high ? issue_op_high :
      retry_sel_valid ? issue_op_replay : issue_op_low;

  // DECOUPLED FIELDS
  // An evict pass carries the whole request of its MSHR, so that its commit
  // can release the fetch or the full-line write. A move carries the data
  // entry and the source location of its line.
  reg [SCTL_OP_W-1:0] issue_op_dec;

  generate
    if (BUILD == BSLC_BUILD_DECOUPLED) begin : g_dec_op
      assign issue_reloc_trk = reloc_trk;
      always @* begin
        issue_op_dec = issue_op;
        if (mshr_pass_req) begin
          issue_op_dec[SCTL_OP_SUB_LSB+:SCTL_OP_SUB_W] = mshr_pass_sub;
          issue_op_dec[SCTL_OP_DENT_LSB+:DENT_W] = mshr_pass_dent;
          issue_op_dec[SCTL_OP_AUX_LSB+:SCTL_OP_AUX_W] = mshr_pass_aux;
          if (issue_pass_evict) begin
            issue_op_dec[SCTL_OP_REQ_LSB+:BSLC_REQ_W] = mshr_pass_reqw;
            issue_op_dec[SCTL_OP_WSLOT_LSB+:5]        = mshr_pass_wslot;
            issue_op_dec[SCTL_OP_WFULL_BIT]           = mshr_pass_wfull;
          end
        end else if (!retry_sel_valid && take_reloc) begin
          issue_op_dec[SCTL_OP_DENT_LSB+:DENT_W] = reloc_dent;
          issue_op_dec[SCTL_OP_AUX_LSB+:SCTL_OP_AUX_W] = reloc_aux;
        end
      end
    end else begin : g_skew_op
      assign issue_reloc_trk = {1'b0, reloc_trk};
      always @* begin
        issue_op_dec = issue_op;
      end
      /* verilator lint_off UNUSEDSIGNAL */
      wire issue_unused = ^{mshr_pass_sub, mshr_pass_dent, mshr_pass_aux, mshr_pass_reqw,
                            mshr_pass_wslot, mshr_pass_wfull, reloc_dent, reloc_aux};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  assign op_s0  = issue_op_dec;
  assign tag_s0 = issue_op_dec[SCTL_OP_REQ_LSB+BSLC_REQ_TAG_LSB+:BSLC_TAG_W];

  // CREDIT COUNTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_mshr_avail_q  <= MSHR_CREDITS;
      issue_wbt_avail_q   <= WBT_CREDITS;
      issue_dop_avail_q   <= DOP_CREDITS;
      issue_retry_avail_q <= RETRY_CREDITS;
    end else begin
      issue_mshr_avail_q <= issue_mshr_avail_q - {6'd0, issue_take_mshr} + {6'd0, mshr_ret_s8} +
          {5'd0, mshr_release_count};
      issue_wbt_avail_q <= issue_wbt_avail_q - {6'd0, issue_take_data} + {6'd0, wbt_ret_s8} +
          {6'd0, sdat_wbt_credit};
      issue_dop_avail_q <= issue_dop_avail_q - {5'd0, issue_take_data, 1'b0} +
          {5'd0, dop_ret_s8} + {6'd0, sdat_dop_credit};
      issue_retry_avail_q <= issue_retry_avail_q - {5'd0, take_demand} + {5'd0, retry_ret_s8};
    end
  end

endmodule
