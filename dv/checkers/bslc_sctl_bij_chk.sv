// Forward and reverse pointers of the decoupled slice control are inverses over valid tag entries.
module bslc_sctl_bij_chk #(
    parameter int ROWS    = 1024,
    parameter int MSHRS   = 64,
    parameter int ST_W    = 60,
    parameter int RP_ST_W = 22,
    parameter int BANKS   = 24,
    parameter int WAYS    = 12
) (
    input logic               clk,
    input logic               rst_n,
    input logic               init_done,
    input logic [   ST_W-1:0] tags        [BANKS][0:ROWS-1],
    input logic [RP_ST_W-1:0] rptrs       [  16*ROWS],
    input logic [  MSHRS-1:0] mshr_evict_pending,
    input logic [        3:0] mshr_way    [    MSHRS],
    input logic [$clog2(ROWS)-1:0] mshr_row    [    MSHRS],
    input logic [  MSHRS-1:0] mshr_skew
);

  `include "bslc_cfg.vh"
  `include "bslc_req.vh"

  localparam int ROW_W = $clog2(ROWS);
  localparam int DENT_W = $clog2(16 * ROWS);
  localparam int LOCS = BANKS * ROWS;
  localparam int LOC_W = $clog2(LOCS);
  localparam int WORD_W = ST_W;
  localparam int FPTR_W = BSLC_TE_W_DEC - BSLC_TE_FPTR_LSB;

  // CODE CHECK
  // Tests flip stored bits, and the design reads such a word through its
  // decoder, so a word that is not a clean codeword is left out rather than
  // compared raw. The proof sees only words the design wrote and skips the check.
  function automatic logic code_clean(logic [WORD_W-1:0] word, int data_w, int check_w);
    logic [7:0] check;
    int k;
    check = '0;
    k = 0;
    for (int pos = 3; k < data_w; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        for (int i = 0; i < check_w - 1; i++) if (((pos >> i) & 1) != 0) check[i] ^= word[k];
        k++;
      end
    end
    for (int i = 0; i < data_w; i++) check[check_w-1] ^= word[i];
    for (int i = 0; i < check_w - 1; i++) check[check_w-1] ^= check[i];
    for (int i = 0; i < check_w; i++) if (check[i] != word[data_w+i]) return 1'b0;
    return 1'b1;
  endfunction

  // PROBE
  // Simulation walks the probe over the tag locations, one a cycle. The
  // proof leaves it free, so every location is probed in every cycle.
  logic [LOC_W-1:0] probe;

`ifdef FORMAL
  (* anyseq *) logic [LOC_W-1:0] probe_free;
  assign probe = probe_free;

  // A location count that is not a power of two leaves probe values past
  // the last location, which would read an undefined word.
  always_comb assume (int'(probe_free) < LOCS);
`else
  logic [LOC_W-1:0] probe_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) probe_q <= '0;
    else if (int'(probe_q) == LOCS - 1) probe_q <= '0;
    else probe_q <= probe_q + 1'b1;
  end
  assign probe = probe_q;
`endif

  // PROBED ENTRY
  int unsigned               probe_bank;
  logic        [ ROW_W-1:0] probe_row;
  logic                      probe_skew;
  logic        [       3:0] probe_way;
  logic        [  ST_W-1:0] entry;
  logic        [DENT_W-1:0] fptr;
  logic        [RP_ST_W-1:0] rptr;

  assign probe_bank = int'(probe) / ROWS;
  assign probe_row  = ROW_W'(int'(probe) % ROWS);
  assign probe_skew = probe_bank >= WAYS;
  assign probe_way  = 4'(probe_bank % WAYS);
  assign entry      = tags[probe_bank][probe_row];
  assign fptr       = entry[BSLC_TE_FPTR_LSB+:DENT_W];
  assign rptr       = rptrs[fptr];

  // An MSHR whose evict pass has not committed has written its tag with the
  // drawn entry, whose reverse pointer still names the owner until the pass.
  logic pending;
  always_comb begin
    pending = 1'b0;
    for (int m = 0; m < MSHRS; m++) begin
      if (mshr_evict_pending[m] && mshr_skew[m] == probe_skew && mshr_way[m] == probe_way &&
          mshr_row[m] == probe_row)
        pending = 1'b1;
    end
  end

  // The forward pointer must also name an entry below 16 * ROWS.
  logic in_range;
  assign in_range = int'(entry[BSLC_TE_FPTR_LSB+:FPTR_W]) < 16 * ROWS;

  logic clean;
`ifdef FORMAL
  assign clean = 1'b1;
`else
  assign clean = code_clean(entry, ST_W - BSLC_TE_CHECK_W, BSLC_TE_CHECK_W) &&
      code_clean(WORD_W'(rptr), BSLC_RP_W, BSLC_RP_CHECK_W);
`endif

  logic points_back;
  assign points_back = rptr[BSLC_RP_VALID_BIT] && rptr[BSLC_RP_SKEW_BIT] == probe_skew &&
      rptr[BSLC_RP_WAY_LSB+:4] == probe_way && rptr[BSLC_RP_ROW_LSB+:ROW_W] == probe_row;

  a_bij_points_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(init_done && clean && entry[BSLC_TE_VALID_BIT] && !pending && !(in_range && points_back)))
  else
    $error(
        "%m: tag at bank %0d row %0d names data entry %0d, whose reverse pointer %06x names another location",
        $sampled(probe_bank),
        $sampled(probe_row),
        $sampled(fptr),
        $sampled(rptr)
    );

