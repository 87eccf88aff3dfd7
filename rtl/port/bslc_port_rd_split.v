// Read burst splitter: buffer reservation in acceptance order and line request generation.
module bslc_port_rd_split #(
    parameter PORT = 0
) (
    input clk,
    input rst_n,

    // accepted AR
    input         ar_push,
    input  [ 4:0] ar_txn,
    input  [39:0] ar_addr,
    input  [ 7:0] ar_len,
    input  [ 2:0] ar_size,
    input  [ 1:0] ar_burst,
    input  [ 3:0] ar_cache,
    input  [ 2:0] ar_prot,
    input  [ 3:0] ar_qos,
    input  [ 3:0] ar_user,
    input         ar_pass,
    output        split_ar_full,

    // ROB and pass-through buffer reservation
    input  [7:0] rob_free_lines,
    input  [6:0] rob_alloc_slot,
    input  [7:0] ptb_free_pairs,
    input  [6:0] ptb_alloc_slot,
    output       split_rsv_valid,
    output       split_rob_rsv,
    output       split_ptb_rsv,
    output [7:0] split_rsv_lines,
    output [4:0] split_rsv_txn,
    output [6:0] split_rsv_base,

    // line requests toward the VOQs
    output        split_line_valid,
    output [ 1:0] split_line_slice,
    output [47:0] split_line_req,
    input         voq_rd_take,

    // pass-through read order toward its buffer
    output       split_ptr_push,
    output [6:0] split_ptr_base,

    // pass-through AR
    output [39:0] pt_araddr,
    output [ 7:0] pt_arlen,
    output [ 2:0] pt_arsize,
    output [ 1:0] pt_arburst,
    output        pt_arlock,
    output [ 3:0] pt_arcache,
    output [ 2:0] pt_arprot,
    output [ 3:0] pt_arqos,
    output        pt_arvalid,
    input         pt_arready
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_axi.vh"
  `include "bslc_req.vh"
  `include "bslc_port_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] PORT_ID = PORT;
  localparam AR_REC_W = 5 + 40 + 8 + 3 + 2 + 4 + 3 + 4 + 4 + 1;

  // AR QUEUE
  wire [AR_REC_W-1:0] split_fifo_in = {
    ar_pass, ar_user, ar_qos, ar_prot, ar_cache, ar_burst, ar_size, ar_len, ar_addr, ar_txn
  };
  wire [AR_REC_W-1:0] split_fifo_out;
  wire split_fifo_empty;
  wire split_fifo_full;
  wire split_load;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] split_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bslc_fifo #(
      .WIDTH(AR_REC_W),
      .DEPTH(PORT_AR_DEPTH)
  ) u_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ar_push),
      .push_data(split_fifo_in),
      .pop      (split_load),
      .pop_data (split_fifo_out),
      .empty    (split_fifo_empty),
      .full     (split_fifo_full),
      .count    (split_fifo_count)
  );

  wire [ 4:0] head_txn = split_fifo_out[4:0];
  wire [39:0] head_addr = split_fifo_out[44:5];
  wire [ 7:0] head_len = split_fifo_out[52:45];
  wire [ 2:0] head_size = split_fifo_out[55:53];
  wire [ 1:0] head_burst = split_fifo_out[57:56];
  wire [ 3:0] head_cache = split_fifo_out[61:58];
  wire [ 2:0] head_prot = split_fifo_out[64:62];
  wire [ 3:0] head_qos = split_fifo_out[68:65];
  wire [ 3:0] head_user = split_fifo_out[72:69];
  wire        head_pass = split_fifo_out[73];

  // LINE COUNT OF THE HEAD
  // A new line request starts whenever a beat falls in another line than the
  // beat before it, so a FIXED burst takes one line and a WRAP burst that
  // starts inside a line revisits that line at its end.
  wire [11:0] head_bytes = 12'd1 << head_size;
  wire [11:0] head_align = head_addr[11:0] & ~(head_bytes - 12'd1);
  wire [11:0] head_span = {4'd0, head_len} << head_size;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] head_last = head_align + head_span;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 5:0] head_incr_diff = head_last[11:6] - head_addr[11:6];
  wire [12:0] head_wrap_bytes = {8'd0, {1'b0, head_len[3:0]} + 5'd1} << head_size;
  wire [ 5:0] head_wrap_lines = head_wrap_bytes[11:6];
  wire        head_wrap_multi = head_wrap_bytes > 13'd64;
  wire        head_wrap_back = head_align[5:0] != 6'd0;

  reg  [ 7:0] head_lines;
  reg  [ 5:0] head_line_mask;

  always @(*) begin
    head_line_mask = 6'h3f;
    if (head_pass) begin
      head_lines = {1'b0, head_len[7:1]} + 8'd1;
    end else begin
      case (head_burst)
        BSLC_BURST_FIXED: head_lines = 8'd1;
        BSLC_BURST_WRAP: begin
          if (head_wrap_multi) begin
            head_lines     = {2'd0, head_wrap_lines} + {7'd0, head_wrap_back};
            head_line_mask = head_wrap_lines - 6'd1;
          end else begin
            head_lines = 8'd1;
          end
        end
        default:          head_lines = {2'd0, head_incr_diff} + 8'd1;
      endcase
    end
  end

  // SPLIT STATE
  reg split_valid_q;
  reg split_reserved_q;
  reg split_pass_q;
  reg [4:0] split_txn_q;
  reg [7:0] split_lines_q;
  reg [7:0] split_left_q;
  reg [33:0] split_la_q;
  reg [5:0] split_line_mask_q;
  reg [6:0] split_slot_q;
  reg split_alloc_q;
  reg [3:0] split_part_q;
  reg [39:0] split_addr_q;
  reg [7:0] split_len_q;
  reg [2:0] split_size_q;
  reg [1:0] split_burst_q;
  reg [3:0] split_cache_q;
  reg [2:0] split_prot_q;
  reg [3:0] split_qos_q;

  // pass-through AR register
  reg pt_ar_valid_q;
  reg [39:0] pt_ar_addr_q;
  reg [7:0] pt_ar_len_q;
  reg [2:0] pt_ar_size_q;
  reg [1:0] pt_ar_burst_q;
  reg [3:0] pt_ar_cache_q;
  reg [2:0] pt_ar_prot_q;
  reg [3:0] pt_ar_qos_q;

  // RESERVATION
  // A cacheable read takes ROB lines and a pass-through read takes beat pairs
  // of its own buffer, both in acceptance order.
  wire split_can_rsv = split_pass_q ? (ptb_free_pairs >= split_lines_q) :
      (rob_free_lines >= split_lines_q);
  wire split_rsv = split_valid_q && !split_reserved_q && split_can_rsv;
  wire split_has_slots = split_reserved_q || split_rsv;
  wire [6:0] split_alloc_slot = split_pass_q ? ptb_alloc_slot : rob_alloc_slot;
  wire [6:0] split_slot = split_reserved_q ? split_slot_q : split_alloc_slot;

  // CACHEABLE LINES
  wire split_line_out = split_valid_q && !split_pass_q && split_has_slots;
  wire split_line_fire = split_line_out && voq_rd_take;
  wire [5:0] split_la_inc = split_la_q[5:0] + 6'd1;
  wire [ 5:0] split_la_next = (split_la_q[5:0] & ~split_line_mask_q) |
      (split_la_inc & split_line_mask_q);

  // PASS-THROUGH HANDOFF
  wire pt_ar_free = !pt_ar_valid_q || pt_arready;
  wire split_pt_load = split_valid_q && split_pass_q && split_has_slots && pt_ar_free;

  wire split_finish = split_pt_load || (split_line_fire && (split_left_q == 8'd1));
  assign split_load = !split_fifo_empty && (!split_valid_q || split_finish);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_valid_q    <= 1'b0;
      split_reserved_q <= 1'b0;
    end else begin
      if (split_load) begin
        split_valid_q    <= 1'b1;
        split_reserved_q <= 1'b0;
      end else if (split_finish) begin
        split_valid_q    <= 1'b0;
        split_reserved_q <= 1'b0;
      end else if (split_rsv) begin
        split_reserved_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (split_load) begin
      split_pass_q      <= head_pass;
      split_txn_q       <= head_txn;
      split_lines_q     <= head_lines;
      split_left_q      <= head_lines;
      split_la_q        <= head_addr[39:6];
      split_line_mask_q <= head_line_mask;
      split_alloc_q     <= head_cache[BSLC_CACHE_RALLOC];
      split_part_q      <= head_user;
      split_addr_q      <= head_addr;
      split_len_q       <= head_len;
      split_size_q      <= head_size;
      split_burst_q     <= head_burst;
      split_cache_q     <= head_cache;
      split_prot_q      <= head_prot;
      split_qos_q       <= head_qos;
    end else begin
      if (split_rsv) begin
        split_slot_q <= split_alloc_slot;
      end
      if (split_line_fire) begin
        split_left_q    <= split_left_q - 8'd1;
        split_la_q[5:0] <= split_la_next;
        split_slot_q    <= split_slot + 7'd1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pt_ar_valid_q <= 1'b0;
    end else if (split_pt_load) begin
      pt_ar_valid_q <= 1'b1;
    end else if (pt_arready) begin
      pt_ar_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (split_pt_load) begin
      pt_ar_addr_q  <= split_addr_q;
      pt_ar_len_q   <= split_len_q;
      pt_ar_size_q  <= split_size_q;
      pt_ar_burst_q <= split_burst_q;
      pt_ar_cache_q <= split_cache_q;
      pt_ar_prot_q  <= split_prot_q;
      pt_ar_qos_q   <= split_qos_q;
    end
  end

  // LINE REQUEST
  wire [1:0] split_slice;

  bslc_port_hash u_hash (
      .hash_la   (split_la_q),
      .hash_slice(split_slice)
  );

  reg [BSLC_REQ_W-1:0] split_req;

  always @(*) begin
    split_req = {BSLC_REQ_W{1'b0}};
    split_req[BSLC_REQ_OP_LSB+:BSLC_REQ_OP_W] = BSLC_OP_READ;
    split_req[BSLC_REQ_ALLOC_BIT] = split_alloc_q;
    split_req[BSLC_REQ_PART_LSB+:BSLC_PART_W] = split_part_q;
    split_req[BSLC_REQ_PORT_LSB+:BSLC_PORT_W] = PORT_ID;
    split_req[BSLC_REQ_TOKEN_LSB+:BSLC_TOKEN_W] = split_slot;
    split_req[BSLC_REQ_TAG_LSB+:BSLC_TAG_W] = split_la_q[33:2];
  end

  // OUTPUTS
  assign split_ar_full    = split_fifo_full;
  assign split_rsv_valid  = split_rsv;
  assign split_rob_rsv    = split_rsv && !split_pass_q;
  assign split_ptb_rsv    = split_rsv && split_pass_q;
  assign split_rsv_lines  = split_lines_q;
  assign split_rsv_txn    = split_txn_q;
  assign split_rsv_base   = split_alloc_slot;
  assign split_line_valid = split_line_out;
  assign split_line_slice = split_slice;
  assign split_line_req   = split_req;
  assign split_ptr_push   = split_pt_load;
  assign split_ptr_base   = split_slot;

  // Exclusive accesses are served as normal ones, so no lock goes downstream.
  assign pt_araddr        = pt_ar_addr_q;
  assign pt_arlen         = pt_ar_len_q;
  assign pt_arsize        = pt_ar_size_q;
  assign pt_arburst       = pt_ar_burst_q;
  assign pt_arlock        = 1'b0;
  assign pt_arcache       = pt_ar_cache_q;
  assign pt_arprot        = pt_ar_prot_q;
  assign pt_arqos         = pt_ar_qos_q;
  assign pt_arvalid       = pt_ar_valid_q;

endmodule
