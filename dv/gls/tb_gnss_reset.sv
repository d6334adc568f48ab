`timescale 1ps / 1ps

module tb_gnss_reset;

  localparam time HalfPeriod = 1176;
  localparam int FineW = 4;
  localparam int YW = 48;
  localparam int ResetTicks = 12;
  localparam int WatchTicks = 256;

  logic            clk;
  logic            rst_n;
  logic            gnss_pps;
  logic [    31:0] prdata;
  logic            pready;
  logic            pslverr;
  logic            irq;
  logic            pps;
  logic [FineW-1:0] pps_fine;
  logic [   YW-1:0] freq_word;
  logic            freq_load;

  int              errors = 0;

  kfl_gnss_top dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .psel_i     (1'b0),
      .penable_i  (1'b0),
      .pwrite_i   (1'b0),
      .paddr_i    (12'h0),
      .pwdata_i   (32'h0),
      .pstrb_i    (4'h0),
      .pprot_i    (3'h0),
      .prdata_o   (prdata),
      .pready_o   (pready),
      .pslverr_o  (pslverr),
      .irq_o      (irq),
      .gnss_pps_i (gnss_pps),
      .pps_o      (pps),
      .pps_fine_o (pps_fine),
      .freq_word_o(freq_word),
      .freq_load_o(freq_load)
  );

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // a receiver pulse train that does not keep step with the clock, so the
  // synchronizer sees edges while the netlist leaves reset
  initial begin
    gnss_pps = 1'b0;
    #(7 * HalfPeriod + 333);
    forever begin
      gnss_pps = 1'b1;
      #(21 * HalfPeriod + 517);
      gnss_pps = 1'b0;
      #(95 * HalfPeriod + 191);
    end
  end

  task automatic expect_known(string name, logic [63:0] value, string when);
    if ($isunknown(value)) begin
      errors++;
      $error("%s is unknown %s", name, when);
    end
  endtask

  task automatic expect_value(string name, logic [63:0] value, logic [63:0] expected,
                              string when);
    if (value !== expected) begin
      errors++;
      $error("%s is 0x%0h %s, expected 0x%0h", name, value, when, expected);
    end
  endtask

  // The interface specification gives PREADY, freq_load_o and pps_o low in
  // reset, and IRQ_EN resets to 0, so irq_o stays 0 with no register written.
  task automatic check(bit in_reset);
    string when;
    when = in_reset ? "in reset" : "after release";
    expect_known("prdata_o", 64'(prdata), when);
    expect_known("pready_o", 64'(pready), when);
    expect_known("pslverr_o", 64'(pslverr), when);
    expect_value("irq_o", 64'(irq), '0, when);
    expect_known("pps_o", 64'(pps), when);
    expect_known("pps_fine_o", 64'(pps_fine), when);
    expect_known("freq_word_o", 64'(freq_word), when);
    expect_known("freq_load_o", 64'(freq_load), when);
    if (in_reset) begin
      expect_value("pready_o", 64'(pready), '0, when);
      expect_value("freq_load_o", 64'(freq_load), '0, when);
      expect_value("pps_o", 64'(pps), '0, when);
    end
  endtask

  // The first check comes before any clock edge, so that an output flop
  // without a reset shows as unknown.
  initial begin
    rst_n = 1'b0;
    #(HalfPeriod / 2) check(1'b1);
    repeat (ResetTicks) begin
      @(posedge clk);
      #1 check(1'b1);
    end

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
