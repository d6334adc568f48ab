module kfl_dd_hctl
  import kfl_dd_pkg::*;
#(
    parameter kfl_dd_cfg_t CFG = KflDdCfgDefault,
    parameter type hset_t = kfl_dd_hset_t
) (
    input  logic                  clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset in their disable clause
    input  logic                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                  set_valid_i,
    input  hset_t                 set_i,
    output hset_t                 set_o,
    output logic  [CFG.NumCh-1:0] run_o,
    output logic  [ CFG.TagW-1:0] count_o,
    output logic                  up_o
);

  localparam int unsigned NumCh = CFG.NumCh;
  localparam int unsigned CountW = CFG.TagW;

  localparam hset_t SetReset = '{
      nexp: NExpW'(14),
      glitch: GlitchW'(32),
      los_beats: LosBeatsW'(4),
      default: '0
  };

  hset_t set_q;
  logic received_q;
  logic [CountW-1:0] count_q;
  logic up_q;

  // settings bundle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q <= SetReset;
      received_q <= 1'b0;
    end else if (set_valid_i) begin
      set_q <= set_i;
      received_q <= 1'b1;
    end
  end

  assign set_o = set_q;

  for (genvar ch = 0; ch < NumCh; ch++) begin : g_run
    assign run_o[ch] = received_q && set_q.run && set_q.ch_en[ch];
  end

  // tag counter and up level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      up_q <= 1'b0;
    end else begin
      count_q <= count_q + 1'b1;
      up_q <= 1'b1;
    end
  end

  assign count_o = count_q;
  assign up_o = up_q;

`ifndef SYNTHESIS
  // verilog_format: off
  if (CFG.NumCh < 2 || CFG.NumCh > MaxCh) begin : g_num_ch
    $error("kfl_dd_hctl: CFG.NumCh out of range");
  end

  a_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(rst_ni) |-> count_o == $past(count_o) + 1'b1);

  a_up_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) up_o |=> up_o);

  a_run_after_bundle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |run_o |-> received_q && set_o.run);

  a_set_only_on_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(set_valid_i) |-> $stable(set_o));

  // the synchronized reset rises at a clock edge, so the antecedent samples it too
  a_set_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && set_valid_i |=> set_o == $past(set_i) && received_q);
  // verilog_format: on
`endif

endmodule
