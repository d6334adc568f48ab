module kfl_cover
  import kfl_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // whole buses and structs are taken, and only some fields are observed
    // apb
    input logic                          psel_i,
    input logic                          penable_i,
    input logic                          pwrite_i,
    input logic          [    AddrW-1:0] paddr_i,
    input logic          [    DataW-1:0] pwdata_i,
    input logic          [    StrbW-1:0] pstrb_i,
    input logic                          pready_i,
    input logic                          pslverr_i,
    // sequencer, servo and register file
    input kfl_seq_evt_t                  evt_i,
    input kfl_mode_e                     mode_i,
    input logic                          armed_i,
    input logic                          clear_i,
    input kfl_stat_t                     stat_i,
    input logic          [   NumIrq-1:0] irq_evt_i,
    // alu ports
    input logic          [NumAluReq-1:0] alu_valid_i,
    input logic                          check_done_i,
    // adc and laser
    input logic                          adc_cnv_i,
    input logic                          adc_fault_i,
    input logic                          las_toggle_i,
    input logic                          laser_dac_load_i,
    // time of day
    input kfl_tod_ctrl_t                 tod_ctrl_i,
    input kfl_tod_stat_t                 tod_stat_i,
    input logic                          pps_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam logic [AddrW-1:0] AddrCmd = 12'h008;
  localparam logic [AddrW-1:0] AddrStageFirst = 12'h040;
  localparam logic [AddrW-1:0] AddrStageLast = 12'h0A4;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // apb decode
  logic access_write;
  logic commit_write;
  logic commit_taken;
  logic stage_refused;

  assign access_write = psel_i && penable_i && pwrite_i && pready_i;
  assign commit_write = access_write && paddr_i == AddrCmd && pwdata_i[0] && pstrb_i[0];
  assign commit_taken = commit_write && !pslverr_i;
  assign stage_refused = access_write && pslverr_i && paddr_i[1:0] == 2'b00 &&
      paddr_i >= AddrStageFirst && paddr_i <= AddrStageLast;

  // commit outcome
  // the range check refuses two ticks after the command without a check
  // request, and a failed check leaves armed low in the tick after done
  logic [1:0] commit_taken_q;
  logic check_done_q;
  logic refused_range;
  logic refused_check;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_taken_q <= '0;
      check_done_q   <= 1'b0;
    end else begin
      commit_taken_q <= {commit_taken_q[0], commit_taken};
      check_done_q   <= check_done_i;
    end
  end

  assign refused_range = commit_taken_q[1] && !alu_valid_i[AluPortCheck];
  assign refused_check = check_done_q && !armed_i;

  // kind of the conversion in flight
  logic cnv_q;
  kfl_phase_e cnv_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnv_q       <= 1'b0;
      cnv_phase_q <= PH_IDLE;
    end else begin
      cnv_q <= adc_cnv_i;
      if (adc_cnv_i && !cnv_q) cnv_phase_q <= evt_i.phase;
    end
  end

  // modes entered
  cp_mode_acquire :
  cover property (mode_i == MODE_ACQUIRE && $past(mode_i) != MODE_ACQUIRE);
  cp_mode_locked :
  cover property (mode_i == MODE_LOCKED && $past(mode_i) != MODE_LOCKED);
  cp_mode_holdover :
  cover property (mode_i == MODE_HOLDOVER && $past(mode_i) != MODE_HOLDOVER);
  cp_mode_sweep :
  cover property (mode_i == MODE_SWEEP && $past(mode_i) != MODE_SWEEP);
  cp_mode_idle_again :
  cover property (mode_i == MODE_IDLE && $past(mode_i) != MODE_IDLE);

  // interrupt sources
  cp_irq_lock :
  cover property (irq_evt_i[IrqLock]);
  cp_irq_unlock :
  cover property (irq_evt_i[IrqUnlock]);
  cp_irq_adc_fault :
  cover property (irq_evt_i[IrqAdcFault]);
  cp_irq_holdover :
  cover property (irq_evt_i[IrqHoldover]);
  cp_irq_cfg_err :
  cover property (refused_range || refused_check);
  cp_irq_seq_fault :
  cover property (irq_evt_i[IrqSeqFault]);

  // commit and apply
  cp_commit_armed_running :
  cover property (armed_i && !$past(armed_i) && evt_i.running);
  cp_commit_armed_stopped :
  cover property (armed_i && !$past(armed_i) && !evt_i.running);
  cp_commit_refused_range :
  cover property (refused_range);
  cp_commit_refused_check :
  cover property (refused_check);
  cp_stage_write_refused :
  cover property (stage_refused);
  cp_apply_pattern_last :
  cover property (evt_i.apply && evt_i.pattern_last);
  cp_apply_stopped :
  cover property (evt_i.apply && !evt_i.running);

  // missing conversions
  cp_miss_dark :
  cover property (adc_fault_i && cnv_phase_q == PH_GUARD);
  cp_miss_pump :
  cover property (adc_fault_i && cnv_phase_q == PH_PUMP);
  cp_miss_detect :
  cover property (adc_fault_i && cnv_phase_q == PH_DETECT);

  // saturation status
  cp_sat_y :
  cover property ($rose(stat_i.y_sat));
  cp_sat_i :
  cover property ($rose(stat_i.i_sat));
  cp_sat_ac :
  cover property ($rose(stat_i.ac_sat));
  cp_sat_al :
  cover property ($rose(stat_i.al_sat));
  cp_sat_lz :
  cover property ($rose(stat_i.lz_sat));
  cp_sat_word :
  cover property ($rose(stat_i.word_sat));

  // time of day
  cp_pps :
  cover property ($rose(pps_i));
  cp_tod_step :
  cover property (tod_ctrl_i.step);
  cp_slew_start :
  cover property ($rose(tod_stat_i.slew_active));
  cp_slew_end :
  cover property ($fell(tod_stat_i.slew_active));

  // laser dither
  cp_laser_toggle :
  cover property ((las_toggle_i && evt_i.phase == PH_PUMP) ##1 laser_dac_load_i);

  // sweep restarts
  cp_sweep_restart_search :
  cover property (irq_evt_i[IrqUnlock] && mode_i == MODE_SWEEP && $past(mode_i) == MODE_SWEEP);
  cp_sweep_restart_command :
  cover property ((clear_i && mode_i == MODE_SWEEP) ##1 mode_i == MODE_SWEEP);

  // alu arbitration
  cp_alu_collision :
  cover property ($countones(alu_valid_i) > 1);

endmodule

// unit testbenches that take this file for cp_sat_d alone define KFL_COVER_UNIT
`ifndef KFL_COVER_UNIT
bind kfl_top kfl_cover u_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .psel_i          (psel_i),
    .penable_i       (penable_i),
    .pwrite_i        (pwrite_i),
    .paddr_i         (paddr_i),
    .pwdata_i        (pwdata_i),
    .pstrb_i         (pstrb_i),
    .pready_i        (pready_o),
    .pslverr_i       (pslverr_o),
    .evt_i           (evt),
    .mode_i          (mode),
    .armed_i         (armed),
    .clear_i         (lia_clear),
    .stat_i          (stat),
    .irq_evt_i       (irq_evt),
    .alu_valid_i     (alu_req_valid),
    .check_done_i    (alu_rsp[AluPortCheck].done),
    .adc_cnv_i       (adc_cnv_o),
    .adc_fault_i     (adc_fault),
    .las_toggle_i    (las_toggle),
    .laser_dac_load_i(laser_dac_load_o),
    .tod_ctrl_i      (tod_ctrl),
    .tod_stat_i      (tod_stat),
    .pps_i           (pps_o)
);
`endif

// d_sat at the servo's own port, so that the servo's testbench, which drives d to its
// limits, reaches it as well as kfl_top
module kfl_cover_srv (
    input logic clk_i,
    input logic rst_ni,
    input logic d_sat_i
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  cp_sat_d :
  cover property ($rose(d_sat_i));

endmodule

bind kfl_srv kfl_cover_srv u_cover_srv (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .d_sat_i(d_sat_o)
);
