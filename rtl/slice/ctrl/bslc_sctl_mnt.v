// Maintenance engine of one slice: address and array walks, clean locks and completion.
module bslc_sctl_mnt #(
    parameter SLICE = 0,
    parameter ROWS  = 1024,
    parameter ROW_W = 10,
    parameter BANKS = 16,
    parameter BANK_W = 4,
    parameter WBTS = 64
) (
    input clk,
    input rst_n,

    // operation from the block sequencer
    input        mnt_valid,
    input [ 1:0] mnt_op,
    input [ 1:0] mnt_scope,
    input [ 3:0] mnt_part,
    input [33:0] mnt_lo,
    input [33:0] mnt_hi,

    // op request to S0
    output             mnt_req,
    output [      2:0] mnt_kind,
    output [     31:0] mnt_tag,
    output [ROW_W-1:0] mnt_row,
    output [ BANK_W-1:0] mnt_bank,
    output             mnt_data,    // the op may queue a writeback
    input              mnt_take,

    // S8 result
    input             res_valid,
    input             res_again,
    input [      2:0] res_kind,
    input [     31:0] res_tag,
    input [ BANK_W-1:0] res_bank,
    input [  BANKS-1:0] res_pend,
    input             res_wb,
    input             res_lock,
    input [ BANK_W-1:0] res_lock_bank,
    input [ROW_W-1:0] res_lock_row,
    input [     31:0] res_lock_tag,

    // writebacks of maintenance leaving their trackers
    input        wb_done,
    input        wb_keep,
    input [31:0] wb_tag,
    input        wb_drop,

    // busy writeback trackers of the data side
    input [WBTS-1:0] wbt_busy,

    // relocation
    output mnt_reloc_pause,
    input  reloc_paused,

    // operation fields for the S7 decision
    output [ 1:0] cur_op,
    output [ 1:0] cur_scope,
    output [ 3:0] cur_part,
    output [33:0] cur_lo,
    output [33:0] cur_hi,

    // clean locks
    input  [BANKS*ROW_W-1:0] cmp_rows_s6,
    output [    BANKS-1:0] mnt_loc_lock_s7,
    input  [   ROW_W-1:0] probe_row,
    output                mnt_row_busy,

    // poisoned-line table
    input  [    7:0] poison_valid,
    input  [8*32-1:0] poison_tag,
    input  [    7:0] poison_added,
    input  [    7:0] poison_hit,
    output           poison_sweep,
    output [    7:0] poison_sweep_vec,

    output sl_mnt_done
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_sctl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam QUEUE = SCTL_MNT_QUEUE;
  localparam LOCKS = SCTL_MNT_LOCKS;
  localparam CNT_W = 6;
  localparam LOCK_W = $clog2(LOCKS + 1);
  localparam [31:0] LAST_ROW_WORD = ROWS - 1;
  localparam [ROW_W-1:0] LAST_ROW = LAST_ROW_WORD[ROW_W-1:0];
  localparam [31:0] WALK_GROUPS = SCTL_MNT_WALK_GROUPS;
  localparam [CNT_W-1:0] QUEUE_ROOM = QUEUE;
  localparam [CNT_W-1:0] QUEUE_HALF = QUEUE / 2;
  localparam [LOCK_W-1:0] LOCK_ROOM = LOCKS;

  // STATES
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SETUP = 3'd1;
  localparam [2:0] ST_ADDR = 3'd2;
  localparam [2:0] ST_PAUSE = 3'd3;
  localparam [2:0] ST_ROWS = 3'd4;
  localparam [2:0] ST_SWEEP = 3'd5;
  localparam [2:0] ST_DRAIN = 3'd6;
  localparam [2:0] ST_WAIT = 3'd7;

  integer i;

  // The line address of a tag in this slice folds back into its two low bits.
  function [33:0] line_of;
    input [31:0] tag;
    reg [1:0] low;
    integer k;
    begin
      low = SLICE[1:0];
      for (k = 0; k < 16; k = k + 1) begin
        low = low ^ tag[2*k+:2];
      end
      line_of = {tag, low};
    end
  endfunction

  // OPERATION
  reg [       2:0] mnt_state_q;
  reg [       1:0] mnt_op_q;
  reg [       1:0] mnt_scope_q;
  reg [       3:0] mnt_part_q;
  reg [      33:0] mnt_lo_q;
  reg [      33:0] mnt_hi_q;
  reg              mnt_done_q;

  wire             mnt_clean_op = (mnt_op_q == SCTL_MNT_CLEAN);
  wire             mnt_inval_op = (mnt_op_q == SCTL_MNT_INVAL);
  wire [     31:0] mnt_lo_tag = mnt_lo_q[33:2];
  wire [     31:0] mnt_hi_tag = mnt_hi_q[33:2];
  wire [     31:0] mnt_span = mnt_hi_tag - mnt_lo_tag;
  wire             mnt_empty = (mnt_lo_q > mnt_hi_q);
  wire             mnt_by_addr = (mnt_scope_q == SCTL_MNT_RANGE) && (mnt_span < WALK_GROUPS);
  wire             mnt_sweep_op = !mnt_clean_op && (mnt_scope_q != SCTL_MNT_PART);

  // COUNTS
  reg  [CNT_W-1:0] mnt_inflight_q;
  reg  [      6:0] mnt_wb_count_q;
  reg  [ LOCK_W-1:0] mnt_clean_inflight_q;

  // ADDRESS WALK
  reg  [     31:0] mnt_walk_tag_q;
  reg              mnt_walk_more_q;
  reg              mnt_cand_valid_q;
  reg  [     31:0] mnt_cand_tag_q;

  wire             mnt_queue_empty;
  // Status output not used by the engine.
  /* verilator lint_off UNUSEDSIGNAL */
  wire             mnt_queue_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     31:0] mnt_queue_head;
  wire [$clog2(QUEUE+1)-1:0] mnt_queue_count;

  // ARRAY WALK
  reg  [ROW_W-1:0] mnt_row_q;
  reg              mnt_row_owed_q;  // the row read of the current row is still to issue
  reg  [BANKS-1:0] mnt_mask_q;  // entries of the current row still to step
  reg              mnt_array_q;  // the operation walks the array
  reg  [ WBTS-1:0] mnt_wait_q;  // trackers busy after the last row, until each releases

  // CLEAN LOCKS
  // A clean leaves its line resident while its writeback is in flight. The
  // location is locked so that no fill or move chooses it as a victim, and a
  // failed writeback can mark the line dirty again where it stands.
  reg  [LOCKS-1:0] lock_valid_q;
  reg  [     31:0] lock_tag_q     [0:LOCKS-1];
  reg  [BANK_W-1:0] lock_bank_q   [0:LOCKS-1];
  reg  [ROW_W-1:0] lock_row_q     [0:LOCKS-1];

  reg  [LOCK_W-1:0] lock_count;
  reg  [LOCK_W-1:0] lock_free_idx;
  reg               lock_free_found;
  always @* begin
    lock_count      = {LOCK_W{1'b0}};
    lock_free_idx   = {LOCK_W{1'b0}};
    lock_free_found = 1'b0;
    for (i = 0; i < LOCKS; i = i + 1) begin
      lock_count = lock_count + {{(LOCK_W - 1) {1'b0}}, lock_valid_q[i]};
      if (!lock_valid_q[i] && !lock_free_found) begin
        lock_free_idx   = i[LOCK_W-1:0];
        lock_free_found = 1'b1;
      end
    end
  end

  // A clean of a line or an entry reserves a lock from S0 to S8.
  wire mnt_lock_room = !mnt_clean_op || ((lock_count + mnt_clean_inflight_q) < LOCK_ROOM);

  // S0 REQUEST
  wire [CNT_W-1:0] mnt_queue_used = {{(CNT_W - $clog2(QUEUE + 1)) {1'b0}}, mnt_queue_count};
  // A new line needs room in the queue, a queued one already has it, so a queue
  // full of locked lines still drains.
  wire mnt_addr_room = ((mnt_inflight_q + mnt_queue_used) < QUEUE_ROOM);
  wire mnt_use_queue = !mnt_queue_empty &&
      (!mnt_cand_valid_q || !mnt_addr_room || (mnt_queue_used >= QUEUE_HALF));
  wire mnt_addr_req = (mnt_state_q == ST_ADDR) && mnt_lock_room &&
      (mnt_use_queue || (mnt_cand_valid_q && mnt_addr_room));

  localparam [BANKS-1:0] NO_BANKS = {BANKS{1'b0}};
  localparam [BANKS-1:0] ONE_BANK = {{(BANKS - 1) {1'b0}}, 1'b1};

  reg  [BANK_W-1:0] mnt_entry_bank;
  always @* begin
    mnt_entry_bank = {BANK_W{1'b0}};
    for (i = BANKS - 1; i >= 0; i = i - 1) begin
      if (mnt_mask_q[i]) begin
        mnt_entry_bank = i[BANK_W-1:0];
      end
    end
  end

  wire mnt_entry_req = (mnt_state_q == ST_ROWS) && (mnt_mask_q != NO_BANKS) && mnt_lock_room;
  wire mnt_row_req = (mnt_state_q == ST_ROWS) && (mnt_mask_q == NO_BANKS) && mnt_row_owed_q &&
      (mnt_inflight_q == {CNT_W{1'b0}});

  assign mnt_req  = mnt_addr_req || mnt_entry_req || mnt_row_req;
  assign mnt_kind = (mnt_state_q == ST_ADDR) ? SCTL_PASS_MNT_LINE :
      (mnt_mask_q != NO_BANKS) ? SCTL_PASS_MNT_ENTRY : SCTL_PASS_MNT_ROW;
  assign mnt_tag  = (mnt_state_q != ST_ADDR) ? 32'd0 : mnt_use_queue ? mnt_queue_head : mnt_cand_tag_q;
  assign mnt_row  = mnt_row_q;
  assign mnt_bank = mnt_entry_bank;
  assign mnt_data = !mnt_inval_op && (mnt_kind != SCTL_PASS_MNT_ROW);

  wire mnt_take_line = mnt_take && (mnt_state_q == ST_ADDR);
  wire mnt_take_cand = mnt_take_line && !mnt_use_queue;
  wire mnt_take_queue = mnt_take_line && mnt_use_queue;
  wire mnt_take_step = mnt_take && (mnt_kind != SCTL_PASS_MNT_ROW);

  // RETRY QUEUE
  // Lines that met a lock wait here and are looked up again. Every line in
  // flight has a place, because issue stops while in-flight and queued lines
  // fill the queue.
  wire mnt_line_again = res_valid && res_again && (res_kind == SCTL_PASS_MNT_LINE);

  bslc_fifo #(
      .WIDTH(32),
      .DEPTH(QUEUE)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mnt_line_again),
      .push_data(res_tag),
      .pop      (mnt_take_queue),
      .pop_data (mnt_queue_head),
      .empty    (mnt_queue_empty),
      .full     (mnt_queue_full),
      .count    (mnt_queue_count)
  );

  // CANDIDATE LINES
  // The walk steps over the groups of four lines in the range, and the one
  // line of each group that hashes to this slice is kept if it lies in the
  // range.
  wire [33:0] mnt_walk_line = line_of(mnt_walk_tag_q);
  wire mnt_walk_in = (mnt_walk_line >= mnt_lo_q) && (mnt_walk_line <= mnt_hi_q);
  wire mnt_cand_load = (mnt_state_q == ST_ADDR) && mnt_walk_more_q &&
      (!mnt_cand_valid_q || mnt_take_cand);

  // CONTROL
  wire mnt_row_finished = (mnt_state_q == ST_ROWS) && !mnt_row_owed_q && (mnt_mask_q == NO_BANKS) &&
      (mnt_inflight_q == {CNT_W{1'b0}});
  wire mnt_addr_finished = (mnt_state_q == ST_ADDR) && !mnt_walk_more_q && !mnt_cand_valid_q &&
      mnt_queue_empty && (mnt_inflight_q == {CNT_W{1'b0}});
  wire mnt_drained = (mnt_state_q == ST_DRAIN) && (mnt_inflight_q == {CNT_W{1'b0}}) &&
      (mnt_wb_count_q == 7'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_state_q      <= ST_IDLE;
      mnt_op_q         <= 2'd0;
      mnt_scope_q      <= 2'd0;
      mnt_part_q       <= 4'd0;
      mnt_lo_q         <= 34'd0;
      mnt_hi_q         <= 34'd0;
      mnt_done_q       <= 1'b0;
      mnt_walk_tag_q   <= 32'd0;
      mnt_walk_more_q  <= 1'b0;
      mnt_cand_valid_q <= 1'b0;
      mnt_cand_tag_q   <= 32'd0;
      mnt_row_q        <= {ROW_W{1'b0}};
      mnt_row_owed_q   <= 1'b0;
      mnt_mask_q       <= NO_BANKS;
      mnt_array_q      <= 1'b0;
      mnt_wait_q       <= {WBTS{1'b0}};
    end else begin
      mnt_done_q <= mnt_drained;

      case (mnt_state_q)
        ST_IDLE: begin
          if (mnt_valid) begin
            mnt_state_q <= ST_SETUP;
            mnt_op_q    <= mnt_op;
            mnt_scope_q <= mnt_scope;
            mnt_part_q  <= mnt_part;
            mnt_lo_q    <= mnt_lo;
            mnt_hi_q    <= mnt_hi;
          end
        end

        ST_SETUP: begin
          mnt_walk_tag_q   <= mnt_lo_tag;
          mnt_walk_more_q  <= 1'b1;
          mnt_cand_valid_q <= 1'b0;
          mnt_row_q        <= {ROW_W{1'b0}};
          mnt_row_owed_q   <= 1'b1;
          mnt_mask_q       <= NO_BANKS;
          mnt_array_q      <= !mnt_by_addr && !((mnt_scope_q == SCTL_MNT_RANGE) && mnt_empty);
          if ((mnt_scope_q == SCTL_MNT_RANGE) && mnt_empty) begin
            mnt_state_q <= ST_DRAIN;
          end else if (mnt_by_addr) begin
            mnt_state_q <= ST_ADDR;
          end else begin
            mnt_state_q <= ST_PAUSE;
          end
        end

        ST_ADDR: begin
          if (mnt_cand_load) begin
            mnt_cand_valid_q <= mnt_walk_in;
            mnt_cand_tag_q   <= mnt_walk_tag_q;
            if (mnt_walk_tag_q == mnt_hi_tag) begin
              mnt_walk_more_q <= 1'b0;
            end else begin
              mnt_walk_tag_q <= mnt_walk_tag_q + 32'd1;
            end
          end else if (mnt_take_cand) begin
            mnt_cand_valid_q <= 1'b0;
          end
          if (mnt_addr_finished) begin
            mnt_state_q <= ST_DRAIN;
          end
        end

        ST_PAUSE: begin
          if (reloc_paused) begin
            mnt_state_q <= ST_ROWS;
          end
        end

        ST_ROWS: begin
          if (mnt_take && (mnt_kind == SCTL_PASS_MNT_ROW)) begin
            mnt_row_owed_q <= 1'b0;
          end
          if (res_valid && (res_kind == SCTL_PASS_MNT_ROW)) begin
            if (res_again) begin
              mnt_row_owed_q <= 1'b1;
            end else begin
              mnt_mask_q <= res_pend;
            end
          end else begin
            mnt_mask_q <= (mnt_mask_q &
                           ~((mnt_take && (mnt_kind == SCTL_PASS_MNT_ENTRY)) ? ONE_BANK << mnt_entry_bank :
                             NO_BANKS)) |
                ((res_valid && res_again && (res_kind == SCTL_PASS_MNT_ENTRY)) ? ONE_BANK << res_bank :
                 NO_BANKS);
          end
          if (mnt_row_finished) begin
            if (mnt_row_q == LAST_ROW) begin
              mnt_state_q <= ST_WAIT;
              mnt_wait_q  <= mnt_sweep_op ? wbt_busy : {WBTS{1'b0}};
            end else begin
              mnt_row_q      <= mnt_row_q + 1'b1;
              mnt_row_owed_q <= 1'b1;
            end
          end
        end

        ST_WAIT: begin
          mnt_wait_q <= mnt_wait_q & wbt_busy;
          if (mnt_wait_q == {WBTS{1'b0}}) begin
            mnt_state_q <= ST_SWEEP;
          end
        end

        ST_SWEEP: begin
          mnt_state_q <= ST_DRAIN;
        end

        ST_DRAIN: begin
          if (mnt_drained) begin
            mnt_state_q <= ST_IDLE;
          end
        end

        default: mnt_state_q <= ST_IDLE;
      endcase
    end
  end

  // Ops in flight, cleans holding a lock reservation, and writebacks that
  // have not left their trackers.
  wire mnt_res_clean = res_valid && mnt_clean_op && (res_kind != SCTL_PASS_MNT_ROW);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_inflight_q       <= {CNT_W{1'b0}};
      mnt_clean_inflight_q <= {LOCK_W{1'b0}};
      mnt_wb_count_q       <= 7'd0;
    end else begin
      mnt_inflight_q <= mnt_inflight_q + {{(CNT_W - 1) {1'b0}}, mnt_take} -
          {{(CNT_W - 1) {1'b0}}, res_valid};
      mnt_clean_inflight_q <= mnt_clean_inflight_q +
          {{(LOCK_W - 1) {1'b0}}, mnt_take_step && mnt_clean_op} -
          {{(LOCK_W - 1) {1'b0}}, mnt_res_clean};
      mnt_wb_count_q <= mnt_wb_count_q + {6'd0, res_wb} - {6'd0, wb_done} - {6'd0, wb_drop};
    end
  end

  // LOCK TABLE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_valid_q <= {LOCKS{1'b0}};
    end else begin
      for (i = 0; i < LOCKS; i = i + 1) begin
        if (res_lock && (lock_free_idx == i[LOCK_W-1:0])) begin
          lock_valid_q[i] <= 1'b1;
        end else if (wb_done && wb_keep && (lock_tag_q[i] == wb_tag)) begin
          lock_valid_q[i] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < LOCKS; i = i + 1) begin
      if (res_lock && (lock_free_idx == i[LOCK_W-1:0])) begin
        lock_tag_q[i]  <= res_lock_tag;
        lock_bank_q[i] <= res_lock_bank;
        lock_row_q[i]  <= res_lock_row;
      end
    end
  end

  // LOCK COMPARE AND ROW PROBE
  // Each bank is compared with its own row, so no select runs past the banks
  // when BANKS is not a power of two.
  integer bk;
  reg [BANKS-1:0] lock_loc_c;
  reg [LOCKS-1:0] lock_in_row_c;
  reg [BANKS-1:0] lock_loc_q;
  reg lock_in_row_q;
  reg lock_row_busy_q;

  always @* begin
    lock_loc_c = NO_BANKS;
    for (i = 0; i < LOCKS; i = i + 1) begin
      for (bk = 0; bk < BANKS; bk = bk + 1) begin
        if (lock_valid_q[i] && (lock_bank_q[i] == bk[BANK_W-1:0]) &&
            (cmp_rows_s6[ROW_W*bk+:ROW_W] == lock_row_q[i])) begin
          lock_loc_c[bk] = 1'b1;
        end
      end
      lock_in_row_c[i] = lock_valid_q[i] && (lock_row_q[i] == probe_row);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_loc_q      <= NO_BANKS;
      lock_in_row_q   <= 1'b0;
      lock_row_busy_q <= 1'b0;
    end else begin
      lock_loc_q      <= lock_loc_c;
      lock_in_row_q   <= |lock_in_row_c;
      lock_row_busy_q <= lock_in_row_q;
    end
  end

  assign mnt_loc_lock_s7 = lock_loc_q;
  assign mnt_row_busy    = lock_row_busy_q;

  // OWN FAILED WRITEBACKS
  // A table add in the cycle that a non-clean writeback of maintenance leaves
  // its tracker comes from that writeback, since the data side adds at most
  // one line a cycle. Every such writeback belongs to the running operation,
  // which drains them all before it completes.
  wire       mnt_wb_own = (wb_done && !wb_keep) || wb_drop;
  reg  [7:0] mnt_own_q;  // entry listed by a failed writeback of this operation

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_own_q <= 8'd0;
    end else begin
      for (i = 0; i < 8; i = i + 1) begin
        if (poison_added[i]) begin
          mnt_own_q[i] <= mnt_wb_own;
        end else if (mnt_wb_own && poison_hit[i]) begin
          mnt_own_q[i] <= 1'b1;
        end else if (mnt_state_q == ST_SETUP) begin
          mnt_own_q[i] <= 1'b0;
        end
      end
    end
  end

  // POISONED-LINE SWEEP
  // An array walk that invalidates also removes the table's lines in its
  // scope. A partition scope keeps them, since a lost line has no owner.
  // Lines that the operation's own writebacks lost stay listed, including
  // one that fails in the sweep cycle itself.
  // The sweep first waits for the trackers that were busy when the walk left
  // its last row, so a victim in scope that fails meanwhile is removed too.
  // Later trackers do not extend the wait, and each one needs only its B.
  reg [ 7:0] mnt_sweep_vec;
  reg [33:0] mnt_sweep_line;
  always @* begin
    for (i = 0; i < 8; i = i + 1) begin
      mnt_sweep_line = line_of(poison_tag[32*i+:32]);
      mnt_sweep_vec[i] = poison_valid[i] && !mnt_own_q[i] && !(mnt_wb_own && poison_hit[i]) &&
          ((mnt_scope_q == SCTL_MNT_ALL) ||
           ((mnt_sweep_line >= mnt_lo_q) && (mnt_sweep_line <= mnt_hi_q)));
    end
  end

  assign poison_sweep     = (mnt_state_q == ST_SWEEP) && mnt_sweep_op;
  assign poison_sweep_vec = mnt_sweep_vec;

  // OUTPUTS
  // An array walk holds relocation until the operation completes, so the
  // pointer steps at most once in the whole operation. This also covers the
  // three cycles that the row probe of relocation takes to see a new lock.
  assign mnt_reloc_pause = mnt_array_q && (mnt_state_q != ST_IDLE) && (mnt_state_q != ST_SETUP);
  assign cur_op          = mnt_op_q;
  assign cur_scope       = mnt_scope_q;
  assign cur_part        = mnt_part_q;
  assign cur_lo          = mnt_lo_q;
  assign cur_hi          = mnt_hi_q;
  assign sl_mnt_done     = mnt_done_q;

endmodule
