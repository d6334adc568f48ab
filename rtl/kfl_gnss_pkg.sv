package kfl_gnss_pkg;

  import kfl_tod_pkg::*;

  // block configuration
  typedef struct packed {
    int unsigned SyncStages;
    int unsigned MinTps;
    int unsigned AddrW;
    int unsigned DataW;
  } kfl_gnss_cfg_t;

  localparam kfl_gnss_cfg_t KflGnssCfgDefault = '{
    SyncStages: 2,
    MinTps:     4096,
    AddrW:      12,
    DataW:      32
  };

  // fixed widths of the shared structs
  localparam int unsigned TickW = TodTickW;
  localparam int unsigned FineW = TodFineW;
  localparam int unsigned PhFracW = TodPhaseW;
  localparam int unsigned YW = TodWordW;
  localparam int unsigned YMaxW = YW - 1;
  localparam int unsigned TeW = 40;
  localparam int unsigned ClampW = 24;
  localparam int unsigned GainW = 18;
  localparam int unsigned KShiftW = 6;
  localparam int unsigned QerrW = 18;
  localparam int unsigned QTagW = 4;
  localparam int unsigned RecipW = 24;
  localparam int unsigned DelayW = 24;
  localparam int unsigned ThrW = 24;
  localparam int unsigned JamThrW = 32;
  localparam int unsigned WinW = 32;
  localparam int unsigned CntW = 8;
  localparam int unsigned LosW = 4;
  localparam int unsigned MinHighW = 16;
  localparam int unsigned WExpW = 5;
  localparam int unsigned DShiftW = 4;
  localparam int unsigned LearnFracW = 16;
  localparam int unsigned SumW = 64;
  localparam int unsigned PredW = YW + LearnFracW;
  localparam int unsigned DriftW = 48;
  localparam int unsigned WinCntW = 16;
  localparam int unsigned EvtCntW = 16;
  localparam int unsigned SlewW = 32;
  localparam int unsigned AddrW = 12;
  localparam int unsigned DataW = 32;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned MulAW = 18;
  localparam int unsigned MulBW = 24;
  localparam int unsigned MacW = 48;

  // te_c clamp ahead of the PI, in phase units
  localparam logic signed [ClampW-1:0] ClampHi = {1'b0, {(ClampW - 1) {1'b1}}};
  localparam logic signed [ClampW-1:0] ClampLo = {1'b1, {(ClampW - 1) {1'b0}}};

  typedef enum logic [1:0] {
    GM_OFF,
    GM_ACQUIRE,
    GM_TRACK,
    GM_HOLDOVER
  } kfl_gnss_mode_e;

  // interrupt bits
  localparam int unsigned IrqPulse = 0;
  localparam int unsigned IrqLock = 1;
  localparam int unsigned IrqUnlock = 2;
  localparam int unsigned IrqLos = 3;
  localparam int unsigned IrqHoldover = 4;
  localparam int unsigned IrqRecover = 5;
  localparam int unsigned IrqJam = 6;
  localparam int unsigned IrqPhaseJump = 7;
  localparam int unsigned IrqLearned = 8;
  localparam int unsigned IrqSawMiss = 9;
  localparam int unsigned NumIrq = 10;

  // register map, byte addresses
  localparam logic [AddrW-1:0] RegId = 12'h000;
  localparam logic [AddrW-1:0] RegCtrl = 12'h004;
  localparam logic [AddrW-1:0] RegStatus = 12'h008;
  localparam logic [AddrW-1:0] RegIrqRaw = 12'h00C;
  localparam logic [AddrW-1:0] RegIrqEn = 12'h010;
  localparam logic [AddrW-1:0] RegIrqStatus = 12'h014;
  localparam logic [AddrW-1:0] RegQerr = 12'h018;
  localparam logic [AddrW-1:0] RegCmd = 12'h01C;
  localparam logic [AddrW-1:0] RegTps = 12'h020;
  localparam logic [AddrW-1:0] RegPpsWidth = 12'h024;
  localparam logic [AddrW-1:0] RegPulseCfg = 12'h028;
  localparam logic [AddrW-1:0] RegWin = 12'h02C;
  localparam logic [AddrW-1:0] RegDelay = 12'h030;
  localparam logic [AddrW-1:0] RegTickRecip = 12'h034;
  localparam logic [AddrW-1:0] RegKp = 12'h038;
  localparam logic [AddrW-1:0] RegKi = 12'h03C;
  localparam logic [AddrW-1:0] RegKf = 12'h040;
  localparam logic [AddrW-1:0] RegLockThr = 12'h044;
  localparam logic [AddrW-1:0] RegUnlockThr = 12'h048;
  localparam logic [AddrW-1:0] RegCounts = 12'h04C;
  localparam logic [AddrW-1:0] RegFreq = 12'h050;
  localparam logic [AddrW-1:0] RegJamThr = 12'h054;
  localparam logic [AddrW-1:0] RegYMaxLo = 12'h058;
  localparam logic [AddrW-1:0] RegYMaxHi = 12'h05C;
  localparam logic [AddrW-1:0] RegYBiasLo = 12'h060;
  localparam logic [AddrW-1:0] RegYBiasHi = 12'h064;
  localparam logic [AddrW-1:0] RegLearn = 12'h068;
  localparam logic [AddrW-1:0] RegSlewRate = 12'h06C;
  localparam logic [AddrW-1:0] RegSlewTicks = 12'h070;
  localparam logic [AddrW-1:0] RegStepTicks = 12'h074;
  localparam logic [AddrW-1:0] RegStepFine = 12'h078;
  localparam logic [AddrW-1:0] RegSecSet = 12'h07C;
  localparam logic [AddrW-1:0] RegTodTicks = 12'h080;
  localparam logic [AddrW-1:0] RegTodSec = 12'h084;
  localparam logic [AddrW-1:0] RegTeLo = 12'h088;
  localparam logic [AddrW-1:0] RegTeHi = 12'h08C;
  localparam logic [AddrW-1:0] RegTecLo = 12'h090;
  localparam logic [AddrW-1:0] RegTecHi = 12'h094;
  localparam logic [AddrW-1:0] RegYLo = 12'h098;
  localparam logic [AddrW-1:0] RegYHi = 12'h09C;
  localparam logic [AddrW-1:0] RegILo = 12'h0A0;
  localparam logic [AddrW-1:0] RegIHi = 12'h0A4;
  localparam logic [AddrW-1:0] RegALo = 12'h0A8;
  localparam logic [AddrW-1:0] RegAHi = 12'h0AC;
  localparam logic [AddrW-1:0] RegDLo = 12'h0B0;
  localparam logic [AddrW-1:0] RegDHi = 12'h0B4;
  localparam logic [AddrW-1:0] RegWinCount = 12'h0B8;
  localparam logic [AddrW-1:0] RegSlot = 12'h0BC;
  localparam logic [AddrW-1:0] RegGlitchCnt = 12'h0C0;
  localparam logic [AddrW-1:0] RegDoubleCnt = 12'h0C4;
  localparam logic [AddrW-1:0] RegOutlierCnt = 12'h0C8;
  localparam logic [AddrW-1:0] RegOverwriteCnt = 12'h0CC;
  localparam logic [AddrW-1:0] RegSawMissCnt = 12'h0D0;
  localparam logic [AddrW-1:0] RegPulseCnt = 12'h0D4;
  localparam logic [AddrW-1:0] RegEmptyCnt = 12'h0D8;

  localparam logic [DataW-1:0] GnssBlockId = 32'h4B47_4E01;

  // CTRL bits
  localparam int unsigned CtrlEn = 0;
  localparam int unsigned CtrlSteer = 1;
  localparam int unsigned CtrlPol = 2;
  localparam int unsigned CtrlGnssOk = 3;
  localparam int unsigned CtrlSawReq = 4;
  localparam int unsigned CtrlSawSign = 5;
  localparam int unsigned CtrlJamEn = 6;
  localparam int unsigned CtrlHoldEn = 7;
  localparam int unsigned CtrlLearnEn = 8;
  localparam int unsigned CtrlW = 9;

  // STATUS bits, mode in [1:0], bit 7 reserved
  localparam int unsigned StatLocked = 2;
  localparam int unsigned StatLos = 3;
  localparam int unsigned StatClamp = 4;
  localparam int unsigned StatISat = 5;
  localparam int unsigned StatYSat = 6;
  localparam int unsigned StatPSat = 8;
  localparam int unsigned StatDSat = 9;
  localparam int unsigned StatLearned = 10;
  localparam int unsigned StatQerrFresh = 11;
  localparam int unsigned StatRefValid = 12;
  localparam int unsigned StatSlewActive = 13;
  localparam int unsigned StatBusy = 14;
  localparam int unsigned StatLearning = 15;

  // CMD bits
  localparam int unsigned CmdTodStep = 0;
  localparam int unsigned CmdSlewStart = 1;
  localparam int unsigned CmdSlewStop = 2;

  // field positions of the packed settings registers
  localparam int unsigned QerrTagLsb = 24;
  localparam int unsigned QerrFreshBit = 31;
  localparam int unsigned LosSlotsLsb = 16;
  localparam int unsigned GainShiftLsb = 24;
  localparam int unsigned UnlockCntLsb = 8;
  localparam int unsigned OutlierCntLsb = 16;
  localparam int unsigned ReacqCntLsb = 24;
  localparam int unsigned FreqCntLsb = 24;
  localparam int unsigned DShiftLsb = 8;

  // reset values of the settings
  localparam logic [TickW-1:0] TpsReset = 32'd425_000_000;
  localparam logic [TickW-1:0] PpsWidthReset = 32'd42_500_000;
  localparam logic [MinHighW-1:0] MinHighReset = 16'd4;
  localparam logic [LosW-1:0] LosSlotsReset = 4'd3;
  localparam logic [WinW-1:0] WinReset = 32'h0000_4000;
  localparam logic [RecipW-1:0] TickRecipReset = 24'h1B_DA51;
  localparam logic [WExpW-1:0] WExpReset = 5'd8;

  // settings of the pulse front end
  typedef struct packed {
    logic pol;
    logic gnss_ok;
    logic saw_req;
    logic [MinHighW-1:0] min_high;
    logic [LosW-1:0] los_slots;
    logic [WinW-1:0] win;
    logic [TickW-1:0] tps;
  } kfl_gnss_pps_cfg_t;

  // one gain, mantissa times 2^-k with k signed
  typedef struct packed {
    logic [GainW-1:0] mant;
    logic signed [KShiftW-1:0] shift;
  } kfl_gnss_gain_t;

  // settings of the servo
  typedef struct packed {
    logic en;
    logic steer;
    logic gnss_ok;
    logic saw_sign;
    logic jam_en;
    logic hold_en;
    logic learn_en;
    logic signed [DelayW-1:0] delay;
    logic [RecipW-1:0] tick_recip;
    kfl_gnss_gain_t kp;
    kfl_gnss_gain_t ki;
    kfl_gnss_gain_t kf;
    logic [ThrW-1:0] lock_thr;
    logic [ThrW-1:0] unlock_thr;
    logic [CntW-1:0] lock_cnt;
    logic [CntW-1:0] unlock_cnt;
    logic [CntW-1:0] outlier_cnt;
    logic [CntW-1:0] reacq_cnt;
    logic [ThrW-1:0] freq_thr;
    logic [CntW-1:0] freq_cnt;
    logic [JamThrW-1:0] jam_thr;
    logic [YMaxW-1:0] y_max;
    logic signed [YW-1:0] y_bias;
    logic [WExpW-1:0] w_exp;
    logic [DShiftW-1:0] d_shift;
    logic signed [SlewW-1:0] slew_rate;
    logic [TickW-1:0] tps;
  } kfl_gnss_srv_cfg_t;

  // a QERR register write, register file to pulse front end
  typedef struct packed {
    logic signed [QerrW-1:0] err;
    logic [QTagW-1:0] tag;
  } kfl_gnss_qerr_t;

  // an accepted pulse, pulse front end to servo
  typedef struct packed {
    logic signed [TeW-1:0] te;
    logic [TickW-1:0] slot;
    logic follows;
    logic qerr_use;
    logic signed [QerrW-1:0] qerr;
  } kfl_gnss_pulse_t;

  // a slot close, pulse front end to servo
  typedef struct packed {
    logic [TickW-1:0] slot;
    logic filled;
  } kfl_gnss_close_t;

  // a jam of the time scale, in sixteenths of a tick, servo to front end and time scale
  typedef struct packed {
    logic signed [TickW+FineW-1:0] step;
  } kfl_gnss_jam_t;

  // a software write of a learned value, register file to servo
  typedef struct packed {
    logic a_load;
    logic d_load;
    logic signed [YW-1:0] value;
  } kfl_gnss_learn_wr_t;

  // pulse front end events, one tick each
  typedef struct packed {
    logic glitch;
    logic double_pulse;
    logic outlier;
    logic qerr_overwrite;
    logic saw_miss;
    logic accepted;
    logic empty;
    logic los_rise;
  } kfl_gnss_pps_evt_t;

  typedef struct packed {
    logic signed [TeW-1:0] te;
    logic [TickW-1:0] slot;
    kfl_gnss_qerr_t qerr;
    logic qerr_fresh;
    logic ref_valid;
    logic los;
  } kfl_gnss_pps_stat_t;

  // servo events, one tick each
  typedef struct packed {
    logic pulse_done;
    logic lock;
    logic unlock;
    logic holdover;
    logic recover;
    logic jam;
    logic phase_jump;
    logic learned;
  } kfl_gnss_srv_evt_t;

  typedef struct packed {
    kfl_gnss_mode_e mode;
    logic locked;
    logic clamp;
    logic i_sat;
    logic y_sat;
    logic p_sat;
    logic d_sat;
    logic learned;
    logic learning;
    logic busy;
    logic signed [TeW-1:0] te_c;
    logic signed [YW-1:0] y;
    logic signed [YW-1:0] integ;
    logic signed [YW-1:0] a;
    logic signed [DriftW-1:0] d;
    logic [WinCntW-1:0] win_count;
  } kfl_gnss_srv_stat_t;

  // mac request ports, in priority order
  localparam int unsigned MacPortClose = 0;
  localparam int unsigned MacPortPulse = 1;
  localparam int unsigned NumMacReq = 2;

  localparam int unsigned JamW = TickW + FineW;

  // routine order limits, in ticks from the event tick. The longest wait is that of a pulse that
  // comes in the grant tick of the pulse before it, behind that TRACK routine (39), a window close
  // (35) and the four changes of their cluster, and the changes can make its own routine an ACQ (47).
  localparam int unsigned MaxChanges = 4;
  localparam int unsigned GrantBound = 78;
  localparam int unsigned LoadBound = 125;

  // mac routines
  typedef enum logic [2:0] {
    MOP_LOAD,
    MOP_MEAS,
    MOP_ACQ,
    MOP_TRACK,
    MOP_ADVANCE,
    MOP_LEARN,
    MOP_WINDOW,
    MOP_HOLD
  } kfl_gnss_mop_e;

  // a mac request carries every operand, so the servo keeps its own state
  typedef struct packed {
    kfl_gnss_mop_e op;
    logic saw_sign;
    logic step_en;
    logic digital;
    logic chain;
    logic signed [TeW-1:0] te;
    logic signed [QerrW-1:0] qerr;
    logic [RecipW-1:0] tick_recip;
    logic signed [DelayW-1:0] delay;
    logic signed [TeW-1:0] te_c_prev;
    kfl_gnss_gain_t kp;
    kfl_gnss_gain_t ki;
    kfl_gnss_gain_t kf;
    logic [ThrW-1:0] lock_thr;
    logic [ThrW-1:0] unlock_thr;
    logic [ThrW-1:0] freq_thr;
    logic [JamThrW-1:0] jam_thr;
    logic [TickW-1:0] tps;
    logic [YMaxW-1:0] y_max;
    logic signed [SlewW-1:0] slew_rate;
    logic [WExpW-1:0] w_exp;
    logic [DShiftW-1:0] d_shift;
    logic signed [YW-1:0] integ;
    logic signed [YW-1:0] y;
    logic signed [SumW-1:0] sum;
    logic signed [YW-1:0] a;
    logic signed [DriftW-1:0] d;
    logic signed [PredW-1:0] p;
    logic i_sat;
    logic y_sat;
    logic d_sat;
    logic p_sat;
  } kfl_gnss_mac_req_t;

  typedef struct packed {
    logic signed [TeW-1:0] te_c;
    logic clamp;
    logic lock_ok;
    logic unlock_hit;
    logic jam_hit;
    logic freq_hit;
    logic signed [JamW-1:0] jam;
    logic signed [YW-1:0] integ;
    logic i_sat;
    logic signed [YW-1:0] y;
    logic y_sat;
    logic signed [SumW-1:0] sum;
    logic signed [YW-1:0] a;
    logic signed [DriftW-1:0] d;
    logic d_sat;
    logic signed [PredW-1:0] p;
    logic p_sat;
    logic signed [YW-1:0] slew;
  } kfl_gnss_mac_rsp_t;

  typedef struct packed {
    logic psel;
    logic penable;
    logic pwrite;
    logic [AddrW-1:0] paddr;
    logic [DataW-1:0] pwdata;
    logic [StrbW-1:0] pstrb;
    logic [2:0] pprot;
  } kfl_gnss_apb_req_t;

  typedef struct packed {
    logic [DataW-1:0] prdata;
    logic pready;
    logic pslverr;
  } kfl_gnss_apb_rsp_t;

endpackage
