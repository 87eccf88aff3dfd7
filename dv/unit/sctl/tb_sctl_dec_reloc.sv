// Decoupled relocation engine testbench with a model of rows, trackers, owed passes and pointer.
module tb_sctl_dec_reloc_harness #(
    parameter int    ROWS  = 16,
    parameter int    MSHRS = 64,
    parameter string NAME  = "sctl_dec_reloc"
) ();

  localparam int ROW_W = $clog2(ROWS);
  localparam int DENT_W = $clog2(16 * ROWS);
  localparam int ENTRIES = 16 * ROWS;
  localparam int BANKS = 24;
  localparam int WAYS = 12;
  localparam int TE_W = 53;
  localparam int STAGES = 8;  // S0 to S8
  localparam int WAIT = 20;
  localparam int WATCHDOG = 20000;

  localparam int TE_PART_LSB = 32;
  localparam int TE_EPOCH_BIT = 36;
  localparam int TE_DIRTY_BIT = 37;
  localparam int TE_VALID_BIT = 38;
  localparam int TE_FPTR_LSB = 39;

  typedef enum int {
    OP_NONE,
    OP_CAPTURE,
    OP_MOVE,
    OP_DEMAND
  } op_kind_t;

  typedef enum int {
    ACT_NONE,
    ACT_MOTION_WR,
    ACT_ALLOC,
    ACT_REDRAW
  } act_t;

  typedef struct {
    op_kind_t              kind;
    int                    trk;
    bit                    retry;     // capture: tag error, goes again
    bit                    fail;      // move: no candidate
    bit                    abandon;   // capture: expected drop
    bit [MSHRS-1:0]        blockers;
    logic [BANKS-1:0]      vec;
    logic [BANKS*TE_W-1:0] ent;
    act_t                  act;
    int                    idx;
    logic [DENT_W-1:0]     dent;
  } op_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;
  task automatic fail(string msg);
    errors++;
    if (errors < 40) $error("[%0d] %s", cycle, msg);
  endtask

  // DUT SIGNALS
  logic                    kc_trans_active = 1'b0;
  logic                    kc_trans_now = 1'b0;
  logic [            15:0] cfg_reloc_period = 16'd4;
  logic                    take_demand;
  logic                    mnt_reloc_pause = 1'b0;
  logic                    reloc_paused;
  logic                    reloc_req;
  logic                    reloc_overdue;
  logic                    reloc_capture;
  logic [             4:0] reloc_trk;
  logic [            31:0] reloc_tag;
  logic [             3:0] reloc_part;
  logic [       ROW_W-1:0] reloc_row;
  logic [      DENT_W-1:0] reloc_dent;
  logic [            14:0] reloc_aux;
  logic                    reloc_take;
  logic [       ROW_W-1:0] reloc_probe_row;
  logic                    mshr_row_busy = 1'b0;
  logic [       MSHRS-1:0] mshr_evict_pending = '0;
  logic [MSHRS*DENT_W-1:0] mshr_dent = '0;
  logic                    cap_abandon_s8;
  logic                    cap_commit_s8;
  logic                    cap_retry_s8;
  logic [            23:0] cap_vec_s8;
  logic [       24*53-1:0] cap_entry_s8;
  logic                    move_commit_s8;
  logic                    move_fail_s8;
  logic [             4:0] move_trk_s8;
  logic                    motion_wr_s8;
  logic [             4:0] motion_wr_trk_s8;
  logic [            31:0] cmp_tag_s6 = '0;
  logic [     2*ROW_W-1:0] cmp_rows_s6 = '0;
  logic [            23:0] trk_line_match_s7;
  logic [            23:0] trk_loc_match_s7;
  logic [            23:0] trk_loc_lock_s7;
  logic [            23:0] stop_vec_s7;
  logic [            10:0] stop_row_s7;
  logic [            23:0] trk_dirty;
  logic [       ROW_W-1:0] cap_row;
  logic [            23:0] trk_busy;
  logic [            23:0] trk_line_lock;
  logic [            47:0] trk_gen;
  logic [            23:0] trk_dent_lock;
  logic [   24*DENT_W-1:0] trk_dent;
  logic [            10:0] reloc_ptr;
  logic [            10:0] reloc_ptr_next;
  logic                    sl_reloc_done;
  logic                    sl_reloc_busy;

  bslc_sctl_dec_reloc #(
      .ROWS  (ROWS),
      .ROW_W (ROW_W),
      .MSHRS (MSHRS),
      .DENT_W(DENT_W)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .kc_trans_active   (kc_trans_active),
      .kc_trans_now      (kc_trans_now),
      .cfg_reloc_period  (cfg_reloc_period),
      .take_demand       (take_demand),
      .mnt_reloc_pause   (mnt_reloc_pause),
      .reloc_paused      (reloc_paused),
      .reloc_req         (reloc_req),
      .reloc_overdue     (reloc_overdue),
      .reloc_capture     (reloc_capture),
      .reloc_trk         (reloc_trk),
      .reloc_tag         (reloc_tag),
      .reloc_part        (reloc_part),
      .reloc_row         (reloc_row),
      .reloc_dent        (reloc_dent),
      .reloc_aux         (reloc_aux),
      .reloc_take        (reloc_take),
      .reloc_probe_row   (reloc_probe_row),
      .mshr_row_busy     (mshr_row_busy),
      .mshr_evict_pending(mshr_evict_pending),
      .cap_abandon_s8    (cap_abandon_s8),
      .cap_commit_s8     (cap_commit_s8),
      .cap_retry_s8      (cap_retry_s8),
      .cap_vec_s8        (cap_vec_s8),
      .cap_entry_s8      (cap_entry_s8),
      .move_commit_s8    (move_commit_s8),
      .move_fail_s8      (move_fail_s8),
      .move_trk_s8       (move_trk_s8),
      .motion_wr_s8      (motion_wr_s8),
      .motion_wr_trk_s8  (motion_wr_trk_s8),
      .cmp_tag_s6        (cmp_tag_s6),
      .cmp_rows_s6       (cmp_rows_s6),
      .trk_line_match_s7 (trk_line_match_s7),
      .trk_loc_match_s7  (trk_loc_match_s7),
      .trk_loc_lock_s7   (trk_loc_lock_s7),
      .stop_vec_s7       (stop_vec_s7),
      .stop_row_s7       (stop_row_s7),
      .trk_dirty         (trk_dirty),
      .cap_row           (cap_row),
      .trk_busy          (trk_busy),
      .trk_line_lock     (trk_line_lock),
      .trk_gen           (trk_gen),
      .trk_dent_lock     (trk_dent_lock),
      .trk_dent          (trk_dent),
      .reloc_ptr         (reloc_ptr),
      .reloc_ptr_next    (reloc_ptr_next),
      .sl_reloc_done     (sl_reloc_done),
      .sl_reloc_busy     (sl_reloc_busy)
  );

  // TAG ROWS
  // Every valid entry has a data entry of its own, so the forward pointers
  // of the model are one to one, as in the design.
  logic [TE_W-1:0] tags[BANKS][ROWS];
  bit epoch = 1'b0;

  function automatic logic [TE_W-1:0] make_entry(bit valid, bit ep, bit dirty, logic [3:0] part,
                                                 logic [31:0] tag, logic [DENT_W-1:0] dent);
    logic [TE_W-1:0] e = '0;
    e[31:0] = tag;
    e[TE_PART_LSB+:4] = part;
    e[TE_EPOCH_BIT] = ep;
    e[TE_DIRTY_BIT] = dirty;
    e[TE_VALID_BIT] = valid;
    e[TE_FPTR_LSB+:DENT_W] = dent;
    return e;
  endfunction

  task automatic fill_rows(int valid_percent);
    int order[$];
    for (int d = 0; d < ENTRIES; d++) order.push_back(d);
    order.shuffle();
    for (int b = 0; b < BANKS; b++) begin
      for (int r = 0; r < ROWS; r++) begin
        tags[b][r] = make_entry(1'b0, epoch, 1'b0, 4'd0, $urandom, DENT_W'($urandom));
        if (order.size() > 0 && $urandom_range(99) < valid_percent) begin
          // A few valid entries already sit under the new key and are not captured.
          automatic bit entry_epoch = ($urandom_range(9) == 0) ? !epoch : epoch;
          automatic bit dirty = $urandom_range(1);
          automatic logic [3:0] part = 4'($urandom_range(15));
          tags[b][r] =
              make_entry(1'b1, entry_epoch, dirty, part, $urandom, DENT_W'(order.pop_front()));
        end
      end
    end
  endtask

  function automatic bit captured(logic [TE_W-1:0] e);
    return e[TE_VALID_BIT] && (e[TE_EPOCH_BIT] == epoch);
  endfunction

  // MODEL STATE
  int model_ptr = 0;
  int model_debt = 0;
  int model_access = 0;
  bit model_busy[BANKS];
  bit model_pend[BANKS];
  bit model_dirty[BANKS];
  logic [1:0] model_gen[BANKS];
  logic [31:0] model_tag[BANKS];
  logic [3:0] model_part[BANKS];
  logic [DENT_W-1:0] model_dent[BANKS];
  int model_cap_row = 0;
  bit capture_in_flight = 1'b0;
  bit [MSHRS-1:0] blockers = '0;
  longint last_wait_start = 0;  // stop rise, pointer step or dropped capture
  bit model_stop = 1'b0;
  bit pause_seen = 1'b0;  // the pause input one cycle back
  bit exp_paused_q = 1'b0;
  int captured_entries = 0;

  op_t stage[1:STAGES];
  bit mshr_pend_m[MSHRS];
  logic [DENT_W-1:0] mshr_dent_m[MSHRS];

  // COUNTS
  int transitions = 0;
  int captures = 0;
  int drops = 0;
  int drops_alloc = 0;
  int drops_redraw = 0;
  int held_not_captured = 0;
  int retries = 0;
  int moves = 0;
  int move_fails = 0;
  int motion_writes = 0;
  int dirty_moves = 0;
  int overdue_cycles = 0;
  int pauses = 0;
  int pauses_mid_row = 0;
  int paused_cycles = 0;
  int pause_owed = 0;  // accesses that took the debt past two rows under a pause
  int line_matches = 0;
  int loc_matches = 0;
  int stop_hits = 0;
  int row_busy_cycles = 0;
  int demand_percent = 70;
  int grant_percent = 50;
  int target_percent = 30;
  int evict_clear_percent = 6;

  // KNOBS FOR THE NEXT CYCLE
  logic demand_avail = 1'b0;
  logic grant_knob = 1'b0;

  // S0 ARBITRATION
  // Overdue relocation goes ahead of demand, otherwise it takes the slots
  // that demand leaves and some of the others.
  assign reloc_take  = rst_n && reloc_req && (reloc_overdue || !demand_avail || grant_knob);
  assign take_demand = rst_n && demand_avail && !reloc_take;

  // S8 DRIVE
  // The commit is also raised for a dropped capture, and so with the retry
  // when a capture is both dropped and retried.
  always_comb begin
    cap_commit_s8 = (stage[8].kind == OP_CAPTURE) && (!stage[8].retry || stage[8].abandon);
    cap_abandon_s8 = (stage[8].kind == OP_CAPTURE) && stage[8].abandon;
    cap_retry_s8 = (stage[8].kind == OP_CAPTURE) && stage[8].retry;
    cap_vec_s8 = stage[8].vec;
    cap_entry_s8 = stage[8].ent;
    move_commit_s8 = (stage[8].kind == OP_MOVE) && !stage[8].fail;
    move_fail_s8 = (stage[8].kind == OP_MOVE) && stage[8].fail;
    move_trk_s8 = 5'(stage[8].trk);
    motion_wr_s8 = (stage[8].kind == OP_DEMAND) && (stage[8].act == ACT_MOTION_WR);
    motion_wr_trk_s8 = 5'(stage[8].trk);
  end

  function automatic op_t empty_op();
    op_t o;
    o.kind = OP_NONE;
    o.trk = 0;
    o.retry = 1'b0;
    o.fail = 1'b0;
    o.abandon = 1'b0;
    o.blockers = '0;
    o.vec = '0;
    o.ent = '0;
    o.act = ACT_NONE;
    o.idx = 0;
    o.dent = '0;
    return o;
  endfunction

  function automatic bit any_busy();
    for (int t = 0; t < BANKS; t++) if (model_busy[t]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit any_pend();
    for (int t = 0; t < BANKS; t++) if (model_pend[t]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit dent_in_motion(logic [DENT_W-1:0] d);
    for (int t = 0; t < BANKS; t++) if (model_busy[t] && model_dent[t] == d) return 1'b1;
    return 1'b0;
  endfunction

  // A data entry that an MSHR may draw: not held by a tracker or another MSHR.
  // Some draws aim at the row the engine will capture next.
  function automatic logic [DENT_W-1:0] draw_entry(int row);
    logic [DENT_W-1:0] d;
    for (int k = 0; k < 20; k++) begin
      bit held = 1'b0;
      if (row >= 0 && $urandom_range(99) < target_percent)
        d = tags[$urandom_range(BANKS-1)][row][TE_FPTR_LSB+:DENT_W];
      else d = DENT_W'($urandom_range(ENTRIES - 1));
      for (int m = 0; m < MSHRS; m++) if (mshr_pend_m[m] && mshr_dent_m[m] == d) held = 1'b1;
      if (!held && !dent_in_motion(d)) return d;
    end
    return d;
  endfunction

  function automatic int free_mshr();
    int start = $urandom_range(MSHRS - 1);
    for (int k = 0; k < MSHRS; k++) if (!mshr_pend_m[(start+k)%MSHRS]) return (start + k) % MSHRS;
    return -1;
  endfunction

  function automatic int busy_mshr();
    int start = $urandom_range(MSHRS - 1);
    for (int k = 0; k < MSHRS; k++) if (mshr_pend_m[(start+k)%MSHRS]) return (start + k) % MSHRS;
    return -1;
  endfunction


  // EXPECTED LOCK COMPARE, one cycle behind its inputs
  logic [23:0] exp_line_q = '0;
  logic [23:0] exp_loc_q = '0;
  logic [23:0] exp_stop_q = '0;
  logic [10:0] exp_stop_row_q = '0;

  // TRANSITION CONTROL
  bit run_transitions = 1'b0;
  bit reset_now = 1'b0;
  int resets_left = 0;
  int resets_done = 0;
  int lost_at_reset = 0;
  int captures_at_start = 0;
  bit long_period = 1'b0;
  bit ending = 1'b0;
  longint trans_start = 0;
  int idle_left = 0;
  int pause_left = 0;
  int row_busy_left = 0;

  // MODEL AND CHECKS
  // Values read here are those of the cycle that is ending. Checks come
  // first, then the commit of the op at S8, the debt, the S0 take, the
  // evict passes, the shift of the pipeline and the next cycle's stimulus.
  always @(posedge clk) begin
    if (rst_n) begin
      automatic op_t s8 = stage[8];
      automatic op_t s7 = stage[7];
      automatic op_t enter7;
      automatic op_t enter8;
      automatic op_t enter1 = empty_op();
      automatic bit step = 1'b0;
      automatic bit drop = 1'b0;
      automatic bit hold;
      automatic bit stop_now = model_stop;
      automatic logic [MSHRS-1:0] pend_vec;
      automatic logic [MSHRS*DENT_W-1:0] dent_vec;

      // STATE CHECKS
      if (int'(reloc_ptr) != model_ptr)
        fail($sformatf("pointer %0d, model %0d", reloc_ptr, model_ptr));
      if (reloc_overdue !== (model_debt > 1))
        fail($sformatf("overdue %0b with a debt of %0d rows", reloc_overdue, model_debt));
      if (reloc_overdue && reloc_req) overdue_cycles++;
      for (int t = 0; t < BANKS; t++) begin
        if (trk_busy[t] !== model_busy[t])
          fail($sformatf("tracker %0d busy %0b, model %0b", t, trk_busy[t], model_busy[t]));
        if (trk_line_lock[t] !== model_busy[t] || trk_dent_lock[t] !== model_busy[t])
          fail($sformatf(
               "tracker %0d locks %0b %0b, model %0b",
               t,
               trk_line_lock[t],
               trk_dent_lock[t],
               model_busy[t]
               ));
        if (model_busy[t] && trk_dent[DENT_W*t+:DENT_W] !== model_dent[t])
          fail($sformatf(
               "tracker %0d data entry %0h, model %0h", t, trk_dent[DENT_W*t+:DENT_W], model_dent[t]
               ));
        if (trk_gen[2*t+:2] !== model_gen[t])
          fail($sformatf("tracker %0d generation %0d, model %0d", t, trk_gen[2*t+:2], model_gen[t]
               ));
        if (model_busy[t] && trk_dirty[t] !== model_dirty[t])
          fail($sformatf("tracker %0d dirty %0b, model %0b", t, trk_dirty[t], model_dirty[t]));
      end
      if (any_busy() && int'(cap_row) != model_cap_row)
        fail($sformatf("captured row %0d, model %0d", cap_row, model_cap_row));
      if (model_ptr < ROWS && int'(reloc_probe_row) != model_ptr)
        fail($sformatf("probe row %0d with the pointer at %0d", reloc_probe_row, model_ptr));
      if (any_pend() && !(reloc_req && !reloc_capture))
        fail("a tracker owes a destination pass and none is requested");
      if (trk_line_match_s7 !== exp_line_q || trk_loc_match_s7 !== exp_loc_q ||
          trk_loc_lock_s7 !== exp_loc_q)
        fail($sformatf(
             "lock compare line %h loc %h lock %h, model %h %h",
             trk_line_match_s7,
             trk_loc_match_s7,
             trk_loc_lock_s7,
             exp_line_q,
             exp_loc_q
             ));
      if (stop_vec_s7 !== exp_stop_q || stop_row_s7 !== exp_stop_row_q)
        fail($sformatf(
             "stop %h at row %0d, model %h at %0d",
             stop_vec_s7,
             stop_row_s7,
             exp_stop_q,
             exp_stop_row_q
             ));
      line_matches += $countones(trk_line_match_s7);
      loc_matches += $countones(trk_loc_match_s7);
      stop_hits += $countones(stop_vec_s7);
      if (reloc_paused !== exp_paused_q)
        fail($sformatf("paused %0b, model %0b", reloc_paused, exp_paused_q));
      if (reloc_paused && kc_trans_active) paused_cycles++;
      if (sl_reloc_done && !(model_ptr == ROWS && !any_busy() && !capture_in_flight))
        fail($sformatf("done with the pointer at %0d", model_ptr));
      if (sl_reloc_busy && !kc_trans_active && !any_busy())
        fail("relocation busy outside a transition");

      // Once every condition has held past the wait, the capture is asked for.
      if (kc_trans_active && stop_now && !capture_in_flight && !any_busy() && blockers == '0 &&
          !pause_seen && !mshr_row_busy && (cycle - last_wait_start > WAIT + 2) &&
          !(reloc_req && reloc_capture))
        fail($sformatf("row %0d is owed and ready but no capture is requested", model_ptr));

      // EXPECTED LOCK COMPARE AND PAUSE, from this cycle's state
      for (int t = 0; t < BANKS; t++) begin
        exp_line_q[t] = model_busy[t] && (model_tag[t] == cmp_tag_s6);
        exp_loc_q[t] = model_busy[t] && (int'(cmp_rows_s6[ROW_W*(t/WAYS)+:ROW_W]) == model_cap_row);
        exp_stop_q[t] = stop_now && (int'(cmp_rows_s6[ROW_W*(t/WAYS)+:ROW_W]) == model_ptr % ROWS);
      end
      exp_stop_row_q = 11'(model_ptr);
      exp_paused_q = pause_seen && !capture_in_flight && !any_busy();
      hold = pause_seen && !capture_in_flight;

      // COMMIT AT S8
      case (s8.kind)
        OP_CAPTURE: begin
          capture_in_flight = 1'b0;
          if (s8.retry) begin
            retries++;
          end else if (s8.abandon) begin
            drop = 1'b1;
            drops++;
          end else begin
            step = 1'b1;
            captures++;
            model_cap_row = model_ptr;
            for (int t = 0; t < BANKS; t++) begin
              if (s8.vec[t]) begin
                captured_entries++;
                model_busy[t]  = 1'b1;
                model_gen[t]   = model_gen[t] + 2'd1;
                model_pend[t]  = 1'b1;
                model_dirty[t] = s8.ent[TE_W*t+TE_DIRTY_BIT];
                model_tag[t]   = s8.ent[TE_W*t+:32];
                model_part[t]  = s8.ent[TE_W*t+TE_PART_LSB+:4];
                model_dent[t]  = s8.ent[TE_W*t+TE_FPTR_LSB+:DENT_W];
              end
            end
          end
        end
        OP_MOVE: begin
          if (s8.fail) begin
            move_fails++;
            model_pend[s8.trk] = 1'b1;
          end else begin
            moves++;
            if (model_dirty[s8.trk]) dirty_moves++;
            model_busy[s8.trk] = 1'b0;
            tags[s8.trk][model_cap_row][TE_VALID_BIT] = 1'b0;
          end
        end
        OP_DEMAND: begin
          if (s8.act == ACT_MOTION_WR) begin
            motion_writes++;
            model_dirty[s8.trk] = 1'b1;
          end else if (s8.act == ACT_ALLOC || s8.act == ACT_REDRAW) begin
            mshr_pend_m[s8.idx] = 1'b1;
            mshr_dent_m[s8.idx] = s8.dent;
          end
        end
        default: ;
      endcase

      // ACCESS DEBT
      // One row per RELOC_PERIOD demand accesses (0 acts as 1), never more
      // than ROWS rows owed at once, also while paused.
      if (!kc_trans_active) begin
        model_debt   = 0;
        model_access = 0;
        model_ptr    = 0;
      end else begin
        if (take_demand) begin
          model_access++;
          if (model_access >= ((cfg_reloc_period == 0) ? 1 : int'(cfg_reloc_period))) begin
            model_access = 0;
            if (model_debt != ROWS) model_debt++;
            if (pause_seen && model_debt > 2) pause_owed++;
          end
        end
        if (step) begin
          model_debt--;
          model_ptr++;
        end
      end

      // S0 TAKE
      if (reloc_take) begin
        if (reloc_capture) begin
          if (!stop_now || model_ptr >= ROWS)
            fail($sformatf("capture of row %0d while none is owed", model_ptr));
          if (capture_in_flight || any_busy()) fail("capture while a capture or a tracker is busy");
          if (blockers != '0)
            fail($sformatf(
                 "capture reissued while MSHRs %h still owe the passes owed at its drop", blockers
                 ));
          if (pause_seen) fail("capture started while paused");
          if (mshr_row_busy) fail("capture while an MSHR holds a location in the row");
          if (cycle - last_wait_start < WAIT)
            fail($sformatf("capture %0d cycles after the wait began", cycle - last_wait_start));
          if (int'(reloc_row) != model_ptr)
            fail($sformatf("capture of row %0d with the pointer at %0d", reloc_row, model_ptr));
          enter1.kind = OP_CAPTURE;
          capture_in_flight = 1'b1;
        end else begin
          automatic int t = int'(reloc_trk);
          if (t >= BANKS || !model_pend[t]) begin
            fail($sformatf("destination pass for tracker %0d, which owes none", t));
          end else begin
            if (reloc_tag !== model_tag[t] || reloc_part !== model_part[t] ||
                reloc_dent !== model_dent[t] || int'(reloc_row) != model_cap_row)
              fail($sformatf(
                   "pass of tracker %0d carries %h/%0h/%0h row %0d",
                   t,
                   reloc_tag,
                   reloc_part,
                   reloc_dent,
                   reloc_row
                   ));
            if (reloc_aux !== {1'(t / WAYS), 4'(t % WAYS), 10'(model_cap_row)})
              fail($sformatf("pass of tracker %0d has source %h", t, reloc_aux));
            model_pend[t] = 1'b0;
          end
          enter1.kind = OP_MOVE;
          enter1.trk  = t;
        end
      end else if (take_demand) begin
        enter1.kind = OP_DEMAND;
      end

      // EVICT PASSES
      // A dropped capture waits until every evict pass owed at the drop has
      // committed. Owed passes commit at random, never in the cycle their
      // MSHR is set.
      for (int m = 0; m < MSHRS; m++) if (!mshr_evict_pending[m]) blockers[m] = 1'b0;
      if (drop) blockers = mshr_evict_pending;
      for (int m = 0; m < MSHRS; m++) begin
        automatic
        bit
        set_now = (s8.kind == OP_DEMAND) && (s8.idx == m) &&
            (s8.act == ACT_ALLOC || s8.act == ACT_REDRAW);
        if (mshr_pend_m[m] && !set_now && $urandom_range(99) < evict_clear_percent)
          mshr_pend_m[m] = 1'b0;
      end

      // WAIT AND STOP FOR THE NEXT CYCLE
      // A row is owed while the debt is nonzero and rows are left. While
      // paused with no capture in flight the stop is dropped.
      if (step || drop || !stop_now) last_wait_start = cycle + 1;
      model_stop = kc_trans_active && (model_ptr != ROWS) && (model_debt != 0) && !hold;

      // LE-4 CHECK OF THE CAPTURE AT S7
      // A captured entry is held when an MSHR in the table owes an evict pass
      // for its data entry, or the op at S8 is setting one for it.
      enter8 = s7;
      if (s7.kind == OP_CAPTURE) begin
        for (int b = 0; b < BANKS; b++) begin
          automatic logic [DENT_W-1:0] d = s7.ent[TE_W*b+TE_FPTR_LSB+:DENT_W];
          automatic bit held = 1'b0;
          for (int m = 0; m < MSHRS; m++) begin
            if (mshr_evict_pending[m] && mshr_dent[DENT_W*m+:DENT_W] == d) begin
              held = 1'b1;
              if (s7.vec[b]) enter8.blockers[m] = 1'b1;
            end
          end
          if (s8.kind == OP_DEMAND && (s8.act == ACT_ALLOC || s8.act == ACT_REDRAW) &&
              s8.dent == d) begin
            held = 1'b1;
            if (s7.vec[b]) begin
              enter8.blockers[s8.idx] = 1'b1;
              if (s8.act == ACT_ALLOC) drops_alloc++;
              else drops_redraw++;
            end
          end
          if (held && !s7.vec[b]) held_not_captured++;
        end
        enter8.abandon = (enter8.blockers != '0);
        enter8.retry   = ($urandom_range(99) < 8);
      end else if (s7.kind == OP_MOVE) begin
        enter8.fail = ($urandom_range(99) < 20);
      end else if (s7.kind == OP_DEMAND) begin
        // Draws aim at the owed row, most of all when the capture is one behind.
        automatic int kind = $urandom_range(99);
        automatic int aim = (stage[6].kind == OP_CAPTURE) ? 3 : 1;
        automatic int row = (model_stop && model_ptr < ROWS) ? model_ptr : -1;
        automatic int busy_list[$];
        for (int t = 0; t < BANKS; t++) if (model_busy[t]) busy_list.push_back(t);
        if (kind < 15 && busy_list.size() > 0) begin
          enter8.act = ACT_MOTION_WR;
          enter8.trk = busy_list[$urandom_range(busy_list.size()-1)];
        end else if (kind < 50) begin
          automatic int m = free_mshr();
          if (m >= 0) begin
            enter8.act  = ACT_ALLOC;
            enter8.idx  = m;
            enter8.dent = draw_entry(row);
            if (aim > 1 && row >= 0 && $urandom_range(1)) enter8.dent = draw_entry(row);
          end
        end else if (kind < 50 + 8 * aim) begin
          automatic int m = busy_mshr();
          if (m >= 0) begin
            enter8.act  = ACT_REDRAW;
            enter8.idx  = m;
            enter8.dent = draw_entry(row);
          end
        end
      end

      // The capture reads its row at S5, so its entries are known from S7.
      enter7 = stage[6];
      if (enter7.kind == OP_CAPTURE) begin
        for (int b = 0; b < BANKS; b++) begin
          enter7.ent[TE_W*b+:TE_W] = tags[b][model_ptr%ROWS];
          enter7.vec[b] = captured(tags[b][model_ptr%ROWS]);
        end
      end

      stage[1] <= enter1;
      for (int k = 2; k <= 6; k++) stage[k] <= stage[k-1];
      stage[7] <= enter7;
      stage[8] <= enter8;

      for (int m = 0; m < MSHRS; m++) begin
        pend_vec[m] = mshr_pend_m[m];
        dent_vec[DENT_W*m+:DENT_W] = mshr_dent_m[m];
      end
      mshr_evict_pending <= pend_vec;
      mshr_dent <= dent_vec;

      // TRANSITIONS
      if (kc_trans_now && sl_reloc_done && !ending) begin
        ending = 1'b1;
        kc_trans_now <= 1'b0;
      end else if (ending) begin
        ending = 1'b0;
        kc_trans_active <= 1'b0;
        transitions++;
        if (captures - captures_at_start != ROWS)
          fail($sformatf("transition ended after %0d row captures", captures - captures_at_start));
        epoch = !epoch;
        idle_left = $urandom_range(40, 5);
      end else if (!kc_trans_now && !kc_trans_active && run_transitions) begin
        if (idle_left > 0) begin
          idle_left--;
        end else if (!capture_in_flight && !any_busy()) begin
          fill_rows($urandom_range(90, 40));
          // Short periods let the debt grow under a pause, long ones keep it small.
          long_period = $urandom_range(1);
          cfg_reloc_period <= long_period ? 16'($urandom_range(24, 8)) : 16'($urandom_range(4));
          demand_percent = $urandom_range(100, 30);
          grant_percent  = $urandom_range(80, 10);
          kc_trans_now <= 1'b1;
          trans_start = cycle;
          captures_at_start = captures;
        end
      end else if (kc_trans_now && !kc_trans_active) begin
        kc_trans_active <= 1'b1;
      end
      if (kc_trans_active && cycle - trans_start > WATCHDOG) begin
        fail($sformatf("transition %0d stuck at row %0d", transitions, model_ptr));
        $display("TEST FAILED %s with %0d errors", NAME, errors);
        $finish;
      end

      // A reset under traffic, part way through a transition
      if (resets_left > 0 && kc_trans_active && !ending && model_ptr >= ROWS / 3 && $urandom_range(
              199
          ) == 0) begin
        resets_left--;
        reset_now = 1'b1;
      end

      // PAUSE AND MSHR ROW STIMULUS
      pause_seen = mnt_reloc_pause;
      if (pause_left > 0) begin
        pause_left--;
        if (pause_left == 0) mnt_reloc_pause <= 1'b0;
      end else if (kc_trans_active && $urandom_range(399) == 0) begin
        pause_left = $urandom_range(150, 20);
        mnt_reloc_pause <= 1'b1;
        pauses++;
        if (capture_in_flight || any_busy()) pauses_mid_row++;
      end
      if (row_busy_left > 0) begin
        row_busy_left--;
        if (row_busy_left == 0) mshr_row_busy <= 1'b0;
      end else if ($urandom_range(99) < 2) begin
        row_busy_left = $urandom_range(8, 1);
        mshr_row_busy <= 1'b1;
        row_busy_cycles += row_busy_left;
      end

      // NEXT CYCLE'S KNOBS AND COMPARE INPUTS
      demand_avail <= ($urandom_range(99) < demand_percent);
      grant_knob   <= ($urandom_range(99) < grant_percent);
      begin
        automatic int busy_list[$];
        automatic logic [31:0] tag = $urandom;
        automatic logic [2*ROW_W-1:0] rows;
        for (int t = 0; t < BANKS; t++) if (model_busy[t]) busy_list.push_back(t);
        if (busy_list.size() > 0 && $urandom_range(99) < 40)
          tag = model_tag[busy_list[$urandom_range(busy_list.size()-1)]];
        for (int k = 0; k < 2; k++) begin
          automatic int pick = $urandom_range(99);
          if (pick < 35) rows[ROW_W*k+:ROW_W] = ROW_W'(model_cap_row);
          else if (pick < 70) rows[ROW_W*k+:ROW_W] = ROW_W'(model_ptr);
          else rows[ROW_W*k+:ROW_W] = ROW_W'($urandom);
        end
        cmp_tag_s6  <= tag;
        cmp_rows_s6 <= rows;
      end
    end else begin
      // RESET
      // The transition ends and every holder is freed, as the block's reset
      // does. Lines caught in motion are counted as not moved.
      for (int t = 0; t < BANKS; t++) begin
        if (model_busy[t]) lost_at_reset++;
        model_busy[t]  = 1'b0;
        model_pend[t]  = 1'b0;
        model_dirty[t] = 1'b0;
        model_gen[t]   = 2'd0;
      end
      for (int m = 0; m < MSHRS; m++) mshr_pend_m[m] = 1'b0;
      for (int k = 1; k <= STAGES; k++) stage[k] <= empty_op();
      model_ptr = 0;
      model_debt = 0;
      model_access = 0;
      model_cap_row = 0;
      model_stop = 1'b0;
      capture_in_flight = 1'b0;
      blockers = '0;
      pause_seen = 1'b0;
      exp_paused_q = 1'b0;
      exp_line_q = '0;
      exp_loc_q = '0;
      exp_stop_q = '0;
      exp_stop_row_q = '0;
      last_wait_start = cycle + 1;
      ending = 1'b0;
      pause_left = 0;
      idle_left = 5;
      kc_trans_now <= 1'b0;
      kc_trans_active <= 1'b0;
      mnt_reloc_pause <= 1'b0;
      mshr_evict_pending <= '0;
      mshr_dent <= '0;
    end
  end

  // The reset is held for three cycles.
  always @(posedge clk) begin
    if (reset_now) begin
      reset_now = 1'b0;
      resets_done++;
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
    end
  end

  // TEST
  int rounds;
  int resets_wanted;

  initial begin
    for (int k = 1; k <= STAGES; k++) stage[k] = empty_op();
    for (int m = 0; m < MSHRS; m++) begin
      mshr_pend_m[m] = 1'b0;
      mshr_dent_m[m] = '0;
    end
    for (int t = 0; t < BANKS; t++) begin
      model_busy[t]  = 1'b0;
      model_pend[t]  = 1'b0;
      model_dirty[t] = 1'b0;
      model_gen[t]   = 2'd0;
      model_tag[t]   = '0;
      model_part[t]  = '0;
      model_dent[t]  = '0;
    end
    if (!$value$plusargs("transitions=%d", rounds)) rounds = 8;
    if (!$value$plusargs("resets=%d", resets_left)) resets_left = 0;
    resets_wanted = resets_left;
    fill_rows(70);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    run_transitions = 1'b1;
    wait (transitions == rounds);
    run_transitions = 1'b0;
    repeat (20) @(posedge clk);

    $display("resets under traffic %0d, lines cut off in motion %0d", resets_done, lost_at_reset);
    $display("transitions %0d, rows captured %0d, entries captured %0d, moves %0d (dirty %0d)",
             transitions, captures, captured_entries, moves, dirty_moves);
    $display("dropped captures %0d (behind a draw at S8 %0d, behind a redraw %0d)", drops,
             drops_alloc, drops_redraw);
    $display("held entries not captured %0d", held_not_captured);
    $display("capture retries %0d, failed passes %0d, writes in motion %0d, overdue cycles %0d",
             retries, move_fails, motion_writes, overdue_cycles);
    $display("pauses %0d (mid-row %0d, paused cycles %0d, accesses owing past two rows %0d)", pauses,
             pauses_mid_row, paused_cycles, pause_owed);
    $display("line matches %0d, location matches %0d, stops %0d", line_matches, loc_matches,
             stop_hits);
    if (transitions != rounds)
      fail($sformatf("%0d transitions ended, expected %0d", transitions, rounds));
    if (resets_wanted == 0 && captures != rounds * ROWS)
      fail($sformatf("%0d rows captured, expected %0d", captures, rounds * ROWS));
    if (moves + lost_at_reset != captured_entries)
      fail($sformatf(
           "%0d moves and %0d lines cut off by reset for %0d captured entries",
           moves,
           lost_at_reset,
           captured_entries
           ));
    if (resets_done != resets_wanted)
      fail($sformatf("%0d resets under traffic, expected %0d", resets_done, resets_wanted));
    if (drops == 0) fail("no capture was dropped");
    if (drops_alloc == 0) fail("no capture was dropped behind a draw at S8");
    if (drops_redraw == 0) fail("no capture was dropped behind a redraw at S8");
    if (held_not_captured == 0) fail("no held entry was left out of a capture");
    if (retries == 0) fail("no capture was retried");
    if (move_fails == 0) fail("no destination pass failed");
    if (motion_writes == 0 || dirty_moves == 0) fail("no write met a line in motion");
    if (overdue_cycles == 0) fail("relocation was never overdue");
    if (pauses_mid_row == 0 || paused_cycles == 0)
      fail("no pause was raised in the middle of a row");
    if (pause_owed == 0) fail("the debt never passed two rows under a pause");
    if (line_matches == 0 || loc_matches == 0 || stop_hits == 0)
      fail("a lock compare never matched");
    if (errors == 0) $display("TEST PASSED %s", NAME);
    else $display("TEST FAILED %s with %0d errors", NAME, errors);
    $finish;
  end

endmodule

module tb_sctl_dec_reloc;
  tb_sctl_dec_reloc_harness #(
      .ROWS (16),
      .MSHRS(64),
      .NAME ("sctl_dec_reloc")
  ) u_harness ();
endmodule

module tb_sctl_dec_reloc_rows64;
  tb_sctl_dec_reloc_harness #(
      .ROWS (64),
      .MSHRS(16),
      .NAME ("sctl_dec_reloc_rows64")
  ) u_harness ();
endmodule
