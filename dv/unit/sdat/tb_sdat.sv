// GROUP SELECTION
// A Verilator model built with BSLC_TB_GROUP_<NAME> dispatches that group alone.
// Every task that waits is inlined into the dispatch there, and with every
// test in one model the C++ compile had not ended after 54 minutes. Without
// such a define every group is dispatched.
`ifdef BSLC_TB_GROUP_SDAT_RANDOM
`define BSLC_TB_ONE_GROUP
`define BSLC_TB_RUN_SDAT_RANDOM
`endif
`ifdef BSLC_TB_GROUP_SDAT_ERR
`define BSLC_TB_ONE_GROUP
`define BSLC_TB_RUN_SDAT_ERR
`endif
`ifdef BSLC_TB_GROUP_SDAT_LINES
`define BSLC_TB_ONE_GROUP
`define BSLC_TB_RUN_SDAT_LINES
`endif
`ifdef BSLC_TB_GROUP_SDAT_DOUBLE
`define BSLC_TB_ONE_GROUP
`define BSLC_TB_RUN_SDAT_DOUBLE
`endif
`ifdef BSLC_TB_GROUP_SDAT_ORDER
`define BSLC_TB_ONE_GROUP
`define BSLC_TB_RUN_SDAT_ORDER
`endif
`ifdef BSLC_TB_GROUP_SDAT_SWAP
`define BSLC_TB_ONE_GROUP
`define BSLC_TB_RUN_SDAT_SWAP
`endif
`ifdef BSLC_TB_GROUP_SDAT_SWAP_ERRORS
`define BSLC_TB_ONE_GROUP
`define BSLC_TB_RUN_SDAT_SWAP_ERRORS
`endif
`ifdef BSLC_TB_GROUP_SDAT_PERF
`define BSLC_TB_ONE_GROUP
`define BSLC_TB_RUN_SDAT_PERF
`endif

`ifndef BSLC_TB_ONE_GROUP
`define BSLC_TB_RUN_SDAT_RANDOM
`define BSLC_TB_RUN_SDAT_ERR
`define BSLC_TB_RUN_SDAT_LINES
`define BSLC_TB_RUN_SDAT_DOUBLE
`define BSLC_TB_RUN_SDAT_ORDER
`define BSLC_TB_RUN_SDAT_SWAP
`define BSLC_TB_RUN_SDAT_SWAP_ERRORS
`define BSLC_TB_RUN_SDAT_PERF
`endif

