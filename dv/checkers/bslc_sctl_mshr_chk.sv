module bslc_sctl_mshr_chk #(
    parameter int MSHRS  = 64,
    parameter int ROW_W  = 10,
    parameter int DENT_W = 14
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [       MSHRS-1:0] valid,
    input logic [       MSHRS-1:0] install,
    input logic [            31:0] line       [MSHRS],
    input logic [             3:0] way        [MSHRS],
    input logic [       ROW_W-1:0] row        [MSHRS],
    input logic [       MSHRS-1:0] skew,
    input logic [       MSHRS-1:0] dent_lock,
    input logic [MSHRS*DENT_W-1:0] dent,
    input logic                    alloc_valid,
    input logic [             5:0] alloc_idx
);

  logic dup_line;
  logic dup_loc;
  logic dup_dent;
  always_comb begin
    dup_line = 1'b0;
    dup_loc  = 1'b0;
    dup_dent = 1'b0;
    for (int i = 0; i < MSHRS; i++) begin
      if (valid[i] || dent_lock[i]) begin
        for (int j = i + 1; j < MSHRS; j++) begin
          if (valid[i] && valid[j] && line[i] == line[j]) dup_line = 1'b1;
          if (valid[i] && valid[j] && install[i] && install[j] && way[i] == way[j] &&
              row[i] == row[j] && skew[i] == skew[j])
            dup_loc = 1'b1;
          if (dent_lock[i] && dent_lock[j] && dent[DENT_W*i+:DENT_W] == dent[DENT_W*j+:DENT_W])
            dup_dent = 1'b1;
        end
      end
    end
  end

  a_line_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !dup_line)
  else $error("%m: two MSHRs hold one line");

  a_loc_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !dup_loc)
  else $error("%m: two MSHRs hold one location");

  a_dent_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !dup_dent)
  else $error("%m: two MSHRs hold one data entry");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !valid[alloc_idx])
  else $error("%m: allocation of busy MSHR %0d", $sampled(alloc_idx));

endmodule

`default_nettype none

bind bslc_sctl_mshr bslc_sctl_mshr_chk #(
    .MSHRS (MSHRS),
    .ROW_W (ROW_W),
    .DENT_W(DENT_W)
) u_mshr_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .valid      (mshr_valid_q),
    .install    (mshr_install_q),
    .line       (mshr_line_q),
    .way        (mshr_way_q),
    .row        (mshr_row_q),
    .skew       (mshr_skew),
    .dent_lock  (mshr_dent_lock),
    .dent       (mshr_dent),
    .alloc_valid(mshr_alloc_valid),
    .alloc_idx  (mshr_alloc_idx)
);

`default_nettype wire
