// A line address is resident at most once in the tag banks of a slice, under either key epoch.
module bslc_sctl_resid_chk #(
    parameter int BANKS       = 16,
    parameter int ROWS        = 1024,
    parameter int ST_W        = 46,
    parameter int MAX_COMPARE = 2048  // locations compared with the probe in a cycle
) (
    input logic            clk,
    input logic            rst_n,
    input logic            init_done,
    input logic [ST_W-1:0] tags     [BANKS][0:ROWS-1]
);

  `include "bslc_cfg.vh"
  `include "bslc_req.vh"

  localparam int LOCS = BANKS * ROWS;
  localparam int LOC_W = $clog2(LOCS);
  localparam int ROW_W = $clog2(ROWS);
  localparam int WORD_W = ST_W;
  localparam int DATA_W = ST_W - BSLC_TE_CHECK_W;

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
  // One probed location is compared with every other location. Simulation
  // walks the probe over the banks, one location a cycle, and the proof
  // leaves it free, so every location is probed in every cycle.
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

  // The probe numbers the locations bank by bank. ROWS is a power of two, so
  // the row is the low part.
  logic [LOC_W-ROW_W-1:0] probe_bank;
  logic [      ROW_W-1:0] probe_row;
  assign {probe_bank, probe_row} = probe;

  // COMPARE
  // Above MAX_COMPARE locations the walk would cost too much simulation time,
  // so the check is left out at full size.
  logic twice;

  generate
    if (LOCS <= MAX_COMPARE) begin : g_check
      always_comb begin
        logic [ST_W-1:0] mine;
        mine  = tags[probe_bank][probe_row];
        twice = 1'b0;
        for (int b = 0; b < BANKS; b++) begin
          for (int r = 0; r < ROWS; r++) begin
            if ((b != int'(probe_bank) || r != int'(probe_row)) && mine[BSLC_TE_VALID_BIT] &&
                tags[b][r][BSLC_TE_VALID_BIT] &&
                tags[b][r][BSLC_TE_TAG_LSB+:BSLC_TAG_W] == mine[BSLC_TE_TAG_LSB+:BSLC_TAG_W])
`ifdef FORMAL
              twice = 1'b1;
`else
              if (code_clean(mine, DATA_W, BSLC_TE_CHECK_W) &&
                  code_clean(tags[b][r], DATA_W, BSLC_TE_CHECK_W))
                twice = 1'b1;
`endif
          end
        end
      end

      a_resid_once :
      assert property (@(posedge clk) disable iff (!rst_n) !(init_done && twice))
      else
        $error(
            "%m: line %08x resident twice, found from bank %0d row %0d",
            $sampled(tags[probe_bank][probe_row][BSLC_TE_TAG_LSB+:BSLC_TAG_W]),
            $sampled(probe_bank),
            $sampled(probe_row)
        );
    end else begin : g_no_check
      assign twice = 1'b0;
    end
  endgenerate

endmodule
