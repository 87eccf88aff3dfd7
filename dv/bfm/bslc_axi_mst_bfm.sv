module bslc_axi_mst_bfm #(
    parameter int PORT = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    output logic [  7:0] awid,
    output logic [ 39:0] awaddr,
    output logic [  7:0] awlen,
    output logic [  2:0] awsize,
    output logic [  1:0] awburst,
    output logic         awlock,
    output logic [  3:0] awcache,
    output logic [  2:0] awprot,
    output logic [  3:0] awqos,
    output logic [  3:0] awuser,
    output logic         awvalid,
    input  logic         awready,
    output logic [255:0] wdata,
    output logic [ 31:0] wstrb,
    output logic         wlast,
    output logic         wvalid,
    input  logic         wready,
    input  logic [  7:0] bid,
    input  logic [  1:0] bresp,
    input  logic         bvalid,
    output logic         bready,
    output logic [  7:0] arid,
    output logic [ 39:0] araddr,
    output logic [  7:0] arlen,
    output logic [  2:0] arsize,
    output logic [  1:0] arburst,
    output logic         arlock,
    output logic [  3:0] arcache,
    output logic [  2:0] arprot,
    output logic [  3:0] arqos,
    output logic [  3:0] aruser,
    output logic         arvalid,
    input  logic         arready,
    input  logic [  7:0] rid,
    input  logic [255:0] rdata,
    input  logic [  1:0] rresp,
    input  logic         rlast,
    input  logic         rvalid,
    output logic         rready
);
  import bslc_tb_pkg::*;

  int ar_serial;
  int aw_serial;
  int w_serial;
  int w_beat;
  int ar_gap;
  int aw_gap;
  int w_gap;

  function automatic int gap(int max);
    if (max <= 0) return 0;
    return $urandom_range(max);
  endfunction

  // READ ADDRESS
  always @(posedge clk or negedge rst_n) begin
    int wait_cycles;
    if (!rst_n) begin
      arvalid <= 1'b0;
      ar_gap  <= 0;
    end else begin
      wait_cycles = ar_gap;
      if (arvalid && arready) begin
        on_ar(ar_serial);
        wait_cycles = gap(ar_gap_max[PORT]);
      end
      if (!arvalid || arready) begin
        if (wait_cycles > 0) begin
          arvalid <= 1'b0;
          ar_gap  <= wait_cycles - 1;
        end else if (ar_q[PORT].size() > 0 && rd_inflight[PORT] < max_rd_out[PORT]) begin
          ar_serial = ar_q[PORT].pop_front();
          rd_inflight[PORT]++;
          arid    <= txn[ar_serial].id;
          araddr  <= txn[ar_serial].addr;
          arlen   <= txn[ar_serial].len;
          arsize  <= txn[ar_serial].size;
          arburst <= txn[ar_serial].burst;
          arlock  <= txn[ar_serial].lock;
          arcache <= txn[ar_serial].cache;
          arprot  <= txn[ar_serial].prot;
          arqos   <= txn[ar_serial].qos;
          aruser  <= txn[ar_serial].user;
          arvalid <= 1'b1;
          ar_gap  <= 0;
        end else begin
          arvalid <= 1'b0;
          ar_gap  <= 0;
        end
      end
    end
  end

  // WRITE ADDRESS
  always @(posedge clk or negedge rst_n) begin
    int wait_cycles;
    if (!rst_n) begin
      awvalid <= 1'b0;
      aw_gap  <= 0;
    end else begin
      wait_cycles = aw_gap;
      if (awvalid && awready) begin
        on_aw(aw_serial);
        wait_cycles = gap(aw_gap_max[PORT]);
      end
      if (!awvalid || awready) begin
        if (wait_cycles > 0) begin
          awvalid <= 1'b0;
          aw_gap  <= wait_cycles - 1;
        end else if (aw_q[PORT].size() > 0 && wr_inflight[PORT] < max_wr_out[PORT]) begin
          aw_serial = aw_q[PORT].pop_front();
          wr_inflight[PORT]++;
          awid    <= txn[aw_serial].id;
          awaddr  <= txn[aw_serial].addr;
          awlen   <= txn[aw_serial].len;
          awsize  <= txn[aw_serial].size;
          awburst <= txn[aw_serial].burst;
          awlock  <= txn[aw_serial].lock;
          awcache <= txn[aw_serial].cache;
          awprot  <= txn[aw_serial].prot;
          awqos   <= txn[aw_serial].qos;
          awuser  <= txn[aw_serial].user;
          awvalid <= 1'b1;
          aw_gap  <= 0;
        end else begin
          awvalid <= 1'b0;
          aw_gap  <= 0;
        end
      end
    end
  end

  // WRITE DATA IN AW ORDER, ALLOWED TO LEAD ITS AW
  always @(posedge clk or negedge rst_n) begin
    int wait_cycles;
    if (!rst_n) begin
      wvalid   <= 1'b0;
      wlast    <= 1'b0;
      w_serial = 0;
      w_beat   = 0;
      w_gap    <= 0;
    end else begin
      wait_cycles = w_gap;
      if (wvalid && wready) begin
        on_w(w_serial, w_beat);
        wait_cycles = gap(w_gap_max[PORT]);
        if (wlast) begin
          void'(w_q[PORT].pop_front());
          w_beat = 0;
        end else begin
          w_beat = w_beat + 1;
        end
      end
      if (!wvalid || wready) begin
        if (wait_cycles > 0) begin
          wvalid <= 1'b0;
          w_gap  <= wait_cycles - 1;
        end else if (w_q[PORT].size() > 0) begin
          w_serial = w_q[PORT][0];
          wdata  <= bslc_tb_pkg::wdata[w_serial][w_beat];
          wstrb  <= bslc_tb_pkg::wstrb[w_serial][w_beat] &
                    beat_lanes(txn[w_serial].addr, txn[w_serial].size, txn[w_serial].len,
                               txn[w_serial].burst, w_beat);
          wlast  <= (w_beat == int'(txn[w_serial].len));
          wvalid <= 1'b1;
          w_gap  <= 0;
        end else begin
          wvalid <= 1'b0;
          w_gap  <= 0;
        end
      end
    end
  end

  // RESPONSES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready <= 1'b0;
      bready <= 1'b0;
    end else begin
      if (rvalid && rready) on_r(PORT, rid, rdata, rresp, rlast);
      if (bvalid && bready) on_b(PORT, bid, bresp);
      rready <= ($urandom_range(99) < rready_pct[PORT]);
      bready <= ($urandom_range(99) < bready_pct[PORT]);
    end
  end

endmodule
