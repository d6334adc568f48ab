module tb_seq;
  import kfl_pkg::*;

  function automatic kfl_cfg_t small_cfg();
    kfl_cfg_t c;
    c = KflCfgDefault;
    c.TickW = 4;
    c.LoadOffset = 3;
    return c;
  endfunction

  localparam kfl_cfg_t SmallCfg = small_cfg();

  logic clk;
  logic rst_n;
  int errors_full;
  int errors_small;
  bit done_full;
  bit done_small;
  longint cycle;
  longint budget;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  seq_bench #(.CFG(KflCfgDefault)) u_full (
    .clk     (clk),
    .rst_n   (rst_n),
    .errors  (errors_full),
    .finished(done_full)
  );

  // a 4-bit tick counter reaches its longest tick field in a short run
  seq_bench #(.CFG(SmallCfg)) u_small (
    .clk     (clk),
    .rst_n   (rst_n),
    .errors  (errors_small),
    .finished(done_small)
  );

  always @(posedge clk) begin
    cycle++;
    if (cycle > budget) $fatal(1, "cycle budget of %0d ticks exhausted", budget);
  end

  initial begin
    cycle = 0;
    if (!$value$plusargs("BUDGET=%d", budget)) budget = 1000000;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (done_full && done_small);
    repeat (2) @(negedge clk);
    if (errors_full + errors_small == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors_full + errors_small);
    $finish;
  end

endmodule
