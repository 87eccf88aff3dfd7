// Directed walk of the decoupled slice-control harness to the states from which the later proofs start.
module bslc_fv_walk_dec #(
    parameter int ROWS           = 2,
    parameter int MSHRS          = 2,
    parameter int WBTS           = 2,
    parameter int RETRY_DEPTH    = 2,
    parameter int FILL_LINES     = 34,   // full-line write misses before the rekey
    parameter int RELOC_READS    = 4     // read hits sent once the transition has started
) (
    input logic clk
);

  `include "bslc_cfg.vh"
  `include "bslc_req.vh"

  localparam int REQ_CREDITS = BSLC_SLICE_REQ_DEPTH;

  localparam logic [127:0] WALK_KEY_FIRST = 128'h3c5a_96e1_0f87_d2b4_6b19_e4a7_c830_5f2d;
  localparam logic [127:0] WALK_KEY_NEXT = 128'h9e37_79b9_7f4a_7c15_f39c_c060_5ced_c834;
  localparam logic [15:0] WALK_RELOC_PERIOD = 16'd4;

  (* keep *) logic [15:0] walk_cycle = 16'd0;  // names the states of the walk
  always_ff @(posedge clk) walk_cycle <= walk_cycle + 16'd1;

  // REQUESTS
  // Lines 0 and 1, then lines 4 and up, are written in full, so each miss
  // draws a data entry without taking an MSHR and the sequential pointer
  // wraps after 32 of them. The rekey follows once the slice is quiet, and
  // read hits on the written lines make the relocation debt that stops
  // row 0. Lines 2 and 3 stay out of the cache for the misses of the proofs.
  logic [ 7:0] walk_sent;
  logic [ 7:0] walk_idle;  // quiet cycles, saturating
  logic        walk_first_key_taken;
  logic        walk_next_key_taken;
  logic        walk_key_valid;
  logic        walk_req_valid;
  logic        walk_write;
  logic [31:0] walk_line;
  logic [47:0] walk_req;

  wire walk_credit = u_fv.env_req_credits != 5'd0 && u_fv.blk_init_done;
  wire walk_fill_phase = int'(walk_sent) < FILL_LINES;
  wire walk_read_phase = !walk_fill_phase && walk_next_key_taken &&
      u_fv.u_sctl.u_reloc.kc_trans_active && int'(walk_sent) < FILL_LINES + RELOC_READS;
  wire walk_settled = walk_idle == 8'd32;

  always_comb begin
    walk_key_valid = !walk_first_key_taken ||
        (!walk_fill_phase && walk_settled && !walk_next_key_taken);
    walk_req_valid = walk_credit && (walk_fill_phase || walk_read_phase);
    walk_write = walk_fill_phase;
    if (walk_fill_phase) walk_line = (walk_sent < 8'd2) ? 32'(walk_sent) : 32'(walk_sent) + 32'd2;
    else walk_line = 32'(walk_sent - 8'(FILL_LINES)) + 32'd4;
  end

  always_ff @(posedge clk) begin
    if (!u_fv.rst_n) begin
      walk_sent            <= 8'd0;
      walk_idle            <= 8'd0;
      walk_first_key_taken <= 1'b0;
      walk_next_key_taken  <= 1'b0;
    end else begin
      if (walk_req_valid) walk_sent <= walk_sent + 8'd1;
      if (u_fv.env_req_credits != 5'(REQ_CREDITS) || u_fv.env_dop_outstanding != 6'd0 ||
          u_fv.sctl_dop_valid)
        walk_idle <= 8'd0;
      else if (!walk_settled) walk_idle <= walk_idle + 8'd1;
      if (walk_key_valid && u_fv.key_ready) begin
        walk_first_key_taken <= 1'b1;
        if (walk_first_key_taken) walk_next_key_taken <= 1'b1;
      end
    end
  end

  // The request is zero while it is not valid, so that only the requests
  // sent leave the four line addresses of the proofs.
  always_comb begin
    walk_req = '0;
    if (walk_req_valid) begin
      walk_req[BSLC_REQ_OP_LSB+:BSLC_REQ_OP_W] = walk_write ? BSLC_OP_WRITE : BSLC_OP_READ;
      walk_req[BSLC_REQ_ALLOC_BIT] = 1'b1;
      walk_req[BSLC_REQ_TOKEN_LSB+:7] = walk_sent[6:0];
      walk_req[BSLC_REQ_TAG_LSB+:32] = walk_line;
    end
  end

  // DATA SIDE
  // Credits come back one a cycle. A fill completes the cycle after its
  // fetch and a victim read retires as soon as it is counted. The lowest
  // busy writeback tracker of the harness model gets its B once no victim
  // read is outstanding, unless it is being taken in the same cycle, and the
  // trackers shown to control are those of that model.
  logic       walk_wbt_b;
  logic [5:0] walk_wbt_b_idx;

  always_comb begin
    walk_wbt_b     = 1'b0;
    walk_wbt_b_idx = 6'd0;
    for (int t = WBTS - 1; t >= 0; t--) begin
      if (u_fv.env_wbt_valid_q[t] && !(u_fv.env_wbt_alloc && u_fv.env_wbt_low == 6'(t))) begin
        walk_wbt_b     = u_fv.env_victim_reads == 7'd0;
        walk_wbt_b_idx = 6'(t);
      end
    end
  end

  logic [WBTS*32-1:0] walk_wbt_tag;
  always_comb begin
    for (int t = 0; t < WBTS; t++) walk_wbt_tag[32*t+:32] = u_fv.env_wbt_tag_q[t];
  end

  wire       walk_fill_done = |u_fv.env_fetched[MSHRS-1:0];
  wire [5:0] walk_fill_idx = u_fv.env_fetched[0] ? 6'd0 : 6'd1;
  wire       walk_victim_retire = u_fv.env_victim_reads != 7'd0;
  wire       walk_dop_credit = u_fv.env_dop_outstanding != 6'd0;

  // FREE VALUES
  // The random source of the table cipher and the probes of the residency
  // and pointer checkers are inputs of the proofs. The walk script drives
  // them from these registers, so the walk has no unknown random bits and
  // checks every tag location in turn.
  (* keep *) logic [63:0] walk_random = 64'h5851_f42d_4c95_7f2d;
  (* keep *) logic [ 5:0] walk_probe = 6'd0;

  always_ff @(posedge clk) begin
    walk_random <= {walk_random[62:0], 1'b0} ^ (walk_random[63] ? 64'h0000_0000_0000_001b : 64'd0);
    walk_probe  <= (walk_probe == 6'(24 * ROWS - 1)) ? 6'd0 : walk_probe + 6'd1;
  end

  // HARNESS
  bslc_fv_sctl #(
      .ROWS       (ROWS),
      .MSHRS      (MSHRS),
      .WBTS       (WBTS),
      .RETRY_DEPTH(RETRY_DEPTH)
  ) u_fv (
      .clk                (clk),
      .key_valid          (walk_key_valid),
      .key_data           (walk_first_key_taken ? WALK_KEY_NEXT : WALK_KEY_FIRST),
      .cfg_rekey_en       (1'b1),
      .other_init_done    (3'b111),
      .other_reloc_done   (3'b000),
      .xsl_req_valid      (walk_req_valid),
      .xsl_req            (walk_req),
      .xsl_wfull          (walk_req_valid && walk_write),
      .sdat_in_wslot      (5'd0),
      .cfg_reloc_period   (WALK_RELOC_PERIOD),
      .cfg_part_cap_slice ('1),
      .cfg_loss_clear     (1'b0),
      .sdat_dop_credit    (walk_dop_credit),
      .sdat_mshr_done     (walk_fill_done),
      .sdat_mshr_done_idx (walk_fill_idx),
      .sdat_mshr_done_resp(2'd0),
      .sdat_wbt_credit    (u_fv.env_wbt_credit_q),
      .sdat_wbt_valid     (u_fv.env_wbt_valid_q),
      .sdat_wbt_tag       (walk_wbt_tag),
      .sdat_poison_add    (1'b0),
      .sdat_poison_tag    ('0),
      .sdat_victim_retire (walk_victim_retire),
      .sdat_reloc_done    (1'b0),
      .sdat_reloc_done_idx(4'd0),
      .sdat_wbt_b         (walk_wbt_b),
      .sdat_wbt_b_idx     (walk_wbt_b_idx),
      .mnt_valid          (1'b0),
      .mnt_op             (2'd0),
      .mnt_scope          (2'd0),
      .mnt_part           (4'd0),
      .mnt_lo             (34'd0),
      .mnt_hi             (34'd0)
  );

endmodule