module tb_sdat;

  localparam int SLICE = 1;
  localparam int ROWS = `TB_SDAT_ROWS;
  localparam int MSHRS = 64;
  localparam int WBTS = 64;
  localparam int LOCS = 16 * ROWS;
  localparam int WD_LINES = 32;
  localparam int DOP_DEPTH = 32;

  // DATA-OP KINDS
  localparam bit [3:0] RD_HIT = 4'd0;
  localparam bit [3:0] WR_FULL = 4'd1;
  localparam bit [3:0] WR_MERGE = 4'd2;
  localparam bit [3:0] VICTIM_RD = 4'd3;
  localparam bit [3:0] MSHR_LOAD = 4'd4;
  localparam bit [3:0] WR_AROUND = 4'd5;
  localparam bit [3:0] RD_ERR = 4'd6;
  localparam bit [3:0] SWAP_WR = 4'd7;
  localparam bit [3:0] SWAP_RD = 4'd8;

  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;
  localparam bit [1:0] DECERR = 2'b11;

  // CLOCK AND RESET
  logic clk = 0;
  logic rst_n;
  always #5 clk = ~clk;

  // DUT SIGNALS
  logic xsl_req_valid;
  logic [47:0] xsl_req;
  logic [511:0] xsl_wdata;
  logic [63:0] xsl_wmask;
  logic [4:0] sdat_in_wslot;
  logic sl_wd_credit;
  logic sctl_dop_valid;
  logic [3:0] sctl_dop_kind;
  logic [13:0] sctl_dop_loc;
  logic [13:0] sctl_dop_loc2;
  logic [3:0] sctl_dop_trk;
  logic [4:0] sctl_dop_wslot;
  logic [1:0] sctl_dop_port;
  logic [6:0] sctl_dop_token;
  logic [5:0] sctl_dop_mshr;
  logic [31:0] sctl_dop_tag;
  logic sctl_dop_dirty;
  logic [3:0] sctl_dop_part;
  logic [1:0] sctl_dop_resp;
  logic sctl_dop_write;
  logic sdat_dop_credit;
  logic sdat_reloc_done;
  logic [3:0] sdat_reloc_done_idx;
  logic sctl_fetch_valid;
  logic [5:0] sctl_fetch_mshr;
  logic [31:0] sctl_fetch_tag;
  logic [13:0] sctl_fetch_loc;
  logic sctl_fetch_install;
  logic sctl_fetch_fwd;
  logic [1:0] sctl_fetch_port;
  logic [6:0] sctl_fetch_token;
  logic sctl_fetch_merge;
  logic [3:0] sctl_fetch_part;
  logic sdat_mshr_done;
  logic [5:0] sdat_mshr_done_idx;
  logic [1:0] sdat_mshr_done_resp;
  logic sdat_wbt_credit;
  logic [WBTS-1:0] sdat_wbt_valid;
  logic [WBTS*32-1:0] sdat_wbt_tag;
  logic sdat_poison_add;
  logic [31:0] sdat_poison_tag;
  logic sl_rsp_valid;
  logic [10:0] sl_rsp_meta;
  logic [511:0] sl_rsp_data;
  logic sl_rsp_ready;
  logic sl_ack_valid;
  logic [10:0] sl_ack_meta;
  logic ev_ecc_valid;
  logic ev_ecc_uncorr;
  logic [1:0] ev_ecc_array;
  logic [15:0] ev_ecc_loc;
  logic ev_ecc_line_valid;
  logic [33:0] ev_ecc_line;
  logic [7:0] ev_ecc_syndrome;
  logic ev_ecc_refetch;
  logic ev_refetch_err;
  logic ev_wb_err;
  logic ev_fill_loss;
  logic awvalid, awready, awlock, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, arlock, rvalid, rready, rlast;
  logic [7:0] awid, awlen, arid, arlen, bid, rid;
  logic [39:0] awaddr, araddr;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [3:0] awcache, arcache, awqos, arqos;
  logic [255:0] wdata, rdata;
  logic [31:0] wstrb;

  bslc_sdat #(
      .SLICE(SLICE),
      .ROWS (ROWS),
      .MSHRS(MSHRS),
      .WBTS (WBTS)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .xsl_req_valid         (xsl_req_valid),
      .xsl_req               (xsl_req),
      .xsl_wdata             (xsl_wdata),
      .xsl_wmask             (xsl_wmask),
      .sdat_in_wslot         (sdat_in_wslot),
      .sl_wd_credit          (sl_wd_credit),
      .sctl_dop_valid        (sctl_dop_valid),
      .sctl_dop_kind         (sctl_dop_kind),
      .sctl_dop_loc          (sctl_dop_loc),
      .sctl_dop_loc2         (sctl_dop_loc2),
      .sctl_dop_trk          (sctl_dop_trk),
      .sctl_dop_wslot        (sctl_dop_wslot),
      .sctl_dop_port         (sctl_dop_port),
      .sctl_dop_token        (sctl_dop_token),
      .sctl_dop_mshr         (sctl_dop_mshr),
      .sctl_dop_tag          (sctl_dop_tag),
      .sctl_dop_dirty        (sctl_dop_dirty),
      .sctl_dop_part         (sctl_dop_part),
      .sctl_dop_resp         (sctl_dop_resp),
      .sctl_dop_write        (sctl_dop_write),
      .sdat_dop_credit       (sdat_dop_credit),
      .sdat_reloc_done       (sdat_reloc_done),
      .sdat_reloc_done_idx   (sdat_reloc_done_idx),
      .sctl_fetch_valid      (sctl_fetch_valid),
      .sctl_fetch_mshr       (sctl_fetch_mshr),
      .sctl_fetch_tag        (sctl_fetch_tag),
      .sctl_fetch_loc        (sctl_fetch_loc),
      .sctl_fetch_install    (sctl_fetch_install),
      .sctl_fetch_fwd        (sctl_fetch_fwd),
      .sctl_fetch_port       (sctl_fetch_port),
      .sctl_fetch_token      (sctl_fetch_token),
      .sctl_fetch_merge      (sctl_fetch_merge),
      .sctl_fetch_part       (sctl_fetch_part),
      .sdat_mshr_done        (sdat_mshr_done),
      .sdat_mshr_done_idx    (sdat_mshr_done_idx),
      .sdat_mshr_done_resp   (sdat_mshr_done_resp),
      .sdat_wbt_credit       (sdat_wbt_credit),
      .sdat_wbt_valid        (sdat_wbt_valid),
      .sdat_wbt_tag          (sdat_wbt_tag),
      .sdat_poison_add       (sdat_poison_add),
      .sdat_poison_tag       (sdat_poison_tag),
      .sl_rsp_valid          (sl_rsp_valid),
      .sl_rsp_meta           (sl_rsp_meta),
      .sl_rsp_data           (sl_rsp_data),
      .sl_rsp_ready          (sl_rsp_ready),
      .sl_ack_valid          (sl_ack_valid),
      .sl_ack_meta           (sl_ack_meta),
      .sdat_ev_ecc_valid     (ev_ecc_valid),
      .sdat_ev_ecc_uncorr    (ev_ecc_uncorr),
      .sdat_ev_ecc_array     (ev_ecc_array),
      .sdat_ev_ecc_loc       (ev_ecc_loc),
      .sdat_ev_ecc_line_valid(ev_ecc_line_valid),
      .sdat_ev_ecc_line      (ev_ecc_line),
      .sdat_ev_ecc_syndrome  (ev_ecc_syndrome),
      .sdat_ev_ecc_refetch   (ev_ecc_refetch),
      .sdat_ev_refetch_err   (ev_refetch_err),
      .sdat_ev_wb_err        (ev_wb_err),
      .sdat_ev_fill_loss     (ev_fill_loss),
      .sl_m_awvalid          (awvalid),
      .sl_m_awready          (awready),
      .sl_m_awid             (awid),
      .sl_m_awaddr           (awaddr),
      .sl_m_awlen            (awlen),
      .sl_m_awsize           (awsize),
      .sl_m_awburst          (awburst),
      .sl_m_awlock           (awlock),
      .sl_m_awcache          (awcache),
      .sl_m_awprot           (awprot),
      .sl_m_awqos            (awqos),
      .sl_m_wvalid           (wvalid),
      .sl_m_wready           (wready),
      .sl_m_wdata            (wdata),
      .sl_m_wstrb            (wstrb),
      .sl_m_wlast            (wlast),
      .sl_m_bvalid           (bvalid),
      .sl_m_bready           (bready),
      .sl_m_bid              (bid),
      .sl_m_bresp            (bresp),
      .sl_m_arvalid          (arvalid),
      .sl_m_arready          (arready),
      .sl_m_arid             (arid),
      .sl_m_araddr           (araddr),
      .sl_m_arlen            (arlen),
      .sl_m_arsize           (arsize),
      .sl_m_arburst          (arburst),
      .sl_m_arlock           (arlock),
      .sl_m_arcache          (arcache),
      .sl_m_arprot           (arprot),
      .sl_m_arqos            (arqos),
      .sl_m_rvalid           (rvalid),
      .sl_m_rready           (rready),
      .sl_m_rid              (rid),
      .sl_m_rdata            (rdata),
      .sl_m_rresp            (rresp),
      .sl_m_rlast            (rlast)
  );

  tb_sdat_mem #(
      .SLICE(SLICE)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bid    (bid),
      .bresp  (bresp),
      .arvalid(arvalid),
      .arready(arready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .rvalid (rvalid),
      .rready (rready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast)
  );

  // REFERENCE STATE
  localparam int NLINES = 96;
  int loc_pool = 48;
  int loc_map[48];  // locations used by random traffic, spread over the array
  bit [31:0] line_tag[NLINES];
  bit [511:0] golden[NLINES];
  bit [7:0] gpoison[NLINES];  // words stored as uncorrectable
  bit lost[NLINES];
  int where[NLINES];
  bit line_mshr[NLINES];
  bit loc_valid[LOCS];
  int loc_line[LOCS];
  bit loc_dirty[LOCS];
  bit loc_mshr[LOCS];
  int force_loc = -1;
  bit flipped[LOCS];  // a single-bit error is stored there

  bit m_busy[MSHRS];
  int m_line[MSHRS];
  int m_loc[MSHRS];
  bit m_install[MSHRS];
  bit [1:0] m_exp[MSHRS];

  bit id_busy[512];
  bit id_is_rsp[512];
  bit [511:0] id_data[512];
  bit [1:0] id_resp[512];
  bit id_check[512];

  // RELOCATION STATE
  // An entry is busy from the capture of its line until its release. The
  // destination location is locked against victims from the source read on,
  // as the tracker's destination lock is.
  bit sw_busy[16];
  bit sw_sent[16];  // source read enqueued
  int sw_line[16];
  int sw_dest[16];
  bit [63:0] sw_written[16];
  longint released_at[16];
  bit [7:0] dbl_words[LOCS];  // double errors injected at a location
  int n_released;

  int exp_poison[bit [31:0]];
  int dop_credits = DOP_DEPTH;
  int wd_credits = WD_LINES;
  int wbt_credits = WBTS - 1;
  int rsp_ready_pct = 100;
  longint cyc;
  int n_rsp, n_ack, n_done, n_poison, ev_corr, ev_uncorr, n_wb_err, n_fill_loss;
  int n_retired;
  int n_refetch_ev, n_refetch_err;
  longint done_at[MSHRS];
  int last_ev_loc;
  bit [33:0] last_ev_line;
  int errors;
  string test_name;
  string run_name;

  function automatic bit [33:0] la_of(bit [31:0] tag);
    bit [1:0] f = SLICE[1:0];
    for (int i = 0; i < 16; i++) f ^= tag[2*i+:2];
    return {tag, f};
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
  endtask

  // FILL COMPLETION SEEN BY THE CONTROL SIDE
  // The control side sees a fill complete one clock after the done pulse, at
  // the same edge that makes a write-out tracker visible.
  int release_m = -1;
  bit release_fail;

  task automatic release_mshr();
    int m = release_m;
    if (m < 0) return;
    release_m = -1;
    if (m_install[m]) begin
      loc_mshr[m_loc[m]] = 0;
      if (release_fail) begin
        loc_valid[m_loc[m]] = 0;
        where[m_line[m]] = -1;
      end
    end
    line_mshr[m_line[m]] = 0;
    m_busy[m] = 0;
  endtask

  // MONITOR, ONCE A CYCLE AT THE FALLING EDGE
  task automatic monitor();
    int id;
    release_mshr();
    if (sl_rsp_valid && sl_rsp_ready) begin
      id = sl_rsp_meta[8:0];
      n_rsp++;
      if (!id_busy[id] || !id_is_rsp[id]) fail($sformatf("unexpected response id %0d", id));
      else begin
        if (sl_rsp_meta[10:9] != id_resp[id])
          fail($sformatf(
               "response id %0d resp %0d, expected %0d", id, sl_rsp_meta[10:9], id_resp[id]));
        else if (id_check[id] && sl_rsp_data != id_data[id])
          fail($sformatf("response id %0d data %h, expected %h", id, sl_rsp_data, id_data[id]));
        id_busy[id] = 0;
      end
    end
    if (sl_ack_valid) begin
      id = sl_ack_meta[8:0];
      n_ack++;
      if (!id_busy[id] || id_is_rsp[id]) fail($sformatf("unexpected ack id %0d", id));
      else begin
        if (sl_ack_meta[10:9] != id_resp[id])
          fail($sformatf("ack id %0d resp %0d, expected %0d", id, sl_ack_meta[10:9], id_resp[id]));
        id_busy[id] = 0;
      end
    end
    if (sdat_mshr_done) begin
      int m = sdat_mshr_done_idx;
      n_done++;
      if (!m_busy[m]) fail($sformatf("done for idle MSHR %0d", m));
      else begin
        if (sdat_mshr_done_resp != m_exp[m])
          fail($sformatf("MSHR %0d done resp %0d, expected %0d", m, sdat_mshr_done_resp, m_exp[m]));
        release_m    = m;
        done_at[m]   = cyc;
        release_fail = sdat_mshr_done_resp != OKAY;
      end
    end
    if (sdat_reloc_done) begin
      int t = sdat_reloc_done_idx;
      n_released++;
      if (!sw_busy[t] || !sw_sent[t]) fail($sformatf("release of idle swap entry %0d", t));
      else begin
        sw_busy[t] = 0;
        sw_sent[t] = 0;
        loc_mshr[sw_dest[t]] = 0;
        released_at[t] = cyc;
      end
    end
    if (sdat_poison_add) begin
      n_poison++;
      if (!exp_poison.exists(sdat_poison_tag) || exp_poison[sdat_poison_tag] == 0)
        fail($sformatf("unexpected poison of tag %h", sdat_poison_tag));
      else exp_poison[sdat_poison_tag]--;
    end
    if (sdat_dop_credit) begin
      dop_credits++;
      n_retired++;
    end
    if (sl_wd_credit) wd_credits++;
    if (sdat_wbt_credit) wbt_credits++;
    if (ev_ecc_valid) begin
      if (ev_ecc_uncorr) ev_uncorr++;
      else ev_corr++;
      if (ev_ecc_array != 2'd1 || !ev_ecc_line_valid) fail("data-array event fields");
      last_ev_loc  = ev_ecc_loc;
      last_ev_line = ev_ecc_line;
    end
    if (u_dut.u_data_ram0.en && u_dut.u_data_ram0.we) begin
      flipped[u_dut.u_data_ram0.addr]   = 0;
      dbl_words[u_dut.u_data_ram0.addr] = 0;
    end
    if (ev_ecc_refetch && !(ev_ecc_valid && ev_ecc_uncorr)) fail("refetch flag without its event");
    if (ev_ecc_valid && ev_ecc_refetch) n_refetch_ev++;
    if (ev_refetch_err) n_refetch_err++;
    if (ev_wb_err) n_wb_err++;
    if (ev_fill_loss) n_fill_loss++;
    if (dop_credits > DOP_DEPTH || wd_credits > WD_LINES || wbt_credits > WBTS - 1)
      fail("credit returned twice");
  endtask

  task automatic cycle();
    @(negedge clk);
    cyc++;
    xsl_req_valid    = 0;
    sctl_dop_valid   = 0;
    sctl_fetch_valid = 0;
    if (cyc > 400000)
      $fatal(
          1,
          "watchdog: test %s did not finish, credits %0d %0d %0d, MSHR %0d",
          test_name,
          dop_credits,
          wd_credits,
          wbt_credits,
          free_mshr()
      );
  endtask

  // The monitor runs in its own process at the same edge as the sequence. Either
  // order is safe, because a decision made on state one clock old only waits.
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      sl_rsp_ready = ($urandom_range(99) < rsp_ready_pct);
      monitor();
    end
  end

  task automatic idle(int n);
    repeat (n) cycle();
  endtask

  // RESOURCES
  function automatic bit line_locked(int l);
    if (line_mshr[l]) return 1;
    for (int t = 0; t < WBTS; t++)
    if (sdat_wbt_valid[t] && sdat_wbt_tag[32*t+:32] == line_tag[l]) return 1;
    return 0;
  endfunction

  function automatic int free_mshr();
    for (int m = 0; m < MSHRS; m++) if (!m_busy[m]) return m;
    return -1;
  endfunction

  function automatic int free_id();
    int base = $urandom_range(511);
    for (int k = 0; k < 512; k++) if (!id_busy[(base+k)%512]) return (base + k) % 512;
    return -1;
  endfunction

  task automatic wait_res(int ndop, int nwd, int nwbt, bit mshr);
    while (dop_credits < ndop || wd_credits < nwd || wbt_credits < nwbt ||
           (mshr && free_mshr() < 0) || free_id() < 0)
      cycle();
  endtask

  function automatic int take_id(bit is_rsp, bit [511:0] data, bit [1:0] resp, bit check);
    int id = free_id();
    id_busy[id]   = 1;
    id_is_rsp[id] = is_rsp;
    id_data[id]   = data;
    id_resp[id]   = resp;
    id_check[id]  = check;
    return id;
  endfunction

  function automatic int take_id_port(int port, bit is_rsp, bit [1:0] resp);
    int id;
    for (id = port; id < 512; id += 4) if (!id_busy[id]) break;
    id_busy[id]   = 1;
    id_is_rsp[id] = is_rsp;
    id_data[id]   = 0;
    id_resp[id]   = resp;
    id_check[id]  = 0;
    return id;
  endfunction

  function automatic int pick_loc();
    if (force_loc >= 0) return loc_mshr[force_loc] ? -1 : force_loc;
    for (int k = 0; k < 8; k++) begin
      int l = loc_map[$urandom_range(loc_pool-1)];
      if (!loc_mshr[l]) return l;
    end
    return -1;
  endfunction

  function automatic bit [511:0] merge(bit [511:0] old, bit [511:0] data, bit [63:0] mask);
    for (int i = 0; i < 64; i++) if (mask[i]) old[8*i+:8] = data[8*i+:8];
    return old;
  endfunction

  // DRIVERS
  task automatic drive_dop(bit [3:0] kind, int loc, int wslot, int id, int mshr, bit [31:0] tag,
                           bit dirty, bit [1:0] resp);
    sctl_dop_valid = 1;
    sctl_dop_kind  = kind;
    sctl_dop_loc   = loc;
    sctl_dop_wslot = wslot;
    sctl_dop_port  = id[1:0];
    sctl_dop_token = id[8:2];
    sctl_dop_mshr  = mshr;
    sctl_dop_tag   = tag;
    sctl_dop_dirty = dirty;
    sctl_dop_part  = 4'd3;
    sctl_dop_resp  = resp;
    sctl_dop_write = 0;
    sctl_dop_loc2  = 0;
    sctl_dop_trk   = 0;
    dop_credits--;
    if (kind == VICTIM_RD || kind == WR_AROUND) wbt_credits--;
  endtask

  task automatic drive_fetch(int m, int l, int loc, bit install, bit fwd, int id, bit merge_bytes,
                             bit failing);
    sctl_fetch_valid   = 1;
    sctl_fetch_mshr    = m;
    sctl_fetch_tag     = line_tag[l];
    sctl_fetch_loc     = loc;
    sctl_fetch_install = install;
    sctl_fetch_fwd     = fwd;
    sctl_fetch_port    = id[1:0];
    sctl_fetch_token   = id[8:2];
    sctl_fetch_merge   = merge_bytes;
    sctl_fetch_part    = 4'd3;
    m_busy[m]          = 1;
    m_line[m]          = l;
    m_loc[m]           = loc;
    m_install[m]       = install;
    m_exp[m]           = failing ? SLVERR : OKAY;
    line_mshr[l]       = 1;
    if (install) loc_mshr[loc] = 1;
    if (failing) u_mem.fail_rd[la_of(line_tag[l])]++;
  endtask

  task automatic stage_write(bit [511:0] data, bit [63:0] mask, output int slot);
    while (wd_credits == 0) cycle();
    xsl_req_valid = 1;
    xsl_req = 48'd1;
    xsl_wdata = data;
    xsl_wmask = mask;
    slot = sdat_in_wslot;
    wd_credits--;
    cycle();
  endtask

  // Evicts the line at a location. A dirty line with poisoned words is dropped.
  task automatic drive_victim(int loc, bit fail_wb);
    int v = loc_line[loc];
    if (loc_dirty[loc]) begin
      drive_dop(VICTIM_RD, loc, 0, 0, 0, line_tag[v], 1, OKAY);
      if (gpoison[v] != 0) begin
        exp_poison[line_tag[v]]++;
        lost[v] = 1;
      end else if (fail_wb) begin
        u_mem.fail_wr[la_of(line_tag[v])]++;
        exp_poison[line_tag[v]]++;
        lost[v] = 1;
      end
    end
    where[v] = -1;
    loc_valid[loc] = 0;
  endtask

  // LINE OPERATIONS
  task automatic op_read(int l, bit alloc, bit failing);
    int loc, id, m;
    while (line_locked(l)) cycle();
    if (where[l] >= 0) begin
      wait_res(1, 0, 0, 0);
      loc = where[l];
      if (gpoison[l] != 0) id = take_id(1, 0, SLVERR, 0);
      else id = take_id(1, golden[l], OKAY, 1);
      drive_dop(RD_HIT, loc, 0, id, 0, line_tag[l], loc_dirty[loc], OKAY);
      cycle();
    end else if (alloc) begin
      wait_res(2, 0, 1, 1);
      loc = pick_loc();
      while (loc < 0) begin
        cycle();
        loc = pick_loc();
      end
      m  = free_mshr();
      id = take_id(1, golden[l], failing ? SLVERR : OKAY, !failing);
      if (loc_valid[loc]) drive_victim(loc, 0);
      drive_fetch(m, l, loc, 1, 1, id, 0, failing);
      loc_valid[loc] = 1;
      loc_line[loc]  = l;
      loc_dirty[loc] = 0;
      where[l]       = loc;
      gpoison[l]     = 0;
      cycle();
    end else begin
      wait_res(0, 0, 0, 1);
      m  = free_mshr();
      id = take_id(1, golden[l], failing ? SLVERR : OKAY, !failing);
      drive_fetch(m, l, 0, 0, 1, id, 0, failing);
      cycle();
    end
  endtask

  task automatic op_write(int l, bit [511:0] data, bit [63:0] mask, bit alloc, bit failing);
    int loc, id, m, slot;
    bit [1:0] resp;
    while (line_locked(l)) cycle();
    wait_res(2, 1, 1, 1);
    stage_write(data, mask, slot);
    if (where[l] >= 0) begin
      loc  = where[l];
      resp = OKAY;
      for (int w = 0; w < 8; w++) begin
        if (gpoison[l][w] && mask[8*w+:8] != 8'hFF && mask[8*w+:8] != 8'h00) resp = SLVERR;
        if (mask[8*w+:8] == 8'hFF) gpoison[l][w] = 0;
      end
      id = take_id(0, 0, resp, 0);
      drive_dop(&mask ? WR_FULL : WR_MERGE, loc, slot, id, 0, line_tag[l], loc_dirty[loc], OKAY);
      loc_dirty[loc] = 1;
      golden[l] = merge(golden[l], data, mask);
      cycle();
    end else if (alloc) begin
      loc = pick_loc();
      while (loc < 0) begin
        cycle();
        loc = pick_loc();
      end
      if (loc_valid[loc] && loc_dirty[loc]) begin
        drive_victim(loc, 0);
        cycle();
      end else if (loc_valid[loc]) begin
        drive_victim(loc, 0);
      end
      id = take_id(0, 0, OKAY, 0);
      if (&mask) begin
        drive_dop(WR_FULL, loc, slot, id, 0, line_tag[l], 0, OKAY);
      end else begin
        m = free_mshr();
        drive_dop(MSHR_LOAD, loc, slot, id, m, line_tag[l], 0, OKAY);
        drive_fetch(m, l, loc, 1, 0, 0, 1, failing);
      end
      flipped[loc]   = 0;
      loc_valid[loc] = 1;
      loc_line[loc]  = l;
      loc_dirty[loc] = 1;
      where[l]       = loc;
      gpoison[l]     = 0;
      golden[l]      = merge(golden[l], data, mask);
      if (failing && !(&mask)) begin
        loc_dirty[loc] = 0;
      end
      cycle();
    end else begin
      // A failed write-around is answered on B and changes neither memory nor
      // the poisoned lines.
      id = take_id(0, 0, failing ? SLVERR : OKAY, 0);
      drive_dop(WR_AROUND, 0, slot, id, 0, line_tag[l], 0, OKAY);
      if (failing) u_mem.fail_wr[la_of(line_tag[l])]++;
      else golden[l] = merge(golden[l], data, mask);
      cycle();
    end
  endtask

  task automatic op_rderr(int l);
    int id;
    wait_res(1, 0, 0, 0);
    id = take_id(1, 0, SLVERR, 0);
    drive_dop(RD_ERR, 0, 0, id, 0, line_tag[l], 0, SLVERR);
    cycle();
  endtask

  // A partial write of a poisoned line, answered on the ack channel
  task automatic op_rderr_write(int l);
    int id, slot;
    wait_res(1, 1, 0, 0);
    stage_write(rand_line(), 64'h0000_0000_FFFF_0000, slot);
    id = take_id(0, 0, SLVERR, 0);
    drive_dop(RD_ERR, 0, slot, id, 0, line_tag[l], 0, SLVERR);
    sctl_dop_write = 1;
    cycle();
  endtask

  task automatic op_evict(int loc, bit fail_wb);
    if (!loc_valid[loc] || loc_mshr[loc]) return;
    wait_res(1, 0, 1, 0);
    if (!loc_valid[loc] || loc_mshr[loc]) return;
    drive_victim(loc, fail_wb);
    cycle();
  endtask

  // ERROR INJECTION INTO THE STORED LINE
  task automatic flip(int loc, int word, int bit_index);
    int beat = word / 4;
    int pos = bit_index < 64 ? 64 * (word % 4) + bit_index : 256 + 8 * (word % 4) + bit_index - 64;
    if (beat == 0) u_dut.u_data_ram0.mem[loc][pos] = ~u_dut.u_data_ram0.mem[loc][pos];
    else u_dut.u_data_ram1.mem[loc][pos] = ~u_dut.u_data_ram1.mem[loc][pos];
  endtask

  task automatic flip_double(int loc, int word);
    flip(loc, word, $urandom_range(35));
    flip(loc, word, 36 + $urandom_range(35));
    dbl_words[loc][word] = 1;
  endtask

  function automatic bit [575:0] stored(int loc);
    return {u_dut.u_data_ram1.mem[loc], u_dut.u_data_ram0.mem[loc]};
  endfunction

  // DRAIN AND FINAL CHECK
  function automatic bit busy();
    for (int i = 0; i < 512; i++) if (id_busy[i]) return 1;
    for (int m = 0; m < MSHRS; m++) if (m_busy[m]) return 1;
    if (sdat_wbt_valid != 0) return 1;
    for (int t = 0; t < 16; t++) if (sw_busy[t]) return 1;
    if (dop_credits != DOP_DEPTH || wd_credits != WD_LINES || wbt_credits != WBTS - 1) return 1;
    return !u_mem.idle();
  endfunction

  task automatic drain();
    int n = 0;
    rsp_ready_pct = 100;
    while (busy()) begin
      cycle();
      if (++n > 20000) begin
        fail("drain did not finish");
        return;
      end
    end
    idle(4);
  endtask

  task automatic final_check();
    drain();
    for (int loc = 0; loc < LOCS; loc++) if (loc_valid[loc]) op_read(loc_line[loc], 1, 0);
    drain();
    for (int loc = 0; loc < LOCS; loc++) if (loc_valid[loc] && loc_dirty[loc]) op_evict(loc, 0);
    drain();
    for (int l = 0; l < NLINES; l++) begin
      if (!lost[l] && u_mem.peek(la_of(line_tag[l])) != golden[l])
        fail($sformatf(
             "memory line %0d tag %h holds %h, expected %h",
             l,
             line_tag[l],
             u_mem.peek(
                 la_of(line_tag[l])
             ),
             golden[l]
             ));
    end
    foreach (exp_poison[t]) if (exp_poison[t] != 0) fail($sformatf("poison of %h missing", t));
  endtask

  function automatic bit [63:0] rand_mask();
    bit [63:0] m;
    case ($urandom_range(
        3
    ))
      0: m = '1;
      1: m = {$urandom, $urandom};
      2: for (int w = 0; w < 8; w++) m[8*w+:8] = $urandom_range(1) ? 8'hFF : 8'h00;
      default: m = 64'hFF << (8 * $urandom_range(7));
    endcase
    if (m == 0) m = 64'h1;
    return m;
  endfunction

  function automatic bit [511:0] rand_line();
    bit [511:0] d;
    for (int i = 0; i < 16; i++) d[32*i+:32] = $urandom;
    return d;
  endfunction

  // RANDOM TRAFFIC
  int reloc_pct = 0;

  // One move of a random resident line to a random location, with writes
  // merged before its source read
  task automatic random_move();
    int t = -1, l, dest;
    for (int k = 0; k < 16; k++) if (!sw_busy[k] && t < 0) t = k;
    l = $urandom_range(NLINES - 1);
    if (t < 0 || where[l] < 0 || line_locked(l) || loc_mshr[where[l]]) return;
    dest = pick_loc();
    if (dest < 0 || dest == where[l]) return;
    // An older queued op may still refetch a line with an injected double
    // error, so the expected poison is taken once such ops have finished.
    if (dbl_words[where[l]] != 0) begin
      drain();
      if (where[l] < 0 || line_locked(l) || loc_mshr[where[l]] || loc_mshr[dest]) return;
    end
    capture(t, l);
    repeat ($urandom_range(2)) swap_write(t, rand_line(), rand_mask(), OKAY);
    move(t, dest);
  endtask

  task automatic random_traffic(int ops, int fill_err_pct, int wb_err_pct, int sbe_pct,
                                int dbe_pct);
    for (int n = 0; n < ops; n++) begin
      int l;
      int r;
      bit alloc;
      if ($urandom_range(99) < reloc_pct) random_move();
      l = $urandom_range(NLINES - 1);
      r = $urandom_range(99);
      alloc = $urandom_range(99) < 85;
      if (lost[l]) begin
        if ($urandom_range(1)) op_rderr(l);
        else op_rderr_write(l);
        continue;
      end
      if (r < 40) op_read(l, alloc, where[l] < 0 && $urandom_range(99) < fill_err_pct);
      else if (r < 80)
        op_write(l, rand_line(), rand_mask(), alloc, where[l] < 0 && $urandom_range(99
                 ) < (alloc ? fill_err_pct : wb_err_pct));
      else if (r < 82) op_rderr(l);
      else if (r < 84) op_rderr_write(l);
      else if (r < 92)
        op_evict(loc_map[$urandom_range(loc_pool-1)], $urandom_range(99) < wb_err_pct);
      else idle($urandom_range(3));
      if ($urandom_range(99) < sbe_pct) begin
        int loc = loc_map[$urandom_range(loc_pool-1)];
        if (loc_valid[loc] && !loc_mshr[loc] && !flipped[loc]) begin
          flip(loc, $urandom_range(7), $urandom_range(71));
          flipped[loc] = 1;
        end
      end
      // A double error goes only into a clean line, whose refetch restores it.
      if ($urandom_range(99) < dbe_pct) begin
        int loc = loc_map[$urandom_range(loc_pool-1)];
        int word = $urandom_range(7);
        if (loc_valid[loc] && !loc_dirty[loc] && !loc_mshr[loc] && !flipped[loc]) begin
          flip_double(loc, word);
          flipped[loc] = 1;
        end
      end
      if ($urandom_range(999) == 0) rsp_ready_pct = $urandom_range(100, 10);
    end
  endtask

  // DIRECTED CASES
  task automatic make_resident(int l, int loc, bit dirty);
    force_loc = loc;
    if (dirty) op_write(l, rand_line(), '1, 1, 0);
    else op_read(l, 1, 0);
    force_loc = -1;
    drain();
  endtask

  // Back-to-back merges from two ports into one location behind a backed-up queue, then a read
  task automatic test_op2();
    int slot_a, slot_b, id;
    bit [511:0] da = rand_line(), db = rand_line();
    bit [63:0] ma = 64'h0000_FFFF_0000_00FF, mb = 64'h00FF_FF00_0000_F0F0;
    for (int k = 0; k < 8; k++) make_resident(k, k, k % 2);
    stage_write(da, ma, slot_a);
    stage_write(db, mb, slot_b);
    rsp_ready_pct = 0;
    for (int k = 1; k < 8; k++) op_read(k, 1, 0);
    id = take_id_port(1, 0, OKAY);
    drive_dop(WR_MERGE, 0, slot_a, id, 0, line_tag[0], loc_dirty[0], OKAY);
    golden[0] = merge(golden[0], da, ma);
    loc_dirty[0] = 1;
    cycle();
    id = take_id_port(2, 0, OKAY);
    drive_dop(WR_MERGE, 0, slot_b, id, 0, line_tag[0], 1, OKAY);
    golden[0] = merge(golden[0], db, mb);
    cycle();
    op_read(0, 1, 0);
    idle(20);
    rsp_ready_pct = 100;
    drain();

    // Two full writes left in the write queue by the reads behind them, then reads of both
    stage_write(da, '1, slot_a);
    stage_write(db, '1, slot_b);
    id = take_id(0, 0, OKAY, 0);
    drive_dop(WR_FULL, 0, slot_a, id, 0, line_tag[0], 1, OKAY);
    golden[0] = da;
    cycle();
    id = take_id(0, 0, OKAY, 0);
    drive_dop(WR_FULL, 1, slot_b, id, 0, line_tag[1], loc_dirty[1], OKAY);
    golden[1] = db;
    loc_dirty[1] = 1;
    cycle();
    for (int k = 2; k < 6; k++) op_read(k, 1, 0);
    op_read(1, 1, 0);
    op_read(0, 1, 0);
    drain();
  endtask

  // Dirty victim, then a refill of the victim into the same location
  task automatic test_victim_refill();
    u_mem.lat_min = 60;
    u_mem.lat_max = 140;
    for (int k = 0; k < 4; k++) begin
      make_resident(10 + k, 5, 1);
      force_loc = 5;
      op_read(20 + k, 1, 0);
      op_read(10 + k, 1, 0);
      op_write(20 + k, rand_line(), rand_mask(), 1, 0);
      op_read(10 + k, 1, 0);
      force_loc = -1;
    end
    drain();

    // A fill that returns while its victim read still waits behind blocked reads
    make_resident(70, 20, 1);
    for (int k = 71; k < 75; k++) make_resident(k, k - 50, 0);
    u_mem.lat_min = 1;
    u_mem.lat_max = 2;
    rsp_ready_pct = 0;
    for (int k = 0; k < 8; k++) op_read(71 + k % 4, 1, 0);
    force_loc = 20;
    op_write(75, rand_line(), 64'h0000_FF00_0000_00F0, 1, 0);
    force_loc = -1;
    idle(40);
    rsp_ready_pct = 100;
    drain();
    u_mem.lat_min = 4;
    u_mem.lat_max = 60;
  endtask

  // A failed fill whose merge buffer holds acknowledged bytes
  task automatic test_fill_error();
    int errout_before = u_mem.errout_count;
    force_loc = 7;
    op_write(30, rand_line(), 64'h0000_00FF_FF00_0F0F, 1, 1);
    force_loc = -1;
    drain();
    if (u_mem.errout_count != errout_before + 1)
      fail("failed fill did not write its merge bytes out");
    if (loc_valid[7]) fail("failed fill left the location valid");
    op_read(30, 0, 0);
    op_read(31, 1, 1);
    op_read(31, 0, 0);
    drain();
  endtask

  // FILL BEAT CODES
  // A line whose two fill beats carry different codes takes the worse one,
  // DECERR over SLVERR over OKAY.
  function automatic bit [1:0] worse_code(bit [1:0] a, bit [1:0] b);
    if (a == DECERR || b == DECERR) return DECERR;
    if (a == SLVERR || b == SLVERR) return SLVERR;
    return OKAY;
  endfunction

  // A read miss, allocating or not, whose fill beats carry the given codes
  task automatic op_read_codes(int l, bit alloc, bit [1:0] code0, bit [1:0] code1);
    bit [1:0] code = worse_code(code0, code1);
    int loc = 0, id, m;
    while (line_locked(l)) cycle();
    wait_res(alloc ? 2 : 0, 0, alloc ? 1 : 0, 1);
    if (alloc) begin
      loc = pick_loc();
      while (loc < 0) begin
        cycle();
        loc = pick_loc();
      end
      if (loc_valid[loc]) drive_victim(loc, 0);
    end
    m = free_mshr();
    id = take_id(1, golden[l], code, code == OKAY);
    u_mem.beat_codes[la_of(line_tag[l])] = {code1, code0};
    drive_fetch(m, l, loc, alloc, 1, id, 0, 0);
    m_exp[m] = code;
    if (alloc) begin
      loc_valid[loc] = 1;
      loc_line[loc]  = l;
      loc_dirty[loc] = 0;
      where[l]       = loc;
      gpoison[l]     = 0;
    end
    cycle();
  endtask

  // Every pair of beat codes on an allocating fill, a non-allocating fill
  // and the refetch of a clean line with a double error. A failed refetch
  // leaves the line resident and clean, so its next read refetches it.
  task automatic test_fill_codes();
    bit [1:0] codes[3] = '{OKAY, SLVERR, DECERR};
    int refetch_before = u_mem.refetch_count;
    int refetch_err_before = n_refetch_err;
    int expected_err = 0;
    for (int a = 0; a < 3; a++)
      for (int b = 0; b < 3; b++) begin
        int k = 3 * a + b;
        force_loc = 100 + k;
        op_read_codes(k, 1, codes[a], codes[b]);
        force_loc = -1;
        op_read_codes(10 + k, 0, codes[a], codes[b]);
        drain();
        op_read(k, 1, 0);
        drain();
      end

    for (int a = 0; a < 3; a++)
      for (int b = 0; b < 3; b++) begin
        int k = 3 * a + b;
        int l = 20 + k;
        int loc = 200 + k;
        bit [1:0] code = worse_code(codes[a], codes[b]);
        int id;
        make_resident(l, loc, 0);
        flip_double(loc, (a + b) % 8);
        u_mem.beat_codes[la_of(line_tag[l])] = {codes[b], codes[a]};
        id = take_id(1, golden[l], code, code == OKAY);
        drive_dop(RD_HIT, loc, 0, id, 0, line_tag[l], 0, OKAY);
        cycle();
        drain();
        if (code != OKAY) expected_err++;
        op_read(l, 1, 0);
        drain();
      end
    if (u_mem.refetch_count - refetch_before != 9 + expected_err)
      fail($sformatf(
           "%0d refetches, expected %0d", u_mem.refetch_count - refetch_before, 9 + expected_err));
    if (n_refetch_err - refetch_err_before != expected_err)
      fail($sformatf(
           "%0d refetch errors reported, expected %0d",
           n_refetch_err - refetch_err_before,
           expected_err
           ));
  endtask

  // A double error in a clean line with a read, a full write and a partial write queued
  task automatic test_clean_double();
    int slot_f, slot_p, id;
    int refetch_before = u_mem.refetch_count;
    int unc_before = ev_uncorr;
    bit [511:0] df = rand_line(), dp = rand_line();
    bit [63:0] mp = 64'h0F0F_0000_FFFF_0000;
    make_resident(40, 9, 0);
    stage_write(df, '1, slot_f);
    stage_write(dp, mp, slot_p);
    flip(9, 5, 3);
    flip(9, 5, 40);
    id = take_id(1, golden[40], OKAY, 1);
    drive_dop(RD_HIT, 9, 0, id, 0, line_tag[40], 0, OKAY);
    cycle();
    id = take_id(0, 0, OKAY, 0);
    drive_dop(WR_FULL, 9, slot_f, id, 0, line_tag[40], 0, OKAY);
    golden[40] = df;
    cycle();
    id = take_id(0, 0, OKAY, 0);
    drive_dop(WR_MERGE, 9, slot_p, id, 0, line_tag[40], 1, OKAY);
    golden[40]   = merge(golden[40], dp, mp);
    loc_dirty[9] = 1;
    cycle();
    op_read(40, 1, 0);
    drain();
    if (u_mem.refetch_count != refetch_before + 1) fail("clean double error was not refetched");
    if (ev_uncorr == unc_before) fail("clean double error was not logged");
    if (last_ev_loc != (9 | 1 << 14) || last_ev_line != la_of(line_tag[40]))
      fail($sformatf("event location %h or line", last_ev_loc));
    if (n_refetch_ev != 1) fail($sformatf("%0d refetch events, expected 1", n_refetch_ev));
    if (n_refetch_err != 0) fail("refetch error reported for a good refetch");

    // A refetch that fails answers the read with an error, and the next read refetches again
    make_resident(41, 10, 0);
    flip(10, 1, 9);
    flip(10, 1, 33);
    u_mem.fail_rd[la_of(line_tag[41])] = 1;
    gpoison[41] = 8'h02;
    op_read(41, 1, 0);
    gpoison[41] = 0;
    op_read(41, 1, 0);
    drain();
    if (u_mem.refetch_count != refetch_before + 3) fail("failed refetch was not retried");
    if (n_refetch_err != 1)
      fail($sformatf("%0d refetch errors reported, expected 1", n_refetch_err));
    if (last_ev_loc != 10) fail($sformatf("beat 0 event location %h", last_ev_loc));

    // The op behind a failed refetch carries memory's code, here DECERR, for
    // a read and for a partial write into the failing word, while a write
    // that covers the word whole is applied
    make_resident(42, 12, 0);
    flip_double(12, 6);
    u_mem.fail_rd_code = DECERR;
    u_mem.fail_rd[la_of(line_tag[42])] = 1;
    id = take_id(1, 0, DECERR, 0);
    drive_dop(RD_HIT, 12, 0, id, 0, line_tag[42], 0, OKAY);
    cycle();
    drain();
    u_mem.fail_rd[la_of(line_tag[42])] = 1;
    stage_write(dp, 64'h0030_0000_0000_0000, slot_p);
    id = take_id(0, 0, DECERR, 0);
    drive_dop(WR_MERGE, 12, slot_p, id, 0, line_tag[42], 0, OKAY);
    cycle();
    drain();
    u_mem.fail_rd[la_of(line_tag[42])] = 1;
    stage_write(dp, 64'h00FF_0000_0000_0000, slot_p);
    id = take_id(0, 0, OKAY, 0);
    drive_dop(WR_MERGE, 12, slot_p, id, 0, line_tag[42], 0, OKAY);
    golden[42]    = merge(golden[42], dp, 64'h00FF_0000_0000_0000);
    loc_dirty[12] = 1;
    cycle();
    drain();
    u_mem.fail_rd_code = SLVERR;
    if (n_refetch_err != 4)
      fail($sformatf("%0d refetch errors reported, expected 4", n_refetch_err));
    op_read(42, 1, 0);
    drain();
  endtask

  // Double errors in a dirty line, met by reads, partial writes and the victim read
  task automatic test_dirty_double();
    int aw_before;
    int credits_before;
    make_resident(50, 11, 1);
    flip(11, 2, 7);
    flip(11, 2, 70);
    gpoison[50] = 8'h04;
    op_read(50, 1, 0);
    op_write(50, rand_line(), 64'h0000_0000_000F_0000, 1, 0);
    drain();
    if (u_dut.u_data_ram0.mem[11][128+:64] != 64'd0) fail("poisoned word lost its pattern");
    op_read(50, 1, 0);
    op_write(50, rand_line(), 64'h0000_0000_00FF_0000, 1, 0);
    op_read(50, 1, 0);
    drain();
    flip(11, 6, 1);
    flip(11, 6, 2);
    gpoison[50] = 8'h40;
    aw_before   = u_mem.aw_count;
    op_evict(11, 0);
    drain();
    if (u_mem.aw_count != aw_before) fail("a poisoned victim was written back");
    if (!lost[50]) fail("poisoned victim not recorded");
  endtask

  // Single-bit errors corrected on the fly and written back
  task automatic test_single();
    bit [575:0] good;
    int corr_before = ev_corr;
    make_resident(60, 13, 1);
    make_resident(61, 14, 0);
    good = stored(13);
    flip(13, 3, 17);
    flip(13, 7, 66);
    op_read(60, 1, 0);
    drain();
    if (stored(13) != good) fail("corrected line was not written back");
    if (ev_corr == corr_before) fail("corrected error was not logged");
    if (last_ev_loc != 13) fail("corrected event location");
    good = stored(14);
    flip(14, 0, 0);
    op_write(61, rand_line(), 64'h00FF, 1, 0);
    op_read(61, 1, 0);
    force_loc = 14;
    op_read(62, 1, 0);
    force_loc = -1;
    drain();
  endtask

  // Error answers that must not leak a resource or poison a line
  task automatic test_error_answers();
    int wb_err_before = n_wb_err;
    int poison_before = n_poison;
    int acks_before = n_ack;

    // partial writes of a poisoned line, back to back, with reads between
    for (int k = 0; k < 40; k++) begin
      if (k % 3 == 2) op_rderr(85);
      else op_rderr_write(85);
    end
    drain();
    if (n_ack - acks_before != 27)
      fail($sformatf("%0d error acks, expected 27", n_ack - acks_before));

    // failed write-around, then a read of memory
    op_write(86, rand_line(), 64'h0000_FFFF_0000_0000, 0, 1);
    drain();
    if (n_poison != poison_before) fail("failed write-around poisoned its line");
    if (n_wb_err != wb_err_before) fail("failed write-around reported a writeback error");
    if (sdat_wbt_valid != 0) fail("failed write-around left its tracker");
    op_read(86, 0, 0);
    op_read(86, 1, 0);
    drain();
  endtask

  // Two failed fills with merged bytes, the first write-out B held back. The
  // fill whose data returns first writes out first.
  task automatic test_errout_busy();
    int aw0 = u_mem.errout_aw_at.size();
    int b0 = u_mem.errout_b_at.size();
    int line[2] = '{80, 81};
    int mshr[2] = '{-1, -1};
    longint unlocked_at[2] = '{-1, -1};
    int first;
    int n = 0;
    u_mem.errout_b_delay = 300;
    force_loc = 30;
    op_write(line[0], rand_line(), 64'h0000_0000_00FF_FF00, 1, 1);
    force_loc = 31;
    op_write(line[1], rand_line(), 64'h0F00_0000_0000_00F0, 1, 1);
    force_loc = -1;
    for (int k = 0; k < 2; k++)
      for (int m = 0; m < MSHRS; m++) if (m_busy[m] && m_line[m] == line[k]) mshr[k] = m;
    if (mshr[0] < 0 || mshr[1] < 0) fail("failed fills have no MSHR");

    while (u_mem.errout_b_at.size() < b0 + 2) begin
      for (int k = 0; k < 2; k++)
      if (unlocked_at[k] < 0 && !line_locked(line[k])) unlocked_at[k] = cyc;
      cycle();
      if (++n > 5000) begin
        fail("write-outs did not finish");
        break;
      end
    end
    drain();
    if (u_mem.errout_aw_at.size() != aw0 + 2 || u_mem.errout_b_at.size() != b0 + 2)
      fail("expected two write-outs");
    else if (mshr[0] >= 0 && mshr[1] >= 0) begin
      first = done_at[mshr[0]] < done_at[mshr[1]] ? 0 : 1;
      if (u_mem.errout_b_at[b0] - u_mem.errout_aw_at[aw0] < 200) fail("first B was not delayed");
      if (u_mem.errout_aw_at[aw0+1] <= u_mem.errout_b_at[b0])
        fail("second write-out sent before the first B");
      if (done_at[mshr[1-first]] <= u_mem.errout_b_at[b0])
        fail("second failed fill finished before the first write-out B");
      // the cycle counters of the testbench and the memory model advance together
      if (unlocked_at[first] >= 0 && unlocked_at[first] <= u_mem.errout_b_at[b0])
        fail("first line unlocked before its write-out B");
      if (unlocked_at[1-first] >= 0 && unlocked_at[1-first] <= u_mem.errout_b_at[b0+1])
        fail("second line unlocked before its write-out B");
    end
    op_read(line[0], 1, 0);
    op_read(line[1], 1, 0);
    drain();
  endtask

  // CORRECTION WRITE-BACK AGAINST A YOUNGER WRITE
  // A dirty victim with a single-bit error is read for its writeback, and a
  // full-line write of the new line to the same location issues in the next
  // cycle. The corrected victim must never land on top of the new line. The
  // same order must hold when a clean line with a double error is refetched
  // while a younger write to its location is already in the pipeline.
  // PIPELINE EVENTS THAT THE RELOCATION TESTS MUST REACH
  int n_to_swap, n_dest_wait_rd, n_dest_wait_wr, n_dest_issue;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (u_dut.dq_issue && u_dut.u_issue.hd_to_swap) n_to_swap++;
      if (u_dut.dq_head_valid && u_dut.u_issue.hd_dest_wait) begin
        if (u_dut.u_issue.hd_ramrd) n_dest_wait_rd++;
        else n_dest_wait_wr++;
      end
      if (u_dut.dest_write) n_dest_issue++;
    end
  end

  int watch_loc = -1;
  longint watch_rd[$];
  longint watch_wr[$];

  always @(posedge clk) begin
    if (watch_loc >= 0 && u_dut.u_data_ram0.en && u_dut.u_data_ram0.addr == watch_loc) begin
      if (u_dut.u_data_ram0.we) watch_wr.push_back(cyc);
      else watch_rd.push_back(cyc);
    end
  end

  // Mode 0 runs the pair alone, mode 1 puts reads of other lines behind it so
  // that both writes pass through the write queue, and mode 2 backs the queue
  // up first so that the pair issues from a full queue.
  task automatic wb_order_case(int victim, int line, int loc, int mode, bit double_err);
    int slot, id;
    bit [511:0] data = rand_line();
    make_resident(victim, loc, !double_err);
    for (int k = 0; k < 3; k++) make_resident(90 + k, 40 + k, 0);
    stage_write(data, '1, slot);
    if (double_err) begin
      flip(loc, 3, 5);
      flip(loc, 3, 50);
    end else begin
      flip(loc, 6, 21);
    end
    if (mode == 2) begin
      rsp_ready_pct = 0;
      for (int k = 0; k < 8; k++) op_read(90 + k % 3, 1, 0);
    end
    wait_res(2, 0, 1, 0);
    watch_loc = loc;
    watch_rd.delete();
    watch_wr.delete();
    if (double_err) begin
      id = take_id(1, golden[victim], OKAY, 1);
      drive_dop(RD_HIT, loc, 0, id, 0, line_tag[victim], 0, OKAY);
      cycle();
      where[victim] = -1;
    end else begin
      drive_victim(loc, 0);
      cycle();
    end
    id = take_id(0, 0, OKAY, 0);
    drive_dop(WR_FULL, loc, slot, id, 0, line_tag[line], 0, OKAY);
    loc_valid[loc] = 1;
    loc_line[loc]  = line;
    loc_dirty[loc] = 1;
    where[line]    = loc;
    gpoison[line]  = 0;
    golden[line]   = data;
    flipped[loc]   = 0;
    cycle();
    if (mode == 1) for (int k = 0; k < 6; k++) op_read(90 + k % 3, 1, 0);
    idle(12);
    rsp_ready_pct = 100;
    drain();
    watch_loc = -1;
    if (watch_wr.size() != 2 || watch_rd.size() != (double_err ? 2 : 1))
      fail($sformatf("location %0d saw reads %p and writes %p", loc, watch_rd, watch_wr));
    op_read(line, 1, 0);
    drain();
  endtask

  task automatic test_wb_order();
    for (int mode = 0; mode < 3; mode++) begin
      wb_order_case(0, 1, 3, mode, 0);
      wb_order_case(4, 5, 6, mode, 1);
      if (where[0] >= 0 || where[4] >= 0) fail("replaced line still mapped");
    end
  endtask

  // RELOCATION DRIVERS
  // These play the part of the relocation engine in slice control: capture,
  // writes merged while the line is locked, the destination commit with its
  // source read, and the release.
  function automatic bit [7:0] full_words(bit [63:0] mask);
    bit [7:0] f;
    for (int w = 0; w < 8; w++) f[w] = &mask[8*w+:8];
    return f;
  endfunction

  task automatic capture(int t, int l);
    while (sw_busy[t]) cycle();
    while (line_locked(l) || where[l] < 0) cycle();
    sw_busy[t]    = 1;
    sw_sent[t]    = 0;
    sw_line[t]    = l;
    sw_written[t] = 0;
    line_mshr[l]  = 1;
    loc_mshr[where[l]] = 1;
  endtask

  // A write to a captured line. Before the source read it is a read-merge-write
  // at the source location with the line's dirty state, answered as a write
  // to the line out of motion: a clean line with a double error is refetched
  // first, and in a dirty one bytes aimed at a word that stays uncorrectable
  // are dropped with SLVERR. After the source read it merges into the swap
  // entry under the same rule.
  task automatic swap_write(int t, bit [511:0] data, bit [63:0] mask, bit [1:0] resp);
    int slot, id;
    int l = sw_line[t];
    int src = where[l];
    bit dirty = loc_dirty[src] || sw_written[t] != 0;
    bit [7:0] bad;
    wait_res(1, 1, 0, 0);
    stage_write(data, mask, slot);
    if (!sw_sent[t]) begin
      bad = dirty ? (gpoison[l] | dbl_words[src]) : dbl_words[src];
      if (!dirty && bad != 0) begin
        bad = 0;
        dbl_words[src] = 0;
        flipped[src] = 0;
      end
      sw_written[t] |= mask;
    end else begin
      bad = gpoison[l];
    end
    for (int w = 0; w < 8; w++) begin
      if (bad[w] && mask[8*w+:8] != 8'hFF && mask[8*w+:8] != 8'h00) begin
        mask[8*w+:8] = 8'h00;
        resp = SLVERR;
      end
      if (mask[8*w+:8] == 8'hFF) bad[w] = 0;
    end
    if (!sw_sent[t]) begin
      if (dirty) gpoison[l] = bad;
      dbl_words[src] = bad;
    end else begin
      gpoison[l] = bad;
    end
    golden[l] = merge(golden[l], data, mask);
    id = take_id(0, 0, resp, 0);
    drive_dop(SWAP_WR, sw_sent[t] ? 0 : src, slot, id, 0, line_tag[l], dirty, OKAY);
    sctl_dop_trk = t;
    cycle();
  endtask

  // The destination commit. A dirty victim at the destination is read out
  // first, as the commit of a destination pass enqueues it.
  task automatic drive_move(int t, int dest);
    int l = sw_line[t];
    int src = where[l];
    bit dirty = loc_dirty[src] || sw_written[t] != 0;
    drive_dop(SWAP_RD, src, 0, 0, 0, line_tag[l], dirty, OKAY);
    sctl_dop_trk  = t;
    sctl_dop_loc2 = dest;
    if (dirty) gpoison[l] = (gpoison[l] | dbl_words[src]) & ~full_words(sw_written[t]);
    sw_sent[t]      = 1;
    sw_dest[t]      = dest;
    loc_valid[src]  = 0;
    loc_mshr[src]   = 0;
    loc_valid[dest] = 1;
    loc_line[dest]  = l;
    loc_dirty[dest] = dirty;
    loc_mshr[dest]  = 1;
    flipped[dest]   = 0;
    where[l]        = dest;
    line_mshr[l]    = 0;
  endtask

  task automatic move(int t, int dest);
    wait_res(2, 0, 1, 0);
    if (loc_valid[dest]) begin
      drive_victim(dest, 0);
      if (sctl_dop_valid) cycle();
    end
    drive_move(t, dest);
    cycle();
  endtask

  task automatic wait_release(int t);
    int n = 0;
    while (sw_busy[t]) begin
      cycle();
      if (++n > 5000) begin
        fail($sformatf("swap entry %0d was not released", t));
        return;
      end
    end
  endtask

  // A line taken through a whole move, with writes merged before the source
  // read and ops on the destination right behind it
  task automatic relocate(int t, int l, int dest, int pre_writes, int post_ops);
    capture(t, l);
    for (int k = 0; k < pre_writes; k++) swap_write(t, rand_line(), rand_mask(), OKAY);
    move(t, dest);
    for (int k = 0; k < post_ops; k++) begin
      case ($urandom_range(3))
        0: op_read(l, 1, 0);
        1: op_write(l, rand_line(), '1, 1, 0);
        default: op_write(l, rand_line(), rand_mask(), 1, 0);
      endcase
    end
  endtask

  // DIRECTED RELOCATION CASES
  // Writes before and after the source read, reads and writes of the
  // destination while its write is pending, and reuse of the source
  task automatic test_swap();
    int src, dest;
    for (int k = 0; k < 8; k++) make_resident(k, 100 + k, k % 2);
    for (int k = 0; k < 8; k++) begin
      relocate(k, k, 200 + k, k % 4, k / 2);
      if (k % 3 == 0) wait_release(k);
    end
    drain();
    for (int k = 0; k < 8; k++) op_read(k, 1, 0);
    drain();

    // a second move of the same lines, back to the old locations, with
    // full-line writes to the source location right after each move
    for (int k = 0; k < 8; k++) begin
      src = where[k];
      relocate(8 + k, k, 100 + k, 1, 1);
      force_loc = src;
      op_write(20 + k, rand_line(), '1, 1, 0);
      force_loc = -1;
    end
    drain();

    // a read of the destination issued in the cycle after the source read
    // waits for the destination write and sees every merged write
    make_resident(30, 300, 1);
    capture(3, 30);
    swap_write(3, rand_line(), 64'h0000_0000_FFFF_0000, OKAY);
    move(3, 301);
    op_read(30, 1, 0);
    op_write(30, rand_line(), 64'h00FF_0000_0000_0000, 1, 0);
    op_read(30, 1, 0);
    drain();
    if (released_at[3] == 0) fail("swap entry 3 never released");

    // partial and full writes to the destination while its source read is
    // in flight and after it, then a read
    make_resident(31, 302, 0);
    capture(5, 31);
    move(5, 303);
    op_write(31, rand_line(), 64'h0000_FFFF_0000_00FF, 1, 0);
    op_write(31, rand_line(), '1, 1, 0);
    op_write(31, rand_line(), 64'hF000_0000_0000_000F, 1, 0);
    op_read(31, 1, 0);
    drain();
    $display("merged at the head %0d, reads held %0d, writes held %0d, destination writes %0d",
             n_to_swap, n_dest_wait_rd, n_dest_wait_wr, n_dest_issue);
    if (n_to_swap == 0 || n_dest_wait_rd == 0 || n_dest_wait_wr == 0)
      fail("a head op never met a pending destination");
    if (n_dest_issue != n_released) fail("destination writes and releases differ");
  endtask

  // Errors found by the source read of a line in motion
  task automatic test_swap_errors();
    int refetch_before = u_mem.refetch_count;
    int corr_before = ev_corr;
    int unc_before = ev_uncorr;

    // single-bit errors in a clean and a dirty line are corrected and logged
    make_resident(40, 400, 0);
    make_resident(41, 401, 1);
    flip(400, 2, 11);
    flip(401, 7, 70);
    relocate(0, 40, 410, 0, 0);
    relocate(1, 41, 411, 1, 0);
    drain();
    if (ev_corr != corr_before + 2)
      fail($sformatf("%0d corrected events, expected 2", ev_corr - corr_before));
    op_read(40, 1, 0);
    op_read(41, 1, 0);
    drain();

    // double errors in a dirty line travel as poison, a merge that covers a
    // word whole clears it, and a partial write into a poisoned word fails
    make_resident(42, 402, 1);
    flip_double(402, 1);
    flip_double(402, 4);
    flip_double(402, 6);
    capture(2, 42);
    swap_write(2, rand_line(), 64'h00FF_0000_0000_0000, OKAY);
    swap_write(2, rand_line(), 64'h0000_0000_000F_0000, OKAY);
    move(2, 412);
    if (gpoison[42] != 8'h12) fail($sformatf("reference poison %h, expected 12", gpoison[42]));
    op_write(42, rand_line(), 64'h0000_0000_0000_FF00, 1, 0);
    op_write(42, rand_line(), 64'h0000_000F_0000_0000, 1, 0);
    op_read(42, 1, 0);
    drain();
    if (ev_uncorr == unc_before) fail("double errors in motion not logged");
    op_read(42, 1, 0);
    op_write(42, rand_line(), 64'h0000_00FF_0000_0000, 1, 0);
    op_read(42, 1, 0);
    drain();

    // a double error in a clean line is refetched into the swap entry
    make_resident(43, 403, 0);
    flip_double(403, 5);
    relocate(3, 43, 413, 0, 2);
    drain();
    if (u_mem.refetch_count != refetch_before + 1) fail("clean line in motion was not refetched");
    op_read(43, 1, 0);
    drain();

    // a refetch with ops behind the source read on the destination
    make_resident(44, 404, 0);
    make_resident(45, 405, 1);
    flip_double(404, 0);
    capture(4, 44);
    capture(5, 45);
    move(4, 414);
    move(5, 415);
    op_write(44, rand_line(), 64'hFFFF_0000_0000_0000, 1, 0);
    op_read(45, 1, 0);
    op_read(44, 1, 0);
    drain();
    if (u_mem.refetch_count != refetch_before + 2) fail("second clean refetch missing");

    // a failed refetch leaves the word uncorrectable at the destination
    make_resident(46, 406, 0);
    flip_double(406, 3);
    u_mem.fail_rd[la_of(line_tag[46])] = 1;
    relocate(6, 46, 416, 0, 0);
    drain();
    if (n_refetch_err == 0) fail("failed refetch in motion not reported");
    if (stored(416)[256+8*3+:8] == 8'h00 && stored(416)[192+:64] == 64'd0)
      fail("poison pattern not written at the destination");
    refetch_before = u_mem.refetch_count;
    op_read(46, 1, 0);
    drain();
    if (u_mem.refetch_count != refetch_before + 1) fail("poisoned clean line was not refetched");

    // a partial write before the source read of a clean line with a double
    // error refetches the line, merges into memory's data and returns OKAY
    make_resident(47, 407, 0);
    flip_double(407, 2);
    refetch_before = u_mem.refetch_count;
    capture(7, 47);
    swap_write(7, rand_line(), 64'h0000_0000_000F_0000, OKAY);
    move(7, 417);
    drain();
    if (u_mem.refetch_count != refetch_before + 1)
      fail("clean line with a write merged before its source read was not refetched");
    if (gpoison[47] != 0) fail("clean line with a write merged before its source read poisoned");
    op_read(47, 1, 0);
    drain();

    // in a dirty line a write before the source read into the failing word
    // is answered SLVERR, and one that covers another failing word clears it
    make_resident(48, 408, 1);
    flip_double(408, 5);
    flip_double(408, 1);
    capture(8, 48);
    swap_write(8, rand_line(), 64'h0000_0F00_0000_0000, OKAY);
    swap_write(8, rand_line(), 64'h0000_0000_0000_FF00, OKAY);
    move(8, 418);
    if (gpoison[48] != 8'h20) fail($sformatf("reference poison %h, expected 20", gpoison[48]));
    drain();
    op_read(48, 1, 0);
    drain();
  endtask

  // Destination writes under a full queue. First the head is blocked by
  // response backpressure behind the source reads, then the head can issue
  // every cycle, then fills stream in beside it.
  task automatic test_swap_priority();
    int rsp0;
    for (int k = 0; k < 4; k++) make_resident(50 + k, 500 + k, 1);
    for (int k = 0; k < 4; k++) make_resident(55 + k, 505 + k, 0);
    for (int k = 0; k < 4; k++) capture(k, 50 + k);
    rsp_ready_pct = 0;
    for (int k = 0; k < 4; k++) op_read(55 + k, 1, 0);
    for (int k = 0; k < 4; k++) move(k, 510 + k);
    while (dop_credits > 0) op_read(55 + dop_credits % 4, 1, 0);
    idle(40);
    for (int k = 0; k < 4; k++)
    if (sw_busy[k]) fail($sformatf("swap entry %0d waits behind a blocked queue", k));
    rsp_ready_pct = 100;
    drain();

    for (int k = 0; k < 4; k++) capture(4 + k, 50 + k);
    for (int k = 0; k < 4; k++) move(4 + k, 520 + k);
    rsp0 = n_rsp;
    for (int k = 0; k < 28; k++) op_read(55 + k % 4, 1, 0);
    for (int k = 0; k < 4; k++)
    if (sw_busy[4 + k]) fail($sformatf("swap entry %0d waits behind queued reads", 4 + k));
    if (n_rsp - rsp0 >= 28) fail("queued reads finished before the swap entries were checked");
    drain();

    u_mem.lat_min = 1;
    u_mem.lat_max = 3;
    for (int k = 0; k < 4; k++) capture(8 + k, 50 + k);
    for (int k = 0; k < 4; k++) move(8 + k, 530 + k);
    for (int k = 0; k < 16; k++) op_read(60 + k, 1, 0);
    for (int k = 0; k < 4; k++) wait_release(8 + k);
    drain();
    u_mem.lat_min = 4;
    u_mem.lat_max = 60;
  endtask

  // THROUGHPUT WITH RELOCATION
  // Read hits over 32 lines, offered one per cycle or one per two cycles,
  // with one row of 16 moves per 64 reads when relocation is on. A row's
  // source reads are spread over the row's reads, and the lines move between
  // two groups of 16 locations.
  task automatic reloc_stream(int reads, int gap, bit reloc, output real rate, output real ops_rate);
    int issued = 0, moved = 0, row_moves = 0, group = 0;
    int rsp0 = n_rsp, dest0 = n_dest_issue, ret0 = n_retired;
    longint c0;
    for (int k = 0; k < 32; k++) if (!loc_valid[k]) make_resident(k, k, 1);
    for (int k = 0; k < 16; k++) if (where[64+k] < 0) make_resident(64 + k, 600 + k, k % 2);
    drain();
    c0 = cyc;
    while (issued < reads) begin
      bit slot = (cyc - c0) % gap == 0;
      if (reloc && issued % 64 == 0 && row_moves == 16) row_moves = 0;
      if (reloc && row_moves < 16 && issued >= 4 * row_moves + 64 * (issued / 64) &&
          dop_credits > 0 && !sw_busy[row_moves] && !(slot && issued % 4 != 0)) begin
        int t = row_moves;
        int l = 64 + t;
        sw_busy[t]    = 1;
        sw_line[t]    = l;
        sw_written[t] = 0;
        drive_move(t, (where[l] < 700 ? 700 : 600) + t);
        row_moves++;
        moved++;
      end else if (slot && dop_credits > 0 && free_id() >= 0) begin
        int loc = issued % 32;
        int l = loc_line[loc];
        int id = take_id(1, golden[l], OKAY, 1);
        drive_dop(RD_HIT, loc, 0, id, 0, line_tag[l], 1, OKAY);
        issued++;
      end
      cycle();
    end
    while (n_rsp - rsp0 < reads) cycle();
    rate = real'(n_rsp - rsp0) / real'(cyc - c0);
    ops_rate = real'(n_retired - ret0 + n_dest_issue - dest0) / real'(cyc - c0);
    drain();
    if (moved != 0 && n_dest_issue - dest0 != moved)
      fail($sformatf("%0d moves but %0d destination writes", moved, n_dest_issue - dest0));
  endtask

  task automatic test_reloc_perf();
    real base_half, reloc_half, base_full, reloc_full, ops_base, ops_half, ops_full, ops_full0;
    reloc_stream(2048, 2, 0, base_half, ops_base);
    reloc_stream(2048, 2, 1, reloc_half, ops_half);
    reloc_stream(2048, 1, 0, base_full, ops_full0);
    reloc_stream(2048, 1, 1, reloc_full, ops_full);
    $display("FIGURE sdat_reloc_rd_hit_half_rate_off %0.3f", base_half);
    $display("FIGURE sdat_reloc_rd_hit_half_rate_on %0.3f", reloc_half);
    $display("FIGURE sdat_reloc_rd_hit_full_rate_off %0.3f", base_full);
    $display("FIGURE sdat_reloc_rd_hit_full_rate_on %0.3f", reloc_full);
    $display("FIGURE sdat_reloc_ops_per_cycle_full_rate_on %0.3f", ops_full);
    // The port peak is half a line per cycle per slice, and three points of
    // it are 0.015 lines per cycle.
    if (reloc_half < base_half - 0.015)
      fail($sformatf("relocation costs %0.3f lines per cycle at the port peak", base_half - reloc_half));
    if (ops_full < 0.95) fail("data pipeline idles under relocation at full load");
  endtask

  // INTERLEAVED FILL BEATS
  // The memory sends the first beat of another line between the two beats of
  // a line, for fills, a merged fill and a refetch at once.
  task automatic test_fill_interleave();
    int refetch_before = u_mem.refetch_count;
    u_mem.lat_min = 20;
    u_mem.lat_max = 24;
    u_mem.beat0_pct = 100;
    u_mem.ar_ready_pct = 100;
    make_resident(70, 700, 0);
    flip_double(700, 2);
    for (int k = 0; k < 8; k++) begin
      force_loc = 710 + k;
      if (k == 3) op_write(71 + k, rand_line(), 64'h0000_FF00_00FF_0000, 1, 0);
      else op_read(71 + k, 1, 0);
      if (k == 4) op_read(70, 1, 0);
    end
    force_loc = -1;
    drain();
    if (u_mem.interleaved < 4)
      fail($sformatf("memory interleaved only %0d bursts", u_mem.interleaved));
    if (u_mem.refetch_count != refetch_before + 1) fail("refetch among the fills missing");
    for (int k = 0; k < 8; k++) op_read(71 + k, 1, 0);
    op_read(70, 1, 0);
    drain();
    u_mem.beat0_pct = 50;
    random_traffic(1500, 0, 0, 0, 0);
    $display("interleaved bursts %0d", u_mem.interleaved);
    u_mem.lat_min = 4;
    u_mem.lat_max = 60;
  endtask

  // RESET UNDER TRAFFIC
  // Everything on chip is lost, so the reference restarts from what memory
  // holds once the writes in flight are dropped with it.
  task automatic reset_mid_traffic();
    @(negedge clk);
    rst_n = 1'b0;
    xsl_req_valid = 0;
    sctl_dop_valid = 0;
    sctl_fetch_valid = 0;
    repeat (3) @(negedge clk);
    for (int l = 0; l < NLINES; l++) begin
      golden[l] = u_mem.peek(la_of(line_tag[l]));
      gpoison[l] = 0;
      lost[l] = 0;
      where[l] = -1;
      line_mshr[l] = 0;
    end
    for (int loc = 0; loc < LOCS; loc++) begin
      loc_valid[loc] = 0;
      loc_dirty[loc] = 0;
      loc_mshr[loc]  = 0;
      flipped[loc]   = 0;
    end
    for (int m = 0; m < MSHRS; m++) m_busy[m] = 0;
    for (int i = 0; i < 512; i++) id_busy[i] = 0;
    exp_poison.delete();
    u_mem.fail_rd.delete();
    u_mem.beat_codes.delete();
    u_mem.fail_wr.delete();
    release_m = -1;
    dop_credits = DOP_DEPTH;
    wd_credits = WD_LINES;
    wbt_credits = WBTS - 1;
    rst_n = 1'b1;
    idle(3);
  endtask

  // THROUGHPUT
  real fig_rd, fig_wr, fig_mrg, fig_mix, fig_rmix;

  task automatic stream(int kind_sel, int ops, output real rate);
    int slots[$];
    bit [511:0] sdata[$];
    int issued = 0, staged = 0, writes = 0;
    longint c0;
    int r0;
    bit [63:0] m = kind_sel == 2 ? 64'h00FF_00FF_00FF_00FF : '1;
    bit mix[] = new[ops];
    foreach (mix[k]) mix[k] = $urandom_range(1);
    for (int k = 0; k < ops; k++)
      if (kind_sel == 1 || kind_sel == 2 || (kind_sel == 3 && k % 2 == 1) ||
          (kind_sel == 4 && mix[k]))
        writes++;
    for (int k = 0; k < 32; k++) if (!loc_valid[k]) make_resident(k, k, 1);
    drain();
    c0 = cyc;
    r0 = n_retired;
    while (issued < ops) begin
      bit want_wr = kind_sel == 1 || kind_sel == 2 || (kind_sel == 3 && (issued % 2 == 1)) ||
          (kind_sel == 4 && mix[issued]);
      if (staged < writes && wd_credits > 0 && slots.size() < 4) begin
        bit [511:0] d = rand_line();
        xsl_req_valid = 1;
        xsl_req = 48'd1;
        xsl_wdata = d;
        xsl_wmask = m;
        slots.push_back(sdat_in_wslot);
        sdata.push_back(d);
        wd_credits--;
        staged++;
      end
      if (dop_credits > 0 && free_id() >= 0 && (!want_wr || slots.size() > 1 ||
                                                 (slots.size() > 0 && staged == writes))) begin
        int loc = issued % 32;
        int l = loc_line[loc];
        int id;
        if (want_wr) begin
          id = take_id(0, 0, OKAY, 0);
          drive_dop(kind_sel == 2 ? WR_MERGE : WR_FULL, loc, slots.pop_front(), id, 0, line_tag[l],
                    1, OKAY);
          golden[l]  = merge(golden[l], sdata.pop_front(), m);
          gpoison[l] = 0;
        end else begin
          id = take_id(1, golden[l], OKAY, 1);
          drive_dop(RD_HIT, loc, 0, id, 0, line_tag[l], 1, OKAY);
        end
        issued++;
      end
      cycle();
    end
    while (n_retired - r0 < ops) cycle();
    rate = real'(n_retired - r0) / real'(cyc - c0);
    drain();
  endtask

  task automatic test_perf();
    stream(0, 2000, fig_rd);
    stream(1, 2000, fig_wr);
    stream(2, 2000, fig_mrg);
    stream(3, 2000, fig_mix);
    stream(4, 2000, fig_rmix);
    $display("FIGURE sdat_rd_hit_ops_per_cycle %0.3f", fig_rd);
    $display("FIGURE sdat_wr_full_ops_per_cycle %0.3f", fig_wr);
    $display("FIGURE sdat_wr_merge_ops_per_cycle %0.3f", fig_mrg);
    $display("FIGURE sdat_rd_wr_alternate_ops_per_cycle %0.3f", fig_mix);
    $display("FIGURE sdat_rd_wr_random_ops_per_cycle %0.3f", fig_rmix);
    if (fig_rd < 0.95 || fig_wr < 0.95) fail("read or write stream below one op per cycle");
    if (fig_mrg < 0.45) fail("merge stream below one op per two cycles");
  endtask

  // TEST SELECTION
  initial begin
    int seed;
    int ops;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "sdat_random";
    if (!$value$plusargs("name=%s", run_name)) run_name = test_name;
    if (!$value$plusargs("ops=%d", ops)) ops = 3000;
    xsl_req_valid = 0;
    xsl_req = 0;
    xsl_wdata = 0;
    xsl_wmask = 0;
    sctl_dop_valid = 0;
    sctl_dop_kind = 0;
    sctl_dop_loc = 0;
    sctl_dop_loc2 = 0;
    sctl_dop_trk = 0;
    sctl_dop_wslot = 0;
    sctl_dop_port = 0;
    sctl_dop_token = 0;
    sctl_dop_mshr = 0;
    sctl_dop_tag = 0;
    sctl_dop_dirty = 0;
    sctl_dop_part = 0;
    sctl_dop_resp = 0;
    sctl_fetch_valid = 0;
    sctl_fetch_mshr = 0;
    sctl_fetch_tag = 0;
    sctl_fetch_loc = 0;
    sctl_fetch_install = 0;
    sctl_fetch_fwd = 0;
    sctl_fetch_port = 0;
    sctl_fetch_token = 0;
    sctl_fetch_merge = 0;
    sctl_fetch_part = 0;
    sl_rsp_ready = 0;
    for (int k = 0; k < loc_pool; k++) begin
      loc_map[k] = k < loc_pool / 2 ? k : $urandom_range(LOCS - 1);
      for (int j = 0; j < k; j++)
      if (loc_map[j] == loc_map[k]) loc_map[k] = (loc_map[k] + 97) % LOCS;
    end
    for (int l = 0; l < NLINES; l++) begin
      line_tag[l] = $urandom;
      for (int k = 0; k < l; k++) if (line_tag[k] == line_tag[l]) line_tag[l] ^= 32'h1 << l % 32;
      golden[l] = u_mem.init_line(la_of(line_tag[l]));
      where[l]  = -1;
    end
    repeat (5) @(negedge clk);
    rst_n = 1;
    idle(5);
    if (rready !== 1'b1 || bready !== 1'b1) fail("RREADY or BREADY low after reset");
    case (test_name)
`ifdef BSLC_TB_RUN_SDAT_RANDOM
      "sdat_random": random_traffic(ops, 0, 0, 0, 0);
      "sdat_reloc_random": begin
        reloc_pct = 20;
        random_traffic(ops, 0, 0, 0, 0);
      end
      "sdat_reloc_random_err": begin
        reloc_pct = 15;
        u_mem.ar_ready_pct = 40;
        u_mem.aw_ready_pct = 40;
        u_mem.w_ready_pct = 40;
        rsp_ready_pct = 60;
        random_traffic(ops, 5, 5, 5, 2);
      end
      "sdat_reset": begin
        u_mem.ar_ready_pct = 50;
        rsp_ready_pct = 70;
        random_traffic(ops / 2, 5, 5, 5, 2);
        reset_mid_traffic();
        random_traffic(ops / 2, 5, 5, 5, 2);
      end
