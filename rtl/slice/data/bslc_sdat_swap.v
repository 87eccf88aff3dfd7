// Relocation swap buffer with one line entry per relocation tracker.
module bslc_sdat_swap #(
    parameter SWAPS = 16,
    parameter IDX_W = 4,
    parameter LOC_W = 14
) (
    input clk,
    input rst_n,

    // DESTINATION FROM THE COMMIT CHANNEL
    input             rec_valid,
    input [IDX_W-1:0] rec_idx,
    input [LOC_W-1:0] rec_loc2,

    // SOURCE READ ISSUE AND SQUASH
    input             arm_valid,
    input [IDX_W-1:0] arm_idx,
    input [SWAPS-1:0] disarm,

    // QUEUE HEAD AGAINST PENDING DESTINATIONS
    input  [LOC_W-1:0] head_loc,
    output             head_match,
    output             head_open,
    output [IDX_W-1:0] head_idx,
    input              head_merge,

    // STAGE 3 UPDATE
    input              merge_valid,
    input              source_valid,
    input  [IDX_W-1:0] upd_idx,
    input  [    511:0] upd_data,
    input  [     63:0] upd_mask,
    input  [      7:0] upd_double,
    output             merge_bad,

    // ENTRIES WITH AN UPDATE IN FLIGHT
    input [SWAPS-1:0] busy,

    // DESTINATION WRITE
    output             dest_valid,
    output [LOC_W-1:0] dest_loc,
    output [    287:0] dest_col0,
    output [    287:0] dest_col1,
    input              dest_write,

    // RELEASE
    output             done_valid,
    output [IDX_W-1:0] done_idx
);

  integer                   i;
  integer                   b;

  // ENTRY STATE
  // An entry is armed from the issue of its source read until its destination
  // write has landed. Younger ops at the queue head compare against armed
  // entries only, because older ops on the destination location must pass.
  reg     [      SWAPS-1:0] armed_q;
  reg     [      SWAPS-1:0] src_done_q;
  reg     [      SWAPS-1:0] dest_sent_q;
  reg     [SWAPS*LOC_W-1:0] loc2_q;
  reg     [           63:0] written_q   [0:SWAPS-1];
  reg     [            7:0] poison_q    [0:SWAPS-1];
  reg     [          511:0] data_q      [0:SWAPS-1];

  // HEAD MATCH
  reg     [      SWAPS-1:0] match;
  reg     [      IDX_W-1:0] match_idx;

  always @(*) begin
    match_idx = {IDX_W{1'b0}};
    for (i = 0; i < SWAPS; i = i + 1) begin
      match[i] = armed_q[i] && loc2_q[LOC_W*i+:LOC_W] == head_loc;
      if (match[i]) match_idx = i[IDX_W-1:0];
    end
  end

  // A write at the head may merge into an entry whose source read is done and
  // whose line has not been taken for its destination write, except the entry
  // picked this cycle, whose line is read out at this clock edge.
  reg             cand_valid_q;
  reg [IDX_W-1:0] cand_idx_q;

  assign head_match = |match;
  assign head_open  = |(match & src_done_q & ~dest_sent_q) &&
                      !(cand_valid_q && cand_idx_q == match_idx);
  assign head_idx = match_idx;

  // STAGE 3 BYTE ENABLES
  // A merge after the source read drops bytes aimed at a word that stays
  // poisoned and reports it, as an in-place merge does. The source read fills
  // only bytes that no merge has written.
  wire [63:0] upd_written = written_q[upd_idx];
  wire [ 7:0] upd_poison = poison_q[upd_idx];
  wire        upd_src_done = src_done_q[upd_idx];
  reg  [ 7:0] word_full;
  reg  [ 7:0] word_any;
  reg  [ 7:0] written_full;
  reg  [63:0] merge_enable;
  reg  [63:0] source_enable;
  wire [ 7:0] poison_left = upd_src_done ? (upd_poison & ~word_full) : 8'd0;

  always @(*) begin
    for (i = 0; i < 8; i = i + 1) begin
      word_full[i]    = &upd_mask[8*i+:8];
      word_any[i]     = |upd_mask[8*i+:8];
      written_full[i] = &upd_written[8*i+:8];
    end
    for (b = 0; b < 64; b = b + 1) begin
      merge_enable[b]  = upd_mask[b] && !poison_left[b/8];
      source_enable[b] = !upd_written[b];
    end
  end

  assign merge_bad = |(poison_left & word_any);

  // DESTINATION CANDIDATE
  // The candidate is registered, and its line is coded into the destination
  // register at the next edge. An entry whose update is in flight, or whose
  // write is merging from the head this cycle, is left out of the pick.
  reg              coded_valid_q;
  reg  [IDX_W-1:0] coded_idx_q;
  reg  [LOC_W-1:0] coded_loc_q;
  reg  [    287:0] coded_col0_q;
  reg  [    287:0] coded_col1_q;
  wire             load = cand_valid_q && (!coded_valid_q || dest_write);
  reg  [SWAPS-1:0] ready;
  reg  [IDX_W-1:0] pick;

  always @(*) begin
    pick = {IDX_W{1'b0}};
    for (i = SWAPS - 1; i >= 0; i = i - 1) begin
      ready[i] = src_done_q[i] && !dest_sent_q[i] && !busy[i] &&
                 !(head_merge && match_idx == i[IDX_W-1:0]) &&
                 !(load && cand_idx_q == i[IDX_W-1:0]) &&
                 !(cand_valid_q && !load && cand_idx_q == i[IDX_W-1:0]);
      if (ready[i]) pick = i[IDX_W-1:0];
    end
  end

  wire [287:0] code_col0;
  wire [287:0] code_col1;

  bslc_sdat_lenc u_dest_lenc (
      .line  (data_q[cand_idx_q]),
      .poison(poison_q[cand_idx_q]),
      .col0  (code_col0),
      .col1  (code_col1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q  <= 1'b0;
      cand_idx_q    <= {IDX_W{1'b0}};
      coded_valid_q <= 1'b0;
      coded_idx_q   <= {IDX_W{1'b0}};
      coded_loc_q   <= {LOC_W{1'b0}};
    end else begin
      if (load || !cand_valid_q) begin
        cand_valid_q <= |ready;
        cand_idx_q   <= pick;
      end
      if (load) begin
        coded_valid_q <= 1'b1;
        coded_idx_q   <= cand_idx_q;
        coded_loc_q   <= loc2_q[LOC_W*cand_idx_q+:LOC_W];
      end else if (dest_write) begin
        coded_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      coded_col0_q <= code_col0;
      coded_col1_q <= code_col1;
    end
  end

  assign dest_valid = coded_valid_q;
  assign dest_loc   = coded_loc_q;
  assign dest_col0  = coded_col0_q;
  assign dest_col1  = coded_col1_q;

  // CONTROL STATE
  reg             done_q;
  reg [IDX_W-1:0] done_idx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q     <= {SWAPS{1'b0}};
      src_done_q  <= {SWAPS{1'b0}};
      dest_sent_q <= {SWAPS{1'b0}};
      done_q      <= 1'b0;
      done_idx_q  <= {IDX_W{1'b0}};
      loc2_q      <= {(SWAPS * LOC_W) {1'b0}};
      for (i = 0; i < SWAPS; i = i + 1) begin
        written_q[i] <= 64'd0;
        poison_q[i]  <= 8'd0;
      end
    end else begin
      done_q     <= dest_write;
      done_idx_q <= coded_idx_q;
      for (i = 0; i < SWAPS; i = i + 1) begin
        if (rec_valid && rec_idx == i[IDX_W-1:0]) loc2_q[LOC_W*i+:LOC_W] <= rec_loc2;

        if (dest_write && coded_idx_q == i[IDX_W-1:0]) begin
          armed_q[i]     <= 1'b0;
          src_done_q[i]  <= 1'b0;
          dest_sent_q[i] <= 1'b0;
          written_q[i]   <= 64'd0;
          poison_q[i]    <= 8'd0;
        end else begin
          if (arm_valid && arm_idx == i[IDX_W-1:0]) armed_q[i] <= 1'b1;
          else if (disarm[i]) armed_q[i] <= 1'b0;
          if (load && cand_idx_q == i[IDX_W-1:0]) dest_sent_q[i] <= 1'b1;
          if (upd_idx == i[IDX_W-1:0]) begin
            if (merge_valid) begin
              written_q[i] <= upd_written | upd_mask;
              poison_q[i]  <= poison_left;
            end
            if (source_valid) begin
              src_done_q[i] <= 1'b1;
              poison_q[i]   <= upd_double & ~written_full;
            end
          end
        end
      end
    end
  end

  // LINE DATA
  always @(posedge clk) begin
    for (i = 0; i < SWAPS; i = i + 1) begin
      if (upd_idx == i[IDX_W-1:0]) begin
        for (b = 0; b < 64; b = b + 1) begin
          if ((merge_valid && merge_enable[b]) || (source_valid && source_enable[b]))
            data_q[i][8*b+:8] <= upd_data[8*b+:8];
        end
      end
    end
  end

  assign done_valid = done_q;
  assign done_idx   = done_idx_q;

endmodule
