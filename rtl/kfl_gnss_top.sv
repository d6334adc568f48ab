module kfl_gnss_top
  import kfl_tod_pkg::*;
  import kfl_gnss_pkg::*;
#(
  parameter kfl_gnss_cfg_t CFG = KflGnssCfgDefault
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  // apb4 slave
  input  logic                   psel_i,
  input  logic                   penable_i,
  input  logic                   pwrite_i,
  input  logic [CFG.AddrW-1:0]   paddr_i,
  input  logic [CFG.DataW-1:0]   pwdata_i,
  input  logic [CFG.DataW/8-1:0] pstrb_i,
  input  logic [2:0]             pprot_i,
  output logic [CFG.DataW-1:0]   prdata_o,
  // verilator lint_off SYNCASYNCNET
  // pready is the internal reset, which the assertions also sample
  output logic                   pready_o,
  // verilator lint_on SYNCASYNCNET
  output logic                   pslverr_o,
  output logic                   irq_o,
  // gnss receiver
  input  logic                   gnss_pps_i,
  // time scale
  output logic                   pps_o,
  output logic [FineW-1:0]       pps_fine_o,
  // steering
  output logic [YW-1:0]          freq_word_o,
  output logic                   freq_load_o
);

  logic rst_n;

  kfl_gnss_apb_req_t apb_req;
  kfl_gnss_apb_rsp_t apb_rsp;

  kfl_gnss_pps_cfg_t pps_cfg;
  kfl_gnss_srv_cfg_t srv_cfg;
  kfl_gnss_qerr_t qerr;
  logic qerr_wr;
  kfl_gnss_learn_wr_t learn_wr;
  kfl_tod_ctrl_t reg_tod_ctrl;
  kfl_tod_ctrl_t tod_ctrl;
  kfl_tod_stat_t tod_stat;

  kfl_gnss_pulse_t pulse;
  logic pulse_valid;
  kfl_gnss_close_t close;
  logic close_valid;
  kfl_gnss_pps_evt_t pps_evt;
  kfl_gnss_pps_stat_t pps_stat;

  logic win_en;
  kfl_gnss_jam_t jam;
  logic jam_valid;
  logic inc_load;
  logic [YW-1:0] inc_word;
  logic slew_load;
  logic [YW-1:0] slew_word;
  kfl_gnss_srv_evt_t srv_evt;
  kfl_gnss_srv_stat_t srv_stat;

  logic [NumMacReq-1:0] mac_req_valid;
  logic [NumMacReq-1:0] mac_req_ready;
  kfl_gnss_mac_req_t mac_req[NumMacReq];
  logic [NumMacReq-1:0] mac_rsp_valid;
  kfl_gnss_mac_rsp_t mac_rsp;

  kfl_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  assign apb_req = '{
    psel:    psel_i,
    penable: penable_i,
    pwrite:  pwrite_i,
    paddr:   paddr_i,
    pwdata:  pwdata_i,
    pstrb:   pstrb_i,
    pprot:   pprot_i
  };

  assign prdata_o  = apb_rsp.prdata;
  assign pready_o  = apb_rsp.pready;
  assign pslverr_o = apb_rsp.pslverr;

  kfl_gnss_reg #(
    .CFG       (CFG),
    .apb_req_t (kfl_gnss_apb_req_t),
    .apb_rsp_t (kfl_gnss_apb_rsp_t),
    .pps_cfg_t (kfl_gnss_pps_cfg_t),
    .srv_cfg_t (kfl_gnss_srv_cfg_t),
    .qerr_t    (kfl_gnss_qerr_t),
    .learn_wr_t(kfl_gnss_learn_wr_t),
    .pps_stat_t(kfl_gnss_pps_stat_t),
    .pps_evt_t (kfl_gnss_pps_evt_t),
    .srv_stat_t(kfl_gnss_srv_stat_t),
    .srv_evt_t (kfl_gnss_srv_evt_t),
    .tod_ctrl_t(kfl_tod_ctrl_t),
    .tod_stat_t(kfl_tod_stat_t)
  ) u_reg (
    .clk_i     (clk_i),
    .rst_ni    (rst_n),
    .apb_i     (apb_req),
    .apb_o     (apb_rsp),
    .pps_cfg_o (pps_cfg),
    .srv_cfg_o (srv_cfg),
    .qerr_wr_o (qerr_wr),
    .qerr_o    (qerr),
    .learn_wr_o(learn_wr),
    .tod_ctrl_o(reg_tod_ctrl),
    .pps_stat_i(pps_stat),
    .pps_evt_i (pps_evt),
    .srv_stat_i(srv_stat),
    .srv_evt_i (srv_evt),
    .tod_stat_i(tod_stat),
    .irq_o     (irq_o)
  );

  kfl_gnss_pps #(
    .CFG      (CFG),
    .cfg_t    (kfl_gnss_pps_cfg_t),
    .qerr_t   (kfl_gnss_qerr_t),
    .pulse_t  (kfl_gnss_pulse_t),
    .close_t  (kfl_gnss_close_t),
    .jam_t    (kfl_gnss_jam_t),
    .evt_t    (kfl_gnss_pps_evt_t),
    .stat_t   (kfl_gnss_pps_stat_t),
    .tod_stat_t(kfl_tod_stat_t)
  ) u_pps (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .gnss_pps_i   (gnss_pps_i),
    .cfg_i        (pps_cfg),
    .tod_stat_i   (tod_stat),
    .qerr_wr_i    (qerr_wr),
    .qerr_i       (qerr),
    .win_en_i     (win_en),
    .jam_valid_i  (jam_valid),
    .jam_i        (jam),
    .pulse_valid_o(pulse_valid),
    .pulse_o      (pulse),
    .close_valid_o(close_valid),
    .close_o      (close),
    .evt_o        (pps_evt),
    .stat_o       (pps_stat)
  );

  kfl_gnss_srv #(
    .CFG       (CFG),
    .cfg_t     (kfl_gnss_srv_cfg_t),
    .pulse_t   (kfl_gnss_pulse_t),
    .close_t   (kfl_gnss_close_t),
    .jam_t     (kfl_gnss_jam_t),
    .learn_wr_t(kfl_gnss_learn_wr_t),
    .evt_t     (kfl_gnss_srv_evt_t),
    .stat_t    (kfl_gnss_srv_stat_t),
    .mac_req_t (kfl_gnss_mac_req_t),
    .mac_rsp_t (kfl_gnss_mac_rsp_t)
  ) u_srv (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .cfg_i          (srv_cfg),
    .pulse_valid_i  (pulse_valid),
    .pulse_i        (pulse),
    .close_valid_i  (close_valid),
    .close_i        (close),
    .outlier_i      (pps_evt.outlier),
    .los_i          (pps_stat.los),
    .learn_wr_i     (learn_wr),
    .win_en_o       (win_en),
    .jam_valid_o    (jam_valid),
    .jam_o          (jam),
    .freq_word_o    (freq_word_o),
    .freq_load_o    (freq_load_o),
    .inc_load_o     (inc_load),
    .inc_word_o     (inc_word),
    .slew_load_o    (slew_load),
    .slew_word_o    (slew_word),
    .mac_req_valid_o(mac_req_valid),
    .mac_req_ready_i(mac_req_ready),
    .mac_req_o      (mac_req),
    .mac_rsp_valid_i(mac_rsp_valid),
    .mac_rsp_i      (mac_rsp),
    .evt_o          (srv_evt),
    .stat_o         (srv_stat)
  );

  kfl_gnss_mac #(
    .NumReq(NumMacReq),
    .req_t (kfl_gnss_mac_req_t),
    .rsp_t (kfl_gnss_mac_rsp_t)
  ) u_mac (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .req_valid_i(mac_req_valid),
    .req_ready_o(mac_req_ready),
    .req_i      (mac_req),
    .rsp_valid_o(mac_rsp_valid),
    .rsp_o      (mac_rsp)
  );

  // time scale
  // Software steps only while the servo is off and the servo jams only while it runs, so the
  // mode selects the step operands. Both hold them a tick ahead of the step pulse.
  always_comb begin
    tod_ctrl = reg_tod_ctrl;
    if (srv_stat.mode != GM_OFF) begin
      tod_ctrl.step = jam_valid;
      tod_ctrl.step_ticks = TickW'(jam.step >>> FineW);
      tod_ctrl.step_fine = jam.step[FineW-1:0];
    end
  end

  kfl_tod #(
    .ctrl_t(kfl_tod_ctrl_t),
    .stat_t(kfl_tod_stat_t)
  ) u_tod (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .ctrl_i     (tod_ctrl),
    .load_i     (inc_load),
    .word_i     (inc_word),
    .slew_load_i(slew_load),
    .slew_word_i(slew_word),
    .stat_o     (tod_stat),
    .pps_o      (pps_o),
    .pps_fine_o (pps_fine_o)
  );

`ifndef SYNTHESIS
  // From a random start state the internal reset may already be low, so the flops clear only at
  // the first edge; the check starts at the second edge of a reset.
  a_no_load_in_reset :
  assert property (@(posedge clk_i) !rst_ni |=> rst_ni || (!freq_load_o && !pps_o && !pready_o));

  a_known_outputs :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    !$isunknown({pps_o, pps_fine_o, freq_load_o, irq_o, pready_o}));
`endif

endmodule
