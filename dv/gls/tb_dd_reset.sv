`timescale 1ps / 1ps

module tb_dd_reset;

  localparam time HalfPeriod = 1176;
  localparam time HelperHalfPeriod = 2500;
  localparam time HelperStart = 1700;
  localparam int NumCh = 3;
  localparam int DacW = 16;
  localparam logic [DacW-1:0] DacReset = 16'h8000;
  localparam int ResetTicks = 12;
  localparam int WatchTicks = 128;

  // sampled clocks near 125 MHz, each a little apart so that they drift
  // across both clocks while the netlist leaves reset
  localparam time InputHalfPeriod[NumCh] = '{4000, 4013, 3989};

  logic             clk;
  logic             rst_n;
  logic             clk_dmtd;
  logic             rst_dmtd_n;
  logic [NumCh-1:0] dd_clk;
  logic [     31:0] prdata;
  logic             pready;
  logic             pslverr;
  logic             irq;
  logic [ DacW-1:0] dac_h_word;
  logic             dac_h_load;
  logic [ DacW-1:0] dac_m_word;
  logic             dac_m_load;

  int               errors = 0;

  kfl_dd_top dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .clk_dmtd_i  (clk_dmtd),
      .rst_dmtd_ni (rst_dmtd_n),
      .psel_i      (1'b0),
      .penable_i   (1'b0),
      .pwrite_i    (1'b0),
      .paddr_i     (12'h0),
      .pwdata_i    (32'h0),
      .pstrb_i     (4'h0),
      .pprot_i     (3'h0),
      .prdata_o    (prdata),
      .pready_o    (pready),
      .pslverr_o   (pslverr),
      .irq_o       (irq),
      .dd_clk_i    (dd_clk),
      .dac_h_word_o(dac_h_word),
      .dac_h_load_o(dac_h_load),
      .dac_m_word_o(dac_m_word),
      .dac_m_load_o(dac_m_load)
  );

  // clocks
  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  initial begin
    clk_dmtd = 1'b0;
    #(HelperStart);
    forever #(HelperHalfPeriod) clk_dmtd = ~clk_dmtd;
  end

  for (genvar ch = 0; ch < NumCh; ch++) begin : g_input
    initial begin
      dd_clk[ch] = 1'b0;
      #(ch * 1111);
      forever #(InputHalfPeriod[ch]) dd_clk[ch] = ~dd_clk[ch];
    end
  end

  // checks
  task automatic expect_known(string name, logic [31:0] value, string when);
    if ($isunknown(value)) begin
      errors++;
      $error("%s is unknown %s", name, when);
    end
  endtask

  task automatic expect_value(string name, logic [31:0] value, logic [31:0] expected,
                              string when);
    if (value !== expected) begin
      errors++;
      $error("%s is 0x%0h %s, expected 0x%0h", name, value, when, expected);
    end
  endtask

  // Only the strobes, the DAC words and irq_o have values given for reset.
  // IRQ_EN resets to 0, so irq_o stays 0 with no register written.
  task automatic check(bit in_reset);
    string when;
    when = in_reset ? "in reset" : "after release";
    expect_known("prdata_o", prdata, when);
    expect_known("pready_o", 32'(pready), when);
    expect_known("pslverr_o", 32'(pslverr), when);
    expect_value("irq_o", 32'(irq), '0, when);
    expect_known("dac_h_word_o", 32'(dac_h_word), when);
    expect_known("dac_h_load_o", 32'(dac_h_load), when);
    expect_known("dac_m_word_o", 32'(dac_m_word), when);
    expect_known("dac_m_load_o", 32'(dac_m_load), when);
    if (in_reset) begin
      expect_value("dac_h_word_o", 32'(dac_h_word), 32'(DacReset), when);
      expect_value("dac_m_word_o", 32'(dac_m_word), 32'(DacReset), when);
      expect_value("dac_h_load_o", 32'(dac_h_load), '0, when);
      expect_value("dac_m_load_o", 32'(dac_m_load), '0, when);
    end
  endtask

  // Both resets are asserted from the start and the helper is released first.
  // The first check comes before any clock edge, so that an output flop
  // without a reset shows as unknown.
  initial begin
    rst_n = 1'b0;
    rst_dmtd_n = 1'b0;
    #(HalfPeriod / 2) check(1'b1);
    repeat (ResetTicks) begin
      @(posedge clk);
      #1 check(1'b1);
    end

    @(negedge clk_dmtd) rst_dmtd_n = 1'b1;
    @(negedge clk) rst_n = 1'b1;
    repeat (WatchTicks) begin
      @(posedge clk);
      #1 check(1'b0);
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
