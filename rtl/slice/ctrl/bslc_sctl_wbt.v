// Lock view of the writeback trackers kept by the data side.
module bslc_sctl_wbt #(
    parameter BUILD  = 0,
    parameter WBTS   = 64,
    parameter DENT_W = 14
) (
    input clk,
    input rst_n,

    input [   WBTS-1:0] sdat_wbt_valid,
    input [WBTS*32-1:0] sdat_wbt_tag,

    input  [      31:0] wbt_cmp_tag_s6,
    output [  WBTS-1:0] wbt_match_s7,
    output [WBTS*2-1:0] wbt_gen,

    // redirty passes of failed cleans
    input  [WBTS-1:0] sdat_wbt_redirty,
    output            wbt_pass_req,
    output [     5:0] wbt_pass_idx,
    output [    31:0] wbt_pass_line,
    input             wbt_pass_take,
    input             wbt_pass_again,
    input  [     5:0] wbt_pass_idx_s8,
    // data entries of victim reads not yet retired, decoupled build
    input                    wbt_dlock_set,
    input  [     DENT_W-1:0] wbt_dlock_dent,
    input                    wbt_dlock_issue,  // the data side retired a victim read
    output [       WBTS-1:0] wbt_dent_lock,
    output [WBTS*DENT_W-1:0] wbt_dent
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  // GENERATIONS
  // A tracker's generation steps when it is allocated, so a retry entry can
  // tell the lock it waited for from a later one on the same tracker.
  reg [WBTS-1:0] wbt_valid_prev_q;
  reg [WBTS*2-1:0] wbt_gen_q;
  reg [WBTS-1:0] wbt_match_q;

  integer t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbt_valid_prev_q <= {WBTS{1'b0}};
      wbt_gen_q        <= {(WBTS * 2) {1'b0}};
      wbt_match_q      <= {WBTS{1'b0}};
    end else begin
      wbt_valid_prev_q <= sdat_wbt_valid;
      for (t = 0; t < WBTS; t = t + 1) begin
        if (sdat_wbt_valid[t] && !wbt_valid_prev_q[t]) begin
          wbt_gen_q[2*t+:2] <= wbt_gen_q[2*t+:2] + 2'd1;
        end
        wbt_match_q[t] <= sdat_wbt_valid[t] && (sdat_wbt_tag[32*t+:32] == wbt_cmp_tag_s6);
      end
    end
  end

  // A tracker seen at S6 in the cycle it rises already carries its new
  // generation, so the rise is folded in here.
  genvar g;
  generate
    for (g = 0; g < WBTS; g = g + 1) begin : g_gen
      assign wbt_gen[2*g+:2] = wbt_gen_q[2*g+:2] +
          {1'b0, sdat_wbt_valid[g] && !wbt_valid_prev_q[g]};
    end
  endgenerate

  assign wbt_match_s7 = wbt_match_q;

  // REDIRTY REQUESTS
  // A tracker whose clean failed keeps its line lock and asks for one pass.
  // The request stays taken until the tracker is released, or the pass goes
  // again.
  reg [WBTS-1:0] wbt_pass_busy_q;

  // PASS PICK
  // The data side's requests are picked a cycle ahead and registered with
  // their line, so that the S0 choice and the IDF behind it start from flops
  // of this unit. A request only falls after its own pass has committed, so a
  // registered pick that was not taken is still wanted. The next pick leaves
  // out the current one.
  reg            wbt_pick_valid_q;
  reg [     5:0] wbt_pick_idx_q;
  reg [    31:0] wbt_pick_line_q;
  reg [WBTS-1:0] wbt_next_vec;
  reg [     5:0] wbt_next_idx_c;
  always @* begin
    wbt_next_vec = sdat_wbt_redirty & ~wbt_pass_busy_q;
    if (wbt_pick_valid_q) begin
      wbt_next_vec[wbt_pick_idx_q] = 1'b0;
    end
    wbt_next_idx_c = 6'd0;
    for (t = WBTS - 1; t >= 0; t = t - 1) begin
      if (wbt_next_vec[t]) begin
        wbt_next_idx_c = t[5:0];
      end
    end
  end

  wire wbt_pick_move = wbt_pass_take || !wbt_pick_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbt_pick_valid_q <= 1'b0;
      wbt_pick_idx_q   <= 6'd0;
    end else if (wbt_pick_move) begin
      wbt_pick_valid_q <= |wbt_next_vec;
      wbt_pick_idx_q   <= wbt_next_idx_c;
    end
  end

  always @(posedge clk) begin
    if (wbt_pick_move) begin
      wbt_pick_line_q <= sdat_wbt_tag[32*wbt_next_idx_c+:32];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbt_pass_busy_q <= {WBTS{1'b0}};
    end else begin
      for (t = 0; t < WBTS; t = t + 1) begin
        if (wbt_pass_take && (wbt_pick_idx_q == t[5:0])) begin
          wbt_pass_busy_q[t] <= 1'b1;
        end else if (!sdat_wbt_redirty[t] || (wbt_pass_again && (wbt_pass_idx_s8 == t[5:0]))) begin
          wbt_pass_busy_q[t] <= 1'b0;
        end
      end
    end
  end

  assign wbt_pass_req  = wbt_pick_valid_q;
  assign wbt_pass_idx  = wbt_pick_idx_q;
  assign wbt_pass_line = wbt_pick_line_q;

  // VICTIM DATA ENTRIES
  // Victim reads retire in commit order, so the entries are kept in a ring and
  // each retire releases the oldest. A victim read holds a tracker credit from
  // S0 on, so the ring never holds more than WBTS entries.
  generate
    if (BUILD == BSLC_BUILD_DECOUPLED) begin : g_dlock
      localparam PTR_W = $clog2(WBTS);
      localparam [31:0] LAST_WORD = WBTS - 1;
      localparam [PTR_W-1:0] LAST = LAST_WORD[PTR_W-1:0];

      reg [WBTS-1:0] wbt_dlock_valid_q;
      reg [PTR_W-1:0] wbt_dlock_wr_q;
      reg [PTR_W-1:0] wbt_dlock_rd_q;
      reg [DENT_W-1:0] wbt_dlock_dent_q[0:WBTS-1];
      wire wbt_dlock_pop = wbt_dlock_issue && wbt_dlock_valid_q[wbt_dlock_rd_q];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wbt_dlock_valid_q <= {WBTS{1'b0}};
          wbt_dlock_wr_q    <= {PTR_W{1'b0}};
          wbt_dlock_rd_q    <= {PTR_W{1'b0}};
        end else begin
          if (wbt_dlock_pop) begin
            wbt_dlock_valid_q[wbt_dlock_rd_q] <= 1'b0;
            wbt_dlock_rd_q <= (wbt_dlock_rd_q == LAST) ? {PTR_W{1'b0}} : wbt_dlock_rd_q + 1'b1;
          end
          if (wbt_dlock_set) begin
            wbt_dlock_valid_q[wbt_dlock_wr_q] <= 1'b1;
            wbt_dlock_wr_q <= (wbt_dlock_wr_q == LAST) ? {PTR_W{1'b0}} : wbt_dlock_wr_q + 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (wbt_dlock_set) begin
          wbt_dlock_dent_q[wbt_dlock_wr_q] <= wbt_dlock_dent;
        end
      end

      genvar d;
      for (d = 0; d < WBTS; d = d + 1) begin : g_dent
        assign wbt_dent[DENT_W*d+:DENT_W] = wbt_dlock_dent_q[d];
      end
      assign wbt_dent_lock = wbt_dlock_valid_q;
    end else begin : g_no_dlock
      /* verilator lint_off UNUSEDSIGNAL */
      wire wbt_unused = ^{wbt_dlock_set, wbt_dlock_dent, wbt_dlock_issue};
      /* verilator lint_on UNUSEDSIGNAL */
      assign wbt_dent_lock = {WBTS{1'b0}};
      assign wbt_dent      = {(WBTS * DENT_W) {1'b0}};
    end
  endgenerate

endmodule
