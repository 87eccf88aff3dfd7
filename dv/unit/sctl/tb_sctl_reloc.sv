// Slice-control relocation testbench with a data-side model that holds line values.
module tb_sctl_reloc_harness #(
    parameter int    ROWS = 64,
    parameter string TEST = "rekey"
) ();

  import bslc_tb_pkg::idf_row;

  localparam int ROW_W = $clog2(ROWS);
  localparam int MSHRS = 64;
  localparam int WBTS = 64;
  localparam int RETRY_DEPTH = 32;
  localparam int DOP_DEPTH = 32;
  localparam int REQ_DEPTH = 16;
  localparam int WD_LINES = 32;
  localparam int WATCHDOG = 40000;
  localparam int LOCS = 16 * ROWS;

  localparam logic [3:0] DOP_RD_HIT = 4'd0;
  localparam logic [3:0] DOP_WR_FULL = 4'd1;
  localparam logic [3:0] DOP_WR_MERGE = 4'd2;
  localparam logic [3:0] DOP_VICTIM_RD = 4'd3;
  localparam logic [3:0] DOP_MSHR_LOAD = 4'd4;
  localparam logic [3:0] DOP_WR_AROUND = 4'd5;
  localparam logic [3:0] DOP_RD_ERR = 4'd6;
  localparam logic [3:0] DOP_SWAP_WR = 4'd7;
  localparam logic [3:0] DOP_SWAP_RD = 4'd8;

  typedef logic [127:0] line_t;  // four 32-bit words stand for a line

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
  logic               trans_start = 1'b0;
  logic               blk_init_done = 1'b0;
  logic               sl_init_done;
  logic               sl_reloc_done;
  logic [       10:0] sl_reloc_ptr;
  logic               sl_reloc_busy;
  logic               sl_loss;
  logic [       15:0] cfg_reloc_period = 16'd4;
  logic [  16*15-1:0] cfg_part_cap_slice = {16{15'h7FFF}};
  logic               sctl_dop_valid;
  logic [        3:0] sctl_dop_kind;
  logic [       13:0] sctl_dop_loc;
  logic [       13:0] sctl_dop_loc2;
  logic [        3:0] sctl_dop_trk;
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
  wire  [   WBTS-1:0] sdat_wbt_valid;
  wire  [WBTS*32-1:0] sdat_wbt_tag;
  logic               sdat_reloc_done = 1'b0;
  logic [        3:0] sdat_reloc_done_idx = '0;

  // WRITEBACK TRACKERS
  // The data-side model, the retry-full test and its gate lines each hold
  // trackers of their own, and each set is written by one process only,
  // because a variable written from an initial block and a clocked one
  // stops the Verilator build (MULTIDRIVEN).
  logic [   WBTS-1:0] model_wbt_valid = '0;
  logic [WBTS*32-1:0] model_wbt_tag = '0;
  logic [   WBTS-1:0] park_wbt_valid = '0;
  logic [   WBTS-1:0] gate_wbt_valid = '0;
  logic [WBTS*32-1:0] park_wbt_tag = '0;
  wire  [   WBTS-1:0] bench_wbt_valid = park_wbt_valid | gate_wbt_valid;

  assign sdat_wbt_valid = model_wbt_valid | bench_wbt_valid;
  for (genvar t = 0; t < WBTS; t++) begin : g_wbt_tag
    assign sdat_wbt_tag[32*t+:32] = bench_wbt_valid[t] ? park_wbt_tag[32*t+:32] :
        model_wbt_tag[32*t+:32];
  end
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
      .clk                    (clk),
      .rst_n                  (rst_n),
      .xsl_req_valid          (xsl_req_valid),
      .xsl_req                (xsl_req),
      .xsl_wfull              (xsl_wfull),
      .sdat_in_wslot          (sdat_in_wslot),
      .sl_req_credit          (sl_req_credit),
      .kc_key_valid           (kc_key_valid),
      .kc_key_slot            (kc_key_slot),
      .kc_key                 (kc_key),
      .kc_epoch               (kc_epoch),
      .kc_trans_active        (kc_trans_active),
      .blk_init_done          (blk_init_done),
      .sl_init_done           (sl_init_done),
      .sl_reloc_done          (sl_reloc_done),
      .sl_reloc_ptr           (sl_reloc_ptr),
      .sl_reloc_busy          (sl_reloc_busy),
      .sl_loss                (sl_loss),
      .cfg_reloc_period       (cfg_reloc_period),
      .cfg_part_cap_slice     (cfg_part_cap_slice),
      .cfg_loss_clear         (1'b0),
      .sctl_dop_valid         (sctl_dop_valid),
      .sctl_dop_kind          (sctl_dop_kind),
      .sctl_dop_loc           (sctl_dop_loc),
      .sctl_dop_loc2          (sctl_dop_loc2),
      .sctl_dop_trk           (sctl_dop_trk),
      .sctl_dop_wslot         (sctl_dop_wslot),
      .sctl_dop_port          (sctl_dop_port),
      .sctl_dop_token         (sctl_dop_token),
      .sctl_dop_mshr          (sctl_dop_mshr),
      .sctl_dop_tag           (sctl_dop_tag),
      .sctl_dop_dirty         (sctl_dop_dirty),
      .sctl_dop_part          (sctl_dop_part),
      .sctl_dop_resp          (sctl_dop_resp),
      .sctl_dop_write         (sctl_dop_write),
      .sdat_dop_credit        (sdat_dop_credit),
      .sctl_fetch_valid       (sctl_fetch_valid),
      .sctl_fetch_mshr        (sctl_fetch_mshr),
      .sctl_fetch_tag         (sctl_fetch_tag),
      .sctl_fetch_loc         (sctl_fetch_loc),
      .sctl_fetch_install     (sctl_fetch_install),
      .sctl_fetch_fwd         (sctl_fetch_fwd),
      .sctl_fetch_port        (sctl_fetch_port),
      .sctl_fetch_token       (sctl_fetch_token),
      .sctl_fetch_merge       (sctl_fetch_merge),
      .sctl_fetch_part        (sctl_fetch_part),
      .sdat_mshr_done         (sdat_mshr_done),
      .sdat_mshr_done_idx     (sdat_mshr_done_idx),
      .sdat_mshr_done_resp    (sdat_mshr_done_resp),
      .sdat_wbt_credit        (sdat_wbt_credit),
      .sdat_wbt_valid         (sdat_wbt_valid),
      .sdat_wbt_tag           (sdat_wbt_tag),
      .sdat_poison_add        (1'b0),
      .sdat_poison_tag        (32'd0),
      .sdat_reloc_done        (sdat_reloc_done),
      .sdat_reloc_done_idx    (sdat_reloc_done_idx),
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
      .sctl_ev_hit_valid      (ev_hit_valid),
      .sctl_ev_hit_part       (ev_hit_part),
      .sctl_ev_miss_valid     (ev_miss_valid),
      .sctl_ev_miss_part      (ev_miss_part),
      .occ                    (occ),
      .sctl_ev_tecc_valid     (ev_ecc_valid),
      .sctl_ev_tecc_uncorr    (ev_ecc_uncorr),
      .sctl_ev_tecc_array     (ev_ecc_array),
      .sctl_ev_tecc_loc       (ev_ecc_loc),
      .sctl_ev_tecc_line_valid(ev_ecc_line_valid),
      .sctl_ev_tecc_line      (ev_ecc_line),
      .sctl_ev_tecc_syndrome  (ev_ecc_syndrome),
      .sctl_ev_poison_ovf     (ev_poison_ovf)
  );

  int errors = 0;
  task automatic fail(string msg);
    errors++;
    if (errors < 40) $error("[%0d] %s", cycle, msg);
  endtask

  // KEY CONTROL MODEL
  // A key goes to the next slot, the transition runs from the next cycle and
  // ends, with the epoch flip, once the slice reports its rows done.
  logic [127:0] slot_key[2];
  int transitions = 0;

  task automatic load_key(bit slot, logic [127:0] key);
    @(posedge clk);
    kc_key_valid <= 1'b1;
    kc_key_slot <= slot;
    kc_key <= key;
    slot_key[slot] = key;
    @(posedge clk);
    kc_key_valid <= 1'b0;
  endtask

  task automatic start_transition(logic [127:0] key);
    load_key(!kc_epoch, key);
    trans_start <= 1'b1;
    @(posedge clk);
    trans_start <= 1'b0;
  endtask

  // Every transition captures each row once.
  int captures_at_start = 0;

  // One process drives the transition flag, so that Verilator accepts it.
  always @(posedge clk) begin
    if (trans_start) begin
      kc_trans_active <= 1'b1;
    end else if (rst_n && kc_trans_active && sl_reloc_done) begin
      kc_trans_active <= 1'b0;
      kc_epoch <= !kc_epoch;
      transitions++;
      if (captures - captures_at_start != ROWS)
        fail($sformatf("transition ended after %0d row captures", captures - captures_at_start));
      captures_at_start = captures;
    end
  end

  // REFERENCE IMAGE
  // Lines never written hold a pattern of their own tag in memory.
  line_t ref_img[logic [31:0]];
  line_t mem[logic [31:0]];
  bit line_busy[logic [31:0]];
  line_t data[LOCS];

  function automatic line_t pattern(logic [31:0] tag);
    return {tag ^ 32'hA5A5_0003, tag ^ 32'h5A5A_0002, tag ^ 32'h0F0F_0001, tag ^ 32'hF0F0_0000};
  endfunction

  function automatic line_t mem_of(logic [31:0] tag);
    if (!mem.exists(tag)) mem[tag] = pattern(tag);
    return mem[tag];
  endfunction

  function automatic line_t ref_of(logic [31:0] tag);
    if (!ref_img.exists(tag)) ref_img[tag] = pattern(tag);
    return ref_img[tag];
  endfunction

  function automatic line_t merge(line_t old, line_t wd, logic [3:0] mask);
    line_t v = old;
    for (int w = 0; w < 4; w++) if (mask[w]) v[32*w+:32] = wd[32*w+:32];
    return v;
  endfunction

  // REQUESTS
  typedef struct {
    bit          write;
    bit          alloc;
    bit          full;
    logic [3:0]  part;
    logic [31:0] tag;
    logic [3:0]  mask;
    line_t       wdata;
    line_t       expected;
    int          wslot;
    longint      t_send;
  } req_t;

  req_t  outstanding       [int];
  int    free_keys         [  $];
  bit    wslot_used        [WD_LINES];
  line_t wslot_data        [WD_LINES];
  logic [3:0] wslot_mask   [WD_LINES];
  int    credits = REQ_DEPTH;
  int    completed = 0;
  int    sent = 0;
  int    send_percent = 90;

  function automatic int free_wslot();
    for (int s = 0; s < WD_LINES; s++) if (!wslot_used[s]) return s;
    return -1;
  endfunction

  task automatic complete(int key, string how);
    automatic req_t r;
    if (!outstanding.exists(key)) begin
      fail($sformatf("%s for unknown request %0d", how, key));
      return;
    end
    r = outstanding[key];
    if (r.write) ref_img[r.tag] = merge(ref_of(r.tag), r.wdata, r.mask);
    line_busy.delete(r.tag);
    outstanding.delete(key);
    free_keys.push_back(key);
    completed++;
  endtask

  task automatic check_read(int key, line_t v, string how);
    if (!outstanding.exists(key)) return;
    if (outstanding[key].write) return;
    if (v !== outstanding[key].expected)
      fail($sformatf("%s of %h returned %h, expected %h", how, outstanding[key].tag, v,
                     outstanding[key].expected));
  endtask

  // TRAFFIC
  logic [31:0] pool[$];
  int alloc_percent = 95;
  int write_percent = 40;
  bit traffic_on = 1'b0;
  int send_budget = -1;  // requests still to send, no limit when negative

  always @(posedge clk) begin
    xsl_req_valid <= 1'b0;
    if (rst_n && blk_init_done) begin
      credits = credits + int'(sl_req_credit);
      if (traffic_on && send_budget != 0 && credits > 0 && free_keys.size() > 0 &&
          pool.size() > 0 && $urandom_range(99) < send_percent) begin
        automatic req_t r;
        automatic int s = -1;
        automatic int key;
        r.tag = pool[$urandom_range(pool.size()-1)];
        r.write = $urandom_range(99) < write_percent;
        r.alloc = $urandom_range(99) < alloc_percent;
        r.full = r.write && ($urandom_range(2) == 0);
        r.mask = r.full ? 4'hF : 4'($urandom_range(14, 1));
        r.part = 4'($urandom_range(3));
        r.wdata = {$urandom, $urandom, $urandom, $urandom};
        if (r.write) s = free_wslot();
        if (!line_busy.exists(r.tag) && (!r.write || s >= 0)) begin
          key = free_keys.pop_front();
          r.wslot = r.write ? s : 0;
          r.expected = ref_of(r.tag);
          r.t_send = cycle;
          if (r.write) begin
            wslot_used[s] = 1'b1;
            wslot_data[s] = r.wdata;
            wslot_mask[s] = r.mask;
          end
          line_busy[r.tag] = 1'b1;
          outstanding[key] = r;
          credits--;
          sent++;
          if (send_budget > 0) send_budget--;
          xsl_req_valid <= 1'b1;
          xsl_req <= {r.tag, 7'(key & 127), 2'(key >> 7), r.part, r.alloc, 2'(r.write)};
          xsl_wfull <= r.full;
          sdat_in_wslot <= 5'(r.write ? s : 0);
        end
      end
    end
  end

  // DATA-SIDE MODEL
  // Data ops run in commit order, at most one per cycle. A fill runs after
  // every data op queued before its fetch. The model writes a move's
  // destination as soon as its source read issues and reports the release
  // some cycles later, so destination locks stay held for a while.
  typedef struct {
    logic [3:0]  kind;
    int          key;
    int          loc;
    int          loc2;
    int          trk;
    int          wslot;
    int          mshr;
    logic [31:0] tag;
    bit          dirty;
    bit          lock;
  } dop_t;

  typedef struct {
    int          mshr;
    int          key;
    logic [31:0] tag;
    int          loc;
    bit          install;
    bit          fwd;
    bit          merge;
    longint      t_ready;
    longint      seq;
  } fetch_t;

  typedef struct {
    int     trk;
    longint t_done;
  } release_t;

  dop_t       dopq           [$];
  fetch_t     fetches        [$];
  release_t   releases       [$];
  longint     dop_enq = 0;
  longint     dop_deq = 0;
  line_t      mshr_wdata     [MSHRS];
  logic [3:0] mshr_wmask     [MSHRS];
  line_t      swap_data      [16];
  logic [3:0] swap_mask      [16];
  bit         swap_open      [16];
  int         dest_pending   [int];
  bit         fill_pending   [int];
  longint     wbt_free_at    [WBTS];
  bit         wbt_issued     [WBTS];
  int         wbt_waiting    [$];
  int         pop_percent = 70;
  bit         fills_held = 1'b0;

  // TAG BIT FLIPS
  // With +flips=N one stored bit of a random tag word is flipped every N
  // cycles while traffic runs. Every op that reads it drops its decision,
  // repairs the word and goes round again. A flip not yet repaired is undone
  // before a walk.
  typedef struct {
    int          bank;
    int          row;
    logic [45:0] flipped;
    logic [45:0] orig;
  } flip_t;

  flip_t flips[$];
  int flip_period = 0;
  int ecc_events = 0;

  // COVERAGE COUNTS
  int swap_writes = 0;
  int swap_reads = 0;
  int swap_dirty = 0;
  int swap_evictions = 0;
  int line_holds = 0;
  int row_holds = 0;
  int loc_holds = 0;
  int captures = 0;
  int failed_moves = 0;
  int victims = 0;
  int last_mshr_behind = 0;

  always @(posedge clk) begin
    sdat_dop_credit <= 1'b0;
    sdat_mshr_done  <= 1'b0;
    sdat_wbt_credit <= 1'b0;
    sdat_reloc_done <= 1'b0;
    if (rst_n) begin
      if (dut.sctl_retry_push_s8 && dut.sctl_hold_kind_s8 == 3'd4) line_holds++;
      if (dut.sctl_retry_push_s8 && dut.sctl_hold_kind_s8 == 3'd5) loc_holds++;
      if (dut.sctl_retry_push_s8 && dut.sctl_hold_kind_s8 == 3'd6) row_holds++;
      if (dut.sctl_cap_commit_s8) captures++;
      if (dut.sctl_move_fail_s8) failed_moves++;
      // A miss at S7 takes the one free MSHR while a pass or relocation op
      // that took no MSHR credit sits at S8 with that MSHR as its pick.
      if (dut.sctl_v_s8 && !dut.u_decide.dc_held_mshr_q && dut.sctl_v_s7 &&
          dut.u_decide.lk_commit && dut.u_decide.lk_mshr_alloc &&
          $countones(~dut.mshr_valid) == 1 && !dut.mshr_valid[dut.sctl_mshr_idx_s8])
        last_mshr_behind++;
      if (ev_ecc_valid && (ev_ecc_uncorr || flip_period == 0))
        fail("tag ECC event that no injected error explains");
      ecc_events += int'(ev_ecc_valid);
      if (sl_loss) fail("loss flag raised without an error");

      // Arrivals.
      if (sctl_dop_valid) begin
        automatic dop_t d;
        d.kind = sctl_dop_kind;
        d.key = int'({sctl_dop_port, sctl_dop_token});
        d.loc = int'(sctl_dop_loc);
        d.loc2 = int'(sctl_dop_loc2);
        d.trk = int'(sctl_dop_trk);
        d.wslot = int'(sctl_dop_wslot);
        d.mshr = int'(sctl_dop_mshr);
        d.tag = sctl_dop_tag;
        d.dirty = sctl_dop_dirty;
        d.lock = (sctl_dop_kind == DOP_VICTIM_RD) || (sctl_dop_kind == DOP_WR_AROUND);
        if (d.kind == DOP_RD_ERR) fail($sformatf("error answer for %h without an error", d.tag));
        if (d.kind > DOP_SWAP_RD) fail($sformatf("unknown data-op kind %0d", d.kind));
        if (d.kind == DOP_SWAP_RD) begin
          if ((d.loc >> ROW_W) == (d.loc2 >> ROW_W))
            fail($sformatf("move of %h within bank %0d", d.tag, d.loc >> ROW_W));
          if (dest_pending.exists(d.loc2))
            fail($sformatf("move of %h to destination %h still being written", d.tag, d.loc2));
          if (fill_pending.exists(d.loc2))
            fail($sformatf("move of %h to location %h that a fill holds", d.tag, d.loc2));
          dest_pending[d.loc2] = d.trk;
          if (d.trk != (d.loc >> ROW_W))
            fail($sformatf("tracker %0d moves a line from bank %0d", d.trk, d.loc >> ROW_W));
        end
        if (d.kind == DOP_VICTIM_RD && dest_pending.exists(d.loc))
          fail($sformatf("victim read of %h at a destination still being written", d.tag));
        if (d.lock) begin
          automatic int t = -1;
          for (int i = WBTS - 1; i >= 0; i--) if (!sdat_wbt_valid[i]) t = i;
          if (t < 0) fail("no writeback tracker free at commit");
          else begin
            model_wbt_valid[t] <= 1'b1;
            model_wbt_tag[32*t+:32] <= d.tag;
            wbt_issued[t] = 1'b0;
            wbt_waiting.push_back(t);
          end
        end
        dopq.push_back(d);
        dop_enq++;
        if (dopq.size() > DOP_DEPTH) fail("data-op queue overflow");
      end
      if (sctl_fetch_valid) begin
        automatic fetch_t f;
        f.mshr = int'(sctl_fetch_mshr);
        f.key = int'({sctl_fetch_port, sctl_fetch_token});
        f.tag = sctl_fetch_tag;
        f.loc = int'(sctl_fetch_loc);
        f.install = sctl_fetch_install;
        f.fwd = sctl_fetch_fwd;
        f.merge = sctl_fetch_merge;
        f.t_ready = cycle + $urandom_range(60, 10);
        f.seq = dop_enq;
        if (f.install && dest_pending.exists(f.loc))
          fail($sformatf("fill of %h into a destination still being written", f.tag));
        if (f.install) fill_pending[f.loc] = 1'b1;
        fetches.push_back(f);
      end

      // One data op.
      if (dopq.size() > 0 && $urandom_range(99) < pop_percent) begin
        automatic dop_t d = dopq.pop_front();
        automatic line_t v;
        dop_deq++;
        sdat_dop_credit <= 1'b1;
        case (d.kind)
          DOP_RD_HIT: begin
            check_read(d.key, data[d.loc], "read hit");
            complete(d.key, "read hit");
          end
          DOP_WR_FULL, DOP_WR_MERGE: begin
            data[d.loc] = merge(data[d.loc], wslot_data[d.wslot], wslot_mask[d.wslot]);
            wslot_used[d.wslot] = 1'b0;
            complete(d.key, "write");
          end
          DOP_VICTIM_RD: begin
            mem[d.tag] = data[d.loc];
            victims++;
          end
          DOP_MSHR_LOAD: begin
            mshr_wdata[d.mshr] = wslot_data[d.wslot];
            mshr_wmask[d.mshr] = wslot_mask[d.wslot];
            wslot_used[d.wslot] = 1'b0;
          end
          DOP_WR_AROUND: begin
            mem[d.tag] = merge(mem_of(d.tag), wslot_data[d.wslot], wslot_mask[d.wslot]);
            wslot_used[d.wslot] = 1'b0;
            complete(d.key, "write-around");
          end
          DOP_SWAP_WR: begin
            if (!swap_open[d.trk]) begin
              swap_open[d.trk] = 1'b1;
              swap_mask[d.trk] = 4'd0;
            end
            swap_data[d.trk] = merge(swap_data[d.trk], wslot_data[d.wslot], wslot_mask[d.wslot]);
            swap_mask[d.trk] |= wslot_mask[d.wslot];
            wslot_used[d.wslot] = 1'b0;
            swap_writes++;
            complete(d.key, "swap write");
          end
          DOP_SWAP_RD: begin
            v = data[d.loc];
            if (swap_open[d.trk]) v = merge(v, swap_data[d.trk], swap_mask[d.trk]);
            if (!d.dirty && v !== mem_of(d.tag))
              fail($sformatf("clean move of %h carries data that memory does not hold", d.tag));
            data[d.loc2] = v;
            swap_open[d.trk] = 1'b0;
            swap_reads++;
            swap_dirty += int'(d.dirty);
            begin
              automatic release_t rl;
              rl.trk = d.trk;
              rl.t_done = cycle + $urandom_range(40, 2);
              releases.push_back(rl);
            end
          end
          default: ;
        endcase
        if (d.lock && wbt_waiting.size() > 0) begin
          automatic int t = wbt_waiting.pop_front();
          wbt_issued[t]  = 1'b1;
          wbt_free_at[t] = cycle + $urandom_range(40, 5);
        end
      end

      // One fill.
      for (int i = 0; i < fetches.size(); i++) begin
        if (!fills_held && fetches[i].t_ready <= cycle && dop_deq >= fetches[i].seq) begin
          automatic fetch_t f = fetches[i];
          automatic line_t v = mem_of(f.tag);
          if (f.merge) v = merge(v, mshr_wdata[f.mshr], mshr_wmask[f.mshr]);
          if (f.install) begin
            data[f.loc] = v;
            fill_pending.delete(f.loc);
          end
          if (f.fwd) check_read(f.key, v, "fill");
          complete(f.key, "fill");
          sdat_mshr_done <= 1'b1;
          sdat_mshr_done_idx <= 6'(f.mshr);
          sdat_mshr_done_resp <= 2'd0;
          fetches.delete(i);
          break;
        end
      end

      // One release.
      for (int i = 0; i < releases.size(); i++) begin
        if (releases[i].t_done <= cycle) begin
          automatic int trk = releases[i].trk;
          foreach (dest_pending[l]) if (dest_pending[l] == trk) dest_pending.delete(l);
          sdat_reloc_done <= 1'b1;
          sdat_reloc_done_idx <= 4'(trk);
          releases.delete(i);
          break;
        end
      end

      // Writeback tracker frees at B.
      for (int t = 0; t < WBTS; t++) begin
        if (model_wbt_valid[t] && wbt_issued[t] && wbt_free_at[t] <= cycle) begin
          model_wbt_valid[t] <= 1'b0;
          wbt_issued[t] = 1'b0;
          sdat_wbt_credit <= 1'b1;
          break;
        end
      end

      foreach (outstanding[k]) begin
        if (cycle - outstanding[k].t_send > WATCHDOG) begin
          fail($sformatf("request for %h waited past the watchdog", outstanding[k].tag));
          outstanding[k].t_send = cycle;
        end
      end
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

  // Flips land between clock edges, away from the array's own writes.
  always @(negedge clk) begin
    if (rst_n && traffic_on && flip_period > 0 && ($urandom_range(flip_period - 1) == 0)) begin
      automatic flip_t f;
      automatic int bit_index = $urandom_range(45);
      f.bank = $urandom_range(15);
      f.row = $urandom_range(ROWS - 1);
      f.orig = tag_mem_read(f.bank, f.row);
      f.flipped = f.orig ^ (46'd1 << bit_index);
      // One flip per word, so no word ever holds two.
      foreach (flips[i]) if (flips[i].bank == f.bank && flips[i].row == f.row) f.bank = -1;
      if (f.bank >= 0) begin
        tag_mem_write(f.bank, f.row, f.flipped);
        flips.push_back(f);
      end
    end
  end

  task automatic undo_flips();
    foreach (flips[i]) begin
      if (tag_mem_read(flips[i].bank, flips[i].row) === flips[i].flipped)
        tag_mem_write(flips[i].bank, flips[i].row, flips[i].orig);
    end
    flips.delete();
  endtask

  // IDLE AND RESIDENCY
  function automatic bit model_idle();
    return outstanding.size() == 0 && dopq.size() == 0 && fetches.size() == 0 &&
        releases.size() == 0 && sdat_wbt_valid == 0 && dut.mshr_valid == 0;
  endfunction

  task automatic wait_quiet(int limit = 200000);
    int n = 0;
    traffic_on = 1'b0;
    while (!(model_idle() && !sl_reloc_busy) && n < limit) begin
      @(posedge clk);
      n++;
    end
    repeat (30) @(posedge clk);
    if (n >= limit) fail("traffic and relocation did not go quiet");
  endtask

  // Every valid entry sits at its row under its epoch's key and the pointer,
  // once, with the data the reference image gives it.
  task automatic residency_walk(string when);
    int seen[logic [31:0]];
    int count[16];
    int ptr = int'(sl_reloc_ptr);
    bit cur = kc_epoch;
    undo_flips();
    for (int p = 0; p < 16; p++) count[p] = 0;
    if (!kc_trans_active && ptr != 0) fail($sformatf("%s: pointer %0d outside a transition", when, ptr));
    for (int b = 0; b < 16; b++) begin
      for (int r = 0; r < ROWS; r++) begin
        logic [45:0] w = tag_mem_read(b, r);
        logic [31:0] tag;
        bit e;
        int loc = (b << ROW_W) | r;
        if (!w[38]) continue;
        tag = w[31:0];
        e = w[36];
        count[w[35:32]]++;
        if (idf_row(slot_key[e], tag, b, ROWS) != r)
          fail($sformatf("%s: %h at bank %0d row %0d, its epoch %0d key gives row %0d", when, tag,
                         b, r, e, idf_row(slot_key[e], tag, b, ROWS)));
        if (!kc_trans_active && e != cur)
          fail($sformatf("%s: %h holds epoch %0d outside a transition", when, tag, e));
        if (kc_trans_active && e == cur && r < ptr)
          fail($sformatf("%s: %h of the old key below the pointer (row %0d, P %0d)", when, tag, r,
                         ptr));
        if (kc_trans_active && e != cur && idf_row(slot_key[cur], tag, b, ROWS) >= ptr)
          fail($sformatf("%s: %h of the new key in bank %0d whose old row %0d is not passed", when,
                         tag, b, idf_row(slot_key[cur], tag, b, ROWS)));
        if (seen.exists(tag))
          fail($sformatf("%s: %h resident twice (locations %h and %h)", when, tag, seen[tag], loc));
        seen[tag] = loc;
        if (data[loc] !== ref_of(tag))
          fail($sformatf("%s: %h holds %h, expected %h", when, tag, data[loc], ref_of(tag)));
        if (!w[37] && data[loc] !== mem_of(tag))
          fail($sformatf("%s: clean %h differs from memory", when, tag));
      end
    end
    foreach (pool[i]) begin
      if (!seen.exists(pool[i]) && mem_of(pool[i]) !== ref_of(pool[i]))
        fail($sformatf("%s: %h is not resident and memory lost its data", when, pool[i]));
    end
    for (int p = 0; p < 16; p++) begin
      if (int'(occ[15*p+:15]) != count[p])
        fail($sformatf("%s: partition %0d occupancy %0d, %0d lines resident", when, p,
                       occ[15*p+:15], count[p]));
    end
    $display("[%0d] %s: %0d lines resident, epoch %0d, P %0d", cycle, when, seen.size(), cur, ptr);
  endtask

  // SEQUENCES
  task automatic run_for(int requests);
    int target = sent + requests;
    traffic_on = 1'b1;
    while (sent < target) @(posedge clk);
  endtask

  task automatic rekey_under_traffic(logic [127:0] key, int period, int chunk);
    int start = transitions;
    cfg_reloc_period = 16'(period);
    start_transition(key);
    run_for(chunk);
    wait_quiet();
    if (kc_trans_active) residency_walk("mid-transition");
    while (transitions == start) run_for(200);
    wait_quiet();
    residency_walk("after the flip");
  endtask

  // The next key is taken in the cycle after the flip, the earliest that key
  // control allows, so the flag is low for one cycle only.
  task automatic rekey_back_to_back(logic [127:0] first, logic [127:0] second, int period,
                                    int chunk);
    int start = transitions;
    cfg_reloc_period = 16'(period);
    start_transition(first);
    traffic_on = 1'b1;
    @(posedge clk iff (kc_trans_active && sl_reloc_done));
    #1;
    kc_key_valid <= 1'b1;
    kc_key_slot <= !kc_epoch;
    kc_key <= second;
    slot_key[!kc_epoch] = second;
    @(posedge clk);
    #1;
    kc_key_valid <= 1'b0;
    trans_start <= 1'b1;
    @(posedge clk);
    #1;
    trans_start <= 1'b0;
    run_for(chunk);
    while (transitions == start + 1) run_for(200);
    wait_quiet();
    residency_walk("after two transitions back to back");
  endtask

  // FULL RETRY STRUCTURE
  // Writeback trackers that the model never frees hold all but one retry
  // entry, so demands share the last slot while relocation ops run between
  // them. A new entry must never land on a slot that is still valid.
  localparam int PARKED = RETRY_DEPTH - 1;
  localparam int GATES = 4;
  int          last_slot_pushes = 0;
  logic        other_at_s8 = 1'b0;
  logic [31:0] gate_tag[GATES];
  bit          gate_on = 1'b0;
  int          full_cycles = 0;

  // Each gate line is held by a tracker of its own whenever no request is
  // open on it, so a demand to it takes the last slot. The trackers let go
  // once that slot has been taken for a few cycles.
  always @(posedge clk) begin
    if (rst_n && gate_on) begin
      full_cycles = (int'(dut.u_core.retry_count) == RETRY_DEPTH) ? full_cycles + 1 : 0;
      for (int g = 0; g < GATES; g++) begin
        if (!line_busy.exists(gate_tag[g]) && !model_wbt_valid[WBTS-1-PARKED-g])
          gate_wbt_valid[WBTS-1-PARKED-g] <= 1'b1;
        else if (full_cycles > 8) gate_wbt_valid[WBTS-1-PARKED-g] <= 1'b0;
      end
    end else begin
      gate_wbt_valid <= '0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      other_at_s8 <= dut.sctl_v_s8 && !dut.u_decide.dc_demand_q &&
          !dut.u_decide.dc_replay_src_q;
      if (dut.sctl_retry_push_s8 && dut.sctl_retry_new_s8) begin
        if (dut.u_core.u_retry.retry_valid_q[dut.sctl_retry_slot_s8])
          fail($sformatf("new retry entry of %h written over valid slot %0d",
                         dut.sctl_req_s8[47:16], dut.sctl_retry_slot_s8));
        if (int'(dut.u_core.retry_count) == PARKED && other_at_s8) last_slot_pushes++;
      end
    end
  end

  task automatic run_retry_full();
    logic [31:0] parked[$];
    logic [31:0] saved_pool[$];
    int start;
    for (int i = 0; i < PARKED; i++) begin
      parked.push_back(32'h3000_0000 | 32'(i));
      park_wbt_valid[WBTS-1-i] <= 1'b1;
      park_wbt_tag[32*(WBTS-1-i)+:32] <= parked[i];
    end
    @(posedge clk);

    // park the reads
    saved_pool = pool;
    pool = parked;
    write_percent = 0;
    run_for(PARKED);
    traffic_on = 1'b0;
    start = int'(cycle);
    while (int'(dut.u_core.retry_count) != PARKED && int'(cycle) - start < 5000) @(posedge clk);
    if (int'(dut.u_core.retry_count) != PARKED)
      fail($sformatf("%0d retry entries parked, expected %0d", dut.u_core.retry_count, PARKED));

    // demands through the last slot while rows move
    pool = saved_pool[0:7];
    for (int g = 0; g < GATES; g++) begin
      gate_tag[g] = 32'h3100_0000 | 32'(g);
      park_wbt_tag[32*(WBTS-1-PARKED-g)+:32] <= gate_tag[g];
      repeat (3) pool.push_back(gate_tag[g]);
    end
    gate_on = 1'b1;
    write_percent = 60;
    cfg_reloc_period = 16'd1;
    start_transition({$urandom, $urandom, $urandom, $urandom});
    run_for(2000);

    // free the parked lines and let the transition finish
    traffic_on = 1'b0;
    gate_on = 1'b0;
    park_wbt_valid <= '0;
    while (transitions == 0) run_for(100);
    pool = saved_pool;
    wait_quiet();
    residency_walk("after the full retry structure");
    $display("new retry entries in the last slot behind another source %0d", last_slot_pushes);
    if (last_slot_pushes == 0)
      fail("no demand took the last retry slot behind an op of another source");
  endtask

  // MSHR SATURATION
  // Fills are held while non-allocating read misses of lines never cached
  // take all MSHRs but one. The last miss is sent while a row's destination
  // passes run ahead of demand, so it enters the pipeline right behind the
  // last pass, which took no MSHR credit.
  task automatic saturate_rounds(int rounds);
    logic [31:0] saved_pool[$] = pool;
    int start;
    int n;
    cfg_reloc_period = 16'd1;
    for (int round = 0; round < rounds; round++) begin
      start = transitions;
      pool.delete();
      for (int i = 0; i < 4 * MSHRS; i++)
        pool.push_back(32'h4000_0000 | (32'(round) << 16) | 32'(i));
      alloc_percent = 0;
      write_percent = 0;
      start_transition({$urandom, $urandom, $urandom, $urandom});
      fills_held  = 1'b1;
      send_budget = MSHRS - 1;
      traffic_on  = 1'b1;
      n = 0;
      while ($countones(dut.mshr_valid) != MSHRS - 1 && n < 5000) begin
        @(posedge clk);
        n++;
      end
      while (!(dut.reloc_req && !dut.reloc_capture && $countones(dut.u_reloc.trk_pend_q) > 2) &&
             n < 5000) begin
        @(posedge clk);
        n++;
      end
      repeat ($urandom_range(2)) @(posedge clk);
      send_budget = 1;
      while (dut.mshr_valid != {MSHRS{1'b1}} && n < 5000) begin
        @(posedge clk);
        n++;
      end
      if (n >= 5000) fail($sformatf("round %0d: held misses did not take every MSHR", round));
      repeat (20) @(posedge clk);
      fills_held = 1'b0;
      send_budget = -1;
      pool = saved_pool;
      alloc_percent = 95;
      write_percent = 40;
      while (transitions == start) run_for(50);
      wait_quiet();
    end
    residency_walk("after the saturating rounds");
  endtask

  initial begin
    int lines;
    int seed_lines;
    int rounds;
    for (int k = 0; k < 512; k++) free_keys.push_back(k);
    for (int l = 0; l < LOCS; l++) data[l] = 'x;
    if (!$value$plusargs("lines=%d", lines)) lines = 12 * ROWS;
    if (!$value$plusargs("flips=%d", flip_period)) flip_period = 0;
    if ($value$plusargs("hot=%d", seed_lines)) lines = seed_lines;
    for (int i = 0; i < lines; i++) pool.push_back($urandom() & 32'h3FFF_FFFF);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    load_key(1'b0, {$urandom, $urandom, $urandom, $urandom});
    wait (sl_init_done);
    @(posedge clk);
    blk_init_done <= 1'b1;

    run_for(3000);
    wait_quiet();
    residency_walk("warm");

    if (TEST == "retry_full") begin
      run_retry_full();
      if (errors == 0) $display("TEST PASSED sctl_reloc_retry_full");
      else $display("TEST FAILED sctl_reloc_retry_full with %0d errors", errors);
      $finish;
    end

    if ($value$plusargs("saturate=%d", rounds)) begin
      saturate_rounds(rounds);
      $display("transitions %0d, captures %0d, moves %0d, last MSHR behind a relocation op %0d",
               transitions, captures, swap_reads, last_mshr_behind);
      if (transitions != rounds) fail($sformatf("%0d transitions ended, expected %0d",
                                                transitions, rounds));
      if (last_mshr_behind == 0) fail("no miss took the last MSHR behind a relocation op");
      if (errors == 0) $display("TEST PASSED sctl_reloc_mshr_full");
      else $display("TEST FAILED sctl_reloc_mshr_full with %0d errors", errors);
      $finish;
    end

    // Each chunk stops short of the rows the transition owes, so one walk
    // runs with the pointer part way.
    rekey_under_traffic({$urandom, $urandom, $urandom, $urandom}, 8, 3 * ROWS);
    rekey_under_traffic({$urandom, $urandom, $urandom, $urandom}, 1, ROWS / 2);
    rekey_under_traffic({$urandom, $urandom, $urandom, $urandom}, 0, ROWS / 4);
    rekey_back_to_back({$urandom, $urandom, $urandom, $urandom},
                       {$urandom, $urandom, $urandom, $urandom}, 1, ROWS / 2);

    // A hot set keeps requests on lines while they move.
    pool = pool[0:31];
    write_percent = 60;
    rekey_under_traffic({$urandom, $urandom, $urandom, $urandom}, 4, ROWS);
    rekey_under_traffic({$urandom, $urandom, $urandom, $urandom}, 2, ROWS / 2);

    $display("transitions %0d, captures %0d, moves %0d (dirty %0d), failed passes %0d",
             transitions, captures, swap_reads, swap_dirty, failed_moves);
    $display("swap writes %0d, tracker line holds %0d, location holds %0d, row holds %0d",
             swap_writes, line_holds, loc_holds, row_holds);
    $display("requests %0d, victims %0d, tag ECC events %0d", completed, victims, ecc_events);
    if (flip_period > 0 && ecc_events == 0) fail("no injected tag error was found");
    if (transitions != 7) fail($sformatf("%0d transitions ended, expected 7", transitions));
    if (captures != 7 * ROWS) fail($sformatf("%0d rows captured, expected %0d", captures, 7 * ROWS));
    if (swap_reads == 0) fail("no line was moved");
    if (swap_writes == 0) fail("no write met a line in motion");
    if (line_holds == 0) fail("no read waited for a line in motion");
    if (errors == 0) $display("TEST PASSED sctl_reloc");
    else $display("TEST FAILED sctl_reloc with %0d errors", errors);
    $finish;
  end

  initial begin
    #(400_000_000);
    fail("simulation time limit");
    $display("TEST FAILED sctl_reloc with %0d errors", errors);
    $finish;
  end

endmodule

module tb_sctl_reloc;
  tb_sctl_reloc_harness #(.ROWS(64)) u_harness ();
endmodule

module tb_sctl_reloc_tiny;
  tb_sctl_reloc_harness #(.ROWS(16)) u_harness ();
endmodule

module tb_sctl_reloc_retry_full;
  tb_sctl_reloc_harness #(
      .ROWS(64),
      .TEST("retry_full")
  ) u_harness ();
endmodule
