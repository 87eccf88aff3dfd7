// Fetch table, downstream reads, fill and merge buffers, and fill-op readiness.
module bslc_sdat_fill #(
    parameter SLICE = 0,
    parameter MSHRS = 64,
    parameter LOC_W = 14
) (
    input clk,
    input rst_n,

    // FETCH CHANNEL
    input             fetch_valid,
    input [      5:0] fetch_mshr,
    input [     31:0] fetch_tag,
    input [LOC_W-1:0] fetch_loc,
    input             fetch_install,
    input             fetch_fwd,
    input [      1:0] fetch_port,
    input [      6:0] fetch_token,
    input             fetch_merge,

    // DATA-OP ORDER
    input [6:0] enq_count_next,
    input [6:0] ret_count,

    // FILL CANDIDATE
    output             cand_valid,
    output [      5:0] cand_mshr,
    output [LOC_W-1:0] cand_loc,
    output             cand_fwd,
    output             cand_merge,
    output [      1:0] cand_resp,

    // FILL-OP ISSUE, CANCEL AND RETIRE
    input          issue,
    input          cancel_a_valid,
    input  [  5:0] cancel_a_mshr,
    input          cancel_b_valid,
    input  [  5:0] cancel_b_mshr,
    input          retire_valid,
    input  [  5:0] retire_mshr,
    output [511:0] rd_fill,
    output [575:0] rd_merge,
    output [ 41:0] rd_record,

    // MERGE BUFFER LOAD
    input         mload_valid,
    input [  5:0] mload_mshr,
    input [575:0] mload_line,

    // CLEAN-LINE REFETCH
    input          rf_ar_valid,
    input  [ 31:0] rf_tag,
    output         rf_ar_accept,
    output         rf_line_valid,
    output [511:0] rf_line,
    output [  1:0] rf_resp,

    // DOWNSTREAM READ
    output         m_arvalid,
    input          m_arready,
    output [  7:0] m_arid,
    output [ 39:0] m_araddr,
    input          m_rvalid,
    input  [  7:0] m_rid,
    input  [255:0] m_rdata,
    input  [  1:0] m_rresp,
    input          m_rlast
);

  // verilator lint_off UNUSEDPARAM
  `include "bslc_axi.vh"
  `include "bslc_sdat_defs.vh"
  // verilator lint_on UNUSEDPARAM

  integer             i;

  // PER-MSHR STATE
  // A fill may run once the ops enqueued up to its fetch have retired. The
  // retired count steps by one, so it meets the recorded count exactly once.
  // Retire rather than issue is used because the merge buffer is loaded at
  // stage 3.
  reg     [MSHRS-1:0] pend_q;
  reg     [MSHRS-1:0] data_ok_q;
  reg     [MSHRS-1:0] order_ok_q;
  reg     [MSHRS-1:0] inflight_q;
  reg     [MSHRS-1:0] fwd_q;
  reg     [MSHRS-1:0] merge_q;
  reg     [LOC_W-1:0] loc_q                                             [0:MSHRS-1];
  reg     [      6:0] rec_q                                             [0:MSHRS-1];
  reg     [      1:0] resp_q                                            [0:MSHRS-1];

  wire                r_fill = m_rvalid && m_rid < MSHRS;
  wire                r_refetch = m_rvalid && m_rid == BSLC_MID_REFETCH;
  wire    [      5:0] r_mshr = m_rid[5:0];

  // Codes are held with EXOKAY folded into OKAY (00, 10, 11), so the OR of
  // two held codes is the worse of them, DECERR over SLVERR over OKAY.
  wire    [      1:0] r_code = {m_rresp[1], m_rresp[1] & m_rresp[0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q     <= {MSHRS{1'b0}};
      data_ok_q  <= {MSHRS{1'b0}};
      order_ok_q <= {MSHRS{1'b0}};
      inflight_q <= {MSHRS{1'b0}};
      fwd_q      <= {MSHRS{1'b0}};
      merge_q    <= {MSHRS{1'b0}};
      for (i = 0; i < MSHRS; i = i + 1) begin
        loc_q[i]  <= {LOC_W{1'b0}};
        rec_q[i]  <= 7'd0;
        resp_q[i] <= BSLC_RESP_OKAY;
      end
    end else begin
      for (i = 0; i < MSHRS; i = i + 1) begin
        if (fetch_valid && fetch_mshr == i[5:0]) begin
          pend_q[i]     <= 1'b1;
          data_ok_q[i]  <= 1'b0;
          order_ok_q[i] <= 1'b0;
          inflight_q[i] <= 1'b0;
          fwd_q[i]      <= fetch_fwd;
          merge_q[i]    <= fetch_merge;
          loc_q[i]      <= fetch_loc;
          rec_q[i]      <= enq_count_next;
        end else begin
          if (retire_valid && retire_mshr == i[5:0]) pend_q[i] <= 1'b0;
          if (pend_q[i] && rec_q[i] == ret_count) order_ok_q[i] <= 1'b1;
          if (r_fill && r_mshr == i[5:0] && m_rlast) data_ok_q[i] <= 1'b1;
          if (issue && cand_mshr == i[5:0]) inflight_q[i] <= 1'b1;
          else if ((cancel_a_valid && cancel_a_mshr == i[5:0]) ||
                   (cancel_b_valid && cancel_b_mshr == i[5:0]))
            inflight_q[i] <= 1'b0;
        end
        if (r_fill && r_mshr == i[5:0]) begin
          if (!m_rlast) resp_q[i] <= r_code;
          else resp_q[i] <= resp_q[i] | r_code;
        end
      end
    end
  end

  // CANDIDATE PICK
  // The candidate and its fields are registered one clock ahead so that issue
  // reads flops. It stays ready, because only its own issue or retire can clear
  // it, and the one issued this clock is left out of the next pick. The lowest
  // ready MSHR is found in groups of eight to keep the search shallow. Issue
  // arrives late, so two picks are made from flops, with and without the
  // current candidate, and issue only selects between them.
  reg              cand_valid_q;
  reg  [      5:0] cand_mshr_q;
  reg  [LOC_W-1:0] cand_loc_q;
  reg              cand_fwd_q;
  reg              cand_merge_q;
  reg  [      1:0] cand_resp_q;
  wire [MSHRS-1:0] ready = pend_q & data_ok_q & order_ok_q & ~inflight_q;
  reg  [MSHRS-1:0] ready_rest;  // without the current candidate

  always @(*) begin
    ready_rest = ready;
    ready_rest[cand_mshr_q] = 1'b0;
  end

  function [5:0] lowest_set;
    input [63:0] bits;
    reg [7:0] group_any;
    reg [23:0] group_low;
    reg [2:0] group_pick;
    integer gidx;
    integer bidx;
    begin
      group_low = 24'd0;
      for (gidx = 0; gidx < 8; gidx = gidx + 1) begin
        group_any[gidx] = |bits[8*gidx+:8];
        for (bidx = 7; bidx >= 0; bidx = bidx - 1) begin
          if (bits[8*gidx+bidx]) group_low[3*gidx+:3] = bidx[2:0];
        end
      end
      group_pick = 3'd0;
      for (gidx = 7; gidx >= 0; gidx = gidx - 1) begin
        if (group_any[gidx]) group_pick = gidx[2:0];
      end
      lowest_set = {group_pick, group_low[3*group_pick+:3]};
    end
  endfunction

  reg [63:0] ready_pad;
  reg [63:0] ready_rest_pad;

  always @(*) begin
    ready_pad = 64'd0;
    ready_pad[MSHRS-1:0] = ready;
    ready_rest_pad = 64'd0;
    ready_rest_pad[MSHRS-1:0] = ready_rest;
  end

  wire [5:0] pick_all = lowest_set(ready_pad);
  wire [5:0] pick_rest = lowest_set(ready_rest_pad);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
      cand_mshr_q  <= 6'd0;
      cand_loc_q   <= {LOC_W{1'b0}};
      cand_fwd_q   <= 1'b0;
      cand_merge_q <= 1'b0;
      cand_resp_q  <= BSLC_RESP_OKAY;
    end else if (issue) begin
      cand_valid_q <= |ready_rest;
      cand_mshr_q  <= pick_rest;
      cand_loc_q   <= loc_q[pick_rest];
      cand_fwd_q   <= fwd_q[pick_rest];
      cand_merge_q <= merge_q[pick_rest];
      cand_resp_q  <= resp_q[pick_rest];
    end else begin
      cand_valid_q <= |ready;
      cand_mshr_q  <= pick_all;
      cand_loc_q   <= loc_q[pick_all];
      cand_fwd_q   <= fwd_q[pick_all];
      cand_merge_q <= merge_q[pick_all];
      cand_resp_q  <= resp_q[pick_all];
    end
  end

  assign cand_valid = cand_valid_q;
  assign cand_mshr  = cand_mshr_q;
  assign cand_loc   = cand_loc_q;
  assign cand_fwd   = cand_fwd_q;
  assign cand_merge = cand_merge_q;
  assign cand_resp  = cand_resp_q;

  // FILL BUFFER, ONE LINE PER MSHR
  wire [255:0] fill_beat0;
  wire [255:0] fill_beat1;

  bslc_ram_1r1w #(
      .WIDTH(256),
      .DEPTH(MSHRS)
  ) u_fill_ram0 (
      .clk  (clk),
      .we   (r_fill && !m_rlast),
      .waddr(r_mshr),
      .wdata(m_rdata),
      .re   (cand_valid_q),
      .raddr(cand_mshr_q),
      .rdata(fill_beat0)
  );

  bslc_ram_1r1w #(
      .WIDTH(256),
      .DEPTH(MSHRS)
  ) u_fill_ram1 (
      .clk  (clk),
      .we   (r_fill && m_rlast),
      .waddr(r_mshr),
      .wdata(m_rdata),
      .re   (cand_valid_q),
      .raddr(cand_mshr_q),
      .rdata(fill_beat1)
  );

  assign rd_fill = {fill_beat1, fill_beat0};

  // MERGE BUFFER
  bslc_ram_1r1w #(
      .WIDTH(576),
      .DEPTH(MSHRS)
  ) u_merge_ram (
      .clk  (clk),
      .we   (mload_valid),
      .waddr(mload_mshr),
      .wdata(mload_line),
      .re   (cand_valid_q),
      .raddr(cand_mshr_q),
      .rdata(rd_merge)
  );

  // FETCH RECORDS
  bslc_ram_1r1w #(
      .WIDTH(BSLC_FR_W),
      .DEPTH(MSHRS)
  ) u_record_ram (
      .clk  (clk),
      .we   (fetch_valid),
      .waddr(fetch_mshr),
      .wdata({fetch_install, fetch_token, fetch_port, fetch_tag}),
      .re   (cand_valid_q),
      .raddr(cand_mshr_q),
      .rdata(rd_record)
  );

  // READ REQUEST QUEUE
  wire [               37:0] arq_head;
  wire                       arq_empty;
  wire                       arq_full;
  wire [$clog2(MSHRS+1)-1:0] arq_count;

  reg                        ar_valid_q;
  reg  [                7:0] ar_id_q;
  reg  [               31:0] ar_tag_q;
  wire                       ar_load = !ar_valid_q || m_arready;
  wire                       ar_take_rf = ar_load && rf_ar_valid;
  wire                       ar_take_fill = ar_load && !rf_ar_valid && !arq_empty;

  bslc_fifo #(
      .WIDTH(38),
      .DEPTH(MSHRS)
  ) u_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fetch_valid),
      .push_data({fetch_mshr, fetch_tag}),
      .pop      (ar_take_fill),
      .pop_data (arq_head),
      .empty    (arq_empty),
      .full     (arq_full),
      .count    (arq_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_id_q    <= 8'd0;
      ar_tag_q   <= 32'd0;
    end else if (ar_load) begin
      ar_valid_q <= rf_ar_valid || !arq_empty;
      if (rf_ar_valid) begin
        ar_id_q  <= BSLC_MID_REFETCH;
        ar_tag_q <= rf_tag;
      end else begin
        ar_id_q  <= {2'b00, arq_head[37:32]};
        ar_tag_q <= arq_head[31:0];
      end
    end
  end

  wire [33:0] ar_line;

  bslc_sdat_pa #(
      .SLICE(SLICE)
  ) u_ar_pa (
      .tag (ar_tag_q),
      .addr(m_araddr),
      .line(ar_line)
  );

  assign m_arvalid    = ar_valid_q;
  assign m_arid       = ar_id_q;
  assign rf_ar_accept = ar_take_rf;

  // REFETCH LINE
  reg [255:0] rf_beat0_q;
  reg [255:0] rf_beat1_q;
  reg [  1:0] rf_resp_q;
  reg         rf_line_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rf_resp_q       <= BSLC_RESP_OKAY;
      rf_line_valid_q <= 1'b0;
    end else begin
      rf_line_valid_q <= r_refetch && m_rlast;
      if (r_refetch) begin
        if (!m_rlast) rf_resp_q <= r_code;
        else rf_resp_q <= rf_resp_q | r_code;
      end
    end
  end

  always @(posedge clk) begin
    if (r_refetch && !m_rlast) rf_beat0_q <= m_rdata;
    if (r_refetch && m_rlast) rf_beat1_q <= m_rdata;
  end

  assign rf_line_valid = rf_line_valid_q;
  assign rf_line       = {rf_beat1_q, rf_beat0_q};
  assign rf_resp       = rf_resp_q;

  // verilator lint_off UNUSEDSIGNAL
  wire unused_ok = &{1'b0, arq_full, arq_count, ar_line};
  // verilator lint_on UNUSEDSIGNAL

endmodule
