// Data-op queue with separate issue and retire pointers so that a held op can replay.
module bslc_sdat_dopq #(
    parameter DEPTH = 32,
    parameter WIDTH = 78,
    parameter CNT_W = 7
) (
    input              clk,
    input              rst_n,
    input              push,
    input  [WIDTH-1:0] push_entry,
    input              issue,
    input              retire,
    input              rewind,
    output             head_valid,
    output [WIDTH-1:0] head_entry,
    output [CNT_W-1:0] enq_count,
    output [CNT_W-1:0] ret_count,
    output             credit
);

  localparam PTR_W = $clog2(DEPTH);

  // STORAGE
  reg [WIDTH-1:0] entry_q     [0:DEPTH-1];
  reg [  PTR_W:0] wr_ptr_q;
  reg [  PTR_W:0] iss_ptr_q;
  reg [  PTR_W:0] ret_ptr_q;
  reg [CNT_W-1:0] enq_count_q;
  reg [CNT_W-1:0] ret_count_q;
  reg             credit_q;

  always @(posedge clk) begin
    if (push) entry_q[wr_ptr_q[PTR_W-1:0]] <= push_entry;
  end

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q    <= {(PTR_W + 1) {1'b0}};
      iss_ptr_q   <= {(PTR_W + 1) {1'b0}};
      ret_ptr_q   <= {(PTR_W + 1) {1'b0}};
      enq_count_q <= {CNT_W{1'b0}};
      ret_count_q <= {CNT_W{1'b0}};
      credit_q    <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q    <= wr_ptr_q + 1'b1;
        enq_count_q <= enq_count_q + 1'b1;
      end
      if (rewind) iss_ptr_q <= ret_ptr_q;
      else if (issue) iss_ptr_q <= iss_ptr_q + 1'b1;
      if (retire) begin
        ret_ptr_q   <= ret_ptr_q + 1'b1;
        ret_count_q <= ret_count_q + 1'b1;
      end
      credit_q <= retire;
    end
  end

  // HEAD REGISTER
  // The head is registered so that issue sees it straight from a flop. The
  // late issue and rewind decisions only pick one of three prepared entries.
  wire [PTR_W:0] iss_ptr_inc = iss_ptr_q + 1'b1;
  wire [PTR_W:0] iss_ptr_next = rewind ? ret_ptr_q : issue ? iss_ptr_inc : iss_ptr_q;
  wire [PTR_W:0] wr_ptr_next = push ? wr_ptr_q + 1'b1 : wr_ptr_q;
  wire [WIDTH-1:0] entry_cur = (iss_ptr_q == wr_ptr_q) ? push_entry : entry_q[iss_ptr_q[PTR_W-1:0]];
  wire [WIDTH-1:0] entry_inc = (iss_ptr_inc == wr_ptr_q) ? push_entry :
                               entry_q[iss_ptr_inc[PTR_W-1:0]];
  wire [WIDTH-1:0] entry_ret = (ret_ptr_q == wr_ptr_q) ? push_entry : entry_q[ret_ptr_q[PTR_W-1:0]];
  reg [WIDTH-1:0] head_q;
  reg head_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_q       <= {WIDTH{1'b0}};
    end else begin
      head_valid_q <= iss_ptr_next != wr_ptr_next;
      head_q       <= rewind ? entry_ret : issue ? entry_inc : entry_cur;
    end
  end

  assign head_valid = head_valid_q;
  assign head_entry = head_q;
  assign enq_count  = enq_count_q;
  assign ret_count  = ret_count_q;
  assign credit     = credit_q;

endmodule
