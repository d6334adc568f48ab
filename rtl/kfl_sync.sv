module kfl_sync #(
    parameter int unsigned Width = 1,
    parameter int unsigned Stages = 2,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  logic [Width-1:0] meta_q;
  logic [Stages-2:0][Width-1:0] sync_q;

`ifdef KFL_SYNC_JITTER
  // Simulation only. A first-stage bit whose input has changed settles at this edge or, by a
  // random draw of its own, at the next one, so bits launched together can land a cycle apart.
  logic [Width-1:0] draw_q;
  logic [Width-1:0] late_q;
  logic [Width-1:0] hold;
  logic [Width-1:0] settled;

  assign hold = (d_i ^ meta_q) & draw_q & ~late_q;
  assign settled = (d_i & ~hold) | (meta_q & hold);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      draw_q <= '0;
      late_q <= '0;
    end else begin
      late_q <= hold;
      for (int unsigned index = 0; index < Width; index++) begin
        draw_q[index] <= 1'($urandom_range(1));
      end
    end
  end
`endif

  // the first flop may go metastable
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= ResetValue;
      sync_q <= {(Stages - 1) {ResetValue}};
    end else begin
`ifdef KFL_SYNC_JITTER
      meta_q <= settled;
`else
      meta_q <= d_i;
`endif
      sync_q[Stages-2] <= meta_q;
      for (int stage = 0; stage + 2 < Stages; stage++) begin
        sync_q[stage] <= sync_q[stage+1];
      end
    end
  end

  assign q_o = sync_q[0];

`ifndef SYNTHESIS
  initial begin
    assert (Stages >= 2)
    else $error("kfl_sync: at least two stages");
  end
`endif

endmodule
