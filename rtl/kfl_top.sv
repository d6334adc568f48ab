module kfl_top
  import kfl_pkg::*;
#(
  parameter kfl_cfg_t CFG = KflCfgDefault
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
  // adc
  output logic                   adc_cnv_o,
  output logic                   adc_sck_o,
  output logic                   adc_sdi_o,
  input  logic                   adc_sdo_i,
  // light gate and dtc
  output logic                   light_o,
  output logic [CFG.FineW-1:0]   light_fine_o,
  // laser dac
  output logic [CFG.DacW-1:0]    laser_dac_word_o,
  output logic                   laser_dac_load_o,
  // synthesizers
  output logic [CFG.WordW-1:0]   syn_int_word_o,
  output logic                   syn_int_load_o,
  output logic [CFG.WordW-1:0]   syn_out_word_o,
  output logic                   syn_out_load_o,
  // time
  output logic                   pps_o,
  output logic [CFG.FineW-1:0]   pps_fine_o
);

  logic rst_n;

  kfl_apb_req_t apb_req;
  kfl_apb_rsp_t apb_rsp;

  kfl_op_cfg_t op_cfg;
  kfl_ctrl_t ctrl;
  kfl_mode_cmd_t mode_cmd;
  kfl_tod_ctrl_t tod_ctrl;
  kfl_tod_stat_t tod_stat;
  kfl_stat_t stat;
  kfl_seq_evt_t evt;
  kfl_mode_e mode;
  logic armed;

  kfl_win_rec_t win_rec;
  logic win_valid;
  logic win_ready;
  kfl_pat_rec_t pat_rec;
  logic pat_valid;
  logic pat_ready;

  logic las_toggle;
  logic adc_fault;
  logic lia_clear;
  logic cycle_discard;
  logic seq_fault;
  logic lock_evt;
  logic unlock_evt;
  logic holdover_evt;
  logic cfg_err_evt;
  logic [NumIrq-1:0] irq_evt;

  logic [NumAluReq-1:0] alu_req_valid;
  logic [NumAluReq-1:0] alu_req_ready;
  kfl_alu_req_t alu_req[NumAluReq];
  kfl_alu_rsp_t alu_rsp[NumAluReq];

  kfl_rbus_req_t rbus_req;
  kfl_rbus_rsp_t rbus_rsp;
  kfl_rbus_rsp_t rbus_lia;
  kfl_rbus_rsp_t rbus_srv;
  kfl_rbus_rsp_t rbus_syn;
  logic [TodW-1:0] slew_rate;
  logic [WordW-1:0] slew_y_q;
  logic [WordW-1:0] slew_word;
  kfl_rbus_rsp_t rbus_reg;

  // reset
  kfl_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // apb packing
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

  // register bus, each owner drives zero on lanes it does not own
  assign rbus_rsp.a = rbus_lia.a | rbus_srv.a | rbus_syn.a | rbus_reg.a;
  assign rbus_rsp.b = rbus_lia.b | rbus_srv.b | rbus_syn.b | rbus_reg.b;
  assign rbus_rsp.c = rbus_lia.c | rbus_srv.c | rbus_syn.c | rbus_reg.c;

  // interrupt sources
  assign irq_evt[IrqLock]     = lock_evt;
  assign irq_evt[IrqUnlock]   = unlock_evt;
  assign irq_evt[IrqAdcFault] = adc_fault;
  assign irq_evt[IrqHoldover] = holdover_evt;
  assign irq_evt[IrqCfgErr]   = cfg_err_evt;
  assign irq_evt[IrqSeqFault] = seq_fault;

  assign stat.running = evt.running;
  assign stat.step    = evt.step;
  assign stat.mode    = mode;

  kfl_reg #(
    .CFG      (CFG),
    .apb_req_t(kfl_apb_req_t),
    .apb_rsp_t(kfl_apb_rsp_t),
    .req_t    (kfl_alu_req_t),
    .rsp_t    (kfl_alu_rsp_t),
    .rreq_t   (kfl_rbus_req_t),
    .rrsp_t   (kfl_rbus_rsp_t)
  ) u_reg (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .apb_i         (apb_req),
    .apb_o         (apb_rsp),
    .evt_i         (evt),
    .stat_i        (stat),
    .tod_stat_i    (tod_stat),
    .irq_evt_i     (irq_evt),
    .word_fault_i  (seq_fault),
    .cfg_o         (op_cfg),
    .ctrl_o        (ctrl),
    .mode_cmd_o    (mode_cmd),
    .tod_ctrl_o    (tod_ctrl),
    .slew_rate_o   (slew_rate),
    .armed_o       (armed),
    .cfg_err_o     (cfg_err_evt),
    .chk_req_valid_o(alu_req_valid[AluPortCheck]),
    .chk_req_ready_i(alu_req_ready[AluPortCheck]),
    .chk_req_o     (alu_req[AluPortCheck]),
    .chk_rsp_i     (alu_rsp[AluPortCheck]),
    .rbus_i        (rbus_req),
    .rbus_o        (rbus_reg),
    .irq_o         (irq_o)
  );

  kfl_seq #(
    .CFG  (CFG),
    .cfg_t(kfl_seq_cfg_t),
    .evt_t(kfl_seq_evt_t)
  ) u_seq (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .enable_i    (ctrl.enable),
    .cfg_i       (op_cfg.seq),
    .armed_i     (armed),
    .evt_o       (evt),
    .light_o     (light_o),
    .light_fine_o(light_fine_o)
  );

  kfl_acq #(
    .CFG  (CFG),
    .cfg_t(kfl_acq_cfg_t),
    .evt_t(kfl_seq_evt_t),
    .rec_t(kfl_win_rec_t)
  ) u_acq (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .cfg_i       (op_cfg.acq),
    .evt_i       (evt),
    .rec_valid_o (win_valid),
    .rec_ready_i (win_ready),
    .rec_o       (win_rec),
    .fault_o     (adc_fault),
    .las_toggle_o(las_toggle),
    .adc_cnv_o   (adc_cnv_o),
    .adc_sck_o   (adc_sck_o),
    .adc_sdi_o   (adc_sdi_o),
    .adc_sdo_i   (adc_sdo_i)
  );

  kfl_lia #(
    .CFG   (CFG),
    .cfg_t (kfl_lia_cfg_t),
    .evt_t (kfl_seq_evt_t),
    .rec_t (kfl_win_rec_t),
    .pat_t (kfl_pat_rec_t),
    .req_t (kfl_alu_req_t),
    .rsp_t (kfl_alu_rsp_t),
    .rreq_t(kfl_rbus_req_t),
    .rrsp_t(kfl_rbus_rsp_t)
  ) u_lia (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .cfg_i             (op_cfg.lia),
    .n_las_i           (op_cfg.acq.n_las),
    .evt_i             (evt),
    .mode_i            (mode),
    .clear_i           (lia_clear),
    .discard_i         (cycle_discard),
    .las_toggle_i      (las_toggle),
    .rec_valid_i       (win_valid),
    .rec_ready_o       (win_ready),
    .rec_i             (win_rec),
    .pat_valid_o       (pat_valid),
    .pat_ready_i       (pat_ready),
    .pat_o             (pat_rec),
    .clk_req_valid_o   (alu_req_valid[AluPortClkWin]),
    .clk_req_ready_i   (alu_req_ready[AluPortClkWin]),
    .clk_req_o         (alu_req[AluPortClkWin]),
    .clk_rsp_i         (alu_rsp[AluPortClkWin]),
    .las_req_valid_o   (alu_req_valid[AluPortLasWin]),
    .las_req_ready_i   (alu_req_ready[AluPortLasWin]),
    .las_req_o         (alu_req[AluPortLasWin]),
    .las_rsp_i         (alu_rsp[AluPortLasWin]),
    .lsrv_req_valid_o  (alu_req_valid[AluPortLasSrv]),
    .lsrv_req_ready_i  (alu_req_ready[AluPortLasSrv]),
    .lsrv_req_o        (alu_req[AluPortLasSrv]),
    .lsrv_rsp_i        (alu_rsp[AluPortLasSrv]),
    .rbus_i            (rbus_req),
    .rbus_o            (rbus_lia),
    .laser_dac_word_o  (laser_dac_word_o),
    .laser_dac_load_o  (laser_dac_load_o),
    .lz_o              (stat.lz),
    .las_word_o        (stat.las_word),
    .ac_sat_o          (stat.ac_sat),
    .al_sat_o          (stat.al_sat),
    .lz_sat_o          (stat.lz_sat)
  );

  kfl_alu #(
    .CFG   (CFG),
    .NumReq(NumAluReq),
    .req_t (kfl_alu_req_t),
    .rsp_t (kfl_alu_rsp_t),
    .rreq_t(kfl_rbus_req_t),
    .rrsp_t(kfl_rbus_rsp_t)
  ) u_alu (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .req_valid_i(alu_req_valid),
    .req_ready_o(alu_req_ready),
    .req_i      (alu_req),
    .rsp_o      (alu_rsp),
    .rbus_o     (rbus_req),
    .rbus_i     (rbus_rsp)
  );

  kfl_srv #(
    .CFG   (CFG),
    .cfg_t (kfl_srv_cfg_t),
    .evt_t (kfl_seq_evt_t),
    .pat_t (kfl_pat_rec_t),
    .req_t (kfl_alu_req_t),
    .rsp_t (kfl_alu_rsp_t),
    .rreq_t(kfl_rbus_req_t),
    .rrsp_t(kfl_rbus_rsp_t)
  ) u_srv (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .cfg_i       (op_cfg.srv),
    .clk_pol_i   (op_cfg.lia.clk_pol),
    .ctrl_i      (ctrl),
    .cmd_i       (mode_cmd),
    .evt_i       (evt),
    .pat_valid_i (pat_valid),
    .pat_ready_o (pat_ready),
    .pat_i       (pat_rec),
    .req_valid_o (alu_req_valid[AluPortSrv]),
    .req_ready_i (alu_req_ready[AluPortSrv]),
    .req_o       (alu_req[AluPortSrv]),
    .rsp_i       (alu_rsp[AluPortSrv]),
    .rbus_i      (rbus_req),
    .rbus_o      (rbus_srv),
    .mode_o      (mode),
    .clear_o     (lia_clear),
    .lock_o      (lock_evt),
    .unlock_o    (unlock_evt),
    .holdover_o  (holdover_evt),
    .y_o         (stat.y),
    .fint_o      (stat.fint),
    .drift_o     (stat.drift),
    .err_o       (stat.err),
    .y_sat_o     (stat.y_sat),
    .i_sat_o     (stat.i_sat),
    .d_sat_o     (stat.d_sat)
  );

  kfl_syn #(
    .CFG   (CFG),
    .evt_t (kfl_seq_evt_t),
    .req_t (kfl_alu_req_t),
    .rsp_t (kfl_alu_rsp_t),
    .rreq_t(kfl_rbus_req_t),
    .rrsp_t(kfl_rbus_rsp_t)
  ) u_syn (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .evt_i         (evt),
    .mode_i        (mode),
    .req_valid_o   (alu_req_valid[AluPortWord]),
    .req_ready_i   (alu_req_ready[AluPortWord]),
    .req_o         (alu_req[AluPortWord]),
    .rsp_i         (alu_rsp[AluPortWord]),
    .rbus_i        (rbus_req),
    .rbus_o        (rbus_syn),
    .syn_int_word_o(syn_int_word_o),
    .syn_int_load_o(syn_int_load_o),
    .syn_out_word_o(syn_out_word_o),
    .syn_out_load_o(syn_out_load_o),
    .discard_o     (cycle_discard),
    .seq_fault_o   (seq_fault),
    .word_sat_o    (stat.word_sat)
  );

  // slew increment
  // The rate latched at SLEW_START is added here rather than in WORD, so that a command made
  // after WORD still reaches the load of that cycle. WORD writes y to SLEW_NEXT as its last
  // step, before the load event, so the sum that kfl_tod registers is settled by the port load.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      slew_y_q <= '0;
    end else if (rbus_req.wr_valid && rbus_req.wr_addr == OP_SLEW_NEXT) begin
      slew_y_q <= rbus_req.wr_data[WordW-1:0];
    end
  end

  assign slew_word = slew_y_q + {{(WordW - TodW) {slew_rate[TodW-1]}}, slew_rate};

  kfl_tod #(
    .ctrl_t(kfl_tod_ctrl_t),
    .stat_t(kfl_tod_stat_t)
  ) u_tod (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .ctrl_i     (tod_ctrl),
    .load_i     (syn_out_load_o),
    .word_i     (syn_out_word_o),
    .slew_load_i(1'b1),
    .slew_word_i(slew_word),
    .stat_o     (tod_stat),
    .pps_o     (pps_o),
    .pps_fine_o(pps_fine_o)
  );

`ifndef SYNTHESIS
  // laser dac away from MID, once loaded after reset
  logic dac_loaded_q;
  logic dac_away;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      dac_loaded_q <= 1'b0;
    end else if (laser_dac_load_o) begin
      dac_loaded_q <= 1'b1;
    end
  end

  assign dac_away = dac_loaded_q && laser_dac_word_o != stat.las_word;

  // synthesizer loads in the guard slot, so never during free evolution
  a_syn_load_in_guard :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    syn_int_load_o || syn_out_load_o |-> evt.phase == PH_GUARD);

  // the slew sum of a port load is formed from the y of that load
  a_slew_y_is_load_word :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    syn_out_load_o |-> $past(slew_y_q) == syn_out_word_o);

  // The DAC word follows the phase by one tick. It shows HI from the tick after
  // the first PUMP tick and MID again from the tick after the first DARK tick.
  a_dither_in_pump :
  assert property (@(posedge clk_i) disable iff (!rst_n) dac_away |-> $past(evt.phase) == PH_PUMP);

  // reset
  // The check of a rise starts in the second tick of a reset, because the
  // first compares with a sample taken before the reset, or before time 0.
  a_no_cnv_in_reset :
  assert property (@(posedge clk_i) !rst_n ##1 !rst_n |-> !$rose(adc_cnv_o));

  a_not_ready_in_reset :
  assert property (@(posedge clk_i) !rst_n |-> !pready_o);
`endif

endmodule
