// Slice-control unit testbench with a data-side model and a reference tag model.
module tb_sctl_harness #(
    parameter int    ROWS = 1024,
    parameter string TEST = "directed"
) ();

  localparam int ROW_W = $clog2(ROWS);
  localparam int MSHRS = 64;
  localparam int WBTS = 64;
  localparam int RETRY_DEPTH = 32;
  localparam int DOP_DEPTH = 32;
  localparam int REQ_DEPTH = 16;
  localparam int WD_LINES = 32;
  localparam int WATCHDOG = 20000;

  localparam logic [3:0] DOP_RD_HIT = 4'd0;
  localparam logic [3:0] DOP_WR_FULL = 4'd1;
  localparam logic [3:0] DOP_WR_MERGE = 4'd2;
  localparam logic [3:0] DOP_VICTIM_RD = 4'd3;
  localparam logic [3:0] DOP_MSHR_LOAD = 4'd4;
  localparam logic [3:0] DOP_WR_AROUND = 4'd5;
  localparam logic [3:0] DOP_RD_ERR = 4'd6;
  localparam logic [3:0] DOP_SWAP_WR = 4'd7;
  localparam logic [3:0] DOP_SWAP_RD = 4'd8;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT SIGNALS
  logic               xsl_req_valid = 1'b0;
  logic [       47:0] xsl_req = '0;
  logic               xsl_wfull = 1'b0;
  logic [        4:0] sdat_in_wslot = '0;
  logic               sl_req_credit;
  logic               kc_key_valid = 1'b0;
  logic               kc_key_slot = 1'b0;
  logic [      127:0] kc_key = '0;
  logic               kc_epoch = 1'b0;
  logic               kc_trans_active = 1'b0;
  logic               sl_reloc_done;
  logic [       10:0] sl_reloc_ptr;
  logic               sl_reloc_busy;
  logic               sl_loss;
  logic [       15:0] cfg_reloc_period = 16'd64;
  logic               cfg_loss_clear = 1'b0;
  logic [       13:0] sctl_dop_loc2;
  logic [        3:0] sctl_dop_trk;
  logic               sdat_reloc_done = 1'b0;
  logic [        3:0] sdat_reloc_done_idx = '0;
  logic               blk_init_done = 1'b0;
  logic               sl_init_done;
  logic [  16*15-1:0] cfg_part_cap_slice;
  logic               sctl_dop_valid;
  logic [        3:0] sctl_dop_kind;
  logic [       13:0] sctl_dop_loc;
  logic [        4:0] sctl_dop_wslot;
  logic [        1:0] sctl_dop_port;
  logic [        6:0] sctl_dop_token;
  logic [        5:0] sctl_dop_mshr;
  logic [       31:0] sctl_dop_tag;
  logic               sctl_dop_dirty;
  logic [        3:0] sctl_dop_part;
  logic [        1:0] sctl_dop_resp;
  logic               sctl_dop_write;
  logic               sdat_dop_credit = 1'b0;
  logic               sctl_fetch_valid;
  logic [        5:0] sctl_fetch_mshr;
  logic [       31:0] sctl_fetch_tag;
  logic [       13:0] sctl_fetch_loc;
  logic               sctl_fetch_install;
  logic               sctl_fetch_fwd;
  logic [        1:0] sctl_fetch_port;
  logic [        6:0] sctl_fetch_token;
  logic               sctl_fetch_merge;
  logic [        3:0] sctl_fetch_part;
  logic               sdat_mshr_done = 1'b0;
  logic [        5:0] sdat_mshr_done_idx = '0;
  logic [        1:0] sdat_mshr_done_resp = '0;
  logic               sdat_wbt_credit = 1'b0;
  logic [   WBTS-1:0] sdat_wbt_valid = '0;
  logic [WBTS*32-1:0] sdat_wbt_tag = '0;
  logic               sdat_poison_add = 1'b0;
  logic [       31:0] sdat_poison_tag = '0;
  logic               ev_hit_valid;
  logic [        3:0] ev_hit_part;
  logic               ev_miss_valid;
  logic [        3:0] ev_miss_part;
  logic [  16*15-1:0] occ;
  logic               ev_ecc_valid;
  logic               ev_ecc_uncorr;
  logic [        1:0] ev_ecc_array;
  logic [       15:0] ev_ecc_loc;
  logic               ev_ecc_line_valid;
  logic [       33:0] ev_ecc_line;
  logic [        7:0] ev_ecc_syndrome;
  logic               ev_poison_ovf;

  bslc_sctl #(
      .BUILD      (0),
      .SLICE      (0),
      .ROWS       (ROWS),
      .MSHRS      (MSHRS),
      .WBTS       (WBTS),
      .RETRY_DEPTH(RETRY_DEPTH)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .xsl_req_valid         (xsl_req_valid),
      .xsl_req               (xsl_req),
      .xsl_wfull             (xsl_wfull),
      .sdat_in_wslot         (sdat_in_wslot),
      .sl_req_credit         (sl_req_credit),
      .kc_key_valid          (kc_key_valid),
      .kc_key_slot           (kc_key_slot),
      .kc_key                (kc_key),
      .kc_epoch              (kc_epoch),
      .kc_trans_active       (kc_trans_active),
      .blk_init_done         (blk_init_done),
      .sl_init_done          (sl_init_done),
      .sl_reloc_done         (sl_reloc_done),
      .sl_reloc_ptr          (sl_reloc_ptr),
      .sl_reloc_busy         (sl_reloc_busy),
      .sl_loss               (sl_loss),
      .cfg_reloc_period      (cfg_reloc_period),
      .cfg_part_cap_slice    (cfg_part_cap_slice),
      .cfg_loss_clear        (cfg_loss_clear),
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
      .sdat_reloc_done       (sdat_reloc_done),
      .sdat_reloc_done_idx   (sdat_reloc_done_idx),
      .sdat_wbt_redirty      ('0),
      .sctl_wbt_release      (),
      .sctl_wbt_release_idx  (),
      .sdat_mnt_wb_done      (1'b0),
      .sdat_mnt_wb_keep      (1'b0),
      .sdat_mnt_wb_tag       (32'd0),
      .sdat_mnt_wb_drop      (1'b0),
      .mnt_valid             (1'b0),
      .mnt_op                (2'd0),
      .mnt_scope             (2'd0),
      .mnt_part              (4'd0),
      .mnt_lo                (34'd0),
      .mnt_hi                (34'd0),
      .sl_mnt_done           (),
      .sctl_ev_hit_valid     (ev_hit_valid),
      .sctl_ev_hit_part      (ev_hit_part),
      .sctl_ev_miss_valid    (ev_miss_valid),
      .sctl_ev_miss_part     (ev_miss_part),
      .occ                   (occ),
      .sctl_ev_tecc_valid     (ev_ecc_valid),
      .sctl_ev_tecc_uncorr    (ev_ecc_uncorr),
      .sctl_ev_tecc_array     (ev_ecc_array),
      .sctl_ev_tecc_loc       (ev_ecc_loc),
      .sctl_ev_tecc_line_valid(ev_ecc_line_valid),
      .sctl_ev_tecc_line      (ev_ecc_line),
      .sctl_ev_tecc_syndrome  (ev_ecc_syndrome),
      .sctl_ev_poison_ovf    (ev_poison_ovf)
  );

  // INDEX FUNCTION
  // Written from the interface definition, apart from the RTL.
  localparam logic [3:0] SBOX[16] = '{
      4'hC,
      4'h5,
      4'h6,
      4'hB,
      4'h9,
      4'h0,
      4'hA,
      4'hD,
      4'h3,
      4'hE,
      4'hF,
      4'h8,
      4'h4,
      4'h7,
      4'h1,
      4'h2
  };
  localparam logic [31:0] RC[6] = '{
      32'h243F6A88,
      32'h85A308D3,
      32'h13198A2E,
      32'h03707344,
      32'hA4093822,
      32'h299F31D0
  };

  function automatic logic [31:0] rotl(logic [31:0] x, int n);
    return (x << n) | (x >> (32 - n));
  endfunction

  function automatic logic [63:0] idf_block(logic [127:0] key, logic [63:0] blk);
    logic [31:0] l, r, s, u, t, k;
    l = blk[63:32];
    r = blk[31:0];
    for (int i = 0; i < 6; i++) begin
      k = key[32*(i%4)+:32] ^ rotl(key[32*((i+1)%4)+:32], 13) ^ RC[i];
      u = r ^ k;
      for (int n = 0; n < 8; n++) s[4*n+:4] = SBOX[u[4*n+:4]];
      t = l ^ (s ^ rotl(s, 5) ^ rotl(s, 17));
      l = r;
      r = t;
    end
    return {l, r};
  endfunction

  logic [127:0] tb_key;
  int unsigned row_cache[logic [31:0]][16];

  function automatic int idf_row(logic [31:0] tag, int bank);
    logic [191:0] c;
    if (!row_cache.exists(tag)) begin
      for (int n = 0; n < 3; n++) c[64*n+:64] = idf_block(tb_key, {30'd0, 2'(n), tag});
      for (int b = 0; b < 16; b++) row_cache[tag][b] = int'(c[10*b+:10]) % ROWS;
    end
    return int'(row_cache[tag][bank]);
  endfunction

  // REFERENCE TAG MODEL
  typedef struct {
    bit          valid;
    bit          dirty;
    logic [3:0]  part;
    logic [31:0] tag;
  } slot_t;

  typedef struct {
    int          key;
    bit          write;
    bit          alloc;
    bit          full;
    logic [3:0]  part;
    logic [31:0] tag;
    int          wslot;
    longint      t_send;
    longint      t_commit;
  } req_t;

  typedef struct {
    bit          valid;
    logic [31:0] tag;
    bit          install;
    bit          failing;
    int          way;
    int          row;
  } mshr_t;

  slot_t         slots                   [   16]          [ROWS];
  int            res_way                 [logic   [31:0]];
  bit            poisoned                [logic   [31:0]];
  bit            loss_m = 1'b0;
  bit            loss_arm = 1'b0;
  longint        loss_from = 0;
  longint        q_pushed = 0;
  longint        q_popped = 0;
  mshr_t         mshr_m                  [MSHRS];
  req_t          outstanding             [int];
  int            line_order              [logic   [31:0]] [   $];
  int            model_occ               [   16];
  int            errors = 0;
  int            model_hits = 0;
  int            model_misses = 0;
  int            dut_hits = 0;
  int            dut_misses = 0;
  int            committed = 0;
  int            sent = 0;
  int            ecc_corr_events = 0;
  int            ecc_uncorr_events = 0;
  int            fill_fail_count = 0;
  int            evictions = 0;
  int            dirty_evictions = 0;
  int            max_retry = 0;
  int            squashes = 0;
  int            cap_replacements = 0;
  int            lock_retries = 0;
  int            resets = 0;
  int            poison_overflows = 0;
  int            dop_credit_stalls = 0;
  int            no_victim_retries = 0;
  int            way_hist                [   16];
  logic   [33:0] last_ecc_line;
  logic   [15:0] last_ecc_loc;
  logic          last_ecc_line_valid;
  int            raw_stall_cycles = 0;
  bit            victim_pending = 1'b0;
  logic   [31:0] victim_tag;
  int            victim_loc;
  longint        last_commit_cycle = 0;
  longint        first_commit_cycle = -1;

  // Fill latencies set per line, taken in order by its fetches, and the
  // cycles of each line's fill completions and commits.
  int            fill_lat_line           [logic   [31:0]] [   $];
  longint        fill_done_at            [logic   [31:0]] [   $];
  longint        commit_at               [logic   [31:0]] [   $];

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

  // Low line-address bits that the slice hash folds back, slice 0.
  function automatic logic [1:0] fold_low(logic [31:0] tag);
    logic [1:0] f = 2'd0;
    for (int i = 0; i < 16; i++) f ^= tag[2*i+:2];
    return f;
  endfunction

  function automatic int loc_of(int way, int row);
    return (way << ROW_W) | row;
  endfunction

  function automatic int loc_way(int loc);
    return (loc >> ROW_W) & 15;
  endfunction

  function automatic int loc_row(int loc);
    return loc & (ROWS - 1);
  endfunction

  function automatic bit loc_locked(int way, int row);
    for (int m = 0; m < MSHRS; m++) begin
      if (mshr_m[m].valid && mshr_m[m].install && mshr_m[m].way == way && mshr_m[m].row == row)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit line_in_mshr(logic [31:0] tag);
    for (int m = 0; m < MSHRS; m++) if (mshr_m[m].valid && mshr_m[m].tag == tag) return 1'b1;
    return 1'b0;
  endfunction

  // DATA-SIDE MODEL STATE
  typedef struct {
    logic [3:0]  kind;
    int          key;
    int          wslot;
    bit          lock;
    logic [31:0] tag;
  } dop_t;

  typedef struct {
    int         mshr;
    longint     t_ready;
    longint     seq;
    logic [1:0] resp;
  } fetch_t;

  dop_t          dopq                   [       $];
  fetch_t        fetches                [       $];
  longint        dop_enq = 0;
  longint        dop_deq = 0;
  bit            wslot_used             [WD_LINES];
  logic   [31:0] wbt_line               [    WBTS];
  longint        wbt_free_at            [    WBTS];
  bit            wbt_issued             [    WBTS];
  int            wbt_waiting            [       $];

  // KNOBS
  int            pop_percent = 100;
  int            fill_lat_min = 20;
  int            fill_lat_max = 60;
  int            fill_fail_percent = 0;
  int            b_lat_min = 5;
  int            b_lat_max = 40;
  int            send_percent = 100;
  bit            force_fill_fail = 1'b0;

  // FREE TOKENS
  int            free_keys              [       $];
  bit            key_write              [     512];
  int            credits = REQ_DEPTH;

  function automatic int free_wslot();
    for (int s = 0; s < WD_LINES; s++) if (!wslot_used[s]) return s;
    return -1;
  endfunction

  // REQUEST SOURCE
  req_t send_q[$];

  task automatic enqueue(bit write, bit alloc, bit full, logic [3:0] part, logic [31:0] tag);
    automatic req_t r;
    r.write = write;
    r.alloc = alloc;
    r.full  = write && full;
    r.part  = part;
    r.tag   = tag;
    r.key   = -1;
    r.wslot = 0;
    send_q.push_back(r);
  endtask

  always @(posedge clk) begin
    xsl_req_valid <= 1'b0;
    if (rst_n && blk_init_done) begin
      credits = credits + int'(sl_req_credit);
      if (send_q.size() > 0 && credits > 0 && free_keys.size() > 0 && $urandom_range(
              99
          ) < send_percent) begin
        automatic req_t r;
        automatic int   s;
        r = send_q[0];
        s = r.write ? free_wslot() : 0;
        if (s >= 0) begin
          void'(send_q.pop_front());
          r.key = free_keys.pop_front();
          r.wslot = s;
          r.t_send = cycle;
          if (r.write) wslot_used[s] = 1'b1;
          outstanding[r.key] = r;
          key_write[r.key]   = r.write;
          line_order[r.tag].push_back(r.key);
          credits--;
          sent++;
          xsl_req_valid <= 1'b1;
          xsl_req <= {r.tag, 7'(r.key & 127), 2'(r.key >> 7), r.part, r.alloc, 2'(r.write)};
          xsl_wfull <= r.full;
          sdat_in_wslot <= 5'(s);
        end
      end
    end
  end

  // COMMIT CHECKS
  task automatic check_commit(int key, bit dop_v, logic [3:0] kind, int dop_loc, logic dop_dirty,
                              logic [1:0] resp, int dop_wslot, bit fetch_v, int fetch_loc,
                              bit install, bit fwd, bit merge, int mshr);
    automatic req_t r;
    int way;
    int row;
    bit hit;
    if (!outstanding.exists(key)) begin
      fail($sformatf("commit for unknown request %0d", key));
      return;
    end
    r = outstanding[key];
    if (line_order[r.tag].size() == 0 || line_order[r.tag][0] != key)
      fail($sformatf("line %h committed out of arrival order", r.tag));
    else void'(line_order[r.tag].pop_front());
    if (line_in_mshr(r.tag)) fail($sformatf("line %h committed under an MSHR lock", r.tag));
    for (int t = 0; t < WBTS; t++) begin
      if (sdat_wbt_valid[t] && wbt_line[t] == r.tag)
        fail($sformatf("line %h committed under a tracker lock", r.tag));
    end
    hit = res_way.exists(r.tag);
    if (dop_v && r.write && kind != DOP_RD_ERR && dop_wslot != r.wslot)
      fail($sformatf("write slot %0d, expected %0d", dop_wslot, r.wslot));

    if (hit) begin
      way = res_way[r.tag];
      row = idf_row(r.tag, way);
      model_hits++;
      if (victim_pending) fail("victim read before a hit");
      if (fetch_v) fail($sformatf("fetch on a hit of %h", r.tag));
      if (!dop_v) fail($sformatf("hit of %h without a data op", r.tag));
      else if (!r.write && kind != DOP_RD_HIT) fail($sformatf("read hit kind %0d", kind));
      else if (r.write && r.full && kind != DOP_WR_FULL)
        fail($sformatf("full write kind %0d", kind));
      else if (r.write && !r.full && kind != DOP_WR_MERGE) fail($sformatf("merge kind %0d", kind));
      if (dop_loc != loc_of(way, row))
        fail($sformatf("hit of %h at loc %h, model has %h", r.tag, dop_loc, loc_of(way, row)));
      if (dop_dirty != slots[way][row].dirty) fail($sformatf("hit dirty %0d wrong", dop_dirty));
      if (r.write) slots[way][row].dirty = 1'b1;
      if (r.write && r.full) poisoned.delete(r.tag);
    end else if ((poisoned.exists(r.tag) || (loss_m && q_popped >= loss_from)) &&
                 !(r.write && r.full)) begin
      model_misses++;
      if (!dop_v || kind != DOP_RD_ERR || resp != 2'd2 || fetch_v)
        fail($sformatf("poisoned or lost line %h not answered with an error", r.tag));
      else if (sctl_dop_write !== r.write)
        fail($sformatf("error answer for %h has write flag %b", r.tag, sctl_dop_write));
    end else if (r.alloc) begin
      int loc;
      bit occupied;
      bit own_exists;
      model_misses++;
      poisoned.delete(r.tag);
      loc = fetch_v ? fetch_loc : dop_loc;
      way = loc_way(loc);
      row = loc_row(loc);
      if (row != idf_row(r.tag, way))
        fail($sformatf(
             "%h installed at row %0d of bank %0d, index gives %0d",
             r.tag,
             row,
             way,
             idf_row(
                 r.tag, way
             )
             ));
      if (loc_locked(way, row)) fail($sformatf("%h installed over a locked location", r.tag));
      occupied   = slots[way][row].valid;
      // An over-cap partition must replace one of its own unlocked lines when
      // there is one. Otherwise free unlocked ways come first.
      own_exists = 1'b0;
      for (int b = 0; b < 16; b++) begin
        if (slots[b][idf_row(
                r.tag, b
            )].valid && slots[b][idf_row(
                r.tag, b
            )].part == r.part && !loc_locked(
                b, idf_row(r.tag, b)
            ))
          own_exists = 1'b1;
      end
      if (model_occ[r.part] >= int'(cfg_part_cap_slice[15*r.part+:15]) && own_exists) begin
        cap_replacements++;
        if (!occupied || slots[way][row].part != r.part)
          fail($sformatf("over-cap fill of %h did not replace its own partition's line", r.tag));
      end else if (occupied) begin
        for (int b = 0; b < 16; b++) begin
          if (!slots[b][idf_row(r.tag, b)].valid && !loc_locked(b, idf_row(r.tag, b)))
            fail($sformatf("%h evicted bank %0d while bank %0d was free", r.tag, way, b));
        end
      end
      if (occupied) begin
        evictions++;
        if (slots[way][row].dirty) begin
          dirty_evictions++;
          if (!victim_pending || victim_tag != slots[way][row].tag || victim_loc != loc)
            fail($sformatf("dirty victim %h of %h not read first", slots[way][row].tag, r.tag));
        end else if (victim_pending) fail("victim read for a clean victim");
        res_way.delete(slots[way][row].tag);
        model_occ[slots[way][row].part]--;
      end else if (victim_pending) fail("victim read for a free way");
      slots[way][row].valid = 1'b1;
      slots[way][row].dirty = r.write;
      slots[way][row].part = r.part;
      slots[way][row].tag = r.tag;
      res_way[r.tag] = way;
      way_hist[way]++;
      model_occ[r.part]++;
      if (!r.write) begin
        if (dop_v || !fetch_v || !install || !fwd || merge)
          fail($sformatf("read miss of %h has the wrong outputs", r.tag));
      end else if (!r.full) begin
        if (!dop_v || kind != DOP_MSHR_LOAD || !fetch_v || !install || fwd || !merge)
          fail($sformatf("partial write miss of %h has the wrong outputs", r.tag));
      end else begin
        if (!dop_v || kind != DOP_WR_FULL || fetch_v)
          fail($sformatf("full write miss of %h has the wrong outputs", r.tag));
      end
    end else begin
      model_misses++;
      if (victim_pending) fail("victim read before a non-allocating miss");
      if (r.write && r.full) poisoned.delete(r.tag);
      if (!r.write && (dop_v || !fetch_v || install || !fwd))
        fail($sformatf("non-allocating read miss of %h has the wrong outputs", r.tag));
      if (r.write && (!dop_v || kind != DOP_WR_AROUND || fetch_v))
        fail($sformatf("non-allocating write miss of %h has the wrong outputs", r.tag));
    end

    if (fetch_v) begin
      if (mshr_m[mshr].valid) fail($sformatf("fetch on busy MSHR %0d", mshr));
      mshr_m[mshr].valid = 1'b1;
      mshr_m[mshr].tag = r.tag;
      mshr_m[mshr].install = install;
      mshr_m[mshr].failing = 1'b0;
      mshr_m[mshr].way = loc_way(fetch_loc);
      mshr_m[mshr].row = loc_row(fetch_loc);
    end
    victim_pending = 1'b0;
    commit_at[r.tag].push_back(cycle);
    committed++;
    if (first_commit_cycle < 0) first_commit_cycle = cycle;
    last_commit_cycle = cycle;
    outstanding.delete(key);
    free_keys.push_back(key);
  endtask

  // OUTPUT MONITOR AND DATA-SIDE MODEL
  always @(posedge clk) begin
    sdat_dop_credit <= 1'b0;
    sdat_mshr_done  <= 1'b0;
    sdat_wbt_credit <= 1'b0;
    if (rst_n) begin
      dut_hits += int'(ev_hit_valid);
      dut_misses += int'(ev_miss_valid);
      if (dut.u_core.sctl_raw_stall && dut.u_core.sctl_v_s4) raw_stall_cycles++;
      if (int'(dut.u_core.retry_count) > max_retry) max_retry = int'(dut.u_core.retry_count);
      if (dut.sctl_v_s8 && dut.sctl_act_s8 == 2'd2) squashes++;
      if (dut.sctl_v_s7 && dut.dopq_lock_s7) lock_retries++;
      poison_overflows += int'(ev_poison_ovf);
      // The flag rises a cycle after the event and is seen from the next S7,
      // so it applies to entries pushed from the second cycle on.
      q_pushed += int'(dut.sctl_q1_valid_s8) + int'(dut.sctl_q2_valid_s8);
      if (loss_arm && !loss_m) begin
        loss_m = 1'b1;
        loss_from = q_pushed;
      end
      loss_arm = ev_poison_ovf || (ev_ecc_valid && ev_ecc_uncorr);
      if (dut.u_core.u_issue.issue_dop_avail_q < 2 && !dut.u_core.u_issue.issue_in_empty) dop_credit_stalls++;
      if (dut.sctl_v_s7 && dut.u_decide.lk_act_retry && !dut.u_decide.lk_has_victim)
        no_victim_retries++;
      if (ev_ecc_valid) begin
        last_ecc_line = ev_ecc_line;
        last_ecc_loc = ev_ecc_loc;
        last_ecc_line_valid = ev_ecc_line_valid;
        if (ev_ecc_array != 2'd0) fail("tag error reported against another array");
        if (ev_ecc_uncorr) ecc_uncorr_events++;
        else ecc_corr_events++;
      end

      // Commit-order stream from the queue.
      if (sctl_dop_valid && sctl_dop_kind == DOP_VICTIM_RD) begin
        automatic int loc = int'(sctl_dop_loc);
        if (victim_pending) fail("two victim reads in a row");
        if (!slots[loc_way(
                loc
            )][loc_row(
                loc
            )].valid || slots[loc_way(
                loc
            )][loc_row(
                loc
            )].tag != sctl_dop_tag || !slots[loc_way(
                loc
            )][loc_row(
                loc
            )].dirty)
          fail($sformatf("victim read of %h at %h does not match the model", sctl_dop_tag, loc));
        victim_pending = 1'b1;
        victim_tag = sctl_dop_tag;
        victim_loc = loc;
      end else if (sctl_dop_valid || sctl_fetch_valid) begin
        automatic int key;
        key = sctl_dop_valid ? int'({sctl_dop_port, sctl_dop_token}) :
            int'({sctl_fetch_port, sctl_fetch_token});
        if (sctl_dop_valid && sctl_fetch_valid &&
            {sctl_dop_port, sctl_dop_token} != {sctl_fetch_port, sctl_fetch_token})
          fail("data op and fetch of one entry name different requests");
        check_commit(key, sctl_dop_valid, sctl_dop_kind, int'(sctl_dop_loc), sctl_dop_dirty,
                     sctl_dop_resp, int'(sctl_dop_wslot), sctl_fetch_valid, int'(sctl_fetch_loc),
                     sctl_fetch_install, sctl_fetch_fwd, sctl_fetch_merge, int'(sctl_fetch_mshr));
      end
      if (sctl_dop_valid || sctl_fetch_valid) q_popped++;

      // Data-op queue of the data side.
      if (sctl_dop_valid) begin
        automatic dop_t d;
        d.kind  = sctl_dop_kind;
        d.key   = int'({sctl_dop_port, sctl_dop_token});
        d.wslot = int'(sctl_dop_wslot);
        d.tag   = sctl_dop_tag;
        d.lock  = (sctl_dop_kind == DOP_VICTIM_RD) || (sctl_dop_kind == DOP_WR_AROUND);
        if (d.lock) begin
          automatic int t = -1;
          for (int i = WBTS - 1; i >= 0; i--) if (!sdat_wbt_valid[i]) t = i;
          if (t < 0) fail("no writeback tracker free at commit");
          else begin
            sdat_wbt_valid[t] <= 1'b1;
            sdat_wbt_tag[32*t+:32] <= sctl_dop_tag;
            wbt_line[t]   = sctl_dop_tag;
            wbt_issued[t] = 1'b0;
            wbt_waiting.push_back(t);
          end
        end
        d.wslot = (sctl_dop_kind == DOP_WR_FULL || sctl_dop_kind == DOP_WR_MERGE ||
                   sctl_dop_kind == DOP_MSHR_LOAD || sctl_dop_kind == DOP_WR_AROUND ||
                   (sctl_dop_kind == DOP_RD_ERR && key_write[d.key])) ? int'(sctl_dop_wslot) : -1;
        dopq.push_back(d);
        dop_enq++;
        if (dopq.size() > DOP_DEPTH) fail("data-op queue overflow");
      end
      if (dopq.size() > 0 && $urandom_range(99) < pop_percent) begin
        automatic dop_t d = dopq.pop_front();
        dop_deq++;
        sdat_dop_credit <= 1'b1;
        if (d.wslot >= 0) wslot_used[d.wslot] = 1'b0;
        if (d.lock && wbt_waiting.size() > 0) begin
          automatic int t = wbt_waiting.pop_front();
          wbt_issued[t]  = 1'b1;
          wbt_free_at[t] = cycle + $urandom_range(b_lat_max, b_lat_min);
        end
      end

      // Fetches complete after every data op queued before them has issued.
      if (sctl_fetch_valid) begin
        automatic fetch_t f;
        f.mshr = int'(sctl_fetch_mshr);
        f.t_ready = cycle + $urandom_range(fill_lat_max, fill_lat_min);
        f.seq = dop_enq;
        f.resp = (force_fill_fail || $urandom_range(99) < fill_fail_percent) ? 2'd2 : 2'd0;
        if (fill_lat_line.exists(sctl_fetch_tag) && fill_lat_line[sctl_fetch_tag].size() > 0)
          f.t_ready = cycle + fill_lat_line[sctl_fetch_tag].pop_front();
        fetches.push_back(f);
      end
      for (int i = 0; i < fetches.size(); i++) begin
        if (fetches[i].t_ready <= cycle && dop_deq >= fetches[i].seq) begin
          automatic int m = fetches[i].mshr;
          sdat_mshr_done <= 1'b1;
          sdat_mshr_done_idx <= 6'(m);
          sdat_mshr_done_resp <= fetches[i].resp;
          fill_done_at[mshr_m[m].tag].push_back(cycle);
          if (fetches[i].resp != 0 && mshr_m[m].install) begin
            automatic logic [31:0] tag = mshr_m[m].tag;
            fill_fail_count++;
            if (res_way.exists(tag)) begin
              automatic int w = res_way[tag];
              automatic int r = idf_row(tag, w);
              model_occ[slots[w][r].part]--;
              slots[w][r].valid = 1'b0;
              res_way.delete(tag);
            end
          end
          // A failed installing fill keeps its locks until the invalidating
          // pass commits, which the model takes from the MSHR valid bit.
          if (fetches[i].resp != 0 && mshr_m[m].install) mshr_m[m].failing = 1'b1;
          else mshr_m[m].valid = 1'b0;
          fetches.delete(i);
          break;
        end
      end

      for (int m = 0; m < MSHRS; m++) begin
        if (mshr_m[m].valid && mshr_m[m].failing && !dut.mshr_valid[m]) begin
          mshr_m[m].valid   = 1'b0;
          mshr_m[m].failing = 1'b0;
        end
      end

      // Tracker release at B.
      for (int t = 0; t < WBTS; t++) begin
        if (sdat_wbt_valid[t] && wbt_issued[t] && wbt_free_at[t] <= cycle) begin
          sdat_wbt_valid[t] <= 1'b0;
          wbt_issued[t] = 1'b0;
          sdat_wbt_credit <= 1'b1;
          break;
        end
      end

      // Watchdog.
      foreach (outstanding[k]) begin
        if (cycle - outstanding[k].t_send > WATCHDOG) begin
          fail($sformatf("request for %h waited past the watchdog", outstanding[k].tag));
          outstanding[k].t_send = cycle;
        end
      end
    end else begin
      sdat_wbt_valid <= '0;
    end
  end

  // TAG ARRAY ACCESS
  // Generate scopes take constant indices only, hence one branch per bank.
  function automatic logic [45:0] tag_mem_read(int b, int r);
    case (b)
      0: return dut.g_bank[0].u_tag_ram.mem[r];
      1: return dut.g_bank[1].u_tag_ram.mem[r];
      2: return dut.g_bank[2].u_tag_ram.mem[r];
      3: return dut.g_bank[3].u_tag_ram.mem[r];
      4: return dut.g_bank[4].u_tag_ram.mem[r];
      5: return dut.g_bank[5].u_tag_ram.mem[r];
      6: return dut.g_bank[6].u_tag_ram.mem[r];
      7: return dut.g_bank[7].u_tag_ram.mem[r];
      8: return dut.g_bank[8].u_tag_ram.mem[r];
      9: return dut.g_bank[9].u_tag_ram.mem[r];
      10: return dut.g_bank[10].u_tag_ram.mem[r];
      11: return dut.g_bank[11].u_tag_ram.mem[r];
      12: return dut.g_bank[12].u_tag_ram.mem[r];
      13: return dut.g_bank[13].u_tag_ram.mem[r];
      14: return dut.g_bank[14].u_tag_ram.mem[r];
      15: return dut.g_bank[15].u_tag_ram.mem[r];
      default: return 'x;
    endcase
  endfunction

  task automatic tag_mem_write(int b, int r, logic [45:0] v);
    case (b)
      0: dut.g_bank[0].u_tag_ram.mem[r] = v;
      1: dut.g_bank[1].u_tag_ram.mem[r] = v;
      2: dut.g_bank[2].u_tag_ram.mem[r] = v;
      3: dut.g_bank[3].u_tag_ram.mem[r] = v;
      4: dut.g_bank[4].u_tag_ram.mem[r] = v;
      5: dut.g_bank[5].u_tag_ram.mem[r] = v;
      6: dut.g_bank[6].u_tag_ram.mem[r] = v;
      7: dut.g_bank[7].u_tag_ram.mem[r] = v;
      8: dut.g_bank[8].u_tag_ram.mem[r] = v;
      9: dut.g_bank[9].u_tag_ram.mem[r] = v;
      10: dut.g_bank[10].u_tag_ram.mem[r] = v;
      11: dut.g_bank[11].u_tag_ram.mem[r] = v;
      12: dut.g_bank[12].u_tag_ram.mem[r] = v;
      13: dut.g_bank[13].u_tag_ram.mem[r] = v;
      14: dut.g_bank[14].u_tag_ram.mem[r] = v;
      15: dut.g_bank[15].u_tag_ram.mem[r] = v;
      default: ;
    endcase
  endtask

  // HELPERS
  task automatic clear_loss();
    @(posedge clk);
    cfg_loss_clear <= 1'b1;
    @(posedge clk);
    cfg_loss_clear <= 1'b0;
    @(posedge clk);
    loss_m = 1'b0;
    loss_arm = 1'b0;
    if (sl_loss) fail("loss flag did not clear");
  endtask

  task automatic wait_idle(int limit = 50000);
    int n = 0;
    while ((send_q.size() > 0 || outstanding.size() > 0 || fetches.size() > 0 || dut.mshr_valid != 0 ||
            dopq.size() > 0 || sdat_wbt_valid != 0) && n < limit) begin
      @(posedge clk);
      n++;
    end
    repeat (20) @(posedge clk);
    if (n >= limit) fail("traffic did not drain");
  endtask

  task automatic residency_walk();
    int count = 0;
    for (int b = 0; b < 16; b++) begin
      for (int r = 0; r < ROWS; r++) begin
        logic [45:0] w;
        w = tag_mem_read(b, r);
        if (w[38]) begin
          count++;
          if (idf_row(w[31:0], b) != r)
            fail($sformatf(
                 "entry %h sits at row %0d of bank %0d, index gives %0d",
                 w[31:0],
                 r,
                 b,
                 idf_row(
                     w[31:0], b
                 )
                 ));
          if (!slots[b][r].valid || slots[b][r].tag != w[31:0] || slots[b][r].dirty != w[37])
            fail($sformatf("bank %0d row %0d holds %h, model disagrees", b, r, w[31:0]));
        end else if (slots[b][r].valid) begin
          fail($sformatf("bank %0d row %0d empty, model holds %h", b, r, slots[b][r].tag));
        end
      end
    end
    if (count != res_way.size())
      fail($sformatf("%0d entries resident, model has %0d", count, res_way.size()));
    for (int p = 0; p < 16; p++) begin
      if (int'(occ[15*p+:15]) != model_occ[p])
        fail($sformatf("partition %0d occupancy %0d, model %0d", p, occ[15*p+:15], model_occ[p]));
    end
    if (dut_hits != model_hits || dut_misses != model_misses)
      fail($sformatf(
           "events hit %0d miss %0d, model hit %0d miss %0d",
           dut_hits,
           dut_misses,
           model_hits,
           model_misses
           ));
  endtask

  task automatic flip_tag_bits(logic [31:0] tag, int nbits);
    int w = res_way[tag];
    int r = idf_row(tag, w);
    logic [45:0] v = tag_mem_read(w, r);
    for (int i = 0; i < nbits; i++) v[3+11*i] = ~v[3+11*i];
    tag_mem_write(w, r, v);
  endtask

  // Two tags whose rows meet in some bank and differ elsewhere.
  task automatic find_row_pair(output logic [31:0] a, output logic [31:0] b, input int base);
    for (int i = 0; i < 4096; i++) begin
      for (int j = i + 1; j < 4096; j++) begin
        for (int k = 0; k < 16; k++) begin
          if (idf_row(32'(base + i), k) == idf_row(32'(base + j), k)) begin
            a = 32'(base + i);
            b = 32'(base + j);
            return;
          end
        end
      end
    end
  endtask

  // DIRECTED SEQUENCES
  task automatic run_directed();
    logic [31:0] x, y;
    int hits0;

    // Read miss, then hits and a merge.
    enqueue(0, 1, 0, 4'd1, 32'h0000_1000);
    wait_idle();
    enqueue(0, 1, 0, 4'd1, 32'h0000_1000);
    enqueue(1, 1, 0, 4'd1, 32'h0000_1000);
    enqueue(0, 1, 0, 4'd1, 32'h0000_1000);
    wait_idle();

    // Two addresses on one row of one bank on consecutive cycles.
    find_row_pair(x, y, 32'h0002_0000);
    enqueue(0, 1, 0, 4'd2, x);
    enqueue(0, 1, 0, 4'd2, y);
    wait_idle();
    enqueue(1, 1, 1, 4'd2, x);
    enqueue(0, 1, 0, 4'd2, y);
    enqueue(0, 1, 0, 4'd2, x);
    wait_idle();
    if (raw_stall_cycles == 0) fail("same-row pair caused no RAW wait");

    // Locks and retries: a slow fill with several requests behind it.
    fill_lat_min = 300;
    fill_lat_max = 300;
    enqueue(0, 1, 0, 4'd3, 32'h0003_0000);
    enqueue(0, 1, 0, 4'd3, 32'h0003_0000);
    enqueue(1, 1, 0, 4'd3, 32'h0003_0000);
    enqueue(0, 1, 0, 4'd3, 32'h0003_0000);
    enqueue(1, 1, 1, 4'd3, 32'h0003_0000);
    enqueue(0, 1, 0, 4'd3, 32'h0003_0001);
    wait_idle();
    if (max_retry < 4) fail($sformatf("retry structure peaked at %0d entries", max_retry));

    // Full-line write miss, then a read of the line next cycle and no more traffic.
    fill_lat_min = 20;
    fill_lat_max = 20;
    hits0 = model_hits;
    enqueue(1, 1, 1, 4'd4, 32'h0004_0000);
    enqueue(0, 1, 0, 4'd4, 32'h0004_0000);
    wait_idle();
    if (model_hits != hits0 + 1) fail("read behind a full-line write miss did not hit");

    // Same with a fill that completes right after its commit.
    fill_lat_min = 0;
    fill_lat_max = 1;
    enqueue(0, 1, 0, 4'd4, 32'h0004_0100);
    enqueue(0, 1, 0, 4'd4, 32'h0004_0100);
    wait_idle();
    fill_lat_min = 20;
    fill_lat_max = 60;

    // Non-allocating traffic.
    enqueue(0, 0, 0, 4'd5, 32'h0005_0000);
    enqueue(1, 0, 0, 4'd5, 32'h0005_0001);
    enqueue(0, 0, 0, 4'd5, 32'h0005_0000);
    wait_idle();

    // Poisoned line.
    @(posedge clk);
    sdat_poison_add <= 1'b1;
    sdat_poison_tag <= 32'h0006_0000;
    @(posedge clk);
    sdat_poison_add <= 1'b0;
    repeat (2) @(posedge clk);
    poisoned[32'h0006_0000] = 1'b1;
    enqueue(0, 1, 0, 4'd6, 32'h0006_0000);
    enqueue(1, 1, 0, 4'd6, 32'h0006_0000);
    enqueue(1, 1, 1, 4'd6, 32'h0006_0000);
    enqueue(0, 1, 0, 4'd6, 32'h0006_0000);
    wait_idle();

    // Poisoned-line table overflow: eight lines fit and the ninth is dropped.
    // A line already in the table is not counted twice.
    for (int i = 0; i < 10; i++) begin
      @(posedge clk);
      sdat_poison_add <= 1'b1;
      sdat_poison_tag <= 32'h0006_1000 + 32'(i == 9 ? 0 : i);
      if (i < 8) poisoned[32'h0006_1000+32'(i)] = 1'b1;
    end
    @(posedge clk);
    sdat_poison_add <= 1'b0;
    repeat (3) @(posedge clk);
    if (poison_overflows != 1) fail($sformatf("%0d table overflows reported", poison_overflows));
    enqueue(0, 1, 0, 4'd6, 32'h0006_1007);
    enqueue(0, 1, 0, 4'd6, 32'h0006_1008);
    wait_idle();

    // Lost dirty data: misses other than full-line writes answer with an
    // error until the flag is cleared, and hits are still served.
    if (!sl_loss) fail("table overflow did not raise the loss flag");
    enqueue(1, 1, 0, 4'd6, 32'h0006_1009);
    enqueue(1, 1, 1, 4'd6, 32'h0006_100A);
    enqueue(0, 1, 0, 4'd6, 32'h0006_100A);
    enqueue(0, 0, 0, 4'd6, 32'h0006_100B);
    wait_idle();
    clear_loss();

    // A key loaded into the next slot leaves lookups under the current one alone.
    @(posedge clk);
    kc_key_valid <= 1'b1;
    kc_key_slot <= 1'b1;
    kc_key <= ~tb_key;
    @(posedge clk);
    kc_key_valid <= 1'b0;
    hits0 = model_hits;
    enqueue(0, 1, 0, 4'd1, 32'h0000_1000);
    wait_idle();
    if (model_hits != hits0 + 1) fail("lookup after a next-slot key load missed");

    // Failed fill: the line is invalidated and fetched again.
    force_fill_fail = 1'b1;
    enqueue(0, 1, 0, 4'd7, 32'h0007_0000);
    enqueue(0, 1, 0, 4'd7, 32'h0007_0000);
    repeat (3) @(posedge clk);
    wait_idle();
    force_fill_fail = 1'b0;
    enqueue(0, 1, 0, 4'd7, 32'h0007_0000);
    wait_idle();
    if (fill_fail_count == 0) fail("no failed fill seen");

    // Tag ECC: one flipped bit is corrected, two invalidate the entry.
    flip_tag_bits(32'h0000_1000, 1);
    enqueue(0, 1, 0, 4'd1, 32'h0000_1000);
    wait_idle();
    if (ecc_corr_events != 1) fail($sformatf("%0d corrected tag events", ecc_corr_events));
    begin
      int w = res_way[32'h0000_1000];
      logic [45:0] v = tag_mem_read(w, idf_row(32'h0000_1000, w));
      // The flipped bit sits in the tag field, so a stale entry shows here.
      if ($isunknown(v) || v[31:0] != 32'h0000_1000) fail("corrected entry was not written back");
      if (!last_ecc_line_valid || last_ecc_line[33:2] != 32'h0000_1000 ||
          last_ecc_line[1:0] != fold_low(
              32'h0000_1000
          ) || int'(last_ecc_loc) != loc_of(
              w, idf_row(32'h0000_1000, w)
          ))
        fail($sformatf("corrected tag event names line %h loc %h", last_ecc_line, last_ecc_loc));
    end
    begin
      int w = res_way[x];
      int r = idf_row(x, w);
      flip_tag_bits(x, 2);
      model_occ[slots[w][r].part]--;
      slots[w][r].valid = 1'b0;
      res_way.delete(x);
    end
    enqueue(0, 1, 0, 4'd2, x);
    wait_idle();
    if (ecc_uncorr_events != 1) fail($sformatf("%0d uncorrectable tag events", ecc_uncorr_events));
    if (last_ecc_line_valid) fail("uncorrectable tag event claims a line address");
    if (!sl_loss) fail("uncorrectable tag error did not raise the loss flag");
    enqueue(0, 1, 0, 4'd2, x);
    wait_idle();
    clear_loss();
    enqueue(0, 1, 0, 4'd2, x);
    wait_idle();

    // Partition cap: an over-cap fill replaces its own line among the candidates.
    cfg_part_cap_slice[15*9+:15] = 15'd1;
    enqueue(0, 1, 0, 4'd9, 32'h0009_0000);
    wait_idle();
    begin
      int          wa = res_way[32'h0009_0000];
      int          ra = idf_row(32'h0009_0000, wa);
      logic [31:0] b = 32'h0009_0001;
      while (idf_row(b, wa) != ra) b++;
      enqueue(0, 1, 0, 4'd9, b);
      wait_idle();
      if (res_way.exists(32'h0009_0000)) fail("over-cap fill kept the partition's old line");
      if (cap_replacements != 1) fail($sformatf("%0d cap replacements", cap_replacements));
    end
    cfg_part_cap_slice[15*9+:15] = 15'h7FFF;
  endtask

  // RANDOM STREAMS
  // Poison is added between chunks, on a fresh line that then joins the pool,
  // so the model and the design see the table change at the same point.
  task automatic run_random(int chunks, int per_chunk, int lines, bit errors_on, int lat_min,
                            int lat_max, int alloc_percent);
    logic [31:0] pool[$];
    for (int i = 0; i < lines; i++) pool.push_back($urandom());
    pop_percent = 60;
    fill_lat_min = lat_min;
    fill_lat_max = lat_max;
    fill_fail_percent = errors_on ? 3 : 0;
    send_percent = 80;
    for (int c = 0; c < chunks; c++) begin
      if (errors_on && c % 2 == 1) begin
        logic [31:0] fresh = $urandom();
        wait_idle();
        @(posedge clk);
        sdat_poison_add <= 1'b1;
        sdat_poison_tag <= fresh;
        @(posedge clk);
        sdat_poison_add <= 1'b0;
        repeat (2) @(posedge clk);
        poisoned[fresh] = 1'b1;
        pool.push_back(fresh);
      end
      for (int i = 0; i < per_chunk; i++) begin
        logic [31:0] tag;
        tag = (errors_on && i % 50 == 0) ? pool[pool.size()-1] :
            pool[$urandom_range(pool.size()-1)];
        enqueue($urandom_range(1), $urandom_range(99) < alloc_percent, $urandom_range(2) == 0,
                4'($urandom_range(3)), tag);
      end
    end
  endtask

  // VICTIM CHASE
  // A partition at its cap of one line replaces that line, so the victim of
  // its next fill is known in advance. Two write misses with dirty victims
  // ahead of it back up the commit-order queue.
  function automatic bit rows_apart(logic [31:0] a, logic [31:0] b);
    for (int k = 0; k < 16; k++) if (idf_row(a, k) == idf_row(b, k)) return 1'b0;
    return 1'b1;
  endfunction

  task automatic run_victim_chase(logic [3:0] part);
    logic [31:0] v, a, w1, w2;
    int wv;
    cfg_part_cap_slice[15*part+:15] = 15'd1;
    v = $urandom();
    enqueue(1, 1, 1, part, v);
    wait_idle();
    wv = res_way[v];
    a  = $urandom();
    while (idf_row(a, wv) != idf_row(v, wv)) a = $urandom();
    w1 = $urandom();
    while (!rows_apart(w1, a) || !rows_apart(w1, v)) w1 = $urandom();
    w2 = $urandom();
    while (!rows_apart(w2, a) || !rows_apart(w2, v) || !rows_apart(w2, w1)) w2 = $urandom();
    enqueue(1, 1, 1, 4'd1, w1);
    enqueue(1, 1, 1, 4'd1, w2);
    enqueue(1, 1, 1, part, a);
    enqueue(0, 1, 0, 4'd1, v);
    wait_idle();
    cfg_part_cap_slice[15*part+:15] = 15'h7FFF;
  endtask

  // RESET UNDER TRAFFIC
  // Every piece of state is lost, so the model starts again from empty.
  task automatic reset_mid_traffic();
    @(posedge clk);
    rst_n <= 1'b0;
    blk_init_done <= 1'b0;
    @(posedge clk);
    send_q.delete();
    outstanding.delete();
    line_order.delete();
    poisoned.delete();
    loss_m = 1'b0;
    loss_arm = 1'b0;
    q_pushed = 0;
    q_popped = 0;
    res_way.delete();
    free_keys.delete();
    for (int k = 0; k < 512; k++) free_keys.push_back(k);
    for (int b = 0; b < 16; b++) for (int r = 0; r < ROWS; r++) slots[b][r].valid = 1'b0;
    for (int m = 0; m < MSHRS; m++) mshr_m[m].valid = 1'b0;
    for (int p = 0; p < 16; p++) model_occ[p] = 0;
    for (int w = 0; w < WD_LINES; w++) wslot_used[w] = 1'b0;
    for (int t = 0; t < WBTS; t++) wbt_issued[t] = 1'b0;
    wbt_waiting.delete();
    dopq.delete();
    fetches.delete();
    dop_enq = 0;
    dop_deq = 0;
    victim_pending = 1'b0;
    credits = REQ_DEPTH;
    model_hits = 0;
    model_misses = 0;
    dut_hits = 0;
    dut_misses = 0;
    sent = 0;
    committed = 0;
    resets++;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (sl_init_done) fail("initialization reported done right after reset");
    kc_key_valid <= 1'b1;
    kc_key_slot <= 1'b0;
    kc_key <= tb_key;
    @(posedge clk);
    kc_key_valid <= 1'b0;
    while (!sl_init_done) @(posedge clk);
    blk_init_done <= 1'b1;
    @(posedge clk);
  endtask

  // THROUGHPUT AND LATENCY
  task automatic run_perf();
    logic [31:0] warm[256];
    longint t_req, t_s0, t_dop;
    int hits0;
    longint c0, c1;
    pop_percent = 100;
    for (int i = 0; i < 256; i++) begin
      warm[i] = $urandom();
      enqueue(0, 1, 0, 4'd0, warm[i]);
    end
    wait_idle();

    // Fills into an empty array see sixteen free ways, so the draw should
    // spread them evenly: 16 per way expected, 4 to 32 accepted.
    for (int b = 0; b < 16; b++) begin
      if (way_hist[b] < 4 || way_hist[b] > 32)
        fail($sformatf("way %0d took %0d of 256 fills", b, way_hist[b]));
    end

    // Unloaded latency of one read hit.
    enqueue(0, 1, 0, 4'd0, warm[3]);
    t_req = -1;
    t_s0  = -1;
    t_dop = -1;
    while (t_dop < 0) begin
      @(posedge clk);
      if (xsl_req_valid && t_req < 0) t_req = cycle;
      if (dut.sctl_take_demand && t_s0 < 0) t_s0 = cycle;
      if (sctl_dop_valid) t_dop = cycle;
    end
    $display(
        "FIGURE sctl_req_to_dop_latency %0d cycles (crossbar request to data op, idle pipeline)",
        t_dop - t_req);
    $display("FIGURE sctl_s0_to_dop_latency %0d cycles (S0 admission to data op, idle pipeline)",
             t_dop - t_s0);
    wait_idle();

    // Back-to-back read hits.
    hits0 = dut_hits;
    for (int i = 0; i < 4000; i++) enqueue(0, 1, 0, 4'd0, warm[$urandom_range(255)]);
    c0 = cycle;
    while (send_q.size() > 0) @(posedge clk);
    wait_idle();
    c1 = last_commit_cycle;
    $display("FIGURE sctl_rd_hit_ops_per_cycle %.3f (%0d hits in %0d cycles, %0d RAW wait cycles)",
             real'(dut_hits - hits0) / real'(c1 - c0), dut_hits - hits0, c1 - c0, raw_stall_cycles);
    if (real'(dut_hits - hits0) / real'(c1 - c0) < 0.5)
      fail("tag pipeline below 0.5 ops per cycle");
  endtask

  // RETRY HOLDER GENERATIONS
  // Every MSHR but one is held by slow fills, so the MSHR that the fill of x
  // frees goes straight to the demand miss behind it. The replay of x that
  // waited for that MSHR must see the new generation and replay at the next
  // free MSHR, which the first demand miss frees after its 100-cycle fill.
  task automatic run_retry_gen_mshr();
    logic [31:0] x = 32'h0010_0000;
    int          m = -1;
    logic [ 1:0] gen_x = 2'd0;
    bit          reused = 1'b0;
    int          n = 0;
    pop_percent  = 100;
    send_percent = 100;
    fill_lat_line[x].push_back(300);
    enqueue(0, 1, 0, 4'd1, x);
    enqueue(0, 1, 0, 4'd1, x);
    for (int i = 0; i < MSHRS - 1; i++) begin
      fill_lat_line[32'h0011_0000+32'(i)].push_back(3000);
      enqueue(0, 1, 0, 4'd1, 32'h0011_0000 + 32'(i));
    end
    for (int i = 0; i < 40; i++) begin
      fill_lat_line[32'h0012_0000+32'(i)].push_back(100);
      enqueue(0, 1, 0, 4'd1, 32'h0012_0000 + 32'(i));
    end

    while (!fill_done_at.exists(x) && n < 5000) begin
      if (m < 0) begin
        for (int k = 0; k < MSHRS; k++) begin
          if (mshr_m[k].valid && mshr_m[k].tag == x) begin
            m = k;
            gen_x = dut.mshr_gen[2*k+:2];
          end
        end
      end
      @(posedge clk);
      n++;
    end
    if (m < 0 || !fill_done_at.exists(x)) begin
      fail("the fill of x did not complete");
      return;
    end

    n = 0;
    while ((!commit_at.exists(x) || commit_at[x].size() < 2) && n < 20000) begin
      if (dut.mshr_valid[m] && dut.mshr_gen[2*m+:2] != gen_x) reused = 1'b1;
      @(posedge clk);
      n++;
    end
    if (!commit_at.exists(x) || commit_at[x].size() < 2) begin
      fail("the replay of x did not commit");
    end else begin
      $display("STATS replay of x committed %0d cycles after its MSHR was freed",
               commit_at[x][1] - fill_done_at[x][0]);
      if (commit_at[x][1] - fill_done_at[x][0] > 400)
        fail($sformatf("replay of x waited %0d cycles for a freed MSHR",
                       commit_at[x][1] - fill_done_at[x][0]));
    end
    if (!reused) fail("the MSHR of x was not allocated again while the replay waited");
  endtask

  // Every MSHR but one is held by slow fills. A non-allocating read of x
  // holds x, a read e1 of x waits for it, a read e0 of line v waits for the
  // writeback tracker of a write-around to v, and a read e2 of x waits for
  // e1. When the first read of x finishes, e1 takes one free MSHR and a read
  // e3 of a held line z takes the other right behind it. e3 shares a row
  // with x, so it waits out e1 at S4 and then picks the retry slot that e1
  // leaves. e0, older than e2, takes the MSHR that e3 gives back, so e2
  // still waits behind the reused slot and must replay at the next free
  // MSHR, not wait for e3. The arrival of e3 and the release of the tracker
  // are swept, because the case needs both within a few cycles.
  task automatic run_retry_gen_entry();
    int reused = 0;
    int run_max = 0;
    pop_percent  = 100;
    send_percent = 100;
    for (int d = 0; d < 4; d++) begin
      for (int t = 0; t < 12; t++) begin
        logic [31:0] x = 32'h0020_0000 + 32'((12 * d + t) << 12);
        logic [31:0] v = x + 32'h400;
        logic [31:0] z = x + 32'h100;
        logic [31:0] blocker[$];
        int          n = 0;
        int          run = 0;
        while (rows_apart(z, x)) z++;
        blocker.push_back(z);
        for (int i = 1; i < MSHRS - 2; i++) blocker.push_back(x + 32'h800 + 32'(i));
        fill_lat_line[x].push_back(200);
        fill_lat_line[x].push_back(60);
        foreach (blocker[i]) fill_lat_line[blocker[i]].push_back(1500);
        b_lat_min = 190 + 2 * t;
        b_lat_max = b_lat_min;
        enqueue(0, 0, 0, 4'd2, x);
        enqueue(0, 1, 0, 4'd2, x);
        enqueue(1, 0, 0, 4'd2, v);
        enqueue(0, 1, 0, 4'd2, v);
        enqueue(0, 1, 0, 4'd2, x);
        foreach (blocker[i]) enqueue(0, 1, 0, 4'd2, blocker[i]);

        while (!fill_done_at.exists(x) && n < 5000) begin
          @(posedge clk);
          n++;
        end
        if (!fill_done_at.exists(x)) begin
          fail($sformatf("case %0d/%0d: the non-allocating read of x did not complete", d, t));
          return;
        end
        repeat (d) @(posedge clk);
        enqueue(0, 1, 0, 4'd2, z);

        n = 0;
        while ((!commit_at.exists(x) || commit_at[x].size() < 3) && n < 20000) begin
          bit behind = 1'b0;
          for (int i = 0; i < RETRY_DEPTH; i++) begin
            automatic int h = int'(dut.u_core.u_retry.retry_hold_idx_q[i][4:0]);
            if (dut.u_core.u_retry.retry_valid_q[i] && !dut.u_core.u_retry.retry_inflight_q[i] &&
                dut.u_core.u_retry.retry_hold_kind_q[i] == 3'd3 && dut.u_core.u_retry.retry_valid_q[h] &&
                !dut.u_core.u_retry.retry_inflight_q[h] &&
                dut.u_core.u_retry.retry_gen_q[h] != dut.u_core.u_retry.retry_hold_gen_q[i])
              behind = 1'b1;
          end
          run = behind ? run + 1 : 0;
          if (run > run_max) run_max = run;
          if (run == 2) reused++;
          @(posedge clk);
          n++;
        end
        if (!commit_at.exists(x) || commit_at[x].size() < 3) begin
          fail($sformatf("case %0d/%0d: the reads of x did not commit", d, t));
        end else if (commit_at[x][2] - commit_at[x][1] > 300) begin
          fail($sformatf("case %0d/%0d: e2 committed %0d cycles after e1", d, t,
                         commit_at[x][2] - commit_at[x][1]));
        end
        wait_idle();
      end
    end
    b_lat_min = 5;
    b_lat_max = 40;
    $display("STATS %0d cases with a waiting replay behind a reused retry slot, longest %0d cycles",
             reused, run_max);
    if (reused == 0) fail("no waiting replay stayed behind a retry slot taken by a new entry");
  endtask

  // MAIN
  string test_name;

  initial begin
    for (int k = 0; k < 512; k++) free_keys.push_back(k);
    for (int p = 0; p < 16; p++) begin
      cfg_part_cap_slice[15*p+:15] = 15'h7FFF;
      model_occ[p] = 0;
    end
    tb_key = {$urandom(), $urandom(), $urandom(), $urandom()};
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    kc_key_valid <= 1'b1;
    kc_key_slot <= 1'b0;
    kc_key <= tb_key;
    @(posedge clk);
    kc_key_valid <= 1'b0;
    while (!sl_init_done) @(posedge clk);
    blk_init_done <= 1'b1;
    @(posedge clk);

    if (TEST == "directed") begin
      run_directed();
    end else if (TEST == "random") begin
      run_random(12, 500, 700, 1'b1, 2, 80, 85);
      wait_idle(200000);

      // Dirty the array, then read a dirty victim right behind the write miss
      // that evicts it while the commit-order queue is backed up.
      pop_percent = 100;
      fill_fail_percent = 0;
      for (int i = 0; i < 800; i++) enqueue(1, 1, 1, 4'd1, $urandom());
      wait_idle(200000);
      send_percent = 100;
      for (int n = 0; n < 8; n++) run_victim_chase(4'd5 + 4'(n));
      if (lock_retries < 8)
        fail($sformatf("only %0d victim reads met the queued lock", lock_retries));

      // A slow data side: admission must stop at the data-op credits.
      pop_percent = 15;
      for (int i = 0; i < 400; i++) enqueue(1, 1, 0, 4'd1, $urandom());
      wait_idle(200000);
      pop_percent = 60;
      if (dop_credit_stalls == 0) fail("data-op credits never ran out");
      $display(
          "STATS evictions %0d dirty %0d failed fills %0d max retry %0d RAW wait %0d queued locks %0d",
          evictions, dirty_evictions, fill_fail_count, max_retry, raw_stall_cycles, lock_retries);
      if (evictions == 0 || dirty_evictions == 0) fail("random stream caused no evictions");
    end else if (TEST == "hot") begin
      // Many requests on a few lines: retries, squashes and back-to-back replays.
      run_random(4, 800, 6, 1'b0, 20, 200, 30);
      wait_idle(400000);
      $display("STATS max retry %0d replays squashed %0d", max_retry, squashes);
      if (max_retry < 8) fail($sformatf("retry structure peaked at %0d entries", max_retry));
      if (squashes == 0) fail("no younger replay was squashed");
    end else if (TEST == "tiny") begin
      // Two rows per bank: long fills lock every candidate of some lines.
      run_random(2, 1500, 120, 1'b0, 100, 400, 100);
      wait_idle(400000);
      $display("STATS no-victim retries %0d max retry %0d", no_victim_retries, max_retry);
      if (no_victim_retries == 0) fail("no miss found all its candidates locked");
    end else if (TEST == "reset") begin
      run_random(1, 3000, 700, 1'b0, 2, 80, 85);
      while (sent < 1500) @(posedge clk);
      reset_mid_traffic();
      run_random(3, 600, 700, 1'b1, 2, 80, 85);
      wait_idle(200000);
      if (resets != 1) fail("reset did not happen");
    end else if (TEST == "perf") begin
      run_perf();
    end else if (TEST == "retry_gen_mshr") begin
      run_retry_gen_mshr();
    end else if (TEST == "retry_gen_entry") begin
      run_retry_gen_entry();
    end else begin
      fail($sformatf("unknown test %s", TEST));
    end

    wait_idle();
    residency_walk();
    $display("sent %0d committed %0d hits %0d misses %0d", sent, committed, model_hits,
             model_misses);
    if (sent == 0 || committed != sent) fail("not every request committed");
    if (!$value$plusargs("name=%s", test_name)) test_name = {"sctl_", TEST};
    if (errors == 0) $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule

module tb_sctl_directed;
  tb_sctl_harness #(
      .ROWS(1024),
      .TEST("directed")
  ) u_harness ();
endmodule

module tb_sctl_random;
  tb_sctl_harness #(
      .ROWS(32),
      .TEST("random")
  ) u_harness ();
endmodule

module tb_sctl_hot;
  tb_sctl_harness #(
      .ROWS(32),
      .TEST("hot")
  ) u_harness ();
endmodule

module tb_sctl_tiny;
  tb_sctl_harness #(
      .ROWS(2),
      .TEST("tiny")
  ) u_harness ();
endmodule

module tb_sctl_reset;
  tb_sctl_harness #(
      .ROWS(32),
      .TEST("reset")
  ) u_harness ();
endmodule

module tb_sctl_perf;
  tb_sctl_harness #(
      .ROWS(1024),
      .TEST("perf")
  ) u_harness ();
endmodule

module tb_sctl_retry_gen_mshr;
  tb_sctl_harness #(
      .ROWS(1024),
      .TEST("retry_gen_mshr")
  ) u_harness ();
endmodule

module tb_sctl_retry_gen_entry;
  tb_sctl_harness #(
      .ROWS(1024),
      .TEST("retry_gen_entry")
  ) u_harness ();
endmodule
