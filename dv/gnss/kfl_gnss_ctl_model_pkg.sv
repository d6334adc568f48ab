`timescale 1ps / 1ps

package kfl_gnss_ctl_model_pkg;

  // register map, fields and reset values of the interface specification, kept here so that
  // the testbench also runs on a netlist without the design's package

  localparam bit [11:0] RegId = 12'h000;
  localparam bit [11:0] RegCtrl = 12'h004;
  localparam bit [11:0] RegStatus = 12'h008;
  localparam bit [11:0] RegIrqRaw = 12'h00C;
  localparam bit [11:0] RegIrqEn = 12'h010;
  localparam bit [11:0] RegIrqStatus = 12'h014;
  localparam bit [11:0] RegQerr = 12'h018;
  localparam bit [11:0] RegCmd = 12'h01C;
  localparam bit [11:0] RegTps = 12'h020;
  localparam bit [11:0] RegPpsWidth = 12'h024;
  localparam bit [11:0] RegPulseCfg = 12'h028;
  localparam bit [11:0] RegWin = 12'h02C;
  localparam bit [11:0] RegDelay = 12'h030;
  localparam bit [11:0] RegTickRecip = 12'h034;
  localparam bit [11:0] RegKp = 12'h038;
  localparam bit [11:0] RegKi = 12'h03C;
  localparam bit [11:0] RegKf = 12'h040;
  localparam bit [11:0] RegLockThr = 12'h044;
  localparam bit [11:0] RegUnlockThr = 12'h048;
  localparam bit [11:0] RegCounts = 12'h04C;
  localparam bit [11:0] RegFreq = 12'h050;
  localparam bit [11:0] RegJamThr = 12'h054;
  localparam bit [11:0] RegYMaxLo = 12'h058;
  localparam bit [11:0] RegYMaxHi = 12'h05C;
  localparam bit [11:0] RegYBiasLo = 12'h060;
  localparam bit [11:0] RegYBiasHi = 12'h064;
  localparam bit [11:0] RegLearn = 12'h068;
  localparam bit [11:0] RegSlewRate = 12'h06C;
  localparam bit [11:0] RegSlewTicks = 12'h070;
  localparam bit [11:0] RegStepTicks = 12'h074;
  localparam bit [11:0] RegStepFine = 12'h078;
  localparam bit [11:0] RegSecSet = 12'h07C;
  localparam bit [11:0] RegTodTicks = 12'h080;
  localparam bit [11:0] RegTodSec = 12'h084;
  localparam bit [11:0] RegTeLo = 12'h088;
  localparam bit [11:0] RegTeHi = 12'h08C;
  localparam bit [11:0] RegTecLo = 12'h090;
  localparam bit [11:0] RegTecHi = 12'h094;
  localparam bit [11:0] RegYLo = 12'h098;
  localparam bit [11:0] RegYHi = 12'h09C;
  localparam bit [11:0] RegILo = 12'h0A0;
  localparam bit [11:0] RegIHi = 12'h0A4;
  localparam bit [11:0] RegALo = 12'h0A8;
  localparam bit [11:0] RegAHi = 12'h0AC;
  localparam bit [11:0] RegDLo = 12'h0B0;
  localparam bit [11:0] RegDHi = 12'h0B4;
  localparam bit [11:0] RegWinCount = 12'h0B8;
  localparam bit [11:0] RegSlot = 12'h0BC;
  localparam bit [11:0] RegGlitchCnt = 12'h0C0;
  localparam bit [11:0] RegDoubleCnt = 12'h0C4;
  localparam bit [11:0] RegOutlierCnt = 12'h0C8;
  localparam bit [11:0] RegOverwriteCnt = 12'h0CC;
  localparam bit [11:0] RegSawMissCnt = 12'h0D0;
  localparam bit [11:0] RegPulseCnt = 12'h0D4;
  localparam bit [11:0] RegEmptyCnt = 12'h0D8;

  localparam bit [31:0] GnssBlockId = 32'h4B47_4E01;
  localparam int MinTps = 4096;

  localparam int CtrlEn = 0;
  localparam int CtrlSteer = 1;
  localparam int CtrlPol = 2;
  localparam int CtrlGnssOk = 3;
  localparam int CtrlSawReq = 4;
  localparam int CtrlSawSign = 5;
  localparam int CtrlJamEn = 6;
  localparam int CtrlHoldEn = 7;
  localparam int CtrlLearnEn = 8;

  localparam int StatLocked = 2;
  localparam int StatLos = 3;
  localparam int StatClamp = 4;
  localparam int StatLearned = 10;
  localparam int StatQerrFresh = 11;
  localparam int StatRefValid = 12;
  localparam int StatSlewActive = 13;
  localparam int StatBusy = 14;
  localparam int StatLearning = 15;

  localparam int CmdTodStep = 0;
  localparam int CmdSlewStart = 1;
  localparam int CmdSlewStop = 2;

  localparam int IrqPulse = 0;
  localparam int IrqLock = 1;
  localparam int IrqUnlock = 2;
  localparam int IrqLos = 3;
  localparam int IrqHoldover = 4;
  localparam int IrqRecover = 5;
  localparam int IrqJam = 6;
  localparam int IrqPhaseJump = 7;
  localparam int IrqLearned = 8;
  localparam int IrqSawMiss = 9;
  localparam int NumIrq = 10;

  localparam int QerrW = 18;
  localparam int QTagW = 4;
  localparam int QerrTagLsb = 24;
  localparam int QerrFreshBit = 31;
  localparam int MinHighW = 16;
  localparam int LosW = 4;
  localparam int LosSlotsLsb = 16;
  localparam int DelayW = 24;
  localparam int RecipW = 24;
  localparam int KShiftW = 6;
  localparam int GainShiftLsb = 24;
  localparam int ThrW = 24;
  localparam int CntW = 8;
  localparam int UnlockCntLsb = 8;
  localparam int OutlierCntLsb = 16;
  localparam int ReacqCntLsb = 24;
  localparam int FreqCntLsb = 24;
  localparam int WExpW = 5;
  localparam int YW = 48;
  localparam int DriftW = 48;
  localparam int SlewW = 32;
  localparam int FineW = 4;

  localparam bit [31:0] TpsReset = 32'd425_000_000;
  localparam bit [31:0] PpsWidthReset = 32'd42_500_000;
  localparam bit [15:0] MinHighReset = 16'd4;
  localparam bit [3:0] LosSlotsReset = 4'd3;
  localparam bit [31:0] WinReset = 32'h0000_4000;
  localparam bit [23:0] TickRecipReset = 24'h1B_DA51;
  localparam bit [4:0] WExpReset = 5'd8;

  typedef enum logic [1:0] {
    GM_OFF,
    GM_ACQUIRE,
    GM_TRACK,
    GM_HOLDOVER
  } kfl_gnss_mode_e;

  localparam longint FracOne = 64'd1 << 52;
  localparam longint FracMask = FracOne - 1;
  localparam int NumCounters = 7;
  localparam bit [31:0] IrqMask = (32'd1 << NumIrq) - 1;

  // counter order, as in the register map
  localparam int CntGlitch = 0;
  localparam int CntDouble = 1;
  localparam int CntOutlier = 2;
  localparam int CntOverwrite = 3;
  localparam int CntSawMiss = 4;
  localparam int CntPulses = 5;
  localparam int CntEmpty = 6;

  typedef enum {
    AccUnmapped,
    AccRw,
    AccRo,
    AccWo,
    AccW1c,
    AccCount,
    AccLearn
  } access_e;

  typedef struct {
    bit [11:0] addr;
    string name;
    access_e access;
    bit [31:0] mask;
    bit [31:0] reset;
  } reg_entry_t;

  // latencies of the interface specification, in ticks; the time scale model arms a
  // software step with delay 0 and a seconds load with delay 1, so both show in X(a + 2)
  typedef struct {
    longint qerr_write;
    longint step;
    longint sec_load;
    longint front_event;
    longint front_irq;
    longint servo_irq;
    bit event_wins;
  } latency_t;

  localparam latency_t LatencyDefault = '{
    qerr_write: 1,
    step: 0,
    sec_load: 1,
    front_event: 3,
    front_irq: 1,
    servo_irq: 1,
    event_wins: 1
  };

  // routine latencies of the servo, event to load tick with the unit free and grant to load tick
  typedef struct {
    longint event_to_load;
    longint grant_to_load;
  } routine_latency_t;

  localparam routine_latency_t PulseOffLatency = '{event_to_load: 31, grant_to_load: 30};
  localparam routine_latency_t PulseTrackLatency = '{event_to_load: 40, grant_to_load: 39};
  localparam routine_latency_t CloseOffLatency = '{event_to_load: 7, grant_to_load: 6};
  localparam routine_latency_t CloseTrackLatency = '{event_to_load: 11, grant_to_load: 10};

  // routines of the shared unit and their grant to load tick latencies
  typedef enum {
    OpMeas,
    OpAcq,
    OpTrack,
    OpLoad,
    OpAdvance,
    OpLearn,
    OpWindow,
    OpHold
  } servo_op_e;

  function automatic longint grant_to_load(servo_op_e op);
    case (op)
      OpMeas: return 30;
      OpAcq: return 47;
      OpTrack: return 39;
      OpLoad: return 6;
      OpAdvance: return 10;
      OpLearn: return 14;
      OpWindow: return 35;
      default: return 15;
    endcase
  endfunction

  // changes between routines in their priority order
  typedef enum {
    ChangeNone,
    ChangeOff,
    ChangeAcquire,
    ChangeLearned,
    ChangeJump,
    ChangeHoldover
  } change_e;

  // the change limit while events wait, and the longest waits from the event tick
  localparam longint MaxChanges = 4;
  localparam longint GrantBound = 77;
  localparam longint LoadBound = 124;
  localparam longint CloseGrantBound = 56;
  localparam longint CloseLoadBound = 74;
  localparam longint LoneGrantBound = 10;
  localparam int PulseQueueDepth = 2;

  // STATUS bit 7 is reserved and reads 0
  localparam int StatReserved = 7;

  typedef logic signed [127:0] wide_t;

  function automatic bit [31:0] lane_mask(bit [3:0] strb);
    bit [31:0] mask;
    for (int lane = 0; lane < 4; lane++) mask[8*lane+:8] = {8{strb[lane]}};
    return mask;
  endfunction

  function automatic bit [31:0] merge_lanes(bit [31:0] old_value, bit [31:0] data, bit [3:0] strb);
    bit [31:0] lanes;
    lanes = lane_mask(strb);
    return (old_value & ~lanes) | (data & lanes);
  endfunction

  function automatic longint sext(longint value, int width);
    longint shifted;
    shifted = value <<< (64 - width);
    return shifted >>> (64 - width);
  endfunction

  function automatic longint abs64(longint value);
    return value < 0 ? -value : value;
  endfunction

  function automatic void build_map(ref reg_entry_t map[$]);
    map.delete();
    map.push_back('{RegId, "ID", AccRo, '0, GnssBlockId});
    map.push_back('{RegCtrl, "CTRL", AccRw, 32'h0000_01FF, 32'h0});
    map.push_back('{RegStatus, "STATUS", AccRo, '0, 32'h0});
    map.push_back('{RegIrqRaw, "IRQ_RAW", AccW1c, IrqMask, 32'h0});
    map.push_back('{RegIrqEn, "IRQ_EN", AccRw, IrqMask, 32'h0});
    map.push_back('{RegIrqStatus, "IRQ_STATUS", AccRo, '0, 32'h0});
    map.push_back('{RegQerr, "QERR", AccWo, 32'h0F03_FFFF, 32'h0});
    map.push_back('{RegCmd, "CMD", AccWo, 32'h7, 32'h0});
    map.push_back('{RegTps, "TPS", AccRw, 32'hFFFF_FFFF, TpsReset});
    map.push_back('{RegPpsWidth, "PPS_WIDTH", AccRw, 32'hFFFF_FFFF, PpsWidthReset});
    map.push_back('{RegPulseCfg, "PULSE_CFG", AccRw, 32'h000F_FFFF,
                    (32'(LosSlotsReset) << LosSlotsLsb) | 32'(MinHighReset)});
    map.push_back('{RegWin, "WIN", AccRw, 32'hFFFF_FFFF, WinReset});
    map.push_back('{RegDelay, "DELAY", AccRw, 32'h00FF_FFFF, 32'h0});
    map.push_back('{RegTickRecip, "TICK_RECIP", AccRw, 32'h00FF_FFFF, 32'(TickRecipReset)});
    map.push_back('{RegKp, "KP", AccRw, 32'h3F03_FFFF, 32'h0});
    map.push_back('{RegKi, "KI", AccRw, 32'h3F03_FFFF, 32'h0});
    map.push_back('{RegKf, "KF", AccRw, 32'h3F03_FFFF, 32'h0});
    map.push_back('{RegLockThr, "LOCK_THR", AccRw, 32'h00FF_FFFF, 32'h0});
    map.push_back('{RegUnlockThr, "UNLOCK_THR", AccRw, 32'h00FF_FFFF, 32'h0});
    map.push_back('{RegCounts, "COUNTS", AccRw, 32'hFFFF_FFFF, 32'h0});
    map.push_back('{RegFreq, "FREQ", AccRw, 32'hFFFF_FFFF, 32'h0});
    map.push_back('{RegJamThr, "JAM_THR", AccRw, 32'hFFFF_FFFF, 32'h0});
    map.push_back('{RegYMaxLo, "Y_MAX_LO", AccRw, 32'hFFFF_FFFF, 32'h0});
    map.push_back('{RegYMaxHi, "Y_MAX_HI", AccRw, 32'h0000_7FFF, 32'h0});
    map.push_back('{RegYBiasLo, "Y_BIAS_LO", AccRw, 32'hFFFF_FFFF, 32'h0});
    map.push_back('{RegYBiasHi, "Y_BIAS_HI", AccRw, 32'h0000_FFFF, 32'h0});
    map.push_back('{RegLearn, "LEARN", AccRw, 32'h0000_0F1F, 32'(WExpReset)});
    map.push_back('{RegSlewRate, "SLEW_RATE", AccRw, 32'hFFFF_FFFF, 32'h0});
    map.push_back('{RegSlewTicks, "SLEW_TICKS", AccRw, 32'hFFFF_FFFF, 32'h0});
    map.push_back('{RegStepTicks, "STEP_TICKS", AccRw, 32'hFFFF_FFFF, 32'h0});
    map.push_back('{RegStepFine, "STEP_FINE", AccRw, 32'h0000_000F, 32'h0});
    map.push_back('{RegSecSet, "SEC_SET", AccWo, 32'hFFFF_FFFF, 32'h0});
    map.push_back('{RegTodTicks, "TOD_TICKS", AccRo, '0, 32'h0});
    map.push_back('{RegTodSec, "TOD_SEC", AccRo, '0, 32'h0});
    map.push_back('{RegTeLo, "TE_LO", AccRo, '0, 32'h0});
    map.push_back('{RegTeHi, "TE_HI", AccRo, '0, 32'h0});
    map.push_back('{RegTecLo, "TE_C_LO", AccRo, '0, 32'h0});
    map.push_back('{RegTecHi, "TE_C_HI", AccRo, '0, 32'h0});
    map.push_back('{RegYLo, "Y_LO", AccRo, '0, 32'h0});
    map.push_back('{RegYHi, "Y_HI", AccRo, '0, 32'h0});
    map.push_back('{RegILo, "I_LO", AccRo, '0, 32'h0});
    map.push_back('{RegIHi, "I_HI", AccRo, '0, 32'h0});
    map.push_back('{RegALo, "A_LO", AccLearn, 32'hFFFF_FFFF, 32'h0});
    map.push_back('{RegAHi, "A_HI", AccLearn, 32'hFFFF_FFFF, 32'h0});
    map.push_back('{RegDLo, "D_LO", AccLearn, 32'hFFFF_FFFF, 32'h0});
    map.push_back('{RegDHi, "D_HI", AccLearn, 32'hFFFF_FFFF, 32'h0});
    map.push_back('{RegWinCount, "WIN_COUNT", AccRo, '0, 32'h0});
    map.push_back('{RegSlot, "SLOT", AccRo, '0, 32'h0});
    map.push_back('{RegGlitchCnt, "GLITCH_CNT", AccCount, 32'h0000_FFFF, 32'h0});
    map.push_back('{RegDoubleCnt, "DOUBLE_CNT", AccCount, 32'h0000_FFFF, 32'h0});
    map.push_back('{RegOutlierCnt, "OUTLIER_CNT", AccCount, 32'h0000_FFFF, 32'h0});
    map.push_back('{RegOverwriteCnt, "OVERWRITE_CNT", AccCount, 32'h0000_FFFF, 32'h0});
    map.push_back('{RegSawMissCnt, "SAW_MISS_CNT", AccCount, 32'h0000_FFFF, 32'h0});
    map.push_back('{RegPulseCnt, "PULSE_CNT", AccCount, 32'h0000_FFFF, 32'h0});
    map.push_back('{RegEmptyCnt, "EMPTY_CNT", AccCount, 32'h0000_FFFF, 32'h0});
  endfunction

  // the classes are named for what they model, and the testbench sets and reads
  // their members through the handles
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */

  // time scale: {sec, ticks} and a 52-bit fraction, one update per tick
  class gnss_tod;
    longint tps;
    longint width;
    longint ticks;
    longint frac;
    longint sec;
    longint wraps;

    // increment as loaded, and as added in this tick's update and the next
    longint inc_prev;
    longint inc_now;
    longint inc_word;
    longint slew_word;

    longint slew_left;
    longint armed_length;
    bit slew_armed;
    bit slew_active;

    bit step_armed;
    bit step_pending;
    longint step_sixteenths;
    longint step_delay;
    bit sec_armed;
    longint sec_delay;
    longint sec_value;
    bit [31:0] sec_lanes;
    bit sec_loaded;

    longint pps_left;
    bit pps_rise;
    int pps_fine;

    // TPS and PPS_WIDTH as written, counted from the update at the end of the tick after the access phase
    longint tps_written;
    longint width_written;

    function new();
      reset_state();
    endfunction

    function void reset_state();
      tps = longint'(TpsReset);
      width = longint'(PpsWidthReset);
      tps_written = tps;
      width_written = width;
      ticks = 0;
      frac = 0;
      sec = 0;
      wraps = 0;
      inc_prev = 0;
      inc_now = 0;
      inc_word = 0;
      slew_word = 0;
      slew_left = 0;
      armed_length = 0;
      slew_armed = 0;
      slew_active = 0;
      step_armed = 0;
      step_pending = 0;
      step_sixteenths = 0;
      step_delay = 0;
      sec_armed = 0;
      sec_delay = 0;
      sec_value = 0;
      sec_lanes = 0;
      sec_loaded = 0;
      pps_left = 0;
      pps_rise = 0;
      pps_fine = 0;
    endfunction

    // the update at the end of the previous tick, giving the position shown in this one
    function void update();
      longint sum;
      bit wrapped;
      bit was_high;
      sum = frac + inc_prev;
      wrapped = 0;
      sec_loaded = 0;
      ticks += 1 + (sum >>> 52);
      frac = sum & FracMask;
      if (step_pending) begin
        frac += (step_sixteenths & 15) << 48;
        ticks += (step_sixteenths >>> 4) + (frac >>> 52);
        frac &= FracMask;
      end
      if (ticks >= tps) begin
        ticks -= tps;
        sec = (sec + 1) & 64'hFFFF_FFFF;
        wrapped = 1;
      end else if (ticks < 0) begin
        ticks += tps;
        sec = (sec - 1) & 64'hFFFF_FFFF;
      end
      // the strobed lanes are loaded, the others follow this update
      if (sec_armed && sec_delay == 0) begin
        sec_value = longint'((32'(sec_value) & sec_lanes) | (32'(sec) & ~sec_lanes));
        sec_loaded = sec_value != sec;
        sec = sec_value;
        sec_armed = 0;
      end
      // a wrap during a pulse restarts it without an edge, and a width of 0 ends it
      was_high = pps_left > 0;
      if (pps_left > 0) pps_left--;
      pps_rise = 0;
      if (wrapped && !step_pending) begin
        wraps++;
        pps_left = width;
        pps_fine = ticks >= 1 ? 0 : 15 - int'(frac >>> 48);
        pps_rise = !was_high && width > 0;
      end
      step_pending = 0;
      tps = tps_written;
      width = width_written;
      if (step_armed) begin
        if (step_delay == 0) begin
          step_pending = 1;
          step_armed = 0;
        end else step_delay--;
      end
      if (sec_armed) sec_delay--;
    endfunction

    // a routine's load tick
    function void load(longint word, longint slew);
      inc_word  = word;
      slew_word = slew;
      if (slew_armed) begin
        slew_armed  = 0;
        slew_active = armed_length > 0;
        slew_left   = armed_length;
      end
    endfunction

    function void end_of_tick();
      inc_prev = inc_now;
      inc_now  = slew_active ? slew_word : inc_word;
      if (slew_active) begin
        slew_left--;
        if (slew_left <= 0) slew_active = 0;
      end
    endfunction

    // a step in sixteenths, added in the update at the end of the tick delay ticks on
    function void arm_step(longint sixteenths, longint delay);
      step_armed = 1;
      step_sixteenths = sixteenths;
      step_delay = delay;
      if (delay < 0) begin
        step_armed = 0;
        step_pending = 1;
      end
    endfunction

    function void arm_sec(longint value, bit [3:0] strb, longint delay);
      sec_armed = 1;
      sec_value = value & 64'hFFFF_FFFF;
      sec_lanes = lane_mask(strb);
      sec_delay = delay;
    endfunction

    function longint phase();
      return ticks * 256 + (frac >>> 44);
    endfunction

    // position in phase units after a number of further updates with the increment held
    function longint predict_phase(longint updates);
      longint t;
      longint f;
      longint inc;
      t = ticks;
      f = frac;
      for (longint k = 0; k < updates; k++) begin
        inc = k == 0 ? inc_prev : inc_now;
        f += inc;
        t += 1 + (f >>> 52);
        f &= FracMask;
        if (t >= tps) t -= tps;
      end
      return t * 256 + (f >>> 44);
    endfunction

    function bit pps();
      return pps_left > 0;
    endfunction
  endclass

  // a qualified pulse as the front end sees it
  typedef struct {
    longint tick;
    longint te;
    longint slot;
    bit accepted;
    bit ignored;
    bit double_pulse;
    bit outlier;
    bit saw_miss;
    bit qerr_use;
    longint qerr;
  } pulse_rec_t;

  // front-end state as the registers show it
  typedef struct {
    longint te_read;
    longint slot_read;
    bit los;
    bit ref_valid;
    bit [31:0] qerr;
  } front_view_t;

  typedef enum {
    RoutinePulse,
    RoutineClose,
    RoutineLoad
  } routine_e;

  typedef struct {
    routine_e kind;
    longint tick;
    longint event_tick;
    longint grant;
    longint load;
    servo_op_e op;
    kfl_gnss_mode_e mode;
    longint te;
    longint slot;
    bit qerr_use;
    longint qerr;
    bit follows;
    bit filled;
  } routine_t;

  // servo state as the registers show it: a routine's results from its load tick, a change
  // between routines from the tick after the one it is made in
  typedef struct {
    kfl_gnss_mode_e mode;
    bit locked;
    longint y;
    longint a;
    longint d;
    longint win_count;
    bit learned;
    bit clamp;
  } servo_shown_t;

  // registers, pulse front end and the servo modes a control-plane test needs
  class gnss_ctl_model;
    latency_t lat;
    reg_entry_t map[$];
    int index[bit [11:0]];
    bit [31:0] rw[bit [11:0]];
    gnss_tod tod;

    // register file state
    bit [31:0] irq_raw;
    longint irq_due[NumIrq];
    longint a_value;
    longint d_value;
    bit [31:0] a_stage;
    bit [31:0] d_stage;
    longint win_count;
    bit learned;
    bit [31:0] a_hi_snap;
    bit [31:0] d_hi_snap;
    longint counters[NumCounters];
    longint count_due[$];
    int count_which[$];
    front_view_t views[$];
    bit [31:0] te_hi_snap;
    bit [31:0] tec_hi_snap;
    bit [31:0] tod_sec_snap;
    longint now;
    bit running;

    // front end
    bit level_prev;
    bit pol_prev;
    longint high_run;
    bit qualified_level;
    longint stamp;
    longint last_closed;
    longint front_tps;
    bit slot_seen;
    bit slot_filled;
    bit prev_filled;
    longint empty_run;
    bit los;
    bit ref_valid;
    longint ref_te;
    bit qerr_fresh;
    longint qerr_err;
    longint qerr_tag;
    longint te_read;
    longint slot_read;
    pulse_rec_t pulses[$];
    longint closes[$];
    longint close_ticks[$];
    longint qerr_queue_tick[$];
    longint qerr_queue_word[$];
    bit [31:0] qerr_shown;
    longint qerr_write_tick;
    longint qerr_shown_due[$];
    bit [31:0] qerr_shown_word[$];
    longint qerr_consume_due[$];
    longint qerr_consume_tick[$];

    // servo modes
    kfl_gnss_mode_e mode;
    bit locked;
    bit has_prev;
    longint te_c_prev;
    longint freq_count;
    longint lock_run;
    longint unlock_run;
    longint outlier_run;
    longint reacq_run;
    bit after_jam;
    longint te_c_read;
    longint y;
    routine_t routines[$];
    bit job_running;
    routine_t job;
    bit [31:0] job_settings[bit [11:0]];
    bit load_due;
    longint change_count;
    longint limit_holds;
    longint changes_made;
    bit trace;
    routine_t done[$];
    string alarms[$];
    servo_shown_t shown;
    bit busy_history[3];
    longint busy_compared[2];
    longint holdover_entries;
    bit pending_a;
    longint pending_a_value;
    bit pending_d;
    longint pending_d_value;
    longint commit_tick[$];
    bit commit_a[$];
    longint commit_value[$];
    routine_t lost[$];
    longint integrator;
    wide_t prediction;
    bit have_window;
    longint learn_slots;
    wide_t learn_sum;
    bit slope_chain;
    bit learn_cut;
    bit clamp_flag;
    bit [31:0] y_hi_snap;
    bit slew_shown;
    longint slew_cmd_due;
    bit slew_cmd_start;
    longint slew_cmd_length;
    longint outlier_due[$];
    longint jump_due;
    longint jams[$];
    longint loads;
    longint jam_ticks[$];
    longint pulse_done_ticks[$];

    function new();
      lat = LatencyDefault;
      tod = new();
      build_map(map);
      foreach (map[i]) index[map[i].addr] = i;
      reset();
    endfunction

    // internal reset, including every unit
    function void reset();
      foreach (map[i]) if (map[i].access inside {AccRw, AccLearn}) rw[map[i].addr] = map[i].reset;
      irq_raw = 0;
      foreach (irq_due[b]) irq_due[b] = -1;
      a_value = 0;
      d_value = 0;
      a_stage = 0;
      d_stage = 0;
      win_count = 0;
      learned = 0;
      a_hi_snap = 0;
      d_hi_snap = 0;
      foreach (counters[c]) counters[c] = 0;
      count_due.delete();
      count_which.delete();
      views.delete();
      te_hi_snap = 0;
      tec_hi_snap = 0;
      tod_sec_snap = 0;
      tod.reset_state();
      level_prev = 0;
      pol_prev = 0;
      high_run = 0;
      qualified_level = 0;
      stamp = 0;
      last_closed = 64'hFFFF_FFFF;
      front_tps = longint'(TpsReset);
      slot_seen = 0;
      slot_filled = 0;
      prev_filled = 0;
      empty_run = 0;
      los = 0;
      ref_valid = 0;
      ref_te = 0;
      qerr_fresh = 0;
      qerr_err = 0;
      qerr_tag = 0;
      te_read = 0;
      slot_read = 0;
      qerr_queue_tick.delete();
      qerr_queue_word.delete();
      qerr_shown = 0;
      qerr_write_tick = -1000;
      qerr_shown_due.delete();
      qerr_shown_word.delete();
      qerr_consume_due.delete();
      qerr_consume_tick.delete();
      mode = GM_OFF;
      locked = 0;
      has_prev = 0;
      te_c_prev = 0;
      freq_count = 0;
      lock_run = 0;
      unlock_run = 0;
      outlier_run = 0;
      reacq_run = 0;
      after_jam = 0;
      te_c_read = 0;
      y = 0;
      routines.delete();
      job_running = 0;
      job_settings.delete();
      load_due = 0;
      change_count = 0;
      pending_a = 0;
      pending_a_value = 0;
      pending_d = 0;
      pending_d_value = 0;
      commit_tick.delete();
      commit_a.delete();
      commit_value.delete();
      integrator = 0;
      prediction = 0;
      have_window = 0;
      learn_slots = 0;
      learn_sum = 0;
      slope_chain = 0;
      learn_cut = 0;
      clamp_flag = 0;
      y_hi_snap = 0;
      slew_shown = 0;
      slew_cmd_due = -1;
      slew_cmd_start = 0;
      slew_cmd_length = 0;
      outlier_due.delete();
      jump_due = -1;
      take_shown();
      take_busy(1);
    endfunction

    function void take_shown();
      shown = '{mode: mode, locked: locked, y: y, a: a_value, d: d_value, win_count: win_count, learned: learned,
                clamp: clamp_flag};
    endfunction

    // BUSY has no tick of its own in the specification, so it is compared only where the servo's state has
    // held for three ticks and no event arrives in this tick or the next
    function void take_busy(bit clear);
      busy_history[0] = busy_history[1];
      busy_history[1] = busy_history[2];
      busy_history[2] = !clear && (job_running || event_waits() || load_due);
      if (clear) busy_history = '{0, 0, 0};
    endfunction

    function bit busy_known();
      if (busy_history[0] != busy_history[2] || busy_history[1] != busy_history[2]) return 0;
      foreach (routines[k]) if (routines[k].event_tick >= now && routines[k].event_tick <= now + 1) return 0;
      return 1;
    endfunction

    // settings
    function bit ctrl(int bit_index);
      return rw[RegCtrl][bit_index];
    endfunction

    function longint tps();
      return longint'(rw[RegTps]);
    endfunction

    function longint min_high();
      longint value;
      value = longint'(rw[RegPulseCfg][MinHighW-1:0]);
      return value == 0 ? 1 : value;
    endfunction

    function longint los_slots();
      return longint'(rw[RegPulseCfg][LosSlotsLsb+:LosW]);
    endfunction

    function longint win();
      return longint'(rw[RegWin]);
    endfunction

    function longint delay();
      return sext(longint'(rw[RegDelay]), DelayW);
    endfunction

    function longint tick_recip();
      return longint'(rw[RegTickRecip][RecipW-1:0]);
    endfunction

    function longint count_field(bit [11:0] addr, int lsb);
      return longint'(rw[addr][lsb+:CntW]);
    endfunction

    function longint y_bias();
      return sext((longint'(rw[RegYBiasHi][15:0]) << 32) | longint'(rw[RegYBiasLo]), YW);
    endfunction

    function bit digital();
      return !ctrl(CtrlSteer);
    endfunction

    // STATUS.LEARNING and the servo being off, as the register file sees them in this tick
    function bit learning();
      return shown.mode == GM_TRACK && shown.locked && ctrl(CtrlLearnEn) && !view().los && ctrl(CtrlGnssOk);
    endfunction

    function bit servo_off();
      return shown.mode == GM_OFF && !ctrl(CtrlEn);
    endfunction

    // STATUS.SLEW_ACTIVE as the time scale's register shows it in this tick
    function bit slew_busy();
      return slew_shown;
    endfunction

    function void slew_commands();
      if (slew_cmd_due >= 0 && slew_cmd_due <= now) begin
        if (slew_cmd_start) begin
          tod.slew_armed = 1;
          tod.armed_length = slew_cmd_length;
        end else begin
          tod.slew_armed = 0;
          tod.slew_active = 0;
        end
        slew_cmd_due = -1;
      end
    endfunction

    // an event sets its bit in a later tick, as the units and the register file pass it on
    function void raise(int irq);
      longint due;
      due = now + ((irq == IrqLos || irq == IrqSawMiss) ? lat.front_event + lat.front_irq : lat.servo_irq);
      if (irq_due[irq] < 0 || due < irq_due[irq]) irq_due[irq] = due;
    endfunction

    function void apply_raises();
      for (int b = 0; b < NumIrq; b++) begin
        if (irq_due[b] >= 0 && irq_due[b] <= now) begin
          irq_raw[b] = 1;
          irq_due[b] = -1;
        end
      end
    endfunction

    // a counter reads its event from the tick after the front end shows it
    function void count(int counter);
      count_due.push_back(now + lat.front_event + 1);
      count_which.push_back(counter);
    endfunction

    function void apply_counts();
      while (count_due.size() > 0 && count_due[0] <= now) begin
        if (counters[count_which[0]] < 64'hFFFF) counters[count_which[0]]++;
        void'(count_due.pop_front());
        void'(count_which.pop_front());
      end
    endfunction

    function void push_view();
      front_view_t snapshot;
      snapshot = '{te_read: te_read, slot_read: slot_read, los: los, ref_valid: ref_valid, qerr: qerr_word()};
      views.push_back(snapshot);
      while (longint'(views.size()) > lat.front_event + 1) void'(views.pop_front());
    endfunction

    function front_view_t view();
      if (views.size() == 0) push_view();
      return views[0];
    endfunction

    // stamp rule: position in the detection tick less one tick and a half
    function longint te_of_stamp(longint position);
      longint s;
      s = position - 384;
      if (s < 0) s += tps() * 256;
      if (s >= tps() * 128) s -= tps() * 256;
      return s;
    endfunction

    function longint corr_of(longint qerr);
      return (qerr * tick_recip() + (longint'(1) <<< 23)) >>> 24;
    endfunction

    function longint te_c_of(longint te, bit qerr_use, longint qerr);
      longint corr;
      corr = qerr_use ? corr_of(qerr) : 0;
      return ctrl(CtrlSawSign) ? te + corr - delay() : te - corr - delay();
    endfunction

    // one tick of the front end, after the time scale shows this tick's position
    function void front_tick(bit level_in);
      bit level;
      pulse_rec_t rec;
      routine_t routine;
      longint slot_open;
      bit [3:0] tag;
      bit closing;
      longint close_slot;
      longint half;

      // slot close, with the TPS of the update that gave this position
      half = front_tps / 2;
      if (tod.sec_loaded || tod.ticks >= front_tps) last_closed = tod.ticks < half ? tod.sec - 1 : tod.sec;
      last_closed &= 64'hFFFF_FFFF;
      closing = 0;
      if (tod.ticks >= half && $signed(32'(tod.sec - last_closed)) > 0) begin
        closing = 1;
        close_slot = tod.sec;
      end else if (tod.ticks < half && $signed(32'(tod.sec - 1 - last_closed)) > 0) begin
        // a step from below TPS/2 across the end of the second passes a whole slot
        closing = 1;
        close_slot = tod.sec - 1;
      end
      if (closing) begin
        last_closed = close_slot & 64'hFFFF_FFFF;
        closes.push_back(last_closed);
        close_ticks.push_back(now);
        routine = blank_routine(RoutineClose);
        routine.slot = last_closed;
        routine.filled = slot_filled;
        queue_event(routine);
        if (!slot_filled) begin
          count(CntEmpty);
          empty_run++;
          if (!los && empty_run >= los_slots()) begin
            los = 1;
            ref_valid = 0;
            raise(IrqLos);
          end
          if (mode == GM_HOLDOVER) reacq_run = 0;
        end
        prev_filled = slot_filled;
        slot_seen = 0;
        slot_filled = 0;
      end

      // synchronized and polarity-corrected level
      level = level_in ^ ctrl(CtrlPol);
      if (ctrl(CtrlPol) != pol_prev) begin
        pol_prev = ctrl(CtrlPol);
        level_prev = level;
        qualified_level = 1;
      end
      if (level && !level_prev) begin
        stamp = tod.phase();
        high_run = 0;
        qualified_level = 0;
      end
      if (level) high_run++;
      if (!level && level_prev && !qualified_level) count(CntGlitch);
      level_prev = level;

      // qualification and the checks in order
      if (level && !qualified_level && high_run >= min_high()) begin
        qualified_level = 1;
        slot_open = (last_closed + 1) & 64'hFFFF_FFFF;
        rec = '{tick: now, te: te_of_stamp(stamp), slot: slot_open, default: 0};
        tag = 4'(slot_open);
        if (!ctrl(CtrlGnssOk)) begin
          rec.ignored = 1;
        end else begin
          te_read = rec.te;
          slot_read = slot_open;
          if (slot_seen) begin
            rec.double_pulse = 1;
            count(CntDouble);
          end else begin
            slot_seen = 1;
            if ((mode == GM_TRACK || mode == GM_HOLDOVER) && ref_valid && abs64(rec.te - ref_te) > win()) begin
              rec.outlier = 1;
              count(CntOutlier);
              outlier_due.push_back(now + lat.front_event);
            end else begin
              if (qerr_fresh && qerr_tag == longint'(tag)) begin
                rec.qerr_use = 1;
                rec.qerr = qerr_err;
                qerr_fresh = 0;
                qerr_consume_due.push_back(now + lat.front_event);
                qerr_consume_tick.push_back(now);
              end else begin
                rec.saw_miss = 1;
                count(CntSawMiss);
                raise(IrqSawMiss);
              end
              if (!rec.saw_miss || !ctrl(CtrlSawReq)) begin
                rec.accepted = 1;
                ref_te = rec.te;
                ref_valid = 1;
                slot_filled = 1;
                los = 0;
                empty_run = 0;
                count(CntPulses);
                if (mode == GM_TRACK) outlier_run = 0;
                routine = blank_routine(RoutinePulse);
                routine.te = rec.te;
                routine.slot = slot_open;
                routine.qerr_use = rec.qerr_use;
                routine.qerr = rec.qerr;
                routine.follows = prev_filled;
                queue_event(routine);
              end
            end
          end
        end
        pulses.push_back(rec);
      end

      // QERR writes that reach the front end in this tick act after the checks
      while (qerr_queue_tick.size() > 0 && qerr_queue_tick[0] <= now) begin
        qerr_write(32'(qerr_queue_word[0]));
        void'(qerr_queue_tick.pop_front());
        void'(qerr_queue_word.pop_front());
      end
      front_tps = tps();
    endfunction

    function void qerr_write(bit [31:0] word);
      if (qerr_fresh) count(CntOverwrite);
      qerr_fresh = 1;
      qerr_err = sext(longint'(word[QerrW-1:0]), QerrW);
      qerr_tag = longint'(word[QerrTagLsb+:QTagW]);
      qerr_write_tick = now;
      qerr_shown_due.push_back(now + 1);
      qerr_shown_word.push_back(qerr_word());
    endfunction

    // a consumption shows with the frame lag, unless a write came in its frame or later
    function void show_qerr();
      while (qerr_shown_due.size() > 0 && qerr_shown_due[0] <= now) begin
        qerr_shown = qerr_shown_word.pop_front();
        void'(qerr_shown_due.pop_front());
      end
      while (qerr_consume_due.size() > 0 && qerr_consume_due[0] <= now) begin
        if (qerr_write_tick < qerr_consume_tick[0]) qerr_shown[QerrFreshBit] = 0;
        void'(qerr_consume_due.pop_front());
        void'(qerr_consume_tick.pop_front());
      end
    endfunction

    // servo modes, as far as the front end and the interrupts show them
    function void servo_outlier();
      if (mode == GM_TRACK) begin
        outlier_run++;
        if (outlier_run >= count_field(RegCounts, OutlierCntLsb)) begin
          outlier_run = 0;
          jump_due = now + 1;
        end
      end else if (mode == GM_HOLDOVER) begin
        reacq_run = 0;
      end
    endfunction

    function longint jam_of(longint te_c);
      longint j;
      longint limit;
      j = -((te_c + 8) >>> 4);
      limit = tps() * 8 - 1;
      if (j > limit) j = limit;
      if (j < -limit) j = -limit;
      return j;
    endfunction

    function void do_jam(longint te_c);
      longint j;
      j = jam_of(te_c);
      jams.push_back(j);
      jam_ticks.push_back(now);
      tod.arm_step(j, -1);
      if (ref_valid) ref_te += j * 16;
      raise(IrqJam);
      after_jam = 1;
    endfunction

    function void lock_count(longint te_c);
      if (!locked) begin
        if (abs64(te_c) <= longint'(rw[RegLockThr][ThrW-1:0])) lock_run++;
        else lock_run = 0;
        if (lock_run > 0 && lock_run >= count_field(RegCounts, 0)) begin
          locked = 1;
          lock_run = 0;
          unlock_run = 0;
          raise(IrqLock);
        end
      end else begin
        if (abs64(te_c) > longint'(rw[RegUnlockThr][ThrW-1:0])) unlock_run++;
        else unlock_run = 0;
        if (unlock_run > 0 && unlock_run >= count_field(RegCounts, UnlockCntLsb)) begin
          locked = 0;
          unlock_run = 0;
          lock_run = 0;
          raise(IrqUnlock);
        end
      end
    endfunction

    function longint y_max();
      return (longint'(rw[RegYMaxHi][14:0]) << 32) | longint'(rw[RegYMaxLo]);
    endfunction

    function longint sat_y(longint value);
      if (value > y_max()) return y_max();
      if (value < -y_max()) return -y_max();
      return value;
    endfunction

    // sat48((K x) >>> k) with the gain's signed shift
    function longint gain_term(bit [11:0] addr, longint x);
      longint product;
      longint k;
      product = longint'(rw[addr][17:0]) * x;
      k = sext(longint'(rw[addr][GainShiftLsb+:KShiftW]), KShiftW);
      product = k >= 0 ? product >>> k : product <<< -k;
      if (product > (longint'(1) <<< 47) - 1) return (longint'(1) <<< 47) - 1;
      if (product < -(longint'(1) <<< 47)) return -(longint'(1) <<< 47);
      return product;
    endfunction

    function longint clamp24(longint value);
      if (value > (longint'(1) <<< 23) - 1) return (longint'(1) <<< 23) - 1;
      if (value < -(longint'(1) <<< 23)) return -(longint'(1) <<< 23);
      return value;
    endfunction

    function void pulse_routine(routine_t routine);
      longint te_c;
      longint d;
      longint e;
      longint term_i;
      bit jam_en;
      bit hold;
      te_c = te_c_of(routine.te, routine.qerr_use, routine.qerr);
      te_c_read = te_c;
      clamp_flag = clamp24(te_c) != te_c;
      jam_en = ctrl(CtrlJamEn);
      pulse_done_ticks.push_back(now);
      raise(IrqPulse);
      case (mode)
        GM_OFF: y = y_bias();
        GM_ACQUIRE: begin
          if (after_jam) begin
            after_jam = 0;
          end else begin
            if (routine.follows && has_prev) begin
              d = te_c - te_c_prev;
              if (abs64(d) > longint'(rw[RegFreq][ThrW-1:0])) begin
                integrator = sat_y(integrator - gain_term(RegKf, clamp24(d)));
                freq_count = 0;
              end else freq_count++;
            end
            y = integrator;
          end
          te_c_prev = te_c;
          has_prev = 1;
          if (freq_count > 0 && freq_count >= longint'(rw[RegFreq][FreqCntLsb+:CntW])) begin
            freq_count = 0;
            if (jam_en && abs64(te_c) > longint'(rw[RegJamThr])) do_jam(te_c);
            mode = GM_TRACK;
            lock_run = 0;
            unlock_run = 0;
            outlier_run = 0;
          end
        end
        GM_TRACK: begin
          if (after_jam) after_jam = 0;
          else begin
            e = clamp24(te_c);
            term_i = gain_term(RegKi, e);
            hold = e != te_c || (y >= y_max() && term_i < 0) || (y <= -y_max() && term_i > 0);
            if (!hold) integrator = sat_y(integrator - term_i);
            y = sat_y(integrator - gain_term(RegKp, e));
            lock_count(te_c);
          end
        end
        GM_HOLDOVER: begin
          reacq_run++;
          if (reacq_run >= count_field(RegCounts, ReacqCntLsb)) begin
            reacq_run = 0;
            raise(IrqRecover);
            if (jam_en && abs64(te_c) > longint'(rw[RegJamThr])) do_jam(te_c);
            mode = GM_TRACK;
            integrator = y;
            lock_run = 0;
            unlock_run = 0;
            outlier_run = 0;
          end
        end
        default: ;
      endcase
    endfunction

    function wide_t sat_wide(wide_t value, int width);
      if (value > (wide_t'(1) <<< (width - 1)) - 1) return (wide_t'(1) <<< (width - 1)) - 1;
      if (value < -(wide_t'(1) <<< (width - 1))) return -(wide_t'(1) <<< (width - 1));
      return value;
    endfunction

    function void advance_prediction();
      prediction = sat_wide(prediction + wide_t'(d_value), 64);
    endfunction

    // the close that ends a learning window, with the settings of its grant tick
    function void end_window();
      int w;
      wide_t a_new;
      wide_t d_new;
      w = int'(rw[RegLearn][WExpW-1:0]);
      learn_sum += wide_t'(integrator);
      a_new = sat_wide(learn_sum >>> w, YW);
      if (slope_chain) begin
        d_new = sat_wide((a_new - wide_t'(a_value)) <<< (16 - w), DriftW);
        if (!learned) begin
          d_value = longint'(d_new);
          learned = 1;
          raise(IrqLearned);
        end else begin
          d_value = longint'(sat_wide(wide_t'(d_value) + ((d_new - wide_t'(d_value)) >>> rw[RegLearn][11:8]), DriftW));
        end
      end
      a_value = longint'(a_new);
      prediction = sat_wide((a_new <<< 16) + (wide_t'(d_value) <<< (w - 1)), 64);
      if (win_count < 64'hFFFF) win_count++;
      have_window = 1;
      learn_sum = 0;
      learn_slots = 0;
      slope_chain = 1;
    endfunction

    // a close routine, or the load queued by the change to OFF
    function void close_routine(routine_t routine);
      wide_t rounded;
      case (routine.op)
        OpLoad: if (mode == GM_OFF) y = y_bias();
        OpAdvance: advance_prediction();
        OpLearn: begin
          learn_sum += wide_t'(integrator);
          learn_slots++;
          advance_prediction();
        end
        OpWindow: end_window();
        OpHold: begin
          advance_prediction();
          rounded = (prediction + (wide_t'(1) <<< 15)) >>> 16;
          if (rounded > wide_t'(y_max())) rounded = wide_t'(y_max());
          if (rounded < -wide_t'(y_max())) rounded = -wide_t'(y_max());
          y = longint'(rounded);
          integrator = y;
        end
        default: ;
      endcase

      // a routine that learning stopped under drops its sum and count and keeps the rest
      if (learn_cut && routine.op inside {OpLearn, OpWindow}) begin
        learn_sum = 0;
        learn_slots = 0;
        slope_chain = 0;
      end
    endfunction

    function bit servo_learning();
      return mode == GM_TRACK && locked && ctrl(CtrlLearnEn) && !view().los && ctrl(CtrlGnssOk);
    endfunction

    function servo_op_e op_of(routine_t routine);
      if (routine.kind == RoutineLoad) return OpLoad;
      if (routine.kind == RoutinePulse) begin
        if (mode == GM_ACQUIRE && !after_jam) return OpAcq;
        if (mode == GM_TRACK && !after_jam) return OpTrack;
        return OpMeas;
      end
      case (mode)
        GM_OFF: return OpLoad;
        GM_HOLDOVER: return OpHold;
        GM_TRACK: begin
          if (!servo_learning()) return OpAdvance;
          return learn_slots + 1 >= (longint'(1) << rw[RegLearn][WExpW-1:0]) ? OpWindow : OpLearn;
        end
        default: return OpAdvance;
      endcase
    endfunction

    function routine_t blank_routine(routine_e kind);
      routine_t routine;
      routine.kind = kind;
      routine.tick = now;
      routine.event_tick = kind == RoutineLoad ? -1 : now + lat.front_event;
      routine.grant = -1;
      routine.load = -1;
      routine.op = OpLoad;
      routine.mode = GM_OFF;
      routine.te = 0;
      routine.slot = 0;
      routine.qerr_use = 0;
      routine.qerr = 0;
      routine.follows = 0;
      routine.filled = 0;
      return routine;
    endfunction

    function void queue_event(routine_t routine);
      routines.push_back(routine);
    endfunction

    // the pulse queue holds two and the close queue one. A third pulse is dropped, which cannot happen
    // while closes are far apart, so the model also raises an alarm
    function void queue_depth();
      int pulses_in;
      int closes_in;
      pulses_in = 0;
      closes_in = 0;
      for (int k = 0; k < routines.size(); k++) begin
        if (routines[k].event_tick <= now && routines[k].kind == RoutinePulse) begin
          if (pulses_in == PulseQueueDepth) begin
            lost.push_back(routines[k]);
            alarms.push_back($sformatf("testbench: the pulse of event tick %0d finds the pulse queue full",
                                       routines[k].event_tick));
            routines.delete(k);
            k--;
            continue;
          end
          pulses_in++;
        end
        if (routines[k].event_tick <= now && routines[k].kind == RoutineClose) closes_in++;
      end
      if (closes_in > 1) alarms.push_back($sformatf("%0d close events in the one-deep queue", closes_in));
    endfunction

    // an event waits from the tick after its event tick until its grant
    function bit event_waits();
      foreach (routines[k]) if (routines[k].event_tick < now) return 1;
      return 0;
    endfunction

    function bit busy();
      return routines.size() > 0 || job_running || load_due;
    endfunction

    function change_e due_change();
      if (!ctrl(CtrlEn) && mode != GM_OFF) return ChangeOff;
      if (ctrl(CtrlEn) && mode == GM_OFF) return ChangeAcquire;
      if (pending_a || pending_d) return ChangeLearned;
      if (jump_due >= 0 && now >= jump_due && mode == GM_TRACK) return ChangeJump;
      if (mode == GM_TRACK && locked && ctrl(CtrlHoldEn) && (view().los || !ctrl(CtrlGnssOk))) return ChangeHoldover;
      return ChangeNone;
    endfunction

    function void make_change(change_e change);
      case (change)
        ChangeOff: begin
          mode = GM_OFF;
          locked = 0;
          lock_run = 0;
          unlock_run = 0;
          outlier_run = 0;
          reacq_run = 0;
          freq_count = 0;
          has_prev = 0;
          after_jam = 0;
          jump_due = -1;
          load_due = 1;
          y = y_bias();
        end
        ChangeAcquire: begin
          mode = GM_ACQUIRE;
          integrator = y_bias();
          y = integrator;
          has_prev = 0;
          freq_count = 0;
          lock_run = 0;
          unlock_run = 0;
          outlier_run = 0;
          after_jam = 0;
        end
        ChangeLearned: begin
          if (pending_a) begin
            a_value = pending_a_value;
            prediction = wide_t'(a_value) <<< 16;
            have_window = 1;
            slope_chain = 0;
            if (win_count < 64'hFFFF) win_count++;
          end
          if (pending_d) begin
            d_value = pending_d_value;
            learned = 1;
          end
          pending_a = 0;
          pending_d = 0;
        end
        ChangeJump: begin
          jump_due = -1;
          raise_change(IrqPhaseJump);
          if (locked) raise_change(IrqUnlock);
          locked = 0;
          lock_run = 0;
          unlock_run = 0;
          outlier_run = 0;
          mode = GM_ACQUIRE;
          has_prev = 0;
          freq_count = 0;
        end
        ChangeHoldover: begin
          mode = GM_HOLDOVER;
          reacq_run = 0;
          outlier_run = 0;
          if (!have_window) prediction = wide_t'(integrator) <<< 16;
          raise_change(IrqHoldover);
          holdover_entries++;
        end
        default: ;
      endcase
    endfunction

    function void grant(int index);
      if (index < 0) job = blank_routine(RoutineLoad);
      else begin
        job = routines[index];
        routines.delete(index);
      end
      job.grant = now;
      job.mode = mode;
      learn_cut = 0;
      job.op = op_of(job);
      job.load = now + grant_to_load(job.op);
      job_settings = rw;
      job_running = 1;
      load_due = 0;
      if (trace) $display("servo %0d: grant %s %s, event tick %0d, load tick %0d", now, job.kind.name(), job.op.name(),
                          job.event_tick, job.load);
    endfunction

    // an idle tick makes one change or grants one routine
    function void servo_idle();
      int pulse_at;
      int close_at;
      bit waiting;
      change_e change;
      pulse_at = -1;
      close_at = -1;
      foreach (routines[k]) begin
        if (routines[k].event_tick < now) begin
          if (routines[k].kind == RoutinePulse && pulse_at < 0) pulse_at = k;
          if (routines[k].kind == RoutineClose && close_at < 0) close_at = k;
        end
      end
      waiting = pulse_at >= 0 || close_at >= 0;
      if (jump_due >= 0 && now >= jump_due && mode != GM_TRACK) jump_due = -1;

      change = due_change();
      if (change != ChangeNone) begin
        if (!waiting || change_count < MaxChanges) begin
          make_change(change);
          changes_made++;
          if (waiting) change_count++;
          if (trace) $display("servo %0d: change %s, %0d made with an event waiting", now, change.name(), change_count);
          return;
        end
        limit_holds++;
      end

      // the close goes first unless a pulse that arrived before it waits
      if (close_at >= 0 && !(pulse_at >= 0 && routines[pulse_at].event_tick < routines[close_at].event_tick))
        grant(close_at);
      else if (pulse_at >= 0) grant(pulse_at);
      else if (load_due) grant(-1);
    endfunction

    // a change between routines shows in STATUS from the next tick and in IRQ_RAW one tick later
    function void raise_change(int irq);
      irq_due[irq] = now + 2;
    endfunction

    function void outlier_arrivals();
      while (outlier_due.size() > 0 && outlier_due[0] <= now) begin
        servo_outlier();
        void'(outlier_due.pop_front());
      end
    endfunction

    // the load tick of the running routine
    function void finish_job(longint word, output string problem);
      bit [31:0] live[bit [11:0]];
      longint inc;
      problem = "";
      loads++;
      live = rw;
      rw = job_settings;
      if (job.kind == RoutinePulse) pulse_routine(job);
      else close_routine(job);
      if (word != y)
        problem = $sformatf("freq_word_o 0x%012h at the load of the %s routine (%s, event tick %0d), model 0x%012h",
                            48'(word), job.kind.name(), job.op.name(), job.event_tick, 48'(y));
      inc = digital() ? y : 0;
      tod.load(inc, inc + sext(longint'(rw[RegSlewRate]), SlewW));
      rw = live;
      done.push_back(job);
      job_running = 0;
    endfunction

    function void servo_tick(bit load, longint word, output string problem);
      bit ends;
      problem = "";

      // a commit replaces a waiting commit of the same value only
      while (commit_tick.size() > 0 && commit_tick[0] <= now) begin
        if (commit_a[0]) begin
          pending_a = 1;
          pending_a_value = commit_value[0];
        end else begin
          pending_d = 1;
          pending_d_value = commit_value[0];
        end
        void'(commit_a.pop_front());
        void'(commit_value.pop_front());
        void'(commit_tick.pop_front());
      end

      // a tick without learning cuts the window and the slope chain
      if (!servo_learning()) begin
        learn_slots = 0;
        learn_sum = 0;
        slope_chain = 0;
        learn_cut = 1;
      end
      ends = job_running && job.load == now;
      if (ends) finish_job(word, problem);
      if (load && !ends) problem = "freq_load_o high where the model ends no routine";
      if (!load && ends)
        problem = $sformatf("freq_load_o low where the model ends the %s routine (%s, event tick %0d, grant %0d)",
                            job.kind.name(), job.op.name(), job.event_tick, job.grant);
    endfunction

    function void tick(longint tick_number, bit level_in, bit load, longint word, output string problem);
      now = tick_number;
      problem = "";
      if (!running) return;
      apply_counts();
      show_qerr();
      slew_shown = tod.slew_armed || tod.slew_active;
      tod.update();
      front_tick(level_in);
      push_view();
      servo_tick(load, word, problem);
      slew_commands();
      outlier_arrivals();
      if (!event_waits()) change_count = 0;
      take_shown();
      take_busy(0);
      if (!job_running) servo_idle();
      queue_depth();
      apply_raises();
    endfunction

    function void release_reset(longint tick_number);
      now = tick_number;
      reset();
      running = 1;
    endfunction

    function access_e access(bit [11:0] addr);
      if (addr[1:0] != 2'b00 || !index.exists(addr)) return AccUnmapped;
      return map[index[addr]].access;
    endfunction

    function string name(bit [11:0] addr);
      if (!index.exists(addr)) return $sformatf("0x%03h", addr);
      return map[index[addr]].name;
    endfunction

    // refusal rules of the register section
    function bit refused(bit is_write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      access_e kind;
      bit [31:0] merged;
      kind = access(addr);
      if (kind == AccUnmapped) return 1;
      if (!is_write) return 0;
      if (kind == AccRo) return 1;
      merged = kind == AccRw ? merge_lanes(rw[addr], data, strb) & map[index[addr]].mask : data;
      case (addr)
        RegCtrl: begin
          if (!servo_off() && merged[CtrlSteer] != rw[RegCtrl][CtrlSteer]) return 1;
          if (merged[CtrlEn] && slew_busy()) return 1;
        end
        RegTps: if (merged < MinTps || !servo_off()) return 1;
        RegCmd, RegSecSet: if (!servo_off()) return 1;
        RegALo, RegAHi, RegDLo, RegDHi: if (learning()) return 1;
        RegKp, RegKi, RegKf: if ($signed(merged[GainShiftLsb+:KShiftW]) < -16) return 1;
        RegLearn: if (merged[WExpW-1:0] < 2 || merged[WExpW-1:0] > 16) return 1;
        RegPulseCfg: if (merged[LosSlotsLsb+:LosW] == 0) return 1;
        default: ;
      endcase
      return 0;
    endfunction

    // write effects at the end of the access phase
    function void write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      access_e kind;
      bit [31:0] merged;
      kind = access(addr);
      case (kind)
        AccRw: begin
          merged = merge_lanes(rw[addr], data, strb) & map[index[addr]].mask;
          rw[addr] = merged;
          if (addr == RegTps) tod.tps_written = longint'(merged);
          if (addr == RegPpsWidth) tod.width_written = longint'(merged);
        end
        AccLearn: begin
          // a write without strobes neither stages nor commits
          if (strb != 0) case (addr)
            RegALo: a_stage = merge_lanes(32'(shown.a), data, strb);
            RegDLo: d_stage = merge_lanes(32'(shown.d), data, strb);
            // the register file shows the commit in a + 1 and the servo holds it from a + 2
            RegAHi: begin
              merged = merge_lanes(32'(shown.a >>> 32), data, strb);
              commit_tick.push_back(now + 2);
              commit_a.push_back(1);
              commit_value.push_back(sext((longint'(merged[15:0]) << 32) | longint'(a_stage), YW));
            end
            RegDHi: begin
              merged = merge_lanes(32'(shown.d >>> 32), data, strb);
              commit_tick.push_back(now + 2);
              commit_a.push_back(0);
              commit_value.push_back(sext((longint'(merged[15:0]) << 32) | longint'(d_stage), DriftW));
            end
            default: ;
          endcase
        end
        AccW1c: begin
          for (int b = 0; b < NumIrq; b++) begin
            if (data[b] && strb[b/8]) begin
              irq_raw[b] = 0;
              if (irq_due[b] == now + 1) begin
                if (lat.event_wins) irq_raw[b] = 1;
                irq_due[b] = -1;
              end
            end
          end
        end
        AccCount: counters[(addr - RegGlitchCnt) / 4] = 0;
        AccWo: begin
          // a write without strobes has no effect
          if (strb != 0) begin
            if (addr == RegQerr) begin
              merged = merge_lanes(qerr_word(), data, strb);
              if (lat.qerr_write == 0) qerr_write(merged);
              else begin
                qerr_queue_tick.push_back(now + lat.qerr_write);
                qerr_queue_word.push_back(longint'(merged));
              end
            end else if (addr == RegCmd && strb[0]) begin
              // the time scale takes slew commands in the tick after the access phase
              if (data[CmdSlewStop]) begin
                slew_cmd_due = now + 1;
                slew_cmd_start = 0;
              end else if (data[CmdSlewStart]) begin
                slew_cmd_due = now + 1;
                slew_cmd_start = 1;
                slew_cmd_length = longint'(rw[RegSlewTicks]);
              end
              if (data[CmdTodStep]) begin
                tod.arm_step(sext(longint'(rw[RegStepTicks]), 32) * 16 + longint'(rw[RegStepFine][3:0]),
                             lat.step);
              end
            end else if (addr == RegSecSet) begin
              tod.arm_sec(longint'(data), strb, lat.sec_load);
            end
          end
        end
        default: ;
      endcase
    endfunction

    function bit [31:0] qerr_word();
      bit [31:0] value;
      value = 0;
      value[QerrW-1:0] = QerrW'(qerr_err);
      value[QerrTagLsb+:QTagW] = QTagW'(qerr_tag);
      value[QerrFreshBit] = qerr_fresh;
      return value;
    endfunction

    function bit [31:0] status_word();
      bit [31:0] word;
      word = 0;
      word[1:0] = shown.mode;
      word[StatLocked] = shown.locked;
      word[StatClamp] = shown.clamp;
      word[StatLos] = view().los;
      word[StatQerrFresh] = qerr_shown[QerrFreshBit];
      word[StatRefValid] = view().ref_valid;
      word[StatSlewActive] = slew_busy();
      word[StatBusy] = busy_history[2];
      word[StatLearning] = learning();
      word[StatLearned] = shown.learned;
      return word;
    endfunction

    function bit [31:0] status_mask();
      bit [31:0] mask;
      mask = 32'h3;
      mask[StatLocked] = 1;
      mask[StatClamp] = 1;
      mask[StatLos] = 1;
      mask[StatQerrFresh] = 1;
      mask[StatRefValid] = 1;
      mask[StatSlewActive] = 1;
      mask[StatLearning] = 1;
      mask[StatLearned] = 1;
      mask[StatReserved] = 1;
      mask[StatBusy] = busy_known();
      if (mask[StatBusy]) busy_compared[busy_history[2]]++;
      return mask;
    endfunction

    // expected read data and the bits that the model knows
    function void expected_read(bit [11:0] addr, output bit [31:0] value, output bit [31:0] mask);
      access_e kind;
      longint wide;
      kind = access(addr);
      value = 0;
      mask = 32'hFFFF_FFFF;
      case (kind)
        AccRw: value = rw[addr];
        AccWo: begin
          value = 0;
          if (addr == RegQerr) value = qerr_shown;
        end
        AccW1c: value = irq_raw;
        AccCount: value = 32'(counters[(addr - RegGlitchCnt) / 4]);
        AccLearn: begin
          case (addr)
            RegALo: value = 32'(shown.a);
            RegAHi: value = a_hi_snap;
            RegDLo: value = 32'(shown.d);
            default: value = d_hi_snap;
          endcase
        end
        AccRo: begin
          case (addr)
            RegId: value = GnssBlockId;
            RegStatus: begin
              value = status_word();
              mask  = status_mask();
            end
            RegIrqStatus: value = irq_raw & rw[RegIrqEn];
            RegTodTicks: value = 32'(tod.ticks);
            RegTodSec: value = tod_sec_snap;
            RegTeLo: value = 32'(view().te_read);
            RegTeHi: value = te_hi_snap;
            RegTecLo: value = 32'(te_c_read);
            RegTecHi: value = tec_hi_snap;
            RegSlot: value = 32'(view().slot_read);
            RegWinCount: value = 32'(shown.win_count);
            RegYLo: value = 32'(shown.y);
            RegYHi: value = y_hi_snap;
            default: mask = 0;
          endcase
        end
        default: mask = 32'hFFFF_FFFF;
      endcase
    endfunction

    // snapshots taken by a read
    function void read_side_effects(bit [11:0] addr);
      longint wide;
      if (addr == RegTodTicks) tod_sec_snap = 32'(tod.sec);
      if (addr == RegTeLo) begin
        wide = view().te_read >>> 32;
        te_hi_snap = 32'(wide);
      end
      if (addr == RegALo) begin
        wide = shown.a >>> 32;
        a_hi_snap = 32'(wide);
      end
      if (addr == RegDLo) begin
        wide = shown.d >>> 32;
        d_hi_snap = 32'(wide);
      end
      if (addr == RegTecLo) begin
        wide = te_c_read >>> 32;
        tec_hi_snap = 32'(wide);
      end
      if (addr == RegYLo) begin
        wide = shown.y >>> 32;
        y_hi_snap = 32'(wide);
      end
    endfunction

    function bit irq_line();
      return |(irq_raw & rw[RegIrqEn]);
    endfunction
  endclass

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

endpackage
