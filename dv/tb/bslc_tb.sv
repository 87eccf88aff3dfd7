// The file list of a build defines BSLC_TB_BUILD, so the same tops serve both.
`ifndef BSLC_TB_BUILD
`define BSLC_TB_BUILD 0
`endif

module bslc_tb #(
    parameter int ROWS  = 1024,
    parameter int MSHRS = 64,
    parameter int WBTS  = 64,
    parameter int BUILD = `BSLC_TB_BUILD
);
  import bslc_tb_pkg::*;

  localparam int ROW_W = $clog2(ROWS);
  localparam int DATA_DEPTH = BANKS * ROWS;
  localparam int TAG_BANKS = BUILD == 1 ? DEC_BANKS : BANKS;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

`ifdef VERILATOR
  // The random start values of a Verilator run are set without an event. When
  // the synchronized reset of the block starts low, the falling edge of rst_n
  // does not reach the flops behind it, and they keep their start values up
  // to the first clock edge, where silicon holds them in reset by the level.
  // The assertions are therefore off for that first edge. The clock itself
  // can fall at time zero, so the wait is for the first rise.
  initial begin
    $assertoff;
    @(posedge clk);
    @(negedge clk);
    $asserton;
  end
`endif

  // UPSTREAM PORTS
  logic [4*8-1:0] s_axi_awid;
  logic [4*40-1:0] s_axi_awaddr;
  logic [4*8-1:0] s_axi_awlen;
  logic [4*3-1:0] s_axi_awsize;
  logic [4*2-1:0] s_axi_awburst;
  logic [3:0] s_axi_awlock;
  logic [4*4-1:0] s_axi_awcache;
  logic [4*3-1:0] s_axi_awprot;
  logic [4*4-1:0] s_axi_awqos;
  logic [4*4-1:0] s_axi_awuser;
  logic [3:0] s_axi_awvalid;
  logic [3:0] s_axi_awready;
  logic [4*256-1:0] s_axi_wdata;
  logic [4*32-1:0] s_axi_wstrb;
  logic [3:0] s_axi_wlast;
  logic [3:0] s_axi_wvalid;
  logic [3:0] s_axi_wready;
  logic [4*8-1:0] s_axi_bid;
  logic [4*2-1:0] s_axi_bresp;
  logic [3:0] s_axi_bvalid;
  logic [3:0] s_axi_bready;
  logic [4*8-1:0] s_axi_arid;
  logic [4*40-1:0] s_axi_araddr;
  logic [4*8-1:0] s_axi_arlen;
  logic [4*3-1:0] s_axi_arsize;
  logic [4*2-1:0] s_axi_arburst;
  logic [3:0] s_axi_arlock;
  logic [4*4-1:0] s_axi_arcache;
  logic [4*3-1:0] s_axi_arprot;
  logic [4*4-1:0] s_axi_arqos;
  logic [4*4-1:0] s_axi_aruser;
  logic [3:0] s_axi_arvalid;
  logic [3:0] s_axi_arready;
  logic [4*8-1:0] s_axi_rid;
  logic [4*256-1:0] s_axi_rdata;
  logic [4*2-1:0] s_axi_rresp;
  logic [3:0] s_axi_rlast;
  logic [3:0] s_axi_rvalid;
  logic [3:0] s_axi_rready;

  // DOWNSTREAM PORTS
  logic [4*8-1:0] m_axi_awid;
  logic [4*40-1:0] m_axi_awaddr;
  logic [4*8-1:0] m_axi_awlen;
  logic [4*3-1:0] m_axi_awsize;
  logic [4*2-1:0] m_axi_awburst;
  logic [3:0] m_axi_awlock;
  logic [4*4-1:0] m_axi_awcache;
  logic [4*3-1:0] m_axi_awprot;
  logic [4*4-1:0] m_axi_awqos;
  logic [3:0] m_axi_awvalid;
  logic [3:0] m_axi_awready;
  logic [4*256-1:0] m_axi_wdata;
  logic [4*32-1:0] m_axi_wstrb;
  logic [3:0] m_axi_wlast;
  logic [3:0] m_axi_wvalid;
  logic [3:0] m_axi_wready;
  logic [4*8-1:0] m_axi_bid;
  logic [4*2-1:0] m_axi_bresp;
  logic [3:0] m_axi_bvalid;
  logic [3:0] m_axi_bready;
  logic [4*8-1:0] m_axi_arid;
  logic [4*40-1:0] m_axi_araddr;
  logic [4*8-1:0] m_axi_arlen;
  logic [4*3-1:0] m_axi_arsize;
  logic [4*2-1:0] m_axi_arburst;
  logic [3:0] m_axi_arlock;
  logic [4*4-1:0] m_axi_arcache;
  logic [4*3-1:0] m_axi_arprot;
  logic [4*4-1:0] m_axi_arqos;
  logic [3:0] m_axi_arvalid;
  logic [3:0] m_axi_arready;
  logic [4*8-1:0] m_axi_rid;
  logic [4*256-1:0] m_axi_rdata;
  logic [4*2-1:0] m_axi_rresp;
  logic [3:0] m_axi_rlast;
  logic [3:0] m_axi_rvalid;
  logic [3:0] m_axi_rready;

  // APB, KEY, INTERRUPT
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic key_valid;
  logic [127:0] key_data;
  logic key_ready;
  logic irq;

  always @(posedge clk) begin
    bit handshake;
    bit stalled;
    handshake = |(s_axi_rvalid & s_axi_rready) || |(s_axi_bvalid & s_axi_bready) ||
                |(m_axi_arvalid & m_axi_arready) || |(m_axi_awvalid & m_axi_awready) ||
                |(m_axi_wvalid & m_axi_wready) || |(m_axi_rvalid & m_axi_rready) ||
                |(m_axi_bvalid & m_axi_bready);
    stalled = |(s_axi_rvalid & ~s_axi_rready) || |(s_axi_bvalid & ~s_axi_bready);
    cycle = cycle + 1;
    model_tick(handshake, stalled, s_axi_wvalid);
  end

  bslc_top #(
      .BUILD(BUILD),
      .ROWS (ROWS),
      .MSHRS(MSHRS),
      .WBTS (WBTS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock (s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot (s_axi_awprot),
      .s_axi_awqos  (s_axi_awqos),
      .s_axi_awuser (s_axi_awuser),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock (s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot (s_axi_arprot),
      .s_axi_arqos  (s_axi_arqos),
      .s_axi_aruser (s_axi_aruser),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_paddr    (apb_paddr),
      .apb_pwdata   (apb_pwdata),
      .apb_pstrb    (apb_pstrb),
      .apb_pprot    (apb_pprot),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr),
      .key_valid    (key_valid),
      .key_data     (key_data),
      .key_ready    (key_ready),
      .irq          (irq)
  );

  // BUS-FUNCTIONAL MODELS
  genvar gp;
  for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_mst
    bslc_axi_mst_bfm #(
        .PORT(gp)
    ) u_mst (
        .clk    (clk),
        .rst_n  (rst_n),
        .awid   (s_axi_awid[8*gp+:8]),
        .awaddr (s_axi_awaddr[40*gp+:40]),
        .awlen  (s_axi_awlen[8*gp+:8]),
        .awsize (s_axi_awsize[3*gp+:3]),
        .awburst(s_axi_awburst[2*gp+:2]),
        .awlock (s_axi_awlock[gp]),
        .awcache(s_axi_awcache[4*gp+:4]),
        .awprot (s_axi_awprot[3*gp+:3]),
        .awqos  (s_axi_awqos[4*gp+:4]),
        .awuser (s_axi_awuser[4*gp+:4]),
        .awvalid(s_axi_awvalid[gp]),
        .awready(s_axi_awready[gp]),
        .wdata  (s_axi_wdata[256*gp+:256]),
        .wstrb  (s_axi_wstrb[32*gp+:32]),
        .wlast  (s_axi_wlast[gp]),
        .wvalid (s_axi_wvalid[gp]),
        .wready (s_axi_wready[gp]),
        .bid    (s_axi_bid[8*gp+:8]),
        .bresp  (s_axi_bresp[2*gp+:2]),
        .bvalid (s_axi_bvalid[gp]),
        .bready (s_axi_bready[gp]),
        .arid   (s_axi_arid[8*gp+:8]),
        .araddr (s_axi_araddr[40*gp+:40]),
        .arlen  (s_axi_arlen[8*gp+:8]),
        .arsize (s_axi_arsize[3*gp+:3]),
        .arburst(s_axi_arburst[2*gp+:2]),
        .arlock (s_axi_arlock[gp]),
        .arcache(s_axi_arcache[4*gp+:4]),
        .arprot (s_axi_arprot[3*gp+:3]),
        .arqos  (s_axi_arqos[4*gp+:4]),
        .aruser (s_axi_aruser[4*gp+:4]),
        .arvalid(s_axi_arvalid[gp]),
        .arready(s_axi_arready[gp]),
        .rid    (s_axi_rid[8*gp+:8]),
        .rdata  (s_axi_rdata[256*gp+:256]),
        .rresp  (s_axi_rresp[2*gp+:2]),
        .rlast  (s_axi_rlast[gp]),
        .rvalid (s_axi_rvalid[gp]),
        .rready (s_axi_rready[gp])
    );

    bslc_axi_mem_bfm #(
        .PORT (gp),
        .MSHRS(MSHRS),
        .WBTS (WBTS)
    ) u_mem (
        .clk    (clk),
        .rst_n  (rst_n),
        .awid   (m_axi_awid[8*gp+:8]),
        .awaddr (m_axi_awaddr[40*gp+:40]),
        .awlen  (m_axi_awlen[8*gp+:8]),
        .awsize (m_axi_awsize[3*gp+:3]),
        .awburst(m_axi_awburst[2*gp+:2]),
        .awlock (m_axi_awlock[gp]),
        .awcache(m_axi_awcache[4*gp+:4]),
        .awprot (m_axi_awprot[3*gp+:3]),
        .awqos  (m_axi_awqos[4*gp+:4]),
        .awvalid(m_axi_awvalid[gp]),
        .awready(m_axi_awready[gp]),
        .wdata  (m_axi_wdata[256*gp+:256]),
        .wstrb  (m_axi_wstrb[32*gp+:32]),
        .wlast  (m_axi_wlast[gp]),
        .wvalid (m_axi_wvalid[gp]),
        .wready (m_axi_wready[gp]),
        .bid    (m_axi_bid[8*gp+:8]),
        .bresp  (m_axi_bresp[2*gp+:2]),
        .bvalid (m_axi_bvalid[gp]),
        .bready (m_axi_bready[gp]),
        .arid   (m_axi_arid[8*gp+:8]),
        .araddr (m_axi_araddr[40*gp+:40]),
        .arlen  (m_axi_arlen[8*gp+:8]),
        .arsize (m_axi_arsize[3*gp+:3]),
        .arburst(m_axi_arburst[2*gp+:2]),
        .arlock (m_axi_arlock[gp]),
        .arcache(m_axi_arcache[4*gp+:4]),
        .arprot (m_axi_arprot[3*gp+:3]),
        .arqos  (m_axi_arqos[4*gp+:4]),
        .arvalid(m_axi_arvalid[gp]),
        .arready(m_axi_arready[gp]),
        .rid    (m_axi_rid[8*gp+:8]),
        .rdata  (m_axi_rdata[256*gp+:256]),
        .rresp  (m_axi_rresp[2*gp+:2]),
        .rlast  (m_axi_rlast[gp]),
        .rvalid (m_axi_rvalid[gp]),
        .rready (m_axi_rready[gp])
    );
  end

  bslc_apb_bfm u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (apb_psel),
      .penable(apb_penable),
      .pwrite (apb_pwrite),
      .paddr  (apb_paddr),
      .pwdata (apb_pwdata),
      .pstrb  (apb_pstrb),
      .pprot  (apb_pprot),
      .prdata (apb_prdata),
      .pready (apb_pready),
      .pslverr(apb_pslverr)
  );

  bslc_key_bfm u_key (
      .clk      (clk),
      .rst_n    (rst_n),
      .key_valid(key_valid),
      .key_data (key_data),
      .key_ready(key_ready)
  );

  string test_name;

  // TEST-VISIBLE TRANSITION STATE
  logic tap_epoch;
  logic tap_trans;
  logic [10:0] tap_ptr [SLICES];
  logic [SLICES-1:0] tap_busy;

