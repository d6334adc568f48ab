module kfl_rst_sync (
    input  logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset
    input  logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    output logic rst_no
);

  // verilator lint_off SYNCASYNCNET
  // the last stage drives asynchronous resets and the assertions of the domain sample it
  logic [1:0] stage_q;
  // verilator lint_on SYNCASYNCNET

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[0], 1'b1};
    end
  end

  assign rst_no = stage_q[1];

`ifndef SYNTHESIS
  // released exactly two edges after the input
  a_release_two_edges :
  assert property (@(posedge clk_i) $rose(rst_no) |-> $past(rst_ni, 2) && $past(rst_ni));

  a_held_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no);
`endif

endmodule
