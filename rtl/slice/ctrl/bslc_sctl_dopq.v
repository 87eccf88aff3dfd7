// Commit-order queue in front of the data-op and fetch channels.
module bslc_sctl_dopq (
    input clk,
    input rst_n,

    input        dopq_push_first,
    input [101:0] dopq_first,
    input        dopq_push_second,
    input [101:0] dopq_second,

    output        dopq_out_valid,
    output [101:0] dopq_out,
    output [ 4:0] dopq_count,

    // entries that will allocate a writeback tracker lock their line already
    input  [31:0] dopq_cmp_tag_s6,
    output        dopq_lock_s7
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_sctl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PTR_W = 4;

  reg [SCTL_Q_W-1:0] dopq_mem_q[0:SCTL_Q_DEPTH-1];
  reg [SCTL_Q_DEPTH-1:0] dopq_valid_q;
  reg [PTR_W-1:0] dopq_rd_ptr_q;
  reg [PTR_W-1:0] dopq_wr_ptr_q;
  reg [4:0] dopq_count_q;
  reg dopq_lock_q;

  integer i;

  // WRITE SIDE
  // Two entries can enter in one commit, the victim read always first.
  wire dopq_pop = (dopq_count_q != 5'd0);
  wire [PTR_W-1:0] dopq_wr_next = dopq_wr_ptr_q + 1'b1;
  wire [PTR_W-1:0] dopq_second_ptr = dopq_push_first ? dopq_wr_next : dopq_wr_ptr_q;
  wire [1:0] dopq_push_count = {1'b0, dopq_push_first} + {1'b0, dopq_push_second};

  always @(posedge clk) begin
    if (dopq_push_first) begin
      dopq_mem_q[dopq_wr_ptr_q] <= dopq_first;
    end
    if (dopq_push_second) begin
      dopq_mem_q[dopq_second_ptr] <= dopq_second;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dopq_rd_ptr_q <= {PTR_W{1'b0}};
      dopq_wr_ptr_q <= {PTR_W{1'b0}};
      dopq_count_q  <= 5'd0;
      dopq_valid_q  <= {SCTL_Q_DEPTH{1'b0}};
    end else begin
      dopq_wr_ptr_q <= dopq_wr_ptr_q + {2'd0, dopq_push_count};
      if (dopq_pop) begin
        dopq_rd_ptr_q <= dopq_rd_ptr_q + 1'b1;
      end
      dopq_count_q <= dopq_count_q + {3'd0, dopq_push_count} - {4'd0, dopq_pop};
      for (i = 0; i < SCTL_Q_DEPTH; i = i + 1) begin
        if ((dopq_push_first && (dopq_wr_ptr_q == i[PTR_W-1:0])) ||
            (dopq_push_second && (dopq_second_ptr == i[PTR_W-1:0]))) begin
          dopq_valid_q[i] <= 1'b1;
        end else if (dopq_pop && (dopq_rd_ptr_q == i[PTR_W-1:0])) begin
          dopq_valid_q[i] <= 1'b0;
        end
      end
    end
  end

  // LOCK COMPARE
  reg dopq_lock_c;
  always @* begin
    dopq_lock_c = 1'b0;
    for (i = 0; i < SCTL_Q_DEPTH; i = i + 1) begin
      if (dopq_valid_q[i] && dopq_mem_q[i][SCTL_Q_LOCK_BIT] &&
          (dopq_mem_q[i][SCTL_Q_TAG_LSB+:32] == dopq_cmp_tag_s6)) begin
        dopq_lock_c = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dopq_lock_q <= 1'b0;
    end else begin
      dopq_lock_q <= dopq_lock_c;
    end
  end

  assign dopq_out_valid = dopq_pop;
  assign dopq_out       = dopq_mem_q[dopq_rd_ptr_q];
  assign dopq_count     = dopq_count_q;
  assign dopq_lock_s7   = dopq_lock_q;

endmodule