`ifndef BSLC_TB_NETLIST
  assign tap_epoch = u_dut.kc_epoch;
  assign tap_trans = u_dut.kc_trans_active;
  for (gp = 0; gp < SLICES; gp = gp + 1) begin : g_tap
    assign tap_ptr[gp]  = u_dut.g_slice[gp].u_slice.sl_reloc_ptr;
    assign tap_busy[gp] = u_dut.g_slice[gp].u_slice.sl_reloc_busy;
  end
`endif

  // ARRAY BACKDOOR
  // Every bank and column gets its own block because a hierarchical name
  // cannot take a variable generate index.
  typedef struct {
    int slice;
    int array;          // 0 tag, 1 data beat 0, 2 data beat 1, 3 reverse pointer
    int index;
    bit [287:0] orig;
    bit [287:0] mask;
  } flip_t;

  // loop bounds in variables keep Verilator from unrolling the array walks
  int loop_rows = ROWS;
  int loop_depth = DATA_DEPTH;
  int loop_banks = TAG_BANKS;
  int loop_slices = SLICES;

  tag_word_t tag_img [SLICES][TAG_BANKS][ROWS];
  bit [287:0] col_img [SLICES][2][DATA_DEPTH];
  rp_word_t rp_img [SLICES][DATA_DEPTH];   // decoupled build only
  event snap_ev;
  event poke_ev;
  event scramble_ev;
  int poke_slice;
  int poke_array;
  int poke_index;
  bit [287:0] poke_mask;
  bit [287:0] poke_orig;
  bit poke_set;               // write poke_value instead of flipping poke_mask
  bit [287:0] poke_value;
  flip_t flips [$];

  // Tag rows of one slice sampled every cycle, each change logged with its cycle.
  typedef struct {
    longint unsigned t;
    int bank;
    int row;
    tag_word_t word;
  } tag_event_t;
  int watch_slice = -1;
  int watch_rows [2];
  logic [TE_WORD_DEC_W-1:0] watch_last [TAG_BANKS][2];
  tag_event_t tag_events [$];

  // A netlist has no behavioral arrays to reach, so the gate-level run leaves
  // the backdoor out and fails any test that uses it. The check sits in the
  // tasks because a new process would change the random draws of the others.
