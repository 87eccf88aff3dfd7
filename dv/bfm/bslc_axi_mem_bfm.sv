module bslc_axi_mem_bfm #(
    parameter int PORT  = 0,
    parameter int MSHRS = 64,
    parameter int WBTS  = 64
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  7:0] awid,
    input  logic [ 39:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         awlock,
    input  logic [  3:0] awcache,
    input  logic [  2:0] awprot,
    input  logic [  3:0] awqos,
    input  logic         awvalid,
    output logic         awready,
    input  logic [255:0] wdata,
    input  logic [ 31:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  7:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready,
    input  logic [  7:0] arid,
    input  logic [ 39:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic         arlock,
    input  logic [  3:0] arcache,
    input  logic [  2:0] arprot,
    input  logic [  3:0] arqos,
    input  logic         arvalid,
    output logic         arready,
    output logic [  7:0] rid,
    output logic [255:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready
);
  import bslc_tb_pkg::*;

  typedef struct {
    bit [7:0] id;
    addr_t addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
    longint unsigned t_ready;
    longint unsigned t_accept;   // AR handshake, or last W beat of a write
    bit [1:0] resp;
    bit [1:0] beat_resp[$];      // RRESP of each beat of a read
    bit [255:0] data[$];
    bit [31:0] strb[$];
    int seq;                     // write number, from 1
    int after[$];                // writes whose B a reordered read waits for
    bit passed;                  // a later write of the line went first
  } burst_t;

  burst_t rd_pend[$];
  burst_t aw_pend[$];
  burst_t wr_pend[$];
  burst_t r_act[$];            // reads with some beats sent
  int r_act_beat[$];           // next beat of each, in step with r_act
  int r_cur;                   // index in r_act of the beat on the bus, -1 if none
  int ar_low;
  int aw_low;
  int w_low;
  int wr_seq;

  // R INTERLEAVING KNOBS
  // Percent of beats that move to another read, -1 takes 50 while dn_jitter is on and
  // 0 otherwise. At 100 two reads that are ready together go out as A0 B0 A1 B1.
  int r_interleave_pct = -1;
  bit r_hold;                  // no new R beat is presented while set
  longint unsigned r_switches; // beats sent for another read than the beat before

  typedef struct {
    bit [7:0] id;
    addr_t addr;
    int beat;
    bit last;
    longint unsigned t;
  } r_beat_t;
  r_beat_t r_log[$];
  bit r_log_en;

  initial begin
    int value;
    if ($value$plusargs("DN_INTERLEAVE=%d", value)) r_interleave_pct = value;
    if ($test$plusargs("DN_REORDER")) dn_reorder = 1;
    if ($test$plusargs("DN_NO_OPEN_CHECK")) dn_open_check = 0;
  end

  // READY is never low for more than 16 cycles in a row while VALID is high
  function automatic bit ready_draw(int pct, bit valid, ref int low);
    bit r;
    r = $urandom_range(99) < pct || low >= 15;
    if (valid && !r) low++;
    else low = 0;
    return r;
  endfunction

  function automatic int jitter();
    if (dn_jitter <= 0) return 0;
    return $urandom_range(dn_jitter);
  endfunction

  function automatic bit slice_id(bit [7:0] id);
    return id != MID_PASS;
  endfunction

  // A line with its own latencies takes one per read, and the last one stays.
  function automatic int rd_latency(la_t la);
    if (!dn_rd_lat_line.exists(la) || dn_rd_lat_line[la].size() == 0) return dn_rd_lat[PORT];
    if (dn_rd_lat_line[la].size() > 1) return dn_rd_lat_line[la].pop_front();
    return dn_rd_lat_line[la][0];
  endfunction

  function automatic int wr_latency(la_t la);
    if (dn_b_lat.exists(la)) return dn_b_lat[la];
    return dn_wr_lat[PORT];
  endfunction

  function automatic bit held(bit reads, addr_t a);
    return reads ? dn_rd_hold.exists(a[39:6]) : dn_b_hold.exists(a[39:6]);
  endfunction

  function automatic void note_latency(burst_t b);
    if (int'(cycle - b.t_accept) > dn_lat_seen) dn_lat_seen = int'(cycle - b.t_accept);
  endfunction

  function automatic bit write_open(la_t la);
    foreach (wr_pend[i]) if (slice_id(wr_pend[i].id) && wr_pend[i].addr[39:6] == la) return 1;
    foreach (aw_pend[i]) if (slice_id(aw_pend[i].id) && aw_pend[i].addr[39:6] == la) return 1;
    return 0;
  endfunction

  // REORDERING AROUND AN OPEN WRITE
  // A read keeps the contents it found at its AR. In reorder mode its R also
  // waits for the B of every slice write of its line that was open then, and
  // of two open slice writes of one line with different IDs the later is
  // answered and applied first, as AXI allows between IDs.
  function automatic void open_writes(la_t la, output int seqs[$]);
    seqs.delete();
    foreach (wr_pend[i])
      if (slice_id(wr_pend[i].id) && wr_pend[i].addr[39:6] == la) seqs.push_back(wr_pend[i].seq);
    foreach (aw_pend[i])
      if (slice_id(aw_pend[i].id) && aw_pend[i].addr[39:6] == la) seqs.push_back(aw_pend[i].seq);
  endfunction

  function automatic bit seq_open(int seq);
    foreach (wr_pend[i]) if (wr_pend[i].seq == seq) return 1;
    foreach (aw_pend[i]) if (aw_pend[i].seq == seq) return 1;
    return 0;
  endfunction

  function automatic bit read_waits(burst_t r);
    foreach (r.after[k]) if (seq_open(r.after[k])) return 1;
    return 0;
  endfunction

  function automatic bit write_passed(burst_t w);
    if (!dn_reorder || !slice_id(w.id)) return 0;
    foreach (wr_pend[i])
      if (slice_id(wr_pend[i].id) && wr_pend[i].id != w.id && wr_pend[i].seq > w.seq &&
          wr_pend[i].addr[39:6] == w.addr[39:6])
        return 1;
    foreach (aw_pend[i])
      if (slice_id(aw_pend[i].id) && aw_pend[i].id != w.id && aw_pend[i].addr[39:6] == w.addr[39:6])
        return 1;
    return 0;
  endfunction

  function automatic bit id_open(bit write, bit [7:0] id);
    if (write) begin
      foreach (wr_pend[i]) if (wr_pend[i].id == id) return 1;
      foreach (aw_pend[i]) if (aw_pend[i].id == id) return 1;
    end else begin
      foreach (rd_pend[i]) if (rd_pend[i].id == id) return 1;
      foreach (r_act[i]) if (r_act[i].id == id && !(i == r_cur && rvalid && rready && rlast)) return 1;
    end
    return 0;
  endfunction

  function automatic void check_shape(bit write, bit [7:0] id, addr_t a, bit [7:0] len,
                                      bit [2:0] size, bit [1:0] burst, bit lock,
                                      bit [3:0] cache, bit [2:0] prot, bit [3:0] qos);
    string dir;
    dn_req_t l;
    dir = write ? "AW" : "AR";
    if (dn_log_en) begin
      l.master = PORT;
      l.write = write;
      l.id = id;
      l.addr = a;
      l.len = len;
      l.size = size;
      l.burst = burst;
      l.cache = cache;
      l.prot = prot;
      l.lock = lock;
      l.qos = qos;
      l.t = cycle;
      dn_log.push_back(l);
    end
    if (verbose)
      $display("[%0d] master %0d %s id %02x addr %010x len %0d size %0d burst %0d cache %0h", cycle,
               PORT, dir, id, a, len, size, burst, cache);
    if (lock) fail($sformatf("master %0d %s id %02x with AxLOCK set", PORT, dir, id));
    if (!dn_strict || !slice_id(id)) return;
    if (id_open(write, id))
      fail($sformatf("master %0d %s id %02x reused while outstanding", PORT, dir, id));
    if (cache != 4'b0011 || prot != 3'b000 || qos != 4'd0)
      fail($sformatf("master %0d %s id %02x cache %0h prot %0h qos %0h, slice traffic uses 3/0/0",
                     PORT, dir, id, cache, prot, qos));
    if (write ? !(id < WBTS || id == MID_ERROUT) : !(id < MSHRS || id == MID_REFETCH))
      fail($sformatf("master %0d %s id %02x outside the slice ID space", PORT, dir, id));
    if (len != 1 || size != 5 || burst != INCR || a[5:0] != 0)
      fail($sformatf("master %0d %s id %02x addr %010x len %0d size %0d burst %0d is not one line",
                     PORT, dir, id, a, len, size, burst));
    if (slice_of(a[39:6]) != PORT)
      fail($sformatf("master %0d %s of line %09x that belongs to slice %0d", PORT, dir, a[39:6],
                     slice_of(a[39:6])));
    if (dn_open_check && write_open(a[39:6]))
      fail($sformatf("master %0d %s id %02x to line %09x while a write of it is open", PORT, dir,
                     id, a[39:6]));
  endfunction

  function automatic void apply_write(burst_t w);
    bit [31:0] lanes;
    addr_t base;
    addr_t a;
    bit [511:0] line;
    for (int k = 0; k <= int'(w.len); k++) begin
      lanes = beat_lanes(w.addr, w.size, w.len, w.burst, k) & w.strb[k];
      base = beat_addr(w.addr, w.size, w.len, w.burst, k) & ~addr_t'(31);
      for (int b = 0; b < BEAT_BYTES; b++) begin
        if (!lanes[b]) continue;
        a = base + addr_t'(b);
        line = mem_line(a[39:6]);
        line[8*a[5:0]+:8] = w.data[k][8*b+:8];
        mem_img[a[39:6]] = line;
      end
    end
  endfunction

  // pick a ready response that is the oldest of its ID, at random among IDs
  function automatic int pick(ref burst_t q[$], input bit reads = 0);
    int cand[$];
    bit [7:0] seen[$];
    if (reads) foreach (r_act[i]) seen.push_back(r_act[i].id);
    foreach (q[i]) begin
      bit older;
      older = 0;
      foreach (seen[j]) if (seen[j] == q[i].id) older = 1;
      if (!older) begin
        seen.push_back(q[i].id);
        if (q[i].t_ready <= cycle && !held(reads, q[i].addr) &&
            !(reads ? read_waits(q[i]) : write_passed(q[i])))
          cand.push_back(i);
        else if (!reads && !q[i].passed && write_passed(q[i])) begin
          q[i].passed = 1;
          dn_reordered[PORT]++;
        end
      end
    end
    if (cand.size() == 0) return -1;
    return cand[$urandom_range(cand.size() - 1)];
  endfunction

  // A line with codes in dn_rd_beat_err gives its beats of this read those
  // codes, and the entry is used up. The beats of every other line carry the
  // worst code drawn over those lines, as before.
  function automatic void read_codes(ref burst_t r);
    bit [1:0] given [la_t][$];
    bit [1:0] drawn;
    la_t la;
    la_t prev;
    addr_t a;
    drawn = OKAY;
    for (int k = 0; k <= int'(r.len); k++) begin
      a = beat_addr(r.addr, r.size, r.len, r.burst, k);
      la = a[39:6];
      if (k == 0 || la != prev) begin
        if (dn_rd_beat_err.exists(la)) begin
          given[la] = dn_rd_beat_err[la];
          dn_rd_beat_err.delete(la);
          if (given[la].size() > 0) dn_err_given++;
        end else if (!given.exists(la)) begin
          bit [1:0] e;
          e = dn_pick_err(0, la);
          if (e > drawn) drawn = e;
        end
      end
      prev = la;
    end
    r.resp = drawn;
    r.beat_resp.delete();
    for (int k = 0; k <= int'(r.len); k++) begin
      a = beat_addr(r.addr, r.size, r.len, r.burst, k);
      la = a[39:6];
      if (!given.exists(la)) r.beat_resp.push_back(drawn);
      else if (given[la].size() > 0) r.beat_resp.push_back(given[la].pop_front());
      else r.beat_resp.push_back(OKAY);
    end
  endfunction

  function automatic int interleave_pct();
    if (r_interleave_pct >= 0) return r_interleave_pct;
    return dn_jitter > 0 ? 50 : 0;
  endfunction

  // index in r_act of the read that sends the next beat, starting a new one if needed
  function automatic int pick_beat();
    int i;
    int other[$];
    int pct;
    pct = interleave_pct();
    if (r_cur >= 0 && (pct == 0 || $urandom_range(99) >= pct)) return r_cur;
    foreach (r_act[k]) if (k != r_cur) other.push_back(k);
    i = pick(rd_pend, 1);
    if (i >= 0 && (pct > 0 || r_act.size() == 0)) begin
      note_latency(rd_pend[i]);
      r_act.push_back(rd_pend[i]);
      r_act_beat.push_back(0);
      rd_pend.delete(i);
      other.push_back(r_act.size() - 1);
    end
    if (other.size() > 0) return other[$urandom_range(other.size() - 1)];
    return r_cur;
  endfunction

  final if (r_switches > 0) $display("memory %0d: %0d R beats interleaved", PORT, r_switches);

  always @(negedge clk)
    dn_open[PORT] = rd_pend.size() + aw_pend.size() + wr_pend.size() + r_act.size() +
                    int'(rvalid) + int'(bvalid);

  // READ ADDRESS AND DATA
  always @(posedge clk or negedge rst_n) begin
    burst_t r;
    int next;
    bit [511:0] line;
    addr_t a;
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      rd_pend.delete();
      r_act.delete();
      r_act_beat.delete();
      r_cur = -1;
    end else begin
      if (arvalid && arready) begin
        check_shape(0, arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos);
        dn_ar_count[PORT]++;
        r.data.delete();
        r.strb.delete();
        r.id = arid;
        r.addr = araddr;
        r.len = arlen;
        r.size = arsize;
        r.burst = arburst;
        r.t_accept = cycle;
        r.t_ready = cycle + rd_latency(araddr[39:6]) + jitter();
        r.resp = OKAY;
        r.after.delete();
        if (dn_reorder && slice_id(arid)) begin
          open_writes(araddr[39:6], r.after);
          if (r.after.size() > 0) dn_reordered[PORT]++;
        end
        read_codes(r);
        for (int k = 0; k <= int'(arlen); k++) begin
          a = beat_addr(araddr, arsize, arlen, arburst, k);
          line = mem_line(a[39:6]);
          r.data.push_back(a[5] ? line[511:256] : line[255:0]);
        end
        rd_pend.push_back(r);
      end
      arready <= ready_draw(dn_ar_ready_pct, arvalid && !arready, ar_low);

      if (rvalid && rready) begin
        dn_r_busy[PORT]++;
        if (r_log_en)
          r_log.push_back('{r_act[r_cur].id, r_act[r_cur].addr, r_act_beat[r_cur], rlast, cycle});
        r_act_beat[r_cur]++;
        if (rlast) begin
          if (slice_id(r_act[r_cur].id)) dn_fill_done[r_act[r_cur].addr[39:6]] = cycle;
          r_act.delete(r_cur);
          r_act_beat.delete(r_cur);
          r_cur = -1;
        end
      end
      if (!rvalid || rready) begin
        next = r_hold ? -1 : pick_beat();
        if (next >= 0) begin
          if (r_cur >= 0 && next != r_cur) r_switches++;
          r_cur = next;
          r = r_act[r_cur];
          rid    <= r.id;
          rdata  <= r.beat_resp[r_act_beat[r_cur]] == OKAY ? r.data[r_act_beat[r_cur]] :
                                                              {8{32'hDEAD_BEEF}};
          rresp  <= r.beat_resp[r_act_beat[r_cur]];
          rlast  <= (r_act_beat[r_cur] == int'(r.len));
          rvalid <= 1'b1;
        end else begin
          rvalid <= 1'b0;
        end
      end
    end
  end

  // WRITE ADDRESS, DATA AND RESPONSE
  always @(posedge clk or negedge rst_n) begin
    burst_t w;
    int i;
    int hold;
    addr_t a;
    dn_req_t l;
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      aw_pend.delete();
      wr_pend.delete();
    end else begin
      if (awvalid && awready) begin
        check_shape(1, awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos);
        dn_aw_count[PORT]++;
        w.data.delete();
        w.strb.delete();
        w.t_ready = 0;
        w.resp = OKAY;
        w.seq = ++wr_seq;
        w.passed = 0;
        w.after.delete();
        w.id = awid;
        w.addr = awaddr;
        w.len = awlen;
        w.size = awsize;
        w.burst = awburst;
        aw_pend.push_back(w);
      end
      if (wvalid && wready) begin
        if (aw_pend.size() == 0) begin
          fail($sformatf("master %0d W beat accepted with no AW", PORT));
        end else begin
          aw_pend[0].data.push_back(wdata);
          aw_pend[0].strb.push_back(wstrb);
          if (wlast != (aw_pend[0].data.size() == int'(aw_pend[0].len) + 1))
            fail($sformatf("master %0d id %02x WLAST %0d on beat %0d of %0d", PORT, aw_pend[0].id,
                           wlast, aw_pend[0].data.size(), aw_pend[0].len + 1));
          if (wlast || aw_pend[0].data.size() > int'(aw_pend[0].len)) begin
            w = aw_pend.pop_front();
            w.t_accept = cycle;
            w.t_ready = cycle + wr_latency(w.addr[39:6]) + jitter();
            w.resp = OKAY;
            hold = 0;
            for (int k = 0; k <= int'(w.len); k++) begin
              a = beat_addr(w.addr, w.size, w.len, w.burst, k);
              if (k == 0 || a[39:6] != beat_addr(w.addr, w.size, w.len, w.burst, k - 1) >> 6) begin
                bit [1:0] e;
                e = dn_pick_err(1, a[39:6]);
                if (e > w.resp) w.resp = e;
                if (dn_b_delay.exists(a[39:6]) && dn_b_delay[a[39:6]] > hold)
                  hold = dn_b_delay[a[39:6]];
              end
            end
            w.t_ready += longint'(hold);
            wr_pend.push_back(w);
          end
        end
      end
      awready <= ready_draw(dn_aw_ready_pct, awvalid && !awready, aw_low);
      wready  <= (aw_pend.size() > 0) && ready_draw(dn_w_ready_pct, wvalid && !wready, w_low);

      if (bvalid && bready) bvalid <= 1'b0;
      if (!bvalid || bready) begin
        i = pick(wr_pend);
        if (i >= 0) begin
          w = wr_pend[i];
          wr_pend.delete(i);
          note_latency(w);
          if (w.resp == OKAY) apply_write(w);
          if (dn_log_en) begin
            l = '{default: 0};
            l.master = PORT;
            l.write = 1;
            l.id = w.id;
            l.addr = w.addr;
            l.len = w.len;
            l.size = w.size;
            l.burst = w.burst;
            l.t = cycle;
            dn_b_log.push_back(l);
          end
          bid    <= w.id;
          bresp  <= w.resp;
          bvalid <= 1'b1;
        end
      end
    end
  end

endmodule
