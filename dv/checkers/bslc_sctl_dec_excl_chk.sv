// Lock exclusivity among the MSHRs and the relocation and writeback trackers of the decoupled slice control.
module bslc_sctl_dec_excl_chk #(
    parameter int MSHRS    = 64,
    parameter int WBTS     = 64,
    parameter int ROW_W    = 10,
    parameter int DENT_W   = 14,
    parameter int TRACKERS = 24,
    parameter int WAYS     = 12
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [          MSHRS-1:0] mshr_valid,
    input logic [          MSHRS-1:0] mshr_install,
    input logic                       mshr_fill_fail,
    input logic [                5:0] mshr_fill_idx,
    input logic [               31:0] mshr_line     [   MSHRS],
    input logic [                3:0] mshr_way      [   MSHRS],
    input logic [          ROW_W-1:0] mshr_row      [   MSHRS],
    input logic [          MSHRS-1:0] mshr_skew,
    input logic [          MSHRS-1:0] mshr_dent_lock,
    input logic [   MSHRS*DENT_W-1:0] mshr_dent,
    input logic [       TRACKERS-1:0] trk_busy,
    input logic [               31:0] trk_tag       [TRACKERS],
    input logic [TRACKERS*DENT_W-1:0] trk_dent,
    input logic [          ROW_W-1:0] cap_row,
    input logic [           WBTS-1:0] wbt_valid,
    input logic [        WBTS*32-1:0] wbt_tag
);

  // PAIRWISE COMPARES
  // A busy tracker holds its line, its source location (its own bank at the
  // captured row) and its data entry until its destination pass commits.
  logic mshr_line_twice;
  logic mshr_loc_twice;
  logic mshr_dent_twice;
  logic trk_line_twice;
  logic trk_dent_twice;
  logic mshr_trk_line;
  logic mshr_trk_loc;
  logic mshr_trk_dent;

  always_comb begin
    mshr_line_twice = 1'b0;
    mshr_loc_twice  = 1'b0;
    mshr_dent_twice = 1'b0;
    trk_line_twice  = 1'b0;
    trk_dent_twice  = 1'b0;
    mshr_trk_line   = 1'b0;
    mshr_trk_loc    = 1'b0;
    mshr_trk_dent   = 1'b0;

    for (int i = 0; i < MSHRS; i++) begin
      if (mshr_valid[i] || mshr_dent_lock[i]) begin
        for (int j = i + 1; j < MSHRS; j++) begin
          if (mshr_valid[i] && mshr_valid[j] && mshr_line[i] == mshr_line[j])
            mshr_line_twice = 1'b1;
          if (mshr_valid[i] && mshr_valid[j] && mshr_install[i] && mshr_install[j] &&
              mshr_skew[i] == mshr_skew[j] && mshr_way[i] == mshr_way[j] &&
              mshr_row[i] == mshr_row[j])
            mshr_loc_twice = 1'b1;
          if (mshr_dent_lock[i] && mshr_dent_lock[j] &&
              mshr_dent[DENT_W*i+:DENT_W] == mshr_dent[DENT_W*j+:DENT_W])
            mshr_dent_twice = 1'b1;
        end
      end
    end

    for (int s = 0; s < TRACKERS; s++) begin
      if (trk_busy[s]) begin
        for (int t = s + 1; t < TRACKERS; t++) begin
          if (trk_busy[s] && trk_busy[t] && trk_tag[s] == trk_tag[t]) trk_line_twice = 1'b1;
          if (trk_busy[s] && trk_busy[t] && trk_dent[DENT_W*s+:DENT_W] == trk_dent[DENT_W*t+:DENT_W])
            trk_dent_twice = 1'b1;
        end
      end
    end

    for (int m = 0; m < MSHRS; m++) begin
      if (mshr_valid[m] || mshr_dent_lock[m]) begin
        for (int t = 0; t < TRACKERS; t++) begin
          if (mshr_valid[m] && trk_busy[t] && mshr_line[m] == trk_tag[t]) mshr_trk_line = 1'b1;
          if (mshr_valid[m] && mshr_install[m] && trk_busy[t] &&
              (int'(mshr_skew[m]) * WAYS + int'(mshr_way[m])) == t && mshr_row[m] == cap_row)
            mshr_trk_loc = 1'b1;
          if (mshr_dent_lock[m] && trk_busy[t] &&
              mshr_dent[DENT_W*m+:DENT_W] == trk_dent[DENT_W*t+:DENT_W])
            mshr_trk_dent = 1'b1;
        end
      end
    end
  end

  a_excl_mshr_line :
  assert property (@(posedge clk) disable iff (!rst_n) !mshr_line_twice)
  else $error("%m: two MSHRs lock one line");

  a_excl_mshr_loc :
  assert property (@(posedge clk) disable iff (!rst_n) !mshr_loc_twice)
  else $error("%m: two MSHRs lock one location");

  a_excl_mshr_dent :
  assert property (@(posedge clk) disable iff (!rst_n) !mshr_dent_twice)
  else $error("%m: two MSHRs lock one data entry");

  a_excl_trk_line :
  assert property (@(posedge clk) disable iff (!rst_n) !trk_line_twice)
  else $error("%m: two relocation trackers lock one line");

  a_excl_trk_dent :
  assert property (@(posedge clk) disable iff (!rst_n) !trk_dent_twice)
  else $error("%m: two relocation trackers lock one data entry");

  a_excl_mshr_trk_line :
  assert property (@(posedge clk) disable iff (!rst_n) !mshr_trk_line)
  else $error("%m: an MSHR and a relocation tracker lock one line");

  a_excl_mshr_trk_loc :
  assert property (@(posedge clk) disable iff (!rst_n) !mshr_trk_loc)
  else $error("%m: an MSHR and a relocation tracker lock one location");

  a_excl_mshr_trk_dent :
  assert property (@(posedge clk) disable iff (!rst_n) !mshr_trk_dent)
  else $error("%m: an MSHR and a relocation tracker lock one data entry");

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

  a_excl_wbt_line :
  assert property (@(posedge clk) disable iff (!rst_n) !wbt_line_twice)
  else $error("%m: two writeback trackers lock one line");

  a_excl_mshr_wbt_line :
  assert property (@(posedge clk) disable iff (!rst_n) !mshr_wbt_line)
  else $error("%m: an MSHR and a writeback tracker lock one line");

endmodule

`default_nettype none

bind bslc_sctl_dec bslc_sctl_dec_excl_chk #(
    .MSHRS   (MSHRS),
    .WBTS    (WBTS),
    .ROW_W   (ROW_W),
    .DENT_W  (DENT_W),
    .TRACKERS(TRACKERS),
    .WAYS    (WAYS)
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
    .mshr_skew     (u_mshr.mshr_skew),
    .mshr_dent_lock(u_mshr.mshr_dent_lock),
    .mshr_dent     (u_mshr.mshr_dent),
    .trk_busy      (u_reloc.trk_busy_q),
    .trk_tag       (u_reloc.trk_tag_q),
    .trk_dent      (u_reloc.trk_dent),
    .cap_row       (u_reloc.reloc_cap_row_q),
    .wbt_valid     (sdat_wbt_valid),
    .wbt_tag       (sdat_wbt_tag)
);

`default_nettype wire
