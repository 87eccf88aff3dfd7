// Pass-through read buffer: beat stage, pair ring and beat RAM.
module bslc_port_ptb (
    input clk,
    input rst_n,

    // pass-through read data
    input         pt_rvalid,
    input [255:0] pt_rdata,
    input [  1:0] pt_rresp,
    input         pt_rlast,

    // pair reservation
    input        split_ptb_rsv,
    input  [7:0] split_rsv_lines,
    output [7:0] ptb_free_pairs,
    output [6:0] ptb_alloc_slot,
    input        split_ptr_push,
    input  [6:0] split_ptr_base,

    // fill state
    output         ptb_bfill_valid,
    output [  6:0] ptb_bfill_slot,
    output         ptb_bfill_half,
    output [255:0] ptb_filled,

    // beat read
    input          ptb_re,
    input  [  7:0] ptb_raddr,
    input          ptb_drain,
    output [257:0] ptb_rdata
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_axi.vh"
  `include "bslc_port_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [PORT_SLOT_CNT_W-1:0] RING_SIZE = PORT_PTB_PAIRS;

  integer i;

  // PAIR RING
  reg [PORT_SLOT_CNT_W-1:0] ring_alloc_q;
  reg [PORT_SLOT_CNT_W-1:0] ring_free_q;
  reg [PORT_PTB_PAIRS-1:0] ring_drained_q;
  reg [2*PORT_PTB_PAIRS-1:0] ring_filled_q;

  wire [PORT_SLOT_CNT_W-1:0] ring_used = ring_alloc_q - ring_free_q;
  wire [PORT_PTB_PAIR_W-1:0] ring_free_slot = ring_free_q[PORT_PTB_PAIR_W-1:0];
  wire ring_reclaim = (ring_used != {PORT_SLOT_CNT_W{1'b0}}) && ring_drained_q[ring_free_slot];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_alloc_q <= {PORT_SLOT_CNT_W{1'b0}};
      ring_free_q  <= {PORT_SLOT_CNT_W{1'b0}};
    end else begin
      if (split_ptb_rsv) begin
        ring_alloc_q <= ring_alloc_q + split_rsv_lines;
      end
      if (ring_reclaim) begin
        ring_free_q <= ring_free_q + 1'b1;
      end
    end
  end

  // BEAT STAGE
  reg         beat_valid_q;
  reg [255:0] beat_data_q;
  reg [  1:0] beat_resp_q;
  reg         beat_last_q;
  reg [  7:0] beat_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= pt_rvalid;
    end
  end

  always @(posedge clk) begin
    if (pt_rvalid) begin
      beat_data_q <= pt_rdata;
      beat_resp_q <= pt_rresp;
      beat_last_q <= pt_rlast;
    end
  end

  // The order queue holds one entry per outstanding read, so it never fills,
  // and a beat never arrives without an entry. The checker watches both.
  wire [PORT_PTB_PAIR_W-1:0] order_base;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       order_empty;
  wire                       order_full;
  wire [                5:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                       order_pop = beat_valid_q && beat_last_q;

  bslc_fifo #(
      .WIDTH(PORT_PTB_PAIR_W),
      .DEPTH(BSLC_MAX_RD_OUT)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (split_ptr_push),
      .push_data(split_ptr_base),
      .pop      (order_pop),
      .pop_data (order_base),
      .empty    (order_empty),
      .full     (order_full),
      .count    (order_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= 8'd0;
    end else if (beat_valid_q) begin
      beat_count_q <= beat_last_q ? 8'd0 : beat_count_q + 8'd1;
    end
  end

  wire [PORT_PTB_PAIR_W-1:0] beat_slot = order_base + beat_count_q[7:1];
  wire beat_half = beat_count_q[0];
  wire [PORT_PTB_BEAT_W-1:0] beat_waddr = {beat_slot, beat_half};

  // BEAT RAM
  // An EXOKAY never reaches the master, because exclusives are served as
  // normal accesses.
  wire [1:0] beat_resp = (beat_resp_q == BSLC_RESP_EXOKAY) ? BSLC_RESP_OKAY : beat_resp_q;

  bslc_ram_1r1w #(
      .WIDTH(PORT_ROB_COL_W),
      .DEPTH(2 * PORT_PTB_PAIRS)
  ) u_beat_ram (
      .clk  (clk),
      .we   (beat_valid_q),
      .waddr(beat_waddr),
      .wdata({beat_resp, beat_data_q}),
      .re   (ptb_re),
      .raddr(ptb_raddr),
      .rdata(ptb_rdata)
  );

  // FILL AND DRAIN STATE
  wire [PORT_PTB_PAIR_W-1:0] drain_slot = ptb_raddr[PORT_PTB_BEAT_W-1:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_filled_q  <= {2 * PORT_PTB_PAIRS{1'b0}};
      ring_drained_q <= {PORT_PTB_PAIRS{1'b0}};
    end else begin
      for (i = 0; i < PORT_PTB_PAIRS; i = i + 1) begin
        if (ring_reclaim && (ring_free_slot == i[PORT_PTB_PAIR_W-1:0])) begin
          ring_filled_q[2*i+:2] <= 2'b00;
          ring_drained_q[i]     <= 1'b0;
        end else begin
          if (beat_valid_q && (beat_slot == i[PORT_PTB_PAIR_W-1:0])) begin
            ring_filled_q[2*i+beat_half] <= 1'b1;
          end
          if (ptb_re && ptb_drain && (drain_slot == i[PORT_PTB_PAIR_W-1:0])) begin
            ring_drained_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  // OUTPUTS
  assign ptb_free_pairs  = RING_SIZE - ring_used;
  assign ptb_alloc_slot  = ring_alloc_q[PORT_PTB_PAIR_W-1:0];
  assign ptb_bfill_valid = beat_valid_q;
  assign ptb_bfill_slot  = beat_slot;
  assign ptb_bfill_half  = beat_half;
  assign ptb_filled      = ring_filled_q;

endmodule
