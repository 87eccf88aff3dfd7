module tb_sdat_mem #(
    parameter int SLICE = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         awvalid,
    output logic         awready,
    input  logic [  7:0] awid,
    input  logic [ 39:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         wvalid,
    output logic         wready,
    input  logic [255:0] wdata,
    input  logic [ 31:0] wstrb,
    input  logic         wlast,
    output logic         bvalid,
    input  logic         bready,
    output logic [  7:0] bid,
    output logic [  1:0] bresp,
    input  logic         arvalid,
    output logic         arready,
    input  logic [  7:0] arid,
    input  logic [ 39:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    output logic         rvalid,
    input  logic         rready,
    output logic [  7:0] rid,
    output logic [255:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast
);

  // KNOBS
  int lat_min = 4;
  int lat_max = 60;
  int ar_ready_pct = 70;
  int aw_ready_pct = 70;
  int w_ready_pct = 70;
  int rd_err_pct = 0;
  int wr_err_pct = 0;
  int errout_b_delay = 0;  // one-shot B delay of the next write-out
  int beat0_pct = 0;  // how often a waiting first beat goes ahead of a second beat

  // IMAGE AND INJECTION
  bit [511:0] image[bit [33:0]];
  int fail_rd[bit [33:0]];
  bit [1:0] fail_rd_code = 2'b10;  // response of an injected read failure
  bit [3:0] beat_codes[bit [33:0]];  // one-shot codes of the next read, beat 1 above beat 0
  int fail_wr[bit [33:0]];

  // STATISTICS
  int ar_count;
  int aw_count;
  int interleaved;  // first beats sent while another burst had its second beat due
  int refetch_count;
  int errout_count;
  int r_busy_cycles;
  longint errout_aw_at[$];
  longint errout_b_at[$];
  int cycles;

  function automatic bit [511:0] init_line(bit [33:0] la);
    bit [511:0] v;
    for (int i = 0; i < 16; i++) v[32*i+:32] = {la[29:0], 2'b00} ^ (32'h9E37_79B9 * (i + 1));
    return v;
  endfunction

  function automatic bit [511:0] peek(bit [33:0] la);
    if (image.exists(la)) return image[la];
    return init_line(la);
  endfunction

  typedef struct {
    bit [7:0]  id;
    bit [33:0] la;
    longint    due;
    int        beat;
    bit [1:0]  resp;
    bit [1:0]  resp1;
  } rd_t;

  typedef struct {
    bit [7:0]   id;
    bit [33:0]  la;
    longint     due;
    bit [511:0] data;
    bit [63:0]  strb;
    bit [1:0]   resp;
  } wr_t;

  rd_t rd_q[$];
  wr_t aw_q[$];
  bit [287:0] w_beats[$];
  wr_t b_q[$];

  function automatic int lat();
    return $urandom_range(lat_max, lat_min);
  endfunction

  function automatic bit [1:0] pick_rd_resp(bit [33:0] la);
    if (fail_rd.exists(la) && fail_rd[la] > 0) begin
      fail_rd[la]--;
      return fail_rd_code;
    end
    if ($urandom_range(99) < rd_err_pct) return 2'b10;
    return 2'b00;
  endfunction

  function automatic bit [1:0] pick_wr_resp(bit [33:0] la);
    if (fail_wr.exists(la) && fail_wr[la] > 0) begin
      fail_wr[la]--;
      return 2'b10;
    end
    if ($urandom_range(99) < wr_err_pct) return 2'b10;
    return 2'b00;
  endfunction

  // Only the oldest request of each ID may be picked, so one ID stays in order.
  function automatic bit oldest_of_id(int n, bit is_rd);
    if (is_rd) begin
      for (int k = 0; k < n; k++) if (rd_q[k].id == rd_q[n].id) return 0;
    end else begin
      for (int k = 0; k < n; k++) if (b_q[k].id == b_q[n].id) return 0;
    end
    return 1;
  endfunction

  task automatic step();
    cycles++;

    // READ ADDRESS
    arready = ($urandom_range(99) < ar_ready_pct);
    if (arvalid && arready) begin
      rd_t r;
      if (arlen != 8'd1 || arsize != 3'd5 || arburst != 2'd1 || araddr[5:0] != 6'd0)
        $error("mem: bad AR len %0d size %0d burst %0d addr %h", arlen, arsize, arburst, araddr);
      r.id   = arid;
      r.la   = araddr[39:6];
      r.due  = cycles + lat();
      r.beat = 0;
      r.resp = pick_rd_resp(r.la);
      if (beat_codes.exists(r.la)) begin
        {r.resp1, r.resp} = beat_codes[r.la];
        beat_codes.delete(r.la);
      end else begin
        r.resp1 = r.resp;
      end
      rd_q.push_back(r);
      ar_count++;
      if (arid == 8'h40) refetch_count++;
    end

    // READ DATA, ONE BEAT A CYCLE, BURSTS MAY INTERLEAVE
    rvalid = 0;
    rlast  = 0;
    begin
      int cand[$];
      for (int n = 0; n < rd_q.size(); n++)
      if (rd_q[n].due <= cycles && oldest_of_id(n, 1)) cand.push_back(n);
      if (cand.size() > 1 && $urandom_range(99) < beat0_pct) begin
        int first[$];
        foreach (cand[k]) if (rd_q[cand[k]].beat == 0) first.push_back(cand[k]);
        if (first.size() > 0 && first.size() < cand.size()) cand = first;
      end
      if (cand.size() > 0 && $urandom_range(99) < 85) begin
        int n = cand[$urandom_range(cand.size()-1)];
        bit [511:0] line;
        if (rd_q[n].beat == 0)
          foreach (rd_q[k]) if (k != n && rd_q[k].beat == 1) begin
            interleaved++;
            break;
          end
        line = peek(rd_q[n].la);
        if (rready !== 1'b1) $error("mem: RREADY low outside reset");
        rvalid = 1;
        rid = rd_q[n].id;
        rresp = rd_q[n].beat == 0 ? rd_q[n].resp : rd_q[n].resp1;
        rdata = rd_q[n].beat == 0 ? line[255:0] : line[511:256];
        rlast = rd_q[n].beat == 1;
        r_busy_cycles++;
        if (rd_q[n].beat == 1) rd_q.delete(n);
        else rd_q[n].beat = 1;
      end
    end

    // WRITE ADDRESS AND DATA
    awready = ($urandom_range(99) < aw_ready_pct);
    if (awvalid && awready) begin
      wr_t w;
      if (awlen != 8'd1 || awsize != 3'd5 || awburst != 2'd1 || awaddr[5:0] != 6'd0)
        $error("mem: bad AW len %0d size %0d burst %0d addr %h", awlen, awsize, awburst, awaddr);
      w.id = awid;
      w.la = awaddr[39:6];
      aw_q.push_back(w);
      aw_count++;
      if (awid == 8'h41) begin
        errout_count++;
        errout_aw_at.push_back(cycles);
      end
    end
    wready = ($urandom_range(99) < w_ready_pct);
    if (wvalid && wready) begin
      if (wlast != (w_beats.size() % 2 == 1)) $error("mem: WLAST on the wrong beat");
      w_beats.push_back({wstrb, wdata});
    end
    while (aw_q.size() > 0 && w_beats.size() >= 2) begin
      wr_t w = aw_q.pop_front();
      bit [287:0] b0 = w_beats.pop_front();
      bit [287:0] b1 = w_beats.pop_front();
      w.data = {b1[255:0], b0[255:0]};
      w.strb = {b1[287:256], b0[287:256]};
      w.due  = cycles + lat();
      if (w.id == 8'h41 && errout_b_delay > 0) begin
        w.due = cycles + errout_b_delay;
        errout_b_delay = 0;
      end
      w.resp = pick_wr_resp(w.la);
      b_q.push_back(w);
    end

    // WRITE RESPONSE, THE WRITE LANDS WHEN ITS B IS SENT
    bvalid = 0;
    begin
      int cand[$];
      for (int n = 0; n < b_q.size(); n++)
      if (b_q[n].due <= cycles && oldest_of_id(n, 0)) cand.push_back(n);
      if (cand.size() > 0 && $urandom_range(99) < 70) begin
        int n = cand[$urandom_range(cand.size()-1)];
        if (bready !== 1'b1) $error("mem: BREADY low outside reset");
        bvalid = 1;
        bid = b_q[n].id;
        bresp = b_q[n].resp;
        if (b_q[n].id == 8'h41) errout_b_at.push_back(cycles);
        if (b_q[n].resp == 2'b00) begin
          bit [511:0] v = peek(b_q[n].la);
          for (int i = 0; i < 64; i++) if (b_q[n].strb[i]) v[8*i+:8] = b_q[n].data[8*i+:8];
          image[b_q[n].la] = v;
        end
        b_q.delete(n);
      end
    end
  endtask

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready = 0;
      wready = 0;
      arready = 0;
      rvalid = 0;
      bvalid = 0;
      rid = 0;
      rdata = 0;
      rresp = 0;
      rlast = 0;
      bid = 0;
      bresp = 0;
      rd_q.delete();
      aw_q.delete();
      w_beats.delete();
      b_q.delete();
    end else begin
      step();
    end
  end

  function automatic bit idle();
    return rd_q.size() == 0 && aw_q.size() == 0 && w_beats.size() == 0 && b_q.size() == 0;
  endfunction

endmodule
