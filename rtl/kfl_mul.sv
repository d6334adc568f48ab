module kfl_mul #(
    parameter int unsigned AWidth    = 18,
    parameter int unsigned BWidth    = 24,
    parameter int unsigned ProdWidth = AWidth + BWidth + 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        en_i,
    input  logic        [   AWidth-1:0] a_i,
    input  logic        [   BWidth-1:0] b_i,
    input  logic                        a_signed_i,
    input  logic                        b_signed_i,
    output logic signed [ProdWidth-1:0] p_o
);

  localparam int unsigned FullWidth = AWidth + BWidth + 2;

  logic signed [   AWidth:0] a_ext;
  logic signed [   BWidth:0] b_ext;
  // bit 43 of the widened product only repeats the sign
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [FullWidth-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */

  // one extra bit each, so a single signed product serves all four signedness cases
  assign a_ext   = {a_signed_i & a_i[AWidth-1], a_i};
  assign b_ext   = {b_signed_i & b_i[BWidth-1], b_i};
  assign product = a_ext * b_ext;

  // the product register carries data only, so it takes no reset
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      p_o <= product[ProdWidth-1:0];
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (ProdWidth >= AWidth + BWidth + 1)
    else $error("kfl_mul: ProdWidth too narrow for the signed product");
  end

  known_product :
  assert property (@(posedge clk_i) disable iff (!rst_ni) en_i && !$isunknown(
      {a_i, b_i, a_signed_i, b_signed_i}
  ) |=> !$isunknown(
      p_o
  ));
`endif

endmodule
