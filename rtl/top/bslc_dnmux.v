// Downstream master merge of one slice and its port's pass-through traffic.
module bslc_dnmux (
    clk,
    rst_n,
    sl_m_awid,
    sl_m_awaddr,
    sl_m_awlen,
    sl_m_awsize,
    sl_m_awburst,
    sl_m_awlock,
    sl_m_awcache,
    sl_m_awprot,
    sl_m_awqos,
    sl_m_awvalid,
    sl_m_awready,
    sl_m_wdata,
    sl_m_wstrb,
    sl_m_wlast,
    sl_m_wvalid,
    sl_m_wready,
    sl_m_bid,
    sl_m_bresp,
    sl_m_bvalid,
    sl_m_arid,
    sl_m_araddr,
    sl_m_arlen,
    sl_m_arsize,
    sl_m_arburst,
    sl_m_arlock,
    sl_m_arcache,
    sl_m_arprot,
    sl_m_arqos,
    sl_m_arvalid,
    sl_m_arready,
    sl_m_rid,
    sl_m_rdata,
    sl_m_rresp,
    sl_m_rlast,
    sl_m_rvalid,
    pt_awaddr,
    pt_awlen,
    pt_awsize,
    pt_awburst,
    pt_awlock,
    pt_awcache,
    pt_awprot,
    pt_awqos,
    pt_awvalid,
    pt_awready,
    pt_wdata,
    pt_wstrb,
    pt_wlast,
    pt_wvalid,
    pt_wready,
    pt_bresp,
    pt_bvalid,
    pt_araddr,
    pt_arlen,
    pt_arsize,
    pt_arburst,
    pt_arlock,
    pt_arcache,
    pt_arprot,
    pt_arqos,
    pt_arvalid,
    pt_arready,
    pt_rdata,
    pt_rresp,
    pt_rlast,
    pt_rvalid,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awqos,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arqos,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_axi.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Address channel payload without the ID, low bits first.
  localparam AX_W = BSLC_AXI_ADDR_W + BSLC_AXI_LEN_W + BSLC_AXI_SIZE_W + BSLC_AXI_BURST_W + 1 +
      BSLC_AXI_CACHE_W + BSLC_AXI_PROT_W + BSLC_AXI_QOS_W;
  localparam W_W = BSLC_AXI_DATA_W + BSLC_AXI_STRB_W + 1;
  localparam R_W = BSLC_AXI_MID_W + BSLC_AXI_DATA_W + BSLC_AXI_RESP_W + 1;
  localparam B_W = BSLC_AXI_MID_W + BSLC_AXI_RESP_W;
  localparam SRC_SLICE = 0;
  localparam SRC_PASS = 1;
  localparam AW_ORDER_DEPTH = 8;  // AWs sent whose W beats are not all sent

  input clk;
  input rst_n;

  // slice master
  input [BSLC_AXI_MID_W-1:0] sl_m_awid;
  input [BSLC_AXI_ADDR_W-1:0] sl_m_awaddr;
  input [BSLC_AXI_LEN_W-1:0] sl_m_awlen;
  input [BSLC_AXI_SIZE_W-1:0] sl_m_awsize;
  input [BSLC_AXI_BURST_W-1:0] sl_m_awburst;
  input sl_m_awlock;
  input [BSLC_AXI_CACHE_W-1:0] sl_m_awcache;
  input [BSLC_AXI_PROT_W-1:0] sl_m_awprot;
  input [BSLC_AXI_QOS_W-1:0] sl_m_awqos;
  input sl_m_awvalid;
  output sl_m_awready;
  input [BSLC_AXI_DATA_W-1:0] sl_m_wdata;
  input [BSLC_AXI_STRB_W-1:0] sl_m_wstrb;
  input sl_m_wlast;
  input sl_m_wvalid;
  output sl_m_wready;
  output [BSLC_AXI_MID_W-1:0] sl_m_bid;
  output [BSLC_AXI_RESP_W-1:0] sl_m_bresp;
  output sl_m_bvalid;
  input [BSLC_AXI_MID_W-1:0] sl_m_arid;
  input [BSLC_AXI_ADDR_W-1:0] sl_m_araddr;
  input [BSLC_AXI_LEN_W-1:0] sl_m_arlen;
  input [BSLC_AXI_SIZE_W-1:0] sl_m_arsize;
  input [BSLC_AXI_BURST_W-1:0] sl_m_arburst;
  input sl_m_arlock;
  input [BSLC_AXI_CACHE_W-1:0] sl_m_arcache;
  input [BSLC_AXI_PROT_W-1:0] sl_m_arprot;
  input [BSLC_AXI_QOS_W-1:0] sl_m_arqos;
  input sl_m_arvalid;
  output sl_m_arready;
  output [BSLC_AXI_MID_W-1:0] sl_m_rid;
  output [BSLC_AXI_DATA_W-1:0] sl_m_rdata;
  output [BSLC_AXI_RESP_W-1:0] sl_m_rresp;
  output sl_m_rlast;
  output sl_m_rvalid;

  // port pass-through master
  input [BSLC_AXI_ADDR_W-1:0] pt_awaddr;
  input [BSLC_AXI_LEN_W-1:0] pt_awlen;
  input [BSLC_AXI_SIZE_W-1:0] pt_awsize;
  input [BSLC_AXI_BURST_W-1:0] pt_awburst;
  input pt_awlock;
  input [BSLC_AXI_CACHE_W-1:0] pt_awcache;
  input [BSLC_AXI_PROT_W-1:0] pt_awprot;
  input [BSLC_AXI_QOS_W-1:0] pt_awqos;
  input pt_awvalid;
  output pt_awready;
  input [BSLC_AXI_DATA_W-1:0] pt_wdata;
  input [BSLC_AXI_STRB_W-1:0] pt_wstrb;
  input pt_wlast;
  input pt_wvalid;
  output pt_wready;
  output [BSLC_AXI_RESP_W-1:0] pt_bresp;
  output pt_bvalid;
  input [BSLC_AXI_ADDR_W-1:0] pt_araddr;
  input [BSLC_AXI_LEN_W-1:0] pt_arlen;
  input [BSLC_AXI_SIZE_W-1:0] pt_arsize;
  input [BSLC_AXI_BURST_W-1:0] pt_arburst;
  input pt_arlock;
  input [BSLC_AXI_CACHE_W-1:0] pt_arcache;
  input [BSLC_AXI_PROT_W-1:0] pt_arprot;
  input [BSLC_AXI_QOS_W-1:0] pt_arqos;
  input pt_arvalid;
  output pt_arready;
  output [BSLC_AXI_DATA_W-1:0] pt_rdata;
  output [BSLC_AXI_RESP_W-1:0] pt_rresp;
  output pt_rlast;
  output pt_rvalid;

  // downstream master
  output [BSLC_AXI_MID_W-1:0] m_axi_awid;
  output [BSLC_AXI_ADDR_W-1:0] m_axi_awaddr;
  output [BSLC_AXI_LEN_W-1:0] m_axi_awlen;
  output [BSLC_AXI_SIZE_W-1:0] m_axi_awsize;
  output [BSLC_AXI_BURST_W-1:0] m_axi_awburst;
  output m_axi_awlock;
  output [BSLC_AXI_CACHE_W-1:0] m_axi_awcache;
  output [BSLC_AXI_PROT_W-1:0] m_axi_awprot;
  output [BSLC_AXI_QOS_W-1:0] m_axi_awqos;
  output m_axi_awvalid;
  input m_axi_awready;
  output [BSLC_AXI_DATA_W-1:0] m_axi_wdata;
  output [BSLC_AXI_STRB_W-1:0] m_axi_wstrb;
  output m_axi_wlast;
  output m_axi_wvalid;
  input m_axi_wready;
  input [BSLC_AXI_MID_W-1:0] m_axi_bid;
  input [BSLC_AXI_RESP_W-1:0] m_axi_bresp;
  input m_axi_bvalid;
  output m_axi_bready;
  output [BSLC_AXI_MID_W-1:0] m_axi_arid;
  output [BSLC_AXI_ADDR_W-1:0] m_axi_araddr;
  output [BSLC_AXI_LEN_W-1:0] m_axi_arlen;
  output [BSLC_AXI_SIZE_W-1:0] m_axi_arsize;
  output [BSLC_AXI_BURST_W-1:0] m_axi_arburst;
  output m_axi_arlock;
  output [BSLC_AXI_CACHE_W-1:0] m_axi_arcache;
  output [BSLC_AXI_PROT_W-1:0] m_axi_arprot;
  output [BSLC_AXI_QOS_W-1:0] m_axi_arqos;
  output m_axi_arvalid;
  input m_axi_arready;
  input [BSLC_AXI_MID_W-1:0] m_axi_rid;
  input [BSLC_AXI_DATA_W-1:0] m_axi_rdata;
  input [BSLC_AXI_RESP_W-1:0] m_axi_rresp;
  input m_axi_rlast;
  input m_axi_rvalid;
  output m_axi_rready;

  // PAYLOAD PACKING
  wire [AX_W-1:0] dn_sl_ar = {
    sl_m_arqos,
    sl_m_arprot,
    sl_m_arcache,
    sl_m_arlock,
    sl_m_arburst,
    sl_m_arsize,
    sl_m_arlen,
    sl_m_araddr
  };
  wire [AX_W-1:0] dn_pt_ar = {
    pt_arqos, pt_arprot, pt_arcache, pt_arlock, pt_arburst, pt_arsize, pt_arlen, pt_araddr
  };
  wire [AX_W-1:0] dn_sl_aw = {
    sl_m_awqos,
    sl_m_awprot,
    sl_m_awcache,
    sl_m_awlock,
    sl_m_awburst,
    sl_m_awsize,
    sl_m_awlen,
    sl_m_awaddr
  };
  wire [AX_W-1:0] dn_pt_aw = {
    pt_awqos, pt_awprot, pt_awcache, pt_awlock, pt_awburst, pt_awsize, pt_awlen, pt_awaddr
  };

  // READY TOWARD MEMORY
  // R and B are taken on every cycle outside reset, so the flop only holds
  // them low until reset is released.
  reg dn_resp_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dn_resp_ready_q <= 1'b0;
    end else begin
      dn_resp_ready_q <= 1'b1;
    end
  end

  // AR ARBITRATION
  reg                       dn_ar_valid_q;
  reg  [BSLC_AXI_MID_W-1:0] dn_ar_id_q;
  reg  [          AX_W-1:0] dn_ar_q;
  wire                      dn_ar_load = !dn_ar_valid_q || m_axi_arready;
  wire [               1:0] dn_ar_grant;

  bslc_rr_arb #(
      .N(2)
  ) u_ar_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    ({pt_arvalid, sl_m_arvalid}),
      .advance(dn_ar_load),
      .grant  (dn_ar_grant)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dn_ar_valid_q <= 1'b0;
    end else if (dn_ar_load) begin
      dn_ar_valid_q <= |dn_ar_grant;
    end
  end

  always @(posedge clk) begin
    if (dn_ar_load && |dn_ar_grant) begin
      dn_ar_id_q <= dn_ar_grant[SRC_PASS] ? BSLC_MID_PASS : sl_m_arid;
      dn_ar_q    <= dn_ar_grant[SRC_PASS] ? dn_pt_ar : dn_sl_ar;
    end
  end

  assign sl_m_arready = dn_ar_load && dn_ar_grant[SRC_SLICE];
  assign pt_arready   = dn_ar_load && dn_ar_grant[SRC_PASS];

  // AW ARBITRATION
  reg                       dn_aw_valid_q;
  reg  [BSLC_AXI_MID_W-1:0] dn_aw_id_q;
  reg  [          AX_W-1:0] dn_aw_q;
  wire                      dn_order_full;
  wire                      dn_aw_load = (!dn_aw_valid_q || m_axi_awready) && !dn_order_full;
  wire [               1:0] dn_aw_grant;

  bslc_rr_arb #(
      .N(2)
  ) u_aw_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    ({pt_awvalid, sl_m_awvalid}),
      .advance(dn_aw_load),
      .grant  (dn_aw_grant)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dn_aw_valid_q <= 1'b0;
    end else if (!dn_aw_valid_q || m_axi_awready) begin
      dn_aw_valid_q <= dn_aw_load && |dn_aw_grant;
    end
  end

  always @(posedge clk) begin
    if (dn_aw_load && |dn_aw_grant) begin
      dn_aw_id_q <= dn_aw_grant[SRC_PASS] ? BSLC_MID_PASS : sl_m_awid;
      dn_aw_q    <= dn_aw_grant[SRC_PASS] ? dn_pt_aw : dn_sl_aw;
    end
  end

  assign sl_m_awready = dn_aw_load && dn_aw_grant[SRC_SLICE];
  assign pt_awready   = dn_aw_load && dn_aw_grant[SRC_PASS];

  // W ORDER
  // W bursts leave in the order their AWs won. Both sources hold their W data
  // on chip, so a W burst never waits on an upstream master.
  wire dn_order_empty;
  wire dn_order_src;
  wire dn_w_take;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(AW_ORDER_DEPTH+1)-1:0] dn_order_count;  // full and empty suffice
  /* verilator lint_on UNUSEDSIGNAL */

  reg dn_w_valid_q;
  reg [W_W-1:0] dn_w_q;
  wire dn_w_load = !dn_w_valid_q || m_axi_wready;
  wire dn_w_open = dn_w_load && !dn_order_empty;
  wire dn_w_src_valid = dn_order_src ? pt_wvalid : sl_m_wvalid;
  wire dn_w_src_last = dn_order_src ? pt_wlast : sl_m_wlast;
  wire [           W_W-1:0] dn_w_src = dn_order_src ? {pt_wlast, pt_wstrb, pt_wdata} :
      {sl_m_wlast, sl_m_wstrb, sl_m_wdata};

  assign dn_w_take = dn_w_open && dn_w_src_valid;

  bslc_fifo #(
      .WIDTH(1),
      .DEPTH(AW_ORDER_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (dn_aw_load && |dn_aw_grant),
      .push_data(dn_aw_grant[SRC_PASS]),
      .pop      (dn_w_take && dn_w_src_last),
      .pop_data (dn_order_src),
      .empty    (dn_order_empty),
      .full     (dn_order_full),
      .count    (dn_order_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dn_w_valid_q <= 1'b0;
    end else if (dn_w_load) begin
      dn_w_valid_q <= dn_w_take;
    end
  end

  always @(posedge clk) begin
    if (dn_w_take) begin
      dn_w_q <= dn_w_src;
    end
  end

  assign sl_m_wready = dn_w_open && (dn_order_src == SRC_SLICE);
  assign pt_wready   = dn_w_open && (dn_order_src == SRC_PASS);

  // R AND B STEERING
  reg dn_r_valid_q;
  reg dn_b_valid_q;
  reg [R_W-1:0] dn_r_q;
  reg [B_W-1:0] dn_b_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dn_r_valid_q <= 1'b0;
      dn_b_valid_q <= 1'b0;
    end else begin
      dn_r_valid_q <= m_axi_rvalid && dn_resp_ready_q;
      dn_b_valid_q <= m_axi_bvalid && dn_resp_ready_q;
    end
  end

  always @(posedge clk) begin
    if (m_axi_rvalid && dn_resp_ready_q) begin
      dn_r_q <= {m_axi_rid, m_axi_rlast, m_axi_rresp, m_axi_rdata};
    end
    if (m_axi_bvalid && dn_resp_ready_q) begin
      dn_b_q <= {m_axi_bid, m_axi_bresp};
    end
  end

  wire [BSLC_AXI_MID_W-1:0] dn_r_id = dn_r_q[R_W-1-:BSLC_AXI_MID_W];
  wire [BSLC_AXI_MID_W-1:0] dn_b_id = dn_b_q[B_W-1-:BSLC_AXI_MID_W];
  wire dn_r_pass = (dn_r_id == BSLC_MID_PASS);
  wire dn_b_pass = (dn_b_id == BSLC_MID_PASS);

  assign sl_m_rvalid = dn_r_valid_q && !dn_r_pass;
  assign sl_m_rid = dn_r_id;
  assign sl_m_rlast = dn_r_q[BSLC_AXI_DATA_W+BSLC_AXI_RESP_W];
  assign sl_m_rresp = dn_r_q[BSLC_AXI_DATA_W+:BSLC_AXI_RESP_W];
  assign sl_m_rdata = dn_r_q[BSLC_AXI_DATA_W-1:0];
  assign pt_rvalid = dn_r_valid_q && dn_r_pass;
  assign pt_rlast = dn_r_q[BSLC_AXI_DATA_W+BSLC_AXI_RESP_W];
  assign pt_rresp = dn_r_q[BSLC_AXI_DATA_W+:BSLC_AXI_RESP_W];
  assign pt_rdata = dn_r_q[BSLC_AXI_DATA_W-1:0];

  assign sl_m_bvalid = dn_b_valid_q && !dn_b_pass;
  assign sl_m_bid = dn_b_id;
  assign sl_m_bresp = dn_b_q[BSLC_AXI_RESP_W-1:0];
  assign pt_bvalid = dn_b_valid_q && dn_b_pass;
  assign pt_bresp = dn_b_q[BSLC_AXI_RESP_W-1:0];

  // DOWNSTREAM OUTPUTS
  assign m_axi_arvalid = dn_ar_valid_q;
  assign m_axi_arid = dn_ar_id_q;
  assign {m_axi_arqos, m_axi_arprot, m_axi_arcache, m_axi_arlock, m_axi_arburst, m_axi_arsize, m_axi_arlen,
          m_axi_araddr} = dn_ar_q;
  assign m_axi_awvalid = dn_aw_valid_q;
  assign m_axi_awid = dn_aw_id_q;
  assign {m_axi_awqos, m_axi_awprot, m_axi_awcache, m_axi_awlock, m_axi_awburst, m_axi_awsize, m_axi_awlen,
          m_axi_awaddr} = dn_aw_q;
  assign m_axi_wvalid = dn_w_valid_q;
  assign {m_axi_wlast, m_axi_wstrb, m_axi_wdata} = dn_w_q;
  assign m_axi_rready = dn_resp_ready_q;
  assign m_axi_bready = dn_resp_ready_q;

endmodule
