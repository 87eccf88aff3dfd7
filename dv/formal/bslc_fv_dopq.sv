module bslc_fv_dopq (
    input logic         clk,
    input logic         push_first,
    input logic [101:0] first,
    input logic         push_second,
    input logic [101:0] second,
    input logic [ 31:0] cmp_tag
);

  `include "bslc_sctl_defs.vh"

  // RESET
  // One reset at the start of every trace.
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  logic         out_valid;
  logic [101:0] out;
  logic [  4:0] count;
  logic         lock;

  bslc_sctl_dopq u_dopq (
      .clk             (clk),
      .rst_n           (rst_n),
      .dopq_push_first (push_first),
      .dopq_first      (first),
      .dopq_push_second(push_second),
      .dopq_second     (second),
      .dopq_out_valid  (out_valid),
      .dopq_out        (out),
      .dopq_count      (count),
      .dopq_cmp_tag_s6 (cmp_tag),
      .dopq_lock_s7    (lock)
  );

  // ENVIRONMENT ASSUMPTIONS
  // Admission at S0 keeps room for every entry an op can push at S8.
  always_comb begin
    if (rst_n) assume (int'(count) + int'(push_first) + int'(push_second) <= SCTL_Q_DEPTH);
  end

  // INDUCTION LEMMAS
  // The pointers and the count agree, and the watched entry sits where the
  // checker expects it. Both are proved with the properties they support.
  wire [3:0] rd_ptr = u_dopq.dopq_rd_ptr_q;
  wire [3:0] wr_ptr = u_dopq.dopq_wr_ptr_q;
  wire [3:0] watched_ptr = rd_ptr + u_dopq.u_dopq_chk.ahead[3:0];

  always_comb begin
    if (rst_n) begin
      assert (int'(count) <= SCTL_Q_DEPTH && wr_ptr == rd_ptr + count[3:0]);
      assert (!u_dopq.u_dopq_chk.watching ||
              u_dopq.dopq_mem_q[watched_ptr] == u_dopq.u_dopq_chk.watched);
    end
  end

endmodule
