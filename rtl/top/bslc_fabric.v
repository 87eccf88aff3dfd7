// The four ports, the crossbar and the four downstream merges of the block.
module bslc_fabric (
    clk,
    rst_n,
    blk_init_done,
    cfg_part_weight,
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awlock,
    s_axi_awcache,
    s_axi_awprot,
    s_axi_awqos,
    s_axi_awuser,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wlast,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_arid,
    s_axi_araddr,
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arburst,
    s_axi_arlock,
    s_axi_arcache,
    s_axi_arprot,
    s_axi_arqos,
    s_axi_aruser,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_rvalid,
    s_axi_rready,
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
    m_axi_rready,
    xsl_req_valid,
    xsl_req,
    xsl_wdata,
    xsl_wmask,
    sl_req_credit,
    sl_wd_credit,
    sl_rsp_valid,
    sl_rsp_meta,
    sl_rsp_data,
    sl_rsp_ready,
    sl_ack_valid,
    sl_ack_meta,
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
    sl_m_rvalid
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_axi.vh"
  `include "bslc_req.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PS = BSLC_NUM_PORTS * BSLC_NUM_SLICES;  // port-slice pairs, index p*4+s
  localparam WEIGHT_W = 8;

  input clk;
  input rst_n;
  input blk_init_done;
  input [BSLC_PARTS*WEIGHT_W-1:0] cfg_part_weight;

  // UPSTREAM AXI4 SLAVES, PORT p IN FIELD p
  input [BSLC_NUM_PORTS*BSLC_AXI_ID_W-1:0] s_axi_awid;
  input [BSLC_NUM_PORTS*BSLC_AXI_ADDR_W-1:0] s_axi_awaddr;
  input [BSLC_NUM_PORTS*BSLC_AXI_LEN_W-1:0] s_axi_awlen;
  input [BSLC_NUM_PORTS*BSLC_AXI_SIZE_W-1:0] s_axi_awsize;
  input [BSLC_NUM_PORTS*BSLC_AXI_BURST_W-1:0] s_axi_awburst;
  input [BSLC_NUM_PORTS-1:0] s_axi_awlock;
  input [BSLC_NUM_PORTS*BSLC_AXI_CACHE_W-1:0] s_axi_awcache;
  input [BSLC_NUM_PORTS*BSLC_AXI_PROT_W-1:0] s_axi_awprot;
  input [BSLC_NUM_PORTS*BSLC_AXI_QOS_W-1:0] s_axi_awqos;
  input [BSLC_NUM_PORTS*BSLC_AXI_USER_W-1:0] s_axi_awuser;
  input [BSLC_NUM_PORTS-1:0] s_axi_awvalid;
  output [BSLC_NUM_PORTS-1:0] s_axi_awready;
  input [BSLC_NUM_PORTS*BSLC_AXI_DATA_W-1:0] s_axi_wdata;
  input [BSLC_NUM_PORTS*BSLC_AXI_STRB_W-1:0] s_axi_wstrb;
  input [BSLC_NUM_PORTS-1:0] s_axi_wlast;
  input [BSLC_NUM_PORTS-1:0] s_axi_wvalid;
  output [BSLC_NUM_PORTS-1:0] s_axi_wready;
  output [BSLC_NUM_PORTS*BSLC_AXI_ID_W-1:0] s_axi_bid;
  output [BSLC_NUM_PORTS*BSLC_AXI_RESP_W-1:0] s_axi_bresp;
  output [BSLC_NUM_PORTS-1:0] s_axi_bvalid;
  input [BSLC_NUM_PORTS-1:0] s_axi_bready;
  input [BSLC_NUM_PORTS*BSLC_AXI_ID_W-1:0] s_axi_arid;
  input [BSLC_NUM_PORTS*BSLC_AXI_ADDR_W-1:0] s_axi_araddr;
  input [BSLC_NUM_PORTS*BSLC_AXI_LEN_W-1:0] s_axi_arlen;
  input [BSLC_NUM_PORTS*BSLC_AXI_SIZE_W-1:0] s_axi_arsize;
  input [BSLC_NUM_PORTS*BSLC_AXI_BURST_W-1:0] s_axi_arburst;
  input [BSLC_NUM_PORTS-1:0] s_axi_arlock;
  input [BSLC_NUM_PORTS*BSLC_AXI_CACHE_W-1:0] s_axi_arcache;
  input [BSLC_NUM_PORTS*BSLC_AXI_PROT_W-1:0] s_axi_arprot;
  input [BSLC_NUM_PORTS*BSLC_AXI_QOS_W-1:0] s_axi_arqos;
  input [BSLC_NUM_PORTS*BSLC_AXI_USER_W-1:0] s_axi_aruser;
  input [BSLC_NUM_PORTS-1:0] s_axi_arvalid;
  output [BSLC_NUM_PORTS-1:0] s_axi_arready;
  output [BSLC_NUM_PORTS*BSLC_AXI_ID_W-1:0] s_axi_rid;
  output [BSLC_NUM_PORTS*BSLC_AXI_DATA_W-1:0] s_axi_rdata;
  output [BSLC_NUM_PORTS*BSLC_AXI_RESP_W-1:0] s_axi_rresp;
  output [BSLC_NUM_PORTS-1:0] s_axi_rlast;
  output [BSLC_NUM_PORTS-1:0] s_axi_rvalid;
  input [BSLC_NUM_PORTS-1:0] s_axi_rready;

  // DOWNSTREAM AXI4 MASTERS, MASTER m IN FIELD m
  output [BSLC_NUM_SLICES*BSLC_AXI_MID_W-1:0] m_axi_awid;
  output [BSLC_NUM_SLICES*BSLC_AXI_ADDR_W-1:0] m_axi_awaddr;
  output [BSLC_NUM_SLICES*BSLC_AXI_LEN_W-1:0] m_axi_awlen;
  output [BSLC_NUM_SLICES*BSLC_AXI_SIZE_W-1:0] m_axi_awsize;
  output [BSLC_NUM_SLICES*BSLC_AXI_BURST_W-1:0] m_axi_awburst;
  output [BSLC_NUM_SLICES-1:0] m_axi_awlock;
  output [BSLC_NUM_SLICES*BSLC_AXI_CACHE_W-1:0] m_axi_awcache;
  output [BSLC_NUM_SLICES*BSLC_AXI_PROT_W-1:0] m_axi_awprot;
  output [BSLC_NUM_SLICES*BSLC_AXI_QOS_W-1:0] m_axi_awqos;
  output [BSLC_NUM_SLICES-1:0] m_axi_awvalid;
  input [BSLC_NUM_SLICES-1:0] m_axi_awready;
  output [BSLC_NUM_SLICES*BSLC_AXI_DATA_W-1:0] m_axi_wdata;
  output [BSLC_NUM_SLICES*BSLC_AXI_STRB_W-1:0] m_axi_wstrb;
  output [BSLC_NUM_SLICES-1:0] m_axi_wlast;
  output [BSLC_NUM_SLICES-1:0] m_axi_wvalid;
  input [BSLC_NUM_SLICES-1:0] m_axi_wready;
  input [BSLC_NUM_SLICES*BSLC_AXI_MID_W-1:0] m_axi_bid;
  input [BSLC_NUM_SLICES*BSLC_AXI_RESP_W-1:0] m_axi_bresp;
  input [BSLC_NUM_SLICES-1:0] m_axi_bvalid;
  output [BSLC_NUM_SLICES-1:0] m_axi_bready;
  output [BSLC_NUM_SLICES*BSLC_AXI_MID_W-1:0] m_axi_arid;
  output [BSLC_NUM_SLICES*BSLC_AXI_ADDR_W-1:0] m_axi_araddr;
  output [BSLC_NUM_SLICES*BSLC_AXI_LEN_W-1:0] m_axi_arlen;
  output [BSLC_NUM_SLICES*BSLC_AXI_SIZE_W-1:0] m_axi_arsize;
  output [BSLC_NUM_SLICES*BSLC_AXI_BURST_W-1:0] m_axi_arburst;
  output [BSLC_NUM_SLICES-1:0] m_axi_arlock;
  output [BSLC_NUM_SLICES*BSLC_AXI_CACHE_W-1:0] m_axi_arcache;
  output [BSLC_NUM_SLICES*BSLC_AXI_PROT_W-1:0] m_axi_arprot;
  output [BSLC_NUM_SLICES*BSLC_AXI_QOS_W-1:0] m_axi_arqos;
  output [BSLC_NUM_SLICES-1:0] m_axi_arvalid;
  input [BSLC_NUM_SLICES-1:0] m_axi_arready;
  input [BSLC_NUM_SLICES*BSLC_AXI_MID_W-1:0] m_axi_rid;
  input [BSLC_NUM_SLICES*BSLC_AXI_DATA_W-1:0] m_axi_rdata;
  input [BSLC_NUM_SLICES*BSLC_AXI_RESP_W-1:0] m_axi_rresp;
  input [BSLC_NUM_SLICES-1:0] m_axi_rlast;
  input [BSLC_NUM_SLICES-1:0] m_axi_rvalid;
  output [BSLC_NUM_SLICES-1:0] m_axi_rready;

  // SLICE SIDE OF THE CROSSBAR
  output [BSLC_NUM_SLICES-1:0] xsl_req_valid;
  output [BSLC_NUM_SLICES*BSLC_REQ_W-1:0] xsl_req;
  output [BSLC_NUM_SLICES*BSLC_LINE_W-1:0] xsl_wdata;
  output [BSLC_NUM_SLICES*BSLC_LINE_MASK_W-1:0] xsl_wmask;
  input [BSLC_NUM_SLICES-1:0] sl_req_credit;
  input [BSLC_NUM_SLICES-1:0] sl_wd_credit;
  input [BSLC_NUM_SLICES-1:0] sl_rsp_valid;
  input [BSLC_NUM_SLICES*BSLC_RSP_W-1:0] sl_rsp_meta;
  input [BSLC_NUM_SLICES*BSLC_LINE_W-1:0] sl_rsp_data;
  output [BSLC_NUM_SLICES-1:0] sl_rsp_ready;
  input [BSLC_NUM_SLICES-1:0] sl_ack_valid;
  input [BSLC_NUM_SLICES*BSLC_ACK_W-1:0] sl_ack_meta;

  // SLICE MASTERS, SLICE s IN FIELD s
  input [BSLC_NUM_SLICES*BSLC_AXI_MID_W-1:0] sl_m_awid;
  input [BSLC_NUM_SLICES*BSLC_AXI_ADDR_W-1:0] sl_m_awaddr;
  input [BSLC_NUM_SLICES*BSLC_AXI_LEN_W-1:0] sl_m_awlen;
  input [BSLC_NUM_SLICES*BSLC_AXI_SIZE_W-1:0] sl_m_awsize;
  input [BSLC_NUM_SLICES*BSLC_AXI_BURST_W-1:0] sl_m_awburst;
  input [BSLC_NUM_SLICES-1:0] sl_m_awlock;
  input [BSLC_NUM_SLICES*BSLC_AXI_CACHE_W-1:0] sl_m_awcache;
  input [BSLC_NUM_SLICES*BSLC_AXI_PROT_W-1:0] sl_m_awprot;
  input [BSLC_NUM_SLICES*BSLC_AXI_QOS_W-1:0] sl_m_awqos;
  input [BSLC_NUM_SLICES-1:0] sl_m_awvalid;
  output [BSLC_NUM_SLICES-1:0] sl_m_awready;
  input [BSLC_NUM_SLICES*BSLC_AXI_DATA_W-1:0] sl_m_wdata;
  input [BSLC_NUM_SLICES*BSLC_AXI_STRB_W-1:0] sl_m_wstrb;
  input [BSLC_NUM_SLICES-1:0] sl_m_wlast;
  input [BSLC_NUM_SLICES-1:0] sl_m_wvalid;
  output [BSLC_NUM_SLICES-1:0] sl_m_wready;
  output [BSLC_NUM_SLICES*BSLC_AXI_MID_W-1:0] sl_m_bid;
  output [BSLC_NUM_SLICES*BSLC_AXI_RESP_W-1:0] sl_m_bresp;
  output [BSLC_NUM_SLICES-1:0] sl_m_bvalid;
  input [BSLC_NUM_SLICES*BSLC_AXI_MID_W-1:0] sl_m_arid;
  input [BSLC_NUM_SLICES*BSLC_AXI_ADDR_W-1:0] sl_m_araddr;
  input [BSLC_NUM_SLICES*BSLC_AXI_LEN_W-1:0] sl_m_arlen;
  input [BSLC_NUM_SLICES*BSLC_AXI_SIZE_W-1:0] sl_m_arsize;
  input [BSLC_NUM_SLICES*BSLC_AXI_BURST_W-1:0] sl_m_arburst;
  input [BSLC_NUM_SLICES-1:0] sl_m_arlock;
  input [BSLC_NUM_SLICES*BSLC_AXI_CACHE_W-1:0] sl_m_arcache;
  input [BSLC_NUM_SLICES*BSLC_AXI_PROT_W-1:0] sl_m_arprot;
  input [BSLC_NUM_SLICES*BSLC_AXI_QOS_W-1:0] sl_m_arqos;
  input [BSLC_NUM_SLICES-1:0] sl_m_arvalid;
  output [BSLC_NUM_SLICES-1:0] sl_m_arready;
  output [BSLC_NUM_SLICES*BSLC_AXI_MID_W-1:0] sl_m_rid;
  output [BSLC_NUM_SLICES*BSLC_AXI_DATA_W-1:0] sl_m_rdata;
  output [BSLC_NUM_SLICES*BSLC_AXI_RESP_W-1:0] sl_m_rresp;
  output [BSLC_NUM_SLICES-1:0] sl_m_rlast;
  output [BSLC_NUM_SLICES-1:0] sl_m_rvalid;

  // PORT TO CROSSBAR
  wire [PS-1:0] port_voq_valid;
  wire [PS*BSLC_REQ_W-1:0] port_voq_req;
  wire [PS*BSLC_LINE_W-1:0] port_voq_wdata;
  wire [PS*BSLC_LINE_MASK_W-1:0] port_voq_wmask;
  wire [PS-1:0] xbar_voq_ready;
  wire [BSLC_NUM_PORTS-1:0] port_rsp_busy;
  wire [BSLC_NUM_PORTS-1:0] xbar_rsp_valid;
  wire [BSLC_NUM_PORTS*BSLC_RSP_W-1:0] xbar_rsp_meta;
  wire [BSLC_NUM_PORTS*BSLC_LINE_W-1:0] xbar_rsp_data;
  wire [PS-1:0] xbar_ack_valid;
  wire [PS*BSLC_ACK_W-1:0] xbar_ack_meta;

  // PASS-THROUGH MASTERS, PORT p IN FIELD p
  wire [BSLC_NUM_PORTS*BSLC_AXI_ADDR_W-1:0] pt_awaddr;
  wire [BSLC_NUM_PORTS*BSLC_AXI_LEN_W-1:0] pt_awlen;
  wire [BSLC_NUM_PORTS*BSLC_AXI_SIZE_W-1:0] pt_awsize;
  wire [BSLC_NUM_PORTS*BSLC_AXI_BURST_W-1:0] pt_awburst;
  wire [BSLC_NUM_PORTS-1:0] pt_awlock;
  wire [BSLC_NUM_PORTS*BSLC_AXI_CACHE_W-1:0] pt_awcache;
  wire [BSLC_NUM_PORTS*BSLC_AXI_PROT_W-1:0] pt_awprot;
  wire [BSLC_NUM_PORTS*BSLC_AXI_QOS_W-1:0] pt_awqos;
  wire [BSLC_NUM_PORTS-1:0] pt_awvalid;
  wire [BSLC_NUM_PORTS-1:0] pt_awready;
  wire [BSLC_NUM_PORTS*BSLC_AXI_DATA_W-1:0] pt_wdata;
  wire [BSLC_NUM_PORTS*BSLC_AXI_STRB_W-1:0] pt_wstrb;
  wire [BSLC_NUM_PORTS-1:0] pt_wlast;
  wire [BSLC_NUM_PORTS-1:0] pt_wvalid;
  wire [BSLC_NUM_PORTS-1:0] pt_wready;
  wire [BSLC_NUM_PORTS*BSLC_AXI_RESP_W-1:0] pt_bresp;
  wire [BSLC_NUM_PORTS-1:0] pt_bvalid;
  wire [BSLC_NUM_PORTS*BSLC_AXI_ADDR_W-1:0] pt_araddr;
  wire [BSLC_NUM_PORTS*BSLC_AXI_LEN_W-1:0] pt_arlen;
  wire [BSLC_NUM_PORTS*BSLC_AXI_SIZE_W-1:0] pt_arsize;
  wire [BSLC_NUM_PORTS*BSLC_AXI_BURST_W-1:0] pt_arburst;
  wire [BSLC_NUM_PORTS-1:0] pt_arlock;
  wire [BSLC_NUM_PORTS*BSLC_AXI_CACHE_W-1:0] pt_arcache;
  wire [BSLC_NUM_PORTS*BSLC_AXI_PROT_W-1:0] pt_arprot;
  wire [BSLC_NUM_PORTS*BSLC_AXI_QOS_W-1:0] pt_arqos;
  wire [BSLC_NUM_PORTS-1:0] pt_arvalid;
  wire [BSLC_NUM_PORTS-1:0] pt_arready;
  wire [BSLC_NUM_PORTS*BSLC_AXI_DATA_W-1:0] pt_rdata;
  wire [BSLC_NUM_PORTS*BSLC_AXI_RESP_W-1:0] pt_rresp;
  wire [BSLC_NUM_PORTS-1:0] pt_rlast;
  wire [BSLC_NUM_PORTS-1:0] pt_rvalid;

  genvar p;
  genvar m;

  // PORTS
  generate
    for (p = 0; p < BSLC_NUM_PORTS; p = p + 1) begin : g_port
      bslc_port #(
          .PORT(p)
      ) u_port (
          .clk(clk),
          .rst_n(rst_n),
          .blk_init_done(blk_init_done),
          .s_axi_awid(s_axi_awid[p*BSLC_AXI_ID_W+:BSLC_AXI_ID_W]),
          .s_axi_awaddr(s_axi_awaddr[p*BSLC_AXI_ADDR_W+:BSLC_AXI_ADDR_W]),
          .s_axi_awlen(s_axi_awlen[p*BSLC_AXI_LEN_W+:BSLC_AXI_LEN_W]),
          .s_axi_awsize(s_axi_awsize[p*BSLC_AXI_SIZE_W+:BSLC_AXI_SIZE_W]),
          .s_axi_awburst(s_axi_awburst[p*BSLC_AXI_BURST_W+:BSLC_AXI_BURST_W]),
          .s_axi_awlock(s_axi_awlock[p]),
          .s_axi_awcache(s_axi_awcache[p*BSLC_AXI_CACHE_W+:BSLC_AXI_CACHE_W]),
          .s_axi_awprot(s_axi_awprot[p*BSLC_AXI_PROT_W+:BSLC_AXI_PROT_W]),
          .s_axi_awqos(s_axi_awqos[p*BSLC_AXI_QOS_W+:BSLC_AXI_QOS_W]),
          .s_axi_awuser(s_axi_awuser[p*BSLC_AXI_USER_W+:BSLC_AXI_USER_W]),
          .s_axi_awvalid(s_axi_awvalid[p]),
          .s_axi_awready(s_axi_awready[p]),
          .s_axi_wdata(s_axi_wdata[p*BSLC_AXI_DATA_W+:BSLC_AXI_DATA_W]),
          .s_axi_wstrb(s_axi_wstrb[p*BSLC_AXI_STRB_W+:BSLC_AXI_STRB_W]),
          .s_axi_wlast(s_axi_wlast[p]),
          .s_axi_wvalid(s_axi_wvalid[p]),
          .s_axi_wready(s_axi_wready[p]),
          .s_axi_bid(s_axi_bid[p*BSLC_AXI_ID_W+:BSLC_AXI_ID_W]),
          .s_axi_bresp(s_axi_bresp[p*BSLC_AXI_RESP_W+:BSLC_AXI_RESP_W]),
          .s_axi_bvalid(s_axi_bvalid[p]),
          .s_axi_bready(s_axi_bready[p]),
          .s_axi_arid(s_axi_arid[p*BSLC_AXI_ID_W+:BSLC_AXI_ID_W]),
          .s_axi_araddr(s_axi_araddr[p*BSLC_AXI_ADDR_W+:BSLC_AXI_ADDR_W]),
          .s_axi_arlen(s_axi_arlen[p*BSLC_AXI_LEN_W+:BSLC_AXI_LEN_W]),
          .s_axi_arsize(s_axi_arsize[p*BSLC_AXI_SIZE_W+:BSLC_AXI_SIZE_W]),
          .s_axi_arburst(s_axi_arburst[p*BSLC_AXI_BURST_W+:BSLC_AXI_BURST_W]),
          .s_axi_arlock(s_axi_arlock[p]),
          .s_axi_arcache(s_axi_arcache[p*BSLC_AXI_CACHE_W+:BSLC_AXI_CACHE_W]),
          .s_axi_arprot(s_axi_arprot[p*BSLC_AXI_PROT_W+:BSLC_AXI_PROT_W]),
          .s_axi_arqos(s_axi_arqos[p*BSLC_AXI_QOS_W+:BSLC_AXI_QOS_W]),
          .s_axi_aruser(s_axi_aruser[p*BSLC_AXI_USER_W+:BSLC_AXI_USER_W]),
          .s_axi_arvalid(s_axi_arvalid[p]),
          .s_axi_arready(s_axi_arready[p]),
          .s_axi_rid(s_axi_rid[p*BSLC_AXI_ID_W+:BSLC_AXI_ID_W]),
          .s_axi_rdata(s_axi_rdata[p*BSLC_AXI_DATA_W+:BSLC_AXI_DATA_W]),
          .s_axi_rresp(s_axi_rresp[p*BSLC_AXI_RESP_W+:BSLC_AXI_RESP_W]),
          .s_axi_rlast(s_axi_rlast[p]),
          .s_axi_rvalid(s_axi_rvalid[p]),
          .s_axi_rready(s_axi_rready[p]),
          .port_voq_valid(port_voq_valid[p*BSLC_NUM_SLICES+:BSLC_NUM_SLICES]),
          .port_voq_req(port_voq_req[p*BSLC_NUM_SLICES*BSLC_REQ_W+:BSLC_NUM_SLICES*BSLC_REQ_W]),
          .port_voq_wdata(port_voq_wdata[p*BSLC_NUM_SLICES*BSLC_LINE_W+:BSLC_NUM_SLICES*BSLC_LINE_W]),
          .port_voq_wmask(port_voq_wmask[p*BSLC_NUM_SLICES*BSLC_LINE_MASK_W+:BSLC_NUM_SLICES*BSLC_LINE_MASK_W]),
          .xbar_voq_ready(xbar_voq_ready[p*BSLC_NUM_SLICES+:BSLC_NUM_SLICES]),
          .xbar_rsp_valid(xbar_rsp_valid[p]),
          .xbar_rsp_meta(xbar_rsp_meta[p*BSLC_RSP_W+:BSLC_RSP_W]),
          .xbar_rsp_data(xbar_rsp_data[p*BSLC_LINE_W+:BSLC_LINE_W]),
          .xbar_ack_valid(xbar_ack_valid[p*BSLC_NUM_SLICES+:BSLC_NUM_SLICES]),
          .xbar_ack_meta(xbar_ack_meta[p*BSLC_NUM_SLICES*BSLC_ACK_W+:BSLC_NUM_SLICES*BSLC_ACK_W]),
          .port_rsp_busy(port_rsp_busy[p]),
          .pt_awaddr(pt_awaddr[p*BSLC_AXI_ADDR_W+:BSLC_AXI_ADDR_W]),
          .pt_awlen(pt_awlen[p*BSLC_AXI_LEN_W+:BSLC_AXI_LEN_W]),
          .pt_awsize(pt_awsize[p*BSLC_AXI_SIZE_W+:BSLC_AXI_SIZE_W]),
          .pt_awburst(pt_awburst[p*BSLC_AXI_BURST_W+:BSLC_AXI_BURST_W]),
          .pt_awlock(pt_awlock[p]),
          .pt_awcache(pt_awcache[p*BSLC_AXI_CACHE_W+:BSLC_AXI_CACHE_W]),
          .pt_awprot(pt_awprot[p*BSLC_AXI_PROT_W+:BSLC_AXI_PROT_W]),
          .pt_awqos(pt_awqos[p*BSLC_AXI_QOS_W+:BSLC_AXI_QOS_W]),
          .pt_awvalid(pt_awvalid[p]),
          .pt_awready(pt_awready[p]),
          .pt_wdata(pt_wdata[p*BSLC_AXI_DATA_W+:BSLC_AXI_DATA_W]),
          .pt_wstrb(pt_wstrb[p*BSLC_AXI_STRB_W+:BSLC_AXI_STRB_W]),
          .pt_wlast(pt_wlast[p]),
          .pt_wvalid(pt_wvalid[p]),
          .pt_wready(pt_wready[p]),
          .pt_bresp(pt_bresp[p*BSLC_AXI_RESP_W+:BSLC_AXI_RESP_W]),
          .pt_bvalid(pt_bvalid[p]),
          .pt_araddr(pt_araddr[p*BSLC_AXI_ADDR_W+:BSLC_AXI_ADDR_W]),
          .pt_arlen(pt_arlen[p*BSLC_AXI_LEN_W+:BSLC_AXI_LEN_W]),
          .pt_arsize(pt_arsize[p*BSLC_AXI_SIZE_W+:BSLC_AXI_SIZE_W]),
          .pt_arburst(pt_arburst[p*BSLC_AXI_BURST_W+:BSLC_AXI_BURST_W]),
          .pt_arlock(pt_arlock[p]),
          .pt_arcache(pt_arcache[p*BSLC_AXI_CACHE_W+:BSLC_AXI_CACHE_W]),
          .pt_arprot(pt_arprot[p*BSLC_AXI_PROT_W+:BSLC_AXI_PROT_W]),
          .pt_arqos(pt_arqos[p*BSLC_AXI_QOS_W+:BSLC_AXI_QOS_W]),
          .pt_arvalid(pt_arvalid[p]),
          .pt_arready(pt_arready[p]),
          .pt_rdata(pt_rdata[p*BSLC_AXI_DATA_W+:BSLC_AXI_DATA_W]),
          .pt_rresp(pt_rresp[p*BSLC_AXI_RESP_W+:BSLC_AXI_RESP_W]),
          .pt_rlast(pt_rlast[p]),
          .pt_rvalid(pt_rvalid[p])
      );
    end
  endgenerate

  // CROSSBAR
  bslc_xbar u_xbar (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_voq_valid (port_voq_valid),
      .port_voq_req   (port_voq_req),
      .port_voq_wdata (port_voq_wdata),
      .port_voq_wmask (port_voq_wmask),
      .xbar_voq_ready (xbar_voq_ready),
      .port_rsp_busy  (port_rsp_busy),
      .xbar_rsp_valid (xbar_rsp_valid),
      .xbar_rsp_meta  (xbar_rsp_meta),
      .xbar_rsp_data  (xbar_rsp_data),
      .xbar_ack_valid (xbar_ack_valid),
      .xbar_ack_meta  (xbar_ack_meta),
      .xsl_req_valid  (xsl_req_valid),
      .xsl_req        (xsl_req),
      .xsl_wdata      (xsl_wdata),
      .xsl_wmask      (xsl_wmask),
      .sl_req_credit  (sl_req_credit),
      .sl_wd_credit   (sl_wd_credit),
      .sl_rsp_valid   (sl_rsp_valid),
      .sl_rsp_meta    (sl_rsp_meta),
      .sl_rsp_data    (sl_rsp_data),
      .sl_rsp_ready   (sl_rsp_ready),
      .sl_ack_valid   (sl_ack_valid),
      .sl_ack_meta    (sl_ack_meta),
      .cfg_part_weight(cfg_part_weight)
  );

  // DOWNSTREAM MERGE
  generate
    for (m = 0; m < BSLC_NUM_SLICES; m = m + 1) begin : g_dnmux
      bslc_dnmux u_dnmux (
          .clk(clk),
          .rst_n(rst_n),
          .sl_m_awid(sl_m_awid[m*BSLC_AXI_MID_W+:BSLC_AXI_MID_W]),
          .sl_m_awaddr(sl_m_awaddr[m*BSLC_AXI_ADDR_W+:BSLC_AXI_ADDR_W]),
          .sl_m_awlen(sl_m_awlen[m*BSLC_AXI_LEN_W+:BSLC_AXI_LEN_W]),
          .sl_m_awsize(sl_m_awsize[m*BSLC_AXI_SIZE_W+:BSLC_AXI_SIZE_W]),
          .sl_m_awburst(sl_m_awburst[m*BSLC_AXI_BURST_W+:BSLC_AXI_BURST_W]),
          .sl_m_awlock(sl_m_awlock[m]),
          .sl_m_awcache(sl_m_awcache[m*BSLC_AXI_CACHE_W+:BSLC_AXI_CACHE_W]),
          .sl_m_awprot(sl_m_awprot[m*BSLC_AXI_PROT_W+:BSLC_AXI_PROT_W]),
          .sl_m_awqos(sl_m_awqos[m*BSLC_AXI_QOS_W+:BSLC_AXI_QOS_W]),
          .sl_m_awvalid(sl_m_awvalid[m]),
          .sl_m_awready(sl_m_awready[m]),
          .sl_m_wdata(sl_m_wdata[m*BSLC_AXI_DATA_W+:BSLC_AXI_DATA_W]),
          .sl_m_wstrb(sl_m_wstrb[m*BSLC_AXI_STRB_W+:BSLC_AXI_STRB_W]),
          .sl_m_wlast(sl_m_wlast[m]),
          .sl_m_wvalid(sl_m_wvalid[m]),
          .sl_m_wready(sl_m_wready[m]),
          .sl_m_bid(sl_m_bid[m*BSLC_AXI_MID_W+:BSLC_AXI_MID_W]),
          .sl_m_bresp(sl_m_bresp[m*BSLC_AXI_RESP_W+:BSLC_AXI_RESP_W]),
          .sl_m_bvalid(sl_m_bvalid[m]),
          .sl_m_arid(sl_m_arid[m*BSLC_AXI_MID_W+:BSLC_AXI_MID_W]),
          .sl_m_araddr(sl_m_araddr[m*BSLC_AXI_ADDR_W+:BSLC_AXI_ADDR_W]),
          .sl_m_arlen(sl_m_arlen[m*BSLC_AXI_LEN_W+:BSLC_AXI_LEN_W]),
          .sl_m_arsize(sl_m_arsize[m*BSLC_AXI_SIZE_W+:BSLC_AXI_SIZE_W]),
          .sl_m_arburst(sl_m_arburst[m*BSLC_AXI_BURST_W+:BSLC_AXI_BURST_W]),
          .sl_m_arlock(sl_m_arlock[m]),
          .sl_m_arcache(sl_m_arcache[m*BSLC_AXI_CACHE_W+:BSLC_AXI_CACHE_W]),
          .sl_m_arprot(sl_m_arprot[m*BSLC_AXI_PROT_W+:BSLC_AXI_PROT_W]),
          .sl_m_arqos(sl_m_arqos[m*BSLC_AXI_QOS_W+:BSLC_AXI_QOS_W]),
          .sl_m_arvalid(sl_m_arvalid[m]),
          .sl_m_arready(sl_m_arready[m]),
          .sl_m_rid(sl_m_rid[m*BSLC_AXI_MID_W+:BSLC_AXI_MID_W]),
          .sl_m_rdata(sl_m_rdata[m*BSLC_AXI_DATA_W+:BSLC_AXI_DATA_W]),
          .sl_m_rresp(sl_m_rresp[m*BSLC_AXI_RESP_W+:BSLC_AXI_RESP_W]),
          .sl_m_rlast(sl_m_rlast[m]),
          .sl_m_rvalid(sl_m_rvalid[m]),
          .pt_awaddr(pt_awaddr[m*BSLC_AXI_ADDR_W+:BSLC_AXI_ADDR_W]),
          .pt_awlen(pt_awlen[m*BSLC_AXI_LEN_W+:BSLC_AXI_LEN_W]),
          .pt_awsize(pt_awsize[m*BSLC_AXI_SIZE_W+:BSLC_AXI_SIZE_W]),
          .pt_awburst(pt_awburst[m*BSLC_AXI_BURST_W+:BSLC_AXI_BURST_W]),
          .pt_awlock(pt_awlock[m]),
          .pt_awcache(pt_awcache[m*BSLC_AXI_CACHE_W+:BSLC_AXI_CACHE_W]),
          .pt_awprot(pt_awprot[m*BSLC_AXI_PROT_W+:BSLC_AXI_PROT_W]),
          .pt_awqos(pt_awqos[m*BSLC_AXI_QOS_W+:BSLC_AXI_QOS_W]),
          .pt_awvalid(pt_awvalid[m]),
          .pt_awready(pt_awready[m]),
          .pt_wdata(pt_wdata[m*BSLC_AXI_DATA_W+:BSLC_AXI_DATA_W]),
          .pt_wstrb(pt_wstrb[m*BSLC_AXI_STRB_W+:BSLC_AXI_STRB_W]),
          .pt_wlast(pt_wlast[m]),
          .pt_wvalid(pt_wvalid[m]),
          .pt_wready(pt_wready[m]),
          .pt_bresp(pt_bresp[m*BSLC_AXI_RESP_W+:BSLC_AXI_RESP_W]),
          .pt_bvalid(pt_bvalid[m]),
          .pt_araddr(pt_araddr[m*BSLC_AXI_ADDR_W+:BSLC_AXI_ADDR_W]),
          .pt_arlen(pt_arlen[m*BSLC_AXI_LEN_W+:BSLC_AXI_LEN_W]),
          .pt_arsize(pt_arsize[m*BSLC_AXI_SIZE_W+:BSLC_AXI_SIZE_W]),
          .pt_arburst(pt_arburst[m*BSLC_AXI_BURST_W+:BSLC_AXI_BURST_W]),
          .pt_arlock(pt_arlock[m]),
          .pt_arcache(pt_arcache[m*BSLC_AXI_CACHE_W+:BSLC_AXI_CACHE_W]),
          .pt_arprot(pt_arprot[m*BSLC_AXI_PROT_W+:BSLC_AXI_PROT_W]),
          .pt_arqos(pt_arqos[m*BSLC_AXI_QOS_W+:BSLC_AXI_QOS_W]),
          .pt_arvalid(pt_arvalid[m]),
          .pt_arready(pt_arready[m]),
          .pt_rdata(pt_rdata[m*BSLC_AXI_DATA_W+:BSLC_AXI_DATA_W]),
          .pt_rresp(pt_rresp[m*BSLC_AXI_RESP_W+:BSLC_AXI_RESP_W]),
          .pt_rlast(pt_rlast[m]),
          .pt_rvalid(pt_rvalid[m]),
          .m_axi_awid(m_axi_awid[m*BSLC_AXI_MID_W+:BSLC_AXI_MID_W]),
          .m_axi_awaddr(m_axi_awaddr[m*BSLC_AXI_ADDR_W+:BSLC_AXI_ADDR_W]),
          .m_axi_awlen(m_axi_awlen[m*BSLC_AXI_LEN_W+:BSLC_AXI_LEN_W]),
          .m_axi_awsize(m_axi_awsize[m*BSLC_AXI_SIZE_W+:BSLC_AXI_SIZE_W]),
          .m_axi_awburst(m_axi_awburst[m*BSLC_AXI_BURST_W+:BSLC_AXI_BURST_W]),
          .m_axi_awlock(m_axi_awlock[m]),
          .m_axi_awcache(m_axi_awcache[m*BSLC_AXI_CACHE_W+:BSLC_AXI_CACHE_W]),
          .m_axi_awprot(m_axi_awprot[m*BSLC_AXI_PROT_W+:BSLC_AXI_PROT_W]),
          .m_axi_awqos(m_axi_awqos[m*BSLC_AXI_QOS_W+:BSLC_AXI_QOS_W]),
          .m_axi_awvalid(m_axi_awvalid[m]),
          .m_axi_awready(m_axi_awready[m]),
          .m_axi_wdata(m_axi_wdata[m*BSLC_AXI_DATA_W+:BSLC_AXI_DATA_W]),
          .m_axi_wstrb(m_axi_wstrb[m*BSLC_AXI_STRB_W+:BSLC_AXI_STRB_W]),
          .m_axi_wlast(m_axi_wlast[m]),
          .m_axi_wvalid(m_axi_wvalid[m]),
          .m_axi_wready(m_axi_wready[m]),
          .m_axi_bid(m_axi_bid[m*BSLC_AXI_MID_W+:BSLC_AXI_MID_W]),
          .m_axi_bresp(m_axi_bresp[m*BSLC_AXI_RESP_W+:BSLC_AXI_RESP_W]),
          .m_axi_bvalid(m_axi_bvalid[m]),
          .m_axi_bready(m_axi_bready[m]),
          .m_axi_arid(m_axi_arid[m*BSLC_AXI_MID_W+:BSLC_AXI_MID_W]),
          .m_axi_araddr(m_axi_araddr[m*BSLC_AXI_ADDR_W+:BSLC_AXI_ADDR_W]),
          .m_axi_arlen(m_axi_arlen[m*BSLC_AXI_LEN_W+:BSLC_AXI_LEN_W]),
          .m_axi_arsize(m_axi_arsize[m*BSLC_AXI_SIZE_W+:BSLC_AXI_SIZE_W]),
          .m_axi_arburst(m_axi_arburst[m*BSLC_AXI_BURST_W+:BSLC_AXI_BURST_W]),
          .m_axi_arlock(m_axi_arlock[m]),
          .m_axi_arcache(m_axi_arcache[m*BSLC_AXI_CACHE_W+:BSLC_AXI_CACHE_W]),
          .m_axi_arprot(m_axi_arprot[m*BSLC_AXI_PROT_W+:BSLC_AXI_PROT_W]),
          .m_axi_arqos(m_axi_arqos[m*BSLC_AXI_QOS_W+:BSLC_AXI_QOS_W]),
          .m_axi_arvalid(m_axi_arvalid[m]),
          .m_axi_arready(m_axi_arready[m]),
          .m_axi_rid(m_axi_rid[m*BSLC_AXI_MID_W+:BSLC_AXI_MID_W]),
          .m_axi_rdata(m_axi_rdata[m*BSLC_AXI_DATA_W+:BSLC_AXI_DATA_W]),
          .m_axi_rresp(m_axi_rresp[m*BSLC_AXI_RESP_W+:BSLC_AXI_RESP_W]),
          .m_axi_rlast(m_axi_rlast[m]),
          .m_axi_rvalid(m_axi_rvalid[m]),
          .m_axi_rready(m_axi_rready[m])
      );
    end
  endgenerate

endmodule
