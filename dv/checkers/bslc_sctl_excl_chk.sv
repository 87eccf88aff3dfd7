// Lock exclusivity among the MSHRs and the relocation and writeback trackers of the skewed slice control.
module bslc_sctl_excl_chk #(
    parameter int MSHRS = 64,
    parameter int WBTS  = 64,
    parameter int ROW_W = 10
) (
    input logic               clk,
    input logic               rst_n,
    input logic [  MSHRS-1:0] mshr_valid,
    input logic [  MSHRS-1:0] mshr_install,
    input logic               mshr_fill_fail,
    input logic [        5:0] mshr_fill_idx,
    input logic [       31:0] mshr_line     [MSHRS],
    input logic [        3:0] mshr_way      [MSHRS],
    input logic [  ROW_W-1:0] mshr_row      [MSHRS],
    input logic [       15:0] trk_line_lock,
    input logic [       15:0] trk_moved,
    input logic [       31:0] trk_tag       [   16],
    input logic [        3:0] trk_dst_bank  [   16],
    input logic [  ROW_W-1:0] trk_dst_row   [   16],
    input logic [  ROW_W-1:0] cap_row,
    input logic               q1_valid,
    input logic [      101:0] q1,
    input logic               q2_valid,
    input logic [      101:0] q2,
    input logic [   WBTS-1:0] wbt_valid,
    input logic [WBTS*32-1:0] wbt_tag
);

  `include "bslc_sctl_defs.vh"

  // LOCATIONS HELD BY EACH TRACKER
  // A tracker holds its source (its own bank at the captured row) from the
  // capture to its destination pass, and its destination after that.
  logic [     15:0] trk_loc_held;
  logic [      3:0] trk_loc_bank [16];
  logic [ROW_W-1:0] trk_loc_row  [16];

  always_comb begin
    for (int t = 0; t < 16; t++) begin
      trk_loc_held[t] = trk_line_lock[t] || trk_moved[t];
      trk_loc_bank[t] = trk_line_lock[t] ? 4'(t) : trk_dst_bank[t];
      trk_loc_row[t]  = trk_line_lock[t] ? cap_row : trk_dst_row[t];
    end
  end

  // PAIRWISE COMPARES
  logic mshr_line_twice;
  logic mshr_loc_twice;
  logic trk_line_twice;
  logic trk_loc_twice;
  logic mshr_trk_line;
  logic mshr_trk_loc;

  always_comb begin
    mshr_line_twice = 1'b0;
    mshr_loc_twice  = 1'b0;
    trk_line_twice  = 1'b0;
    trk_loc_twice   = 1'b0;
    mshr_trk_line   = 1'b0;
    mshr_trk_loc    = 1'b0;

    for (int i = 0; i < MSHRS; i++) begin
      if (mshr_valid[i]) begin
        for (int j = i + 1; j < MSHRS; j++) begin
          if (mshr_valid[i] && mshr_valid[j] && mshr_line[i] == mshr_line[j])
            mshr_line_twice = 1'b1;
          if (mshr_valid[i] && mshr_valid[j] && mshr_install[i] && mshr_install[j] &&
              mshr_way[i] == mshr_way[j] && mshr_row[i] == mshr_row[j])
            mshr_loc_twice = 1'b1;
        end
      end
    end

    for (int s = 0; s < 16; s++) begin
      if (trk_line_lock[s] || trk_loc_held[s]) begin
        for (int t = s + 1; t < 16; t++) begin
          if (trk_line_lock[s] && trk_line_lock[t] && trk_tag[s] == trk_tag[t])
            trk_line_twice = 1'b1;
          if (trk_loc_held[s] && trk_loc_held[t] && trk_loc_bank[s] == trk_loc_bank[t] &&
              trk_loc_row[s] == trk_loc_row[t])
            trk_loc_twice = 1'b1;
        end
      end
    end

    for (int m = 0; m < MSHRS; m++) begin
      if (mshr_valid[m]) begin
        for (int t = 0; t < 16; t++) begin
          if (mshr_valid[m] && trk_line_lock[t] && mshr_line[m] == trk_tag[t]) mshr_trk_line = 1'b1;
          if (mshr_valid[m] && mshr_install[m] && trk_loc_held[t] && mshr_way[m] == trk_loc_bank[t] &&
              mshr_row[m] == trk_loc_row[t])
            mshr_trk_loc = 1'b1;
        end
      end
    end
  end

  // WRITEBACK TRACKERS
  // A tracker locks its line until its B returns, so no two writes of one
  // line are in flight and no fetch of the line overtakes its write. The
  // write-out of a failed fill takes a tracker for the line of its MSHR,
  // which stays valid until its pass has committed, so an MSHR is left out
  // from its failed fill on.
  logic [MSHRS-1:0] mshr_failed_q;
  logic             wbt_line_twice;
  logic             mshr_wbt_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_failed_q <= '0;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        if (!mshr_valid[m]) mshr_failed_q[m] <= 1'b0;
        if (mshr_fill_fail && mshr_fill_idx == 6'(m)) mshr_failed_q[m] <= 1'b1;
      end
    end
  end

  always_comb begin
    wbt_line_twice = 1'b0;
    mshr_wbt_line  = 1'b0;
    for (int w = 0; w < WBTS; w++) begin
      if (wbt_valid[w]) begin
        for (int v = w + 1; v < WBTS; v++) begin
          if (wbt_valid[w] && wbt_valid[v] && wbt_tag[32*w+:32] == wbt_tag[32*v+:32])
            wbt_line_twice = 1'b1;
        end
        for (int m = 0; m < MSHRS; m++) begin
          if (wbt_valid[w] && mshr_valid[m] && !mshr_failed_q[m] && wbt_tag[32*w+:32] == mshr_line[m])
            mshr_wbt_line = 1'b1;
        end
      end
    end
  end

  // DATA OPS AT MSHR LOCATIONS
  // No hit and no victim read is committed at a location that an installing
  // MSHR holds. The allocating miss's own victim read commits before its MSHR
  // is valid, so it is not compared with itself.
  function automatic logic at_mshr_loc(input logic [101:0] q);
    logic [ 3:0] kind;
    logic [13:0] loc;
    logic        hit;
    kind = q[SCTL_Q_KIND_LSB+:SCTL_Q_KIND_W];
    loc = q[SCTL_Q_LOC_LSB+:14];
    at_mshr_loc = 1'b0;
    if (q[SCTL_Q_DOP_BIT] && (kind == SCTL_DOP_RD_HIT || kind == SCTL_DOP_WR_FULL ||
                              kind == SCTL_DOP_WR_MERGE || kind == SCTL_DOP_VICTIM_RD ||
                              kind == SCTL_DOP_MSHR_LOAD)) begin
      for (int m = 0; m < MSHRS; m++) begin
        hit = mshr_valid[m] && mshr_install[m] && loc[ROW_W+:4] == mshr_way[m] &&
            loc[ROW_W-1:0] == mshr_row[m];
        if (hit) at_mshr_loc = 1'b1;
      end
    end
  endfunction

  wire op_at_mshr_loc = (q1_valid && at_mshr_loc(q1)) || (q2_valid && at_mshr_loc(q2));

  a_excl_op_mshr_loc :
  assert property (@(posedge clk) disable iff (!rst_n) !op_at_mshr_loc)
  else $error("%m: a data op commits at a location that an MSHR holds");

  a_excl_mshr_line :
  assert property (@(posedge clk) disable iff (!rst_n) !mshr_line_twice)
  else $error("%m: two MSHRs lock one line");

  a_excl_mshr_loc :
  assert property (@(posedge clk) disable iff (!rst_n) !mshr_loc_twice)
  else $error("%m: two MSHRs lock one location");

  a_excl_trk_line :
  assert property (@(posedge clk) disable iff (!rst_n) !trk_line_twice)
  else $error("%m: two relocation trackers lock one line");

  a_excl_trk_loc :
  assert property (@(posedge clk) disable iff (!rst_n) !trk_loc_twice)
  else $error("%m: two relocation trackers lock one location");

  a_excl_mshr_trk_line :
  assert property (@(posedge clk) disable iff (!rst_n) !mshr_trk_line)
  else $error("%m: an MSHR and a relocation tracker lock one line");

  a_excl_mshr_trk_loc :
  assert property (@(posedge clk) disable iff (!rst_n) !mshr_trk_loc)
  else $error("%m: an MSHR and a relocation tracker lock one location");

  a_excl_wbt_line :
  assert property (@(posedge clk) disable iff (!rst_n) !wbt_line_twice)
  else $error("%m: two writeback trackers lock one line");

  a_excl_mshr_wbt_line :
  assert property (@(posedge clk) disable iff (!rst_n) !mshr_wbt_line)
  else $error("%m: an MSHR and a writeback tracker lock one line");

endmodule

`default_nettype none

