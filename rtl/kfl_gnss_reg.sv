module kfl_gnss_reg
  import kfl_gnss_pkg::*;
#(
    parameter kfl_gnss_cfg_t CFG = KflGnssCfgDefault,
    parameter type apb_req_t = kfl_gnss_apb_req_t,
    parameter type apb_rsp_t = kfl_gnss_apb_rsp_t,
    parameter type pps_cfg_t = kfl_gnss_pps_cfg_t,
    parameter type srv_cfg_t = kfl_gnss_srv_cfg_t,
    parameter type qerr_t = kfl_gnss_qerr_t,
    parameter type learn_wr_t = kfl_gnss_learn_wr_t,
    parameter type pps_stat_t = kfl_gnss_pps_stat_t,
    parameter type pps_evt_t = kfl_gnss_pps_evt_t,
    parameter type srv_stat_t = kfl_gnss_srv_stat_t,
    parameter type srv_evt_t = kfl_gnss_srv_evt_t,
    parameter type tod_ctrl_t = kfl_tod_pkg::kfl_tod_ctrl_t,
    parameter type tod_stat_t = kfl_tod_pkg::kfl_tod_stat_t
) (
    input  logic      clk_i,
    // verilator lint_off SYNCASYNCNET
    // pready and the assertions read the reset as data
    input  logic      rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // pprot is ignored
    input  apb_req_t  apb_i,
    // verilator lint_on UNUSEDSIGNAL
    output apb_rsp_t  apb_o,
    output pps_cfg_t  pps_cfg_o,
    output srv_cfg_t  srv_cfg_o,
    output logic      qerr_wr_o,
    output qerr_t     qerr_o,
    output learn_wr_t learn_wr_o,
    output tod_ctrl_t tod_ctrl_o,
    input  pps_stat_t pps_stat_i,
    input  pps_evt_t  pps_evt_i,
    input  srv_stat_t srv_stat_i,
    input  srv_evt_t  srv_evt_i,
    // verilator lint_off UNUSEDSIGNAL
    // the fraction of the time scale is not shown
    input  tod_stat_t tod_stat_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic      irq_o
);

  localparam int unsigned TeHiW = TeW - DataW;
  localparam int unsigned YHiW = YW - DataW;
  localparam int unsigned YMaxHiW = YMaxW - DataW;
  localparam int unsigned DHiW = DriftW - DataW;
  localparam logic [WExpW-1:0] WExpMin = 2;
  localparam logic [WExpW-1:0] WExpMax = 16;
  localparam logic signed [KShiftW-1:0] KShiftMin = -16;

  // settings words
  localparam int unsigned SetCtrl = 0;
  localparam int unsigned SetIrqEn = 1;
  localparam int unsigned SetTps = 2;
  localparam int unsigned SetPpsWidth = 3;
  localparam int unsigned SetPulseCfg = 4;
  localparam int unsigned SetWin = 5;
  localparam int unsigned SetDelay = 6;
  localparam int unsigned SetTickRecip = 7;
  localparam int unsigned SetKp = 8;
  localparam int unsigned SetKi = 9;
  localparam int unsigned SetKf = 10;
  localparam int unsigned SetLockThr = 11;
  localparam int unsigned SetUnlockThr = 12;
  localparam int unsigned SetCounts = 13;
  localparam int unsigned SetFreq = 14;
  localparam int unsigned SetJamThr = 15;
  localparam int unsigned SetYMaxLo = 16;
  localparam int unsigned SetYMaxHi = 17;
  localparam int unsigned SetYBiasLo = 18;
  localparam int unsigned SetYBiasHi = 19;
  localparam int unsigned SetLearn = 20;
  localparam int unsigned SetSlewRate = 21;
  localparam int unsigned SetSlewTicks = 22;
  localparam int unsigned SetStepTicks = 23;
  localparam int unsigned SetStepFine = 24;
  localparam int unsigned NumSet = 25;

  function automatic logic [DataW-1:0] field(input int unsigned width, input int unsigned lsb);
    logic [DataW-1:0] mask;
    for (int unsigned b = 0; b < DataW; b++) begin
      mask[b] = b >= lsb && b < lsb + width;
    end
    return mask;
  endfunction

  localparam logic [DataW-1:0] AllBits = '1;
  localparam logic [DataW-1:0] GainMask = field(GainW, 0) | field(KShiftW, GainShiftLsb);

  localparam logic [NumSet-1:0][AddrW-1:0] SetAddr = {
    RegStepFine,
    RegStepTicks,
    RegSlewTicks,
    RegSlewRate,
    RegLearn,
    RegYBiasHi,
    RegYBiasLo,
    RegYMaxHi,
    RegYMaxLo,
    RegJamThr,
    RegFreq,
    RegCounts,
    RegUnlockThr,
    RegLockThr,
    RegKf,
    RegKi,
    RegKp,
    RegTickRecip,
    RegDelay,
    RegWin,
    RegPulseCfg,
    RegPpsWidth,
    RegTps,
    RegIrqEn,
    RegCtrl
  };

  localparam logic [NumSet-1:0][DataW-1:0] SetMask = {
    field(FineW, 0),  // STEP_FINE
    AllBits,  // STEP_TICKS
    AllBits,  // SLEW_TICKS
    AllBits,  // SLEW_RATE
    field(DShiftW, DShiftLsb) | field(WExpW, 0),  // LEARN
    field(YHiW, 0),  // Y_BIAS_HI
    AllBits,  // Y_BIAS_LO
    field(YMaxHiW, 0),  // Y_MAX_HI
    AllBits,  // Y_MAX_LO
    AllBits,  // JAM_THR
    field(CntW, FreqCntLsb) | field(ThrW, 0),  // FREQ
    AllBits,  // COUNTS
    field(ThrW, 0),  // UNLOCK_THR
    field(ThrW, 0),  // LOCK_THR
    GainMask,  // KF
    GainMask,  // KI
    GainMask,  // KP
    field(RecipW, 0),  // TICK_RECIP
    field(DelayW, 0),  // DELAY
    AllBits,  // WIN
    field(LosW, LosSlotsLsb) | field(MinHighW, 0),  // PULSE_CFG
    AllBits,  // PPS_WIDTH
    AllBits,  // TPS
    field(NumIrq, 0),  // IRQ_EN
    field(CtrlW, 0)  // CTRL
  };

  localparam logic [NumSet-1:0][DataW-1:0] SetReset = {
    32'h0000_0000,  // STEP_FINE
    32'h0000_0000,  // STEP_TICKS
    32'h0000_0000,  // SLEW_TICKS
    32'h0000_0000,  // SLEW_RATE
    DataW'(WExpReset),  // LEARN
    32'h0000_0000,  // Y_BIAS_HI
    32'h0000_0000,  // Y_BIAS_LO
    32'h0000_0000,  // Y_MAX_HI
    32'h0000_0000,  // Y_MAX_LO
    32'h0000_0000,  // JAM_THR
    32'h0000_0000,  // FREQ
    32'h0000_0000,  // COUNTS
    32'h0000_0000,  // UNLOCK_THR
    32'h0000_0000,  // LOCK_THR
    32'h0000_0000,  // KF
    32'h0000_0000,  // KI
    32'h0000_0000,  // KP
    DataW'(TickRecipReset),  // TICK_RECIP
    32'h0000_0000,  // DELAY
    WinReset,  // WIN
    DataW'(LosSlotsReset) << LosSlotsLsb | DataW'(MinHighReset),  // PULSE_CFG
    PpsWidthReset,  // PPS_WIDTH
    TpsReset,  // TPS
    32'h0000_0000,  // IRQ_EN
    32'h0000_0000  // CTRL
  };

  // counter addresses
  localparam int unsigned CntGlitch = 0;
  localparam int unsigned CntDouble = 1;
  localparam int unsigned CntOutlier = 2;
  localparam int unsigned CntOverwrite = 3;
  localparam int unsigned CntSawMiss = 4;
  localparam int unsigned CntPulse = 5;
  localparam int unsigned CntEmpty = 6;
  localparam int unsigned NumCnt = 7;

  localparam logic [NumCnt-1:0][AddrW-1:0] CntAddr = {
    RegEmptyCnt,
    RegPulseCnt,
    RegSawMissCnt,
    RegOverwriteCnt,
    RegOutlierCnt,
    RegDoubleCnt,
    RegGlitchCnt
  };

  // apb decode
  logic [AddrW-1:0] addr;
  logic aligned;
  logic access;
  logic write;
  logic [NumSet-1:0] set_hit;
  logic [NumCnt-1:0] cnt_hit;
  logic mapped;
  logic read_only;
  logic bad_write;
  logic refused;
  logic write_ok;
  logic strobed_ok;
  logic read_ok;
  logic [DataW-1:0] lane_mask;
  logic [DataW-1:0] read_data;

  assign addr    = {apb_i.paddr[AddrW-1:2], 2'b00};
  assign aligned = apb_i.paddr[1:0] == 2'b00;
  assign access  = apb_i.psel && apb_i.penable && rst_ni;
  assign write   = apb_i.pwrite;

  always_comb begin
    for (int unsigned s = 0; s < NumSet; s++) begin
      set_hit[s] = addr == SetAddr[s];
    end
    for (int unsigned c = 0; c < NumCnt; c++) begin
      cnt_hit[c] = addr == CntAddr[c];
    end
  end

  function automatic logic [DataW-1:0] lanes(input logic [StrbW-1:0] strb);
    logic [DataW-1:0] mask;
    for (int unsigned b = 0; b < StrbW; b++) begin
      mask[8*b+:8] = {8{strb[b]}};
    end
    return mask;
  endfunction

  assign lane_mask = lanes(apb_i.pstrb);

  function automatic logic [DataW-1:0] merge(input logic [DataW-1:0] old_value,
                                             input logic [DataW-1:0] new_value,
                                             input logic [DataW-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  always_comb begin
    mapped = |set_hit || |cnt_hit;
    read_only = 1'b0;
    case (addr)
      RegIrqRaw, RegQerr, RegCmd, RegSecSet, RegALo, RegAHi, RegDLo, RegDHi: mapped = 1'b1;
      RegId, RegStatus, RegIrqStatus, RegTodTicks, RegTodSec, RegTeLo, RegTeHi, RegTecLo,
          RegTecHi, RegYLo, RegYHi, RegILo, RegIHi, RegWinCount, RegSlot: begin
        mapped = 1'b1;
        read_only = 1'b1;
      end
      default: ;
    endcase
  end

  // settings
  logic [NumSet-1:0][DataW-1:0] set_q;
  logic [DataW-1:0] set_value;

  always_comb begin
    set_value = '0;
    for (int unsigned s = 0; s < NumSet; s++) begin
      if (set_hit[s]) set_value = merge(set_q[s], apb_i.pwdata, lane_mask) & SetMask[s];
    end
  end

  // refusal
  // The servo counts as off only while EN is also clear. A command accepted while EN is set
  // could meet the servo leaving OFF in the pulse tick, where the jam takes over the step.
  logic off;
  logic [CtrlW-1:0] ctrl;
  logic [CtrlW-1:0] ctrl_new;
  logic ctrl_bad;
  logic gain_bad;
  logic learn_bad;
  logic pulse_cfg_bad;

  assign ctrl = set_q[SetCtrl][CtrlW-1:0];
  assign ctrl_new = set_value[CtrlW-1:0];
  assign off = srv_stat_i.mode == GM_OFF && !ctrl[CtrlEn];

  assign ctrl_bad = (ctrl_new[CtrlSteer] != ctrl[CtrlSteer] && !off)
      || (ctrl_new[CtrlEn] && tod_stat_i.slew_active);
  assign gain_bad = $signed(set_value[GainShiftLsb+:KShiftW]) < KShiftMin;
  assign learn_bad = set_value[WExpW-1:0] < WExpMin || set_value[WExpW-1:0] > WExpMax;
  assign pulse_cfg_bad = set_value[LosSlotsLsb+:LosW] == '0;

  always_comb begin
    bad_write = 1'b0;
    case (addr)
      RegCtrl: bad_write = ctrl_bad;
      RegTps: bad_write = !off || set_value < CFG.MinTps;
      RegCmd, RegSecSet: bad_write = !off;
      RegALo, RegAHi, RegDLo, RegDHi: bad_write = srv_stat_i.learning;
      RegKp, RegKi, RegKf: bad_write = gain_bad;
      RegLearn: bad_write = learn_bad;
      RegPulseCfg: bad_write = pulse_cfg_bad;
      default: ;
    endcase
  end

  assign refused  = !aligned || !mapped || (write && (read_only || bad_write));
  assign write_ok = access && write && !refused;
  assign read_ok  = access && !write && !refused;

  // a write with no byte strobe stages, commits and loads nothing
  assign strobed_ok = write_ok && |apb_i.pstrb;

  logic [NumSet-1:0][DataW-1:0] set_d;

  always_comb begin
    set_d = set_q;
    for (int unsigned s = 0; s < NumSet; s++) begin
      if (write_ok && set_hit[s]) set_d[s] = set_value;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q <= SetReset;
    end else begin
      set_q <= set_d;
    end
  end

  // interrupts
  // irq_o is taken from the next state, so it equals the OR of IRQ_STATUS in every tick.
  logic [NumIrq-1:0] irq_raw_q;
  logic [NumIrq-1:0] irq_raw_d;
  logic [NumIrq-1:0] irq_en;
  logic [NumIrq-1:0] irq_event;
  logic [NumIrq-1:0] irq_clear;
  logic irq_q;

  assign irq_en = set_q[SetIrqEn][NumIrq-1:0];

  always_comb begin
    irq_event = '0;
    irq_event[IrqPulse] = srv_evt_i.pulse_done;
    irq_event[IrqLock] = srv_evt_i.lock;
    irq_event[IrqUnlock] = srv_evt_i.unlock;
    irq_event[IrqLos] = pps_evt_i.los_rise;
    irq_event[IrqHoldover] = srv_evt_i.holdover;
    irq_event[IrqRecover] = srv_evt_i.recover;
    irq_event[IrqJam] = srv_evt_i.jam;
    irq_event[IrqPhaseJump] = srv_evt_i.phase_jump;
    irq_event[IrqLearned] = srv_evt_i.learned;
    irq_event[IrqSawMiss] = pps_evt_i.saw_miss;
  end

  assign irq_clear = (write_ok && addr == RegIrqRaw) ? apb_i.pwdata[NumIrq-1:0]
      & lane_mask[NumIrq-1:0] : '0;

  // an event wins over a clear of its bit in the same tick
  assign irq_raw_d = (irq_raw_q & ~irq_clear) | irq_event;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_raw_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_raw_q <= irq_raw_d;
      irq_q <= |(irq_raw_d & set_d[SetIrqEn][NumIrq-1:0]);
    end
  end

  assign irq_o = irq_q;

  // event counters
  // A write clears a counter, and an event in the write's tick is counted after the clear.
  logic [NumCnt-1:0][EvtCntW-1:0] cnt_q;
  logic [NumCnt-1:0] cnt_event;

  always_comb begin
    cnt_event = '0;
    cnt_event[CntGlitch] = pps_evt_i.glitch;
    cnt_event[CntDouble] = pps_evt_i.double_pulse;
    cnt_event[CntOutlier] = pps_evt_i.outlier;
    cnt_event[CntOverwrite] = pps_evt_i.qerr_overwrite;
    cnt_event[CntSawMiss] = pps_evt_i.saw_miss;
    cnt_event[CntPulse] = pps_evt_i.accepted;
    cnt_event[CntEmpty] = pps_evt_i.empty;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCnt; c++) begin
        if (write_ok && cnt_hit[c]) begin
          cnt_q[c] <= EvtCntW'(cnt_event[c]);
        end else if (cnt_event[c] && cnt_q[c] != '1) begin
          cnt_q[c] <= cnt_q[c] + 1'b1;
        end
      end
    end
  end

  // high words, latched by the low-word read
  logic [DataW-1:0] sec_snap_q;
  logic [TeHiW-1:0] te_hi_q;
  logic [TeHiW-1:0] tec_hi_q;
  logic [ YHiW-1:0] y_hi_q;
  logic [ YHiW-1:0] i_hi_q;
  logic [ YHiW-1:0] a_hi_q;
  logic [ DHiW-1:0] d_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_snap_q <= '0;
      te_hi_q <= '0;
      tec_hi_q <= '0;
      y_hi_q <= '0;
      i_hi_q <= '0;
      a_hi_q <= '0;
      d_hi_q <= '0;
    end else if (read_ok) begin
      case (addr)
        RegTodTicks: sec_snap_q <= tod_stat_i.sec;
        RegTeLo: te_hi_q <= pps_stat_i.te[TeW-1:DataW];
        RegTecLo: tec_hi_q <= srv_stat_i.te_c[TeW-1:DataW];
        RegYLo: y_hi_q <= srv_stat_i.y[YW-1:DataW];
        RegILo: i_hi_q <= srv_stat_i.integ[YW-1:DataW];
        RegALo: a_hi_q <= srv_stat_i.a[YW-1:DataW];
        RegDLo: d_hi_q <= srv_stat_i.d[DriftW-1:DataW];
        default: ;
      endcase
    end
  end

  // learned values, low word staged and committed by the high word
  logic [DataW-1:0] a_lo_stage_q;
  logic [DataW-1:0] d_lo_stage_q;
  logic a_load_q;
  logic d_load_q;
  logic [YW-1:0] learn_value_q;
  logic a_hi_write;
  logic d_hi_write;

  assign a_hi_write = strobed_ok && addr == RegAHi;
  assign d_hi_write = strobed_ok && addr == RegDHi;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_lo_stage_q <= '0;
      d_lo_stage_q <= '0;
      a_load_q <= 1'b0;
      d_load_q <= 1'b0;
      learn_value_q <= '0;
    end else begin
      a_load_q <= a_hi_write;
      d_load_q <= d_hi_write;
      if (strobed_ok && addr == RegALo) begin
        a_lo_stage_q <= merge(srv_stat_i.a[DataW-1:0], apb_i.pwdata, lane_mask);
      end
      if (strobed_ok && addr == RegDLo) begin
        d_lo_stage_q <= merge(srv_stat_i.d[DataW-1:0], apb_i.pwdata, lane_mask);
      end
      if (a_hi_write) begin
        learn_value_q <= {
          YHiW'(merge(DataW'(srv_stat_i.a[YW-1:DataW]), apb_i.pwdata, lane_mask)), a_lo_stage_q
        };
      end else if (d_hi_write) begin
        learn_value_q <= {
          DHiW'(merge(DataW'(srv_stat_i.d[DriftW-1:DataW]), apb_i.pwdata, lane_mask)), d_lo_stage_q
        };
      end
    end
  end

  always_comb begin
    learn_wr_o = '0;
    learn_wr_o.a_load = a_load_q;
    learn_wr_o.d_load = d_load_q;
    learn_wr_o.value = learn_value_q;
  end

  // sawtooth report
  logic qerr_wr_q;
  qerr_t qerr_q;
  logic [DataW-1:0] qerr_word;
  logic [QerrW-1:0] qerr_err_new;
  logic [QTagW-1:0] qerr_tag_new;

  always_comb begin
    qerr_word = '0;
    qerr_word[QerrW-1:0] = pps_stat_i.qerr.err;
    qerr_word[QerrTagLsb+:QTagW] = pps_stat_i.qerr.tag;
  end
  assign qerr_err_new = QerrW'(merge(qerr_word, apb_i.pwdata, lane_mask));
  assign qerr_tag_new = QTagW'(merge(qerr_word, apb_i.pwdata, lane_mask) >> QerrTagLsb);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qerr_wr_q <= 1'b0;
      qerr_q <= '0;
    end else begin
      qerr_wr_q <= strobed_ok && addr == RegQerr;
      if (strobed_ok && addr == RegQerr) begin
        qerr_q.err <= qerr_err_new;
        qerr_q.tag <= qerr_tag_new;
      end
    end
  end

  assign qerr_wr_o = qerr_wr_q;
  assign qerr_o = qerr_q;

  // time scale commands, shown in the tick after the access
  logic cmd_write;
  logic step_q;
  logic slew_start_q;
  logic slew_stop_q;
  logic sec_load_q;
  logic [TickW-1:0] sec_value_q;
  logic [StrbW-1:0] sec_strb_q;
  logic [DataW-1:0] sec_mask;
  logic sec_write;

  assign cmd_write = write_ok && addr == RegCmd && apb_i.pstrb[0];
  assign sec_write = strobed_ok && addr == RegSecSet;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= 1'b0;
      slew_start_q <= 1'b0;
      slew_stop_q <= 1'b0;
      sec_load_q <= 1'b0;
      sec_value_q <= '0;
      sec_strb_q <= '0;
    end else begin
      step_q <= cmd_write && apb_i.pwdata[CmdTodStep];
      slew_start_q <= cmd_write && apb_i.pwdata[CmdSlewStart];
      slew_stop_q <= cmd_write && apb_i.pwdata[CmdSlewStop];
      sec_load_q <= sec_write;
      if (sec_write) begin
        sec_value_q <= apb_i.pwdata;
        sec_strb_q <= apb_i.pstrb;
      end
    end
  end

  // The lanes of SEC_SET that were not strobed follow the update of the load tick in the time
  // scale, so a wrap at the end of the access tick or of the load tick is kept.
  assign sec_mask = lanes(sec_strb_q);

  // read mux
  logic [DataW-1:0] status_word;

  always_comb begin
    status_word = '0;
    status_word[1:0] = srv_stat_i.mode;
    status_word[StatLocked] = srv_stat_i.locked;
    status_word[StatLos] = pps_stat_i.los;
    status_word[StatClamp] = srv_stat_i.clamp;
    status_word[StatISat] = srv_stat_i.i_sat;
    status_word[StatYSat] = srv_stat_i.y_sat;
    status_word[StatPSat] = srv_stat_i.p_sat;
    status_word[StatDSat] = srv_stat_i.d_sat;
    status_word[StatLearned] = srv_stat_i.learned;
    status_word[StatQerrFresh] = pps_stat_i.qerr_fresh;
    status_word[StatRefValid] = pps_stat_i.ref_valid;
    status_word[StatSlewActive] = tod_stat_i.slew_active;
    status_word[StatBusy] = srv_stat_i.busy;
    status_word[StatLearning] = srv_stat_i.learning;
  end

  function automatic logic [DataW-1:0] sign_hi(input logic [DataW-1:0] value, input int width);
    logic [DataW-1:0] result;
    for (int b = 0; b < DataW; b++) begin
      result[b] = b < width ? value[b] : value[width-1];
    end
    return result;
  endfunction

  always_comb begin
    read_data = '0;
    case (addr)
      RegId: read_data = GnssBlockId;
      RegStatus: read_data = status_word;
      RegIrqRaw: read_data = DataW'(irq_raw_q);
      RegIrqStatus: read_data = DataW'(irq_raw_q & irq_en);
      RegQerr: read_data = qerr_word | (DataW'(pps_stat_i.qerr_fresh) << QerrFreshBit);
      RegTodTicks: read_data = tod_stat_i.ticks;
      RegTodSec: read_data = sec_snap_q;
      RegTeLo: read_data = pps_stat_i.te[DataW-1:0];
      RegTeHi: read_data = sign_hi(DataW'(te_hi_q), TeHiW);
      RegTecLo: read_data = srv_stat_i.te_c[DataW-1:0];
      RegTecHi: read_data = sign_hi(DataW'(tec_hi_q), TeHiW);
      RegYLo: read_data = srv_stat_i.y[DataW-1:0];
      RegYHi: read_data = sign_hi(DataW'(y_hi_q), YHiW);
      RegILo: read_data = srv_stat_i.integ[DataW-1:0];
      RegIHi: read_data = sign_hi(DataW'(i_hi_q), YHiW);
      RegALo: read_data = srv_stat_i.a[DataW-1:0];
      RegAHi: read_data = sign_hi(DataW'(a_hi_q), YHiW);
      RegDLo: read_data = srv_stat_i.d[DataW-1:0];
      RegDHi: read_data = sign_hi(DataW'(d_hi_q), DHiW);
      RegWinCount: read_data = DataW'(srv_stat_i.win_count);
      RegSlot: read_data = pps_stat_i.slot;
      default: begin
        for (int unsigned s = 0; s < NumSet; s++) begin
          if (set_hit[s]) read_data = set_q[s];
        end
        for (int unsigned c = 0; c < NumCnt; c++) begin
          if (cnt_hit[c]) read_data = DataW'(cnt_q[c]);
        end
      end
    endcase
  end

  always_comb begin
    apb_o = '0;
    apb_o.pready = rst_ni;
    apb_o.pslverr = access && refused;
    apb_o.prdata = read_ok ? read_data : '0;
  end

  // settings out
  function automatic kfl_gnss_gain_t gain(input logic [DataW-1:0] word);
    return '{mant: GainW'(word), shift: KShiftW'(word >> GainShiftLsb)};
  endfunction

  always_comb begin
    pps_cfg_o = '0;
    pps_cfg_o.pol = ctrl[CtrlPol];
    pps_cfg_o.gnss_ok = ctrl[CtrlGnssOk];
    pps_cfg_o.saw_req = ctrl[CtrlSawReq];
    pps_cfg_o.min_high = set_q[SetPulseCfg][MinHighW-1:0];
    pps_cfg_o.los_slots = set_q[SetPulseCfg][LosSlotsLsb+:LosW];
    pps_cfg_o.win = set_q[SetWin][WinW-1:0];
    pps_cfg_o.tps = set_q[SetTps][TickW-1:0];
  end

  always_comb begin
    srv_cfg_o = '0;
    srv_cfg_o.en = ctrl[CtrlEn];
    srv_cfg_o.steer = ctrl[CtrlSteer];
    srv_cfg_o.gnss_ok = ctrl[CtrlGnssOk];
    srv_cfg_o.saw_sign = ctrl[CtrlSawSign];
    srv_cfg_o.jam_en = ctrl[CtrlJamEn];
    srv_cfg_o.hold_en = ctrl[CtrlHoldEn];
    srv_cfg_o.learn_en = ctrl[CtrlLearnEn];
    srv_cfg_o.delay = set_q[SetDelay][DelayW-1:0];
    srv_cfg_o.tick_recip = set_q[SetTickRecip][RecipW-1:0];
    srv_cfg_o.kp = gain(set_q[SetKp]);
    srv_cfg_o.ki = gain(set_q[SetKi]);
    srv_cfg_o.kf = gain(set_q[SetKf]);
    srv_cfg_o.lock_thr = set_q[SetLockThr][ThrW-1:0];
    srv_cfg_o.unlock_thr = set_q[SetUnlockThr][ThrW-1:0];
    srv_cfg_o.lock_cnt = set_q[SetCounts][CntW-1:0];
    srv_cfg_o.unlock_cnt = set_q[SetCounts][UnlockCntLsb+:CntW];
    srv_cfg_o.outlier_cnt = set_q[SetCounts][OutlierCntLsb+:CntW];
    srv_cfg_o.reacq_cnt = set_q[SetCounts][ReacqCntLsb+:CntW];
    srv_cfg_o.freq_thr = set_q[SetFreq][ThrW-1:0];
    srv_cfg_o.freq_cnt = set_q[SetFreq][FreqCntLsb+:CntW];
    srv_cfg_o.jam_thr = set_q[SetJamThr][JamThrW-1:0];
    srv_cfg_o.y_max = {set_q[SetYMaxHi][YMaxHiW-1:0], set_q[SetYMaxLo]};
    srv_cfg_o.y_bias = {set_q[SetYBiasHi][YHiW-1:0], set_q[SetYBiasLo]};
    srv_cfg_o.w_exp = set_q[SetLearn][WExpW-1:0];
    srv_cfg_o.d_shift = set_q[SetLearn][DShiftLsb+:DShiftW];
    srv_cfg_o.slew_rate = set_q[SetSlewRate][SlewW-1:0];
    srv_cfg_o.tps = set_q[SetTps][TickW-1:0];
  end

  always_comb begin
    tod_ctrl_o = '0;
    tod_ctrl_o.tps = set_q[SetTps][TickW-1:0];
    tod_ctrl_o.pps_width = set_q[SetPpsWidth][TickW-1:0];
    tod_ctrl_o.sec_load = sec_load_q;
    tod_ctrl_o.sec_value = sec_value_q;
    tod_ctrl_o.sec_keep = ~sec_mask[TickW-1:0];
    tod_ctrl_o.step = step_q;
    tod_ctrl_o.step_ticks = set_q[SetStepTicks][TickW-1:0];
    tod_ctrl_o.step_fine = set_q[SetStepFine][FineW-1:0];
    tod_ctrl_o.slew_start = slew_start_q;
    tod_ctrl_o.slew_stop = slew_stop_q;
    tod_ctrl_o.slew_ticks = set_q[SetSlewTicks][TickW-1:0];
  end

`ifndef SYNTHESIS
  // verilog_format: off
  a_pready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !apb_o.pready);

  a_error_only_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_o.pslverr |-> apb_i.psel && apb_i.penable);

  a_read_data_only_on_good_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_o.prdata != '0 |-> read_ok);

  a_refused_write_no_effect :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && write && refused |=> $stable(set_q) && $stable(a_lo_stage_q)
    && $stable(d_lo_stage_q) && $stable(qerr_q) && $stable(sec_value_q) && $stable(sec_strb_q)
    && (irq_raw_q & $past(irq_raw_q)) == $past(irq_raw_q)
    && !qerr_wr_o && !a_load_q && !d_load_q && !step_q && !slew_start_q && !slew_stop_q
    && !sec_load_q);

  a_unstrobed_write_no_action :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && write && apb_i.pstrb == '0 |=> $stable(set_q) && $stable(a_lo_stage_q)
    && $stable(d_lo_stage_q) && $stable(qerr_q) && $stable(sec_value_q) && $stable(sec_strb_q)
    && !qerr_wr_o && !a_load_q && !d_load_q && !step_q && !slew_start_q && !slew_stop_q
    && !sec_load_q);

  a_settings_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    set_q[SetTps] >= CFG.MinTps
    && set_q[SetPulseCfg][LosSlotsLsb+:LosW] != '0
    && set_q[SetLearn][WExpW-1:0] >= WExpMin && set_q[SetLearn][WExpW-1:0] <= WExpMax);

  a_steer_tps_held_while_on :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(off) |-> $stable(set_q[SetTps]) && $stable(ctrl[CtrlSteer]));

  a_qerr_pulse_one_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qerr_wr_o |-> $past(write_ok && addr == RegQerr));

  a_learn_pulse_one_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_load_q || d_load_q |-> $past(write_ok && !srv_stat_i.learning) && !(a_load_q && d_load_q));

  a_tod_pulses_one_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_q || slew_start_q || slew_stop_q || sec_load_q |-> $past(write_ok && off));

  a_pulses_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qerr_wr_o || a_load_q || d_load_q || step_q || slew_start_q || slew_stop_q || sec_load_q
    |=> !(qerr_wr_o || a_load_q || d_load_q || step_q || slew_start_q || slew_stop_q
          || sec_load_q) || $past(write_ok));

  a_irq_is_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    irq_o == |(irq_raw_q & irq_en));

  a_events_set_raw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (irq_event & ~irq_raw_d) == '0);
  // verilog_format: on
`endif

endmodule