`ifndef BSLC_TB_NETLIST
  genvar gs;
  genvar gb;
  for (gs = 0; gs < SLICES; gs = gs + 1) begin : g_bd
    for (gb = 0; gb < TAG_BANKS; gb = gb + 1) begin : g_bank
      always @(snap_ev) begin
        for (int r = 0; r < loop_rows; r++)
          tag_img[gs][gb][r] = tag_word_t'(u_dut.g_slice[gs].u_slice.u_sctl.g_bank[gb].u_tag_ram.mem[r]);
      end
      always @(poke_ev) begin
        if (poke_slice == gs && poke_array == 0 && poke_index / ROWS == gb) begin
          poke_orig = 288'(u_dut.g_slice[gs].u_slice.u_sctl.g_bank[gb].u_tag_ram.mem[poke_index%ROWS]);
          u_dut.g_slice[gs].u_slice.u_sctl.g_bank[gb].u_tag_ram.mem[poke_index%ROWS] =
              poke_set ? poke_value[TE_WORD_DEC_W-1:0] : poke_orig[TE_WORD_DEC_W-1:0] ^
                                                          poke_mask[TE_WORD_DEC_W-1:0];
        end
      end
      always @(scramble_ev) begin
        for (int r = 0; r < loop_rows; r++)
          u_dut.g_slice[gs].u_slice.u_sctl.g_bank[gb].u_tag_ram.mem[r] = {$urandom, $urandom};
      end
      always @(posedge clk) begin
        if (watch_slice == gs) begin
          foreach (watch_rows[i]) begin
            tag_word_t word;
            tag_event_t e;
            word = tag_word_t'(u_dut.g_slice[gs].u_slice.u_sctl.g_bank[gb].u_tag_ram.mem[watch_rows[i]]);
            if (watch_last[gb][i] !== word) begin
              e.t = cycle;
              e.bank = gb;
              e.row = watch_rows[i];
              e.word = word;
              tag_events.push_back(e);
              watch_last[gb][i] = word;
            end
          end
        end
      end
    end
    always @(snap_ev) begin
      for (int d = 0; d < loop_depth; d++) begin
        col_img[gs][0][d] = u_dut.g_slice[gs].u_slice.u_sdat.u_data_ram0.mem[d];
        col_img[gs][1][d] = u_dut.g_slice[gs].u_slice.u_sdat.u_data_ram1.mem[d];
      end
    end
    always @(poke_ev) begin
      if (poke_slice == gs && poke_array == 1) begin
        poke_orig = u_dut.g_slice[gs].u_slice.u_sdat.u_data_ram0.mem[poke_index];
        u_dut.g_slice[gs].u_slice.u_sdat.u_data_ram0.mem[poke_index] = poke_orig ^ poke_mask;
      end
      if (poke_slice == gs && poke_array == 2) begin
        poke_orig = u_dut.g_slice[gs].u_slice.u_sdat.u_data_ram1.mem[poke_index];
        u_dut.g_slice[gs].u_slice.u_sdat.u_data_ram1.mem[poke_index] = poke_orig ^ poke_mask;
      end
    end
    always @(scramble_ev) begin
      for (int d = 0; d < loop_depth; d++) begin
        u_dut.g_slice[gs].u_slice.u_sdat.u_data_ram0.mem[d] = {9{$urandom}};
        u_dut.g_slice[gs].u_slice.u_sdat.u_data_ram1.mem[d] = {9{$urandom}};
      end
    end

    // reverse pointers exist only in the decoupled build
    // Guard the block by the file list's define as well, because Verilator
    // resolves these references before it drops the generate branch.
`ifdef BSLC_DECOUPLED
    if (BUILD == 1) begin : g_rptr
      always @(snap_ev) begin
        for (int d = 0; d < loop_depth; d++)
          rp_img[gs][d] = rp_word_t'(u_dut.g_slice[gs].u_slice.u_sctl.u_rptr_ram.mem[d]);
      end
      always @(poke_ev) begin
        if (poke_slice == gs && poke_array == 3) begin
          poke_orig = 288'(u_dut.g_slice[gs].u_slice.u_sctl.u_rptr_ram.mem[poke_index]);
          u_dut.g_slice[gs].u_slice.u_sctl.u_rptr_ram.mem[poke_index] =
              poke_set ? poke_value[RP_WORD_W-1:0] : poke_orig[RP_WORD_W-1:0] ^
                                                     poke_mask[RP_WORD_W-1:0];
        end
      end
      always @(scramble_ev) begin
        for (int d = 0; d < loop_depth; d++)
          u_dut.g_slice[gs].u_slice.u_sctl.u_rptr_ram.mem[d] = $urandom;
      end
    end
