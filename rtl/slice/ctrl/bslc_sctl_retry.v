// Retry structure that holds conflicting requests in age order until their holder lets go.
module bslc_sctl_retry #(
    parameter DEPTH = 32,
    parameter MSHRS = 64,
    parameter WBTS  = 64,
    parameter TRACKERS = 16
) (
    input clk,
    input rst_n,

    // S8 updates
    input        retry_push,            // new entry or a failed replay
    input        retry_push_new,
    input [ 4:0] retry_push_slot,
    input [47:0] retry_push_req,
    input [ 4:0] retry_push_wslot,
    input        retry_push_wfull,
    input [ 2:0] retry_push_hold_kind,
    input [10:0] retry_push_hold_idx,
    input [ 1:0] retry_push_hold_gen,
    input        retry_squash,
    input [ 4:0] retry_squash_slot,
    input        retry_leave,
    input [ 4:0] retry_leave_slot,

    // replay select for S0
    output        retry_sel_valid,
    output [ 4:0] retry_sel_slot,
    output [47:0] retry_sel_req,
    output [ 4:0] retry_sel_wslot,
    output        retry_sel_wfull,
    input         retry_sel_take,

    // holder state
    input [  MSHRS-1:0] mshr_valid,
    input [MSHRS*2-1:0] mshr_gen,
    input [   WBTS-1:0] wbt_valid,
    input [ WBTS*2-1:0] wbt_gen,
    input [  TRACKERS-1:0] trk_busy,
    input [  TRACKERS-1:0] trk_line_lock,
    input [2*TRACKERS-1:0] trk_gen,
    input               kc_trans_active,
    input [       10:0] reloc_ptr,

    // line match at S6, youngest match at S7
    input  [31:0] retry_cmp_tag_s6,
    output        retry_match_s7,
    output [ 4:0] retry_match_slot_s7,
    output [ 1:0] retry_match_gen_s7,

    // squash test of the S7 replay
    input  [4:0] retry_s7_slot,
    output       retry_s7_behind_waiting,

    // free slot for the S7 op, never the one the S8 op took
    input        retry_pick_excl_valid,
    input  [4:0] retry_pick_excl_slot,
    output [4:0] retry_free_slot,
    output [5:0] retry_count
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_req.vh"
  `include "bslc_sctl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TRK_W = $clog2(TRACKERS);
  localparam TRK_SLOTS = 1 << TRK_W;

  // TRACKER VIEW
  // The tracker tables are padded to a power of two, so that a holder index
  // never selects past their end (24 trackers in the decoupled build).
  wire [  TRK_SLOTS-1:0] retry_trk_busy;
  wire [  TRK_SLOTS-1:0] retry_trk_line;
  wire [2*TRK_SLOTS-1:0] retry_trk_gen;

  generate
    if (TRK_SLOTS > TRACKERS) begin : g_trk_pad
      assign retry_trk_busy = {{(TRK_SLOTS - TRACKERS) {1'b0}}, trk_busy};
      assign retry_trk_line = {{(TRK_SLOTS - TRACKERS) {1'b0}}, trk_line_lock};
      assign retry_trk_gen  = {{(2 * (TRK_SLOTS - TRACKERS)) {1'b0}}, trk_gen};
    end else begin : g_trk_full
      assign retry_trk_busy = trk_busy;
      assign retry_trk_line = trk_line_lock;
      assign retry_trk_gen  = trk_gen;
    end
  endgenerate
  localparam [DEPTH-1:0] RETRY_ONE = {{(DEPTH - 1) {1'b0}}, 1'b1};
  localparam SEL_W = 48 + 5 + 1 + 1 + 5 + 2;  // request, write slot, full, holder

  // ENTRY STATE
  reg [DEPTH-1:0] retry_valid_q;
  reg [DEPTH-1:0] retry_inflight_q;
  reg [DEPTH-1:0] retry_ready_q;
  reg [DEPTH-1:0] retry_older_q[0:DEPTH-1];  // bit j set when entry j is older
  reg [SCTL_HOLD_KIND_W-1:0] retry_hold_kind_q[0:DEPTH-1];
  reg [SCTL_HOLD_IDX_W-1:0] retry_hold_idx_q[0:DEPTH-1];
  reg [1:0] retry_hold_gen_q[0:DEPTH-1];
  reg [1:0] retry_gen_q[0:DEPTH-1];  // steps each time the slot is taken
  reg [47:0] retry_req_q[0:DEPTH-1];
  reg [4:0] retry_wslot_q[0:DEPTH-1];
  reg [DEPTH-1:0] retry_wfull_q;

  integer i;
  integer j;

  // READINESS
  // A level test of the holder every cycle, so a release that happened before
  // the push is never missed.
  reg [DEPTH-1:0] retry_held;
  reg [DEPTH-1:0] retry_entry_held;
  always @* begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      retry_entry_held[i] = (retry_hold_kind_q[i] == SCTL_HOLD_ENTRY) &&
          retry_valid_q[retry_hold_idx_q[i][4:0]] && !retry_inflight_q[retry_hold_idx_q[i][4:0]] &&
          (retry_gen_q[retry_hold_idx_q[i][4:0]] == retry_hold_gen_q[i]);
      case (retry_hold_kind_q[i])
        SCTL_HOLD_MSHR:
        retry_held[i] = mshr_valid[retry_hold_idx_q[i][5:0]] &&
            (mshr_gen[2*retry_hold_idx_q[i][5:0]+:2] == retry_hold_gen_q[i]);
        SCTL_HOLD_WBT:
        retry_held[i] = wbt_valid[retry_hold_idx_q[i][5:0]] &&
            (wbt_gen[2*retry_hold_idx_q[i][5:0]+:2] == retry_hold_gen_q[i]);
        SCTL_HOLD_ENTRY: retry_held[i] = retry_entry_held[i];
        SCTL_HOLD_TRK_LINE:
        retry_held[i] = retry_trk_line[retry_hold_idx_q[i][TRK_W-1:0]] &&
            (retry_trk_gen[2*retry_hold_idx_q[i][TRK_W-1:0]+:2] == retry_hold_gen_q[i]);
        SCTL_HOLD_TRK_FREE:
        retry_held[i] = retry_trk_busy[retry_hold_idx_q[i][TRK_W-1:0]] &&
            (retry_trk_gen[2*retry_hold_idx_q[i][TRK_W-1:0]+:2] == retry_hold_gen_q[i]);
        SCTL_HOLD_ROW: retry_held[i] = kc_trans_active && (reloc_ptr == retry_hold_idx_q[i]);
        default: retry_held[i] = 1'b0;
      endcase
    end
  end

  // OLDEST READY
  // The pick reads flops only. The registered holder test lags by a cycle,
  // which is safe for a lock holder, since it cannot take back a lock of the
  // same generation. An older entry of the line whose replay has just failed
  // waits again, so a head that waits on it is held back at the offer (see
  // below), on current state. Two picks run side by side, with and without
  // the current head, because whether S0 takes the head is known late.
  reg  [      4:0] head_slot_q;
  wire [DEPTH-1:0] retry_ready = retry_ready_q & retry_valid_q & ~retry_inflight_q;
  wire [DEPTH-1:0] retry_ready_rest = retry_ready & ~(RETRY_ONE << head_slot_q);
  reg  [      4:0] retry_first_c;
  reg  [      4:0] retry_rest_c;
  always @* begin
    retry_first_c = 5'd0;
    retry_rest_c  = 5'd0;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (retry_ready[i] && !(|(retry_ready & retry_older_q[i]))) begin
        retry_first_c = i[4:0];
      end
      if (retry_ready_rest[i] && !(|(retry_ready_rest & retry_older_q[i]))) begin
        retry_rest_c = i[4:0];
      end
    end
  end

  // REPLAY HEAD
  // The oldest ready entry is registered with its request, so that S0 and the
  // IDF behind it start from flops. An older entry of the same line that is
  // waiting again blocks the head, until the registered test drops it. The
  // low eight bits of the fields name that entry.
  wire [     4:0] head_first = retry_first_c;
  wire [     4:0] head_rest = retry_rest_c;
  wire [SEL_W-1:0] head_first_fields = {
    retry_req_q[head_first],
    retry_wslot_q[head_first],
    retry_wfull_q[head_first],
    retry_hold_kind_q[head_first] == SCTL_HOLD_ENTRY,
    retry_hold_idx_q[head_first][4:0],
    retry_hold_gen_q[head_first]
  };
  wire [SEL_W-1:0] head_rest_fields = {
    retry_req_q[head_rest],
    retry_wslot_q[head_rest],
    retry_wfull_q[head_rest],
    retry_hold_kind_q[head_rest] == SCTL_HOLD_ENTRY,
    retry_hold_idx_q[head_rest][4:0],
    retry_hold_gen_q[head_rest]
  };

  reg        head_valid_q;
  reg [47:0] head_req_q;
  reg [ 4:0] head_wslot_q;
  reg        head_wfull_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_slot_q  <= 5'd0;
    end else begin
      head_valid_q <= retry_sel_take ? |retry_ready_rest : |retry_ready;
      head_slot_q  <= retry_sel_take ? head_rest : head_first;
    end
  end

  always @(posedge clk) begin
    {head_req_q, head_wslot_q, head_wfull_q} <=
        retry_sel_take ? head_rest_fields[SEL_W-1:8] : head_first_fields[SEL_W-1:8];
  end

  // HEAD BLOCK
  // The block is registered with the head, from the entry state that the
  // control block below writes in this cycle, so the offer to S0 reads flops
  // only. Each candidate head is tested against the next state of its holder,
  // and the late take of the current head chooses between the two results.
  reg [DEPTH-1:0] retry_valid_d;
  reg [DEPTH-1:0] retry_idle_d;  // not in flight, without a take of the head
  reg [      1:0] retry_gen_d[0:DEPTH-1];
  always @* begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      retry_valid_d[i] = retry_valid_q[i];
      retry_idle_d[i]  = !retry_inflight_q[i];
      retry_gen_d[i]   = retry_gen_q[i];
      if (retry_leave && (retry_leave_slot == i[4:0])) begin
        retry_valid_d[i] = 1'b0;
        retry_idle_d[i]  = 1'b1;
      end
      if (retry_squash && (retry_squash_slot == i[4:0])) begin
        retry_idle_d[i] = 1'b1;
      end
      if (retry_push && (retry_push_slot == i[4:0])) begin
        retry_valid_d[i] = 1'b1;
        retry_idle_d[i]  = 1'b1;
      end
      if (retry_push && retry_push_new && (retry_push_slot == i[4:0])) begin
        retry_gen_d[i] = retry_gen_q[i] + 2'd1;
      end
    end
  end

  // A take marks the current head in flight, unless an S8 update of the same
  // slot writes it in this cycle, which the control block orders after it.
  wire head_take_kept = !(retry_leave && (retry_leave_slot == head_slot_q)) &&
      !(retry_squash && (retry_squash_slot == head_slot_q)) &&
      !(retry_push && (retry_push_slot == head_slot_q));

  wire [4:0] head_first_holder = head_first_fields[6:2];
  wire [4:0] head_rest_holder = head_rest_fields[6:2];
  wire head_blocked_first = head_first_fields[7] && retry_valid_d[head_first_holder] &&
      retry_idle_d[head_first_holder] &&
      (retry_gen_d[head_first_holder] == head_first_fields[1:0]);
  wire head_blocked_rest = head_rest_fields[7] && retry_valid_d[head_rest_holder] &&
      retry_idle_d[head_rest_holder] && !(head_take_kept && (head_rest_holder == head_slot_q)) &&
      (retry_gen_d[head_rest_holder] == head_rest_fields[1:0]);

  reg head_blocked_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_blocked_q <= 1'b0;
    end else begin
      head_blocked_q <= retry_sel_take ? head_blocked_rest : head_blocked_first;
    end
  end

  assign retry_sel_valid = head_valid_q && !head_blocked_q;
  assign retry_sel_slot  = head_slot_q;
  assign retry_sel_req   = head_req_q;
  assign retry_sel_wslot = head_wslot_q;
  assign retry_sel_wfull = head_wfull_q;

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_valid_q    <= {DEPTH{1'b0}};
      retry_inflight_q <= {DEPTH{1'b0}};
      retry_ready_q    <= {DEPTH{1'b0}};
      for (i = 0; i < DEPTH; i = i + 1) begin
        retry_older_q[i]     <= {DEPTH{1'b0}};
        retry_hold_kind_q[i] <= SCTL_HOLD_NONE;
        retry_hold_idx_q[i]  <= {SCTL_HOLD_IDX_W{1'b0}};
        retry_hold_gen_q[i]  <= 2'd0;
        retry_gen_q[i]       <= 2'd0;
      end
    end else begin
      retry_ready_q <= retry_valid_q & ~retry_inflight_q & ~retry_held;
      if (retry_sel_take) begin
        retry_inflight_q[head_slot_q] <= 1'b1;
      end
      if (retry_leave) begin
        retry_valid_q[retry_leave_slot]    <= 1'b0;
        retry_inflight_q[retry_leave_slot] <= 1'b0;
      end
      if (retry_squash) begin
        retry_inflight_q[retry_squash_slot] <= 1'b0;
      end
      if (retry_push) begin
        retry_valid_q[retry_push_slot]     <= 1'b1;
        retry_inflight_q[retry_push_slot]  <= 1'b0;
        retry_hold_kind_q[retry_push_slot] <= retry_push_hold_kind;
        retry_hold_idx_q[retry_push_slot]  <= retry_push_hold_idx;
        retry_hold_gen_q[retry_push_slot]  <= retry_push_hold_gen;
      end
      if (retry_push && retry_push_new) begin
        for (j = 0; j < DEPTH; j = j + 1) begin
          retry_older_q[j][retry_push_slot] <= 1'b0;
        end
        retry_older_q[retry_push_slot] <= retry_valid_q;
        retry_gen_q[retry_push_slot]   <= retry_gen_q[retry_push_slot] + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (retry_push && retry_push_new) begin
      retry_req_q[retry_push_slot]   <= retry_push_req;
      retry_wslot_q[retry_push_slot] <= retry_push_wslot;
      retry_wfull_q[retry_push_slot] <= retry_push_wfull;
    end
  end

  // LINE MATCH
  // Every valid entry counts, in flight or not, so that a new request never
  // passes an older one of the same line.
  reg [DEPTH-1:0] retry_match_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_match_q <= {DEPTH{1'b0}};
    end else begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        retry_match_q[i] <= retry_valid_q[i] &&
            (retry_req_q[i][BSLC_REQ_TAG_LSB+:BSLC_TAG_W] == retry_cmp_tag_s6);
      end
    end
  end

  // YOUNGEST MATCH
  wire [DEPTH-1:0] retry_match_live = retry_match_q & retry_valid_q;
  reg  [      4:0] retry_match_slot_c;
  always @* begin
    retry_match_slot_c = 5'd0;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (retry_match_live[i]) begin
        if (!(|(retry_match_live & ~retry_older_q[i] & ~(RETRY_ONE << i)))) begin
          retry_match_slot_c = i[4:0];
        end
      end
    end
  end

  assign retry_match_s7      = |retry_match_live;
  assign retry_match_slot_s7 = retry_match_slot_c;
  assign retry_match_gen_s7  = retry_gen_q[retry_match_slot_c];

  // SQUASH TEST
  // The older entry of the line was replayed first, and the RAW wait keeps
  // the two at least three cycles apart, so by S7 it has either left or
  // failed. While it is still present the younger replay is squashed, even
  // when the older one is already in flight again behind it.
  wire [4:0] retry_s7_hold_slot = retry_hold_idx_q[retry_s7_slot][4:0];
  assign retry_s7_behind_waiting = (retry_hold_kind_q[retry_s7_slot] == SCTL_HOLD_ENTRY) &&
      retry_valid_q[retry_s7_hold_slot] &&
      (retry_gen_q[retry_s7_hold_slot] == retry_hold_gen_q[retry_s7_slot]);

  // FREE PICK
  reg [DEPTH-1:0] retry_free_vec;
  reg [      4:0] retry_free_slot_c;
  reg [      5:0] retry_count_c;
  always @* begin
    retry_free_vec = ~retry_valid_q;
    if (retry_pick_excl_valid) begin
      retry_free_vec[retry_pick_excl_slot] = 1'b0;
    end
    retry_free_slot_c = 5'd0;
    retry_count_c     = 6'd0;
    for (i = DEPTH - 1; i >= 0; i = i - 1) begin
      if (retry_free_vec[i]) begin
        retry_free_slot_c = i[4:0];
      end
      retry_count_c = retry_count_c + {5'd0, retry_valid_q[i]};
    end
  end

  assign retry_free_slot = retry_free_slot_c;
  assign retry_count     = retry_count_c;

endmodule
