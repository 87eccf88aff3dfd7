// Write-data buffer of line data and byte masks, one slot per credited write.
module bslc_sdat_wdb #(
    parameter LINES = 32,
    parameter IDX_W = 5
) (
    input              clk,
    input              rst_n,
    input              in_valid,
    input  [    511:0] in_data,
    input  [     63:0] in_mask,
    output [IDX_W-1:0] in_slot,
    input              rd_en,
    input  [IDX_W-1:0] rd_slot,
    output [    575:0] rd_line,
    input              free_valid,
    input  [IDX_W-1:0] free_slot,
    output             credit
);

  // SLOT STATE
  // A slot is freed when its op retires rather than when it issues, because
  // an op that is sent back by the refetch hold reads its slot again.
  reg     [LINES-1:0] busy_q;
  reg                 credit_q;
  reg     [IDX_W-1:0] pick;
  integer             i;

  always @(*) begin
    pick = {IDX_W{1'b0}};
    for (i = LINES - 1; i >= 0; i = i - 1) begin
      if (!busy_q[i]) pick = i[IDX_W-1:0];
    end
  end

  assign in_slot = pick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= {LINES{1'b0}};
      credit_q <= 1'b0;
    end else begin
      for (i = 0; i < LINES; i = i + 1) begin
        if (in_valid && pick == i[IDX_W-1:0]) busy_q[i] <= 1'b1;
        else if (free_valid && free_slot == i[IDX_W-1:0]) busy_q[i] <= 1'b0;
      end
      credit_q <= free_valid;
    end
  end

  assign credit = credit_q;

  // LINE STORAGE
  bslc_ram_1r1w #(
      .WIDTH(576),
      .DEPTH(LINES)
  ) u_wdb_ram (
      .clk  (clk),
      .we   (in_valid),
      .waddr(pick),
      .wdata({in_mask, in_data}),
      .re   (rd_en),
      .raddr(rd_slot),
      .rdata(rd_line)
  );

endmodule