`endif
  end
`endif

  task automatic snapshot();
    @(negedge clk);
`ifdef BSLC_TB_NETLIST
    fail("the array backdoor is left out on the netlist");
`endif
    ->snap_ev;
    #1;
  endtask

  // flip bits of one stored word, keeping a record for the residency walk
  task automatic flip_bits(int slice, int array, int index, bit [287:0] mask);
    flip_t f;
    @(negedge clk);
`ifdef BSLC_TB_NETLIST
    fail("the array backdoor is left out on the netlist");
`endif
    poke_slice = slice;
    poke_array = array;
    poke_index = index;
    poke_mask = mask;
    ->poke_ev;
    #1;
    f.slice = slice;
    f.array = array;
    f.index = index;
    f.orig = poke_orig;
    f.mask = mask;
    flips.push_back(f);
  endtask

  // write a whole tag word, not recorded as a flip
  task automatic write_tag(int slice, int bank, int row, tag_word_t word);
    @(negedge clk);
`ifdef BSLC_TB_NETLIST
    fail("the array backdoor is left out on the netlist");
`endif
    poke_slice = slice;
    poke_array = 0;
    poke_index = bank * ROWS + row;
    poke_set = 1;
    poke_value = 288'(word);
    ->poke_ev;
    #1;
    poke_set = 0;
  endtask

  // start logging the tag words of two rows of one slice
  task automatic watch_tags(int slice, int row_a, int row_b);
    @(negedge clk);
