// Poisoned-line table of dirty lines whose data was lost.
module bslc_sctl_poison #(
    parameter LINES = 8
) (
    input clk,
    input rst_n,

    input        sdat_poison_add,
    input [31:0] sdat_poison_tag,

    input [31:0] poison_cmp_tag_s6,
    output [LINES-1:0] poison_match_s7,

    input             poison_clear,
    input [LINES-1:0] poison_clear_vec,

    output poison_overflow,

    // table view for the maintenance sweep
    output [   LINES-1:0] poison_valid,
    output [LINES*32-1:0] poison_tags,
    output [   LINES-1:0] poison_added,  // entry written by this cycle's add
    output [   LINES-1:0] poison_hit     // entry that already lists this cycle's add
);

  reg     [LINES-1:0] poison_valid_q;
  reg     [     31:0] poison_tag_q      [0:LINES-1];
  reg     [LINES-1:0] poison_match_q;
  reg                 poison_overflow_q;

  integer             i;

  // ADD
  // A line already in the table is not added twice. A full table drops the
  // line and reports the overflow.
  reg     [LINES-1:0] poison_present;
  reg     [LINES-1:0] poison_slot;
  reg                 poison_found;
  always @* begin
    poison_found = 1'b0;
    poison_slot  = {LINES{1'b0}};
    for (i = 0; i < LINES; i = i + 1) begin
      poison_present[i] = poison_valid_q[i] && (poison_tag_q[i] == sdat_poison_tag);
      if (!poison_valid_q[i] && !poison_found) begin
        poison_slot[i] = 1'b1;
        poison_found   = 1'b1;
      end
    end
  end

  wire poison_insert = sdat_poison_add && !(|poison_present) && poison_found;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_valid_q    <= {LINES{1'b0}};
      poison_match_q    <= {LINES{1'b0}};
      poison_overflow_q <= 1'b0;
    end else begin
      poison_valid_q <= (poison_valid_q & ~({LINES{poison_clear}} & poison_clear_vec)) |
          ({LINES{poison_insert}} & poison_slot);
      poison_overflow_q <= sdat_poison_add && !(|poison_present) && !poison_found;
      for (i = 0; i < LINES; i = i + 1) begin
        poison_match_q[i] <= poison_valid_q[i] && (poison_tag_q[i] == poison_cmp_tag_s6);
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < LINES; i = i + 1) begin
      if (poison_insert && poison_slot[i]) begin
        poison_tag_q[i] <= sdat_poison_tag;
      end
    end
  end

  assign poison_match_s7 = poison_match_q & poison_valid_q;
  assign poison_overflow = poison_overflow_q;
  assign poison_valid    = poison_valid_q;
  assign poison_added    = {LINES{poison_insert}} & poison_slot;
  assign poison_hit      = {LINES{sdat_poison_add}} & poison_present;

  genvar g;
  generate
    for (g = 0; g < LINES; g = g + 1) begin : g_view
      assign poison_tags[32*g+:32] = poison_tag_q[g];
    end
  endgenerate

endmodule
