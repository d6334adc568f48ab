module fv_reg
  import kfl_pkg::*;
(
  input logic                clk_i,
  input logic                rst_ni,
  input kfl_apb_req_t        apb_i,
  input kfl_seq_evt_t        evt_i,
  input kfl_stat_t           stat_i,
  input kfl_tod_stat_t       tod_stat_i,
  input logic [NumIrq-1:0]   irq_evt_i,
  input logic                word_fault_i,
  input logic                chk_req_ready_i,
  input kfl_alu_rsp_t        chk_rsp_i,
  input kfl_rbus_req_t       rbus_i
);

  kfl_apb_rsp_t apb_o;
  kfl_op_cfg_t cfg;
  kfl_ctrl_t ctrl;
  kfl_mode_cmd_t mode_cmd;
  kfl_tod_ctrl_t tod_ctrl;
  logic armed;
  logic chk_valid;
  kfl_alu_req_t chk_req;
  kfl_rbus_rsp_t rbus_o;
  logic irq;

  kfl_reg #(
    .CFG      (KflCfgDefault),
    .apb_req_t(kfl_apb_req_t),
    .apb_rsp_t(kfl_apb_rsp_t),
    .req_t    (kfl_alu_req_t),
    .rsp_t    (kfl_alu_rsp_t),
    .rreq_t   (kfl_rbus_req_t),
    .rrsp_t   (kfl_rbus_rsp_t)
  ) dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .apb_i          (apb_i),
    .apb_o          (apb_o),
    .evt_i          (evt_i),
    .stat_i         (stat_i),
    .tod_stat_i     (tod_stat_i),
    .irq_evt_i      (irq_evt_i),
    .word_fault_i   (word_fault_i),
    .cfg_o          (cfg),
    .ctrl_o         (ctrl),
    .mode_cmd_o     (mode_cmd),
    .tod_ctrl_o     (tod_ctrl),
    .armed_o        (armed),
    .chk_req_valid_o(chk_valid),
    .chk_req_ready_i(chk_req_ready_i),
    .chk_req_o      (chk_req),
    .chk_rsp_i      (chk_rsp_i),
    .rbus_i         (rbus_i),
    .rbus_o         (rbus_o),
    .irq_o          (irq)
  );

  // the proof starts from these initial values
  logic started = 1'b0;
  logic seen = 1'b0;
  logic apply_q;
  kfl_op_cfg_t cfg_q;

  always @(posedge clk_i) begin
    started <= 1'b1;
    seen <= started && rst_ni;
    apply_q <= evt_i.apply;
    cfg_q <= cfg;
  end

  // reset once at the start
  always_comb begin
    if (!started) assume (!rst_ni);
    else assume (rst_ni);
  end

  // shadows move only at the end of an apply tick
  always_comb begin
    if (seen) assert (cfg == cfg_q || apply_q);
  end

  always_comb begin
    if (seen) begin
      cover (cfg != cfg_q);
    end
  end

endmodule
