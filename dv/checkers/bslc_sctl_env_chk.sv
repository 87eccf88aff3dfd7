// What the data side guarantees the slice control, as the proofs assume it.
module bslc_sctl_env_chk #(
    parameter int MSHRS = 64
) (
    input logic       clk,
    input logic       rst_n,
    input logic       sctl_dop_valid,
    input logic [3:0] sctl_dop_kind,
    input logic       sctl_fetch_valid,
    input logic [5:0] sctl_fetch_mshr,
    input logic       sdat_wbt_credit,
    input logic       sdat_victim_retire,
    input logic       sdat_mshr_done,
    input logic [5:0] sdat_mshr_done_idx
);

  `include "bslc_sctl_defs.vh"

  // OUTSTANDING WORK
  wire victim_read = sctl_dop_valid && sctl_dop_kind == SCTL_DOP_VICTIM_RD;
  wire wbt_alloc = victim_read || (sctl_dop_valid && sctl_dop_kind == SCTL_DOP_WR_AROUND);

  int unsigned wbt_used;
  int unsigned victim_reads;
  logic [63:0] fetched;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbt_used     <= 0;
      victim_reads <= 0;
      fetched      <= '0;
    end else begin
      wbt_used     <= wbt_used + int'(wbt_alloc) - int'(sdat_wbt_credit);
      victim_reads <= victim_reads + int'(victim_read) - int'(sdat_victim_retire);
      if (sdat_mshr_done) fetched[sdat_mshr_done_idx] <= 1'b0;
      if (sctl_fetch_valid) fetched[sctl_fetch_mshr] <= 1'b1;
    end
  end

  a_env_wbt_credit :
  assert property (@(posedge clk) disable iff (!rst_n) !sdat_wbt_credit || wbt_used != 0)
  else $error("%m: tracker credit with no tracker taken");

  a_env_victim_retire :
  assert property (@(posedge clk) disable iff (!rst_n) !sdat_victim_retire || victim_reads != 0)
  else $error("%m: victim read retired that was never queued");

  a_env_fill_after_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sdat_mshr_done || (int'(sdat_mshr_done_idx) < MSHRS && fetched[sdat_mshr_done_idx]))
  else $error("%m: fill of MSHR %0d completed without its fetch", sdat_mshr_done_idx);

endmodule
