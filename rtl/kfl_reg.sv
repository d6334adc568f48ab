module kfl_reg
  import kfl_pkg::*;
#(
    parameter kfl_cfg_t CFG = KflCfgDefault,
    parameter type apb_req_t = kfl_apb_req_t,
    parameter type apb_rsp_t = kfl_apb_rsp_t,
    parameter type req_t = kfl_alu_req_t,
    parameter type rsp_t = kfl_alu_rsp_t,
    parameter type rreq_t = kfl_rbus_req_t,
    parameter type rrsp_t = kfl_rbus_rsp_t
) (
    input  logic                       clk_i,
    // verilator lint_off SYNCASYNCNET
    // pready and the assertions read the reset as data
    input  logic                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // pprot is ignored, only apply is taken from the sequencer events and the
    // fraction of the time of day is not read
    input  apb_req_t                   apb_i,
    output apb_rsp_t                   apb_o,
    input  kfl_seq_evt_t               evt_i,
    input  kfl_tod_stat_t              tod_stat_i,
    // verilator lint_on UNUSEDSIGNAL
    input  kfl_stat_t                  stat_i,
    input  logic          [NumIrq-1:0] irq_evt_i,
    input  logic                       word_fault_i,
    output kfl_op_cfg_t                cfg_o,
    output kfl_ctrl_t                  ctrl_o,
    output kfl_mode_cmd_t              mode_cmd_o,
    output kfl_tod_ctrl_t              tod_ctrl_o,
    output logic          [TodW-1:0]   slew_rate_o,
    output logic                       armed_o,
    output logic                       cfg_err_o,
    output logic                       chk_req_valid_o,
    input  logic                       chk_req_ready_i,
    output req_t                       chk_req_o,
    input  rsp_t                       chk_rsp_i,
    // verilator lint_off UNUSEDSIGNAL
    // only writes to the check sink are decoded, their data is not needed
    input  rreq_t                      rbus_i,
    // verilator lint_on UNUSEDSIGNAL
    output rrsp_t                      rbus_o,
    output logic                       irq_o
);

  localparam int unsigned IndexW = AddrW - 2;
  localparam int unsigned NumStage = 26;
  localparam int unsigned FaultW = 16;
  localparam logic [DataW-1:0] BlockId = 32'h4B46_4C01;

  // word indices of the map
  localparam logic [IndexW-1:0] IdxId = 10'h000;
  localparam logic [IndexW-1:0] IdxCtrl = 10'h001;
  localparam logic [IndexW-1:0] IdxCmd = 10'h002;
  localparam logic [IndexW-1:0] IdxStatus = 10'h003;
  localparam logic [IndexW-1:0] IdxIrqRaw = 10'h004;
  localparam logic [IndexW-1:0] IdxIrqEn = 10'h005;
  localparam logic [IndexW-1:0] IdxIrqStatus = 10'h006;
  localparam logic [IndexW-1:0] IdxFaults = 10'h007;
  localparam logic [IndexW-1:0] IdxStageFirst = 10'h010;
  localparam logic [IndexW-1:0] IdxYLo = 10'h040;
  localparam logic [IndexW-1:0] IdxYHi = 10'h041;
  localparam logic [IndexW-1:0] IdxILo = 10'h042;
  localparam logic [IndexW-1:0] IdxIHi = 10'h043;
  localparam logic [IndexW-1:0] IdxDLo = 10'h044;
  localparam logic [IndexW-1:0] IdxDHi = 10'h045;
  localparam logic [IndexW-1:0] IdxErrLo = 10'h046;
  localparam logic [IndexW-1:0] IdxErrHi = 10'h047;
  localparam logic [IndexW-1:0] IdxLasInt = 10'h048;
  localparam logic [IndexW-1:0] IdxLasWord = 10'h049;
  localparam logic [IndexW-1:0] IdxTodTicks = 10'h060;
  localparam logic [IndexW-1:0] IdxTodSec = 10'h061;
  localparam logic [IndexW-1:0] IdxTps = 10'h062;
  localparam logic [IndexW-1:0] IdxPpsWidth = 10'h063;
  localparam logic [IndexW-1:0] IdxStepTicks = 10'h064;
  localparam logic [IndexW-1:0] IdxStepFine = 10'h065;
  localparam logic [IndexW-1:0] IdxSlewRate = 10'h066;
  localparam logic [IndexW-1:0] IdxSlewTicks = 10'h067;

  // staging slots, in map order from 0x040
  localparam int unsigned StGuard = 0;
  localparam int unsigned StPump = 1;
  localparam int unsigned StDark = 2;
  localparam int unsigned StDetect = 3;
  localparam int unsigned StDead = 4;
  localparam int unsigned StGuardCfg = 5;
  localparam int unsigned StAdcConv = 6;
  localparam int unsigned StAdcSpi = 7;
  localparam int unsigned StDetWin = 8;
  localparam int unsigned StLasWin = 9;
  localparam int unsigned StLasMod = 10;
  localparam int unsigned StLasDac = 11;
  localparam int unsigned StLasGain = 12;
  localparam int unsigned StLiaCfg = 13;
  localparam int unsigned StNominalLo = 14;
  localparam int unsigned StNominalHi = 15;
  localparam int unsigned StDelta = 16;
  localparam int unsigned StKp = 17;
  localparam int unsigned StKi = 18;
  localparam int unsigned StKd = 19;
  localparam int unsigned StLockThr = 20;
  localparam int unsigned StUnlockThr = 21;
  localparam int unsigned StCounts = 22;
  localparam int unsigned StSweepStep = 23;
  localparam int unsigned StSweepCfg = 24;
  localparam int unsigned StSweepMin = 25;

  localparam logic [NumStage-1:0][DataW-1:0] StageMask = {
    32'hFFFF_FFFF,  // SWEEP_MIN
    32'h0000_FFFF,  // SWEEP_CFG
    32'hFFFF_FFFF,  // SWEEP_STEP
    32'h00FF_FFFF,  // COUNTS
    32'hFFFF_FFFF,  // UNLOCK_THR
    32'hFFFF_FFFF,  // LOCK_THR
    32'h3FFF_FFFF,  // KD
    32'h3FFF_FFFF,  // KI
    32'h3FFF_FFFF,  // KP
    32'hFFFF_FFFF,  // DELTA
    32'h0000_FFFF,  // NOMINAL_HI
    32'hFFFF_FFFF,  // NOMINAL_LO
    32'h0001_7F7F,  // LIA_CFG
    32'hBFFF_FFFF,  // LAS_GAIN
    32'hFFFF_FFFF,  // LAS_DAC
    32'h00FF_FFFF,  // LAS_MOD
    32'h03FF_03FF,  // LAS_WIN
    32'h03FF_03FF,  // DET_WIN
    32'h0000_0F07,  // ADC_SPI
    32'h03FF_03FF,  // ADC_CONV
    32'hFFFF_FFFF,  // GUARD_CFG
    32'h0FFF_FFFF,  // T_DEAD
    32'h0FFF_FFFF,  // T_DETECT
    32'h0FFF_FFFF,  // T_DARK
    32'h0FFF_FFFF,  // T_PUMP
    32'h0FFF_FFFF  // T_GUARD
  };

  localparam logic [NumStage-1:0][DataW-1:0] StageReset = {
    32'h0000_0000,  // SWEEP_MIN
    32'h0000_0101,  // SWEEP_CFG
    32'h0000_0000,  // SWEEP_STEP
    32'h0004_0404,  // COUNTS
    32'hFFFF_FFFF,  // UNLOCK_THR
    32'h0000_0000,  // LOCK_THR
    32'h1200_0000,  // KD
    32'h1200_0000,  // KI
    32'h1200_0000,  // KP
    32'h0000_0000,  // DELTA
    32'h0000_0000,  // NOMINAL_HI
    32'h0000_0000,  // NOMINAL_LO
    32'h0000_0101,  // LIA_CFG
    32'h1200_0000,  // LAS_GAIN
    32'h0100_8000,  // LAS_DAC
    32'h0000_0002,  // LAS_MOD
    32'h0064_0008,  // LAS_WIN
    32'h000A_0005,  // DET_WIN
    32'h0000_0302,  // ADC_SPI
    32'h0096_00AA,  // ADC_CONV
    32'h0064_0040,  // GUARD_CFG
    32'h0000_3000,  // T_DEAD
    32'h0000_4000,  // T_DETECT
    32'h0002_0000,  // T_DARK
    32'h0000_8000,  // T_PUMP
    32'h0000_1000  // T_GUARD
  };

  localparam logic [DataW-1:0] TpsReset = 32'h1954_FC40;
  localparam logic [DataW-1:0] PpsWidthReset = 32'h0288_7FA0;
  localparam logic [TickW-1:0] MinTicks = 2;
  localparam logic [ShiftW-1:0] MinShift = 18;
  localparam logic [SampW-1:0] MaxSamples = 1000;
  localparam logic [PatW-1:0] MaxPeriod = 64;
  localparam logic [3:0] MinCapture = 2;

  // cmd bits
  localparam int unsigned CmdCommit = 0;
  localparam int unsigned CmdGo = 1;
  localparam int unsigned CmdHold = 2;
  localparam int unsigned CmdSweep = 3;
  localparam int unsigned CmdStop = 4;
  localparam int unsigned CmdTodStep = 8;
  localparam int unsigned CmdSlewStart = 9;
  localparam int unsigned CmdSlewStop = 10;

  typedef enum logic [2:0] {
    CM_IDLE,
    CM_RANGE,
    CM_REQUEST,
    CM_RUN,
    CM_ARMED
  } commit_state_e;

  commit_state_e commit_q, commit_d;

  logic [NumStage-1:0][DataW-1:0] stage_q;
  logic [NumStage-1:0][DataW-1:0] shadow_q;
  logic [2:0] ctrl_q;
  logic [NumIrq-1:0] irq_raw_q;
  logic [NumIrq-1:0] irq_en_q;
  logic irq_q;
  logic [FaultW-1:0] adc_faults_q;
  logic [FaultW-1:0] word_faults_q;
  logic [TodW-1:0] sec_snap_q;
  logic [TodW-1:0] tps_q;
  logic [TodW-1:0] pps_width_q;
  logic [TodW-1:0] step_ticks_q;
  logic [FineW-1:0] step_fine_q;
  logic [TodW-1:0] slew_rate_q;
  logic [TodW-1:0] slew_ticks_q;
  logic [TodW-1:0] slew_rate_start_q;
  kfl_mode_cmd_t mode_cmd_q;
  logic tod_step_q;
  logic slew_start_q;
  logic slew_stop_q;
  logic range_ok_q;
  logic check_failed_q;

  logic pending;
  logic armed;

  // apb decode
  logic [IndexW-1:0] index;
  logic aligned;
  logic access;
  logic write;
  logic is_stage;
  logic [NumStage-1:0] stage_hit;
  logic mapped;
  logic refused;
  logic write_ok;
  logic read_ok;
  logic [DataW-1:0] lane_mask;
  logic [DataW-1:0] read_data;

  assign index   = apb_i.paddr[AddrW-1:2];
  assign aligned = apb_i.paddr[1:0] == 2'b00;
  assign access  = apb_i.psel && apb_i.penable && rst_ni;
  assign write   = apb_i.pwrite;
  always_comb begin
    for (int unsigned s = 0; s < NumStage; s++) begin
      stage_hit[s] = index == IdxStageFirst + IndexW'(s);
    end
  end

  assign is_stage = |stage_hit;

  always_comb begin
    for (int unsigned b = 0; b < StrbW; b++) begin
      lane_mask[8*b+:8] = {8{apb_i.pstrb[b]}};
    end
  end

  function automatic logic [DataW-1:0] merge(input logic [DataW-1:0] old_value,
                                             input logic [DataW-1:0] new_value,
                                             input logic [DataW-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  always_comb begin
    case (index)
      IdxId, IdxCtrl, IdxCmd, IdxStatus, IdxIrqRaw, IdxIrqEn, IdxIrqStatus, IdxFaults:
      mapped = 1'b1;
      IdxYLo, IdxYHi, IdxILo, IdxIHi, IdxDLo, IdxDHi, IdxErrLo, IdxErrHi, IdxLasInt, IdxLasWord:
      mapped = 1'b1;
      IdxTodTicks, IdxTodSec, IdxTps, IdxPpsWidth, IdxStepTicks, IdxStepFine, IdxSlewRate,
          IdxSlewTicks:
      mapped = 1'b1;
      default: mapped = is_stage;
    endcase
  end

  // refusal
  logic commit_cmd;
  logic slew_rate_bad;
  logic [DataW-1:0] slew_rate_new;
  logic signed [DataW:0] slew_rate_wide;
  localparam logic signed [DataW:0] SlewLimit = {1'b0, CFG.SlewMax};

  assign commit_cmd = apb_i.pstrb[CmdCommit/8] && apb_i.pwdata[CmdCommit];
  assign slew_rate_new = merge(slew_rate_q, apb_i.pwdata, lane_mask);
  assign slew_rate_wide = (DataW + 1)'($signed(slew_rate_new));
  assign slew_rate_bad = slew_rate_wide > SlewLimit || slew_rate_wide < -SlewLimit;

  always_comb begin
    refused = 1'b0;
    if (!aligned || !mapped) begin
      refused = 1'b1;
    end else if (write) begin
      if (is_stage && pending) refused = 1'b1;
      if (index == IdxCmd && commit_cmd && pending) refused = 1'b1;
      if (index == IdxSlewRate && slew_rate_bad) refused = 1'b1;
    end
  end

  assign write_ok = access && write && !refused;
  assign read_ok  = access && !write && !refused;

  // read mux
  logic [DataW-1:0] status_word;

  always_comb begin
    status_word = '0;
    status_word[0] = pending;
    status_word[1] = armed;
    status_word[2] = stat_i.running;
    status_word[5:3] = stat_i.mode;
    status_word[7:6] = stat_i.step;
    status_word[8] = stat_i.y_sat;
    status_word[9] = stat_i.i_sat;
    status_word[10] = stat_i.d_sat;
    status_word[11] = stat_i.ac_sat;
    status_word[12] = stat_i.al_sat;
    status_word[13] = stat_i.lz_sat;
    status_word[14] = stat_i.word_sat;
    status_word[15] = tod_stat_i.slew_active;
  end

  always_comb begin
    read_data = '0;
    case (index)
      IdxId: read_data = BlockId;
      IdxCtrl: read_data = DataW'(ctrl_q);
      IdxStatus: read_data = status_word;
      IdxIrqRaw: read_data = DataW'(irq_raw_q);
      IdxIrqEn: read_data = DataW'(irq_en_q);
      IdxIrqStatus: read_data = DataW'(irq_raw_q & irq_en_q);
      IdxFaults: read_data = {word_faults_q, adc_faults_q};
      IdxYLo: read_data = stat_i.y[31:0];
      IdxYHi: read_data = {DataW{stat_i.y[YW-1]}};
      IdxILo: read_data = stat_i.fint[31:0];
      IdxIHi: read_data = {DataW{stat_i.fint[YW-1]}};
      IdxDLo: read_data = stat_i.drift[31:0];
      IdxDHi: read_data = {{(2 * DataW - AluW) {stat_i.drift[AluW-1]}}, stat_i.drift[AluW-1:DataW]};
      IdxErrLo: read_data = stat_i.err[31:0];
      IdxErrHi: read_data = {{(2 * DataW - LiaW) {stat_i.err[LiaW-1]}}, stat_i.err[LiaW-1:DataW]};
      IdxLasInt: read_data = {{(DataW - LasIntW) {stat_i.lz[LasIntW-1]}}, stat_i.lz};
      IdxLasWord: read_data = DataW'(stat_i.las_word);
      IdxTodTicks: read_data = tod_stat_i.ticks;
      IdxTodSec: read_data = sec_snap_q;
      IdxTps: read_data = tps_q;
      IdxPpsWidth: read_data = pps_width_q;
      IdxStepTicks: read_data = step_ticks_q;
      IdxStepFine: read_data = DataW'(step_fine_q);
      IdxSlewRate: read_data = slew_rate_q;
      IdxSlewTicks: read_data = slew_ticks_q;
      default: begin
        for (int unsigned s = 0; s < NumStage; s++) begin
          if (stage_hit[s]) read_data = stage_q[s];
        end
      end
    endcase
  end

  assign apb_o.pready  = rst_ni;
  assign apb_o.pslverr = access && refused;
  assign apb_o.prdata  = read_ok ? read_data : '0;

  // staging and shadows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= StageReset;
    end else if (write_ok) begin
      for (int unsigned s = 0; s < NumStage; s++) begin
        if (stage_hit[s]) stage_q[s] <= merge(stage_q[s], apb_i.pwdata, lane_mask) & StageMask[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= StageReset;
    end else if (evt_i.apply) begin
      shadow_q <= stage_q;
    end
  end

  // software controls
  logic cmd_write;

  assign cmd_write = write_ok && index == IdxCmd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '0;
      irq_en_q <= '0;
      tps_q <= TpsReset;
      pps_width_q <= PpsWidthReset;
      step_ticks_q <= '0;
      step_fine_q <= '0;
      slew_rate_q <= '0;
      slew_ticks_q <= '0;
    end else if (write_ok) begin
      case (index)
        IdxCtrl: ctrl_q <= 3'(merge(DataW'(ctrl_q), apb_i.pwdata, lane_mask));
        IdxIrqEn: irq_en_q <= NumIrq'(merge(DataW'(irq_en_q), apb_i.pwdata, lane_mask));
        IdxTps: tps_q <= merge(tps_q, apb_i.pwdata, lane_mask);
        IdxPpsWidth: pps_width_q <= merge(pps_width_q, apb_i.pwdata, lane_mask);
        IdxStepTicks: step_ticks_q <= merge(step_ticks_q, apb_i.pwdata, lane_mask);
        IdxStepFine: step_fine_q <= FineW'(merge(DataW'(step_fine_q), apb_i.pwdata, lane_mask));
        IdxSlewRate: slew_rate_q <= slew_rate_new;
        IdxSlewTicks: slew_ticks_q <= merge(slew_ticks_q, apb_i.pwdata, lane_mask);
        default: ;
      endcase
    end
  end

  // command pulses, shown in the tick after the access
  logic slew_start_write;

  assign slew_start_write = cmd_write && apb_i.pstrb[1] && apb_i.pwdata[CmdSlewStart];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_cmd_q   <= '0;
      tod_step_q   <= 1'b0;
      slew_start_q <= 1'b0;
      slew_stop_q  <= 1'b0;
    end else begin
      mode_cmd_q.go <= cmd_write && apb_i.pstrb[0] && apb_i.pwdata[CmdGo];
      mode_cmd_q.hold <= cmd_write && apb_i.pstrb[0] && apb_i.pwdata[CmdHold];
      mode_cmd_q.sweep <= cmd_write && apb_i.pstrb[0] && apb_i.pwdata[CmdSweep];
      mode_cmd_q.stop <= cmd_write && apb_i.pstrb[0] && apb_i.pwdata[CmdStop];
      tod_step_q <= cmd_write && apb_i.pstrb[1] && apb_i.pwdata[CmdTodStep];
      slew_start_q <= slew_start_write;
      slew_stop_q <= cmd_write && apb_i.pstrb[1] && apb_i.pwdata[CmdSlewStop];
    end
  end

  // slew rate, latched at the start command
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slew_rate_start_q <= '0;
    end else if (slew_start_write) begin
      slew_rate_start_q <= slew_rate_q;
    end
  end

  // seconds snapshot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_snap_q <= '0;
    end else if (read_ok && index == IdxTodTicks) begin
      sec_snap_q <= tod_stat_i.sec;
    end
  end

  // constant range checks
  logic range_ok;

  always_comb begin
    range_ok = 1'b1;
    for (int unsigned s = StGuard; s <= StDead; s++) begin
      if (stage_q[s][DurW-1:FineW] < MinTicks) range_ok = 1'b0;
    end
    if (stage_q[StGuardCfg][31:16] == '0) range_ok = 1'b0;
    if (stage_q[StGuardCfg][15:0] == '0) range_ok = 1'b0;
    if (stage_q[StDetWin][SampW-1:0] == '0) range_ok = 1'b0;
    if (stage_q[StDetWin][SampW-1:0] > MaxSamples) range_ok = 1'b0;
    if (stage_q[StDetWin][16+:CiW] == '0) range_ok = 1'b0;
    if (stage_q[StLasWin][SampW-1:0] > MaxSamples) range_ok = 1'b0;
    if (stage_q[StLasWin][SampW-1:0] != '0 && stage_q[StLasWin][16+:CiW] == '0) begin
      range_ok = 1'b0;
    end
    if (stage_q[StAdcSpi][2:0] == '0) range_ok = 1'b0;
    if (stage_q[StAdcSpi][11:8] < MinCapture) range_ok = 1'b0;
    if (stage_q[StLasMod][7:0] == '0) range_ok = 1'b0;
    if (stage_q[StLasMod][23:16] >= stage_q[StLasMod][7:0]) range_ok = 1'b0;
    if (stage_q[StKp][29:24] < MinShift) range_ok = 1'b0;
    if (stage_q[StKi][29:24] < MinShift) range_ok = 1'b0;
    if (stage_q[StKd][29:24] < MinShift) range_ok = 1'b0;
    if (stage_q[StLasGain][29:24] < MinShift) range_ok = 1'b0;
    if (stage_q[StLiaCfg][6:0] == '0) range_ok = 1'b0;
    if (stage_q[StLiaCfg][6:0] > MaxPeriod) range_ok = 1'b0;
    if (stage_q[StLiaCfg][14:8] == '0) range_ok = 1'b0;
    if (stage_q[StLiaCfg][14:8] > MaxPeriod) range_ok = 1'b0;
    if (stage_q[StCounts][7:0] == '0) range_ok = 1'b0;
    if (stage_q[StCounts][15:8] == '0) range_ok = 1'b0;
    if (stage_q[StCounts][23:16] == '0) range_ok = 1'b0;
    if (stage_q[StSweepCfg][7:0] == '0) range_ok = 1'b0;
    if (stage_q[StSweepCfg][15:8] == '0) range_ok = 1'b0;
  end

  // commit sequence
  logic commit_start;
  logic check_write_neg;
  logic commit_error;

  assign commit_start = cmd_write && commit_cmd;
  assign check_write_neg = rbus_i.wr_valid && rbus_i.wr_addr == OP_CHK && rbus_i.wr_flags.neg;
  assign pending = commit_q != CM_IDLE;
  assign armed = commit_q == CM_ARMED;

  always_comb begin
    commit_d = commit_q;
    commit_error = 1'b0;
    case (commit_q)
      CM_IDLE: begin
        if (commit_start) commit_d = CM_RANGE;
      end
      CM_RANGE: begin
        if (range_ok_q) begin
          commit_d = CM_REQUEST;
        end else begin
          commit_d = CM_IDLE;
          commit_error = 1'b1;
        end
      end
      CM_REQUEST: begin
        if (chk_req_ready_i) commit_d = CM_RUN;
      end
      CM_RUN: begin
        if (chk_rsp_i.done) begin
          if (check_failed_q || check_write_neg) begin
            commit_d = CM_IDLE;
            commit_error = 1'b1;
          end else begin
            commit_d = CM_ARMED;
          end
        end
      end
      CM_ARMED: ;
      default:  commit_d = CM_IDLE;
    endcase
    if (evt_i.apply) commit_d = CM_IDLE;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q <= CM_IDLE;
      range_ok_q <= 1'b0;
      check_failed_q <= 1'b0;
    end else begin
      commit_q   <= commit_d;
      range_ok_q <= range_ok;
      if (commit_q != CM_RUN) begin
        check_failed_q <= 1'b0;
      end else if (check_write_neg) begin
        check_failed_q <= 1'b1;
      end
    end
  end

  assign chk_req_valid_o = commit_q == CM_REQUEST;

  always_comb begin
    chk_req_o = '0;
    chk_req_o.routine = R_CHECK;
    chk_req_o.flags[FlagAux] = stage_q[StLasWin][SampW-1:0] != '0;
  end

  assign armed_o = armed;
  assign cfg_err_o = commit_error;

  // interrupts
  logic [NumIrq-1:0] irq_clear;

  assign irq_clear = (write_ok && index == IdxIrqRaw) ? apb_i.pwdata[NumIrq-1:0]
      & lane_mask[NumIrq-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_raw_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_raw_q <= (irq_raw_q & ~irq_clear) | irq_evt_i;
      irq_q <= |(irq_raw_q & irq_en_q);
    end
  end

  assign irq_o = irq_q;

  // fault counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adc_faults_q  <= '0;
      word_faults_q <= '0;
    end else begin
      if (irq_evt_i[IrqAdcFault] && adc_faults_q != '1) adc_faults_q <= adc_faults_q + 1'b1;
      if (word_fault_i && word_faults_q != '1) word_faults_q <= word_faults_q + 1'b1;
    end
  end

  // operating configuration
  always_comb begin
    cfg_o = '0;
    cfg_o.seq.guard = shadow_q[StGuard][DurW-1:0];
    cfg_o.seq.pump = shadow_q[StPump][DurW-1:0];
    cfg_o.seq.dark = shadow_q[StDark][DurW-1:0];
    cfg_o.seq.detect = shadow_q[StDetect][DurW-1:0];
    cfg_o.seq.dead = shadow_q[StDead][DurW-1:0];
    cfg_o.seq.settle = shadow_q[StGuardCfg][15:0];
    cfg_o.seq.dark_lead = shadow_q[StGuardCfg][31:16];
    cfg_o.acq.conv_interval = shadow_q[StAdcConv][CiW-1:0];
    cfg_o.acq.conv_timeout = shadow_q[StAdcConv][16+:CiW];
    cfg_o.acq.sck_half = shadow_q[StAdcSpi][2:0];
    cfg_o.acq.capture_delay = shadow_q[StAdcSpi][11:8];
    cfg_o.acq.n_det = shadow_q[StDetWin][SampW-1:0];
    cfg_o.acq.det_delay = shadow_q[StDetWin][16+:CiW];
    cfg_o.acq.n_las = shadow_q[StLasWin][SampW-1:0];
    cfg_o.acq.las_delay = shadow_q[StLasWin][16+:CiW];
    cfg_o.acq.mod_half = shadow_q[StLasMod][7:0];
    cfg_o.acq.mod_lag = shadow_q[StLasMod][15:8];
    cfg_o.acq.mod_blank = shadow_q[StLasMod][23:16];
    cfg_o.lia.p_clk = shadow_q[StLiaCfg][PatW-1:0];
    cfg_o.lia.p_las = shadow_q[StLiaCfg][8+:PatW];
    cfg_o.lia.clk_pol = shadow_q[StLiaCfg][16];
    cfg_o.lia.las_pol = shadow_q[StLasGain][31];
    cfg_o.srv.nominal = {shadow_q[StNominalHi][15:0], shadow_q[StNominalLo]};
    cfg_o.srv.delta = shadow_q[StDelta];
    cfg_o.srv.lock_thr = shadow_q[StLockThr];
    cfg_o.srv.unlock_thr = shadow_q[StUnlockThr];
    cfg_o.srv.lock_cnt = shadow_q[StCounts][7:0];
    cfg_o.srv.unlock_cnt = shadow_q[StCounts][15:8];
    cfg_o.srv.fault_cnt = shadow_q[StCounts][23:16];
    cfg_o.srv.sweep_span = shadow_q[StSweepCfg][7:0];
    cfg_o.srv.sweep_dwell = shadow_q[StSweepCfg][15:8];
  end

  always_comb begin
    ctrl_o.enable = ctrl_q[0];
    ctrl_o.auto_hold = ctrl_q[1];
    ctrl_o.auto_sweep = ctrl_q[2];
  end

  assign mode_cmd_o = mode_cmd_q;

  always_comb begin
    tod_ctrl_o.tps = tps_q;
    tod_ctrl_o.pps_width = pps_width_q;
    tod_ctrl_o.sec_load = write_ok && index == IdxTodSec;
    tod_ctrl_o.sec_value = apb_i.pwdata;
    tod_ctrl_o.sec_keep = ~lane_mask;
    tod_ctrl_o.step = tod_step_q;
    tod_ctrl_o.step_ticks = step_ticks_q;
    tod_ctrl_o.step_fine = step_fine_q;
    tod_ctrl_o.slew_start = slew_start_q;
    tod_ctrl_o.slew_stop = slew_stop_q;
    tod_ctrl_o.slew_ticks = slew_ticks_q;
  end

  assign slew_rate_o = slew_rate_start_q;

  // register-bus operands
  // The table spans every 7-bit address, so a read of another owner's operand
  // finds a zero entry.
  localparam int unsigned NumOperands = 2 ** $bits(kfl_opnd_e);

  logic [AluW-1:0] operand_table[NumOperands];

  always_comb begin
    for (int unsigned n = 0; n < NumOperands; n++) begin
      operand_table[n] = '0;
    end
    operand_table[OP_NOMINAL] = {shadow_q[StNominalHi][15:0], shadow_q[StNominalLo]};
    operand_table[OP_N_DET] = AluW'(shadow_q[StDetWin][SampW-1:0]);
    operand_table[OP_KP] = AluW'(shadow_q[StKp][ShiftW+GainW-1:0]);
    operand_table[OP_KI] = AluW'(shadow_q[StKi][ShiftW+GainW-1:0]);
    operand_table[OP_KD] = AluW'(shadow_q[StKd][ShiftW+GainW-1:0]);
    operand_table[OP_LOCK_THR] = AluW'(shadow_q[StLockThr]);
    operand_table[OP_UNLOCK_THR] = AluW'(shadow_q[StUnlockThr]);
    operand_table[OP_LAS_GAIN] = AluW'(shadow_q[StLasGain][ShiftW+GainW-1:0]);
    operand_table[OP_LAS_BIAS] = AluW'(shadow_q[StLasDac][DacW-1:0]);
    operand_table[OP_LAS_DEPTH] = AluW'(shadow_q[StLasDac][16+:DacW]);
    operand_table[OP_SWEEP_STEP] = AluW'(shadow_q[StSweepStep]);
    operand_table[OP_SWEEP_MIN] = {
      {(AluW - DataW) {shadow_q[StSweepMin][DataW-1]}}, shadow_q[StSweepMin]
    };
    operand_table[OP_STG_GUARD] = AluW'(stage_q[StGuard][DurW-1:FineW]);
    operand_table[OP_STG_PUMP] = AluW'(stage_q[StPump][DurW-1:FineW]);
    operand_table[OP_STG_DARK] = AluW'(stage_q[StDark][DurW-1:FineW]);
    operand_table[OP_STG_DETECT] = AluW'(stage_q[StDetect][DurW-1:FineW]);
    operand_table[OP_STG_DEAD] = AluW'(stage_q[StDead][DurW-1:FineW]);
    operand_table[OP_STG_SETTLE] = AluW'(stage_q[StGuardCfg][15:0]);
    operand_table[OP_STG_DARK_LEAD] = AluW'(stage_q[StGuardCfg][31:16]);
    operand_table[OP_STG_CI] = AluW'(stage_q[StAdcConv][CiW-1:0]);
    operand_table[OP_STG_TIMEOUT] = AluW'(stage_q[StAdcConv][16+:CiW]);
    operand_table[OP_STG_SCK_HALF] = AluW'(stage_q[StAdcSpi][2:0]);
    operand_table[OP_STG_CAPTURE] = AluW'(stage_q[StAdcSpi][11:8]);
    operand_table[OP_STG_N_DET] = AluW'(stage_q[StDetWin][SampW-1:0]);
    operand_table[OP_STG_DET_DELAY] = AluW'(stage_q[StDetWin][16+:CiW]);
    operand_table[OP_STG_N_LAS] = AluW'(stage_q[StLasWin][SampW-1:0]);
    operand_table[OP_STG_LAS_DELAY] = AluW'(stage_q[StLasWin][16+:CiW]);
  end

  always_comb begin
    rbus_o   = '0;
    rbus_o.a = operand_table[rbus_i.rd_a];
    rbus_o.b = operand_table[rbus_i.rd_b];
    rbus_o.c = operand_table[rbus_i.rd_c];
  end

`ifndef SYNTHESIS
  // verilog_format: off
  a_shadow_only_at_apply :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$stable(shadow_q) |-> $past(evt_i.apply));

  a_apply_only_when_armed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_i.apply |-> armed);

  a_armed_is_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    armed |-> pending);

  a_check_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_req_valid_o && !chk_req_ready_i |=> chk_req_valid_o);

  a_check_done_while_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_rsp_i.done |-> commit_q == CM_RUN);

  a_staging_frozen_while_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pending && $past(pending) |-> $stable(stage_q));

  a_error_only_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_o.pslverr |-> apb_i.psel && apb_i.penable);

  a_read_data_only_on_good_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_o.prdata != '0 |-> read_ok);

  a_irq_follows_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    irq_o == $past(|(irq_raw_q & irq_en_q)));

  a_mode_commands_one_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mode_cmd_o != '0 |=> mode_cmd_o == '0 || $past(cmd_write));
  // verilog_format: on
`endif

endmodule