bind bslc_sctl bslc_sctl_excl_chk #(
    .MSHRS(MSHRS),
    .WBTS (WBTS),
    .ROW_W(ROW_W)
) u_excl_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .mshr_valid    (u_mshr.mshr_valid_q),
    .mshr_install  (u_mshr.mshr_install_q),
    .mshr_fill_fail(u_mshr.mshr_done_fail),
    .mshr_fill_idx (sdat_mshr_done_idx),
    .mshr_line     (u_mshr.mshr_line_q),
    .mshr_way      (u_mshr.mshr_way_q),
    .mshr_row      (u_mshr.mshr_row_q),
    .trk_line_lock (u_reloc.trk_line_q),
    .trk_moved     (u_reloc.trk_moved_q),
    .trk_tag       (u_reloc.trk_tag_q),
    .trk_dst_bank  (u_reloc.trk_dst_bank_q),
    .trk_dst_row   (u_reloc.trk_dst_row_q),
    .cap_row       (u_reloc.reloc_cap_row_q),
    .q1_valid      (u_core.u_dopq.dopq_push_first),
    .q1            (u_core.u_dopq.dopq_first),
    .q2_valid      (u_core.u_dopq.dopq_push_second),
    .q2            (u_core.u_dopq.dopq_second),
    .wbt_valid     (sdat_wbt_valid),
    .wbt_tag       (sdat_wbt_tag)
);

// The tags are passed as one array per bank. A concatenation into a single
// array of all locations makes version 5.052 of Verilator stop with an
// internal error once it holds more than 256 words.
bind bslc_sctl bslc_sctl_resid_chk #(
    .BANKS(16),
    .ROWS (ROWS),
    .ST_W (ST_W)
) u_resid_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .init_done(u_core.sctl_init_done_q),
    .tags     ({
        g_bank[0].u_tag_ram.mem,
        g_bank[1].u_tag_ram.mem,
        g_bank[2].u_tag_ram.mem,
        g_bank[3].u_tag_ram.mem,
        g_bank[4].u_tag_ram.mem,
        g_bank[5].u_tag_ram.mem,
        g_bank[6].u_tag_ram.mem,
        g_bank[7].u_tag_ram.mem,
        g_bank[8].u_tag_ram.mem,
        g_bank[9].u_tag_ram.mem,
        g_bank[10].u_tag_ram.mem,
        g_bank[11].u_tag_ram.mem,
        g_bank[12].u_tag_ram.mem,
        g_bank[13].u_tag_ram.mem,
        g_bank[14].u_tag_ram.mem,
        g_bank[15].u_tag_ram.mem
    })
);

`default_nettype wire
