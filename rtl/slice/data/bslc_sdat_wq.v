// Stage 4 register and two-entry write queue in front of the data-array port.
module bslc_sdat_wq #(
    parameter LOC_W = 14,
    parameter COL_W = 288
) (
    input clk,
    input rst_n,

    // STAGE 3 WRITE
    input             in_valid,
    input [LOC_W-1:0] in_loc,
    input [COL_W-1:0] in_col0,
    input [COL_W-1:0] in_col1,

    // ARRAY PORT
    input              busy,
    output             full,
    output             queued,
    output             write,
    output [LOC_W-1:0] write_loc,
    output [COL_W-1:0] write_col0,
    output [COL_W-1:0] write_col1,

    // PENDING WRITES AGAINST A LOCATION
    input  [LOC_W-1:0] head_loc,
    output             head_match,
    input  [LOC_W-1:0] probe_loc,
    output             probe_match
);

  // STAGE 4
  // The coded line is registered before the array, so the merge and encoder
  // do not share a cycle with the wire to the macros.
  reg              s4_we_q;
  reg  [LOC_W-1:0] s4_loc_q;
  reg  [COL_W-1:0] s4_col0_q;
  reg  [COL_W-1:0] s4_col1_q;

  // QUEUE
  // Reads take the port first. A write from stage 4 that meets a read or an
  // older queued write waits here and lands at a later clock without a read,
  // so writes stay in order. Entry 0 is the oldest. A pop shifts entry 1 down,
  // and a push fills the first free entry after the shift.
  reg  [      1:0] wq_valid_q;
  reg  [LOC_W-1:0] wq_loc_q                                                                  [0:1];
  reg  [COL_W-1:0] wq_col0_q                                                                 [0:1];
  reg  [COL_W-1:0] wq_col1_q                                                                 [0:1];

  wire             wq_pop = !busy && wq_valid_q[0];
  wire             wq_push = s4_we_q && (busy || wq_valid_q[0]);
  wire             write_s4 = !busy && !wq_valid_q[0] && s4_we_q;
  wire             wq_keep1 = wq_valid_q[1] && !wq_pop;
  wire             wq_low_free = wq_pop ? !wq_valid_q[1] : !wq_valid_q[0];
  wire             wq_shift = wq_pop && wq_valid_q[1];
  wire [      1:0] wq_load = {wq_push && !wq_low_free, (wq_push && wq_low_free) || wq_shift};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_we_q     <= 1'b0;
      s4_loc_q    <= {LOC_W{1'b0}};
      wq_valid_q  <= 2'b00;
      wq_loc_q[0] <= {LOC_W{1'b0}};
      wq_loc_q[1] <= {LOC_W{1'b0}};
    end else begin
      s4_we_q       <= in_valid;
      s4_loc_q      <= in_loc;
      wq_valid_q[0] <= (wq_pop ? wq_valid_q[1] : wq_valid_q[0]) || wq_push;
      wq_valid_q[1] <= wq_keep1 || (wq_push && !wq_low_free);
      if (wq_load[0]) wq_loc_q[0] <= wq_shift ? wq_loc_q[1] : s4_loc_q;
      if (wq_load[1]) wq_loc_q[1] <= s4_loc_q;
    end
  end

  always @(posedge clk) begin
    s4_col0_q <= in_col0;
    s4_col1_q <= in_col1;
    if (wq_load[0]) begin
      wq_col0_q[0] <= wq_shift ? wq_col0_q[1] : s4_col0_q;
      wq_col1_q[0] <= wq_shift ? wq_col1_q[1] : s4_col1_q;
    end
    if (wq_load[1]) begin
      wq_col0_q[1] <= s4_col0_q;
      wq_col1_q[1] <= s4_col1_q;
    end
  end

  // PORT SIDE
  assign full = wq_valid_q[1] && s4_we_q;
  assign queued = wq_valid_q[0];
  assign write = wq_pop || write_s4;
  assign write_loc = wq_valid_q[0] ? wq_loc_q[0] : s4_loc_q;
  assign write_col0 = wq_valid_q[0] ? wq_col0_q[0] : s4_col0_q;
  assign write_col1 = wq_valid_q[0] ? wq_col1_q[0] : s4_col1_q;

  assign head_match = (s4_we_q && s4_loc_q == head_loc) ||
                      (wq_valid_q[0] && wq_loc_q[0] == head_loc) ||
                      (wq_valid_q[1] && wq_loc_q[1] == head_loc);

  assign probe_match = (s4_we_q && s4_loc_q == probe_loc) ||
                       (wq_valid_q[0] && wq_loc_q[0] == probe_loc) ||
                       (wq_valid_q[1] && wq_loc_q[1] == probe_loc);

endmodule