`endif
`ifdef BSLC_TB_RUN_SDAT_ERR
      "sdat_random_err": begin
        u_mem.beat0_pct = 30;
        u_mem.ar_ready_pct = 40;
        u_mem.aw_ready_pct = 40;
        u_mem.w_ready_pct = 40;
        rsp_ready_pct = 60;
        random_traffic(ops, 5, 5, 5, 2);
      end
      "sdat_fill_error": test_fill_error();
      "sdat_fill_codes": test_fill_codes();
      "sdat_error_answers": test_error_answers();
      "sdat_errout_busy": test_errout_busy();
`endif
`ifdef BSLC_TB_RUN_SDAT_LINES
      "sdat_op2": test_op2();
      "sdat_victim_refill": test_victim_refill();
      "sdat_single": test_single();
`endif
`ifdef BSLC_TB_RUN_SDAT_DOUBLE
      "sdat_clean_double": test_clean_double();
      "sdat_dirty_double": test_dirty_double();
`endif
`ifdef BSLC_TB_RUN_SDAT_ORDER
      "sdat_wb_order": test_wb_order();
      "sdat_fill_interleave": test_fill_interleave();
`endif
`ifdef BSLC_TB_RUN_SDAT_SWAP
      "sdat_swap": test_swap();
      "sdat_swap_priority": test_swap_priority();
`endif
`ifdef BSLC_TB_RUN_SDAT_SWAP_ERRORS
      "sdat_swap_errors": test_swap_errors();
`endif
`ifdef BSLC_TB_RUN_SDAT_PERF
      "sdat_perf": test_perf();
      "sdat_reloc_perf": test_reloc_perf();
`endif
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    final_check();
    $display("responses %0d acks %0d fills %0d poison %0d corrected %0d uncorrectable %0d", n_rsp,
             n_ack, n_done, n_poison, ev_corr, ev_uncorr);
    $display("downstream reads %0d writes %0d refetches %0d write-outs %0d in %0d cycles",
             u_mem.ar_count, u_mem.aw_count, u_mem.refetch_count, u_mem.errout_count, cyc);
    errors += u_dut.u_sdat_chk.failures;
    if (errors == 0) $display("TEST PASSED %s", run_name);
    else $fatal(1, "TEST FAILED %s with %0d errors", run_name, errors);
    $finish;
  end

endmodule
