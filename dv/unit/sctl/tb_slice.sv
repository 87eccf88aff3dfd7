// Slice smoke test: control and data side together against a flat memory image.
module tb_slice_smoke;

  localparam int ROWS = 32;
  localparam int REQ_DEPTH = 16;
  localparam int WD_LINES = 32;
  localparam int LINES = 800;
  localparam int COUNT = 4000;
  localparam int WATCHDOG = 20000;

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

  // KEYS AND EVENTS
  logic             kc_key_valid = 1'b0;
  logic [    127:0] kc_key = '0;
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
  logic             sl_mnt_done;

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
      .kc_key_slot       (1'b0),
      .kc_key            (kc_key),
      .kc_epoch          (1'b0),
      .kc_trans_active   (1'b0),
      .blk_init_done     (blk_init_done),
      .sl_init_done      (sl_init_done),
      .sl_reloc_done     (sl_reloc_done),
      .sl_reloc_ptr      (sl_reloc_ptr),
      .sl_reloc_busy     (sl_reloc_busy),
      .sl_loss           (sl_loss),
      .cfg_rekey_en      (1'b0),
      .cfg_reloc_period  (16'd64),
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
      .mnt_valid         (1'b0),
      .mnt_op            (2'd0),
      .mnt_scope         (2'd0),
      .mnt_part          (4'd0),
      .mnt_lo            (34'd0),
      .mnt_hi            (34'd0),
      .sl_mnt_done       (sl_mnt_done),
      .sl_mnt_wb_err     ()
  );

  int errors = 0;
  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

  // MEMORY IMAGE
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

  // DOWNSTREAM MODEL
  typedef struct {
    logic [7:0]  id;
    logic [33:0] la;
    longint      t_ready;
  } rd_t;
  rd_t ar_q[$];
  rd_t aw_q[$];
  rd_t b_q[$];
  int w_beat = 0;
  logic [511:0] w_line;
  logic [63:0] w_mask;
  int r_beat = 0;
  int down_reads = 0;
  int down_writes = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_arvalid && m_arready) begin
        automatic rd_t r;
        if (m_arlen != 8'd1 || m_araddr[5:0] != 0) fail("downstream read is not one line");
        r.id = m_arid;
        r.la = m_araddr[39:6];
        r.t_ready = cycle + $urandom_range(60, 10);
        ar_q.push_back(r);
        down_reads++;
      end
      if (m_awvalid && m_awready) begin
        automatic rd_t w;
        w.id = m_awid;
        w.la = m_awaddr[39:6];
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
          if (!m_wlast) fail("second beat without WLAST");
          for (int b = 0; b < 64; b++) if (w_mask[b]) line[8*b+:8] = w_line[8*b+:8];
          mem[w.la] = line;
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
        m_bresp <= 2'd0;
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

  always @(posedge clk) begin
    if (rst_n && m_rvalid && !m_rready) fail("slice refused a read beat");
    if (rst_n && m_bvalid && !m_bready) fail("slice refused a write response");
  end

  // REQUEST SOURCE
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
  int reads_checked = 0;
  int free_keys[$];

  always @(posedge clk) begin
    xsl_req_valid <= 1'b0;
    if (rst_n && blk_init_done) begin
      req_credits += int'(sl_req_credit);
      wd_credits += int'(sl_wd_credit);
      if (sent < COUNT && req_credits > 0 && wd_credits > 0 && free_keys.size() > 0 &&
          $urandom_range(
              99
          ) < 70) begin
        automatic logic [31:0] tag = pool[$urandom_range(LINES-1)];
        if (!busy.exists(tag)) begin
          automatic pend_t p;
          automatic int key = free_keys.pop_front();
          automatic bit write = $urandom_range(1);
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
          req_credits--;
          sent++;
          xsl_req_valid <= 1'b1;
          xsl_req <= {
            tag,
            7'(key & 127),
            2'(key >> 7),
            4'($urandom_range(3)),
            1'($urandom_range(9) != 0),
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
          reads_checked++;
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

  // MAIN
  string test_name;

  initial begin
    for (int k = 0; k < 512; k++) free_keys.push_back(k);
    for (int i = 0; i < LINES; i++) pool[i] = $urandom();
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
    while (done < COUNT && cycle < 400000) @(posedge clk);
    repeat (200) @(posedge clk);
    if (done != COUNT) fail($sformatf("%0d of %0d requests completed", done, COUNT));
    $display("sent %0d completed %0d reads checked %0d, downstream reads %0d writes %0d", sent,
             done, reads_checked, down_reads, down_writes);
    if (down_writes == 0) fail("no line was written back");
    if (!$value$plusargs("name=%s", test_name)) test_name = "slice_smoke";
    if (errors == 0) $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
