module tb_xbar;

  localparam int NP = 4;  // ports
  localparam int NS = 4;  // slices
  localparam int REQ_W = 48;
  localparam int RSP_W = 11;
  localparam int ACK_W = 11;
  localparam int LINE_W = 512;
  localparam int MASK_W = 64;
  localparam int REQ_DEPTH = 16;
  localparam int WD_LINES = 32;
  localparam int PARTS = 16;
  localparam int VOQ_MAX = 8;

  // request fields
  localparam int OP_LSB = 0;
  localparam int PART_LSB = 3;
  localparam int PORT_LSB = 7;
  localparam int TOKEN_LSB = 9;
  localparam int TAG_LSB = 16;

  typedef struct {
    logic [REQ_W-1:0]  req;
    logic [LINE_W-1:0] wdata;
    logic [MASK_W-1:0] wmask;
  } line_req_t;

  typedef struct {
    logic [RSP_W-1:0]  meta;
    logic [LINE_W-1:0] data;
  } line_rsp_t;

  typedef struct {
    logic [ACK_W-1:0] meta;
    longint           cycle;
  } ack_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;

  // DUT SIGNALS
  logic [NP*NS-1:0] port_voq_valid;
  logic [NP*NS*REQ_W-1:0] port_voq_req;
  logic [NP*NS*LINE_W-1:0] port_voq_wdata;
  logic [NP*NS*MASK_W-1:0] port_voq_wmask;
  wire [NP*NS-1:0] xbar_voq_ready;
  logic [NP-1:0] port_rsp_busy;
  wire [NP-1:0] xbar_rsp_valid;
  wire [NP*RSP_W-1:0] xbar_rsp_meta;
  wire [NP*LINE_W-1:0] xbar_rsp_data;
  wire [NP*NS-1:0] xbar_ack_valid;
  wire [NP*NS*ACK_W-1:0] xbar_ack_meta;
  wire [NS-1:0] xsl_req_valid;
  wire [NS*REQ_W-1:0] xsl_req;
  wire [NS*LINE_W-1:0] xsl_wdata;
  wire [NS*MASK_W-1:0] xsl_wmask;
  logic [NS-1:0] sl_req_credit;
  logic [NS-1:0] sl_wd_credit;
  logic [NS-1:0] sl_rsp_valid;
  logic [NS*RSP_W-1:0] sl_rsp_meta;
  logic [NS*LINE_W-1:0] sl_rsp_data;
  wire [NS-1:0] sl_rsp_ready;
  logic [NS-1:0] sl_ack_valid;
  logic [NS*ACK_W-1:0] sl_ack_meta;
  logic [PARTS*8-1:0] cfg_part_weight;

  bslc_xbar u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_voq_valid (port_voq_valid),
      .port_voq_req   (port_voq_req),
      .port_voq_wdata (port_voq_wdata),
      .port_voq_wmask (port_voq_wmask),
      .xbar_voq_ready (xbar_voq_ready),
      .port_rsp_busy  (port_rsp_busy),
      .xbar_rsp_valid (xbar_rsp_valid),
      .xbar_rsp_meta  (xbar_rsp_meta),
      .xbar_rsp_data  (xbar_rsp_data),
      .xbar_ack_valid (xbar_ack_valid),
      .xbar_ack_meta  (xbar_ack_meta),
      .xsl_req_valid  (xsl_req_valid),
      .xsl_req        (xsl_req),
      .xsl_wdata      (xsl_wdata),
      .xsl_wmask      (xsl_wmask),
      .sl_req_credit  (sl_req_credit),
      .sl_wd_credit   (sl_wd_credit),
      .sl_rsp_valid   (sl_rsp_valid),
      .sl_rsp_meta    (sl_rsp_meta),
      .sl_rsp_data    (sl_rsp_data),
      .sl_rsp_ready   (sl_rsp_ready),
      .sl_ack_valid   (sl_ack_valid),
      .sl_ack_meta    (sl_ack_meta),
      .cfg_part_weight(cfg_part_weight)
  );

  // TEST KNOBS
  int gen_pct;  // chance per cycle that a port adds a request
  int gen_part[NP];  // partition of each port, or -1 for random
  int gen_slice;  // fixed target slice, or -1 for random
  int gen_write_pct[NP];
  int drain_pct[NS];  // chance per cycle that a slice pops its input FIFO
  int wd_free_pct[NS];  // chance per cycle that a slice frees a data line
  int rsp_pct;
  int ack_pct;
  int busy_pct;

  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] v;
    for (int i = 0; i < LINE_W / 32; i++) v[i*32+:32] = $urandom();
    return v;
  endfunction

  function automatic logic [MASK_W-1:0] random_mask();
    return {$urandom(), $urandom()};
  endfunction

  // PORT MODELS
  line_req_t voq[NP][NS][$];
  line_req_t expect_req[NP][NS][$];
  int sent_count[NP*NS];
  int token_seq[NP];

  always @(posedge clk) begin
    if (!rst_n) begin
      port_voq_valid <= '0;
    end else begin
      for (int p = 0; p < NP; p++) begin
        for (int s = 0; s < NS; s++) begin
          if (port_voq_valid[p*NS+s] && xbar_voq_ready[p*NS+s]) begin
            expect_req[p][s].push_back(voq[p][s].pop_front());
            sent_count[p*NS+s]++;
          end
        end
        if ($urandom_range(99) < gen_pct) begin
          int s;
          line_req_t r;
          int part;
          s = (gen_slice >= 0) ? gen_slice : $urandom_range(NS - 1);
          part = (gen_part[p] >= 0) ? gen_part[p] : $urandom_range(PARTS - 1);
          if (voq[p][s].size() < VOQ_MAX) begin
            r.req = '0;
            r.req[OP_LSB+:2] = ($urandom_range(99) < gen_write_pct[p]) ? 2'd1 : 2'd0;
            r.req[2] = $urandom_range(1);
            r.req[PART_LSB+:4] = part[3:0];
            r.req[PORT_LSB+:2] = p[1:0];
            r.req[TOKEN_LSB+:7] = token_seq[p][6:0];
            r.req[TAG_LSB+:32] = $urandom();
            r.wdata = random_line();
            r.wmask = random_mask();
            token_seq[p]++;
            voq[p][s].push_back(r);
          end
        end
        for (int s = 0; s < NS; s++) begin
          port_voq_valid[p*NS+s] <= (voq[p][s].size() != 0);
          if (voq[p][s].size() != 0) begin
            port_voq_req[(p*NS+s)*REQ_W+:REQ_W]     <= voq[p][s][0].req;
            port_voq_wdata[(p*NS+s)*LINE_W+:LINE_W] <= voq[p][s][0].wdata;
            port_voq_wmask[(p*NS+s)*MASK_W+:MASK_W] <= voq[p][s][0].wmask;
          end
        end
      end
    end
  end

  // SLICE MODELS
  line_req_t slice_fifo[NS][$];
  int wd_used[NS];
  int received[NS];
  int received_write[NS];
  int part_grants[PARTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      sl_req_credit <= '0;
      sl_wd_credit  <= '0;
    end else begin
      for (int s = 0; s < NS; s++) begin
        sl_req_credit[s] <= 1'b0;
        sl_wd_credit[s]  <= 1'b0;
        if (xsl_req_valid[s]) begin
          line_req_t got;
          line_req_t want;
          int p;
          got.req = xsl_req[s*REQ_W+:REQ_W];
          got.wdata = xsl_wdata[s*LINE_W+:LINE_W];
          got.wmask = xsl_wmask[s*MASK_W+:MASK_W];
          p = got.req[PORT_LSB+:2];
          received[s]++;
          part_grants[got.req[PART_LSB+:4]]++;
          if (slice_fifo[s].size() >= REQ_DEPTH) begin
            $error("slice %0d input FIFO overrun", s);
            errors++;
          end
          if (expect_req[p][s].size() == 0) begin
            $error("slice %0d got a request port %0d never sent", s, p);
            errors++;
          end else begin
            want = expect_req[p][s].pop_front();
            if (got.req !== want.req) begin
              $error("slice %0d request %h, expected %h", s, got.req, want.req);
              errors++;
            end
            if (got.req[OP_LSB+:2] == 2'd1 && (got.wdata !== want.wdata || got.wmask !== want.wmask)) begin
              $error("slice %0d write data or mask differs from port %0d", s, p);
              errors++;
            end
          end
          if (got.req[OP_LSB+:2] == 2'd1) begin
            received_write[s]++;
            wd_used[s]++;
            if (wd_used[s] > WD_LINES) begin
              $error("slice %0d write-data buffer overrun", s);
              errors++;
            end
          end
          slice_fifo[s].push_back(got);
        end
        if (slice_fifo[s].size() != 0 && $urandom_range(99) < drain_pct[s]) begin
          void'(slice_fifo[s].pop_front());
          sl_req_credit[s] <= 1'b1;
        end
        if (wd_used[s] != 0 && $urandom_range(99) < wd_free_pct[s]) begin
          wd_used[s]--;
          sl_wd_credit[s] <= 1'b1;
        end
      end
    end
  end

  // RESPONSE MODELS
  line_rsp_t expect_rsp[NS][NP][$];
  int rsp_seq[NS];
  int rsp_delivered;

  always @(posedge clk) begin
    if (!rst_n) begin
      sl_rsp_valid  <= '0;
      port_rsp_busy <= '0;
    end else begin
      for (int p = 0; p < NP; p++) begin
        if (xbar_rsp_valid[p]) begin
          line_rsp_t got;
          int s;
          got.meta = xbar_rsp_meta[p*RSP_W+:RSP_W];
          got.data = xbar_rsp_data[p*LINE_W+:LINE_W];
          s = got.meta[7+:2];  // slice number sits in the top token bits
          if (port_rsp_busy[p]) begin
            $error("response to port %0d while busy", p);
            errors++;
          end
          if (got.meta[1:0] != p[1:0]) begin
            $error("response for port %0d delivered to port %0d", got.meta[1:0], p);
            errors++;
          end else if (expect_rsp[s][p].size() == 0) begin
            $error("port %0d got a response slice %0d never sent", p, s);
            errors++;
          end else begin
            line_rsp_t want;
            want = expect_rsp[s][p].pop_front();
            if (got.meta !== want.meta || got.data !== want.data) begin
              $error("port %0d response from slice %0d differs", p, s);
              errors++;
            end
          end
          rsp_delivered++;
        end
        port_rsp_busy[p] <= ($urandom_range(99) < busy_pct);
      end
      for (int s = 0; s < NS; s++) begin
        if (!sl_rsp_valid[s] || sl_rsp_ready[s]) begin
          if ($urandom_range(99) < rsp_pct) begin
            line_rsp_t r;
            int p;
            p = $urandom_range(NP - 1);
            r.meta = '0;
            r.meta[1:0] = p[1:0];
            r.meta[2+:7] = {s[1:0], rsp_seq[s][4:0]};
            r.meta[9+:2] = $urandom_range(3);
            r.data = random_line();
            rsp_seq[s]++;
            expect_rsp[s][p].push_back(r);
            sl_rsp_valid[s] <= 1'b1;
            sl_rsp_meta[s*RSP_W+:RSP_W] <= r.meta;
            sl_rsp_data[s*LINE_W+:LINE_W] <= r.data;
          end else begin
            sl_rsp_valid[s] <= 1'b0;
          end
        end
      end
    end
  end

  // ACKNOWLEDGE MODELS
  ack_t expect_ack[NP][NS][$];
  int ack_delivered;

  always @(posedge clk) begin
    if (!rst_n) begin
      sl_ack_valid <= '0;
    end else begin
      for (int p = 0; p < NP; p++) begin
        for (int s = 0; s < NS; s++) begin
          if (xbar_ack_valid[p*NS+s]) begin
            logic [ACK_W-1:0] got;
            got = xbar_ack_meta[(p*NS+s)*ACK_W+:ACK_W];
            if (expect_ack[p][s].size() == 0) begin
              $error("port %0d got an ack slice %0d never sent", p, s);
              errors++;
            end else begin
              ack_t want;
              want = expect_ack[p][s].pop_front();
              if (got !== want.meta) begin
                $error("port %0d ack from slice %0d is %h, expected %h", p, s, got, want.meta);
                errors++;
              end
              if (cycle != want.cycle + 2) begin
                $error("port %0d ack from slice %0d took %0d cycles", p, s, cycle - want.cycle);
                errors++;
              end
            end
            ack_delivered++;
          end
        end
      end
      for (int s = 0; s < NS; s++) begin
        if ($urandom_range(99) < ack_pct) begin
          ack_t a;
          int   p;
          p = $urandom_range(NP - 1);
          a.meta = {$urandom_range(3), 7'($urandom()), p[1:0]};
          a.cycle = cycle;
          expect_ack[p][s].push_back(a);
          sl_ack_valid[s] <= 1'b1;
          sl_ack_meta[s*ACK_W+:ACK_W] <= a.meta;
        end else begin
          sl_ack_valid[s] <= 1'b0;
        end
      end
    end
  end

  // HELPERS
  task automatic set_weights(input int w[PARTS]);
    for (int i = 0; i < PARTS; i++) cfg_part_weight[i*8+:8] = w[i][7:0];
  endtask

  task automatic quiesce();
    int pending;
    gen_pct = 0;
    rsp_pct = 0;
    ack_pct = 0;
    for (int s = 0; s < NS; s++) begin
      drain_pct[s]   = 100;
      wd_free_pct[s] = 100;
    end
    do begin
      repeat (20) @(posedge clk);
      pending = 0;
      for (int p = 0; p < NP; p++)
      for (int s = 0; s < NS; s++) pending += voq[p][s].size() + expect_req[p][s].size();
      for (int s = 0; s < NS; s++) pending += slice_fifo[s].size() + wd_used[s];
    end while (pending != 0);
    repeat (10) @(posedge clk);
  endtask

  task automatic check_drained();
    for (int p = 0; p < NP; p++) begin
      for (int s = 0; s < NS; s++) begin
        if (expect_rsp[s][p].size() != 0) begin
          $error("%0d responses from slice %0d to port %0d were lost", expect_rsp[s][p].size(), s,
                 p);
          errors++;
        end
        if (expect_ack[p][s].size() != 0) begin
          $error("%0d acks from slice %0d to port %0d were lost", expect_ack[p][s].size(), s, p);
          errors++;
        end
      end
    end
  endtask

  // Every port feeds slice 0 from its own partition and the slice drains at
  // full rate, so each backlogged partition should get weight/sum of grants.
  // A programmed weight of 0 counts as 1.
  task automatic weighted_phase(input int w[NP], input int cycles);
    int weights[PARTS];
    int total;
    int wsum;
    int got[NP];
    int share[NP];
    for (int i = 0; i < PARTS; i++) weights[i] = 1;
    for (int p = 0; p < NP; p++) weights[p+4] = w[p];
    set_weights(weights);
    for (int p = 0; p < NP; p++) gen_part[p] = p + 4;
    gen_slice = 0;
    gen_pct   = 100;
    for (int p = 0; p < NP; p++) gen_write_pct[p] = 0;
    drain_pct[0] = 100;
    // Deficit left from the previous weights is spent before the first reload.
    repeat (600) @(posedge clk);
    for (int i = 0; i < PARTS; i++) part_grants[i] = 0;
    repeat (cycles) @(posedge clk);
    total = 0;
    wsum  = 0;
    for (int p = 0; p < NP; p++) begin
      share[p] = (w[p] == 0) ? 1 : w[p];
      got[p]   = part_grants[p+4];
      total += got[p];
      wsum += share[p];
    end
    if (total < cycles - 2) begin
      $error("saturated slice granted %0d lines in %0d cycles", total, cycles);
      errors++;
    end
    for (int p = 0; p < NP; p++) begin
      real want;
      real slack;
      want  = real'(total) * share[p] / wsum;
      // Every round gives each partition exactly its weight, so a partial
      // round at either end of the window is the only slack.
      slack = share[p] + 2.0;
      $display("weights %0d %0d %0d %0d: partition %0d got %0d, expected %0.1f", w[0], w[1], w[2],
               w[3], p + 4, got[p], want);
      if (real'(got[p]) > want + slack || real'(got[p]) < want - slack || got[p] == 0) begin
        $error("partition %0d got %0d of %0d grants, expected %0.1f", p + 4, got[p], total, want);
        errors++;
      end
    end
    gen_pct = 0;
    quiesce();
  endtask

  // MAIN SEQUENCE
  initial begin
    int w[PARTS];
    int start_count;
    gen_pct   = 0;
    gen_slice = -1;
    for (int p = 0; p < NP; p++) gen_write_pct[p] = 50;
    rsp_pct  = 0;
    ack_pct  = 0;
    busy_pct = 0;
    for (int p = 0; p < NP; p++) gen_part[p] = -1;
    for (int s = 0; s < NS; s++) begin
      drain_pct[s]   = 100;
      wd_free_pct[s] = 100;
    end
    for (int i = 0; i < PARTS; i++) w[i] = 1;
    set_weights(w);
    port_voq_req = '0;
    port_voq_wdata = '0;
    port_voq_wmask = '0;
    sl_rsp_meta = '0;
    sl_rsp_data = '0;
    sl_ack_meta = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // random traffic with slice backpressure, busy ports and acks
    gen_pct  = 60;
    rsp_pct  = 70;
    ack_pct  = 50;
    busy_pct = 30;
    for (int s = 0; s < NS; s++) begin
      drain_pct[s]   = 20 + 20 * s;
      wd_free_pct[s] = 15 + 20 * s;
    end
    for (int i = 0; i < PARTS; i++) w[i] = $urandom_range(1, 6);
    set_weights(w);
    repeat (6000) @(posedge clk);
    busy_pct = 0;
    quiesce();
    repeat (20) @(posedge clk);
    check_drained();
    $display("random phase: %0d + %0d + %0d + %0d requests, %0d responses, %0d acks", received[0],
             received[1], received[2], received[3], rsp_delivered, ack_delivered);

    // request credits: a stalled slice takes exactly its FIFO depth
    for (int p = 0; p < NP; p++) gen_part[p] = -1;
    drain_pct[1] = 0;
    gen_slice = 1;
    for (int p = 0; p < NP; p++) gen_write_pct[p] = 0;
    start_count = received[1];
    gen_pct = 100;
    repeat (200) @(posedge clk);
    if (received[1] - start_count != REQ_DEPTH) begin
      $error("stalled slice took %0d requests, expected %0d", received[1] - start_count, REQ_DEPTH);
      errors++;
    end
    gen_pct = 0;
    quiesce();

    // write-data credits: the slice pops requests but keeps every data line,
    // while port 3 sends only reads that must keep flowing
    wd_free_pct[2] = 0;
    gen_slice = 2;
    for (int p = 0; p < NP - 1; p++) gen_write_pct[p] = 100;
    gen_write_pct[NP-1] = 0;
    start_count = received_write[2];
    gen_pct = 100;
    repeat (300) @(posedge clk);
    if (received_write[2] - start_count != WD_LINES) begin
      $error("slice holding its data lines took %0d writes, expected %0d",
             received_write[2] - start_count, WD_LINES);
      errors++;
    end
    start_count = sent_count[(NP-1)*NS+2];
    repeat (100) @(posedge clk);
    if (sent_count[(NP-1)*NS+2] - start_count < 90) begin
      $error("reads stalled behind write-data credits (%0d in 100 cycles)",
             sent_count[(NP-1)*NS+2] - start_count);
      errors++;
    end
    gen_pct = 0;
    quiesce();

    // weighted arbitration
    weighted_phase('{1, 1, 1, 1}, 4000);
    weighted_phase('{1, 2, 3, 4}, 4000);
    weighted_phase('{8, 1, 1, 2}, 4000);
    weighted_phase('{5, 0, 5, 0}, 4000);
    weighted_phase('{200, 1, 50, 7}, 8000);
    weighted_phase('{0, 0, 0, 0}, 4000);
    weighted_phase('{0, 255, 0, 255}, 8000);
    weighted_phase('{0, 3, 7, 1}, 4000);

    check_drained();
    if (errors == 0) $display("TEST PASSED tb_xbar");
    else $fatal(1, "TEST FAILED tb_xbar with %0d errors", errors);
    $finish;
  end

  initial begin
    #50_000_000;
    $fatal(1, "tb_xbar watchdog");
  end

endmodule
