// Port write buffer: W beat intake, line assembly and pass-through store and forward.
module bslc_port_wbuf #(
    parameter PORT = 0
) (
    input clk,
    input rst_n,

    // accepted AW
    input         wrc_aw_push,
    input  [ 3:0] wrc_aw_txn,
    input         wrc_aw_pass,
    input  [39:0] s_axi_awaddr,
    input  [ 7:0] s_axi_awlen,
    input  [ 2:0] s_axi_awsize,
    input  [ 1:0] s_axi_awburst,
    input  [ 3:0] s_axi_awcache,
    input  [ 2:0] s_axi_awprot,
    input  [ 3:0] s_axi_awqos,
    input  [ 3:0] s_axi_awuser,
    output        wbuf_aw_full,

    // upstream W
    input  [255:0] s_axi_wdata,
    input  [ 31:0] s_axi_wstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    input          s_axi_wlast,   // implied by AWLEN, compared by the checker
    /* verilator lint_on UNUSEDSIGNAL */
    input          s_axi_wvalid,
    output         s_axi_wready,

    // progress toward the B tracker
    output       wbuf_line_valid,
    output [3:0] wbuf_line_txn,
    output [6:0] wbuf_line_idx,
    output       wbuf_done_valid,
    output [3:0] wbuf_done_txn,
    output       wbuf_ptaw_sent,
    output [3:0] wbuf_ptaw_txn,

    // lines acknowledged by the slices
    input [ 3:0] wrc_free_valid,
    input [27:0] wrc_free_line,

    // line writes toward the VOQs
    output         wbuf_wl_valid,
    output [  1:0] wbuf_wl_slice,
    output [ 47:0] wbuf_wl_req,
    input          voq_wr_take,
    output [511:0] wbuf_wl_data,
    output [ 63:0] wbuf_wl_mask,

    // pass-through AW and W
    output [ 39:0] pt_awaddr,
    output [  7:0] pt_awlen,
    output [  2:0] pt_awsize,
    output [  1:0] pt_awburst,
    output         pt_awlock,
    output [  3:0] pt_awcache,
    output [  2:0] pt_awprot,
    output [  3:0] pt_awqos,
    output         pt_awvalid,
    input          pt_awready,
    output [255:0] pt_wdata,
    output [ 31:0] pt_wstrb,
    output         pt_wlast,
    output         pt_wvalid,
    input          pt_wready
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_axi.vh"
  `include "bslc_req.vh"
  `include "bslc_port_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] PORT_ID = PORT;
  localparam AW_REC_W = 4 + 1 + 40 + 8 + 3 + 2 + 4 + 3 + 4 + 4;
  localparam WISS_W = 32 + 2 + 1 + 4 + 7;
  localparam PTAW_W = 4 + 40 + 8 + 3 + 2 + 4 + 3 + 4;
  localparam PTW_W = 7 + 9;
  localparam LF_W = 2 * PORT_WBUF_COL_W + 2;
  localparam WISS_CNT_W = $clog2(PORT_WISS_DEPTH + 1);
  localparam LF_CNT_W = $clog2(PORT_PTW_LINES + 1);
  localparam [WISS_CNT_W:0] WISS_LIMIT = PORT_WISS_DEPTH;
  localparam [LF_CNT_W:0] LF_LIMIT = PORT_PTW_LINES;

  integer i;

  // AW QUEUE
  wire [AW_REC_W-1:0] aw_in = {
    s_axi_awuser,
    s_axi_awqos,
    s_axi_awprot,
    s_axi_awcache,
    s_axi_awburst,
    s_axi_awsize,
    s_axi_awlen,
    s_axi_awaddr,
    wrc_aw_pass,
    wrc_aw_txn
  };
  wire [AW_REC_W-1:0] aw_head;
  wire aw_empty;
  wire aw_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] aw_count;
  wire wiss_full;  // credited
  wire lf_full;  // credited
  wire ptaw_full;  // one entry per outstanding write
  wire ptw_full;
  wire [4:0] ptaw_count;
  wire [4:0] ptw_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bslc_fifo #(
      .WIDTH(AW_REC_W),
      .DEPTH(PORT_AW_DEPTH)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wrc_aw_push),
      .push_data(aw_in),
      .pop      (aw_pop),
      .pop_data (aw_head),
      .empty    (aw_empty),
      .full     (wbuf_aw_full),
      .count    (aw_count)
  );

  // SLOT RING
  reg  [PORT_SLOT_CNT_W-1:0] ring_alloc_q;
  reg  [PORT_SLOT_CNT_W-1:0] ring_free_q;
  reg  [BSLC_WBUF_LINES-1:0] ring_freed_q;

  wire [PORT_SLOT_CNT_W-1:0] ring_used = ring_alloc_q - ring_free_q;
  wire                       ring_has_space = ring_used != 8'd128;
  wire [                6:0] ring_free_slot = ring_free_q[6:0];
  wire                       ring_reclaim = (ring_used != 8'd0) && ring_freed_q[ring_free_slot];

  // W WALKER
  reg                        w_valid_q;
  reg  [                3:0] w_txn_q;
  reg                        w_pass_q;
  reg  [               39:0] w_addr_q;
  reg  [                7:0] w_len_q;
  reg  [                2:0] w_size_q;
  reg  [                1:0] w_burst_q;
  reg  [                3:0] w_cache_q;
  reg  [                2:0] w_prot_q;
  reg  [                3:0] w_qos_q;
  reg  [                3:0] w_part_q;
  reg  [               39:0] w_start_q;
  reg  [                7:0] w_left_q;
  reg                        w_open_q;  // a cacheable line is being assembled
  reg  [                6:0] w_line_q;
  reg  [                6:0] w_base_q;
  reg                        w_odd_q;  // pass-through beat parity

  wire [               11:0] w_walk_next;
  wire                       w_walk_change;

  bslc_port_walk u_walk (
      .walk_addr       (w_addr_q[11:0]),
      .walk_len        (w_len_q[3:0]),
      .walk_size       (w_size_q),
      .walk_burst      (w_burst_q),
      .walk_next       (w_walk_next),
      .walk_line_change(w_walk_change)
  );

  wire w_last = w_left_q == 8'd0;
  wire w_need_line = w_pass_q ? !w_odd_q : !w_open_q;
  wire w_line_last = w_pass_q ? (w_odd_q || w_last) : (w_last || w_walk_change);

  // STAGE Q REGISTERS
  reg wq_valid_q;
  reg [255:0] wq_data_q;
  reg [31:0] wq_strb_q;
  reg wq_half_q;
  reg [6:0] wq_line_q;
  reg wq_first_q;
  reg wq_line_last_q;
  reg wq_burst_last_q;
  reg wq_pass_q;
  reg [3:0] wq_txn_q;
  reg [33:0] wq_la_q;
  reg wq_alloc_q;
  reg [3:0] wq_part_q;

  // W READY
  wire [WISS_CNT_W-1:0] wiss_count;
  wire [WISS_CNT_W:0] wiss_committed = {1'b0, wiss_count} +
      {{WISS_CNT_W{1'b0}}, wq_valid_q && wq_line_last_q && !wq_pass_q};
  wire w_ready = w_valid_q && (!w_need_line || ring_has_space) && (wiss_committed < WISS_LIMIT);
  wire w_take = s_axi_wvalid && w_ready;
  wire [6:0] w_line = w_need_line ? ring_alloc_q[6:0] : w_line_q;

  assign aw_pop = !aw_empty && (!w_valid_q || (w_take && w_last));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_open_q  <= 1'b0;
      w_odd_q   <= 1'b0;
    end else begin
      if (aw_pop) begin
        w_valid_q <= 1'b1;
        w_open_q  <= 1'b0;
        w_odd_q   <= 1'b0;
      end else if (w_take) begin
        w_valid_q <= !w_last;
        w_open_q  <= !w_line_last;
        w_odd_q   <= !w_odd_q;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_pop) begin
      w_txn_q   <= aw_head[3:0];
      w_pass_q  <= aw_head[4];
      w_addr_q  <= aw_head[44:5];
      w_start_q <= aw_head[44:5];
      w_len_q   <= aw_head[52:45];
      w_left_q  <= aw_head[52:45];
      w_size_q  <= aw_head[55:53];
      w_burst_q <= aw_head[57:56];
      w_cache_q <= aw_head[61:58];
      w_prot_q  <= aw_head[64:62];
      w_qos_q   <= aw_head[68:65];
      w_part_q  <= aw_head[72:69];
    end else if (w_take) begin
      w_addr_q[11:0] <= w_walk_next;
      w_left_q       <= w_left_q - 8'd1;
    end
    if (w_take) begin
      w_line_q <= w_line;
      if (w_pass_q && !w_odd_q && (w_left_q == w_len_q)) begin
        w_base_q <= w_line;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_valid_q <= 1'b0;
    end else begin
      wq_valid_q <= w_take;
    end
  end

  always @(posedge clk) begin
    if (w_take) begin
      wq_data_q       <= s_axi_wdata;
      wq_strb_q       <= s_axi_wstrb;
      wq_half_q       <= w_pass_q ? w_odd_q : w_addr_q[5];
      wq_line_q       <= w_line;
      wq_first_q      <= w_need_line;
      wq_line_last_q  <= w_line_last;
      wq_burst_last_q <= w_last;
      wq_pass_q       <= w_pass_q;
      wq_txn_q        <= w_txn_q;
      wq_la_q         <= w_addr_q[39:6];
      wq_alloc_q      <= w_cache_q[BSLC_CACHE_WALLOC];
      wq_part_q       <= w_part_q;
    end
  end

  // pass-through record, pushed once its last beat is in the RAM
  reg [PTAW_W-1:0] pt_rec_aw_q;
  reg [ PTW_W-1:0] pt_rec_w_q;

  always @(posedge clk) begin
    if (w_take && w_last && w_pass_q) begin
      pt_rec_aw_q <= {
        w_qos_q, w_prot_q, w_cache_q, w_burst_q, w_size_q, w_len_q, w_start_q, w_txn_q
      };
      pt_rec_w_q <= {{1'b0, w_len_q} + 9'd1, (w_left_q == w_len_q) ? w_line : w_base_q};
    end
  end

  // LINE ASSEMBLY
  reg [511:0] asm_data_q;
  reg [ 63:0] asm_mask_q;
  reg [511:0] asm_data;
  reg [ 63:0] asm_mask;

  always @(*) begin
    asm_data = wq_first_q ? 512'd0 : asm_data_q;
    asm_mask = wq_first_q ? 64'd0 : asm_mask_q;
    for (i = 0; i < BSLC_BEAT_BYTES; i = i + 1) begin
      if (wq_strb_q[i]) begin
        asm_data[256*wq_half_q+8*i+:8] = wq_data_q[8*i+:8];
        asm_mask[32*wq_half_q+i]       = 1'b1;
      end
    end
  end

  wire wq_cache = wq_valid_q && !wq_pass_q;
  wire wq_complete = wq_cache && wq_line_last_q;

  always @(posedge clk) begin
    if (wq_cache) begin
      asm_data_q <= asm_data;
      asm_mask_q <= asm_mask;
    end
  end

  // RAM WRITE PORT
  wire ram_we0 = wq_complete || (wq_valid_q && wq_pass_q && !wq_half_q);
  wire ram_we1 = wq_complete || (wq_valid_q && wq_pass_q && wq_half_q);
  wire [PORT_WBUF_COL_W-1:0] ram_wdata0 = wq_pass_q ? {wq_strb_q, wq_data_q} :
      {asm_mask[31:0], asm_data[255:0]};
  wire [PORT_WBUF_COL_W-1:0] ram_wdata1 = wq_pass_q ? {wq_strb_q, wq_data_q} :
      {asm_mask[63:32], asm_data[511:256]};

  // LINE WRITE QUEUE
  wire [1:0] wq_slice;

  bslc_port_hash u_hash (
      .hash_la   (wq_la_q),
      .hash_slice(wq_slice)
  );

  wire [WISS_W-1:0] wiss_in = {wq_line_q, wq_part_q, wq_alloc_q, wq_slice, wq_la_q[33:2]};
  wire [WISS_W-1:0] wiss_head;
  wire wiss_empty;

  // FORWARDER READ
  wire [PTW_W-1:0] ptw_head;
  wire ptw_empty;
  reg fwd_first_q;
  reg [7:0] fwd_lines_q;  // lines already read
  wire [8:0] fwd_beats = ptw_head[15:7];
  wire [6:0] fwd_base = ptw_head[6:0];
  wire [7:0] fwd_line_total = fwd_beats[8:1] + {7'd0, fwd_beats[0]};
  wire [7:0] fwd_lines_now = fwd_first_q ? 8'd0 : fwd_lines_q;
  wire fwd_last_line = (fwd_lines_now + 8'd1) == fwd_line_total;
  wire fwd_two = !(fwd_last_line && fwd_beats[0]);

  wire [LF_CNT_W-1:0] lf_count;
  reg fr1_valid_q;
  reg fr2_valid_q;
  wire [LF_CNT_W:0] lf_committed = {1'b0, lf_count} + {{LF_CNT_W{1'b0}}, fr1_valid_q} +
      {{LF_CNT_W{1'b0}}, fr2_valid_q};
  wire fwd_read = !ptw_empty && (lf_committed < LF_LIMIT);
  wire [6:0] fwd_line = fwd_base + fwd_lines_now[6:0];
  wire ptw_pop = fwd_read && fwd_last_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_first_q <= 1'b1;
      fwd_lines_q <= 8'd0;
    end else if (fwd_read) begin
      fwd_first_q <= fwd_last_line;
      fwd_lines_q <= fwd_lines_now + 8'd1;
    end
  end

  wire wl_take = voq_wr_take && !wiss_empty && !fwd_read;

  bslc_fifo #(
      .WIDTH(WISS_W),
      .DEPTH(PORT_WISS_DEPTH)
  ) u_wiss (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wq_complete),
      .push_data(wiss_in),
      .pop      (wl_take),
      .pop_data (wiss_head),
      .empty    (wiss_empty),
      .full     (wiss_full),
      .count    (wiss_count)
  );

  // RAMS
  wire                       ram_re = fwd_read || wl_take;
  wire [                6:0] ram_raddr = fwd_read ? fwd_line : wiss_head[45:39];
  wire [PORT_WBUF_COL_W-1:0] ram_rdata0;
  wire [PORT_WBUF_COL_W-1:0] ram_rdata1;

  bslc_ram_1r1w #(
      .WIDTH(PORT_WBUF_COL_W),
      .DEPTH(BSLC_WBUF_LINES)
  ) u_wbuf_col0 (
      .clk  (clk),
      .we   (ram_we0),
      .waddr(wq_line_q),
      .wdata(ram_wdata0),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata0)
  );

  bslc_ram_1r1w #(
      .WIDTH(PORT_WBUF_COL_W),
      .DEPTH(BSLC_WBUF_LINES)
  ) u_wbuf_col1 (
      .clk  (clk),
      .we   (ram_we1),
      .waddr(wq_line_q),
      .wdata(ram_wdata1),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata1)
  );

  // FORWARDER PIPELINE
  reg [6:0] fr1_line_q;
  reg       fr1_two_q;
  reg       fr1_last_q;
  reg [6:0] fr2_line_q;
  reg       fr2_two_q;
  reg       fr2_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr1_valid_q <= 1'b0;
      fr2_valid_q <= 1'b0;
    end else begin
      fr1_valid_q <= fwd_read;
      fr2_valid_q <= fr1_valid_q;
    end
  end

  always @(posedge clk) begin
    if (fwd_read) begin
      fr1_line_q <= fwd_line;
      fr1_two_q  <= fwd_two;
      fr1_last_q <= fwd_last_line;
    end
    if (fr1_valid_q) begin
      fr2_line_q <= fr1_line_q;
      fr2_two_q  <= fr1_two_q;
      fr2_last_q <= fr1_last_q;
    end
  end

  wire [LF_W-1:0] lf_in = {fr2_last_q, fr2_two_q, ram_rdata1, ram_rdata0};
  wire [LF_W-1:0] lf_head;
  wire            lf_empty;
  reg             lf_half_q;
  reg  [     4:0] aw_ahead_q;  // pass-through AWs sent whose W is not finished

  wire            lf_two = lf_head[LF_W-2];
  wire            lf_last = lf_head[LF_W-1];
  wire            pt_w_valid = !lf_empty && (aw_ahead_q != 5'd0);
  wire            pt_w_last = lf_last && (lf_half_q == lf_two);
  wire            pt_w_take = pt_w_valid && pt_wready;
  wire            lf_pop = pt_w_take && (lf_half_q == lf_two);

  bslc_fifo #(
      .WIDTH(LF_W),
      .DEPTH(PORT_PTW_LINES)
  ) u_ptw_lines (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fr2_valid_q),
      .push_data(lf_in),
      .pop      (lf_pop),
      .pop_data (lf_head),
      .empty    (lf_empty),
      .full     (lf_full),
      .count    (lf_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lf_half_q <= 1'b0;
    end else if (pt_w_take) begin
      lf_half_q <= lf_pop ? 1'b0 : 1'b1;
    end
  end

  // PASS-THROUGH QUEUES
  wire [PTAW_W-1:0] ptaw_head;
  wire              ptaw_empty;
  wire              wq_pt_done = wq_valid_q && wq_pass_q && wq_burst_last_q;
  reg               pt_aw_valid_q;
  reg  [PTAW_W-1:0] pt_aw_q;
  wire              ptaw_load = !ptaw_empty && (!pt_aw_valid_q || pt_awready);
  wire              pt_aw_take = pt_aw_valid_q && pt_awready;

  bslc_fifo #(
      .WIDTH(PTAW_W),
      .DEPTH(PORT_PTQ_DEPTH)
  ) u_ptaw (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wq_pt_done),
      .push_data(pt_rec_aw_q),
      .pop      (ptaw_load),
      .pop_data (ptaw_head),
      .empty    (ptaw_empty),
      .full     (ptaw_full),
      .count    (ptaw_count)
  );

  bslc_fifo #(
      .WIDTH(PTW_W),
      .DEPTH(PORT_PTQ_DEPTH)
  ) u_ptw (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wq_pt_done),
      .push_data(pt_rec_w_q),
      .pop      (ptw_pop),
      .pop_data (ptw_head),
      .empty    (ptw_empty),
      .full     (ptw_full),
      .count    (ptw_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pt_aw_valid_q <= 1'b0;
      aw_ahead_q    <= 5'd0;
    end else begin
      if (ptaw_load) begin
        pt_aw_valid_q <= 1'b1;
      end else if (pt_awready) begin
        pt_aw_valid_q <= 1'b0;
      end
      case ({
        pt_aw_take, pt_w_take && pt_w_last
      })
        2'b10:   aw_ahead_q <= aw_ahead_q + 5'd1;
        2'b01:   aw_ahead_q <= aw_ahead_q - 5'd1;
        default: aw_ahead_q <= aw_ahead_q;
      endcase
    end
  end

  always @(posedge clk) begin
    if (ptaw_load) begin
      pt_aw_q <= ptaw_head;
    end
  end

  // RING UPDATE
  // Cacheable lines return when their slice acknowledges them, pass-through
  // lines once their data has been read out for the forwarder.
  reg [BSLC_WBUF_LINES-1:0] ring_freed_set;

  always @(*) begin
    ring_freed_set = {BSLC_WBUF_LINES{1'b0}};
    for (i = 0; i < 4; i = i + 1) begin
      if (wrc_free_valid[i]) begin
        ring_freed_set[wrc_free_line[7*i+:7]] = 1'b1;
      end
    end
    if (fr2_valid_q) begin
      ring_freed_set[fr2_line_q] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_alloc_q <= {PORT_SLOT_CNT_W{1'b0}};
      ring_free_q  <= {PORT_SLOT_CNT_W{1'b0}};
      ring_freed_q <= {BSLC_WBUF_LINES{1'b0}};
    end else begin
      if (w_take && w_need_line) begin
        ring_alloc_q <= ring_alloc_q + 8'd1;
      end
      if (ring_reclaim) begin
        ring_free_q <= ring_free_q + 8'd1;
      end
      for (i = 0; i < BSLC_WBUF_LINES; i = i + 1) begin
        if (ring_reclaim && (ring_free_slot == i[6:0])) begin
          ring_freed_q[i] <= 1'b0;
        end else if (ring_freed_set[i]) begin
          ring_freed_q[i] <= 1'b1;
        end
      end
    end
  end

  // LINE WRITE REQUEST
  reg [BSLC_REQ_W-1:0] wl_req;

  always @(*) begin
    wl_req = {BSLC_REQ_W{1'b0}};
    wl_req[BSLC_REQ_OP_LSB+:BSLC_REQ_OP_W] = BSLC_OP_WRITE;
    wl_req[BSLC_REQ_ALLOC_BIT] = wiss_head[34];
    wl_req[BSLC_REQ_PART_LSB+:BSLC_PART_W] = wiss_head[38:35];
    wl_req[BSLC_REQ_PORT_LSB+:BSLC_PORT_W] = PORT_ID;
    wl_req[BSLC_REQ_TOKEN_LSB+:BSLC_TOKEN_W] = wiss_head[45:39];
    wl_req[BSLC_REQ_TAG_LSB+:BSLC_TAG_W] = wiss_head[31:0];
  end

  // OUTPUTS
  assign s_axi_wready    = w_ready;
  assign wbuf_line_valid = wq_complete;
  assign wbuf_line_txn   = wq_txn_q;
  assign wbuf_line_idx   = wq_line_q;
  assign wbuf_done_valid = wq_valid_q && wq_burst_last_q;
  assign wbuf_done_txn   = wq_txn_q;
  assign wbuf_ptaw_sent  = pt_aw_take;
  assign wbuf_ptaw_txn   = pt_aw_q[3:0];
  assign wbuf_wl_valid   = !wiss_empty && !fwd_read;
  assign wbuf_wl_slice   = wiss_head[33:32];
  assign wbuf_wl_req     = wl_req;
  assign wbuf_wl_data    = {ram_rdata1[255:0], ram_rdata0[255:0]};
  assign wbuf_wl_mask    = {ram_rdata1[287:256], ram_rdata0[287:256]};

  assign pt_awaddr       = pt_aw_q[43:4];
  assign pt_awlen        = pt_aw_q[51:44];
  assign pt_awsize       = pt_aw_q[54:52];
  assign pt_awburst      = pt_aw_q[56:55];
  assign pt_awlock       = 1'b0;
  assign pt_awcache      = pt_aw_q[60:57];
  assign pt_awprot       = pt_aw_q[63:61];
  assign pt_awqos        = pt_aw_q[67:64];
  assign pt_awvalid      = pt_aw_valid_q;
  assign pt_wdata        = lf_half_q ? lf_head[PORT_WBUF_COL_W+:256] : lf_head[255:0];
  assign pt_wstrb        = lf_half_q ? lf_head[PORT_WBUF_COL_W+256+:32] : lf_head[287:256];
  assign pt_wlast        = pt_w_last;
  assign pt_wvalid       = pt_w_valid;

endmodule
