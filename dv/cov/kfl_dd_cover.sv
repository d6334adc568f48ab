module kfl_dd_cover
  import kfl_dd_pkg::*;
#(
    parameter int unsigned NumCh = 3
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // whole buses and structs are taken, and only some fields are observed
    // settings
    input kfl_dd_pd_cfg_t                   pd_cfg_i,
    input kfl_dd_srv_cfg_t                  srv_cfg_i,
    input kfl_dd_hset_t                     hset_i,
    input logic                             hset_valid_i,
    input logic                             hset_ready_i,
    // stamps and levels from the helper domain
    input logic             [    NumCh-1:0] stamp_valid_i,
    input kfl_dd_stamp_t                    stamp_i        [    NumCh],
    input logic             [    NumCh-1:0] los_i,
    input logic                             helper_ready_i,
    // detector, servo and mac
    input kfl_dd_pd_stat_t                  pd_stat_i,
    input kfl_dd_srv_stat_t                 srv_stat_i,
    input kfl_dd_srv_evt_t                  srv_evt_i,
    input logic                             aux_done_i,
    input logic                             tag_err_i,
    input logic                             los_evt_i,
    input logic             [NumMacReq-1:0] mac_req_valid_i,
    input logic             [NumMacReq-1:0] mac_req_ready_i,
    input kfl_dd_mac_req_t                  mac_req_i      [NumMacReq],
    // outputs
    input logic                             irq_i,
    input logic             [     DacW-1:0] dac_h_word_i,
    input logic                             dac_h_load_i,
    input logic             [     DacW-1:0] dac_m_word_i,
    input logic                             dac_m_load_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned ResendW = 7;
  localparam logic [ResendW-1:0] ResendTicks = 7'd64;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // loop modes
  kfl_dd_mode_e h_mode;
  kfl_dd_mode_e m_mode;
  kfl_dd_mode_e h_mode_q;
  kfl_dd_mode_e m_mode_q;

  assign h_mode = srv_stat_i.helper.mode;
  assign m_mode = srv_stat_i.main.mode;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_mode_q <= LOOP_OFF;
      m_mode_q <= LOOP_OFF;
    end else begin
      h_mode_q <= h_mode;
      m_mode_q <= m_mode;
    end
  end

  // stamp flags at the crossing
  logic [NumCh-1:0] gap_seen;
  logic [NumCh-1:0] glitch_seen;
  logic [NumCh-1:0] overrun_seen;

  for (genvar ch = 0; ch < NumCh; ch++) begin : g_flag
    assign gap_seen[ch]     = stamp_valid_i[ch] && stamp_i[ch].gap;
    assign glitch_seen[ch]  = stamp_valid_i[ch] && stamp_i[ch].glitch;
    assign overrun_seen[ch] = stamp_valid_i[ch] && stamp_i[ch].overrun;
  end

  // bundle resend
  // the window opens when the helper domain comes back, and the first bundle
  // taken by the crossing inside it must be one that tags again
  logic helper_ready_q;
  logic [ResendW-1:0] resend_left;
  logic hset_taken;

  assign hset_taken = hset_valid_i && hset_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      helper_ready_q <= 1'b0;
      resend_left    <= '0;
    end else begin
      helper_ready_q <= helper_ready_i;
      if (helper_ready_i && !helper_ready_q) begin
        resend_left <= ResendTicks;
      end else if (hset_taken) begin
        resend_left <= '0;
      end else if (resend_left != 0) begin
        resend_left <= resend_left - 1'b1;
      end
    end
  end

  // mac grants
  logic [NumMacReq-1:0] mac_grant;
  logic [NumMacReq-1:0] mac_wait;

  assign mac_grant = mac_req_valid_i & mac_req_ready_i;
  assign mac_wait  = mac_req_valid_i & ~mac_req_ready_i;

  // helper mode changes
  cp_dd_h_off_freq :
  cover property (h_mode == LOOP_FREQ && h_mode_q == LOOP_OFF);
  cp_dd_h_freq_phase :
  cover property (h_mode == LOOP_PHASE && h_mode_q == LOOP_FREQ);
  cp_dd_h_phase_freq :
  cover property (h_mode == LOOP_FREQ && h_mode_q == LOOP_PHASE);
  cp_dd_h_freq_hold :
  cover property (h_mode == LOOP_HOLD && h_mode_q == LOOP_FREQ);
  cp_dd_h_phase_hold :
  cover property (h_mode == LOOP_HOLD && h_mode_q == LOOP_PHASE);
  cp_dd_h_hold_freq :
  cover property (h_mode == LOOP_FREQ && h_mode_q == LOOP_HOLD);
  cp_dd_h_freq_off :
  cover property (h_mode == LOOP_OFF && h_mode_q == LOOP_FREQ);
  cp_dd_h_phase_off :
  cover property (h_mode == LOOP_OFF && h_mode_q == LOOP_PHASE);
  cp_dd_h_hold_off :
  cover property (h_mode == LOOP_OFF && h_mode_q == LOOP_HOLD);

  // main mode changes
  cp_dd_m_off_freq :
  cover property (m_mode == LOOP_FREQ && m_mode_q == LOOP_OFF);
  cp_dd_m_freq_phase :
  cover property (m_mode == LOOP_PHASE && m_mode_q == LOOP_FREQ);
  cp_dd_m_phase_freq :
  cover property (m_mode == LOOP_FREQ && m_mode_q == LOOP_PHASE);
  cp_dd_m_freq_hold :
  cover property (m_mode == LOOP_HOLD && m_mode_q == LOOP_FREQ);
  cp_dd_m_phase_hold :
  cover property (m_mode == LOOP_HOLD && m_mode_q == LOOP_PHASE);
  cp_dd_m_hold_freq :
  cover property (m_mode == LOOP_FREQ && m_mode_q == LOOP_HOLD);
  cp_dd_m_freq_off :
  cover property (m_mode == LOOP_OFF && m_mode_q == LOOP_FREQ);
  cp_dd_m_phase_off :
  cover property (m_mode == LOOP_OFF && m_mode_q == LOOP_PHASE);
  cp_dd_m_hold_off :
  cover property (m_mode == LOOP_OFF && m_mode_q == LOOP_HOLD);

  // holdover causes
  cp_dd_h_hold_frozen :
  cover property (h_mode == LOOP_HOLD && h_mode_q == LOOP_PHASE && !srv_cfg_i.helper.hold);
  cp_dd_h_hold_bit :
  cover property (h_mode == LOOP_HOLD && h_mode_q != LOOP_HOLD && srv_cfg_i.helper.hold);
  cp_dd_m_hold_ref_loss :
  cover property (m_mode == LOOP_HOLD && m_mode_q == LOOP_PHASE && !srv_cfg_i.main.hold);
  cp_dd_m_hold_bit :
  cover property (m_mode == LOOP_HOLD && m_mode_q != LOOP_HOLD && srv_cfg_i.main.hold);
  cp_dd_h_ramp_step :
  cover property (dac_h_load_i && h_mode == LOOP_HOLD && dac_h_word_i != $past(dac_h_word_i));
  cp_dd_m_ramp_step :
  cover property (dac_m_load_i && m_mode == LOOP_HOLD && dac_m_word_i != $past(dac_m_word_i));

  // interrupt sources
  cp_dd_irq_h_lock :
  cover property (srv_evt_i.h_lock);
  cp_dd_irq_h_unlock :
  cover property (srv_evt_i.h_unlock);
  cp_dd_irq_m_lock :
  cover property (srv_evt_i.m_lock);
  cp_dd_irq_m_unlock :
  cover property (srv_evt_i.m_unlock);
  cp_dd_irq_los :
  cover property (los_evt_i);
  cp_dd_irq_holdover :
  cover property (srv_evt_i.holdover);
  cp_dd_irq_shift_done :
  cover property (srv_evt_i.shift_done);
  cp_dd_irq_aux_done :
  cover property (aux_done_i);
  cp_dd_irq_tag_err :
  cover property (tag_err_i);
  cp_dd_irq_out :
  cover property ($rose(irq_i));

  // loss of signal and the watchdog
  cp_dd_los_ref :
  cover property ($rose(los_i[ChRef]));
  cp_dd_los_fb :
  cover property ($rose(los_i[ChFb]));
  cp_dd_los_aux :
  cover property ($rose(los_i[ChAux]));
  cp_dd_helper_lost :
  cover property ($rose(pd_stat_i.helper_lost));

  // stamps
  cp_dd_flag_gap :
  cover property (|gap_seen);
  cp_dd_flag_glitch :
  cover property (|glitch_seen);
  cp_dd_flag_overrun :
  cover property (|overrun_seen);
  cp_dd_stamps_same_tick :
  cover property ($countones(stamp_valid_i) > 1);

  // saturation status
  cp_dd_h_sat_i :
  cover property ($rose(srv_stat_i.helper.i_sat));
  cp_dd_h_sat_out :
  cover property ($rose(srv_stat_i.helper.out_sat));
  cp_dd_h_sat_avg :
  cover property ($rose(srv_stat_i.helper.avg_sat));
  cp_dd_h_sat_dac :
  cover property ($rose(srv_stat_i.helper.dac_sat));
  cp_dd_m_sat_i :
  cover property ($rose(srv_stat_i.main.i_sat));
  cp_dd_m_sat_out :
  cover property ($rose(srv_stat_i.main.out_sat));
  cp_dd_m_sat_avg :
  cover property ($rose(srv_stat_i.main.avg_sat));
  cp_dd_m_sat_dac :
  cover property ($rose(srv_stat_i.main.dac_sat));

  // shared mac
  cp_dd_mac_wait_helper :
  cover property (mac_wait[MacPortHelper]);
  cp_dd_mac_wait_main :
  cover property (mac_wait[MacPortMain]);
  cp_dd_mac_wait_aux :
  cover property (mac_wait[MacPortAux]);
  cp_dd_h_search :
  cover property (mac_grant[MacPortHelper] && mac_req_i[MacPortHelper].op == MOP_SEARCH);
  cp_dd_m_search :
  cover property (mac_grant[MacPortMain] && mac_req_i[MacPortMain].op == MOP_SEARCH);
  cp_dd_h_hold_target :
  cover property (mac_grant[MacPortHelper] && mac_req_i[MacPortHelper].op == MOP_HOLD);
  cp_dd_m_hold_target :
  cover property (mac_grant[MacPortMain] && mac_req_i[MacPortMain].op == MOP_HOLD);

  // setpoint slew
  cp_dd_slew_start :
  cover property ($rose(srv_stat_i.slewing));

  // aux blocks
  cp_dd_aux_done_single :
  cover property (aux_done_i && pd_cfg_i.aux_exp == 0);
  cp_dd_aux_done_block :
  cover property (aux_done_i && pd_cfg_i.aux_exp != 0);

  // settings bundle
  cp_dd_bundle_resend :
  cover property (hset_taken && hset_i.run && resend_left != 0);

endmodule

bind kfl_dd_top kfl_dd_cover #(
    .NumCh(NumCh)
) u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .pd_cfg_i       (pd_cfg),
    .srv_cfg_i      (srv_cfg),
    .hset_i         (hset_sys),
    .hset_valid_i   (hset_sys_valid),
    .hset_ready_i   (hset_sys_ready),
    .stamp_valid_i  (stamp_valid),
    .stamp_i        (stamp),
    .los_i          (los),
    .helper_ready_i (helper_ready),
    .pd_stat_i      (pd_stat),
    .srv_stat_i     (srv_stat),
    .srv_evt_i      (srv_evt),
    .aux_done_i     (aux_done),
    .tag_err_i      (tag_err),
    .los_evt_i      (los_evt),
    .mac_req_valid_i(mac_req_valid),
    .mac_req_ready_i(mac_req_ready),
    .mac_req_i      (mac_req),
    .irq_i          (irq_o),
    .dac_h_word_i   (dac_h_word_o),
    .dac_h_load_i   (dac_h_load_o),
    .dac_m_word_i   (dac_m_word_o),
    .dac_m_load_i   (dac_m_load_o)
);
