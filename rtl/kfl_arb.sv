module kfl_arb #(
    parameter int unsigned NumReq = 2,
    parameter int unsigned PortWidth = (NumReq > 1) ? $clog2(NumReq) : 1,
    parameter type req_t = logic
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 en_i,
    input  logic [   NumReq-1:0] req_valid_i,
    output logic [   NumReq-1:0] req_ready_o,
    input  req_t                 req_i       [NumReq],
    output logic                 grant_o,
    output logic [PortWidth-1:0] grant_port_o,
    output req_t                 grant_req_o
);

  logic any_valid;
  logic [PortWidth-1:0] grant_port;
  req_t granted_req;

  // lowest valid port wins
  always_comb begin
    any_valid   = 1'b0;
    grant_port  = '0;
    granted_req = req_i[0];
    for (int i = NumReq - 1; i >= 0; i--) begin
      if (req_valid_i[i]) begin
        any_valid   = 1'b1;
        grant_port  = PortWidth'(i);
        granted_req = req_i[i];
      end
    end
  end

  assign grant_o      = en_i && any_valid;
  assign grant_port_o = grant_port;
  assign grant_req_o  = granted_req;

  always_comb begin
    req_ready_o = '0;
    if (grant_o) begin
      req_ready_o[grant_port] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (NumReq >= 1 && (1 << PortWidth) >= NumReq)
    else $error("kfl_arb: PortWidth too narrow for NumReq ports");
  end

  grant_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_o |-> $onehot(req_ready_o) && req_ready_o[grant_port]);

  grant_lowest_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_o |-> req_valid_i[grant_port] && (req_valid_i & (req_ready_o - 1'b1)) == '0);

  no_grant_without_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i == '0 |-> !grant_o && req_ready_o == '0);

  no_grant_when_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !en_i |-> !grant_o && req_ready_o == '0);

  grant_when_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      en_i && req_valid_i != '0 |-> grant_o);
`endif

endmodule