`ifdef BSLC_TB_NETLIST
    fail("the array backdoor is left out on the netlist");
`endif
    watch_rows[0] = row_a;
    watch_rows[1] = row_b;
    for (int b = 0; b < TAG_BANKS; b++)
      for (int i = 0; i < 2; i++) watch_last[b][i] = 'x;
    tag_events.delete();
    watch_slice = slice;
  endtask

  // stored word with a recorded single flip undone, as the decoder would; 0 if a
  // recorded double flip is still in place
  function automatic bit undo_flips(int slice, int array, int index, inout bit [287:0] word);
    foreach (flips[i]) begin
      if (flips[i].slice != slice || flips[i].array != array || flips[i].index != index) continue;
      if (word != (flips[i].orig ^ flips[i].mask)) continue;
      if ($countones(flips[i].mask) > 1) return 0;
      word = flips[i].orig;
    end
    return 1;
  endfunction

  // LOCATING LINES
  typedef struct {
    bit found;
    int bank;
    int row;
    bit dirty;
    bit epoch;
    bit [3:0] part;
    int dent;           // data entry
  } where_t;

  // data entry of a tag entry: {bank, row} skewed, the forward pointer decoupled
  function automatic int dent_of(int bank, int row, bit [287:0] word);
    if (BUILD == 1) return int'(word[TE_FPTR_LSB+:TE_FPTR_W]);
    return bank * ROWS + row;
  endfunction

  // reverse-pointer entry, without its check bits, that names a tag location
  function automatic bit [RP_VALID_BIT:0] rp_of(int bank, int row);
    bit [RP_VALID_BIT:0] rp;
    rp = 0;
    rp[RP_VALID_BIT] = 1'b1;
    rp[RP_SKEW_BIT] = 1'(bank / DEC_WAYS);
    rp[RP_ROW_LSB+:ROW_FIELD_W] = ROW_FIELD_W'(row);
    rp[RP_WAY_LSB+:4] = 4'(bank % DEC_WAYS);
    return rp;
  endfunction

  function automatic where_t find_line(la_t la);
    where_t w;
    int s;
    bit [287:0] word;
    w = '{default: 0};
    s = slice_of(la);
    for (int b = 0; b < loop_banks; b++) begin
      for (int e = 0; e < 2; e++) begin
        int r;
        if (keys_taken.size() <= e) continue;
        r = idf_row(slot_key[e], tag_of(la), b, ROWS);
        word = 288'(tag_img[s][b][r]);
        void'(undo_flips(s, 0, b * ROWS + r, word));
        if (word[38] && word[36] == e[0] && word[31:0] == tag_of(la)) begin
          w.found = 1;
          w.bank = b;
          w.row = r;
          w.dirty = word[37];
          w.epoch = word[36];
          w.part = word[35:32];
          w.dent = dent_of(b, r, word);
        end
      end
    end
    return w;
  endfunction

  // QUIET POINT
  // No request in flight, every sl_reloc_busy low and the transition state
  // steady for a few cycles. Each pointer then equals the rows its slice owes.
  int quiet_limit = 20000;

  task automatic wait_reloc_quiet();
    int start;
    int steady;
    bit trans_before;
    start = int'(cycle);
    steady = 0;
    trans_before = in_transition;
    while (steady < 16) begin
      @(posedge clk);
      if (reloc_busy == 0 && all_done() && !key_pending && in_transition == trans_before) steady++;
      else steady = 0;
      trans_before = in_transition;
      if (int'(cycle) - start > quiet_limit) begin
        fail($sformatf("relocation not quiet after %0d cycles: busy %b, %0d requests open",
                       quiet_limit, reloc_busy, live.size()));
        return;
      end
    end
    if (!in_transition) return;
    for (int m = 0; m < SLICES; m++)
      if (reloc_ptr[m] < rows_owed(m, 0, ROWS) || reloc_ptr[m] > rows_owed(m, 1, ROWS))
        fail($sformatf("slice %0d quiet at pointer %0d, it owes %0d to %0d rows", m,
                       reloc_ptr[m], rows_owed(m, 0, ROWS), rows_owed(m, 1, ROWS)));
  endtask

  // RESIDENCY WALK
  int walk_valid;
  int walk_dirty;

  int owned [16];
  bit check_occupancy = 1;

  task automatic residency_walk();
    int owner [la_t];
    bit [287:0] word;
    bit [287:0] beat [2];
    bit data_ok;
    string seen;
    string rule;
    addr_t a;
    wait_reloc_quiet();
    snapshot();
    walk_valid = 0;
    walk_dirty = 0;
    foreach (owned[p]) owned[p] = 0;
    for (int s = 0; s < SLICES; s++) begin
      for (int b = 0; b < loop_banks; b++) begin
        for (int r = 0; r < loop_rows; r++) begin
          la_t la;
          bit [31:0] tag;
          bit epoch;
          bit dirty;
          int d;
          word = 288'(tag_img[s][b][r]);
          if (!undo_flips(s, 0, b * ROWS + r, word)) continue;
          if (!word[38]) continue;
          tag = word[31:0];
          epoch = word[36];
          dirty = word[37];
          la = la_of(s, tag);
          walk_valid++;
          if (dirty) walk_dirty++;
          if (keys_taken.size() <= int'(epoch)) begin
            fail($sformatf("walk: slice %0d bank %0d row %0d holds epoch %0d with no key in it",
                           s, b, r, epoch));
            continue;
          end
          owned[word[35:32]]++;
          rule = row_rule(tag, b, r, epoch, reloc_ptr[s], ROWS);
          if (rule != "")
            fail($sformatf("walk: line %09x at slice %0d bank %0d row %0d epoch %0d: %s", la, s, b,
                           r, epoch, rule));
          if (owner.exists(la))
            fail($sformatf("walk: line %09x resident twice (bank %0d row %0d and bank %0d row %0d)",
                           la, owner[la] / ROWS, owner[la] % ROWS, b, r));
          owner[la] = b * ROWS + r;
          if (no_alloc.exists(la))
            fail($sformatf("walk: line %09x resident after non-allocating accesses only", la));
          if (lost.exists(la)) continue;
          d = dent_of(b, r, word);
          if (d >= DATA_DEPTH) continue;   // reported by the bijection walk
          data_ok = 1;
          for (int c = 0; c < 2; c++) begin
            beat[c] = col_img[s][c][d];
            if (!undo_flips(s, c + 1, d, beat[c])) data_ok = 0;
          end
          if (!data_ok) continue;
          for (int k = 0; k < loop_line_bytes; k++) begin
            bit [7:0] v;
            bit [7:0] m;
            a = {la, k[5:0]};
            v = beat[k/32][8*(k%32)+:8];
            m = mem_line(la)[8*k+:8];
            if (!dirty && v != m) begin
              fail($sformatf("walk: clean line %09x byte %0d holds %02x, memory %02x", la, k, v, m));
              break;
            end
            if (!final_ok(a, v, seen)) begin
              fail($sformatf("walk: %s line %09x byte %0d holds %02x, allowed %s",
                             dirty ? "dirty" : "clean", la, k, v, seen));
              break;
            end
          end
        end
      end
    end

    // lines not resident must be right in memory
    foreach (hist[x]) begin
      bit [7:0] m;
      if (owner.exists(x[39:6]) || lost.exists(x[39:6])) continue;
      m = mem_line(x[39:6])[8*x[5:0]+:8];
      if (!final_ok(x, m, seen)) begin
        fail($sformatf("walk: memory byte %010x holds %02x, allowed %s", x, m, seen));
        break;
      end
    end
    if (in_transition)
      $display("[%0d] walk: %0d valid lines, %0d dirty, epoch %0d, transition with pointers %0d %0d %0d %0d",
               cycle, walk_valid, walk_dirty, cur_slot, reloc_ptr[0], reloc_ptr[1], reloc_ptr[2],
               reloc_ptr[3]);
    else
      $display("[%0d] walk: %0d valid lines, %0d dirty, epoch %0d", cycle, walk_valid, walk_dirty,
               cur_slot);

    if (BUILD == 1) bijection_walk();

    // occupancy counters against the lines they count
    if (check_occupancy) begin
      for (int p = 0; p < 16; p++) begin
        bit [31:0] v;
        apb_rd(12'h208 + 12'(16 * p), v);
        if (int'(v[16:0]) != owned[p])
          fail($sformatf("PART_OCC[%0d] reads %0d, %0d valid lines carry partition %0d", p,
                         v[16:0], owned[p], p));
      end
    end
  endtask

  // BIJECTION WALK
  // Decoupled build, on the snapshot of the residency walk. Every valid tag
  // entry points at a data entry of its slice that no other valid tag entry
  // points at, and whose reverse pointer is valid and names the tag entry.
  // A valid reverse pointer that no valid tag entry points back at is left
  // behind by an invalidation, or by a reset, since the array is not cleared,
  // and its entry is reclaimed when drawn. Such entries are only counted,
  // unless a test knows that nothing can have left one.
  int walk_stale;
  int walk_unread;
  bit stale_allowed = 1;

  task automatic bijection_walk();
    walk_stale = 0;
    walk_unread = 0;
    for (int s = 0; s < SLICES; s++) begin
      int user [int];
      for (int b = 0; b < loop_banks; b++) begin
        for (int r = 0; r < loop_rows; r++) begin
          bit [287:0] word;
          bit [287:0] rp;
          int d;
          word = 288'(tag_img[s][b][r]);
          if (!undo_flips(s, 0, b * ROWS + r, word)) begin
            walk_unread++;
            continue;
          end
          if (!word[TE_VALID_BIT]) continue;
          d = dent_of(b, r, word);
          if (d >= DATA_DEPTH) begin
            fail($sformatf("bijection: slice %0d bank %0d row %0d points at data entry %0d of %0d",
                           s, b, r, d, DATA_DEPTH));
            continue;
          end
          if (user.exists(d)) begin
            fail($sformatf("bijection: slice %0d data entry %0d is pointed at by bank %0d row %0d and bank %0d row %0d",
                           s, d, user[d] / ROWS, user[d] % ROWS, b, r));
            continue;
          end
          user[d] = b * ROWS + r;
          rp = 288'(rp_img[s][d]);
          if (!undo_flips(s, 3, d, rp)) begin
            walk_unread++;
            continue;
          end
          if (!rp[RP_VALID_BIT])
            fail($sformatf("bijection: slice %0d bank %0d row %0d points at data entry %0d, whose reverse pointer is invalid",
                           s, b, r, d));
          else if (rp[RP_VALID_BIT:0] != rp_of(b, r))
            fail($sformatf("bijection: slice %0d bank %0d row %0d points at data entry %0d, whose reverse pointer names skew %0d row %0d way %0d",
                           s, b, r, d, rp[RP_SKEW_BIT], rp[RP_ROW_LSB+:ROW_FIELD_W],
                           rp[RP_WAY_LSB+:4]));
        end
      end
      for (int d = 0; d < loop_depth; d++) begin
        bit [287:0] rp;
        rp = 288'(rp_img[s][d]);
        if (!undo_flips(s, 3, d, rp) || !rp[RP_VALID_BIT]) continue;
        if (!user.exists(d)) walk_stale++;
      end
    end
    $display("[%0d] bijection: %0d stale reverse pointers, %0d words with a double flip left out",
             cycle, walk_stale, walk_unread);
    if (!stale_allowed && walk_stale != 0)
      fail($sformatf("bijection: %0d valid reverse pointers with no valid tag entry pointing back",
                     walk_stale));
  endtask

  // COMPLETION BOUND OF THE SPECIFICATION, WITH Q = 16, L = 1,000 AND W = 255
  function automatic longint unsigned completion_bound();
    longint unsigned q1;
    longint unsigned l;
    longint unsigned tr;
    longint unsigned tw;
    longint unsigned tl;
    longint unsigned ts;
    q1 = 17;
    l = 1000;
    tr = (MSHRS + 33) * q1 + l;
    tw = (WBTS + 17 + 288) * q1 + l;
    tl = (tr > tw ? tr : tw) + 64 + tr;
    // T_F of the repeat limit, (R + B) Pp with the 24 banks of the decoupled build
    ts = (32 + 28) * (tl + 16 + (4 + 24) * 16);
    return 32 * ((16 + 3 * 255 + 15) / 16 * (ts + 32) + ts + 17 * ROWS + 128 * 64 + 33 * 256 + 256);
  endfunction

  // BLOCK CONTROL
  bit [127:0] test_key;

  task automatic apb_wr(bit [11:0] addr, bit [31:0] data);
    bit err;
    u_apb.write(addr, data, err);
    if (err) fail($sformatf("APB write of %03x answered PSLVERR", addr));
  endtask

  task automatic apb_rd(bit [11:0] addr, output bit [31:0] data);
    bit err;
    u_apb.read(addr, data, err);
    if (err) fail($sformatf("APB read of %03x answered PSLVERR", addr));
  endtask

  // first cycle since reset release with an upstream READY high
  longint unsigned first_ready;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) first_ready <= 0;
    else if (first_ready == 0 && (s_axi_arready != 0 || s_axi_awready != 0 || s_axi_wready != 0))
      first_ready <= cycle;
  end

  longint unsigned release_cycle;
  longint unsigned key_cycle;
  always @(posedge clk) if (key_valid && key_ready) key_cycle = cycle;
  always @(posedge rst_n) release_cycle = cycle;

  task automatic wait_init(int limit = 50000);
    bit [31:0] status;
    int start;
    longint unsigned due;
    start = int'(cycle);
    do begin
      apb_rd(12'h00C, status);
      if (!status[0] && first_ready != 0 && first_ready + 2 < cycle)
        fail($sformatf("upstream READY at cycle %0d while STATUS.INIT_DONE reads 0 at %0d",
                       first_ready, cycle));
      if (int'(cycle) - start > limit) begin
        fail($sformatf("initialization not done after %0d cycles", limit));
        return;
      end
    end while (!status[0]);
    // the read samples STATUS in its access cycle, three cycles of polling slack
    due = release_cycle + ROWS + 16;
    if (key_cycle + 16 > due) due = key_cycle + 16;
    if (cycle > due + 4)
      fail($sformatf("INIT_DONE read at cycle %0d, due by %0d (reset release %0d, key %0d)", cycle,
                     due, release_cycle, key_cycle));
  endtask

  event start_ev;
  event started_ev;
  int start_delay;
  bit start_scramble;

  task automatic start_block(int key_delay = 20, bit scramble = 0);
    start_delay = key_delay;
    start_scramble = scramble;
    ->start_ev;
    @(started_ev);
  endtask

  initial forever begin
    @(start_ev);
    start_sequence(start_delay, start_scramble);
    ->started_ev;
  end

  task automatic start_sequence(int key_delay, bit scramble);
    rst_n = 1'b0;
    keys_taken.delete();
    u_key.offer.delete();
    u_key.offer.push_back(test_key);
    u_key.delay_cycles = key_delay;
    repeat (10) @(posedge clk);
    if (scramble) begin
      @(negedge clk);
`ifdef BSLC_TB_NETLIST
      fail("the array backdoor is left out on the netlist");
`endif
      ->scramble_ev;
      #1;
    end
    @(negedge clk);
    rst_n = 1'b1;
    wait_init();
  endtask

  task automatic wait_idle(int limit = 200000);
    int start;
    start = int'(cycle);
    while (!all_done()) begin
      @(posedge clk);
      // nothing can complete any more, so later checks would only add noise
      if (progress_barked) begin
        $display("TEST FAILED %s with %0d errors", test_name, errors);
        $finish;
      end
      if (int'(cycle) - start > limit) begin
        fail($sformatf("traffic not finished after %0d cycles, %0d open", limit, live.size()));
        return;
      end
    end
    repeat (20) @(posedge clk);
  endtask

  int min_checked = 1;

  // Test endings run in one process, so that the walk exists once however
  // many tests call finish_test.
  event finish_ev;
  string finish_name;

  task automatic finish_test(string name);
    finish_name = name;
    ->finish_ev;
    @(posedge clk);
    forever @(posedge clk);
  endtask

  initial begin
    int checked;
    string label;
    @(finish_ev);
    if ($value$plusargs("LABEL=%s", label)) finish_name = label;
    wait_idle();
`ifdef BSLC_TB_NETLIST
    $display("[%0d] walk: left out on the netlist", cycle);
`else
    residency_walk();
`endif
    check_counters();
    checked = 0;
    foreach (txn[s]) if (txn[s].done) checked++;
    if (checked < min_checked) fail($sformatf("only %0d transactions completed", checked));
    if (u_dut.u_top_chk.fails != 0)
      fail($sformatf("%0d interface assertions failed", u_dut.u_top_chk.fails));
    if (errors == 0) $display("TEST PASSED %s", finish_name);
    else $display("TEST FAILED %s with %0d errors", finish_name, errors);
    $finish;
  end

  // TRANSITION MONITOR
  event trans_end_ev;

  // Checks the Key port and the transition control against the model's view of
  // CTRL, RELOC_PERIOD and the accesses of each slice, and keeps that view.
  int monitor_keys;             // keys taken since reset
  longint unsigned rekey_key_cycle;
  bit trans_seen;
  bit trans_late;               // the pointer flops follow the transition flag a cycle later
  bit epoch_barked;
  int ptr_seen [SLICES];
  bit [2:0] en_history;         // REKEY_EN over the last three cycles
  bit [2:0] idle_history;       // no transition over the last three cycles
  bit late_barked;
  bit ready_barked;
  int monitor_fails;

  // the first few reports are printed, later ones only counted
  function automatic void monitor_fail(string msg);
    monitor_fails++;
    if (monitor_fails <= 20) fail(msg);
    else errors++;
  endfunction

  // The netlist keeps the transition state under no fixed name, so the
  // gate-level run keeps only the model's reset and fails on a second key.
`ifdef BSLC_TB_NETLIST
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      transition_reset();
      monitor_keys = 0;
    end else if (key_valid && key_ready) begin
      if (monitor_keys > 0) monitor_fail("a second key on the netlist, whose transition is not monitored");
      monitor_keys++;
    end
  end
`else
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      transition_reset();
      monitor_keys = 0;
      trans_seen = 0;
      trans_late = 0;
      epoch_barked = 0;
      en_history = 0;
      idle_history = 0;
      late_barked = 0;
      ready_barked = 0;
      foreach (ptr_seen[m]) ptr_seen[m] = 0;
    end else begin
      // register writes that the transition depends on
      if (apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr) begin
        if (apb_paddr == 12'h008 && apb_pstrb[0]) rekey_en = apb_pwdata[0];
        if (apb_paddr == 12'h010 && apb_pstrb[1:0] == 2'b11)
          period_written(int'(apb_pwdata[15:0]), ROWS);
      end

      // key handshakes
      if (key_valid && key_ready) begin
        if (monitor_keys > 0) begin
          if (tap_trans || trans_seen || key_pending)
            monitor_fail("a key was taken while a transition runs");
          else if (en_history[0] == 0)
            monitor_fail("a key was taken with CTRL.REKEY_EN clear");
          key_pending = 1;
          late_barked = 0;
          rekey_key_cycle = cycle;
        end
        monitor_keys++;
      end
      if (key_ready && monitor_keys > 0 && !(key_valid && key_ready) &&
          (key_pending || tap_trans || trans_seen || en_history[1:0] == 2'b00)) begin
        if (!ready_barked)
          monitor_fail($sformatf("key_ready high with REKEY_EN %0d, transition %0d, key pending %0d",
                         en_history[0], tap_trans, key_pending));
        ready_barked = 1;
      end else if (!key_ready && monitor_keys > 0 && first_ready != 0 && en_history == 3'b111 &&
                   idle_history == 3'b111 && !key_pending && !tap_trans) begin
        if (!ready_barked) monitor_fail("key_ready low with REKEY_EN set and no transition");
        ready_barked = 1;
      end else begin
        ready_barked = 0;
      end

      // start and end
      if (verbose && tap_trans != trans_seen)
        $display("[%0d] transition %s, epoch %0d", cycle, tap_trans ? "begins" : "ends", tap_epoch);
      if (tap_trans && !trans_seen) begin
        if (!key_pending) monitor_fail("a transition began without a new key");
        else if (cycle != rekey_key_cycle + 2)
          monitor_fail($sformatf("a transition began %0d cycles after its key, not 2",
                                 cycle - rekey_key_cycle));
        key_pending = 0;
        in_transition = 1;
        transition_begins();
      end
      if (key_pending && !tap_trans && cycle > rekey_key_cycle + 2 && !late_barked) begin
        late_barked = 1;
        monitor_fail($sformatf("no transition 2 cycles after the key taken at cycle %0d",
                               rekey_key_cycle));
      end
      if (!tap_trans && trans_seen) begin
        foreach (ptr_seen[m])
          if (ptr_seen[m] != ROWS)
            monitor_fail($sformatf("a transition ended with slice %0d at pointer %0d", m, ptr_seen[m]));
        in_transition = 0;
        cur_slot = !cur_slot;
        epochs_done++;
        ->trans_end_ev;
      end
      if (tap_epoch !== cur_slot) begin
        if (!epoch_barked)
          monitor_fail($sformatf("kc_epoch %0d, the model's current slot is %0d after %0d keys",
                         tap_epoch, cur_slot, monitor_keys));
        epoch_barked = 1;
      end else begin
        epoch_barked = 0;
      end

      // pointers
      for (int m = 0; m < SLICES; m++) begin
        int p;
        p = int'(tap_ptr[m]);
        if (tap_trans && trans_seen) begin
          if (p < ptr_seen[m] || p > ptr_seen[m] + 1)
            monitor_fail($sformatf("slice %0d pointer went from %0d to %0d", m, ptr_seen[m], p));
          if (p > rows_owed(m, 1, ROWS))
            monitor_fail($sformatf("slice %0d pointer %0d with at most %0d rows owed", m, p,
                           rows_owed(m, 1, ROWS)));
        end else if (!tap_trans && !trans_seen && !trans_late && p != 0) begin
          monitor_fail($sformatf("slice %0d pointer %0d outside a transition", m, p));
        end
        if (p > ROWS) monitor_fail($sformatf("slice %0d pointer %0d above ROWS", m, p));
        if (verbose && p != ptr_seen[m]) $display("[%0d] slice %0d pointer %0d", cycle, m, p);
        ptr_seen[m] = p;
        reloc_ptr[m] = p;
      end
      reloc_busy = tap_busy;
      trans_late = trans_seen;
      trans_seen = tap_trans;
      en_history = {en_history[1:0], rekey_en};
      idle_history = {idle_history[1:0], !tap_trans && !key_pending};
    end
  end
`endif

  // LINES LEFT BEHIND
  // When a transition ends every row has been relocated, so no valid entry of
  // the old slot may remain, even with traffic in flight.
  always @(trans_end_ev) begin
    int left;
    bit old_slot;
    old_slot = !cur_slot;
    snapshot();
    left = 0;
    for (int s = 0; s < SLICES; s++)
      for (int b = 0; b < loop_banks; b++)
        for (int r = 0; r < loop_rows; r++) begin
          bit [287:0] word;
          word = 288'(tag_img[s][b][r]);
          if (!undo_flips(s, 0, b * ROWS + r, word) || !word[38] || word[36] != old_slot) continue;
          if (left < 4)
            fail($sformatf("transition %0d ended with line %09x of the old slot at slice %0d bank %0d row %0d",
                           epochs_done, la_of(s, word[31:0]), s, b, r));
          left++;
        end
    if (left > 4) fail($sformatf("transition %0d ended with %0d lines of the old slot", epochs_done, left));
  end

  // TESTS
  `include "bslc_tests.svh"

  initial begin
    int value;
    dec_build = BUILD == 1;
    // a real falling edge, so that flops with an asynchronous reset see it even
    // when the simulator starts them from random values
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    verbose = $test$plusargs("VERBOSE");
    request_bound = completion_bound();
    if ($value$plusargs("WATCHDOG=%d", value)) progress_bound = value;
    if ($value$plusargs("DN_RD_LAT=%d", value)) foreach (dn_rd_lat[m]) dn_rd_lat[m] = value;
    if ($value$plusargs("DN_WR_LAT=%d", value)) foreach (dn_wr_lat[m]) dn_wr_lat[m] = value;
    test_key = {$urandom, $urandom, $urandom, $urandom};
    run_test(test_name);
  end

endmodule

module bslc_tb_rows64 #(
    parameter int BUILD = `BSLC_TB_BUILD
);
  bslc_tb #(
      .ROWS (64),
      .BUILD(BUILD)
  ) u_tb ();
endmodule
