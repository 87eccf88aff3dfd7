module bslc_apb_bfm (
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);
  import bslc_tb_pkg::*;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  task automatic transfer(input bit write, input bit [11:0] addr, input bit [31:0] data,
                          output bit [31:0] rdata, output bit err);
    int waited;
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= write ? 4'hF : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 64) begin
        fail($sformatf("APB %s of %03x: no PREADY within 64 cycles", write ? "write" : "read",
                       addr));
        break;
      end
    end while (!pready);
    rdata = prdata;
    err   = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic write(input bit [11:0] addr, input bit [31:0] data, output bit err);
    bit [31:0] unused;
    transfer(1, addr, data, unused, err);
  endtask

  task automatic read(input bit [11:0] addr, output bit [31:0] data, output bit err);
    transfer(0, addr, 32'h0, data, err);
  endtask

endmodule
