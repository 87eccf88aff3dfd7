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

  // last transfer, for tests that check the access phase itself
  int last_waits;              // access-phase cycles with PREADY low
  bit [31:0] last_prdata;
  bit last_pslverr;
  bit busy = 1'b0;            // a transfer holds the bus

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  task automatic transfer_strb(input bit write, input bit [11:0] addr, input bit [31:0] data,
                               input bit [3:0] strb, output bit [31:0] rdata, output bit err);
    int waited;
    // Callers in other processes wait for the bus, because a second transfer
    // started on it would take over the first one's address and data.
    while (busy) @(posedge clk);
    busy = 1'b1;
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= write ? strb : 4'h0;
    pprot   <= 3'($urandom);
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
    last_waits = waited - 1;
    last_prdata = prdata;
    last_pslverr = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    busy = 1'b0;
  endtask

  task automatic transfer(input bit write, input bit [11:0] addr, input bit [31:0] data,
                          output bit [31:0] rdata, output bit err);
    transfer_strb(write, addr, data, 4'hF, rdata, err);
  endtask

  task automatic write(input bit [11:0] addr, input bit [31:0] data, output bit err);
    bit [31:0] unused;
    transfer(1, addr, data, unused, err);
  endtask

  task automatic write_strb(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb,
                            output bit err);
    bit [31:0] unused;
    transfer_strb(1, addr, data, strb, unused, err);
  endtask

  task automatic read(input bit [11:0] addr, output bit [31:0] data, output bit err);
    transfer(0, addr, 32'h0, data, err);
  endtask

endmodule
