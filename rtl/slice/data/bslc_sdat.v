// Data side of one slice, from the write-data buffer to the downstream master.
module bslc_sdat #(
    parameter BUILD = 0,
    parameter SLICE = 0,
    parameter ROWS  = 1024,
    parameter MSHRS = 64,
    parameter WBTS  = 64
) (
    input clk,
    input rst_n,

    // WRITE DATA FROM THE CROSSBAR
    input          xsl_req_valid,
    input  [ 47:0] xsl_req,
    input  [511:0] xsl_wdata,
    input  [ 63:0] xsl_wmask,
    output [  4:0] sdat_in_wslot,
    output         sl_wd_credit,

    // COMMIT CHANNEL
    input         sctl_dop_valid,
    input  [ 3:0] sctl_dop_kind,
    input  [13:0] sctl_dop_loc,
    input  [13:0] sctl_dop_loc2,
    input  [ 3:0] sctl_dop_trk,
    input  [ 4:0] sctl_dop_wslot,
    input  [ 1:0] sctl_dop_port,
    input  [ 6:0] sctl_dop_token,
    input  [ 5:0] sctl_dop_mshr,
    input  [31:0] sctl_dop_tag,
    input         sctl_dop_dirty,
    input  [ 3:0] sctl_dop_part,
    input  [ 1:0] sctl_dop_resp,
    input         sctl_dop_write,
    output        sdat_dop_credit,

    // RELOCATION RELEASE
    output       sdat_reloc_done,
    output [3:0] sdat_reloc_done_idx,

    // FETCH CHANNEL
    input         sctl_fetch_valid,
    input  [ 5:0] sctl_fetch_mshr,
    input  [31:0] sctl_fetch_tag,
    input  [13:0] sctl_fetch_loc,
    input         sctl_fetch_install,
    input         sctl_fetch_fwd,
    input  [ 1:0] sctl_fetch_port,
    input  [ 6:0] sctl_fetch_token,
    input         sctl_fetch_merge,
    input  [ 3:0] sctl_fetch_part,
    output        sdat_mshr_done,
    output [ 5:0] sdat_mshr_done_idx,
    output [ 1:0] sdat_mshr_done_resp,

    // WRITEBACK TRACKERS AND POISON
    output                 sdat_wbt_credit,
    output [     WBTS-1:0] sdat_wbt_valid,
    output [WBTS*32-1 : 0] sdat_wbt_tag,
    output                 sdat_poison_add,
    output [         31:0] sdat_poison_tag,
    output                 sdat_victim_retire,

    // FAILED CLEANS AND MAINTENANCE WRITEBACKS
    output [WBTS-1:0] sdat_wbt_redirty,
    input             sctl_wbt_release,
    input  [     5:0] sctl_wbt_release_idx,
    output            sdat_mnt_wb_done,
    output            sdat_mnt_wb_keep,
    output [    31:0] sdat_mnt_wb_tag,
    output            sdat_mnt_wb_drop,
    output            sdat_mnt_wb_err,

    // RESPONSES
    output         sl_rsp_valid,
    output [ 10:0] sl_rsp_meta,
    output [511:0] sl_rsp_data,
    input          sl_rsp_ready,
    output         sl_ack_valid,
    output [ 10:0] sl_ack_meta,

    // DATA-ARRAY EVENTS
    output        sdat_ev_ecc_valid,
    output        sdat_ev_ecc_uncorr,
    output [ 1:0] sdat_ev_ecc_array,
    output [15:0] sdat_ev_ecc_loc,
    output        sdat_ev_ecc_line_valid,
    output [33:0] sdat_ev_ecc_line,
    output [ 7:0] sdat_ev_ecc_syndrome,
    output        sdat_ev_ecc_refetch,
    output        sdat_ev_refetch_err,
    output        sdat_ev_wb_err,
    output        sdat_ev_fill_loss,

    // DOWNSTREAM MASTER
    output         sl_m_awvalid,
    input          sl_m_awready,
    output [  7:0] sl_m_awid,
    output [ 39:0] sl_m_awaddr,
    output [  7:0] sl_m_awlen,
    output [  2:0] sl_m_awsize,
    output [  1:0] sl_m_awburst,
    output         sl_m_awlock,
    output [  3:0] sl_m_awcache,
    output [  2:0] sl_m_awprot,
    output [  3:0] sl_m_awqos,
    output         sl_m_wvalid,
    input          sl_m_wready,
    output [255:0] sl_m_wdata,
    output [ 31:0] sl_m_wstrb,
    output         sl_m_wlast,
    input          sl_m_bvalid,
    output         sl_m_bready,
    input  [  7:0] sl_m_bid,
    input  [  1:0] sl_m_bresp,
    output         sl_m_arvalid,
    input          sl_m_arready,
    output [  7:0] sl_m_arid,
    output [ 39:0] sl_m_araddr,
    output [  7:0] sl_m_arlen,
    output [  2:0] sl_m_arsize,
    output [  1:0] sl_m_arburst,
    output         sl_m_arlock,
    output [  3:0] sl_m_arcache,
    output [  2:0] sl_m_arprot,
    output [  3:0] sl_m_arqos,
    input          sl_m_rvalid,
    output         sl_m_rready,
    input  [  7:0] sl_m_rid,
    input  [255:0] sl_m_rdata,
    input  [  1:0] sl_m_rresp,
    input          sl_m_rlast
);

  // verilator lint_off UNUSEDPARAM
  `include "bslc_cfg.vh"
  `include "bslc_axi.vh"
  `include "bslc_req.vh"
  `include "bslc_sdat_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam DEPTH = 16 * ROWS;
  localparam LOC_W = $clog2(DEPTH);
  localparam SWAPS = BSLC_SDAT_SWAPS;
  localparam SWAP_W = BSLC_SDAT_SWAP_W;

  // READY REGISTER
  reg ready_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  assign sl_m_rready = ready_q;
  assign sl_m_bready = ready_q;

  // WRITE-DATA BUFFER
  wire wdb_rd_en;
  wire [4:0] wdb_rd_slot;
  wire [575:0] wdb_rd_line;
  wire wdb_free;
  wire [4:0] wdb_free_slot;
  wire xsl_write = xsl_req_valid && xsl_req[BSLC_REQ_OP_LSB+:BSLC_REQ_OP_W] == BSLC_OP_WRITE;

  bslc_sdat_wdb #(
      .LINES(BSLC_SLICE_WD_LINES),
      .IDX_W(BSLC_SLICE_WD_IDX_W)
  ) u_wdb (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (xsl_write),
      .in_data   (xsl_wdata),
      .in_mask   (xsl_wmask),
      .in_slot   (sdat_in_wslot),
      .rd_en     (wdb_rd_en),
      .rd_slot   (wdb_rd_slot),
      .rd_line   (wdb_rd_line),
      .free_valid(wdb_free),
      .free_slot (wdb_free_slot),
      .credit    (sl_wd_credit)
  );

  // WRITEBACK BUFFER
  wire         trk_alloc = sctl_dop_valid &&
                           (sctl_dop_kind == BSLC_DOP_VICTIM_RD ||
                            sctl_dop_kind == BSLC_DOP_WR_AROUND);
  wire [5:0] trk_alloc_idx;
  wire [4:0] ent_free_count;
  wire ent_valid;
  wire ent_errout;
  wire [5:0] ent_trk;
  wire [31:0] ent_tag;
  wire [511:0] ent_data;
  wire [63:0] ent_mask;
  wire eo_busy;
  wire drop_valid;
  wire [5:0] drop_trk;
  wire ack3;
  wire wb_ack_valid;
  wire [1:0] wb_ack_port;
  wire [6:0] wb_ack_token;
  wire [1:0] wb_ack_resp;
  wire b_wait;

  bslc_sdat_wbuf #(
      .SLICE  (SLICE),
      .WBTS   (WBTS),
      .ENTRIES(BSLC_WB_DATA_LINES)
  ) u_wbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_valid   (trk_alloc),
      .alloc_tag     (sctl_dop_tag),
      .alloc_around  (sctl_dop_kind == BSLC_DOP_WR_AROUND),
      .alloc_port    (sctl_dop_port),
      .alloc_token   (sctl_dop_token),
      // A victim read of maintenance flags itself in the tracker field.
      .alloc_mnt     (sctl_dop_trk[0]),
      .alloc_keep    (sctl_dop_trk[1]),
      .alloc_trk     (trk_alloc_idx),
      .wbt_valid     (sdat_wbt_valid),
      .wbt_tag       (sdat_wbt_tag),
      .credit        (sdat_wbt_credit),
      .wbt_redirty   (sdat_wbt_redirty),
      .release_valid (sctl_wbt_release),
      .release_trk   (sctl_wbt_release_idx),
      .mnt_done      (sdat_mnt_wb_done),
      .mnt_keep      (sdat_mnt_wb_keep),
      .mnt_tag       (sdat_mnt_wb_tag),
      .mnt_drop      (sdat_mnt_wb_drop),
      .mnt_err       (sdat_mnt_wb_err),
      .ent_free_count(ent_free_count),
      .ent_valid     (ent_valid),
      .ent_errout    (ent_errout),
      .ent_trk       (ent_trk),
      .ent_tag       (ent_tag),
      .ent_data      (ent_data),
      .ent_mask      (ent_mask),
      .eo_busy       (eo_busy),
      .drop_valid    (drop_valid),
      .drop_trk      (drop_trk),
      .ack_busy      (ack3),
      .ack_valid     (wb_ack_valid),
      .ack_port      (wb_ack_port),
      .ack_token     (wb_ack_token),
      .ack_resp      (wb_ack_resp),
      .b_wait        (b_wait),
      .poison_valid  (sdat_poison_add),
      .poison_tag    (sdat_poison_tag),
      .ev_wb_err     (sdat_ev_wb_err),
      .ev_fill_loss  (sdat_ev_fill_loss),
      .m_awvalid     (sl_m_awvalid),
      .m_awready     (sl_m_awready),
      .m_awid        (sl_m_awid),
      .m_awaddr      (sl_m_awaddr),
      .m_wvalid      (sl_m_wvalid),
      .m_wready      (sl_m_wready),
      .m_wdata       (sl_m_wdata),
      .m_wstrb       (sl_m_wstrb),
      .m_wlast       (sl_m_wlast),
      .m_bvalid      (sl_m_bvalid && ready_q),
      .m_bid         (sl_m_bid),
      .m_bresp       (sl_m_bresp)
  );

  // DATA-OP QUEUE
  // Swap ops carry their swap entry in the tracker field, since they take no
  // writeback tracker.
  wire sctl_swap = sctl_dop_kind == BSLC_DOP_SWAP_WR || sctl_dop_kind == BSLC_DOP_SWAP_RD;
  wire [5:0] dq_push_trk = sctl_swap ? {2'd0, sctl_dop_trk} : trk_alloc_idx;
  wire [BSLC_DQ_W-1:0] dq_push_entry = {
    sctl_dop_write,
    dq_push_trk,
    sctl_dop_resp,
    sctl_dop_dirty,
    sctl_dop_tag,
    sctl_dop_mshr,
    sctl_dop_token,
    sctl_dop_port,
    sctl_dop_wslot,
    sctl_dop_loc,
    sctl_dop_kind
  };
  wire dq_issue;
  wire dq_retire;
  wire dq_rewind;
  wire dq_head_valid;
  wire [BSLC_DQ_W-1:0] dq_head;
  wire [6:0] dq_enq_count;
  wire [6:0] dq_ret_count;

  bslc_sdat_dopq #(
      .DEPTH(BSLC_DOP_DEPTH),
      .WIDTH(BSLC_DQ_W),
      .CNT_W(BSLC_SDAT_CNT_W)
  ) u_dopq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (sctl_dop_valid),
      .push_entry(dq_push_entry),
      .issue     (dq_issue),
      .retire    (dq_retire),
      .rewind    (dq_rewind),
      .head_valid(dq_head_valid),
      .head_entry(dq_head),
      .enq_count (dq_enq_count),
      .ret_count (dq_ret_count),
      .credit    (sdat_dop_credit)
  );

  // FILLS
  wire                 cand_valid;
  wire [          5:0] cand_mshr;
  wire [         13:0] cand_loc;
  wire                 cand_fwd;
  wire                 cand_merge;
  wire [          1:0] cand_resp;
  wire                 fill_issue;
  wire                 fill_cancel_a;
  wire [          5:0] fill_cancel_a_mshr;
  wire                 fill_cancel_b;
  wire [          5:0] fill_cancel_b_mshr;
  wire                 fill_retire;
  wire [          5:0] fill_retire_mshr;
  wire [        511:0] fill_rd_line;
  wire [        575:0] fill_rd_merge;
  wire [BSLC_FR_W-1:0] fill_rd_record;
  wire                 mload_valid;
  wire [          5:0] mload_mshr;
  wire [        575:0] mload_line;
  wire                 rf_ar_valid;
  wire                 rf_ar_accept;
  wire                 rf_line_valid;
  wire [        511:0] rf_line;
  wire [          1:0] rf_resp;
  wire [         31:0] rf_tag;

  bslc_sdat_fill #(
      .SLICE(SLICE),
      .MSHRS(MSHRS),
      .LOC_W(BSLC_SDAT_LOC_W)
  ) u_fill (
      .clk           (clk),
      .rst_n         (rst_n),
      .fetch_valid   (sctl_fetch_valid),
      .fetch_mshr    (sctl_fetch_mshr),
      .fetch_tag     (sctl_fetch_tag),
      .fetch_loc     (sctl_fetch_loc),
      .fetch_install (sctl_fetch_install),
      .fetch_fwd     (sctl_fetch_fwd),
      .fetch_port    (sctl_fetch_port),
      .fetch_token   (sctl_fetch_token),
      .fetch_merge   (sctl_fetch_merge),
      .enq_count_next(dq_enq_count + {6'd0, sctl_dop_valid}),
      .ret_count     (dq_ret_count),
      .cand_valid    (cand_valid),
      .cand_mshr     (cand_mshr),
      .cand_loc      (cand_loc),
      .cand_fwd      (cand_fwd),
      .cand_merge    (cand_merge),
      .cand_resp     (cand_resp),
      .issue         (fill_issue),
      .cancel_a_valid(fill_cancel_a),
      .cancel_a_mshr (fill_cancel_a_mshr),
      .cancel_b_valid(fill_cancel_b),
      .cancel_b_mshr (fill_cancel_b_mshr),
      .retire_valid  (fill_retire),
      .retire_mshr   (fill_retire_mshr),
      .rd_fill       (fill_rd_line),
      .rd_merge      (fill_rd_merge),
      .rd_record     (fill_rd_record),
      .mload_valid   (mload_valid),
      .mload_mshr    (mload_mshr),
      .mload_line    (mload_line),
      .rf_ar_valid   (rf_ar_valid),
      .rf_tag        (rf_tag),
      .rf_ar_accept  (rf_ar_accept),
      .rf_line_valid (rf_line_valid),
      .rf_line       (rf_line),
      .rf_resp       (rf_resp),
      .m_arvalid     (sl_m_arvalid),
      .m_arready     (sl_m_arready),
      .m_arid        (sl_m_arid),
      .m_araddr      (sl_m_araddr),
      .m_rvalid      (sl_m_rvalid && ready_q),
      .m_rid         (sl_m_rid),
      .m_rdata       (sl_m_rdata),
      .m_rresp       (sl_m_rresp),
      .m_rlast       (sl_m_rlast)
  );

  // PIPELINE REGISTERS
  reg s1_valid_q;
  reg [BSLC_PW_W-1:0] s1_op_q;
  reg s2_valid_q;
  reg [BSLC_PW_W-1:0] s2_op_q;
  reg s3_valid_q;
  reg [BSLC_PW_W-1:0] s3_op_q;
  reg s3_install_q;
  reg s3_refetch_q;
  reg [511:0] s3_old_q;
  reg [575:0] s3_new_q;
  reg [7:0] s3_single_q;
  reg [7:0] s3_double_q;
  reg [7:0] s3_syndrome_q;
  reg s3_beat_q;

  wire [13:0] s3_loc = s3_op_q[BSLC_DQ_LOC_LSB+:14];
  wire [SWAP_W-1:0] s3_swap_idx = s3_op_q[BSLC_DQ_TRK_LSB+:SWAP_W];

  // RESPONSE FIFO STATE
  wire [$clog2(BSLC_RSP_DEPTH+1)-1:0] rsp_count;
  wire rsp_pop;
  wire rsp3;

  // REFETCH
  wire rf_busy;
  wire refill_issue;
  wire [13:0] rf_loc;
  wire force_dirty;
  wire [1:0] force_resp;
  wire squash;
  wire [31:0] s3_tag = s3_op_q[BSLC_DQ_TAG_LSB+:32];

  bslc_sdat_rfetch #(
      .LOC_W(14)
  ) u_rfetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .squash     (squash),
      .squash_tag (s3_tag),
      .squash_loc (s3_loc),
      .ar_valid   (rf_ar_valid),
      .tag        (rf_tag),
      .ar_accept  (rf_ar_accept),
      .line_valid (rf_line_valid),
      .line_err   (rf_resp[1]),
      .line_resp  (rf_resp),
      .busy       (rf_busy),
      .refill     (refill_issue),
      .loc        (rf_loc),
      .issue      (dq_issue),
      .force_dirty(force_dirty),
      .force_resp (force_resp),
      .ev_err     (sdat_ev_refetch_err)
  );

  // ISSUE
  wire ram_read;
  wire dest_write;
  wire [13:0] hd_loc;
  wire hd_dest;
  wire hd_dest_open;
  wire [SWAP_W-1:0] hd_dest_idx;
  wire port_full;
  wire wq_queued;
  wire wq_head_match;
  wire wq_dest_match;
  wire dest_valid;
  wire [13:0] dest_loc;
  wire [287:0] dest_col0;
  wire [287:0] dest_col1;
  wire [SWAPS-1:0] swap_busy;
  wire [SWAPS-1:0] swap_disarm;
  wire swap_arm;
  wire [SWAP_W-1:0] swap_arm_idx;
  wire head_merge;
  wire s0_valid;
  wire [BSLC_PW_W-1:0] s0_op;

  bslc_sdat_issue #(
      .SWAPS (SWAPS),
      .SWAP_W(SWAP_W),
      .DQ_W  (BSLC_DQ_W),
      .PW_W  (BSLC_PW_W)
  ) u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .dq_head_valid (dq_head_valid),
      .dq_head       (dq_head),
      .dq_issue      (dq_issue),
      .wdb_rd_en     (wdb_rd_en),
      .wdb_rd_slot   (wdb_rd_slot),
      .cand_valid    (cand_valid),
      .cand_mshr     (cand_mshr),
      .cand_loc      (cand_loc),
      .cand_fwd      (cand_fwd),
      .cand_merge    (cand_merge),
      .cand_resp     (cand_resp),
      .fill_issue    (fill_issue),
      .s3_refetch    (s3_refetch_q),
      .rf_busy       (rf_busy),
      .refill_issue  (refill_issue),
      .rf_loc        (rf_loc),
      .rf_tag        (rf_tag),
      .force_dirty   (force_dirty),
      .force_resp    (force_resp),
      .squash        (squash),
      .s1_valid      (s1_valid_q),
      .s1_op         (s1_op_q),
      .s2_valid      (s2_valid_q),
      .s2_op         (s2_op_q),
      .s3_valid      (s3_valid_q),
      .s3_op         (s3_op_q),
      .rsp3          (rsp3),
      .rsp_count     (rsp_count),
      .rsp_pop       (rsp_pop),
      .ent_valid     (ent_valid),
      .ent_free_count(ent_free_count),
      .eo_busy       (eo_busy),
      .b_wait        (b_wait),
      .port_full     (port_full),
      .wq_queued     (wq_queued),
      .wq_head_match (wq_head_match),
      .wq_dest_match (wq_dest_match),
      .ram_read      (ram_read),
      .hd_loc        (hd_loc),
      .hd_dest       (hd_dest),
      .hd_dest_open  (hd_dest_open),
      .hd_dest_idx   (hd_dest_idx),
      .dest_valid    (dest_valid),
      .dest_loc      (dest_loc),
      .dest_write    (dest_write),
      .swap_busy     (swap_busy),
      .swap_disarm   (swap_disarm),
      .swap_arm      (swap_arm),
      .swap_arm_idx  (swap_arm_idx),
      .head_merge    (head_merge),
      .s0_valid      (s0_valid),
      .s0_op         (s0_op)
  );

  // SQUASH ON A CLEAN UNCORRECTABLE LINE
  // The op stays in the queue and the younger ops behind it are dropped before
  // they have any effect. The queue rewinds to it and it runs again once the
  // refetched line is in place, so later ops on the line keep their order.
  assign squash             = s3_valid_q && s3_refetch_q;
  assign dq_rewind          = squash;
  assign fill_cancel_a      = squash && s1_valid_q && s1_op_q[BSLC_PW_FILL];
  assign fill_cancel_a_mshr = s1_op_q[BSLC_DQ_MSHR_LSB+:6];
  assign fill_cancel_b      = squash && s2_valid_q && s2_op_q[BSLC_PW_FILL];
  assign fill_cancel_b_mshr = s2_op_q[BSLC_DQ_MSHR_LSB+:6];

  // STAGES 1 AND 2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s1_op_q    <= {BSLC_PW_W{1'b0}};
      s2_op_q    <= {BSLC_PW_W{1'b0}};
    end else begin
      s1_valid_q <= s0_valid && !squash;
      s2_valid_q <= s1_valid_q && !squash;
      s1_op_q    <= s0_op;
      s2_op_q    <= s1_op_q;
    end
  end

  // DATA ARRAY
  wire [    287:0] ram0_rdata;
  wire [    287:0] ram1_rdata;
  wire [    287:0] s3_col0;
  wire [    287:0] s3_col1;
  wire             we3;
  wire             wq_write;
  wire [     13:0] write_loc;
  wire [    287:0] write_col0;
  wire [    287:0] write_col1;
  wire             ram_write = wq_write || dest_write;
  wire [     13:0] ram_loc = dest_write ? dest_loc : wq_write ? write_loc : hd_loc;
  wire [LOC_W-1:0] ram_addr = ram_loc[LOC_W-1:0];
  wire [    287:0] ram_col0 = dest_write ? dest_col0 : write_col0;
  wire [    287:0] ram_col1 = dest_write ? dest_col1 : write_col1;

  bslc_ram_1rw #(
      .WIDTH(BSLC_DATA_COL_W),
      .DEPTH(DEPTH)
  ) u_data_ram0 (
      .clk  (clk),
      .en   (ram_write || ram_read),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(ram_col0),
      .rdata(ram0_rdata)
  );

  bslc_ram_1rw #(
      .WIDTH(BSLC_DATA_COL_W),
      .DEPTH(DEPTH)
  ) u_data_ram1 (
      .clk  (clk),
      .en   (ram_write || ram_read),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(ram_col1),
      .rdata(ram1_rdata)
  );

  // STAGE 2 CHECK AND SOURCE SELECT
  wire [          7:0] s2_single;
  wire [          7:0] s2_double;
  wire [          7:0] s2_syndrome;
  wire                 s2_beat;
  wire                 s2_refetch;
  wire                 s2_install;
  wire [        511:0] s2_old;
  wire [        575:0] s2_new;
  wire [BSLC_PW_W-1:0] s2_op_out;

  bslc_sdat_check #(
      .PW_W(BSLC_PW_W),
      .FR_W(BSLC_FR_W)
  ) u_check (
      .ram0_rdata (ram0_rdata),
      .ram1_rdata (ram1_rdata),
      .s2_valid   (s2_valid_q),
      .s2_op      (s2_op_q),
      .rf_line    (rf_line),
      .fill_line  (fill_rd_line),
      .fill_merge (fill_rd_merge),
      .fill_record(fill_rd_record),
      .wdb_line   (wdb_rd_line),
      .single     (s2_single),
      .double     (s2_double),
      .syndrome   (s2_syndrome),
      .beat       (s2_beat),
      .refetch    (s2_refetch),
      .install    (s2_install),
      .old_line   (s2_old),
      .new_line   (s2_new),
      .op_out     (s2_op_out)
  );

  // STAGE 3 REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q    <= 1'b0;
      s3_op_q       <= {BSLC_PW_W{1'b0}};
      s3_install_q  <= 1'b0;
      s3_refetch_q  <= 1'b0;
      s3_single_q   <= 8'd0;
      s3_double_q   <= 8'd0;
      s3_syndrome_q <= 8'd0;
      s3_beat_q     <= 1'b0;
    end else begin
      s3_valid_q    <= s2_valid_q && !squash;
      s3_op_q       <= s2_op_out;
      s3_install_q  <= s2_install;
      s3_refetch_q  <= s2_refetch && !squash;
      s3_single_q   <= s2_single;
      s3_double_q   <= s2_double;
      s3_syndrome_q <= s2_syndrome;
      s3_beat_q     <= s2_beat;
    end
  end

  always @(posedge clk) begin
    s3_old_q <= s2_old;
    s3_new_q <= s2_new;
  end

  // STAGE 3
  wire s3_swap_merge;
  wire s3_swap_rd;
  wire [511:0] s3_swap_data;
  wire [63:0] s3_mask;
  wire swap_merge_bad;
  wire [1:0] rsp3_resp;
  wire [511:0] rsp3_line;
  wire [1:0] ack3_resp;

  bslc_sdat_retire #(
      .PW_W(BSLC_PW_W)
  ) u_retire (
      .s3_valid      (s3_valid_q),
      .s3_refetch    (s3_refetch_q),
      .s3_install    (s3_install_q),
      .s3_op         (s3_op_q),
      .s3_old        (s3_old_q),
      .s3_new        (s3_new_q),
      .s3_single     (s3_single_q),
      .s3_double     (s3_double_q),
      .we            (we3),
      .col0          (s3_col0),
      .col1          (s3_col1),
      .swap_merge_bad(swap_merge_bad),
      .swap_merge    (s3_swap_merge),
      .swap_source   (s3_swap_rd),
      .swap_data     (s3_swap_data),
      .mask          (s3_mask),
      .victim_retire (sdat_victim_retire),
      .dq_retire     (dq_retire),
      .fill_retire   (fill_retire),
      .wdb_free      (wdb_free),
      .mload_valid   (mload_valid),
      .ent_valid     (ent_valid),
      .ent_errout    (ent_errout),
      .ent_data      (ent_data),
      .ent_mask      (ent_mask),
      .drop_valid    (drop_valid),
      .mshr_done     (sdat_mshr_done),
      .mshr_done_resp(sdat_mshr_done_resp),
      .rsp_push      (rsp3),
      .rsp_resp      (rsp3_resp),
      .rsp_line      (rsp3_line),
      .ack_push      (ack3),
      .ack_resp      (ack3_resp)
  );

  wire [5:0] s3_mshr = s3_op_q[BSLC_DQ_MSHR_LSB+:6];

  assign fill_retire_mshr   = s3_mshr;
  assign wdb_free_slot      = s3_op_q[BSLC_DQ_WSLOT_LSB+:5];
  assign mload_mshr         = s3_mshr;
  assign mload_line         = s3_new_q;
  assign ent_trk            = s3_op_q[BSLC_DQ_TRK_LSB+:6];
  assign ent_tag            = s3_tag;
  assign drop_trk           = ent_trk;
  assign sdat_mshr_done_idx = s3_mshr;

  // STAGE 4 AND WRITE QUEUE
  // A destination write takes the port as a read does.
  bslc_sdat_wq #(
      .LOC_W(14),
      .COL_W(BSLC_DATA_COL_W)
  ) u_wq (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (we3),
      .in_loc     (s3_loc),
      .in_col0    (s3_col0),
      .in_col1    (s3_col1),
      .busy       (ram_read || dest_write),
      .full       (port_full),
      .queued     (wq_queued),
      .write      (wq_write),
      .write_loc  (write_loc),
      .write_col0 (write_col0),
      .write_col1 (write_col1),
      .head_loc   (hd_loc),
      .head_match (wq_head_match),
      .probe_loc  (dest_loc),
      .probe_match(wq_dest_match)
  );

  // SWAP BUFFER
  // Only the skewed build moves data, so the decoupled build has no swap
  // buffer and never sees a swap op or a destination write.
  generate
    if (BUILD == BSLC_BUILD_SKEWED) begin : g_swap
      bslc_sdat_swap #(
          .SWAPS(SWAPS),
          .IDX_W(SWAP_W),
          .LOC_W(14)
      ) u_swap (
          .clk         (clk),
          .rst_n       (rst_n),
          .rec_valid   (sctl_dop_valid && sctl_dop_kind == BSLC_DOP_SWAP_RD),
          .rec_idx     (sctl_dop_trk),
          .rec_loc2    (sctl_dop_loc2),
          .arm_valid   (swap_arm),
          .arm_idx     (swap_arm_idx),
          .disarm      (swap_disarm),
          .head_loc    (hd_loc),
          .head_match  (hd_dest),
          .head_open   (hd_dest_open),
          .head_idx    (hd_dest_idx),
          .head_merge  (head_merge),
          .merge_valid (s3_swap_merge),
          .source_valid(s3_swap_rd),
          .upd_idx     (s3_swap_idx),
          .upd_data    (s3_swap_data),
          .upd_mask    (s3_mask),
          .upd_double  (s3_double_q),
          .merge_bad   (swap_merge_bad),
          .busy        (swap_busy),
          .dest_valid  (dest_valid),
          .dest_loc    (dest_loc),
          .dest_col0   (dest_col0),
          .dest_col1   (dest_col1),
          .dest_write  (dest_write),
          .done_valid  (sdat_reloc_done),
          .done_idx    (sdat_reloc_done_idx)
      );
    end else begin : g_no_swap
      // Swap controls are unused without the buffer.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SWAPS-1:0] no_swap_disarm = swap_disarm;
      wire no_swap_arm = swap_arm;
      wire [SWAP_W-1:0] no_swap_arm_idx = swap_arm_idx;
      wire no_swap_dest_write = dest_write;
      wire [13:0] no_swap_loc2 = sctl_dop_loc2;
      wire [SWAP_W-1:0] no_swap_idx = s3_swap_idx;
      wire [SWAPS-1:0] no_swap_busy = swap_busy;
      wire no_swap_head_merge = head_merge;
      wire no_swap_update = &{1'b0, s3_swap_merge, s3_swap_rd, s3_swap_data, s3_mask};
      /* verilator lint_on UNUSEDSIGNAL */

      assign hd_dest             = 1'b0;
      assign hd_dest_open        = 1'b0;
      assign hd_dest_idx         = {SWAP_W{1'b0}};
      assign swap_merge_bad      = 1'b0;
      assign dest_valid          = 1'b0;
      assign dest_loc            = 14'd0;
      assign dest_col0           = 288'd0;
      assign dest_col1           = 288'd0;
      assign sdat_reloc_done     = 1'b0;
      assign sdat_reloc_done_idx = 4'd0;
    end
  endgenerate

  bslc_sdat_rsp #(
      .DEPTH(BSLC_RSP_DEPTH),
      .CNT_W($clog2(BSLC_RSP_DEPTH + 1))
  ) u_rsp (
      .clk         (clk),
      .rst_n       (rst_n),
      .rsp_push    (rsp3),
      .rsp_port    (s3_op_q[BSLC_DQ_PORT_LSB+:2]),
      .rsp_token   (s3_op_q[BSLC_DQ_TOKEN_LSB+:7]),
      .rsp_resp    (rsp3_resp),
      .rsp_line    (rsp3_line),
      .ack_push    (ack3),
      .ack_port    (s3_op_q[BSLC_DQ_PORT_LSB+:2]),
      .ack_token   (s3_op_q[BSLC_DQ_TOKEN_LSB+:7]),
      .ack_resp    (ack3_resp),
      .wb_ack_valid(wb_ack_valid),
      .wb_ack_port (wb_ack_port),
      .wb_ack_token(wb_ack_token),
      .wb_ack_resp (wb_ack_resp),
      .pop         (rsp_pop),
      .count       (rsp_count),
      .sl_rsp_valid(sl_rsp_valid),
      .sl_rsp_meta (sl_rsp_meta),
      .sl_rsp_data (sl_rsp_data),
      .sl_rsp_ready(sl_rsp_ready),
      .sl_ack_valid(sl_ack_valid),
      .sl_ack_meta (sl_ack_meta)
  );

  // ECC EVENTS
  wire [33:0] s3_line_addr;
  wire [39:0] s3_pa;

  bslc_sdat_pa #(
      .SLICE(SLICE)
  ) u_event_pa (
      .tag (s3_tag),
      .addr(s3_pa),
      .line(s3_line_addr)
  );

  assign sdat_ev_ecc_valid      = s3_valid_q && (|s3_single_q || |s3_double_q);
  assign sdat_ev_ecc_uncorr     = |s3_double_q;
  assign sdat_ev_ecc_array      = BSLC_ARR_DATA;
  assign sdat_ev_ecc_loc        = {1'b0, s3_beat_q, s3_loc};
  assign sdat_ev_ecc_line_valid = 1'b1;
  assign sdat_ev_ecc_line       = s3_line_addr;
  assign sdat_ev_ecc_syndrome   = s3_syndrome_q;
  assign sdat_ev_ecc_refetch    = s3_refetch_q;

  // FIXED DOWNSTREAM FIELDS
  assign sl_m_awlen             = BSLC_SDAT_LEN;
  assign sl_m_awsize            = BSLC_SDAT_SIZE;
  assign sl_m_awburst           = BSLC_BURST_INCR;
  assign sl_m_awlock            = 1'b0;
  assign sl_m_awcache           = BSLC_SDAT_CACHE;
  assign sl_m_awprot            = 3'd0;
  assign sl_m_awqos             = 4'd0;
  assign sl_m_arlen             = BSLC_SDAT_LEN;
  assign sl_m_arsize            = BSLC_SDAT_SIZE;
  assign sl_m_arburst           = BSLC_BURST_INCR;
  assign sl_m_arlock            = 1'b0;
  assign sl_m_arcache           = BSLC_SDAT_CACHE;
  assign sl_m_arprot            = 3'd0;
  assign sl_m_arqos             = 4'd0;

  // verilator lint_off UNUSEDSIGNAL
  wire unused_ok = &{1'b0, xsl_req, sctl_dop_part, sctl_fetch_part, s3_pa};
  // verilator lint_on UNUSEDSIGNAL

endmodule
