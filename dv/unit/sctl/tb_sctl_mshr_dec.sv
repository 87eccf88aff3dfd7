// MSHR and victim data-entry testbench for the decoupled build, with its own model of both.
module tb_sctl_mshr_dec;

  localparam int MSHRS = 64;
  localparam int WBTS = 64;
  localparam int ROW_W = 6;
  localparam int DENT_W = 10;
  localparam int ENTRIES = 1 << DENT_W;
  localparam int CYCLES = 30000;
  localparam int S8_DELAY = 7;  // cycles from a pass take to its S8
  localparam logic [2:0] PASS_INVAL = 3'd0;
  localparam logic [2:0] PASS_EVICT = 3'd1;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT SIGNALS
  logic                    mshr_alloc_valid = 1'b0;
  logic [             5:0] mshr_alloc_idx = '0;
  logic [            31:0] mshr_alloc_line = '0;
  logic [             4:0] mshr_alloc_bank = '0;
  logic [       ROW_W-1:0] mshr_alloc_row = '0;
  logic                    mshr_alloc_install = 1'b0;
  logic [      DENT_W-1:0] mshr_alloc_dent = '0;
  logic                    mshr_alloc_evict = 1'b0;
  logic [            53:0] mshr_alloc_op = '0;
  logic                    mshr_pass_release = 1'b0;
  logic [             5:0] mshr_pass_idx_s8 = '0;
  logic                    mshr_pass_again = 1'b0;
  logic                    mshr_evict_done = 1'b0;
  logic                    mshr_evict_redraw = 1'b0;
  logic [      DENT_W-1:0] mshr_redraw_dent = '0;
  logic                    sdat_mshr_done = 1'b0;
  logic [             5:0] sdat_mshr_done_idx = '0;
  logic [             1:0] sdat_mshr_done_resp = '0;
  logic                    mshr_pass_req;
  logic [             5:0] mshr_pass_idx;
  logic [            31:0] mshr_pass_line;
  logic [             2:0] mshr_pass_sub;
  logic [      DENT_W-1:0] mshr_pass_dent;
  logic [            14:0] mshr_pass_aux;
  logic [            47:0] mshr_pass_reqw;
  logic [             4:0] mshr_pass_wslot;
  logic                    mshr_pass_wfull;
  logic                    mshr_pass_take = 1'b0;
  logic [     2*ROW_W-1:0] mshr_cmp_rows_s6 = '0;
  logic [       MSHRS-1:0] mshr_line_match_s7;
  logic [       MSHRS-1:0] mshr_loc_match_s7;
  logic [            23:0] mshr_loc_lock_s7;
  logic                    mshr_free_any;
  logic [             5:0] mshr_free_idx;
  logic                    mshr_row_busy;
  logic [       MSHRS-1:0] mshr_valid;
  logic [     MSHRS*2-1:0] mshr_gen;
  logic [             1:0] mshr_release_count;
  logic [       MSHRS-1:0] mshr_dent_lock;
  logic [       MSHRS-1:0] mshr_evict_pending;
  logic [MSHRS*DENT_W-1:0] mshr_dent;

  logic                    wbt_dlock_set = 1'b0;
  logic [      DENT_W-1:0] wbt_dlock_dent = '0;
  logic                    wbt_dlock_issue = 1'b0;
  logic [        WBTS-1:0] wbt_match_s7;
  logic [      WBTS*2-1:0] wbt_gen;
  logic [        WBTS-1:0] wbt_dent_lock;
  logic [ WBTS*DENT_W-1:0] wbt_dent;

  bslc_sctl_mshr #(
      .BUILD (1),
      .MSHRS (MSHRS),
      .ROW_W (ROW_W),
      .DENT_W(DENT_W)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mshr_alloc_valid    (mshr_alloc_valid),
      .mshr_alloc_idx      (mshr_alloc_idx),
      .mshr_alloc_line     (mshr_alloc_line),
      .mshr_alloc_way      (4'd0),
      .mshr_alloc_row      (mshr_alloc_row),
      .mshr_alloc_install  (mshr_alloc_install),
      .mshr_pass_release   (mshr_pass_release),
      .mshr_pass_idx_s8    (mshr_pass_idx_s8),
      .mshr_pass_again     (mshr_pass_again),
      .mshr_alloc_bank     (mshr_alloc_bank),
      .mshr_alloc_dent     (mshr_alloc_dent),
      .mshr_alloc_evict    (mshr_alloc_evict),
      .mshr_alloc_op       (mshr_alloc_op),
      .mshr_evict_done     (mshr_evict_done),
      .mshr_evict_redraw   (mshr_evict_redraw),
      .mshr_redraw_dent    (mshr_redraw_dent),
      .sdat_mshr_done      (sdat_mshr_done),
      .sdat_mshr_done_idx  (sdat_mshr_done_idx),
      .sdat_mshr_done_resp (sdat_mshr_done_resp),
      .mshr_pass_req       (mshr_pass_req),
      .mshr_pass_idx       (mshr_pass_idx),
      .mshr_pass_line      (mshr_pass_line),
      .mshr_pass_sub       (mshr_pass_sub),
      .mshr_pass_dent      (mshr_pass_dent),
      .mshr_pass_aux       (mshr_pass_aux),
      .mshr_pass_reqw      (mshr_pass_reqw),
      .mshr_pass_wslot     (mshr_pass_wslot),
      .mshr_pass_wfull     (mshr_pass_wfull),
      .mshr_pass_take      (mshr_pass_take),
      .mshr_cmp_tag_s6     (32'd0),
      .mshr_cmp_rows_s6    (mshr_cmp_rows_s6),
      .mshr_line_match_s7  (mshr_line_match_s7),
      .mshr_loc_match_s7   (mshr_loc_match_s7),
      .mshr_loc_lock_s7    (mshr_loc_lock_s7),
      .mshr_pick_excl_valid(1'b0),
      .mshr_pick_excl_idx  (6'd0),
      .mshr_free_any       (mshr_free_any),
      .mshr_free_idx       (mshr_free_idx),
      .mshr_probe_row      ('0),
      .mshr_row_busy       (mshr_row_busy),
      .mshr_valid          (mshr_valid),
      .mshr_gen            (mshr_gen),
      .mshr_release_count  (mshr_release_count),
      .mshr_dent_lock      (mshr_dent_lock),
      .mshr_evict_pending  (mshr_evict_pending),
      .mshr_dent           (mshr_dent)
  );

  bslc_sctl_wbt #(
      .BUILD (1),
      .WBTS  (WBTS),
      .DENT_W(DENT_W)
  ) u_wbt (
      .clk            (clk),
      .rst_n          (rst_n),
      .sdat_wbt_valid ('0),
      .sdat_wbt_tag   ('0),
      .wbt_cmp_tag_s6 (32'd0),
      .wbt_match_s7   (wbt_match_s7),
      .wbt_gen        (wbt_gen),
      .wbt_dlock_set  (wbt_dlock_set),
      .wbt_dlock_dent (wbt_dlock_dent),
      .wbt_dlock_issue(wbt_dlock_issue),
      .wbt_dent_lock  (wbt_dent_lock),
      .wbt_dent       (wbt_dent)
  );

  // MODEL
  typedef struct {
    bit          valid;
    bit          install;
    bit          evict_req;   // an evict pass is to be issued
    bit          evict_pend;  // the evict pass has not committed
    bit          inval_req;   // a failed fill waits for its invalidate pass
    bit          in_flight;   // a pass of this MSHR is between S0 and S8
    bit          fetching;    // the fill is out, a done will come
    int          dent;
    bit          skew;
    int          way;
    int          row;
    logic [53:0] op;
  } mshr_t;

  mshr_t         m_q                  [MSHRS];
  bit            pick_valid = 1'b0;  // pass offered to S0, picked a cycle ahead
  int            pick_idx = 0;
  int            s8_idx               [    $];  // passes on their way to S8
  longint        s8_due               [    $];
  int            ring                 [    $];  // victim data entries in commit order
  int            errors = 0;
  int            evicts = 0;
  int            redraws = 0;
  int            seq_redraws = 0;
  int            agains = 0;
  int            invals = 0;
  int            loc_checks = 0;
  bit            loc_exp_valid = 1'b0;
  logic   [23:0] loc_exp;
  logic   [23:0] loc_next;

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

  function automatic bit dent_used(int d);
    for (int i = 0; i < MSHRS; i++)
    if (m_q[i].valid && m_q[i].install && m_q[i].dent == d) return 1;
    return 0;
  endfunction

  function automatic bit loc_used(bit skew, int way, int row);
    for (int i = 0; i < MSHRS; i++)
    if (m_q[i].valid && m_q[i].install && m_q[i].skew == skew && m_q[i].way == way &&
        m_q[i].row == row)
      return 1;
    return 0;
  endfunction

  function automatic int free_dent();
    int d;
    do d = $urandom_range(ENTRIES - 1, 0); while (dent_used(d));
    return d;
  endfunction

  // The next pick is the lowest request other than the current pick. It
  // replaces the current pick when that is taken or when there is none.
  function automatic int next_pick();
    int next = -1;
    for (int i = MSHRS - 1; i >= 0; i--)
    if ((m_q[i].inval_req || m_q[i].evict_req) && !(pick_valid && i == pick_idx)) next = i;
    return next;
  endfunction

  // EXPECTED OUTPUTS OF THE CURRENT STATE
  task automatic check_outputs();
    int want = pick_valid ? pick_idx : -1;
    if (want >= 0 && !(m_q[want].inval_req || m_q[want].evict_req))
      fail($sformatf("pass of MSHR %0d offered without a request", want));
    if (mshr_pass_req !== (want >= 0)) fail($sformatf("pass request %0b", mshr_pass_req));
    if (want >= 0 && mshr_pass_req) begin
      if (mshr_pass_idx !== want)
        fail($sformatf("pass of MSHR %0d, expected %0d", mshr_pass_idx, want));
      else begin
        if (mshr_pass_sub !== (m_q[want].inval_req ? PASS_INVAL : PASS_EVICT))
          fail($sformatf("pass kind %0d of MSHR %0d", mshr_pass_sub, want));
        if (mshr_pass_dent !== m_q[want].dent) fail("pass data entry");
        if (mshr_pass_aux !== {m_q[want].skew, 4'(m_q[want].way), 10'(m_q[want].row)})
          fail($sformatf("pass location %h", mshr_pass_aux));
        if ({mshr_pass_wfull, mshr_pass_wslot, mshr_pass_reqw} !== m_q[want].op)
          fail("pass request fields");
      end
    end
    for (int i = 0; i < MSHRS; i++) begin
      if (mshr_valid[i] !== m_q[i].valid) fail($sformatf("MSHR %0d valid %0b", i, mshr_valid[i]));
      if (mshr_dent_lock[i] !== (m_q[i].valid && m_q[i].install))
        fail($sformatf("MSHR %0d data-entry lock %0b", i, mshr_dent_lock[i]));
      if (mshr_evict_pending[i] !== (m_q[i].valid && m_q[i].evict_pend))
        fail($sformatf("MSHR %0d evict pending %0b", i, mshr_evict_pending[i]));
      if (mshr_dent_lock[i] && mshr_dent[DENT_W*i+:DENT_W] !== m_q[i].dent)
        fail($sformatf(
             "MSHR %0d data entry %0d, expected %0d", i, mshr_dent[DENT_W*i+:DENT_W], m_q[i].dent));
    end
    begin
      int held[$];
      int want_set[$] = ring;
      for (int j = 0; j < WBTS; j++)
      if (wbt_dent_lock[j]) held.push_back(wbt_dent[DENT_W*j+:DENT_W]);
      held.sort();
      want_set.sort();
      if (held != want_set) fail($sformatf("victim entries %p, expected %p", held, want_set));
    end
    if (loc_exp_valid) begin
      loc_checks++;
      if (mshr_loc_lock_s7 !== loc_exp)
        fail($sformatf("location locks %h, expected %h", mshr_loc_lock_s7, loc_exp));
    end
  endtask

  // STIMULUS AND MODEL STEP OF ONE CYCLE
  task automatic step();
    int want = -1;
    int a = -1;
    mshr_alloc_valid = 1'b0;
    mshr_pass_take = 1'b0;
    mshr_pass_release = 1'b0;
    mshr_pass_again = 1'b0;
    mshr_evict_done = 1'b0;
    mshr_evict_redraw = 1'b0;
    sdat_mshr_done = 1'b0;
    wbt_dlock_set = 1'b0;
    wbt_dlock_issue = 1'b0;

    // Location locks of the rows seen this cycle, checked in the next one.
    mshr_cmp_rows_s6 = {ROW_W'($urandom), ROW_W'($urandom)};
    loc_next = '0;
    for (int i = 0; i < MSHRS; i++) begin
      if (m_q[i].valid && m_q[i].install &&
          mshr_cmp_rows_s6[ROW_W*m_q[i].skew+:ROW_W] == m_q[i].row)
        loc_next[12*m_q[i].skew+m_q[i].way] = 1'b1;
    end

    // S0 take
    if (pick_valid) want = pick_idx;
    if (want >= 0 && $urandom_range(2, 0) != 0) begin
      mshr_pass_take = 1'b1;
    end

    // S8 of a pass
    if (s8_due.size() > 0 && cycle >= s8_due[0]) begin
      int p = s8_idx.pop_front();
      void'(s8_due.pop_front());
      mshr_pass_idx_s8 = p;
      if (m_q[p].evict_pend) begin
        int roll = $urandom_range(9, 0);
        evicts++;
        if (roll < 2) begin
          mshr_pass_again = 1'b1;
          agains++;
        end else if (roll < 3) begin
          mshr_evict_redraw = 1'b1;
          mshr_redraw_dent  = free_dent();
          redraws++;
          // A sequential new entry has no owner, so the pass also commits.
          if ($urandom_range(2, 0) == 0) begin
            mshr_evict_done = 1'b1;
            if (m_q[p].op[53]) mshr_pass_release = 1'b1;
            seq_redraws++;
          end
        end else begin
          mshr_evict_done = 1'b1;
          if (roll < 6) begin
            wbt_dlock_set  = 1'b1;
            wbt_dlock_dent = m_q[p].dent;
          end
          if (m_q[p].op[53]) mshr_pass_release = 1'b1;
        end
      end else begin
        invals++;
        if ($urandom_range(4, 0) == 0) mshr_pass_again = 1'b1;
        else mshr_pass_release = 1'b1;
      end
    end

    // Fill completion of an MSHR whose fetch is out
    for (int k = 0; k < 4; k++) begin
      int i = $urandom_range(MSHRS - 1, 0);
      if (m_q[i].valid && m_q[i].fetching && $urandom_range(
              7, 0
          ) == 0 && !(mshr_pass_idx_s8 == i && (mshr_evict_done || mshr_pass_release))) begin
        sdat_mshr_done = 1'b1;
        sdat_mshr_done_idx = i;
        sdat_mshr_done_resp = ($urandom_range(5, 0) == 0) ? 2'd2 : 2'd0;
        break;
      end
    end

    // Allocation at S8 of a free MSHR
    if ($urandom_range(2, 0) == 0) begin
      int i = $urandom_range(MSHRS - 1, 0);
      if (!m_q[i].valid && !(sdat_mshr_done && sdat_mshr_done_idx == i)) begin
        bit skew;
        int way, row;
        do begin
          skew = $urandom_range(1, 0);
          way  = $urandom_range(11, 0);
          row  = $urandom_range((1 << ROW_W) - 1, 0);
        end while (loc_used(
            skew, way, row
        ));
        a                  = i;
        mshr_alloc_valid   = 1'b1;
        mshr_alloc_idx     = i;
        mshr_alloc_line    = $urandom;
        mshr_alloc_bank    = 12 * skew + way;
        mshr_alloc_row     = row;
        mshr_alloc_install = 1'b1;
        mshr_alloc_dent    = free_dent();
        if (mshr_evict_redraw)
          while (mshr_alloc_dent == mshr_redraw_dent) mshr_alloc_dent = free_dent();
        mshr_alloc_evict = ($urandom_range(3, 0) != 0);
        mshr_alloc_op    = {$urandom, $urandom};
      end
    end

    // Victim read retire, oldest first
    if (ring.size() > 0 && $urandom_range(3, 0) == 0) wbt_dlock_issue = 1'b1;
    if (ring.size() >= WBTS - 1) wbt_dlock_set = 1'b0;

    #1;
    check_outputs();
    loc_exp = loc_next;
    loc_exp_valid = 1'b1;

    // MODEL UPDATE AT THE EDGE
    if (mshr_pass_take || !pick_valid) begin
      int next = next_pick();
      pick_valid = (next >= 0);
      pick_idx   = pick_valid ? next : 0;
    end
    if (mshr_pass_take) begin
      m_q[want].inval_req = 1'b0;
      m_q[want].evict_req = 1'b0;
      m_q[want].in_flight = 1'b1;
      s8_idx.push_back(want);
      s8_due.push_back(cycle + S8_DELAY);
    end
    if (mshr_pass_again || mshr_evict_redraw || mshr_evict_done || mshr_pass_release) begin
      int p = mshr_pass_idx_s8;
      m_q[p].in_flight = 1'b0;
      if (mshr_pass_again) begin
        if (m_q[p].evict_pend) m_q[p].evict_req = 1'b1;
        else m_q[p].inval_req = 1'b1;
      end
      if (mshr_evict_redraw) begin
        m_q[p].dent = mshr_redraw_dent;
        m_q[p].evict_req = !mshr_evict_done;
      end
      if (mshr_evict_done) begin
        m_q[p].evict_pend = 1'b0;
        m_q[p].fetching   = !m_q[p].op[53];
      end
      if (mshr_pass_release) m_q[p].valid = 1'b0;
    end
    if (sdat_mshr_done) begin
      int i = sdat_mshr_done_idx;
      m_q[i].fetching = 1'b0;
      if (sdat_mshr_done_resp != 2'd0 && m_q[i].install) m_q[i].inval_req = 1'b1;
      else m_q[i].valid = 1'b0;
    end
    if (a >= 0) begin
      m_q[a].valid      = 1'b1;
      m_q[a].install    = 1'b1;
      m_q[a].evict_req  = mshr_alloc_evict;
      m_q[a].evict_pend = mshr_alloc_evict;
      m_q[a].inval_req  = 1'b0;
      m_q[a].in_flight  = 1'b0;
      m_q[a].fetching   = !mshr_alloc_evict;
      m_q[a].dent       = mshr_alloc_dent;
      m_q[a].skew       = mshr_alloc_bank >= 12;
      m_q[a].way        = mshr_alloc_bank % 12;
      m_q[a].row        = mshr_alloc_row;
      m_q[a].op         = mshr_alloc_op;
    end
    if (wbt_dlock_issue) void'(ring.pop_front());
    if (wbt_dlock_set) ring.push_back(wbt_dlock_dent);
  endtask

  // MAIN
  initial begin
    string test_name;
    repeat (2) @(posedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < CYCLES && errors < 20; c++) begin
      @(negedge clk);
      step();
    end
    $display(
        "evict passes %0d (again %0d, redraw %0d, %0d of them sequential), invalidate passes %0d, lock checks %0d",
        evicts, agains, redraws, seq_redraws, invals, loc_checks);
    if (evicts == 0 || redraws == 0 || seq_redraws == 0 || agains == 0 || invals == 0)
      fail("a case was never reached");
    if (!$value$plusargs("name=%s", test_name)) test_name = "sctl_mshr_dec";
    if (errors == 0) $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
