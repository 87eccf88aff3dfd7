// Maintenance engine of one slice against a flat memory image and a line reference.
module tb_slice_mnt;

  localparam int ROWS = 32;
  localparam int ROW_W = 5;
  localparam int REQ_DEPTH = 16;
  localparam int WD_LINES = 32;
  localparam int LINES = 600;
  localparam int WATCHDOG = 20000;
  localparam int MNT_LIMIT = 200000;

  localparam logic [1:0] OP_CLEAN = 2'd1;
  localparam logic [1:0] OP_INVAL = 2'd2;
  localparam logic [1:0] OP_CLEAN_INV = 2'd3;
  localparam logic [1:0] SC_RANGE = 2'd0;
  localparam logic [1:0] SC_PART = 2'd1;
  localparam logic [1:0] SC_ALL = 2'd2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // CROSSBAR SIDE
  logic             xsl_req_valid = 1'b0;
  logic [     47:0] xsl_req = '0;
  logic [    511:0] xsl_wdata = '0;
  logic [     63:0] xsl_wmask = '0;
  logic             sl_req_credit;
  logic             sl_wd_credit;
  logic             sl_rsp_valid;
  logic [     10:0] sl_rsp_meta;
  logic [    511:0] sl_rsp_data;
  logic             sl_rsp_ready = 1'b1;
  logic             sl_ack_valid;
  logic [     10:0] sl_ack_meta;

  // DOWNSTREAM
  logic             m_awvalid;
  logic             m_awready = 1'b1;
  logic [      7:0] m_awid;
  logic [     39:0] m_awaddr;
  logic [      7:0] m_awlen;
  logic [      2:0] m_awsize;
  logic [      1:0] m_awburst;
  logic             m_awlock;
  logic [      3:0] m_awcache;
  logic [      2:0] m_awprot;
  logic [      3:0] m_awqos;
  logic             m_wvalid;
  logic             m_wready = 1'b1;
  logic [    255:0] m_wdata;
  logic [     31:0] m_wstrb;
  logic             m_wlast;
  logic             m_bvalid = 1'b0;
  logic             m_bready;
  logic [      7:0] m_bid = '0;
  logic [      1:0] m_bresp = '0;
  logic             m_arvalid;
  logic             m_arready = 1'b1;
  logic [      7:0] m_arid;
  logic [     39:0] m_araddr;
  logic [      7:0] m_arlen;
  logic [      2:0] m_arsize;
  logic [      1:0] m_arburst;
  logic             m_arlock;
  logic [      3:0] m_arcache;
  logic [      2:0] m_arprot;
  logic [      3:0] m_arqos;
  logic             m_rvalid = 1'b0;
  logic             m_rready;
  logic [      7:0] m_rid = '0;
  logic [    255:0] m_rdata = '0;
  logic [      1:0] m_rresp = '0;
  logic             m_rlast = 1'b0;

  // KEYS, TRANSITION AND EVENTS
  logic             kc_key_valid = 1'b0;
  logic             kc_key_slot = 1'b0;
  logic [    127:0] kc_key = '0;
  logic             kc_epoch = 1'b0;
  logic             kc_trans_active = 1'b0;
  logic             blk_init_done = 1'b0;
  logic             sl_init_done;
  logic [16*15-1:0] cap;
  logic             ev_hit_valid;
  logic [      3:0] ev_hit_part;
  logic             ev_miss_valid;
  logic [      3:0] ev_miss_part;
  logic [16*15-1:0] occ;
  logic             ev_tecc_valid;
  logic             ev_tecc_uncorr;
  logic [      1:0] ev_tecc_array;
  logic [     15:0] ev_tecc_loc;
  logic             ev_tecc_line_valid;
  logic [     33:0] ev_tecc_line;
  logic [      7:0] ev_tecc_syndrome;
  logic             ev_decc_valid;
  logic             ev_decc_uncorr;
  logic [      1:0] ev_decc_array;
  logic [     15:0] ev_decc_loc;
  logic             ev_decc_line_valid;
  logic [     33:0] ev_decc_line;
  logic [      7:0] ev_decc_syndrome;
  logic             ev_decc_refetch;
  logic             sl_reloc_done;
  logic [     10:0] sl_reloc_ptr;
  logic             sl_reloc_busy;
  logic             sl_loss;
  logic             ev_refetch_err;
  logic             ev_wb_err;
  logic             ev_poison_ovf;
  logic             ev_fill_loss;

  // MAINTENANCE
  logic             mnt_valid = 1'b0;
  logic [      1:0] mnt_op = '0;
  logic [      1:0] mnt_scope = '0;
  logic [      3:0] mnt_part = '0;
  logic [     33:0] mnt_lo = '0;
  logic [     33:0] mnt_hi = '0;
  logic             sl_mnt_done;
  logic             sl_mnt_wb_err;

  bslc_slice #(
      .BUILD(0),
      .SLICE(0),
      .ROWS (ROWS)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .xsl_req_valid     (xsl_req_valid),
      .xsl_req           (xsl_req),
      .xsl_wdata         (xsl_wdata),
      .xsl_wmask         (xsl_wmask),
      .sl_req_credit     (sl_req_credit),
      .sl_wd_credit      (sl_wd_credit),
      .sl_rsp_valid      (sl_rsp_valid),
      .sl_rsp_meta       (sl_rsp_meta),
      .sl_rsp_data       (sl_rsp_data),
      .sl_rsp_ready      (sl_rsp_ready),
      .sl_ack_valid      (sl_ack_valid),
      .sl_ack_meta       (sl_ack_meta),
      .sl_m_awvalid      (m_awvalid),
      .sl_m_awready      (m_awready),
      .sl_m_awid         (m_awid),
      .sl_m_awaddr       (m_awaddr),
      .sl_m_awlen        (m_awlen),
      .sl_m_awsize       (m_awsize),
      .sl_m_awburst      (m_awburst),
      .sl_m_awlock       (m_awlock),
      .sl_m_awcache      (m_awcache),
      .sl_m_awprot       (m_awprot),
      .sl_m_awqos        (m_awqos),
      .sl_m_wvalid       (m_wvalid),
      .sl_m_wready       (m_wready),
      .sl_m_wdata        (m_wdata),
      .sl_m_wstrb        (m_wstrb),
      .sl_m_wlast        (m_wlast),
      .sl_m_bvalid       (m_bvalid),
      .sl_m_bready       (m_bready),
      .sl_m_bid          (m_bid),
      .sl_m_bresp        (m_bresp),
      .sl_m_arvalid      (m_arvalid),
      .sl_m_arready      (m_arready),
      .sl_m_arid         (m_arid),
      .sl_m_araddr       (m_araddr),
      .sl_m_arlen        (m_arlen),
      .sl_m_arsize       (m_arsize),
      .sl_m_arburst      (m_arburst),
      .sl_m_arlock       (m_arlock),
      .sl_m_arcache      (m_arcache),
      .sl_m_arprot       (m_arprot),
      .sl_m_arqos        (m_arqos),
      .sl_m_rvalid       (m_rvalid),
      .sl_m_rready       (m_rready),
      .sl_m_rid          (m_rid),
      .sl_m_rdata        (m_rdata),
      .sl_m_rresp        (m_rresp),
      .sl_m_rlast        (m_rlast),
      .kc_key_valid      (kc_key_valid),
      .kc_key_slot       (kc_key_slot),
      .kc_key            (kc_key),
      .kc_epoch          (kc_epoch),
      .kc_trans_active   (kc_trans_active),
      .blk_init_done     (blk_init_done),
      .sl_init_done      (sl_init_done),
      .sl_reloc_done     (sl_reloc_done),
      .sl_reloc_ptr      (sl_reloc_ptr),
      .sl_reloc_busy     (sl_reloc_busy),
      .sl_loss           (sl_loss),
      .cfg_rekey_en      (1'b0),
      .cfg_reloc_period  (16'd4),
      .cfg_part_cap_slice(cap),
      .cfg_loss_clear    (1'b0),
      .ev_hit_valid      (ev_hit_valid),
      .ev_hit_part       (ev_hit_part),
      .ev_miss_valid     (ev_miss_valid),
      .ev_miss_part      (ev_miss_part),
      .occ               (occ),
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
      .ev_refetch_err    (ev_refetch_err),
      .ev_wb_err         (ev_wb_err),
      .ev_poison_ovf     (ev_poison_ovf),
      .ev_fill_loss      (ev_fill_loss),
      .mnt_valid         (mnt_valid),
      .mnt_op            (mnt_op),
      .mnt_scope         (mnt_scope),
      .mnt_part          (mnt_part),
      .mnt_lo            (mnt_lo),
      .mnt_hi            (mnt_hi),
      .sl_mnt_done       (sl_mnt_done),
      .sl_mnt_wb_err     (sl_mnt_wb_err)
  );

  int errors = 0;
  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

  // ADDRESSES
  // Lines never written read as a pattern of their own address.
  logic [511:0] mem[logic [33:0]];
  logic [511:0] ref_line[logic [31:0]];

  function automatic logic [511:0] pattern(logic [33:0] la);
    return {16{la[31:0] ^ 32'h5A5A_0000}};
  endfunction

  function automatic logic [33:0] la_of(logic [31:0] tag);
    logic [1:0] f = 2'd0;  // slice 0
    for (int i = 0; i < 16; i++) f ^= tag[2*i+:2];
    return {tag, f};
  endfunction

  function automatic logic [511:0] mem_read(logic [33:0] la);
    return mem.exists(la) ? mem[la] : pattern(la);
  endfunction

  function automatic logic [511:0] ref_of(logic [31:0] tag);
    return ref_line.exists(tag) ? ref_line[tag] : pattern(la_of(tag));
  endfunction

  // TAG BACKDOOR
  typedef struct packed {
    logic        valid;
    logic        dirty;
    logic        epoch;
    logic [3:0]  part;
    logic [31:0] tag;
  } ent_t;

  function automatic ent_t tag_entry(int b, int r);
    logic [45:0] w;
    case (b)
      0: w = dut.u_sctl.g_bank[0].u_tag_ram.mem[r];
      1: w = dut.u_sctl.g_bank[1].u_tag_ram.mem[r];
      2: w = dut.u_sctl.g_bank[2].u_tag_ram.mem[r];
      3: w = dut.u_sctl.g_bank[3].u_tag_ram.mem[r];
      4: w = dut.u_sctl.g_bank[4].u_tag_ram.mem[r];
      5: w = dut.u_sctl.g_bank[5].u_tag_ram.mem[r];
      6: w = dut.u_sctl.g_bank[6].u_tag_ram.mem[r];
      7: w = dut.u_sctl.g_bank[7].u_tag_ram.mem[r];
      8: w = dut.u_sctl.g_bank[8].u_tag_ram.mem[r];
      9: w = dut.u_sctl.g_bank[9].u_tag_ram.mem[r];
      10: w = dut.u_sctl.g_bank[10].u_tag_ram.mem[r];
      11: w = dut.u_sctl.g_bank[11].u_tag_ram.mem[r];
      12: w = dut.u_sctl.g_bank[12].u_tag_ram.mem[r];
      13: w = dut.u_sctl.g_bank[13].u_tag_ram.mem[r];
      14: w = dut.u_sctl.g_bank[14].u_tag_ram.mem[r];
      default: w = dut.u_sctl.g_bank[15].u_tag_ram.mem[r];
    endcase
    return w[38:0];
  endfunction

  ent_t snap[16][ROWS];

  task automatic take_snapshot();
    for (int b = 0; b < 16; b++) for (int r = 0; r < ROWS; r++) snap[b][r] = tag_entry(b, r);
  endtask

  // SCOPE OF THE OPERATION UNDER TEST
  logic [1:0] cur_op;
  logic [1:0] cur_scope;
  logic [3:0] cur_part;
  logic [33:0] cur_lo;
  logic [33:0] cur_hi;

  function automatic bit in_scope(ent_t e);
    case (cur_scope)
      SC_PART: return e.valid && e.part == cur_part;
      SC_ALL: return e.valid;
      default: return e.valid && la_of(e.tag) >= cur_lo && la_of(e.tag) <= cur_hi;
    endcase
  endfunction

  function automatic bit tag_in_range(logic [31:0] tag);
    return cur_scope == SC_RANGE && la_of(tag) >= cur_lo && la_of(tag) <= cur_hi;
  endfunction

  // DOWNSTREAM MODEL
  // A write answered with an error leaves memory as it was.
  typedef struct {
    logic [7:0]  id;
    logic [33:0] la;
    logic [1:0]  resp;
    longint      t_ready;
  } rd_t;
  rd_t ar_q[$];
  rd_t aw_q[$];
  rd_t b_q[$];
  int w_beat = 0;
  logic [511:0] w_line;
  logic [63:0] w_mask;
  int r_beat = 0;
  int down_writes = 0;
  int b_err_pct = 0;
  int rd_lat_min = 10;
  int rd_lat_max = 60;
  bit failed_wb[logic [33:0]];
  bit fail_line[logic [33:0]];  // lines whose writes always fail

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_arvalid && m_arready) begin
        automatic rd_t r;
        r.id = m_arid;
        r.la = m_araddr[39:6];
        r.resp = 2'd0;
        r.t_ready = cycle + $urandom_range(rd_lat_max, rd_lat_min);
        ar_q.push_back(r);
      end
      if (m_awvalid && m_awready) begin
        automatic rd_t w;
        w.id = m_awid;
        w.la = m_awaddr[39:6];
        w.resp = 2'd0;
        w.t_ready = 0;
        aw_q.push_back(w);
      end
      if (m_wvalid && m_wready) begin
        w_line[256*w_beat+:256] = m_wdata;
        w_mask[32*w_beat+:32]   = m_wstrb;
        if (aw_q.size() == 0) fail("write data ahead of its address");
        else if (w_beat == 1) begin
          automatic rd_t w = aw_q.pop_front();
          automatic logic [511:0] line = mem_read(w.la);
          if ($urandom_range(99) < b_err_pct || fail_line.exists(w.la)) begin
            w.resp = 2'd2;
            failed_wb[w.la] = 1'b1;
          end else begin
            for (int b = 0; b < 64; b++) if (w_mask[b]) line[8*b+:8] = w_line[8*b+:8];
            mem[w.la] = line;
          end
          w.t_ready = cycle + $urandom_range(40, 5);
          b_q.push_back(w);
          down_writes++;
        end
        w_beat = 1 - w_beat;
      end
      m_bvalid <= 1'b0;
      if (b_q.size() > 0 && b_q[0].t_ready <= cycle) begin
        automatic rd_t w = b_q.pop_front();
        m_bvalid <= 1'b1;
        m_bid <= w.id;
        m_bresp <= w.resp;
      end
      m_rvalid <= 1'b0;
      if (ar_q.size() > 0 && ar_q[0].t_ready <= cycle) begin
        automatic logic [511:0] line = mem_read(ar_q[0].la);
        m_rvalid <= 1'b1;
        m_rid <= ar_q[0].id;
        m_rdata <= line[256*r_beat+:256];
        m_rresp <= 2'd0;
        m_rlast <= (r_beat == 1);
        if (r_beat == 1) void'(ar_q.pop_front());
        r_beat = 1 - r_beat;
      end
    end
  end

  // REQUEST SOURCE
  // Mode 0 sends reads and writes to any line, mode 1 only to lines outside
  // the range under test, mode 2 only reads, and mode 3 one read of each line
  // in slow_pool.
  typedef struct {
    bit           write;
    logic [31:0]  tag;
    logic [511:0] data;
    longint       t_send;
  } pend_t;
  pend_t pend[int];
  bit busy[logic [31:0]];
  logic [31:0] pool[LINES];
  int req_credits = REQ_DEPTH;
  int wd_credits = WD_LINES;
  int sent = 0;
  int done = 0;
  int free_keys[$];
  bit traffic_on = 1'b0;
  int traffic_mode = 0;
  int traffic_rate = 70;
  logic [31:0] slow_pool[$];  // lines for mode 3, each read once

  always @(posedge clk) begin
    xsl_req_valid <= 1'b0;
    if (rst_n && blk_init_done) begin
      req_credits += int'(sl_req_credit);
      wd_credits += int'(sl_wd_credit);
      if (traffic_on && req_credits > 0 && wd_credits > 0 && free_keys.size() > 0 &&
          $urandom_range(99) < traffic_rate) begin
        automatic logic [31:0] tag = pool[$urandom_range(LINES-1)];
        if (traffic_mode == 3) tag = (slow_pool.size() > 0) ? slow_pool[0] : pool[0];
        if (!busy.exists(tag) && !(traffic_mode == 1 && tag_in_range(tag)) &&
            !(traffic_mode == 3 && (slow_pool.size() == 0 || tag != slow_pool[0]))) begin
          automatic pend_t p;
          automatic int key = free_keys.pop_front();
          automatic bit write = (traffic_mode >= 2) ? 1'b0 : 1'($urandom_range(1));
          automatic bit full = $urandom_range(2) == 0;
          automatic logic [511:0] data;
          automatic logic [63:0] mask;
          for (int i = 0; i < 16; i++) data[32*i+:32] = $urandom();
          mask = full ? '1 : {$urandom(), $urandom()};
          if (!ref_line.exists(tag)) ref_line[tag] = pattern(la_of(tag));
          p.write = write;
          p.tag = tag;
          p.data = ref_line[tag];
          p.t_send = cycle;
          if (write) begin
            for (int b = 0; b < 64; b++) if (mask[b]) ref_line[tag][8*b+:8] = data[8*b+:8];
            wd_credits--;
          end
          pend[key] = p;
          busy[tag] = 1'b1;
          if (traffic_mode == 3) void'(slow_pool.pop_front());
          req_credits--;
          sent++;
          xsl_req_valid <= 1'b1;
          xsl_req <= {
            tag,
            7'(key & 127),
            2'(key >> 7),
            4'($urandom_range(3)),
            1'((traffic_mode >= 2) || ($urandom_range(9) != 0)),
            2'(write)
          };
          xsl_wdata <= data;
          xsl_wmask <= mask;
        end
      end
    end
  end

  // RESPONSES
  always @(posedge clk) begin
    if (rst_n) begin
      if (sl_rsp_valid && sl_rsp_ready) begin
        automatic int key = int'({sl_rsp_meta[1:0], sl_rsp_meta[8:2]});
        if (!pend.exists(key) || pend[key].write) fail($sformatf("read response for %0d", key));
        else begin
          if (sl_rsp_meta[10:9] != 2'd0) fail("read response not OKAY");
          if (sl_rsp_data != pend[key].data)
            fail($sformatf("line %h read back wrong data", pend[key].tag));
          busy.delete(pend[key].tag);
          pend.delete(key);
          free_keys.push_back(key);
          done++;
        end
      end
      if (sl_ack_valid) begin
        automatic int key = int'({sl_ack_meta[1:0], sl_ack_meta[8:2]});
        if (!pend.exists(key) || !pend[key].write) fail($sformatf("write ack for %0d", key));
        else begin
          if (sl_ack_meta[10:9] != 2'd0) fail("write ack not OKAY");
          busy.delete(pend[key].tag);
          pend.delete(key);
          free_keys.push_back(key);
          done++;
        end
      end
      foreach (pend[k]) begin
        if (cycle - pend[k].t_send > WATCHDOG) begin
          fail($sformatf("request for %h waited past the watchdog", pend[k].tag));
          pend[k].t_send = cycle;
        end
      end
    end
  end

  // TRANSITION
  // The slice's own view of key control: the next key goes into the other
  // slot, and the transition ends when the slice reports done.
  logic [127:0] next_key;
  int transitions = 0;

  task automatic start_transition();
    next_key = {$urandom(), $urandom(), $urandom(), $urandom()};
    @(posedge clk);
    kc_key_valid <= 1'b1;
    kc_key_slot  <= ~kc_epoch;
    kc_key       <= next_key;
    @(posedge clk);
    kc_key_valid <= 1'b0;
    @(posedge clk);
    kc_trans_active <= 1'b1;
  endtask

  always @(posedge clk) begin
    if (kc_trans_active && sl_reloc_done) begin
      kc_trans_active <= 1'b0;
      kc_epoch        <= ~kc_epoch;
      transitions++;
    end
  end

  // MAINTENANCE
  int wb_err_pulses = 0;
  bit mnt_running = 1'b0;
  always @(posedge clk) begin
    if (sl_mnt_wb_err) wb_err_pulses++;
    if (sl_mnt_done && !mnt_running) fail("maintenance done without an operation");
  end

  // The engine state tells which walk the operation took.
  localparam logic [2:0] ST_ADDR = 3'd2;
  localparam logic [2:0] ST_ROWS = 3'd4;
  bit saw_addr;
  bit saw_rows;
  always @(posedge clk) begin
    if (dut.u_sctl.u_core.u_mnt.mnt_state_q == ST_ADDR) saw_addr <= 1'b1;
    if (dut.u_sctl.u_core.u_mnt.mnt_state_q == ST_ROWS) saw_rows <= 1'b1;
  end

  longint mnt_cycles;

  task automatic run_mnt(logic [1:0] op, logic [1:0] scope, logic [3:0] part, logic [33:0] lo,
                         logic [33:0] hi);
    longint t0;
    cur_op = op;
    cur_scope = scope;
    cur_part = part;
    cur_lo = lo;
    cur_hi = hi;
    saw_addr = 1'b0;
    saw_rows = 1'b0;
    @(posedge clk);
    mnt_running = 1'b1;
    mnt_valid <= 1'b1;
    mnt_op    <= op;
    mnt_scope <= scope;
    mnt_part  <= part;
    mnt_lo    <= lo;
    mnt_hi    <= hi;
    t0 = cycle;
    @(posedge clk);
    mnt_valid <= 1'b0;
    mnt_op    <= 2'd0;
    mnt_lo    <= '0;
    mnt_hi    <= '0;
    while (!sl_mnt_done && cycle - t0 < MNT_LIMIT) @(posedge clk);
    mnt_cycles = cycle - t0;
    if (!sl_mnt_done) fail($sformatf("operation %0d scope %0d did not complete", op, scope));
    @(posedge clk);
    mnt_running = 1'b0;
  endtask

  // Waits until no request, downstream transaction or relocation is left.
  task automatic quiesce();
    traffic_on = 1'b0;
    repeat (20) @(posedge clk);
    while (pend.size() != 0 || ar_q.size() != 0 || aw_q.size() != 0 || b_q.size() != 0 ||
           sl_reloc_busy)
      @(posedge clk);
    repeat (50) @(posedge clk);
  endtask

  task automatic traffic(int cycles, int mode = 0, int rate = 70);
    traffic_mode = mode;
    traffic_rate = rate;
    traffic_on = 1'b1;
    repeat (cycles) @(posedge clk);
  endtask

  // CHECKS AFTER A QUIET OPERATION
  // Entries in scope are acted on, every other entry is left as it was. A
  // failed clean leaves its line resident and dirty.
  task automatic check_quiet(string what);
    int acted = 0;
    for (int b = 0; b < 16; b++) begin
      for (int r = 0; r < ROWS; r++) begin
        automatic ent_t was = snap[b][r];
        automatic ent_t now = tag_entry(b, r);
        if (in_scope(was)) begin
          acted++;
          if (cur_op == OP_CLEAN) begin
            if (!now.valid || now.tag != was.tag) fail($sformatf("%s: clean lost line %h", what, was.tag));
            else if (failed_wb.exists(la_of(was.tag))) begin
              if (!now.dirty) fail($sformatf("%s: failed clean of %h left it clean", what, was.tag));
            end else begin
              if (now.dirty) fail($sformatf("%s: line %h still dirty", what, was.tag));
              if (mem_read(la_of(was.tag)) != ref_of(was.tag))
                fail($sformatf("%s: memory of cleaned line %h is stale", what, was.tag));
            end
          end else begin
            if (now.valid) fail($sformatf("%s: line %h still resident", what, was.tag));
            if (cur_op == OP_CLEAN_INV && mem_read(la_of(was.tag)) != ref_of(was.tag))
              fail($sformatf("%s: memory of line %h is stale", what, was.tag));
            // An invalidate drops the data, so memory holds the line from now on.
            ref_line[was.tag] = mem_read(la_of(was.tag));
          end
        end else if (now != was) begin
          fail($sformatf("%s: entry %0d/%0d outside the scope changed", what, b, r));
        end
      end
    end
    $display("%s: %0d entries in scope, %0d cycles", what, acted, mnt_cycles);
  endtask

  // Lines that remain in scope after an operation under traffic must be in
  // the state the operation leaves, unless traffic touched them since.
  task automatic check_range_gone(string what);
    for (int b = 0; b < 16; b++) begin
      for (int r = 0; r < ROWS; r++) begin
        automatic ent_t now = tag_entry(b, r);
        if (in_scope(now)) fail($sformatf("%s: line %h in the range is resident", what, now.tag));
      end
    end
  endtask

  task automatic check_all_clean(string what);
    for (int b = 0; b < 16; b++) begin
      for (int r = 0; r < ROWS; r++) begin
        automatic ent_t now = tag_entry(b, r);
        if (now.valid && now.dirty) fail($sformatf("%s: line %h dirty", what, now.tag));
        if (now.valid && mem_read(la_of(now.tag)) != ref_of(now.tag))
          fail($sformatf("%s: memory of line %h is stale", what, now.tag));
      end
    end
  endtask

  // Ranges are given as groups of four lines from the pool base.
  logic [31:0] base;
  function automatic logic [33:0] group_lo(int g);
    return {base + 32'(g), 2'd0};
  endfunction
  function automatic logic [33:0] group_hi(int g);
    return {base + 32'(g), 2'd3};
  endfunction

  function automatic int dirty_count();
    int n = 0;
    for (int b = 0; b < 16; b++)
      for (int r = 0; r < ROWS; r++) if (tag_entry(b, r).valid && tag_entry(b, r).dirty) n++;
    return n;
  endfunction

  // MAIN
  string test_name;

  initial begin
    for (int k = 0; k < 512; k++) free_keys.push_back(k);
    base = $urandom() & 32'hFFFF_F000;
    for (int i = 0; i < LINES; i++) pool[i] = base + 32'(i);
    for (int p = 0; p < 16; p++) cap[15*p+:15] = 15'h7FFF;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    kc_key_valid <= 1'b1;
    kc_key <= {$urandom(), $urandom(), $urandom(), $urandom()};
    @(posedge clk);
    kc_key_valid <= 1'b0;
    while (!sl_init_done) @(posedge clk);
    blk_init_done <= 1'b1;

    // CLEAN, WHOLE CACHE, QUIET
    traffic(6000);
    quiesce();
    take_snapshot();
    if (dirty_count() == 0) fail("no dirty line before the first clean");
    run_mnt(OP_CLEAN, SC_ALL, 4'd0, '0, '0);
    if (!saw_rows || saw_addr) fail("whole-cache clean did not walk the array");
    check_quiet("clean all");

    // CLEAN-INVALIDATE BY ADDRESS, BOTH SIDES OF THE WALK SWITCH
    traffic(4000);
    quiesce();
    take_snapshot();
    run_mnt(OP_CLEAN_INV, SC_RANGE, 4'd0, group_lo(100), group_hi(100 + 1023));
    if (!saw_addr || saw_rows) fail("1,024 groups did not walk by address");
    check_quiet("clean-invalidate 1024 groups");
    traffic(4000);
    quiesce();
    take_snapshot();
    run_mnt(OP_CLEAN_INV, SC_RANGE, 4'd0, group_lo(20) + 34'd2, group_hi(20 + 1024));
    if (saw_addr || !saw_rows) fail("1,025 groups did not walk the array");
    check_quiet("clean-invalidate 1025 groups");

    // SMALL RANGES AND AN EMPTY ONE
    traffic(4000);
    quiesce();
    take_snapshot();
    run_mnt(OP_INVAL, SC_RANGE, 4'd0, group_lo(50) + 34'd1, group_hi(250) - 34'd1);
    check_quiet("invalidate by address");
    take_snapshot();
    run_mnt(OP_INVAL, SC_RANGE, 4'd0, group_lo(300), group_lo(300) - 34'd1);
    check_quiet("empty range");
    if (mnt_cycles > 20) fail($sformatf("empty range took %0d cycles", mnt_cycles));

    // PARTITION
    traffic(4000);
    quiesce();
    take_snapshot();
    run_mnt(OP_INVAL, SC_PART, 4'd2, '0, '0);
    check_quiet("invalidate partition 2");
    traffic(3000);
    quiesce();
    take_snapshot();
    run_mnt(OP_CLEAN_INV, SC_PART, 4'd1, '0, '0);
    check_quiet("clean-invalidate partition 1");
    traffic(3000);
    quiesce();
    take_snapshot();
    run_mnt(OP_CLEAN, SC_RANGE, 4'd0, group_lo(0), group_hi(599));
    check_quiet("clean by address");

    // FAILED CLEANS
    // A third of the writebacks fail. Their lines stay resident and dirty,
    // and a second clean without errors writes them out.
    traffic(4000);
    quiesce();
    take_snapshot();
    failed_wb.delete();
    wb_err_pulses = 0;
    b_err_pct = 33;
    run_mnt(OP_CLEAN, SC_ALL, 4'd0, '0, '0);
    b_err_pct = 0;
    check_quiet("clean with errors");
    if (failed_wb.size() == 0 || wb_err_pulses != failed_wb.size())
      fail($sformatf("%0d failed writebacks, %0d error reports", failed_wb.size(), wb_err_pulses));
    take_snapshot();
    failed_wb.delete();
    run_mnt(OP_CLEAN, SC_RANGE, 4'd0, group_lo(0), group_hi(599));
    check_quiet("clean after errors");
    failed_wb.delete();
    take_snapshot();
    b_err_pct = 50;
    run_mnt(OP_CLEAN, SC_RANGE, 4'd0, group_lo(0), group_hi(599));
    b_err_pct = 0;
    check_quiet("address clean with errors");
    failed_wb.delete();

    // A QUEUE OF LOCKED LINES
    // Slow fills keep more lines of the range locked than the engine's retry
    // queue holds, and the walk must still finish once they land.
    traffic(2000);
    quiesce();
    begin
      int misses;
      take_snapshot();
      for (int g = 300; g < LINES && slow_pool.size() < 40; g++) begin
        automatic bit resident = 1'b0;
        for (int b = 0; b < 16; b++)
          for (int r = 0; r < ROWS; r++)
            if (snap[b][r].valid && snap[b][r].tag == base + 32'(g)) resident = 1'b1;
        if (!resident) slow_pool.push_back(base + 32'(g));
      end
      misses = slow_pool.size();
      rd_lat_min = 3000;
      rd_lat_max = 3500;
      traffic(400, 3, 100);
      traffic_on = 1'b0;
      repeat (100) @(posedge clk);
      run_mnt(OP_CLEAN_INV, SC_RANGE, 4'd0, group_lo(300), group_hi(599));
      rd_lat_min = 10;
      rd_lat_max = 60;
      $display("%0d slow fills in the range, walk %0d cycles", misses, mnt_cycles);
      if (misses < 20 || slow_pool.size() != 0) fail($sformatf("%0d slow fills, %0d not sent", misses, slow_pool.size()));
      if (mnt_cycles < 2500) fail("the walk did not wait for the slow fills");
      quiesce();
      check_range_gone("walk behind slow fills");
    end

    // UNCORRECTABLE DATA IN A CLEAN
    // Two flipped bits in a word of three dirty lines. Their cleans send no
    // write and leave them dirty. The bits are then put back and a second
    // clean writes the lines out.
    traffic(3000);
    quiesce();
    begin
      int flipped[$];
      for (int b = 0; b < 16 && flipped.size() < 3; b++) begin
        for (int r = 0; r < ROWS && flipped.size() < 3; r += 7) begin
          if (tag_entry(b, r).valid && tag_entry(b, r).dirty) begin
            dut.u_sdat.u_data_ram0.mem[b*ROWS+r][1:0] = ~dut.u_sdat.u_data_ram0.mem[b*ROWS+r][1:0];
            flipped.push_back(b * ROWS + r);
          end
        end
      end
      take_snapshot();
      failed_wb.delete();
      wb_err_pulses = 0;
      run_mnt(OP_CLEAN, SC_ALL, 4'd0, '0, '0);
      if (wb_err_pulses != flipped.size())
        fail($sformatf("%0d uncorrectable cleans gave %0d error reports", flipped.size(), wb_err_pulses));
      foreach (flipped[i]) begin
        automatic ent_t e = tag_entry(flipped[i] / ROWS, flipped[i] % ROWS);
        if (!e.valid || !e.dirty) fail($sformatf("uncorrectable clean of entry %0d left it clean", flipped[i]));
        failed_wb[la_of(e.tag)] = 1'b1;
        dut.u_sdat.u_data_ram0.mem[flipped[i]][1:0] = ~dut.u_sdat.u_data_ram0.mem[flipped[i]][1:0];
      end
      check_quiet("clean of uncorrectable lines");
      failed_wb.delete();
      take_snapshot();
      run_mnt(OP_CLEAN, SC_ALL, 4'd0, '0, '0);
      check_quiet("clean after the repair");
    end

    // UNDER TRAFFIC
    // A clean under reads and writes, and a range invalidate while traffic
    // runs outside the range.
    traffic_mode = 0;
    traffic_rate = 70;
    traffic_on = 1'b1;
    run_mnt(OP_CLEAN, SC_ALL, 4'd0, '0, '0);
    $display("clean all under traffic: %0d cycles", mnt_cycles);
    traffic_mode = 1;
    cur_scope = SC_RANGE;
    cur_lo = group_lo(100);
    cur_hi = group_hi(400);
    repeat (500) @(posedge clk);
    run_mnt(OP_CLEAN_INV, SC_RANGE, 4'd0, group_lo(100), group_hi(400));
    quiesce();
    check_range_gone("clean-invalidate under traffic");
    traffic(2000, 1);
    run_mnt(OP_CLEAN_INV, SC_RANGE, 4'd0, group_lo(100), group_hi(120));
    quiesce();
    check_range_gone("address clean-invalidate under traffic");

    // PROGRESS UNDER A FULL READ LOAD
    traffic(3000);
    traffic_mode = 2;
    traffic_rate = 100;
    repeat (200) @(posedge clk);
    run_mnt(OP_CLEAN, SC_ALL, 4'd0, '0, '0);
    $display("clean all under full read load: %0d cycles", mnt_cycles);
    if (mnt_cycles > 16 * (ROWS + 16 * ROWS) * 4)
      fail($sformatf("clean under load took %0d cycles", mnt_cycles));
    quiesce();
    check_all_clean("clean under read load");

    // DURING A TRANSITION
    // An address walk and an array walk while lines move to their new rows.
    traffic(3000);
    start_transition();
    traffic_mode = 2;
    traffic_rate = 60;
    repeat (100) @(posedge clk);
    run_mnt(OP_CLEAN, SC_RANGE, 4'd0, group_lo(0), group_hi(599));
    quiesce();
    check_all_clean("address clean during a transition");
    traffic(1000, 0);
    if (!kc_trans_active) start_transition();
    traffic_mode = 2;
    traffic_on = 1'b1;
    repeat (50) @(posedge clk);
    run_mnt(OP_CLEAN, SC_ALL, 4'd0, '0, '0);
    quiesce();
    check_all_clean("array clean during a transition");
    traffic(3000, 2);
    while (kc_trans_active) traffic(500, 2);
    quiesce();
    traffic(2000, 0);
    start_transition();
    cur_scope = SC_RANGE;
    cur_lo = group_lo(0);
    cur_hi = group_hi(300);
    traffic(500, 1);
    run_mnt(OP_CLEAN_INV, SC_RANGE, 4'd0, group_lo(0), group_hi(300));
    quiesce();
    check_range_gone("address clean-invalidate during a transition");
    while (kc_trans_active) traffic(500, 2);
    quiesce();
    if (transitions < 2) fail($sformatf("only %0d transitions finished", transitions));

    // POISONED LINES
    // Clean-invalidates whose writebacks all fail put their lines in the
    // poisoned-line table. A partition invalidate keeps them, and an
    // invalidate of a range walked over the array removes them.
    traffic(2000);
    quiesce();
    begin
      int listed;
      int last;
      int lost[$];
      bit dirty_group[int];
      take_snapshot();
      for (int b = 0; b < 16; b++)
        for (int r = 0; r < ROWS; r++)
          if (snap[b][r].valid && snap[b][r].dirty) dirty_group[int'(snap[b][r].tag - base)] = 1'b1;
      // The range ends after the sixth dirty line, so the table never overflows.
      last = 0;
      for (int g = 0; g < LINES && lost.size() < 6; g++) begin
        if (dirty_group.exists(g)) lost.push_back(g);
        last = g;
      end
      b_err_pct = 100;
      run_mnt(OP_CLEAN_INV, SC_RANGE, 4'd0, group_lo(0), group_hi(last));
      b_err_pct = 0;
      failed_wb.delete();
      listed = $countones(dut.u_sctl.u_core.u_poison.poison_valid_q);
      if (lost.size() == 0 || listed != (lost.size() < 8 ? lost.size() : 8))
        fail($sformatf("%0d lost lines, %0d in the poisoned-line table", lost.size(), listed));
      foreach (lost[i]) ref_line[base + 32'(lost[i])] = mem_read(la_of(base + 32'(lost[i])));
      for (int p = 0; p < 4; p++) begin
        take_snapshot();
        run_mnt(OP_INVAL, SC_PART, 4'(p), '0, '0);
        check_quiet($sformatf("invalidate partition %0d with poisoned lines", p));
      end
      if ($countones(dut.u_sctl.u_core.u_poison.poison_valid_q) != listed)
        fail("a partition invalidate changed the poisoned-line table");
      run_mnt(OP_INVAL, SC_RANGE, 4'd0, group_lo(0), group_hi(2000));
      if (!saw_rows) fail("the range of 2,001 groups did not walk the array");
      if (dut.u_sctl.u_core.u_poison.poison_valid_q != 0) fail("the array walk left poisoned lines");
      $display("poisoned lines: %0d lost, %0d listed and removed", lost.size(), listed);
    end

    // OWN FAILED WRITEBACKS OF AN ARRAY WALK
    // Two dirty lines are listed first by failed clean-invalidates of their
    // own groups. A clean-invalidate walked over the array then fails the
    // writebacks of five dirty lines of the first rows, whose B comes back
    // long before the walk ends. The table must hold exactly those five
    // afterwards, for the whole cache and for a range of 2,001 groups, and
    // the invalidate that follows removes them.
    for (int pass = 0; pass < 2; pass++) begin
      logic [31:0] own[$];
      logic [31:0] older[$];
      bit listed[logic [31:0]];
      own.delete();
      older.delete();
      listed.delete();
      traffic(3000);
      quiesce();
      take_snapshot();
      for (int r = 0; r < ROWS; r++) begin
        for (int b = 0; b < 16; b++) begin
          if (snap[b][r].valid && snap[b][r].dirty) begin
            if (own.size() < 5) own.push_back(snap[b][r].tag);
            else if (older.size() < 2) older.push_back(snap[b][r].tag);
          end
        end
      end
      if (own.size() < 5 || older.size() < 2)
        fail($sformatf("only %0d dirty lines for the own-writeback case", own.size() + older.size()));
      foreach (older[i]) begin
        fail_line[la_of(older[i])] = 1'b1;
        run_mnt(OP_CLEAN_INV, SC_RANGE, 4'd0, {older[i], 2'd0}, {older[i], 2'd3});
      end
      fail_line.delete();
      if ($countones(dut.u_sctl.u_core.u_poison.poison_valid_q) != older.size())
        fail($sformatf("pass %0d: %0d older lines listed", pass, $countones(dut.u_sctl.u_core.u_poison.poison_valid_q)));
      foreach (own[i]) fail_line[la_of(own[i])] = 1'b1;
      wb_err_pulses = 0;
      if (pass == 0) run_mnt(OP_CLEAN_INV, SC_ALL, 4'd0, '0, '0);
      else run_mnt(OP_CLEAN_INV, SC_RANGE, 4'd0, group_lo(0), group_hi(2000));
      fail_line.delete();
      failed_wb.delete();
      if (!saw_rows) fail($sformatf("pass %0d: the clean-invalidate did not walk the array", pass));
      if (wb_err_pulses != own.size())
        fail($sformatf("pass %0d: %0d failed writebacks reported", pass, wb_err_pulses));
      if (sl_loss) fail($sformatf("pass %0d: lost-data flag set", pass));
      for (int i = 0; i < 8; i++)
        if (dut.u_sctl.u_core.u_poison.poison_valid_q[i])
          listed[dut.u_sctl.u_core.u_poison.poison_tag_q[i]] = 1'b1;
      foreach (own[i])
        if (!listed.exists(own[i]))
          fail($sformatf("pass %0d: line %h of a failed writeback is not listed", pass, own[i]));
      foreach (older[i])
        if (listed.exists(older[i]))
          fail($sformatf("pass %0d: line %h listed before the walk is still listed", pass, older[i]));
      if (listed.size() != own.size())
        fail($sformatf("pass %0d: %0d lines listed for %0d failed writebacks", pass, listed.size(), own.size()));
      foreach (own[i]) ref_line[own[i]] = mem_read(la_of(own[i]));
      foreach (older[i]) ref_line[older[i]] = mem_read(la_of(older[i]));
      take_snapshot();
      run_mnt(OP_INVAL, SC_ALL, 4'd0, '0, '0);
      check_quiet($sformatf("invalidate after own failed writebacks, pass %0d", pass));
      if (dut.u_sctl.u_core.u_poison.poison_valid_q != 0)
        fail($sformatf("pass %0d: the next invalidate left poisoned lines", pass));
    end

    // FINAL FLUSH
    // The cache ends empty and memory holds every line as last written.
    traffic(4000);
    quiesce();
    take_snapshot();
    run_mnt(OP_CLEAN_INV, SC_ALL, 4'd0, '0, '0);
    check_quiet("final flush");
    foreach (ref_line[t]) begin
      if (mem_read(la_of(t)) != ref_line[t]) fail($sformatf("line %h lost after the flush", t));
    end
    traffic(3000);
    quiesce();

    $display("sent %0d completed %0d, downstream writes %0d, transitions %0d", sent, done,
             down_writes, transitions);
    if (done != sent) fail($sformatf("%0d of %0d requests completed", done, sent));
    if (!$value$plusargs("name=%s", test_name)) test_name = "slice_mnt";
    if (errors == 0) $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
