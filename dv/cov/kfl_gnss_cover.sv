module kfl_gnss_cover
  import kfl_tod_pkg::*;
  import kfl_gnss_pkg::*;
#(
    parameter kfl_gnss_cfg_t CFG = KflGnssCfgDefault
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // whole buses and structs are taken, and only some fields are observed
    // apb and settings
    input kfl_gnss_apb_req_t                   apb_req_i,
    input kfl_gnss_apb_rsp_t                   apb_rsp_i,
    input kfl_gnss_pps_cfg_t                   pps_cfg_i,
    input kfl_gnss_srv_cfg_t                   srv_cfg_i,
    input logic                                qerr_wr_i,
    input kfl_gnss_learn_wr_t                  learn_wr_i,
    input kfl_tod_ctrl_t                       tod_ctrl_i,
    input kfl_tod_stat_t                       tod_stat_i,
    // pulse front end
    input logic                                gnss_pps_i,
    input logic                                pulse_valid_i,
    input kfl_gnss_pulse_t                     pulse_i,
    input logic                                close_valid_i,
    input kfl_gnss_close_t                     close_i,
    input kfl_gnss_pps_evt_t                   pps_evt_i,
    input kfl_gnss_pps_stat_t                  pps_stat_i,
    // servo and mac
    input logic                                jam_valid_i,
    input kfl_gnss_jam_t                       jam_i,
    input kfl_gnss_srv_evt_t                   srv_evt_i,
    input kfl_gnss_srv_stat_t                  srv_stat_i,
    input logic              [NumMacReq-1:0]   mac_req_valid_i,
    input logic              [NumMacReq-1:0]   mac_req_ready_i,
    input kfl_gnss_mac_req_t                   mac_req_i        [NumMacReq],
    input logic              [NumMacReq-1:0]   mac_rsp_valid_i,
    // outputs
    input logic                                irq_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned RunW = MinHighW + 1;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // modes and the levels that move them
  kfl_gnss_mode_e mode;
  kfl_gnss_mode_e mode_q;
  logic los_q;
  logic gnss_ok_q;

  assign mode = srv_stat_i.mode;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q    <= GM_OFF;
      los_q     <= 1'b0;
      gnss_ok_q <= 1'b0;
    end else begin
      mode_q    <= mode;
      los_q     <= pps_stat_i.los;
      gnss_ok_q <= srv_cfg_i.gnss_ok;
    end
  end

  // pulses that GNSS_OK low turns away
  // A level that stays high for MIN_HIGH ticks past the synchronizer qualifies, so a run of
  // MIN_HIGH + 4 input ticks with GNSS_OK low throughout is certain to be ignored.
  logic level;
  logic [RunW-1:0] run_q;
  logic ok_in_run_q;
  logic [RunW-1:0] run_needed;
  logic ignored;

  assign level = gnss_pps_i ^ pps_cfg_i.pol;
  assign run_needed = {1'b0, pps_cfg_i.min_high} + RunW'(CFG.SyncStages + 2);
  assign ignored = level && run_q == run_needed && !ok_in_run_q && !srv_cfg_i.gnss_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q       <= '0;
      ok_in_run_q <= 1'b0;
    end else if (!level) begin
      run_q       <= '0;
      ok_in_run_q <= 1'b0;
    end else begin
      run_q       <= run_q == '1 ? run_q : run_q + 1'b1;
      ok_in_run_q <= ok_in_run_q || srv_cfg_i.gnss_ok;
    end
  end

  // steps and jams across the slot edge
  logic [TickW-1:0] half;
  logic [TickW-1:0] ticks_q;
  logic [TickW-1:0] sec_q;
  logic [1:0] step_age_q;
  logic step_recent;
  logic cross_forward;
  logic cross_back;

  assign half = pps_cfg_i.tps >> 1;
  assign step_recent = step_age_q != '0;
  assign cross_forward = step_recent && tod_stat_i.sec == sec_q && ticks_q < half
      && tod_stat_i.ticks >= half && tod_stat_i.ticks - ticks_q > 3;
  assign cross_back = step_recent && tod_stat_i.sec == sec_q && ticks_q >= half
      && tod_stat_i.ticks < half;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ticks_q    <= '0;
      sec_q      <= '0;
      step_age_q <= '0;
    end else begin
      ticks_q <= tod_stat_i.ticks;
      sec_q   <= tod_stat_i.sec;
      if (tod_ctrl_i.step) begin
        step_age_q <= 2'd3;
      end else if (step_age_q != '0) begin
        step_age_q <= step_age_q - 1'b1;
      end
    end
  end

  // mac routines
  logic [NumMacReq-1:0] mac_grant;
  logic running_q;
  logic run_pulse_q;
  logic partial_q;

  assign mac_grant = mac_req_valid_i & mac_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q   <= 1'b0;
      run_pulse_q <= 1'b0;
      partial_q   <= 1'b0;
    end else begin
      if (mac_grant != '0) begin
        running_q   <= 1'b1;
        run_pulse_q <= mac_grant[MacPortPulse];
      end else if (running_q && mac_rsp_valid_i[run_pulse_q ? MacPortPulse : MacPortClose]) begin
        running_q <= 1'b0;
      end

      if (!srv_stat_i.learning) begin
        partial_q <= 1'b0;
      end else if (mac_grant[MacPortClose]) begin
        if (mac_req_i[MacPortClose].op == MOP_LEARN) begin
          partial_q <= 1'b1;
        end else if (mac_req_i[MacPortClose].op == MOP_WINDOW) begin
          partial_q <= 1'b0;
        end
      end
    end
  end

  // register accesses
  logic access;
  logic write;
  logic refused;
  logic [AddrW-1:0] addr;
  logic aligned;
  logic read_only;
  logic off;

  assign access = apb_req_i.psel && apb_req_i.penable;
  assign write = access && apb_req_i.pwrite;
  assign refused = access && apb_rsp_i.pslverr;
  assign addr = {apb_req_i.paddr[AddrW-1:2], 2'b00};
  assign aligned = apb_req_i.paddr[1:0] == 2'b00;
  assign off = mode == GM_OFF && !srv_cfg_i.en;

  always_comb begin
    case (addr)
      RegId, RegStatus, RegIrqStatus, RegTodTicks, RegTodSec, RegTeLo, RegTeHi, RegTecLo,
          RegTecHi, RegYLo, RegYHi, RegILo, RegIHi, RegWinCount, RegSlot:
      read_only = 1'b1;
      default: read_only = 1'b0;
    endcase
  end

  // modes
  cp_gnss_mode_off :
  cover property (mode == GM_OFF);
  cp_gnss_mode_acquire :
  cover property (mode == GM_ACQUIRE);
  cp_gnss_mode_track :
  cover property (mode == GM_TRACK);
  cp_gnss_mode_holdover :
  cover property (mode == GM_HOLDOVER);

  // mode changes
  cp_gnss_off_acquire :
  cover property (mode == GM_ACQUIRE && mode_q == GM_OFF);
  cp_gnss_acquire_track :
  cover property (mode == GM_TRACK && mode_q == GM_ACQUIRE && !srv_evt_i.jam);
  cp_gnss_acquire_track_jam :
  cover property (mode == GM_TRACK && mode_q == GM_ACQUIRE && srv_evt_i.jam);
  cp_gnss_track_holdover_los :
  cover property (mode == GM_HOLDOVER && mode_q == GM_TRACK && los_q);
  cp_gnss_track_holdover_gnss_ok :
  cover property (mode == GM_HOLDOVER && mode_q == GM_TRACK && !gnss_ok_q);
  cp_gnss_holdover_track :
  cover property (mode == GM_TRACK && mode_q == GM_HOLDOVER && !srv_evt_i.jam);
  cp_gnss_holdover_track_jam :
  cover property (mode == GM_TRACK && mode_q == GM_HOLDOVER && srv_evt_i.jam);
  cp_gnss_track_acquire_jump :
  cover property (mode == GM_ACQUIRE && mode_q == GM_TRACK && srv_evt_i.phase_jump);
  cp_gnss_acquire_off :
  cover property (mode == GM_OFF && mode_q == GM_ACQUIRE);
  cp_gnss_track_off :
  cover property (mode == GM_OFF && mode_q == GM_TRACK);
  cp_gnss_holdover_off :
  cover property (mode == GM_OFF && mode_q == GM_HOLDOVER);

  // lock
  cp_gnss_lock :
  cover property ($rose(srv_stat_i.locked) && srv_evt_i.lock);
  cp_gnss_unlock :
  cover property ($fell(srv_stat_i.locked) && srv_evt_i.unlock && mode == GM_TRACK);

  // pulse checks
  cp_gnss_pulse_ignored :
  cover property (ignored);
  cp_gnss_pulse_glitch :
  cover property (pps_evt_i.glitch);
  cp_gnss_pulse_double :
  cover property (pps_evt_i.double_pulse);
  cp_gnss_outlier_track :
  cover property (pps_evt_i.outlier && mode == GM_TRACK);
  cp_gnss_outlier_holdover :
  cover property (pps_evt_i.outlier && mode == GM_HOLDOVER);
  cp_gnss_saw_miss_req :
  cover property (pps_evt_i.saw_miss && !pps_evt_i.accepted);
  cp_gnss_saw_miss_used :
  cover property (pps_evt_i.saw_miss && pps_evt_i.accepted);
  cp_gnss_qerr_used :
  cover property (pulse_valid_i && pulse_i.qerr_use);
  cp_gnss_qerr_overwrite :
  cover property (pps_evt_i.qerr_overwrite);
  cp_gnss_qerr_write_accept :
  cover property (pps_evt_i.accepted && $past(qerr_wr_i, 3));
  cp_gnss_slot_empty :
  cover property (pps_evt_i.empty);

  // slots and loss of signal
  cp_gnss_step_close_forward :
  cover property (cross_forward);
  cp_gnss_step_close_back :
  cover property (cross_back);
  cp_gnss_los_rise :
  cover property ($rose(pps_stat_i.los));
  cp_gnss_los_clear :
  cover property ($fell(pps_stat_i.los));

  // clamp and saturation
  cp_gnss_clamp :
  cover property ($rose(srv_stat_i.clamp));
  cp_gnss_sat_i :
  cover property ($rose(srv_stat_i.i_sat));
  cp_gnss_sat_y :
  cover property ($rose(srv_stat_i.y_sat));
  cp_gnss_sat_p :
  cover property ($rose(srv_stat_i.p_sat));
  cp_gnss_sat_d :
  cover property ($rose(srv_stat_i.d_sat));

  // learning
  cp_gnss_window_first :
  cover property (mac_grant[MacPortClose] && mac_req_i[MacPortClose].op == MOP_WINDOW
                  && !mac_req_i[MacPortClose].chain);
  cp_gnss_window_slope :
  cover property (mac_grant[MacPortClose] && mac_req_i[MacPortClose].op == MOP_WINDOW
                  && mac_req_i[MacPortClose].chain);
  cp_gnss_window_cut :
  cover property ($fell(srv_stat_i.learning) && partial_q);
  cp_gnss_a_write :
  cover property (learn_wr_i.a_load);
  cp_gnss_d_write :
  cover property (learn_wr_i.d_load);

  // register refusals
  cp_gnss_refuse_unaligned :
  cover property (refused && !aligned);
  cp_gnss_refuse_unmapped :
  cover property (refused && aligned && addr > RegEmptyCnt);
  cp_gnss_refuse_read_only :
  cover property (refused && write && aligned && read_only);
  cp_gnss_refuse_steer :
  cover property (refused && write && aligned && addr == RegCtrl && !off
                  && apb_req_i.pwdata[CtrlSteer] != srv_cfg_i.steer);
  cp_gnss_refuse_en_slew :
  cover property (refused && write && aligned && addr == RegCtrl && tod_stat_i.slew_active
                  && apb_req_i.pwdata[CtrlEn]);
  cp_gnss_refuse_tps_on :
  cover property (refused && write && aligned && addr == RegTps && !off);
  cp_gnss_refuse_tps_low :
  cover property (refused && write && aligned && addr == RegTps && off);
  cp_gnss_refuse_cmd :
  cover property (refused && write && aligned && addr == RegCmd);
  cp_gnss_refuse_sec_set :
  cover property (refused && write && aligned && addr == RegSecSet);
  cp_gnss_refuse_a :
  cover property (refused && write && aligned && (addr == RegALo || addr == RegAHi));
  cp_gnss_refuse_d :
  cover property (refused && write && aligned && (addr == RegDLo || addr == RegDHi));
  cp_gnss_refuse_gain :
  cover property (refused && write && aligned
                  && (addr == RegKp || addr == RegKi || addr == RegKf));
  cp_gnss_refuse_w_exp :
  cover property (refused && write && aligned && addr == RegLearn);
  cp_gnss_refuse_los_slots :
  cover property (refused && write && aligned && addr == RegPulseCfg);

  // routine order
  cp_gnss_close_with_pulse :
  cover property (close_valid_i && pulse_valid_i);
  cp_gnss_close_waits :
  cover property (close_valid_i && running_q && run_pulse_q);
  cp_gnss_pulse_waits :
  cover property (pulse_valid_i && running_q && !run_pulse_q);

  // interrupt sources
  cp_gnss_irq_pulse :
  cover property (srv_evt_i.pulse_done);
  cp_gnss_irq_lock :
  cover property (srv_evt_i.lock);
  cp_gnss_irq_unlock :
  cover property (srv_evt_i.unlock);
  cp_gnss_irq_los :
  cover property (pps_evt_i.los_rise);
  cp_gnss_irq_holdover :
  cover property (srv_evt_i.holdover);
  cp_gnss_irq_recover :
  cover property (srv_evt_i.recover);
  cp_gnss_irq_jam :
  cover property (srv_evt_i.jam && jam_valid_i);
  cp_gnss_irq_phase_jump :
  cover property (srv_evt_i.phase_jump);
  cp_gnss_irq_learned :
  cover property (srv_evt_i.learned);
  cp_gnss_irq_saw_miss :
  cover property (pps_evt_i.saw_miss);
  cp_gnss_irq_out :
  cover property ($rose(irq_i));

endmodule

bind kfl_gnss_top kfl_gnss_cover #(
    .CFG(CFG)
) u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .apb_req_i      (apb_req),
    .apb_rsp_i      (apb_rsp),
    .pps_cfg_i      (pps_cfg),
    .srv_cfg_i      (srv_cfg),
    .qerr_wr_i      (qerr_wr),
    .learn_wr_i     (learn_wr),
    .tod_ctrl_i     (tod_ctrl),
    .tod_stat_i     (tod_stat),
    .gnss_pps_i     (gnss_pps_i),
    .pulse_valid_i  (pulse_valid),
    .pulse_i        (pulse),
    .close_valid_i  (close_valid),
    .close_i        (close),
    .pps_evt_i      (pps_evt),
    .pps_stat_i     (pps_stat),
    .jam_valid_i    (jam_valid),
    .jam_i          (jam),
    .srv_evt_i      (srv_evt),
    .srv_stat_i     (srv_stat),
    .mac_req_valid_i(mac_req_valid),
    .mac_req_ready_i(mac_req_ready),
    .mac_req_i      (mac_req),
    .mac_rsp_valid_i(mac_rsp_valid),
    .irq_i          (irq_o)
);
