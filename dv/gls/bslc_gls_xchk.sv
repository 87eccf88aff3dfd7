// Requires every control output of the top known once initialization has ended.
module bslc_gls_xchk #(
    parameter int ROWS = 1024
) (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] s_axi_awready,
    input logic [3:0] s_axi_wready,
    input logic [3:0] s_axi_bvalid,
    input logic [3:0] s_axi_arready,
    input logic [3:0] s_axi_rvalid,
    input logic [3:0] m_axi_awvalid,
    input logic [3:0] m_axi_wvalid,
    input logic [3:0] m_axi_bready,
    input logic [3:0] m_axi_arvalid,
    input logic [3:0] m_axi_rready,
    input logic       apb_pready,
    input logic       apb_pslverr,
    input logic       key_valid,
    input logic       key_ready,
    input logic       irq
);

  // INITIALIZATION BOUND OF THE SPECIFICATION
  // INIT_DONE is due ROWS + 16 cycles after reset release and 16 cycles after
  // the key handshake, whichever is later.
  localparam int SETTLE = 16;
  localparam int GROUPS = 14;
  localparam int CONTROL_W = 10 * 4 + 4;

  logic [CONTROL_W-1:0] controls;
  assign controls = {
    s_axi_awready,
    s_axi_wready,
    s_axi_bvalid,
    s_axi_arready,
    s_axi_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    apb_pready,
    apb_pslverr,
    key_ready,
    irq
  };

  // names and widths in the order of controls, most significant first
  string group_name[GROUPS] = '{
      "s_axi_awready",
      "s_axi_wready",
      "s_axi_bvalid",
      "s_axi_arready",
      "s_axi_rvalid",
      "m_axi_awvalid",
      "m_axi_wvalid",
      "m_axi_bready",
      "m_axi_arvalid",
      "m_axi_rready",
      "apb_pready",
      "apb_pslverr",
      "key_ready",
      "irq"
  };
  int group_width[GROUPS] = '{4, 4, 4, 4, 4, 4, 4, 4, 4, 4, 1, 1, 1, 1};

  function automatic string unknown_names(logic [CONTROL_W-1:0] value);
    string text;
    int msb;
    text = "";
    msb  = $bits(value) - 1;
    for (int g = 0; g < GROUPS; g++) begin
      for (int b = group_width[g] - 1; b >= 0; b--) begin
        if ($isunknown(value[msb-(group_width[g]-1-b)])) begin
          text = {text, " ", group_name[g]};
          if (group_width[g] > 1) text = {text, $sformatf("[%0d]", b)};
        end
      end
      msb = msb - group_width[g];
    end
    return text;
  endfunction

  // RESET, KEY AND INITIALIZATION
  // The netlist starts from X, so rst_n rising from X at time zero is not a
  // release. Only a release after rst_n was seen low arms the check. Outputs
  // are sampled at the falling edge, where the zero-delay cells have settled.
  bit reset_seen;
  bit key_seen;
  bit armed;
  bit known_seen;
  longint unsigned cycle;
  longint unsigned since_release;
  longint unsigned since_key;
  longint unsigned known_cycle;  // first cycle after the last release with all known
  longint unsigned checked;
  int fails;
  int reset_fails;
  int releases;

  always @(negedge clk) begin
    cycle++;
    if (rst_n === 1'b0) begin
      reset_seen = 1'b1;
      key_seen = 1'b0;
      armed = 1'b0;
      known_seen = 1'b0;
      since_release = 0;
      since_key = 0;
    end else if (rst_n !== 1'b1) begin
      if (reset_seen) begin
        reset_fails++;
        $error("gls: rst_n is %b after a reset", rst_n);
      end
    end else if (reset_seen) begin
      if (since_release == 0) releases++;
      since_release++;
      if (key_seen) since_key++;
      else if (key_valid === 1'b1 && key_ready === 1'b1) key_seen = 1'b1;
      if (!known_seen && !$isunknown(controls)) begin
        known_seen  = 1'b1;
        known_cycle = since_release;
      end
      if (!armed && key_seen && since_release >= ROWS + SETTLE && since_key >= SETTLE) begin
        armed = 1'b1;
        $display("gls: control outputs checked from cycle %0d, %0d cycles after release %0d",
                 cycle, since_release, releases);
      end

      // CONTROL OUTPUTS KNOWN
      if (armed) begin
        checked++;
        a_controls_known :
        assert (!$isunknown(controls))
        else begin
          fails++;
          if (fails <= 20) $error("gls: unknown control outputs:%s", unknown_names(controls));
        end
      end
    end
  end

  final begin
    if (checked == 0) begin
      $error("gls: no cycle was checked, initialization never ended after a reset");
    end else begin
      $display("GLS CONTROLS %0d cycles checked, %0d with an unknown output, all known %0d cycles after the last release",
               checked, fails, known_seen ? int'(known_cycle) : -1);
      if (fails != 0) $error("gls: %0d checked cycles with an unknown control output", fails);
      if (reset_fails != 0) $error("gls: rst_n unknown in %0d cycles after a reset", reset_fails);
    end
  end

endmodule

bind bslc_top bslc_gls_xchk #(.ROWS(ROWS)) u_gls_xchk (.*);
