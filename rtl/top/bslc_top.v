// Top level of the four-slice system-level cache.
module bslc_top (
    clk,
    rst_n,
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
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    key_valid,
    key_data,
    key_ready,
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
  `include "bslc_axi.vh"
  `include "bslc_req.vh"
  `include "bslc_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WEIGHT_W = 8;
  localparam PERIOD_W = 16;
  localparam PTR_W = 11;
  localparam CNT_W = 32;
  localparam LOC_W = 16;
  localparam SYN_W = 8;

  input clk;
  input rst_n;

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

  // APB4
  input apb_psel;
  input apb_penable;
  input apb_pwrite;
  input [BSLC_APB_ADDR_W-1:0] apb_paddr;
  input [BSLC_APB_DATA_W-1:0] apb_pwdata;
  input [BSLC_APB_DATA_W/8-1:0] apb_pstrb;
  // Protection attributes are not checked.
  /* verilator lint_off UNUSEDSIGNAL */
  input [2:0] apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output [BSLC_APB_DATA_W-1:0] apb_prdata;
  output apb_pready;
  output apb_pslverr;

  // KEY PORT AND INTERRUPT
  input key_valid;
  input [BSLC_KEY_W-1:0] key_data;
  output key_ready;
  output irq;

  genvar s;

  // RESET
  wire bslc_rst_n;

  bslc_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (bslc_rst_n)
  );

  // CROSSBAR TO SLICE
  wire [BSLC_NUM_SLICES-1:0] xsl_req_valid;
  wire [BSLC_NUM_SLICES*BSLC_REQ_W-1:0] xsl_req;
  wire [BSLC_NUM_SLICES*BSLC_LINE_W-1:0] xsl_wdata;
  wire [BSLC_NUM_SLICES*BSLC_LINE_MASK_W-1:0] xsl_wmask;
  wire [BSLC_NUM_SLICES-1:0] sl_req_credit;
  wire [BSLC_NUM_SLICES-1:0] sl_wd_credit;
  wire [BSLC_NUM_SLICES-1:0] sl_rsp_valid;
  wire [BSLC_NUM_SLICES*BSLC_RSP_W-1:0] sl_rsp_meta;
  wire [BSLC_NUM_SLICES*BSLC_LINE_W-1:0] sl_rsp_data;
  wire [BSLC_NUM_SLICES-1:0] sl_rsp_ready;
  wire [BSLC_NUM_SLICES-1:0] sl_ack_valid;
  wire [BSLC_NUM_SLICES*BSLC_ACK_W-1:0] sl_ack_meta;

  // SLICE MASTERS, SLICE s IN FIELD s
  wire [BSLC_NUM_SLICES*BSLC_AXI_MID_W-1:0] sl_m_awid;
  wire [BSLC_NUM_SLICES*BSLC_AXI_ADDR_W-1:0] sl_m_awaddr;
  wire [BSLC_NUM_SLICES*BSLC_AXI_LEN_W-1:0] sl_m_awlen;
  wire [BSLC_NUM_SLICES*BSLC_AXI_SIZE_W-1:0] sl_m_awsize;
  wire [BSLC_NUM_SLICES*BSLC_AXI_BURST_W-1:0] sl_m_awburst;
  wire [BSLC_NUM_SLICES-1:0] sl_m_awlock;
  wire [BSLC_NUM_SLICES*BSLC_AXI_CACHE_W-1:0] sl_m_awcache;
  wire [BSLC_NUM_SLICES*BSLC_AXI_PROT_W-1:0] sl_m_awprot;
  wire [BSLC_NUM_SLICES*BSLC_AXI_QOS_W-1:0] sl_m_awqos;
  wire [BSLC_NUM_SLICES-1:0] sl_m_awvalid;
  wire [BSLC_NUM_SLICES-1:0] sl_m_awready;
  wire [BSLC_NUM_SLICES*BSLC_AXI_DATA_W-1:0] sl_m_wdata;
  wire [BSLC_NUM_SLICES*BSLC_AXI_STRB_W-1:0] sl_m_wstrb;
  wire [BSLC_NUM_SLICES-1:0] sl_m_wlast;
  wire [BSLC_NUM_SLICES-1:0] sl_m_wvalid;
  wire [BSLC_NUM_SLICES-1:0] sl_m_wready;
  wire [BSLC_NUM_SLICES*BSLC_AXI_MID_W-1:0] sl_m_bid;
  wire [BSLC_NUM_SLICES*BSLC_AXI_RESP_W-1:0] sl_m_bresp;
  wire [BSLC_NUM_SLICES-1:0] sl_m_bvalid;
  wire [BSLC_NUM_SLICES*BSLC_AXI_MID_W-1:0] sl_m_arid;
  wire [BSLC_NUM_SLICES*BSLC_AXI_ADDR_W-1:0] sl_m_araddr;
  wire [BSLC_NUM_SLICES*BSLC_AXI_LEN_W-1:0] sl_m_arlen;
  wire [BSLC_NUM_SLICES*BSLC_AXI_SIZE_W-1:0] sl_m_arsize;
  wire [BSLC_NUM_SLICES*BSLC_AXI_BURST_W-1:0] sl_m_arburst;
  wire [BSLC_NUM_SLICES-1:0] sl_m_arlock;
  wire [BSLC_NUM_SLICES*BSLC_AXI_CACHE_W-1:0] sl_m_arcache;
  wire [BSLC_NUM_SLICES*BSLC_AXI_PROT_W-1:0] sl_m_arprot;
  wire [BSLC_NUM_SLICES*BSLC_AXI_QOS_W-1:0] sl_m_arqos;
  wire [BSLC_NUM_SLICES-1:0] sl_m_arvalid;
  wire [BSLC_NUM_SLICES-1:0] sl_m_arready;
  wire [BSLC_NUM_SLICES*BSLC_AXI_MID_W-1:0] sl_m_rid;
  wire [BSLC_NUM_SLICES*BSLC_AXI_DATA_W-1:0] sl_m_rdata;
  wire [BSLC_NUM_SLICES*BSLC_AXI_RESP_W-1:0] sl_m_rresp;
  wire [BSLC_NUM_SLICES-1:0] sl_m_rlast;
  wire [BSLC_NUM_SLICES-1:0] sl_m_rvalid;

  // KEYS AND CONFIGURATION
  wire kc_key_valid;
  wire kc_key_slot;
  wire [BSLC_KEY_W-1:0] kc_key;
  wire kc_epoch;
  wire kc_trans_active;
  wire [CNT_W-1:0] kc_epoch_count;
  wire kc_epoch_done;
  wire blk_init_done;
  wire [BSLC_NUM_SLICES-1:0] sl_init_done;
  wire cfg_rekey_en;
  wire [PERIOD_W-1:0] cfg_reloc_period;
  wire [BSLC_NUM_SLICES-1:0] cfg_loss_clear;
  wire [BSLC_PARTS*WEIGHT_W-1:0] cfg_part_weight;
  wire [BSLC_PARTS*BSLC_OCC_W-1:0] cfg_part_cap_slice;

  // RELOCATION STATUS, SLICE s IN FIELD s
  wire [BSLC_NUM_SLICES-1:0] sl_reloc_done;
  wire [BSLC_NUM_SLICES*PTR_W-1:0] sl_reloc_ptr;
  wire [BSLC_NUM_SLICES-1:0] sl_loss;

  // MAINTENANCE
  wire mnt_valid;
  wire [1:0] mnt_op;
  wire [1:0] mnt_scope;
  wire [BSLC_PART_W-1:0] mnt_part;
  wire [BSLC_LA_W-1:0] mnt_lo;
  wire [BSLC_LA_W-1:0] mnt_hi;

  wire [BSLC_NUM_SLICES-1:0] sl_mnt_done;
  wire [BSLC_NUM_SLICES-1:0] sl_mnt_wb_err;

  // Slice outputs that the block does not use. Downstream R and B are always
  // accepted by the merge, and the busy flags are read only by the testbench.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BSLC_NUM_SLICES-1:0] sl_reloc_busy;
  wire [BSLC_NUM_SLICES-1:0] sl_m_rready;
  wire [BSLC_NUM_SLICES-1:0] sl_m_bready;
  /* verilator lint_on UNUSEDSIGNAL */

  // SLICE EVENTS, SLICE s IN FIELD s
  wire [BSLC_NUM_SLICES-1:0] ev_hit_valid;
  wire [BSLC_NUM_SLICES*BSLC_PART_W-1:0] ev_hit_part;
  wire [BSLC_NUM_SLICES-1:0] ev_miss_valid;
  wire [BSLC_NUM_SLICES*BSLC_PART_W-1:0] ev_miss_part;
  wire [BSLC_NUM_SLICES*BSLC_PARTS*BSLC_OCC_W-1:0] occ;
  wire [BSLC_NUM_SLICES-1:0] ev_tecc_valid;
  wire [BSLC_NUM_SLICES-1:0] ev_tecc_uncorr;
  wire [BSLC_NUM_SLICES*2-1:0] ev_tecc_array;
  wire [BSLC_NUM_SLICES*LOC_W-1:0] ev_tecc_loc;
  wire [BSLC_NUM_SLICES-1:0] ev_tecc_line_valid;
  wire [BSLC_NUM_SLICES*BSLC_LA_W-1:0] ev_tecc_line;
  wire [BSLC_NUM_SLICES*SYN_W-1:0] ev_tecc_syndrome;
  wire [BSLC_NUM_SLICES-1:0] ev_decc_valid;
  wire [BSLC_NUM_SLICES-1:0] ev_decc_uncorr;
  wire [BSLC_NUM_SLICES*2-1:0] ev_decc_array;
  wire [BSLC_NUM_SLICES*LOC_W-1:0] ev_decc_loc;
  wire [BSLC_NUM_SLICES-1:0] ev_decc_line_valid;
  wire [BSLC_NUM_SLICES*BSLC_LA_W-1:0] ev_decc_line;
  wire [BSLC_NUM_SLICES*SYN_W-1:0] ev_decc_syndrome;
  wire [BSLC_NUM_SLICES-1:0] ev_decc_refetch;
  wire [BSLC_NUM_SLICES-1:0] ev_refetch_err;
  wire [BSLC_NUM_SLICES-1:0] ev_wb_err;
  wire [BSLC_NUM_SLICES-1:0] ev_poison_ovf;
  wire [BSLC_NUM_SLICES-1:0] ev_fill_loss;

  // INTERCONNECT
  bslc_fabric u_fabric (
      .clk(clk),
      .rst_n(bslc_rst_n),
      .blk_init_done(blk_init_done),
      .cfg_part_weight(cfg_part_weight),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_awqos(s_axi_awqos),
      .s_axi_awuser(s_axi_awuser),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock(s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_arqos(s_axi_arqos),
      .s_axi_aruser(s_axi_aruser),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .xsl_req_valid(xsl_req_valid),
      .xsl_req(xsl_req),
      .xsl_wdata(xsl_wdata),
      .xsl_wmask(xsl_wmask),
      .sl_req_credit(sl_req_credit),
      .sl_wd_credit(sl_wd_credit),
      .sl_rsp_valid(sl_rsp_valid),
      .sl_rsp_meta(sl_rsp_meta),
      .sl_rsp_data(sl_rsp_data),
      .sl_rsp_ready(sl_rsp_ready),
      .sl_ack_valid(sl_ack_valid),
      .sl_ack_meta(sl_ack_meta),
      .sl_m_awid(sl_m_awid),
      .sl_m_awaddr(sl_m_awaddr),
      .sl_m_awlen(sl_m_awlen),
      .sl_m_awsize(sl_m_awsize),
      .sl_m_awburst(sl_m_awburst),
      .sl_m_awlock(sl_m_awlock),
      .sl_m_awcache(sl_m_awcache),
      .sl_m_awprot(sl_m_awprot),
      .sl_m_awqos(sl_m_awqos),
      .sl_m_awvalid(sl_m_awvalid),
      .sl_m_awready(sl_m_awready),
      .sl_m_wdata(sl_m_wdata),
      .sl_m_wstrb(sl_m_wstrb),
      .sl_m_wlast(sl_m_wlast),
      .sl_m_wvalid(sl_m_wvalid),
      .sl_m_wready(sl_m_wready),
      .sl_m_bid(sl_m_bid),
      .sl_m_bresp(sl_m_bresp),
      .sl_m_bvalid(sl_m_bvalid),
      .sl_m_arid(sl_m_arid),
      .sl_m_araddr(sl_m_araddr),
      .sl_m_arlen(sl_m_arlen),
      .sl_m_arsize(sl_m_arsize),
      .sl_m_arburst(sl_m_arburst),
      .sl_m_arlock(sl_m_arlock),
      .sl_m_arcache(sl_m_arcache),
      .sl_m_arprot(sl_m_arprot),
      .sl_m_arqos(sl_m_arqos),
      .sl_m_arvalid(sl_m_arvalid),
      .sl_m_arready(sl_m_arready),
      .sl_m_rid(sl_m_rid),
      .sl_m_rdata(sl_m_rdata),
      .sl_m_rresp(sl_m_rresp),
      .sl_m_rlast(sl_m_rlast),
      .sl_m_rvalid(sl_m_rvalid)
  );

  // SLICES
  generate
    for (s = 0; s < BSLC_NUM_SLICES; s = s + 1) begin : g_slice
      bslc_slice #(
          .SLICE      (s),
          .BUILD      (BUILD),
          .ROWS       (ROWS),
          .MSHRS      (MSHRS),
          .WBTS       (WBTS),
          .RETRY_DEPTH(RETRY_DEPTH)
      ) u_slice (
          .clk(clk),
          .rst_n(bslc_rst_n),
          .blk_init_done(blk_init_done),
          .xsl_req_valid(xsl_req_valid[s]),
          .xsl_req(xsl_req[s*BSLC_REQ_W+:BSLC_REQ_W]),
          .xsl_wdata(xsl_wdata[s*BSLC_LINE_W+:BSLC_LINE_W]),
          .xsl_wmask(xsl_wmask[s*BSLC_LINE_MASK_W+:BSLC_LINE_MASK_W]),
          .sl_req_credit(sl_req_credit[s]),
          .sl_wd_credit(sl_wd_credit[s]),
          .sl_rsp_valid(sl_rsp_valid[s]),
          .sl_rsp_meta(sl_rsp_meta[s*BSLC_RSP_W+:BSLC_RSP_W]),
          .sl_rsp_data(sl_rsp_data[s*BSLC_LINE_W+:BSLC_LINE_W]),
          .sl_rsp_ready(sl_rsp_ready[s]),
          .sl_ack_valid(sl_ack_valid[s]),
          .sl_ack_meta(sl_ack_meta[s*BSLC_ACK_W+:BSLC_ACK_W]),
          .sl_m_awid(sl_m_awid[s*BSLC_AXI_MID_W+:BSLC_AXI_MID_W]),
          .sl_m_awaddr(sl_m_awaddr[s*BSLC_AXI_ADDR_W+:BSLC_AXI_ADDR_W]),
          .sl_m_awlen(sl_m_awlen[s*BSLC_AXI_LEN_W+:BSLC_AXI_LEN_W]),
          .sl_m_awsize(sl_m_awsize[s*BSLC_AXI_SIZE_W+:BSLC_AXI_SIZE_W]),
          .sl_m_awburst(sl_m_awburst[s*BSLC_AXI_BURST_W+:BSLC_AXI_BURST_W]),
          .sl_m_awlock(sl_m_awlock[s]),
          .sl_m_awcache(sl_m_awcache[s*BSLC_AXI_CACHE_W+:BSLC_AXI_CACHE_W]),
          .sl_m_awprot(sl_m_awprot[s*BSLC_AXI_PROT_W+:BSLC_AXI_PROT_W]),
          .sl_m_awqos(sl_m_awqos[s*BSLC_AXI_QOS_W+:BSLC_AXI_QOS_W]),
          .sl_m_awvalid(sl_m_awvalid[s]),
          .sl_m_awready(sl_m_awready[s]),
          .sl_m_wdata(sl_m_wdata[s*BSLC_AXI_DATA_W+:BSLC_AXI_DATA_W]),
          .sl_m_wstrb(sl_m_wstrb[s*BSLC_AXI_STRB_W+:BSLC_AXI_STRB_W]),
          .sl_m_wlast(sl_m_wlast[s]),
          .sl_m_wvalid(sl_m_wvalid[s]),
          .sl_m_wready(sl_m_wready[s]),
          .sl_m_bid(sl_m_bid[s*BSLC_AXI_MID_W+:BSLC_AXI_MID_W]),
          .sl_m_bresp(sl_m_bresp[s*BSLC_AXI_RESP_W+:BSLC_AXI_RESP_W]),
          .sl_m_bvalid(sl_m_bvalid[s]),
          .sl_m_arid(sl_m_arid[s*BSLC_AXI_MID_W+:BSLC_AXI_MID_W]),
          .sl_m_araddr(sl_m_araddr[s*BSLC_AXI_ADDR_W+:BSLC_AXI_ADDR_W]),
          .sl_m_arlen(sl_m_arlen[s*BSLC_AXI_LEN_W+:BSLC_AXI_LEN_W]),
          .sl_m_arsize(sl_m_arsize[s*BSLC_AXI_SIZE_W+:BSLC_AXI_SIZE_W]),
          .sl_m_arburst(sl_m_arburst[s*BSLC_AXI_BURST_W+:BSLC_AXI_BURST_W]),
          .sl_m_arlock(sl_m_arlock[s]),
          .sl_m_arcache(sl_m_arcache[s*BSLC_AXI_CACHE_W+:BSLC_AXI_CACHE_W]),
          .sl_m_arprot(sl_m_arprot[s*BSLC_AXI_PROT_W+:BSLC_AXI_PROT_W]),
          .sl_m_arqos(sl_m_arqos[s*BSLC_AXI_QOS_W+:BSLC_AXI_QOS_W]),
          .sl_m_arvalid(sl_m_arvalid[s]),
          .sl_m_arready(sl_m_arready[s]),
          .sl_m_rid(sl_m_rid[s*BSLC_AXI_MID_W+:BSLC_AXI_MID_W]),
          .sl_m_rdata(sl_m_rdata[s*BSLC_AXI_DATA_W+:BSLC_AXI_DATA_W]),
          .sl_m_rresp(sl_m_rresp[s*BSLC_AXI_RESP_W+:BSLC_AXI_RESP_W]),
          .sl_m_rlast(sl_m_rlast[s]),
          .sl_m_rvalid(sl_m_rvalid[s]),
          .sl_m_rready(sl_m_rready[s]),
          .sl_m_bready(sl_m_bready[s]),
          .kc_key_valid(kc_key_valid),
          .kc_key_slot(kc_key_slot),
          .kc_key(kc_key),
          .kc_epoch(kc_epoch),
          .kc_trans_active(kc_trans_active),
          .sl_init_done(sl_init_done[s]),
          .sl_reloc_done(sl_reloc_done[s]),
          .sl_reloc_ptr(sl_reloc_ptr[s*PTR_W+:PTR_W]),
          .sl_reloc_busy(sl_reloc_busy[s]),
          .sl_loss(sl_loss[s]),
          .cfg_rekey_en(cfg_rekey_en),
          .cfg_reloc_period(cfg_reloc_period),
          .cfg_part_cap_slice(cfg_part_cap_slice),
          .cfg_loss_clear(cfg_loss_clear[s]),
          .ev_hit_valid(ev_hit_valid[s]),
          .ev_hit_part(ev_hit_part[s*BSLC_PART_W+:BSLC_PART_W]),
          .ev_miss_valid(ev_miss_valid[s]),
          .ev_miss_part(ev_miss_part[s*BSLC_PART_W+:BSLC_PART_W]),
          .occ(occ[s*BSLC_PARTS*BSLC_OCC_W+:BSLC_PARTS*BSLC_OCC_W]),
          .ev_tecc_valid(ev_tecc_valid[s]),
          .ev_tecc_uncorr(ev_tecc_uncorr[s]),
          .ev_tecc_array(ev_tecc_array[s*2+:2]),
          .ev_tecc_loc(ev_tecc_loc[s*LOC_W+:LOC_W]),
          .ev_tecc_line_valid(ev_tecc_line_valid[s]),
          .ev_tecc_line(ev_tecc_line[s*BSLC_LA_W+:BSLC_LA_W]),
          .ev_tecc_syndrome(ev_tecc_syndrome[s*SYN_W+:SYN_W]),
          .ev_decc_valid(ev_decc_valid[s]),
          .ev_decc_uncorr(ev_decc_uncorr[s]),
          .ev_decc_array(ev_decc_array[s*2+:2]),
          .ev_decc_loc(ev_decc_loc[s*LOC_W+:LOC_W]),
          .ev_decc_line_valid(ev_decc_line_valid[s]),
          .ev_decc_line(ev_decc_line[s*BSLC_LA_W+:BSLC_LA_W]),
          .ev_decc_syndrome(ev_decc_syndrome[s*SYN_W+:SYN_W]),
          .ev_decc_refetch(ev_decc_refetch[s]),
          .ev_refetch_err(ev_refetch_err[s]),
          .ev_wb_err(ev_wb_err[s]),
          .ev_poison_ovf(ev_poison_ovf[s]),
          .ev_fill_loss(ev_fill_loss[s]),
          .mnt_valid(mnt_valid),
          .mnt_op(mnt_op),
          .mnt_scope(mnt_scope),
          .mnt_part(mnt_part),
          .mnt_lo(mnt_lo),
          .mnt_hi(mnt_hi),
          .sl_mnt_done(sl_mnt_done[s]),
          .sl_mnt_wb_err(sl_mnt_wb_err[s])
      );
    end
  endgenerate

  // KEY CONTROL
  bslc_keyctl u_keyctl (
      .clk            (clk),
      .rst_n          (bslc_rst_n),
      .key_valid      (key_valid),
      .key_data       (key_data),
      .key_ready      (key_ready),
      .cfg_rekey_en   (cfg_rekey_en),
      .sl_init_done   (sl_init_done),
      .sl_reloc_done  (sl_reloc_done),
      .kc_key_valid   (kc_key_valid),
      .kc_key_slot    (kc_key_slot),
      .kc_key         (kc_key),
      .kc_epoch       (kc_epoch),
      .kc_trans_active(kc_trans_active),
      .kc_epoch_count (kc_epoch_count),
      .kc_epoch_done  (kc_epoch_done),
      .blk_init_done  (blk_init_done)
  );

  // REGISTERS
  bslc_regs #(
      .BUILD      (BUILD),
      .ROWS       (ROWS),
      .MSHRS      (MSHRS),
      .WBTS       (WBTS),
      .RETRY_DEPTH(RETRY_DEPTH)
  ) u_regs (
      .clk(clk),
      .rst_n(bslc_rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .blk_init_done(blk_init_done),
      .kc_epoch(kc_epoch),
      .key_ready(key_ready),
      .st_transition(kc_trans_active),
      .st_epoch_count(kc_epoch_count),
      .st_epoch_done(kc_epoch_done),
      .sl_reloc_ptr(sl_reloc_ptr),
      .sl_loss(sl_loss),
      .sl_mnt_done(sl_mnt_done),
      .sl_mnt_wb_err(sl_mnt_wb_err),
      .ev_hit_valid(ev_hit_valid),
      .ev_hit_part(ev_hit_part),
      .ev_miss_valid(ev_miss_valid),
      .ev_miss_part(ev_miss_part),
      .occ(occ),
      .ev_tecc_valid(ev_tecc_valid),
      .ev_tecc_uncorr(ev_tecc_uncorr),
      .ev_tecc_array(ev_tecc_array),
      .ev_tecc_loc(ev_tecc_loc),
      .ev_tecc_line_valid(ev_tecc_line_valid),
      .ev_tecc_line(ev_tecc_line),
      .ev_tecc_syndrome(ev_tecc_syndrome),
      .ev_decc_valid(ev_decc_valid),
      .ev_decc_uncorr(ev_decc_uncorr),
      .ev_decc_array(ev_decc_array),
      .ev_decc_loc(ev_decc_loc),
      .ev_decc_line_valid(ev_decc_line_valid),
      .ev_decc_line(ev_decc_line),
      .ev_decc_syndrome(ev_decc_syndrome),
      .ev_decc_refetch(ev_decc_refetch),
      .ev_refetch_err(ev_refetch_err),
      .ev_wb_err(ev_wb_err),
      .ev_poison_ovf(ev_poison_ovf),
      .ev_fill_loss(ev_fill_loss),
      .cfg_rekey_en(cfg_rekey_en),
      .cfg_reloc_period(cfg_reloc_period),
      .cfg_part_weight(cfg_part_weight),
      .cfg_part_cap_slice(cfg_part_cap_slice),
      .cfg_loss_clear(cfg_loss_clear),
      .mnt_valid(mnt_valid),
      .mnt_op(mnt_op),
      .mnt_scope(mnt_scope),
      .mnt_part(mnt_part),
      .mnt_lo(mnt_lo),
      .mnt_hi(mnt_hi),
      .irq(irq)
  );

endmodule
