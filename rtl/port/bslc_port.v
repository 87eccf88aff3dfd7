// Port ingress of one upstream AXI4 slave port.
module bslc_port #(
    parameter PORT = 0
) (
    input clk,
    input rst_n,
    input blk_init_done,

    // upstream AXI4 slave
    input  [  7:0] s_axi_awid,
    input  [ 39:0] s_axi_awaddr,
    input  [  7:0] s_axi_awlen,
    input  [  2:0] s_axi_awsize,
    input  [  1:0] s_axi_awburst,
    /* verilator lint_off UNUSEDSIGNAL */
    input          s_axi_awlock,   // exclusives are served as normal accesses
    /* verilator lint_on UNUSEDSIGNAL */
    input  [  3:0] s_axi_awcache,
    input  [  2:0] s_axi_awprot,
    input  [  3:0] s_axi_awqos,
    input  [  3:0] s_axi_awuser,
    input          s_axi_awvalid,
    output         s_axi_awready,
    input  [255:0] s_axi_wdata,
    input  [ 31:0] s_axi_wstrb,
    input          s_axi_wlast,
    input          s_axi_wvalid,
    output         s_axi_wready,
    output [  7:0] s_axi_bid,
    output [  1:0] s_axi_bresp,
    output         s_axi_bvalid,
    input          s_axi_bready,
    input  [  7:0] s_axi_arid,
    input  [ 39:0] s_axi_araddr,
    input  [  7:0] s_axi_arlen,
    input  [  2:0] s_axi_arsize,
    input  [  1:0] s_axi_arburst,
    /* verilator lint_off UNUSEDSIGNAL */
    input          s_axi_arlock,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [  3:0] s_axi_arcache,
    input  [  2:0] s_axi_arprot,
    input  [  3:0] s_axi_arqos,
    input  [  3:0] s_axi_aruser,
    input          s_axi_arvalid,
    output         s_axi_arready,
    output [  7:0] s_axi_rid,
    output [255:0] s_axi_rdata,
    output [  1:0] s_axi_rresp,
    output         s_axi_rlast,
    output         s_axi_rvalid,
    input          s_axi_rready,

    // crossbar request side, one head per slice
    output [   3:0] port_voq_valid,
    output [ 191:0] port_voq_req,
    output [2047:0] port_voq_wdata,
    output [ 255:0] port_voq_wmask,
    input  [   3:0] xbar_voq_ready,

    // crossbar response side
    input          xbar_rsp_valid,
    input  [ 10:0] xbar_rsp_meta,
    input  [511:0] xbar_rsp_data,
    input  [  3:0] xbar_ack_valid,
    input  [ 43:0] xbar_ack_meta,
    output         port_rsp_busy,

    // pass-through master
    output [ 39:0] pt_awaddr,
    output [  7:0] pt_awlen,
    output [  2:0] pt_awsize,
    output [  1:0] pt_awburst,
    output         pt_awlock,
    output [  3:0] pt_awcache,
    output [  2:0] pt_awprot,
    output [  3:0] pt_awqos,
    output         pt_awvalid,
    input          pt_awready,
    output [255:0] pt_wdata,
    output [ 31:0] pt_wstrb,
    output         pt_wlast,
    output         pt_wvalid,
    input          pt_wready,
    input  [  1:0] pt_bresp,
    input          pt_bvalid,
    output [ 39:0] pt_araddr,
    output [  7:0] pt_arlen,
    output [  2:0] pt_arsize,
    output [  1:0] pt_arburst,
    output         pt_arlock,
    output [  3:0] pt_arcache,
    output [  2:0] pt_arprot,
    output [  3:0] pt_arqos,
    output         pt_arvalid,
    input          pt_arready,
    input  [255:0] pt_rdata,
    input  [  1:0] pt_rresp,
    input          pt_rlast,
    input          pt_rvalid
);

  // READ SIDE WIRES
  wire         rdc_ar_push;
  wire [  4:0] rdc_ar_txn;
  wire         rdc_ar_pass;
  wire         split_ar_full;
  wire         split_rsv_valid;
  wire         split_rob_rsv;
  wire         split_ptb_rsv;
  wire [  7:0] split_rsv_lines;
  wire [  4:0] split_rsv_txn;
  wire [  6:0] split_rsv_base;
  wire         split_line_valid;
  wire [  1:0] split_line_slice;
  wire [ 47:0] split_line_req;
  wire         split_ptr_push;
  wire [  6:0] split_ptr_base;
  wire [  7:0] rob_free_lines;
  wire [  6:0] rob_alloc_slot;
  wire [  7:0] ptb_free_pairs;
  wire [  6:0] ptb_alloc_slot;
  wire         rob_lfill_valid;
  wire [  6:0] rob_lfill_slot;
  wire [127:0] rob_filled;
  wire         ptb_bfill_valid;
  wire [  6:0] ptb_bfill_slot;
  wire         ptb_bfill_half;
  wire [255:0] ptb_filled;
  wire [257:0] ptb_rdata;
  wire         rob_iss_credit;
  wire         rdc_iss_valid;
  wire         rdc_iss_pass;
  wire [  6:0] rdc_iss_slot;
  wire         rdc_iss_col;
  wire [  7:0] rdc_iss_id;
  wire         rdc_iss_last;
  wire [ 31:0] rdc_iss_lanes;
  wire         rdc_iss_drain;
  wire         voq_rd_take;

  // WRITE SIDE WIRES
  wire         wrc_aw_push;
  wire [  3:0] wrc_aw_txn;
  wire         wrc_aw_pass;
  wire         wbuf_aw_full;
  wire         wbuf_line_valid;
  wire [  3:0] wbuf_line_txn;
  wire [  6:0] wbuf_line_idx;
  wire         wbuf_done_valid;
  wire [  3:0] wbuf_done_txn;
  wire         wbuf_ptaw_sent;
  wire [  3:0] wbuf_ptaw_txn;
  wire [  3:0] wrc_free_valid;
  wire [ 27:0] wrc_free_line;
  wire         wbuf_wl_valid;
  wire [  1:0] wbuf_wl_slice;
  wire [ 47:0] wbuf_wl_req;
  wire         voq_wr_take;
  wire [511:0] wbuf_wl_data;
  wire [ 63:0] wbuf_wl_mask;

  // READ CONTROL
  bslc_port_rd_ctl u_rd_ctl (
      .clk            (clk),
      .rst_n          (rst_n),
      .blk_init_done  (blk_init_done),
      .s_axi_arid     (s_axi_arid),
      .s_axi_araddr   (s_axi_araddr[11:0]),
      .s_axi_arlen    (s_axi_arlen),
      .s_axi_arsize   (s_axi_arsize),
      .s_axi_arburst  (s_axi_arburst),
      .s_axi_arcache  (s_axi_arcache),
      .s_axi_arvalid  (s_axi_arvalid),
      .s_axi_arready  (s_axi_arready),
      .rdc_ar_push    (rdc_ar_push),
      .rdc_ar_txn     (rdc_ar_txn),
      .rdc_ar_pass    (rdc_ar_pass),
      .split_ar_full  (split_ar_full),
      .split_rsv_valid(split_rsv_valid),
      .split_rsv_txn  (split_rsv_txn),
      .split_rsv_base (split_rsv_base),
      .rob_lfill_valid(rob_lfill_valid),
      .rob_lfill_slot (rob_lfill_slot),
      .rob_filled     (rob_filled),
      .ptb_bfill_valid(ptb_bfill_valid),
      .ptb_bfill_slot (ptb_bfill_slot),
      .ptb_bfill_half (ptb_bfill_half),
      .ptb_filled     (ptb_filled),
      .rob_iss_credit (rob_iss_credit),
      .rdc_iss_valid  (rdc_iss_valid),
      .rdc_iss_pass   (rdc_iss_pass),
      .rdc_iss_slot   (rdc_iss_slot),
      .rdc_iss_col    (rdc_iss_col),
      .rdc_iss_id     (rdc_iss_id),
      .rdc_iss_last   (rdc_iss_last),
      .rdc_iss_lanes  (rdc_iss_lanes),
      .rdc_iss_drain  (rdc_iss_drain),
      .r_last_done    (s_axi_rvalid && s_axi_rready && s_axi_rlast)
  );

  // READ SPLITTER
  bslc_port_rd_split #(
      .PORT(PORT)
  ) u_rd_split (
      .clk             (clk),
      .rst_n           (rst_n),
      .ar_push         (rdc_ar_push),
      .ar_txn          (rdc_ar_txn),
      .ar_addr         (s_axi_araddr),
      .ar_len          (s_axi_arlen),
      .ar_size         (s_axi_arsize),
      .ar_burst        (s_axi_arburst),
      .ar_cache        (s_axi_arcache),
      .ar_prot         (s_axi_arprot),
      .ar_qos          (s_axi_arqos),
      .ar_user         (s_axi_aruser),
      .ar_pass         (rdc_ar_pass),
      .split_ar_full   (split_ar_full),
      .rob_free_lines  (rob_free_lines),
      .rob_alloc_slot  (rob_alloc_slot),
      .ptb_free_pairs  (ptb_free_pairs),
      .ptb_alloc_slot  (ptb_alloc_slot),
      .split_rsv_valid (split_rsv_valid),
      .split_rob_rsv   (split_rob_rsv),
      .split_ptb_rsv   (split_ptb_rsv),
      .split_rsv_lines (split_rsv_lines),
      .split_rsv_txn   (split_rsv_txn),
      .split_rsv_base  (split_rsv_base),
      .split_line_valid(split_line_valid),
      .split_line_slice(split_line_slice),
      .split_line_req  (split_line_req),
      .voq_rd_take     (voq_rd_take),
      .split_ptr_push  (split_ptr_push),
      .split_ptr_base  (split_ptr_base),
      .pt_araddr       (pt_araddr),
      .pt_arlen        (pt_arlen),
      .pt_arsize       (pt_arsize),
      .pt_arburst      (pt_arburst),
      .pt_arlock       (pt_arlock),
      .pt_arcache      (pt_arcache),
      .pt_arprot       (pt_arprot),
      .pt_arqos        (pt_arqos),
      .pt_arvalid      (pt_arvalid),
      .pt_arready      (pt_arready)
  );

  // REORDER BUFFER
  bslc_port_rob u_rob (
      .clk            (clk),
      .rst_n          (rst_n),
      .xbar_rsp_valid (xbar_rsp_valid),
      .xbar_rsp_meta  (xbar_rsp_meta),
      .xbar_rsp_data  (xbar_rsp_data),
      .port_rsp_busy  (port_rsp_busy),
      .split_rob_rsv  (split_rob_rsv),
      .split_rsv_lines(split_rsv_lines),
      .rob_free_lines (rob_free_lines),
      .rob_alloc_slot (rob_alloc_slot),
      .rob_lfill_valid(rob_lfill_valid),
      .rob_lfill_slot (rob_lfill_slot),
      .rob_filled     (rob_filled),
      .rob_iss_credit (rob_iss_credit),
      .rdc_iss_valid  (rdc_iss_valid),
      .rdc_iss_pass   (rdc_iss_pass),
      .rdc_iss_slot   (rdc_iss_slot),
      .rdc_iss_col    (rdc_iss_col),
      .rdc_iss_id     (rdc_iss_id),
      .rdc_iss_last   (rdc_iss_last),
      .rdc_iss_lanes  (rdc_iss_lanes),
      .rdc_iss_drain  (rdc_iss_drain),
      .ptb_rdata      (ptb_rdata),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready)
  );

  // PASS-THROUGH READ BUFFER
  wire       ptb_re = rdc_iss_valid && rdc_iss_pass;
  wire [7:0] ptb_raddr = {rdc_iss_slot, rdc_iss_col};

  bslc_port_ptb u_ptb (
      .clk            (clk),
      .rst_n          (rst_n),
      .pt_rvalid      (pt_rvalid),
      .pt_rdata       (pt_rdata),
      .pt_rresp       (pt_rresp),
      .pt_rlast       (pt_rlast),
      .split_ptb_rsv  (split_ptb_rsv),
      .split_rsv_lines(split_rsv_lines),
      .ptb_free_pairs (ptb_free_pairs),
      .ptb_alloc_slot (ptb_alloc_slot),
      .split_ptr_push (split_ptr_push),
      .split_ptr_base (split_ptr_base),
      .ptb_bfill_valid(ptb_bfill_valid),
      .ptb_bfill_slot (ptb_bfill_slot),
      .ptb_bfill_half (ptb_bfill_half),
      .ptb_filled     (ptb_filled),
      .ptb_re         (ptb_re),
      .ptb_raddr      (ptb_raddr),
      .ptb_drain      (rdc_iss_drain),
      .ptb_rdata      (ptb_rdata)
  );

  // WRITE CONTROL
  bslc_port_wr_ctl u_wr_ctl (
      .clk            (clk),
      .rst_n          (rst_n),
      .blk_init_done  (blk_init_done),
      .s_axi_awid     (s_axi_awid),
      .s_axi_awcache  (s_axi_awcache),
      .s_axi_awvalid  (s_axi_awvalid),
      .s_axi_awready  (s_axi_awready),
      .wrc_aw_push    (wrc_aw_push),
      .wrc_aw_txn     (wrc_aw_txn),
      .wrc_aw_pass    (wrc_aw_pass),
      .wbuf_aw_full   (wbuf_aw_full),
      .wbuf_line_valid(wbuf_line_valid),
      .wbuf_line_txn  (wbuf_line_txn),
      .wbuf_line_idx  (wbuf_line_idx),
      .wbuf_done_valid(wbuf_done_valid),
      .wbuf_done_txn  (wbuf_done_txn),
      .wbuf_ptaw_sent (wbuf_ptaw_sent),
      .wbuf_ptaw_txn  (wbuf_ptaw_txn),
      .xbar_ack_valid (xbar_ack_valid),
      .xbar_ack_meta  (xbar_ack_meta),
      .wrc_free_valid (wrc_free_valid),
      .wrc_free_line  (wrc_free_line),
      .pt_bvalid      (pt_bvalid),
      .pt_bresp       (pt_bresp),
      .s_axi_bid      (s_axi_bid),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_bvalid   (s_axi_bvalid),
      .s_axi_bready   (s_axi_bready)
  );

  // WRITE BUFFER
  bslc_port_wbuf #(
      .PORT(PORT)
  ) u_wbuf (
      .clk            (clk),
      .rst_n          (rst_n),
      .wrc_aw_push    (wrc_aw_push),
      .wrc_aw_txn     (wrc_aw_txn),
      .wrc_aw_pass    (wrc_aw_pass),
      .s_axi_awaddr   (s_axi_awaddr),
      .s_axi_awlen    (s_axi_awlen),
      .s_axi_awsize   (s_axi_awsize),
      .s_axi_awburst  (s_axi_awburst),
      .s_axi_awcache  (s_axi_awcache),
      .s_axi_awprot   (s_axi_awprot),
      .s_axi_awqos    (s_axi_awqos),
      .s_axi_awuser   (s_axi_awuser),
      .wbuf_aw_full   (wbuf_aw_full),
      .s_axi_wdata    (s_axi_wdata),
      .s_axi_wstrb    (s_axi_wstrb),
      .s_axi_wlast    (s_axi_wlast),
      .s_axi_wvalid   (s_axi_wvalid),
      .s_axi_wready   (s_axi_wready),
      .wbuf_line_valid(wbuf_line_valid),
      .wbuf_line_txn  (wbuf_line_txn),
      .wbuf_line_idx  (wbuf_line_idx),
      .wbuf_done_valid(wbuf_done_valid),
      .wbuf_done_txn  (wbuf_done_txn),
      .wbuf_ptaw_sent (wbuf_ptaw_sent),
      .wbuf_ptaw_txn  (wbuf_ptaw_txn),
      .wrc_free_valid (wrc_free_valid),
      .wrc_free_line  (wrc_free_line),
      .wbuf_wl_valid  (wbuf_wl_valid),
      .wbuf_wl_slice  (wbuf_wl_slice),
      .wbuf_wl_req    (wbuf_wl_req),
      .voq_wr_take    (voq_wr_take),
      .wbuf_wl_data   (wbuf_wl_data),
      .wbuf_wl_mask   (wbuf_wl_mask),
      .pt_awaddr      (pt_awaddr),
      .pt_awlen       (pt_awlen),
      .pt_awsize      (pt_awsize),
      .pt_awburst     (pt_awburst),
      .pt_awlock      (pt_awlock),
      .pt_awcache     (pt_awcache),
      .pt_awprot      (pt_awprot),
      .pt_awqos       (pt_awqos),
      .pt_awvalid     (pt_awvalid),
      .pt_awready     (pt_awready),
      .pt_wdata       (pt_wdata),
      .pt_wstrb       (pt_wstrb),
      .pt_wlast       (pt_wlast),
      .pt_wvalid      (pt_wvalid),
      .pt_wready      (pt_wready)
  );

  // VIRTUAL OUTPUT QUEUES
  bslc_port_voq u_voq (
      .clk             (clk),
      .rst_n           (rst_n),
      .split_line_valid(split_line_valid),
      .split_line_slice(split_line_slice),
      .split_line_req  (split_line_req),
      .voq_rd_take     (voq_rd_take),
      .wbuf_wl_valid   (wbuf_wl_valid),
      .wbuf_wl_slice   (wbuf_wl_slice),
      .wbuf_wl_req     (wbuf_wl_req),
      .voq_wr_take     (voq_wr_take),
      .wbuf_wl_data    (wbuf_wl_data),
      .wbuf_wl_mask    (wbuf_wl_mask),
      .port_voq_valid  (port_voq_valid),
      .port_voq_req    (port_voq_req),
      .port_voq_wdata  (port_voq_wdata),
      .port_voq_wmask  (port_voq_wmask),
      .xbar_voq_ready  (xbar_voq_ready)
  );

endmodule
