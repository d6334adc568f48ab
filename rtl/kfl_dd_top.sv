module kfl_dd_top
  import kfl_dd_pkg::*;
#(
  parameter kfl_dd_cfg_t CFG = KflDdCfgDefault
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   clk_dmtd_i,
  input  logic                   rst_dmtd_ni,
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
  // sampled clocks
  input  logic [CFG.NumCh-1:0]   dd_clk_i,
  // dacs
  output logic [CFG.DacW-1:0]    dac_h_word_o,
  output logic                   dac_h_load_o,
  output logic [CFG.DacW-1:0]    dac_m_word_o,
  output logic                   dac_m_load_o
);

  localparam int unsigned NumCh = CFG.NumCh;

  logic rst_n;
  logic rst_dmtd_n;

  kfl_dd_apb_req_t apb_req;
  kfl_dd_apb_rsp_t apb_rsp;

  // helper domain
  kfl_dd_hset_t hset_hlp;
  logic hset_hlp_valid;
  kfl_dd_hset_t hset_run;
  logic [NumCh-1:0] ch_run;
  logic [TagW-1:0] tag_count;
  logic helper_up;

  logic [NumCh-1:0] stamp_hlp_valid;
  logic [NumCh-1:0] stamp_hlp_ready;
  kfl_dd_stamp_t stamp_hlp[NumCh];
  logic [NumCh-1:0] los_hlp;
  logic [NumCh-1:0] los_toggle_hlp;

  // system domain
  kfl_dd_hset_t hset_sys;
  logic hset_sys_valid;
  logic hset_sys_ready;

  logic [NumCh-1:0] stamp_valid;
  kfl_dd_stamp_t stamp[NumCh];
  logic [NumCh-1:0] los;
  logic [NumCh-1:0] los_toggle;
  logic helper_ready;

  kfl_dd_pd_cfg_t pd_cfg;
  kfl_dd_srv_cfg_t srv_cfg;
  logic [NumLoop-1:0] bias_load;
  logic count_clear;

  kfl_dd_upd_t h_upd;
  logic h_upd_valid;
  logic h_upd_ready;
  kfl_dd_upd_t m_upd;
  logic m_upd_valid;
  logic m_upd_ready;
  kfl_dd_loss_t loss;
  logic [PhaseW-2:0] sp_m;

  kfl_dd_pd_stat_t pd_stat;
  kfl_dd_srv_stat_t srv_stat;
  kfl_dd_srv_evt_t srv_evt;
  logic aux_done;
  logic tag_err;
  logic los_evt;

  logic [NumMacReq-1:0] mac_req_valid;
  logic [NumMacReq-1:0] mac_req_ready;
  kfl_dd_mac_req_t mac_req[NumMacReq];
  logic [NumMacReq-1:0] mac_rsp_valid;
  kfl_dd_mac_rsp_t mac_rsp;
  kfl_dd_mac_req_t srv_mac_req[NumLoop];

  // resets
  kfl_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  kfl_rst_sync u_rst_sync_dmtd (
    .clk_i (clk_dmtd_i),
    .rst_ni(rst_dmtd_ni),
    .rst_no(rst_dmtd_n)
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

  // helper-domain control and tag counter
  kfl_dd_hctl #(
    .CFG   (CFG),
    .hset_t(kfl_dd_hset_t)
  ) u_hctl (
    .clk_i      (clk_dmtd_i),
    .rst_ni     (rst_dmtd_n),
    .set_valid_i(hset_hlp_valid),
    .set_i      (hset_hlp),
    .set_o      (hset_run),
    .run_o      (ch_run),
    .count_o    (tag_count),
    .up_o       (helper_up)
  );

  // settings bundle, system to helper
  kfl_dd_cdc #(
    .data_t(kfl_dd_hset_t)
  ) u_cdc_set (
    .src_clk_i  (clk_i),
    .src_rst_ni (rst_n),
    .src_valid_i(hset_sys_valid),
    .src_ready_o(hset_sys_ready),
    .src_data_i (hset_sys),
    .dst_clk_i  (clk_dmtd_i),
    .dst_rst_ni (rst_dmtd_n),
    .dst_valid_o(hset_hlp_valid),
    .dst_data_o (hset_hlp)
  );

  // one tagger and one crossing per channel
  for (genvar ch = 0; ch < NumCh; ch++) begin : g_ch
    kfl_dd_tag #(
      .CFG    (CFG),
      .hset_t (kfl_dd_hset_t),
      .stamp_t(kfl_dd_stamp_t)
    ) u_tag (
      .clk_i         (clk_dmtd_i),
      .rst_ni        (rst_dmtd_n),
      .run_i         (ch_run[ch]),
      .set_i         (hset_run),
      .count_i       (tag_count),
      .clk_in_i      (dd_clk_i[ch]),
      .stamp_valid_o (stamp_hlp_valid[ch]),
      .stamp_ready_i (stamp_hlp_ready[ch]),
      .stamp_o       (stamp_hlp[ch]),
      .los_o         (los_hlp[ch]),
      .los_toggle_o  (los_toggle_hlp[ch])
    );

    kfl_dd_cdc #(
      .data_t(kfl_dd_stamp_t)
    ) u_cdc_stamp (
      .src_clk_i  (clk_dmtd_i),
      .src_rst_ni (rst_dmtd_n),
      .src_valid_i(stamp_hlp_valid[ch]),
      .src_ready_o(stamp_hlp_ready[ch]),
      .src_data_i (stamp_hlp[ch]),
      .dst_clk_i  (clk_i),
      .dst_rst_ni (rst_n),
      .dst_valid_o(stamp_valid[ch]),
      .dst_data_o (stamp[ch])
    );
  end

  // levels from the helper domain
  kfl_sync #(
    .Width(2 * NumCh + 1)
  ) u_sync_levels (
    .clk_i (clk_i),
    .rst_ni(rst_n),
    .d_i   ({helper_up, los_toggle_hlp, los_hlp}),
    .q_o   ({helper_ready, los_toggle, los})
  );

  kfl_dd_pd #(
    .CFG    (CFG),
    .cfg_t  (kfl_dd_pd_cfg_t),
    .stamp_t(kfl_dd_stamp_t),
    .upd_t  (kfl_dd_upd_t),
    .loss_t (kfl_dd_loss_t),
    .req_t  (kfl_dd_mac_req_t),
    .rsp_t  (kfl_dd_mac_rsp_t),
    .stat_t (kfl_dd_pd_stat_t)
  ) u_pd (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .cfg_i         (pd_cfg),
    .sp_m_i        (sp_m),
    .count_clear_i (count_clear),
    .stamp_valid_i (stamp_valid),
    .stamp_i       (stamp),
    .los_i         (los),
    .los_toggle_i  (los_toggle),
    .helper_ready_i(helper_ready),
    .h_upd_valid_o (h_upd_valid),
    .h_upd_ready_i (h_upd_ready),
    .h_upd_o       (h_upd),
    .m_upd_valid_o (m_upd_valid),
    .m_upd_ready_i (m_upd_ready),
    .m_upd_o       (m_upd),
    .loss_o        (loss),
    .aux_req_valid_o(mac_req_valid[MacPortAux]),
    .aux_req_ready_i(mac_req_ready[MacPortAux]),
    .aux_req_o     (mac_req[MacPortAux]),
    .aux_rsp_valid_i(mac_rsp_valid[MacPortAux]),
    .aux_rsp_i     (mac_rsp),
    .stat_o        (pd_stat),
    .aux_done_o    (aux_done),
    .tag_err_o     (tag_err),
    .los_evt_o     (los_evt)
  );

  kfl_dd_srv #(
    .CFG   (CFG),
    .cfg_t (kfl_dd_srv_cfg_t),
    .upd_t (kfl_dd_upd_t),
    .loss_t(kfl_dd_loss_t),
    .req_t (kfl_dd_mac_req_t),
    .rsp_t (kfl_dd_mac_rsp_t),
    .stat_t(kfl_dd_srv_stat_t),
    .evt_t (kfl_dd_srv_evt_t)
  ) u_srv (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .cfg_i          (srv_cfg),
    .bias_load_i    (bias_load),
    .h_upd_valid_i  (h_upd_valid),
    .h_upd_ready_o  (h_upd_ready),
    .h_upd_i        (h_upd),
    .m_upd_valid_i  (m_upd_valid),
    .m_upd_ready_o  (m_upd_ready),
    .m_upd_i        (m_upd),
    .loss_i         (loss),
    .mac_req_valid_o(mac_req_valid[MacPortMain:MacPortHelper]),
    .mac_req_ready_i(mac_req_ready[MacPortMain:MacPortHelper]),
    .mac_req_o      (srv_mac_req),
    .mac_rsp_valid_i(mac_rsp_valid[MacPortMain:MacPortHelper]),
    .mac_rsp_i      (mac_rsp),
    .sp_m_o         (sp_m),
    .stat_o         (srv_stat),
    .evt_o          (srv_evt),
    .dac_h_word_o   (dac_h_word_o),
    .dac_h_load_o   (dac_h_load_o),
    .dac_m_word_o   (dac_m_word_o),
    .dac_m_load_o   (dac_m_load_o)
  );

  assign mac_req[MacPortHelper] = srv_mac_req[LoopHelper];
  assign mac_req[MacPortMain]   = srv_mac_req[LoopMain];

  kfl_dd_mac #(
    .CFG   (CFG),
    .NumReq(NumMacReq),
    .req_t (kfl_dd_mac_req_t),
    .rsp_t (kfl_dd_mac_rsp_t)
  ) u_mac (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .req_valid_i(mac_req_valid),
    .req_ready_o(mac_req_ready),
    .req_i      (mac_req),
    .rsp_valid_o(mac_rsp_valid),
    .rsp_o      (mac_rsp)
  );

  kfl_dd_reg #(
    .CFG      (CFG),
    .apb_req_t(kfl_dd_apb_req_t),
    .apb_rsp_t(kfl_dd_apb_rsp_t),
    .hset_t   (kfl_dd_hset_t),
    .pd_cfg_t (kfl_dd_pd_cfg_t),
    .srv_cfg_t(kfl_dd_srv_cfg_t),
    .pd_stat_t(kfl_dd_pd_stat_t),
    .srv_stat_t(kfl_dd_srv_stat_t),
    .srv_evt_t(kfl_dd_srv_evt_t)
  ) u_reg (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .apb_i         (apb_req),
    .apb_o         (apb_rsp),
    .helper_ready_i(helper_ready),
    .hset_valid_o  (hset_sys_valid),
    .hset_ready_i  (hset_sys_ready),
    .hset_o        (hset_sys),
    .pd_cfg_o      (pd_cfg),
    .srv_cfg_o     (srv_cfg),
    .bias_load_o   (bias_load),
    .count_clear_o (count_clear),
    .pd_stat_i     (pd_stat),
    .srv_stat_i    (srv_stat),
    .srv_evt_i     (srv_evt),
    .aux_done_i    (aux_done),
    .tag_err_i     (tag_err),
    .los_evt_i     (los_evt),
    .irq_o         (irq_o)
  );

endmodule