endmodule

`default_nettype none

// The tags are passed as one array per bank. A concatenation into a single
// array of all locations makes version 5.052 of Verilator stop with an
// internal error once it holds more than 256 words.
bind bslc_sctl_dec bslc_sctl_bij_chk #(
    .ROWS   (ROWS),
    .MSHRS  (MSHRS),
    .ST_W   (ST_W),
    .RP_ST_W(RP_ST_W),
    .BANKS  (BANKS),
    .WAYS   (WAYS)
) u_bij_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .init_done         (u_core.sctl_init_done_q),
    .tags              ({
        g_bank[0].u_tag_ram.mem,
        g_bank[1].u_tag_ram.mem,
        g_bank[2].u_tag_ram.mem,
        g_bank[3].u_tag_ram.mem,
        g_bank[4].u_tag_ram.mem,
        g_bank[5].u_tag_ram.mem,
        g_bank[6].u_tag_ram.mem,
        g_bank[7].u_tag_ram.mem,
        g_bank[8].u_tag_ram.mem,
        g_bank[9].u_tag_ram.mem,
        g_bank[10].u_tag_ram.mem,
        g_bank[11].u_tag_ram.mem,
        g_bank[12].u_tag_ram.mem,
        g_bank[13].u_tag_ram.mem,
        g_bank[14].u_tag_ram.mem,
        g_bank[15].u_tag_ram.mem,
        g_bank[16].u_tag_ram.mem,
        g_bank[17].u_tag_ram.mem,
        g_bank[18].u_tag_ram.mem,
        g_bank[19].u_tag_ram.mem,
        g_bank[20].u_tag_ram.mem,
        g_bank[21].u_tag_ram.mem,
        g_bank[22].u_tag_ram.mem,
        g_bank[23].u_tag_ram.mem
    }),
    .rptrs             (u_rptr_ram.mem),
    .mshr_evict_pending(u_mshr.mshr_evict_pending),
    .mshr_way          (u_mshr.mshr_way_q),
    .mshr_row          (u_mshr.mshr_row_q),
    .mshr_skew         (u_mshr.mshr_skew)
);

bind bslc_sctl_dec bslc_sctl_resid_chk #(
    .BANKS(BANKS),
    .ROWS (ROWS),
    .ST_W (ST_W)
) u_resid_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .init_done(u_core.sctl_init_done_q),
    .tags     ({
        g_bank[0].u_tag_ram.mem,
        g_bank[1].u_tag_ram.mem,
        g_bank[2].u_tag_ram.mem,
        g_bank[3].u_tag_ram.mem,
        g_bank[4].u_tag_ram.mem,
        g_bank[5].u_tag_ram.mem,
        g_bank[6].u_tag_ram.mem,
        g_bank[7].u_tag_ram.mem,
        g_bank[8].u_tag_ram.mem,
        g_bank[9].u_tag_ram.mem,
        g_bank[10].u_tag_ram.mem,
        g_bank[11].u_tag_ram.mem,
        g_bank[12].u_tag_ram.mem,
        g_bank[13].u_tag_ram.mem,
        g_bank[14].u_tag_ram.mem,
        g_bank[15].u_tag_ram.mem,
        g_bank[16].u_tag_ram.mem,
        g_bank[17].u_tag_ram.mem,
        g_bank[18].u_tag_ram.mem,
        g_bank[19].u_tag_ram.mem,
        g_bank[20].u_tag_ram.mem,
        g_bank[21].u_tag_ram.mem,
        g_bank[22].u_tag_ram.mem,
        g_bank[23].u_tag_ram.mem
    })
);

`default_nettype wire
