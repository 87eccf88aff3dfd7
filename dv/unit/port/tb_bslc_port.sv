// Unit testbench of the port ingress against a byte-image reference.
`timescale 1ns / 1ps

module tb_bslc_port #(
    parameter string TEST = "basic"
);

  localparam int PORT = 1;
  localparam int WINDOW = 32'h1_0000;  // bytes of address space the tests use

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic blk_init_done = 1'b0;
  longint unsigned cycle = 0;

  always #1.5625 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT SIGNALS
  logic [7:0] s_axi_awid, s_axi_arid;
  logic [39:0] s_axi_awaddr, s_axi_araddr;
  logic [7:0] s_axi_awlen, s_axi_arlen;
  logic [2:0] s_axi_awsize, s_axi_arsize;
  logic [1:0] s_axi_awburst, s_axi_arburst;
  logic s_axi_awlock, s_axi_arlock;
  logic [3:0] s_axi_awcache, s_axi_arcache;
  logic [2:0] s_axi_awprot, s_axi_arprot;
  logic [3:0] s_axi_awqos, s_axi_arqos;
  logic [3:0] s_axi_awuser, s_axi_aruser;
  logic s_axi_awvalid, s_axi_awready, s_axi_arvalid, s_axi_arready;
  logic [255:0] s_axi_wdata;
  logic [ 31:0] s_axi_wstrb;
  logic s_axi_wlast, s_axi_wvalid, s_axi_wready;
  logic [7:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_bvalid, s_axi_bready;
  logic [  7:0] s_axi_rid;
  logic [255:0] s_axi_rdata;
  logic [  1:0] s_axi_rresp;
  logic s_axi_rlast, s_axi_rvalid, s_axi_rready;

  logic [3:0] port_voq_valid;
  logic [191:0] port_voq_req;
  logic [2047:0] port_voq_wdata;
  logic [255:0] port_voq_wmask;
  logic [3:0] xbar_voq_ready;
  logic xbar_rsp_valid;
  logic [10:0] xbar_rsp_meta;
  logic [511:0] xbar_rsp_data;
  logic [3:0] xbar_ack_valid;
  logic [43:0] xbar_ack_meta;
  logic port_rsp_busy;

  logic [39:0] pt_awaddr, pt_araddr;
  logic [7:0] pt_awlen, pt_arlen;
  logic [2:0] pt_awsize, pt_arsize;
  logic [1:0] pt_awburst, pt_arburst;
  logic pt_awlock, pt_arlock;
  logic [3:0] pt_awcache, pt_arcache;
  logic [2:0] pt_awprot, pt_arprot;
  logic [3:0] pt_awqos, pt_arqos;
  logic pt_awvalid, pt_awready, pt_arvalid, pt_arready;
  logic [255:0] pt_wdata;
  logic [ 31:0] pt_wstrb;
  logic pt_wlast, pt_wvalid, pt_wready;
  logic [1:0] pt_bresp;
  logic pt_bvalid;
  logic [255:0] pt_rdata;
  logic [1:0] pt_rresp;
  logic pt_rlast, pt_rvalid;

  bslc_port #(
      .PORT(PORT)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .blk_init_done (blk_init_done),
      .s_axi_awid    (s_axi_awid),
      .s_axi_awaddr  (s_axi_awaddr),
      .s_axi_awlen   (s_axi_awlen),
      .s_axi_awsize  (s_axi_awsize),
      .s_axi_awburst (s_axi_awburst),
      .s_axi_awlock  (s_axi_awlock),
      .s_axi_awcache (s_axi_awcache),
      .s_axi_awprot  (s_axi_awprot),
      .s_axi_awqos   (s_axi_awqos),
      .s_axi_awuser  (s_axi_awuser),
      .s_axi_awvalid (s_axi_awvalid),
      .s_axi_awready (s_axi_awready),
      .s_axi_wdata   (s_axi_wdata),
      .s_axi_wstrb   (s_axi_wstrb),
      .s_axi_wlast   (s_axi_wlast),
      .s_axi_wvalid  (s_axi_wvalid),
      .s_axi_wready  (s_axi_wready),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .s_axi_arid    (s_axi_arid),
      .s_axi_araddr  (s_axi_araddr),
      .s_axi_arlen   (s_axi_arlen),
      .s_axi_arsize  (s_axi_arsize),
      .s_axi_arburst (s_axi_arburst),
      .s_axi_arlock  (s_axi_arlock),
      .s_axi_arcache (s_axi_arcache),
      .s_axi_arprot  (s_axi_arprot),
      .s_axi_arqos   (s_axi_arqos),
      .s_axi_aruser  (s_axi_aruser),
      .s_axi_arvalid (s_axi_arvalid),
      .s_axi_arready (s_axi_arready),
      .s_axi_rid     (s_axi_rid),
      .s_axi_rdata   (s_axi_rdata),
      .s_axi_rresp   (s_axi_rresp),
      .s_axi_rlast   (s_axi_rlast),
      .s_axi_rvalid  (s_axi_rvalid),
      .s_axi_rready  (s_axi_rready),
      .port_voq_valid(port_voq_valid),
      .port_voq_req  (port_voq_req),
      .port_voq_wdata(port_voq_wdata),
      .port_voq_wmask(port_voq_wmask),
      .xbar_voq_ready(xbar_voq_ready),
      .xbar_rsp_valid(xbar_rsp_valid),
      .xbar_rsp_meta (xbar_rsp_meta),
      .xbar_rsp_data (xbar_rsp_data),
      .xbar_ack_valid(xbar_ack_valid),
      .xbar_ack_meta (xbar_ack_meta),
      .port_rsp_busy (port_rsp_busy),
      .pt_awaddr     (pt_awaddr),
      .pt_awlen      (pt_awlen),
      .pt_awsize     (pt_awsize),
      .pt_awburst    (pt_awburst),
      .pt_awlock     (pt_awlock),
      .pt_awcache    (pt_awcache),
      .pt_awprot     (pt_awprot),
      .pt_awqos      (pt_awqos),
      .pt_awvalid    (pt_awvalid),
      .pt_awready    (pt_awready),
      .pt_wdata      (pt_wdata),
      .pt_wstrb      (pt_wstrb),
      .pt_wlast      (pt_wlast),
      .pt_wvalid     (pt_wvalid),
      .pt_wready     (pt_wready),
      .pt_bresp      (pt_bresp),
      .pt_bvalid     (pt_bvalid),
      .pt_araddr     (pt_araddr),
      .pt_arlen      (pt_arlen),
      .pt_arsize     (pt_arsize),
      .pt_arburst    (pt_arburst),
      .pt_arlock     (pt_arlock),
      .pt_arcache    (pt_arcache),
      .pt_arprot     (pt_arprot),
      .pt_arqos      (pt_arqos),
      .pt_arvalid    (pt_arvalid),
      .pt_arready    (pt_arready),
      .pt_rdata      (pt_rdata),
      .pt_rresp      (pt_rresp),
      .pt_rlast      (pt_rlast),
      .pt_rvalid     (pt_rvalid)
  );

  // KNOBS
  int unsigned  errors = 0;
  int unsigned  rready_pct = 100;
  int unsigned  bready_pct = 100;
  int unsigned  voq_ready_pct = 100;
  int unsigned  ar_valid_pct = 100;
  int unsigned  w_valid_pct = 100;
  int unsigned  rsp_delay_min = 0;
  int unsigned  rsp_delay_max = 0;
  int unsigned  slice_extra          [4] = '{0, 0, 0, 0};
  int unsigned  pt_delay_min = 0;
  int unsigned  pt_delay_max = 8;
  int unsigned  pt_gap_pct = 0;
  int unsigned  pt_wready_pct = 100;
  bit           inject_errors = 1'b0;
  bit           in_order_rsp = 1'b0;

  // BYTE IMAGES
  // The reference image follows what the master sent, the system image what
  // reached the slices and the pass-through memory.
  byte unsigned ref_mem              [longint unsigned];
  byte unsigned sys_mem              [longint unsigned];

  function automatic byte unsigned init_byte(longint unsigned a);
    longint unsigned h;
    h = (a * 64'h9E37_79B9_7F4A_7C15) ^ (a >> 7);
    return byte'(h >> 29);
  endfunction

  function automatic byte unsigned ref_rd(longint unsigned a);
    return ref_mem.exists(a) ? ref_mem[a] : init_byte(a);
  endfunction

  function automatic byte unsigned sys_rd(longint unsigned a);
    return sys_mem.exists(a) ? sys_mem[a] : init_byte(a);
  endfunction

  // Injected errors depend only on the line address, so that the expected
  // response follows from the address alone.
  function automatic logic [1:0] line_resp(longint unsigned la);
    int unsigned h;
    if (!inject_errors) return 2'b00;
    h = int'((la * 32'h2545_F491) >> 7) % 23;
    if (h == 0) return 2'b10;
    if (h == 1) return 2'b11;
    return 2'b00;
  endfunction

  function automatic logic [1:0] worse(logic [1:0] a, logic [1:0] b);
    return (a > b) ? a : b;
  endfunction

  // AXI BURST ADDRESSING
  typedef struct {
    logic [7:0]  id;
    logic [39:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic [3:0]  cache;
    logic [3:0]  user;
    logic        lock;
    bit          pass;
  } ax_t;

  function automatic longint unsigned beat_addr(ax_t ax, int n);
    longint unsigned start, nbytes, aligned, total, wrap_base, a;
    start   = ax.addr;
    nbytes  = 1 << ax.size;
    aligned = (start / nbytes) * nbytes;
    case (ax.burst)
      2'b00:   return start;
      2'b10: begin
        total     = nbytes * (ax.len + 1);
        wrap_base = (start / total) * total;
        a         = start + n * nbytes;
        if (a >= wrap_base + total) a = a - total;
        return a;
      end
      default: return (n == 0) ? start : aligned + n * nbytes;
    endcase
  endfunction

  // active lanes of beat n, [lo, hi]
  function automatic void beat_lanes(ax_t ax, int n, output int lo, output int hi);
    longint unsigned a, nbytes;
    a      = beat_addr(ax, n);
    nbytes = 1 << ax.size;
    lo     = int'(a % 32);
    hi     = int'(((a / nbytes) * nbytes + nbytes - 1) % 32);
    if (ax.burst == 2'b00 || n == 0) begin
      hi = int'((((ax.addr / nbytes) * nbytes) + nbytes - 1) % 32);
    end
  endfunction

  function automatic bit is_pass(logic [3:0] cache);
    return !cache[1] || (cache[3:2] == 2'b00);
  endfunction

  // A beat closes its line when the next beat lies in another line or it is
  // the last. Pass-through reads close a ROB line every second beat.
  function automatic bit beat_ends_line(ax_t ax, int n);
    if (n == ax.len) return 1'b1;
    if (ax.pass) return n[0];
    return (beat_addr(ax, n) >> 6) != (beat_addr(ax, n + 1) >> 6);
  endfunction

  // SCOREBOARD RECORDS
  typedef struct {
    ax_t             ax;
    int              beats_seen;
    longint unsigned t_accept;
    logic [255:0]    exp_data[];
    logic [31:0]     exp_lanes[];
    logic [1:0]      exp_resp[];
  } rd_rec_t;

  typedef struct {
    ax_t        ax;
    logic [1:0] exp_resp;
  } wr_rec_t;

  rd_rec_t rd_pending[256][$];
  wr_rec_t wr_pending[256][$];
  int unsigned rd_outstanding = 0;
  int unsigned wr_outstanding = 0;
  int unsigned rd_done = 0;
  int unsigned rd_done_cached = 0;  // cacheable reads completed
  int unsigned pt_rd_open = 0;  // pass-through reads queued and not completed
  int unsigned pt_beats_in = 0;  // pass-through R beats delivered to the port
  ax_t pt_rd_accepted[$];  // pass-through reads complete in acceptance order
  int unsigned wr_done = 0;
  int unsigned beats_checked = 0;

  // line busy counts for race avoidance
  int line_rd_busy[longint unsigned];
  int line_wr_busy[longint unsigned];

  function automatic void lines_of(ax_t ax, ref longint unsigned lines[$]);
    longint unsigned l;
    lines.delete();
    for (int n = 0; n <= ax.len; n++) begin
      l = beat_addr(ax, n) >> 6;
      if (!(l inside {lines})) lines.push_back(l);
    end
  endfunction

  function automatic void mark_lines(ax_t ax, bit write, int delta);
    longint unsigned lines[$];
    lines_of(ax, lines);
    foreach (lines[k]) begin
      if (write) begin
        if (!line_wr_busy.exists(lines[k])) line_wr_busy[lines[k]] = 0;
        line_wr_busy[lines[k]] += delta;
      end else begin
        if (!line_rd_busy.exists(lines[k])) line_rd_busy[lines[k]] = 0;
        line_rd_busy[lines[k]] += delta;
      end
    end
  endfunction

  function automatic bit lines_free(ax_t ax, bit write);
    longint unsigned lines[$];
    lines_of(ax, lines);
    foreach (lines[k]) begin
      if (line_wr_busy.exists(lines[k]) && line_wr_busy[lines[k]] != 0) return 1'b0;
      if (write && line_rd_busy.exists(lines[k]) && line_rd_busy[lines[k]] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // SLICE MODEL STATE
  typedef struct {
    longint unsigned due;
    int              slice;
    logic [6:0]      token;
    logic [1:0]      resp;
    logic [511:0]    data;
    logic [33:0]     la;
  } sl_rsp_t;

  int unsigned busy_conflicts = 0;  // cycles a slice response met a pass-through beat
  sl_rsp_t rsp_pool[$];
  sl_rsp_t ack_pool[4][$];
  int rsp_pick = -1;
  int ack_pick[4] = '{-1, -1, -1, -1};
  longint unsigned voq_first_cycle;
  longint unsigned xbar_rsp_cycle;
  int unsigned slice_reqs[4] = '{0, 0, 0, 0};

  // MASTER QUEUES
  ax_t ar_send_q[$];
  ax_t aw_send_q[$];
  typedef struct {
    logic [255:0] data;
    logic [31:0]  strb;
    logic         last;
  } wbeat_t;
  wbeat_t w_send_q[$];

  // AR DRIVER
  bit ar_active = 1'b0;
  ax_t ar_cur;

  task automatic drive_ar_idle();
    s_axi_arvalid = 1'b0;
    s_axi_arid    = '0;
    s_axi_araddr  = '0;
    s_axi_arlen   = '0;
    s_axi_arsize  = '0;
    s_axi_arburst = '0;
    s_axi_arlock  = '0;
    s_axi_arcache = '0;
    s_axi_arprot  = '0;
    s_axi_arqos   = '0;
    s_axi_aruser  = '0;
  endtask

  always @(negedge clk) begin
    if (!ar_active && ar_send_q.size() != 0 && ($urandom % 100) < ar_valid_pct) begin
      ar_cur        = ar_send_q.pop_front();
      ar_active     = 1'b1;
      s_axi_arvalid = 1'b1;
      s_axi_arid    = ar_cur.id;
      s_axi_araddr  = ar_cur.addr;
      s_axi_arlen   = ar_cur.len;
      s_axi_arsize  = ar_cur.size;
      s_axi_arburst = ar_cur.burst;
      s_axi_arlock  = ar_cur.lock;
      s_axi_arcache = ar_cur.cache;
      s_axi_arprot  = 3'd2;
      s_axi_arqos   = 4'd0;
      s_axi_aruser  = ar_cur.user;
    end else if (!ar_active) begin
      drive_ar_idle();
    end
  end

  longint unsigned last_ar_cycle;

  always @(posedge clk) begin
    if (s_axi_arvalid && s_axi_arready) begin
      rd_rec_t rec;
      int lo, hi;
      longint unsigned a;
      rec.ax         = ar_cur;
      rec.beats_seen = 0;
      rec.t_accept   = cycle;
      rec.exp_data   = new[ar_cur.len + 1];
      rec.exp_lanes  = new[ar_cur.len + 1];
      rec.exp_resp   = new[ar_cur.len + 1];
      for (int n = 0; n <= ar_cur.len; n++) begin
        beat_lanes(ar_cur, n, lo, hi);
        a                = beat_addr(ar_cur, n);
        rec.exp_data[n]  = '0;
        rec.exp_lanes[n] = '0;
        for (int j = lo; j <= hi; j++) begin
          rec.exp_data[n][8*j+:8] = ref_rd((a & ~64'd31) + j);
          rec.exp_lanes[n][j]     = 1'b1;
        end
        rec.exp_resp[n] = ar_cur.pass ? line_resp(ar_cur.addr >> 6) : line_resp(a >> 6);
      end
      rd_pending[ar_cur.id].push_back(rec);
      if (ar_cur.pass) pt_rd_accepted.push_back(ar_cur);
      rd_outstanding++;
      last_ar_cycle = cycle;
      ar_active     = 1'b0;
    end
  end

  // R MONITOR
  int r_last_txn_id = -1;
  bit r_last_boundary = 1'b1;
  bit r_last_unfinished = 1'b0;
  longint unsigned first_r_cycle;

  always @(negedge clk) s_axi_rready = (($urandom % 100) < rready_pct);

  always @(posedge clk) begin
    if (s_axi_rvalid && s_axi_rready) begin
      if (rd_pending[s_axi_rid].size() == 0) begin
        $error("R beat for ID %0h with no outstanding read", s_axi_rid);
        errors++;
      end else begin
        rd_rec_t rec;
        int n;
        logic [255:0] got;
        rec = rd_pending[s_axi_rid][0];
        n   = rec.beats_seen;
        got = s_axi_rdata;
        if (r_last_unfinished && r_last_txn_id != int'(s_axi_rid) && !r_last_boundary) begin
          $error("ID %0h interleaved into ID %0h inside a line", s_axi_rid, r_last_txn_id);
          errors++;
        end
        for (int j = 0; j < 32; j++) begin
          if (rec.exp_lanes[n][j] && got[8*j+:8] !== rec.exp_data[n][8*j+:8]) begin
            $error("R ID %0h addr %h beat %0d lane %0d: got %h expected %h", s_axi_rid,
                   rec.ax.addr, n, j, got[8*j+:8], rec.exp_data[n][8*j+:8]);
            errors++;
            break;
          end
          if (!rec.ax.pass && !rec.exp_lanes[n][j] && got[8*j+:8] !== 8'h00) begin
            $error("R ID %0h beat %0d lane %0d outside the beat is not zero", s_axi_rid, n, j);
            errors++;
            break;
          end
        end
        if (s_axi_rresp !== rec.exp_resp[n]) begin
          $error("R ID %0h addr %h beat %0d: RRESP %0d expected %0d", s_axi_rid, rec.ax.addr, n,
                 s_axi_rresp, rec.exp_resp[n]);
          errors++;
        end
        if (s_axi_rlast !== (n == rec.ax.len)) begin
          $error("R ID %0h beat %0d: RLAST %0b", s_axi_rid, n, s_axi_rlast);
          errors++;
        end
        if (n == 0) first_r_cycle = cycle;
        beats_checked++;
        r_last_txn_id     = int'(s_axi_rid);
        r_last_boundary   = beat_ends_line(rec.ax, n);
        r_last_unfinished = (n != rec.ax.len);
        rec.beats_seen    = n + 1;
        if (n == rec.ax.len) begin
          void'(rd_pending[s_axi_rid].pop_front());
          rd_outstanding--;
          rd_done++;
          if (rec.ax.pass) begin
            pt_rd_open--;
            if (pt_rd_accepted.size() == 0 || pt_rd_accepted[0].id != rec.ax.id ||
                pt_rd_accepted[0].addr != rec.ax.addr) begin
              $error("pass-through read ID %0h addr %h completed ahead of an older one", s_axi_rid,
                     rec.ax.addr);
              errors++;
            end
            if (pt_rd_accepted.size() != 0) void'(pt_rd_accepted.pop_front());
          end else begin
            rd_done_cached++;
          end
          mark_lines(rec.ax, 1'b0, -1);
        end else begin
          rd_pending[s_axi_rid][0] = rec;
        end
      end
    end
  end

  // AW AND W DRIVERS
  bit  aw_active = 1'b0;
  ax_t aw_cur;

  always @(negedge clk) begin
    if (!aw_active && aw_send_q.size() != 0) begin
      aw_cur        = aw_send_q.pop_front();
      aw_active     = 1'b1;
      s_axi_awvalid = 1'b1;
      s_axi_awid    = aw_cur.id;
      s_axi_awaddr  = aw_cur.addr;
      s_axi_awlen   = aw_cur.len;
      s_axi_awsize  = aw_cur.size;
      s_axi_awburst = aw_cur.burst;
      s_axi_awlock  = aw_cur.lock;
      s_axi_awcache = aw_cur.cache;
      s_axi_awprot  = 3'd2;
      s_axi_awqos   = 4'd0;
      s_axi_awuser  = aw_cur.user;
    end else if (!aw_active) begin
      s_axi_awvalid = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s_axi_awvalid && s_axi_awready) begin
      wr_rec_t rec;
      longint unsigned lines[$];
      rec.ax       = aw_cur;
      rec.exp_resp = 2'b00;
      if (aw_cur.pass) begin
        rec.exp_resp = line_resp(aw_cur.addr >> 6);
      end else begin
        lines_of(aw_cur, lines);
        foreach (lines[k]) rec.exp_resp = worse(rec.exp_resp, line_resp(lines[k]));
      end
      wr_pending[aw_cur.id].push_back(rec);
      wr_outstanding++;
      aw_active = 1'b0;
    end
  end

  bit          w_active = 1'b0;
  int unsigned w_beats_taken = 0;
  wbeat_t      w_cur;

  always @(negedge clk) begin
    if (!w_active && w_send_q.size() != 0 && ($urandom % 100) < w_valid_pct) begin
      w_cur        = w_send_q.pop_front();
      w_active     = 1'b1;
      s_axi_wvalid = 1'b1;
      s_axi_wdata  = w_cur.data;
      s_axi_wstrb  = w_cur.strb;
      s_axi_wlast  = w_cur.last;
    end else if (!w_active) begin
      s_axi_wvalid = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s_axi_wvalid && s_axi_wready) begin
      w_beats_taken++;
      w_active = 1'b0;
    end
  end

  // B MONITOR
  always @(negedge clk) s_axi_bready = (($urandom % 100) < bready_pct);

  always @(posedge clk) begin
    if (s_axi_bvalid && s_axi_bready) begin
      if (wr_pending[s_axi_bid].size() == 0) begin
        $error("B for ID %0h with no outstanding write", s_axi_bid);
        errors++;
      end else begin
        wr_rec_t rec;
        rec = wr_pending[s_axi_bid].pop_front();
        if (s_axi_bresp !== rec.exp_resp) begin
          $error("B ID %0h addr %h: BRESP %0d expected %0d", s_axi_bid, rec.ax.addr, s_axi_bresp,
                 rec.exp_resp);
          errors++;
        end
        if (!rec.ax.pass) begin
          longint unsigned lines[$];
          lines_of(rec.ax, lines);
          foreach (ack_pool[sl]) begin
            foreach (ack_pool[sl][k]) begin
              if (ack_pool[sl][k].la inside {lines}) begin
                $error("B ID %0h addr %h before the slice acknowledged line %h", s_axi_bid,
                       rec.ax.addr, ack_pool[sl][k].la);
                errors++;
              end
            end
          end
        end
        wr_outstanding--;
        wr_done++;
        mark_lines(rec.ax, 1'b1, -1);
      end
    end
  end

  // SLICE MODEL
  // Requests are served from the system image when they arrive, and answered
  // after a random delay in random order across and within the slices.

  function automatic logic [1:0] fold_slice(logic [33:0] la);
    logic [1:0] f;
    f = '0;
    for (int i = 0; i < 17; i++) f ^= la[2*i+:2];
    return f;
  endfunction

  always @(negedge clk) begin
    for (int s = 0; s < 4; s++) xbar_voq_ready[s] = (($urandom % 100) < voq_ready_pct);
  end

  always @(posedge clk) begin
    for (int s = 0; s < 4; s++) begin
      if (rst_n && port_voq_valid[s] && xbar_voq_ready[s]) begin
        logic [47:0] req;
        logic [31:0] tag;
        logic [33:0] la;
        logic [1:0] low;
        sl_rsp_t r;
        req = port_voq_req[48*s+:48];
        tag = req[47:16];
        low = 2'(s) ^ fold_slice({tag, 2'b00});
        la  = {tag, low};
        if (fold_slice(la) != 2'(s)) begin
          $error("slice %0d got a line that hashes elsewhere", s);
          errors++;
        end
        if (req[8:7] != PORT[1:0]) begin
          $error("line request carries port %0d", req[8:7]);
          errors++;
        end
        if (slice_reqs[s] == 0) voq_first_cycle = cycle;
        slice_reqs[s]++;
        r.due   = cycle + rsp_delay_min + slice_extra[s] +
            ((rsp_delay_max > rsp_delay_min) ? ($urandom % (rsp_delay_max - rsp_delay_min + 1)) : 0);
        r.slice = s;
        r.token = req[15:9];
        r.resp = line_resp(la);
        r.la = la;
        if (req[1:0] == 2'b01) begin
          for (int b = 0; b < 64; b++) begin
            if (port_voq_wmask[64*s+b]) sys_mem[{la, 6'd0}+b] = port_voq_wdata[512*s+8*b+:8];
          end
          r.data = '0;
          ack_pool[s].push_back(r);
        end else begin
          for (int b = 0; b < 64; b++) r.data[8*b+:8] = sys_rd({la, 6'd0} + b);
          rsp_pool.push_back(r);
        end
      end
    end
    if (xbar_rsp_valid) begin
      xbar_rsp_cycle = cycle;
      rsp_pool.delete(rsp_pick);
    end
    for (int s = 0; s < 4; s++) begin
      if (xbar_ack_valid[s]) ack_pool[s].delete(ack_pick[s]);
    end
  end

  always @(negedge clk) begin
    int ready_idx[$];
    xbar_rsp_valid = 1'b0;
    xbar_rsp_meta  = '0;
    xbar_rsp_data  = '0;
    rsp_pick       = -1;
    ready_idx.delete();
    foreach (rsp_pool[k]) if (rsp_pool[k].due <= cycle) ready_idx.push_back(k);
    if (rst_n && !port_rsp_busy && ready_idx.size() != 0) begin
      rsp_pick       = in_order_rsp ? ready_idx[0] : ready_idx[$urandom%ready_idx.size()];
      xbar_rsp_valid = 1'b1;
      xbar_rsp_meta  = {rsp_pool[rsp_pick].resp, rsp_pool[rsp_pick].token, PORT[1:0]};
      xbar_rsp_data  = rsp_pool[rsp_pick].data;
    end
    for (int s = 0; s < 4; s++) begin
      ready_idx.delete();
      foreach (ack_pool[s][k]) if (ack_pool[s][k].due <= cycle) ready_idx.push_back(k);
      xbar_ack_valid[s]       = 1'b0;
      xbar_ack_meta[11*s+:11] = '0;
      ack_pick[s]             = -1;
      if (rst_n && ready_idx.size() != 0) begin
        ack_pick[s] = ready_idx[$urandom%ready_idx.size()];
        xbar_ack_valid[s] = 1'b1;
        xbar_ack_meta[11*s+:11] = {
          ack_pool[s][ack_pick[s]].resp, ack_pool[s][ack_pick[s]].token, PORT[1:0]
        };
      end
    end
  end

  // PASS-THROUGH MODEL
  typedef struct {
    ax_t             ax;
    longint unsigned due;
  } pt_txn_t;

  pt_txn_t pt_rd_q           [$];
  pt_txn_t pt_wr_q           [$];
  pt_txn_t pt_b_q            [$];
  ax_t     pt_ar_expect      [$];  // pass-through reads in upstream acceptance order
  ax_t     pt_aw_expect      [$];
  int      pt_beat = 0;
  int      pt_wbeat = 0;
  bit      pt_aw_seen = 1'b0;

  always @(posedge clk) begin
    if (s_axi_arvalid && s_axi_arready && ar_cur.pass) pt_ar_expect.push_back(ar_cur);
    if (s_axi_awvalid && s_axi_awready && aw_cur.pass) pt_aw_expect.push_back(aw_cur);
  end

  function automatic ax_t pt_ax(logic [39:0] addr, logic [7:0] len, logic [2:0] size,
                                logic [1:0] burst);
    ax_t ax;
    ax.id    = 8'h80;
    ax.addr  = addr;
    ax.len   = len;
    ax.size  = size;
    ax.burst = burst;
    ax.cache = '0;
    ax.user  = '0;
    ax.lock  = 1'b0;
    ax.pass  = 1'b1;
    return ax;
  endfunction

  always @(negedge clk) begin
    pt_arready = rst_n && (($urandom % 100) < 80);
    pt_awready = rst_n && (($urandom % 100) < 80);
    pt_wready  = rst_n && (($urandom % 100) < pt_wready_pct);
  end

  always @(posedge clk) begin
    if (pt_arvalid && pt_arready) begin
      pt_txn_t t;
      ax_t exp;
      t.ax  = pt_ax(pt_araddr, pt_arlen, pt_arsize, pt_arburst);
      t.due = cycle + 2 + pt_delay_min + ($urandom % (pt_delay_max + 1));
      if (pt_ar_expect.size() == 0) begin
        $error("pass-through AR with no upstream pass-through read");
        errors++;
      end else begin
        exp = pt_ar_expect.pop_front();
        if (exp.addr != pt_araddr || exp.len != pt_arlen || exp.size != pt_arsize ||
            exp.burst != pt_arburst || exp.cache != pt_arcache) begin
          $error("pass-through AR %h out of order, expected %h", pt_araddr, exp.addr);
          errors++;
        end
        if (pt_arlock) begin
          $error("pass-through AR carries a lock");
          errors++;
        end
      end
      pt_rd_q.push_back(t);
    end
    if (pt_awvalid && pt_awready) begin
      pt_txn_t t;
      ax_t exp;
      t.ax = pt_ax(pt_awaddr, pt_awlen, pt_awsize, pt_awburst);
      if (pt_aw_expect.size() == 0) begin
        $error("pass-through AW with no upstream pass-through write");
        errors++;
      end else begin
        exp = pt_aw_expect.pop_front();
        if (exp.addr != pt_awaddr || exp.len != pt_awlen) begin
          $error("pass-through AW %h out of order, expected %h", pt_awaddr, exp.addr);
          errors++;
        end
      end
      pt_wr_q.push_back(t);
    end
    if (pt_wvalid && pt_wready) begin
      if (pt_wr_q.size() == 0) begin
        $error("pass-through W beat before its AW");
        errors++;
      end else begin
        int lo, hi;
        longint unsigned a;
        pt_txn_t t;
        t = pt_wr_q[0];
        a = beat_addr(t.ax, pt_wbeat);
        beat_lanes(t.ax, pt_wbeat, lo, hi);
        for (int j = 0; j < 32; j++) begin
          if (pt_wstrb[j]) begin
            if (j < lo || j > hi) begin
              $error("pass-through strobe outside the beat");
              errors++;
            end
            sys_mem[(a&~64'd31)+j] = pt_wdata[8*j+:8];
          end
        end
        if (pt_wlast !== (pt_wbeat == t.ax.len)) begin
          $error("pass-through WLAST wrong at beat %0d", pt_wbeat);
          errors++;
        end
        pt_wbeat++;
        if (pt_wbeat == t.ax.len + 1) begin
          pt_wbeat = 0;
          t.due    = cycle + 2 + ($urandom % (pt_delay_max + 1));
          pt_b_q.push_back(t);
          void'(pt_wr_q.pop_front());
        end
      end
    end
  end

  logic pt_rvalid_q = 1'b0;

  always @(posedge clk) begin
    if (rst_n && pt_rvalid) pt_beats_in++;
    if (rst_n && xbar_rsp_valid && (pt_rvalid || pt_rvalid_q)) busy_conflicts++;
    pt_rvalid_q <= pt_rvalid;
  end

  // R beats are sampled by the port in every cycle, so the model only paces them.
  always @(negedge clk) begin
    pt_rvalid = 1'b0;
    pt_rlast  = 1'b0;
    pt_rdata  = '0;
    pt_rresp  = '0;
    if (rst_n && pt_rd_q.size() != 0 && pt_rd_q[0].due <= cycle && ($urandom % 100) >= pt_gap_pct) begin
      int lo, hi;
      longint unsigned a;
      ax_t ax;
      ax = pt_rd_q[0].ax;
      a  = beat_addr(ax, pt_beat);
      beat_lanes(ax, pt_beat, lo, hi);
      for (int j = 0; j < 32; j++) begin
        pt_rdata[8*j+:8] = (j >= lo && j <= hi) ? sys_rd((a & ~64'd31) + j) : 8'($urandom);
      end
      pt_rvalid = 1'b1;
      pt_rresp  = line_resp(ax.addr >> 6);
      pt_rlast  = (pt_beat == ax.len);
      pt_beat++;
      if (pt_beat == ax.len + 1) begin
        pt_beat = 0;
        void'(pt_rd_q.pop_front());
      end
    end
    pt_bvalid = 1'b0;
    pt_bresp  = '0;
    if (rst_n && pt_b_q.size() != 0 && pt_b_q[0].due <= cycle) begin
      pt_bvalid = 1'b1;
      pt_bresp  = line_resp(pt_b_q[0].ax.addr >> 6);
      void'(pt_b_q.pop_front());
    end
  end

  // STIMULUS
  function automatic logic [3:0] pick_cache(bit pass);
    logic [3:0] c;
    if (pass) begin
      c = 4'($urandom % 4);  // device or normal non-cacheable
    end else begin
      do c = 4'($urandom % 16); while (!c[1] || c[3:2] == 2'b00);
    end
    return c;
  endfunction

  // A legal burst: WRAP lengths 2 to 16 beats and aligned, INCR inside its 4 KB page.
  function automatic ax_t make_ax(bit pass, int max_len, logic [39:0] base, int span);
    ax_t ax;
    int unsigned nbytes, room, l;
    ax.id    = 8'($urandom % 4);
    ax.size  = 3'($urandom % 6);
    ax.burst = 2'($urandom % 3);
    ax.lock  = ($urandom % 8) == 0;
    ax.user  = 4'($urandom);
    ax.pass  = pass;
    ax.cache = pick_cache(pass);
    nbytes   = 1 << ax.size;
    ax.addr  = base + 40'($urandom % span);
    case (ax.burst)
      2'b10: begin
        l       = 1 << (1 + $urandom % 4);
        ax.len  = 8'(l - 1);
        ax.addr = ax.addr & ~40'(nbytes - 1);
      end
      2'b00: ax.len = 8'($urandom % 16);
      default: begin
        room   = (4096 - ((ax.addr % 4096) & ~(nbytes - 1))) / nbytes;
        l      = 1 + ($urandom % ((max_len < room) ? max_len : room));
        ax.len = 8'(l - 1);
      end
    endcase
    return ax;
  endfunction

  task automatic queue_read(ax_t ax);
    ax.pass = is_pass(ax.cache);
    while (!lines_free(ax, 1'b0)) @(posedge clk);
    mark_lines(ax, 1'b0, 1);
    if (ax.pass) pt_rd_open++;
    ar_send_q.push_back(ax);
  endtask

  task automatic queue_write(ax_t ax, int strobe_pct);
    int lo, hi;
    longint unsigned a;
    ax.pass = is_pass(ax.cache);
    while (!lines_free(ax, 1'b1)) @(posedge clk);
    mark_lines(ax, 1'b1, 1);
    for (int n = 0; n <= ax.len; n++) begin
      wbeat_t b;
      beat_lanes(ax, n, lo, hi);
      a = beat_addr(ax, n);
      for (int k = 0; k < 8; k++) b.data[32*k+:32] = $urandom;
      b.strb = '0;
      for (int j = lo; j <= hi; j++) begin
        b.strb[j] = ($urandom % 100) < strobe_pct;
        if (b.strb[j]) ref_mem[(a&~64'd31)+j] = b.data[8*j+:8];
      end
      b.last = (n == ax.len);
      w_send_q.push_back(b);
    end
    aw_send_q.push_back(ax);
  endtask

  task automatic wait_idle(int limit);
    int t;
    t = 0;
    while ((ar_send_q.size() != 0 || aw_send_q.size() != 0 || w_send_q.size() != 0 ||
            rd_outstanding != 0 || wr_outstanding != 0 || ar_active || aw_active || w_active) &&
           t < limit) begin
      @(posedge clk);
      t++;
    end
    if (t >= limit) begin
      $error("watchdog: %0d reads and %0d writes still outstanding after %0d cycles",
             rd_outstanding, wr_outstanding, limit);
      errors++;
    end
  endtask

  task automatic random_traffic(int count, int pass_pct, int write_pct, int max_len);
    for (int i = 0; i < count; i++) begin
      ax_t ax;
      bit  pass;
      pass = ($urandom % 100) < pass_pct;
      ax   = make_ax(pass, max_len, 40'h00_4000_0000, WINDOW);
      if (($urandom % 100) < write_pct) queue_write(ax, 85);
      else queue_read(ax);
      while (ar_send_q.size() > 40 || aw_send_q.size() > 20) @(posedge clk);
    end
  endtask

  function automatic ax_t single_line(logic [7:0] id, logic [39:0] addr, bit pass);
    ax_t ax;
    ax.id    = id;
    ax.addr  = addr;
    ax.len   = 8'd1;
    ax.size  = 3'd5;
    ax.burst = 2'b01;
    ax.lock  = 1'b0;
    ax.user  = 4'd3;
    ax.pass  = pass;
    ax.cache = pass ? 4'b0010 : 4'b1111;
    return ax;
  endfunction

  // TESTS
  task automatic test_basic();
    for (int i = 0; i < 16; i++)
      queue_write(single_line(8'(i % 3), 40'h00_4000_0000 + 64 * i, 0), 100);
    wait_idle(5000);
    for (int i = 0; i < 16; i++) queue_read(single_line(8'(i % 3), 40'h00_4000_0000 + 64 * i, 0));
    wait_idle(5000);
  endtask

  task automatic test_bursts();
    rsp_delay_min = 1;
    rsp_delay_max = 30;
    voq_ready_pct = 70;
    random_traffic(600, 0, 45, 64);
    wait_idle(200000);
  endtask

  task automatic test_split_order();
    ax_t ax;
    longint unsigned la;
    int slow;
    rsp_delay_min = 0;
    rsp_delay_max = 2;
    // Same-ID two-line bursts whose first line sits in a slow slice.
    for (int i = 0; i < 64; i++) begin
      ax     = single_line(8'h5, 40'h00_4000_0000 + 40'(128 * i), 0);
      ax.len = 8'd3;
      la     = ax.addr >> 6;
      slow   = int'(fold_slice(la[33:0]));
      foreach (slice_extra[s]) slice_extra[s] = (s == slow) ? 40 : 0;
      queue_read(ax);
      ax.id = 8'h6;
      queue_read(ax);
      wait_idle(5000);
    end
    foreach (slice_extra[s]) slice_extra[s] = 0;
    rsp_delay_max = 40;
    for (int i = 0; i < 200; i++) begin
      ax     = single_line(8'($urandom % 2), 40'h00_4000_0000 + 40'(256 * ($urandom % 128)), 0);
      ax.len = 8'(1 + 2 * ($urandom % 4));
      if (($urandom % 3) == 0) queue_write(ax, 90);
      else queue_read(ax);
    end
    wait_idle(50000);
  endtask

  task automatic test_pass_mix();
    rsp_delay_min = 1;
    rsp_delay_max = 20;
    pt_delay_max  = 30;
    pt_gap_pct    = 20;
    random_traffic(500, 35, 40, 32);
    wait_idle(200000);
  endtask

  task automatic test_pass_long();
    ax_t ax;
    rsp_delay_min = 2;
    rsp_delay_max = 12;
    pt_gap_pct    = 30;
    // A 256-beat pass-through read needs the whole ROB while cacheable reads run.
    fork
      random_traffic(150, 0, 0, 8);
      begin
        repeat (50) @(posedge clk);
        ax       = single_line(8'h9, 40'h00_4000_8000, 1);
        ax.len   = 8'd255;
        ax.size  = 3'd0;
        ax.cache = 4'b0000;
        queue_read(ax);
        ax.addr = 40'h00_4000_9000;
        ax.size = 3'd4;
        queue_read(ax);
      end
    join
    wait_idle(100000);
    // A 256-beat pass-through write whose W beats trickle in.
    if (busy_conflicts == 0) begin
      $error("no slice response ever met a pass-through beat");
      errors++;
    end
    w_valid_pct = 15;
    ax          = single_line(8'ha, 40'h00_4000_a000, 1);
    ax.len      = 8'd255;
    ax.size     = 3'd4;
    ax.cache    = 4'b0011;
    fork
      queue_write(ax, 90);
      random_traffic(60, 0, 50, 8);
    join
    wait_idle(100000);
    w_valid_pct = 100;
    // Reads of what the long write stored.
    ax.cache = 4'b1111;
    queue_read(ax);
    ax.cache = 4'b0000;
    queue_read(ax);
    wait_idle(20000);
  endtask

  // Cacheable reads among a pass-through stream that keeps master p busy in
  // every cycle. Each must still complete, and so must a 256-beat read that
  // joins the stream.
  task automatic test_pass_stream();
    ax_t ax;
    bit stream_on;
    stream_on     = 1'b1;
    rsp_delay_min = 4;
    rsp_delay_max = 8;
    pt_delay_min  = 100;
    pt_delay_max  = 20;
    pt_gap_pct    = 0;
    fork
      begin
        int n;
        n = 0;
        while (stream_on) begin
          if (pt_rd_open < 31) begin
            ax       = single_line(8'(2 + n % 3), 40'h00_4000_8000 + 40'(256 * (n % 16)), 1);
            ax.len   = 8'd7;
            ax.cache = 4'b0011;
            queue_read(ax);
            n++;
          end else begin
            @(posedge clk);
          end
        end
      end
      begin
        int unsigned b0, done0;
        longint unsigned t0, wait_cycles;
        repeat (200) @(posedge clk);
        for (int i = 0; i < 8; i++) begin
          // the case needs a stream with no gap for the slice response to use
          repeat (400) @(posedge clk);
          b0 = pt_beats_in;
          repeat (200) @(posedge clk);
          if (pt_beats_in - b0 < 190) begin
            $error("pass-through stream too thin: %0d beats in 200 cycles", pt_beats_in - b0);
            errors++;
          end
          done0 = rd_done_cached;
          t0    = cycle;
          queue_read(single_line(8'h1, 40'h00_4000_0000 + 40'(64 * i), 0));
          while (rd_done_cached == done0 && cycle - t0 < 5000) @(posedge clk);
          wait_cycles = cycle - t0;
          $display("PERF cacheable read %0d among the stream: %0d cycles", i, wait_cycles);
          // R takes turns between the two buffers, so the line waits behind at
          // most two 8-beat pass-through reads.
          if (wait_cycles > 100) begin
            $error("cacheable read took %0d cycles among the pass-through stream", wait_cycles);
            errors++;
          end
        end
        // A 256-beat pass-through read joins the stream.
        if (errors == 0) begin
          done0 = rd_done;
          ax       = single_line(8'h7, 40'h00_4000_c000, 1);
          ax.len   = 8'd255;
          ax.cache = 4'b0000;
          ax.size  = 3'd4;
          queue_read(ax);
          t0 = cycle;
          while (rd_pending[8'h7].size() == 0 && cycle - t0 < 100) @(posedge clk);
          while (rd_pending[8'h7].size() != 0 && cycle - t0 < 4000) @(posedge clk);
          if (rd_pending[8'h7].size() != 0) begin
            $error("256-beat pass-through read not complete after %0d cycles", cycle - t0);
            errors++;
          end
        end
        stream_on = 1'b0;
      end
    join
    if (errors != 0) begin
      $fatal(1, "TEST FAILED port_%s with %0d errors", TEST, errors);
    end
    wait_idle(20000);
  endtask

  task automatic test_backpressure();
    rready_pct    = 35;
    bready_pct    = 30;
    voq_ready_pct = 40;
    rsp_delay_min = 0;
    rsp_delay_max = 60;
    pt_wready_pct = 50;
    random_traffic(500, 20, 45, 64);
    wait_idle(300000);
  endtask

  task automatic test_errors();
    inject_errors = 1'b1;
    rsp_delay_max = 25;
    random_traffic(500, 25, 45, 32);
    wait_idle(200000);
  endtask

  task automatic test_fixed_long();
    ax_t ax;
    // FIXED bursts longer than AXI4 allows are still served from one line.
    ax       = single_line(8'h1, 40'h00_4000_0123, 0);
    ax.burst = 2'b00;
    ax.size  = 3'd2;
    ax.addr  = 40'h00_4000_0124;
    ax.len   = 8'd255;
    queue_write(ax, 60);
    wait_idle(20000);
    queue_read(ax);
    ax.size = 3'd0;
    ax.addr = 40'h00_4000_0127;
    queue_read(ax);
    wait_idle(20000);
  endtask

  task automatic test_limits();
    ax_t ax;
    // A slow slice keeps the tables full, and the checker bounds the counts.
    rsp_delay_min = 200;
    rsp_delay_max = 260;
    for (int i = 0; i < 80; i++) begin
      ax = single_line(8'(i % 5), 40'h00_4000_0000 + 40'(64 * i), 0);
      queue_read(ax);
    end
    for (int i = 0; i < 40; i++) begin
      ax = single_line(8'(i % 5), 40'h00_4001_0000 + 40'(64 * i), 0);
      queue_write(ax, 100);
    end
    repeat (150) @(posedge clk);
    if (dut.u_rd_ctl.rdc_count_q != 6'd32 || dut.u_wr_ctl.wrc_count_q != 5'd16) begin
      $error("expected 32 reads and 16 writes outstanding, saw %0d and %0d",
             dut.u_rd_ctl.rdc_count_q, dut.u_wr_ctl.wrc_count_q);
      errors++;
    end
    wait_idle(50000);
  endtask

  // Reset in the middle of traffic. Whatever was in flight is lost, so the
  // reference takes the system image as its new start.
  task automatic test_reset_mid();
    rsp_delay_max = 20;
    pt_delay_max  = 20;
    fork
      random_traffic(200, 20, 50, 32);
      begin
        repeat (400 + $urandom % 200) @(posedge clk);
        @(negedge clk);
        rst_n         = 1'b0;
        blk_init_done = 1'b0;
      end
    join_any
    disable fork;
    repeat (4) @(posedge clk);
    ar_send_q.delete();
    aw_send_q.delete();
    w_send_q.delete();
    foreach (rd_pending[i]) rd_pending[i].delete();
    foreach (wr_pending[i]) wr_pending[i].delete();
    rd_outstanding = 0;
    wr_outstanding = 0;
    pt_rd_open     = 0;
    pt_rd_accepted.delete();
    line_rd_busy.delete();
    line_wr_busy.delete();
    rsp_pool.delete();
    foreach (ack_pool[s]) ack_pool[s].delete();
    pt_rd_q.delete();
    pt_wr_q.delete();
    pt_b_q.delete();
    pt_ar_expect.delete();
    pt_aw_expect.delete();
    pt_beat    = 0;
    pt_wbeat   = 0;
    ar_active  = 1'b0;
    aw_active  = 1'b0;
    w_active   = 1'b0;
    r_last_unfinished = 1'b0;
    ref_mem.delete();
    foreach (sys_mem[a]) ref_mem[a] = sys_mem[a];
    repeat (2) @(posedge clk);
    if (s_axi_arready || s_axi_awready || s_axi_wready || s_axi_rvalid || s_axi_bvalid ||
        (|port_voq_valid) || pt_arvalid || pt_awvalid || pt_wvalid) begin
      $error("port not quiet in reset");
      errors++;
    end
    @(negedge clk) rst_n = 1'b1;
    repeat (10) @(posedge clk);
    @(negedge clk) blk_init_done = 1'b1;
    random_traffic(200, 20, 50, 32);
    wait_idle(100000);
  endtask

  // Unloaded latency and loaded read throughput.
  task automatic test_perf();
    ax_t ax;
    longint unsigned t0, front, back, w0, w1;
    int unsigned b0, b1;
    rsp_delay_min = 0;
    rsp_delay_max = 0;
    for (int i = 0; i < 8; i++) begin
      queue_read(single_line(8'h1, 40'h00_4000_0000 + 40'(64 * i), 0));
      wait_idle(1000);
      front = voq_first_cycle - last_ar_cycle;
      back  = first_r_cycle - xbar_rsp_cycle;
      foreach (slice_reqs[s]) slice_reqs[s] = 0;
    end
    $display("PERF unloaded AR handshake to VOQ request: %0d cycles", front);
    $display("PERF unloaded slice response to first R beat: %0d cycles", back);
    // 16 single-line reads kept outstanding, slices at a fixed 20 cycles.
    rsp_delay_min = 20;
    rsp_delay_max = 20;
    fork
      begin
        for (int i = 0; i < 3000; i++) begin
          while (rd_outstanding + ar_send_q.size() >= 16) @(posedge clk);
          ax = single_line(8'(i % 8), 40'h00_4000_0000 + 40'(64 * (i % 1024)), 0);
          queue_read(ax);
        end
      end
      begin
        repeat (1000) @(posedge clk);
        w0 = cycle;
        b0 = beats_checked;
        repeat (4000) @(posedge clk);
        w1 = cycle;
        b1 = beats_checked;
        $display("PERF sustained R beats per cycle, 16 single-line reads outstanding: %0.3f",
                 real'(b1 - b0) / real'(w1 - w0));
        if (real'(b1 - b0) / real'(w1 - w0) < 0.95) begin
          $error("read throughput below one beat per cycle");
          errors++;
        end
      end
    join
    wait_idle(20000);
    // Streaming cacheable writes of 16 lines, acknowledged after 20 cycles.
    fork
      begin
        for (int i = 0; i < 200; i++) begin
          ax     = single_line(8'(i % 4), 40'h00_4002_0000 + 40'(1024 * (i % 64)), 0);
          ax.len = 8'd31;
          queue_write(ax, 100);
          while (w_send_q.size() > 256) @(posedge clk);
        end
      end
      begin
        repeat (300) @(posedge clk);
        w0 = cycle;
        b0 = w_beats_taken;
        repeat (3000) @(posedge clk);
        w1 = cycle;
        b1 = w_beats_taken;
        $display("PERF sustained W beats per cycle, 16-line writes: %0.3f",
                 real'(b1 - b0) / real'(w1 - w0));
        if (real'(b1 - b0) / real'(w1 - w0) < 0.95) begin
          $error("write throughput below one beat per cycle");
          errors++;
        end
      end
    join
    wait_idle(20000);
  endtask

  // PROGRESS WATCHDOG
  // A hang anywhere ends the run, even while the stimulus is still waiting for
  // lines to become free.
  longint unsigned last_progress = 0;
  int unsigned     progress_mark = 0;

  always @(posedge clk) begin
    if (rd_done + wr_done != progress_mark || (rd_outstanding == 0 && wr_outstanding == 0)) begin
      progress_mark = rd_done + wr_done;
      last_progress = cycle;
    end else if (cycle - last_progress > 30000) begin
      $fatal(
          1,
          "TEST FAILED port_%s: no completion for 30000 cycles, %0d reads and %0d writes outstanding",
          TEST, rd_outstanding, wr_outstanding);
    end
  end

  // MAIN
  initial begin
    drive_ar_idle();
    s_axi_awvalid  = 1'b0;
    s_axi_wvalid   = 1'b0;
    s_axi_rready   = 1'b0;
    s_axi_bready   = 1'b0;
    xbar_voq_ready = '0;
    xbar_rsp_valid = 1'b0;
    xbar_ack_valid = '0;
    pt_rvalid      = 1'b0;
    pt_bvalid      = 1'b0;
    #0.5 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (20) @(posedge clk);
    if (s_axi_arready || s_axi_awready || s_axi_wready) begin
      $error("READY before initialization");
      errors++;
    end
    @(negedge clk) blk_init_done = 1'b1;
    repeat (3) @(posedge clk);

    case (TEST)
      "basic":        test_basic();
      "bursts":       test_bursts();
      "split_order":  test_split_order();
      "pass_mix":     test_pass_mix();
      "pass_long":    test_pass_long();
      "pass_stream":  test_pass_stream();
      "backpressure": test_backpressure();
      "errors":       test_errors();
      "fixed_long":   test_fixed_long();
      "limits":       test_limits();
      "perf":         test_perf();
      "reset_mid":    test_reset_mid();
      default: begin
        $error("unknown test %s", TEST);
        errors++;
      end
    endcase

    // Every byte the master wrote must have reached memory.
    repeat (50) @(posedge clk);
    foreach (ref_mem[a]) begin
      if (sys_rd(a) !== ref_mem[a]) begin
        $error("memory byte %h is %h, expected %h", a, sys_rd(a), ref_mem[a]);
        errors++;
        break;
      end
    end
    if (dut.u_rob.rob_used != 0 || dut.u_ptb.ring_used != 0 || dut.u_wbuf.ring_used != 0) begin
      $error("buffers not empty at the end: ROB %0d, pass-through %0d, write buffer %0d lines",
             dut.u_rob.rob_used, dut.u_ptb.ring_used, dut.u_wbuf.ring_used);
      errors++;
    end
    $display("STATS reads %0d writes %0d beats %0d bytes written %0d busy conflicts %0d", rd_done,
             wr_done, beats_checked, ref_mem.size(), busy_conflicts);
    if (rd_done + wr_done == 0) begin
      $error("no transaction completed");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED port_%s", TEST);
    else $fatal(1, "TEST FAILED port_%s with %0d errors", TEST, errors);
    $finish;
  end

endmodule
