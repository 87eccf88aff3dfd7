// Show-ahead FIFO on a flop array.
module bslc_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input                        clk,
    input                        rst_n,
    input                        push,
    input  [          WIDTH-1:0] push_data,
    input                        pop,
    output [          WIDTH-1:0] pop_data,
    output                       empty,
    output                       full,
    output [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam [31:0] LAST_INDEX = DEPTH - 1;
  localparam [31:0] DEPTH_WORD = DEPTH;
  localparam [PTR_W-1:0] LAST_PTR = LAST_INDEX[PTR_W-1:0];
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH_WORD[COUNT_W-1:0];

  // STORAGE AND POINTERS
  reg  [  WIDTH-1:0] fifo_mem_q                                         [0:DEPTH-1];
  reg  [  PTR_W-1:0] fifo_rd_ptr_q;
  reg  [  PTR_W-1:0] fifo_wr_ptr_q;
  reg  [COUNT_W-1:0] fifo_count_q;

  // A push into a full FIFO is taken only together with a pop, which frees the
  // slot at the same edge. Illegal pushes and pops are dropped to keep the
  // pointers consistent; the bound checker flags them.
  wire               fifo_empty = (fifo_count_q == {COUNT_W{1'b0}});
  wire               fifo_full = (fifo_count_q == FULL_COUNT);
  wire               fifo_pop_ok = pop && !fifo_empty;
  wire               fifo_push_ok = push && (!fifo_full || fifo_pop_ok);

  // DATA
  always @(posedge clk) begin
    if (fifo_push_ok) begin
      fifo_mem_q[fifo_wr_ptr_q] <= push_data;
    end
  end

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_rd_ptr_q <= {PTR_W{1'b0}};
      fifo_wr_ptr_q <= {PTR_W{1'b0}};
      fifo_count_q  <= {COUNT_W{1'b0}};
    end else begin
      if (fifo_push_ok) begin
        fifo_wr_ptr_q <= (fifo_wr_ptr_q == LAST_PTR) ? {PTR_W{1'b0}} : fifo_wr_ptr_q + 1'b1;
      end
      if (fifo_pop_ok) begin
        fifo_rd_ptr_q <= (fifo_rd_ptr_q == LAST_PTR) ? {PTR_W{1'b0}} : fifo_rd_ptr_q + 1'b1;
      end
      if (fifo_push_ok && !fifo_pop_ok) begin
        fifo_count_q <= fifo_count_q + 1'b1;
      end else if (fifo_pop_ok && !fifo_push_ok) begin
        fifo_count_q <= fifo_count_q - 1'b1;
      end
    end
  end

  // READ MUX
  // Pointer values past DEPTH-1 never occur. They read zero so that the mux
  // is fully specified when DEPTH is not a power of two.
  wire [WIDTH-1:0] fifo_read_word[0:(1<<PTR_W)-1];

  genvar i;
  generate
    for (i = 0; i < (1 << PTR_W); i = i + 1) begin : g_read
      if (i < DEPTH) begin : g_entry
        assign fifo_read_word[i] = fifo_mem_q[i];
      end else begin : g_unused
        assign fifo_read_word[i] = {WIDTH{1'b0}};
      end
    end
  endgenerate

  // OUTPUTS
  assign pop_data = fifo_read_word[fifo_rd_ptr_q];
  assign empty    = fifo_empty;
  assign full     = fifo_full;
  assign count    = fifo_count_q;

endmodule
