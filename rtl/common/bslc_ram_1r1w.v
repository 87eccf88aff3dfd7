// Two-port RAM wrapper with one read and one write port and a read latency of two.
module bslc_ram_1r1w #(
    parameter WIDTH = 46,
    parameter DEPTH = 1024
) (
    input                      clk,
    input                      we,
    input  [$clog2(DEPTH)-1:0] waddr,
    input  [        WIDTH-1:0] wdata,
    input                      re,
    input  [$clog2(DEPTH)-1:0] raddr,
    output [        WIDTH-1:0] rdata
);

  // READ PIPELINE
  reg              ram_read_q;  // array read issued last cycle
  reg  [WIDTH-1:0] ram_rdata_q;
  wire [WIDTH-1:0] ram_array_rdata;

  always @(posedge clk) begin
    ram_read_q <= re;
    if (ram_read_q) begin
      ram_rdata_q <= ram_array_rdata;
    end
  end

  assign rdata = ram_rdata_q;

`ifndef SYNTHESIS

  // BEHAVIORAL ARRAY
  reg [WIDTH-1:0] mem         [0:DEPTH-1];
  reg [WIDTH-1:0] ram_array_q;

  always @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
    if (re) begin
      ram_array_q <= mem[raddr];
    end
  end

  assign ram_array_rdata = ram_array_q;

`else

  localparam ADDR_W = $clog2(DEPTH);

  // Arrays deeper than WRITE_ROWS_MAX rows of macros take their write through
  // a register stage, with one copy of the address and data for every
  // WRITE_GROUP_ROWS rows and one enable register per row.
  localparam WRITE_ROWS_MAX = 8;
  localparam WRITE_GROUP_ROWS = 4;

  // MACRO TABLE
  // Kinds are fakeregfile_32x46, fakeregfile_64x64 and fakeregfile_128x64.
  // The cost is the footprint with a 2 um placement halo on every side, in
  // units of 0.01 um2, so that tiling with many small macros is not preferred
  // over a few large ones.
  localparam MACRO_KINDS = 3;

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        0: macro_depth = 32;
        1: macro_depth = 64;
        default: macro_depth = 128;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        0: macro_width = 46;
        default: macro_width = 64;
      endcase
    end
  endfunction

  function integer macro_cost;
    input integer kind;
    begin
      case (kind)
        0: macro_cost = 20966;
        1: macro_cost = 39552;
        default: macro_cost = 46474;
      endcase
    end
  endfunction

  function integer pick_macro;
    input integer depth;
    input integer width;
    integer kind;
    integer cost;
    integer best_cost;
    begin
      pick_macro = 0;
      best_cost  = 0;
      for (kind = 0; kind < MACRO_KINDS; kind = kind + 1) begin
        cost = ((depth + macro_depth(kind) - 1) / macro_depth(kind)) *
            ((width + macro_width(kind) - 1) / macro_width(kind)) * macro_cost(kind);
        if ((kind == 0) || (cost < best_cost)) begin
          pick_macro = kind;
          best_cost  = cost;
        end
      end
    end
  endfunction

  genvar r;
  genvar c;
  genvar b;
  genvar g;
  generate
    if (WIDTH * DEPTH > 4096) begin : g_macro

      // TILING
      localparam KIND = pick_macro(DEPTH, WIDTH);
      localparam MACRO_DEPTH = macro_depth(KIND);
      localparam MACRO_WIDTH = macro_width(KIND);
      localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam TILE_ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam TILE_COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam BANK_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
      localparam WIDE_W = TILE_COLS * MACRO_WIDTH;
      localparam WRITE_STAGE = TILE_ROWS > WRITE_ROWS_MAX;
      localparam GROUP_ROWS = WRITE_STAGE ? WRITE_GROUP_ROWS : TILE_ROWS;
      localparam WRITE_GROUPS = (TILE_ROWS + GROUP_ROWS - 1) / GROUP_ROWS;

      wire [MACRO_ADDR_W-1:0] tile_waddr;
      wire [MACRO_ADDR_W-1:0] tile_raddr;
      wire [      BANK_W-1:0] tile_wbank;
      wire [      BANK_W-1:0] tile_rbank;
      reg  [      BANK_W-1:0] tile_rbank_q;
      wire [      WIDE_W-1:0] tile_rdata   [0:(1<<BANK_W)-1];

      // ADDRESS SPLIT
      if (ADDR_W > MACRO_ADDR_W) begin : g_banked
        assign tile_waddr = waddr[MACRO_ADDR_W-1:0];
        assign tile_raddr = raddr[MACRO_ADDR_W-1:0];
        assign tile_wbank = waddr[ADDR_W-1:MACRO_ADDR_W];
        assign tile_rbank = raddr[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W == MACRO_ADDR_W) begin : g_exact
        assign tile_waddr = waddr;
        assign tile_raddr = raddr;
        assign tile_wbank = {BANK_W{1'b0}};
        assign tile_rbank = {BANK_W{1'b0}};
      end else begin : g_shallow
        assign tile_waddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, waddr};
        assign tile_raddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, raddr};
        assign tile_wbank = {BANK_W{1'b0}};
        assign tile_rbank = {BANK_W{1'b0}};
      end

      always @(posedge clk) begin
        if (re) begin
          tile_rbank_q <= tile_rbank;
        end
      end

      // WRITE STAGE
      // Pad columns past WIDTH are written with zero. The stage registers load
      // on every edge and have no reset, because the row enables follow the
      // caller's enable, which is reset, from the first edge on.
      wire [WRITE_GROUPS*WIDE_W-1:0] group_wdata;
      wire [WRITE_GROUPS*MACRO_ADDR_W-1:0] group_waddr;

      for (g = 0; g < WRITE_GROUPS; g = g + 1) begin : g_write_group
        if (WRITE_STAGE) begin : g_staged
          // The copies are equal by design and must not be joined.
          (* keep *) reg [WIDTH-1:0] group_wdata_q;
          (* keep *) reg [MACRO_ADDR_W-1:0] group_waddr_q;

          always @(posedge clk) begin
            group_wdata_q <= wdata;
            group_waddr_q <= tile_waddr;
          end

          for (b = 0; b < WIDE_W; b = b + 1) begin : g_pad
            if (b < WIDTH) begin : g_data
              assign group_wdata[g*WIDE_W+b] = group_wdata_q[b];
            end else begin : g_zero
              assign group_wdata[g*WIDE_W+b] = 1'b0;
            end
          end
          assign group_waddr[g*MACRO_ADDR_W+:MACRO_ADDR_W] = group_waddr_q;
        end else begin : g_direct
          for (b = 0; b < WIDE_W; b = b + 1) begin : g_pad
            if (b < WIDTH) begin : g_data
              assign group_wdata[g*WIDE_W+b] = wdata[b];
            end else begin : g_zero
              assign group_wdata[g*WIDE_W+b] = 1'b0;
            end
          end
          assign group_waddr[g*MACRO_ADDR_W+:MACRO_ADDR_W] = tile_waddr;
        end
      end

      // MACROS
      for (r = 0; r < TILE_ROWS; r = r + 1) begin : g_row
        localparam [31:0] ROW_WORD = r;
        wire tile_we = we && (tile_wbank == ROW_WORD[BANK_W-1:0]);
        wire tile_re = re && (tile_rbank == ROW_WORD[BANK_W-1:0]);

        localparam GROUP = r / GROUP_ROWS;
        wire row_we;

        if (WRITE_STAGE) begin : g_staged
          (* keep *) reg row_we_q;

          always @(posedge clk) begin
            row_we_q <= tile_we;
          end

          assign row_we = row_we_q;
        end else begin : g_direct
          assign row_we = tile_we;
        end

        for (c = 0; c < TILE_COLS; c = c + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] macro_wdata = group_wdata[GROUP*WIDE_W+c*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_ADDR_W-1:0] macro_waddr = group_waddr[GROUP*MACRO_ADDR_W+:MACRO_ADDR_W];

          if (KIND == 0) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rdata_out(tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
                .raddr_in (tile_raddr),
                .ren_in   (tile_re),
                .wdata_in (macro_wdata),
                .waddr_in (macro_waddr),
                .wen_in   (row_we),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .wclk     (clk)
            );
          end else if (KIND == 1) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rdata_out(tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
                .raddr_in (tile_raddr),
                .ren_in   (tile_re),
                .wdata_in (macro_wdata),
                .waddr_in (macro_waddr),
                .wen_in   (row_we),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .wclk     (clk)
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rdata_out(tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
                .raddr_in (tile_raddr),
                .ren_in   (tile_re),
                .wdata_in (macro_wdata),
                .waddr_in (macro_waddr),
                .wen_in   (row_we),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .wclk     (clk)
            );
          end
        end
      end

      // Bank numbers past the last row of macros never occur and read zero.
      for (r = TILE_ROWS; r < (1 << BANK_W); r = r + 1) begin : g_unused_row
        assign tile_rdata[r] = {WIDE_W{1'b0}};
      end

      // READ MUX
      // Pad columns past WIDTH are written with zero and never read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WIDE_W-1:0] tile_rdata_sel = tile_rdata[tile_rbank_q];
      /* verilator lint_on UNUSEDSIGNAL */

      // WRITE FORWARDING
      // A staged write reaches its macro one edge late, on the edge that
      // samples a read issued in the cycle after the write. Such a read of the
      // same address takes the staged data instead, so that the ports keep
      // the timing of an unstaged write.
      if (WRITE_STAGE) begin : g_forward
        // The first group's registers hold the staged address and data.
        reg ram_we_q;
        reg [BANK_W-1:0] ram_wbank_q;
        reg ram_fwd_hit_q;
        reg [WIDTH-1:0] ram_fwd_data_q;
        wire ram_fwd_hit = re && ram_we_q && (tile_rbank == ram_wbank_q) &&
            (tile_raddr == group_waddr[MACRO_ADDR_W-1:0]);

        always @(posedge clk) begin
          ram_we_q    <= we;
          ram_wbank_q <= tile_wbank;
          if (re) begin
            ram_fwd_hit_q  <= ram_fwd_hit;
            ram_fwd_data_q <= group_wdata[WIDTH-1:0];
          end
        end

        assign ram_array_rdata = ram_fwd_hit_q ? ram_fwd_data_q : tile_rdata_sel[WIDTH-1:0];
      end else begin : g_unforwarded
        assign ram_array_rdata = tile_rdata_sel[WIDTH-1:0];
      end

    end else begin : g_flop

      // FLOP ARRAY
      reg [WIDTH-1:0] mem         [0:DEPTH-1];
      reg [WIDTH-1:0] ram_array_q;

      always @(posedge clk) begin
        if (we) begin
          mem[waddr] <= wdata;
        end
        if (re) begin
          ram_array_q <= mem[raddr];
        end
      end

      assign ram_array_rdata = ram_array_q;

    end
  endgenerate

`endif

endmodule
