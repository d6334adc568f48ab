`timescale 1ps / 1ps

module tb_reset;

  localparam time HalfPeriod = 1176;
  localparam int ResetTicks = 4;
  localparam int ReleaseTicks = 2;
  localparam int WatchTicks = 64;

  logic        clk;
  logic        rst_n;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;
  logic        adc_cnv;
  logic        adc_sck;
  logic        adc_sdi;
  logic        light;
  logic [ 3:0] light_fine;
  logic [15:0] laser_dac_word;
  logic        laser_dac_load;
  logic [47:0] syn_int_word;
  logic        syn_int_load;
  logic [47:0] syn_out_word;
  logic        syn_out_load;
  logic        pps;
  logic [ 3:0] pps_fine;

  int          errors = 0;

  kfl_top dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .psel_i          (1'b0),
      .penable_i       (1'b0),
      .pwrite_i        (1'b0),
      .paddr_i         (12'h0),
      .pwdata_i        (32'h0),
      .pstrb_i         (4'h0),
      .pprot_i         (3'h0),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr),
      .irq_o           (irq),
      .adc_cnv_o       (adc_cnv),
      .adc_sck_o       (adc_sck),
      .adc_sdi_o       (adc_sdi),
      .adc_sdo_i       (1'b0),
      .light_o         (light),
      .light_fine_o    (light_fine),
      .laser_dac_word_o(laser_dac_word),
      .laser_dac_load_o(laser_dac_load),
      .syn_int_word_o  (syn_int_word),
      .syn_int_load_o  (syn_int_load),
      .syn_out_word_o  (syn_out_word),
      .syn_out_load_o  (syn_out_load),
      .pps_o           (pps),
      .pps_fine_o      (pps_fine)
  );

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  task automatic expect_output(string name, logic [47:0] value, logic [47:0] reset_value,
                               bit in_reset);
    if ($isunknown(value)) begin
      errors++;
      $error("%s is unknown %s", name, in_reset ? "in reset" : "after release");
    end else if (in_reset && value !== reset_value) begin
      errors++;
      $error("%s is 0x%0h in reset, expected 0x%0h", name, value, reset_value);
    end
  endtask

  // adc_sdi_o is the active-low select and the only output at 1 in reset
  task automatic check(bit in_reset);
    expect_output("prdata_o", 48'(prdata), '0, in_reset);
    expect_output("pready_o", 48'(pready), '0, in_reset);
    expect_output("pslverr_o", 48'(pslverr), '0, in_reset);
    expect_output("irq_o", 48'(irq), '0, in_reset);
    expect_output("adc_cnv_o", 48'(adc_cnv), '0, in_reset);
    expect_output("adc_sck_o", 48'(adc_sck), '0, in_reset);
    expect_output("adc_sdi_o", 48'(adc_sdi), 48'd1, in_reset);
    expect_output("light_o", 48'(light), '0, in_reset);
    expect_output("light_fine_o", 48'(light_fine), '0, in_reset);
    expect_output("laser_dac_word_o", 48'(laser_dac_word), '0, in_reset);
    expect_output("laser_dac_load_o", 48'(laser_dac_load), '0, in_reset);
    expect_output("syn_int_word_o", syn_int_word, '0, in_reset);
    expect_output("syn_int_load_o", 48'(syn_int_load), '0, in_reset);
    expect_output("syn_out_word_o", syn_out_word, '0, in_reset);
    expect_output("syn_out_load_o", 48'(syn_out_load), '0, in_reset);
    expect_output("pps_o", 48'(pps), '0, in_reset);
    expect_output("pps_fine_o", 48'(pps_fine), '0, in_reset);
  endtask

  initial begin
    rst_n = 1'b0;
    repeat (ResetTicks) begin
      @(posedge clk);
      #1 check(1'b1);
    end

    @(negedge clk) rst_n = 1'b1;
    repeat (ReleaseTicks + WatchTicks) begin
      @(posedge clk);
      #1 check(1'b0);
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
