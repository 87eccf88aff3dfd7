// Refetch of a clean line after an uncorrectable data error.
module bslc_sdat_rfetch #(
    parameter LOC_W = 14
) (
    input clk,
    input rst_n,

    // SQUASHED OP
    input             squash,
    input [     31:0] squash_tag,
    input [LOC_W-1:0] squash_loc,

    // DOWNSTREAM READ
    output        ar_valid,
    output [31:0] tag,
    input         ar_accept,
    input         line_valid,
    input         line_err,
    input  [ 1:0] line_resp,

    // PIPELINE
    output             busy,
    output             refill,
    output [LOC_W-1:0] loc,
    input              issue,
    output             force_dirty,
    output [      1:0] force_resp,
    output             ev_err
);

  // STATES
  localparam [1:0] RF_IDLE = 2'd0;
  localparam [1:0] RF_AR = 2'd1;
  localparam [1:0] RF_WAIT = 2'd2;
  localparam [1:0] RF_FILL = 2'd3;

  reg [      1:0] state_q;
  reg [     31:0] tag_q;
  reg [LOC_W-1:0] loc_q;
  reg             force_q;
  reg [      1:0] force_resp_q;  // code of the failed refetch

  // The op that waited runs again as if its line were dirty, so a second
  // uncorrectable error is answered rather than refetched again. After a
  // failed refetch it carries the code that memory returned.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RF_IDLE;
      tag_q   <= 32'd0;
      loc_q   <= {LOC_W{1'b0}};
      force_q <= 1'b0;
      force_resp_q <= 2'd0;
    end else begin
      case (state_q)
        RF_IDLE: begin
          if (squash) begin
            state_q <= RF_AR;
            tag_q   <= squash_tag;
            loc_q   <= squash_loc;
          end
        end
        RF_AR: begin
          if (ar_accept) state_q <= RF_WAIT;
        end
        RF_WAIT: begin
          if (line_valid) begin
            if (line_err) begin
              state_q      <= RF_IDLE;
              force_q      <= 1'b1;
              force_resp_q <= line_resp;
            end else begin
              state_q <= RF_FILL;
            end
          end
        end
        default: begin
          state_q      <= RF_IDLE;
          force_q      <= 1'b1;
          force_resp_q <= 2'd0;
        end
      endcase
      if (issue) force_q <= 1'b0;
    end
  end

  assign ar_valid    = state_q == RF_AR;
  assign tag         = tag_q;
  assign busy        = state_q != RF_IDLE;
  assign refill      = state_q == RF_FILL;
  assign loc         = loc_q;
  assign force_dirty = force_q;
  assign force_resp  = force_resp_q;
  assign ev_err      = state_q == RF_WAIT && line_valid && line_err;

endmodule
