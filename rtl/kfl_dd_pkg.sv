package kfl_dd_pkg;

  // block configuration
  typedef struct packed {
    int unsigned NumCh;
    int unsigned TagW;
    int unsigned NExpMin;
    int unsigned NExpMax;
    int unsigned GlitchW;
    int unsigned DacW;
    int unsigned FracW;
    int unsigned IntW;
    int unsigned GainW;
    int unsigned ShiftW;
    int unsigned CntW;
    int unsigned WdW;
    int unsigned AuxExpMax;
    int unsigned AuxW;
    int unsigned EvtCntW;
    int unsigned AddrW;
    int unsigned DataW;
    int unsigned MixStages;
  } kfl_dd_cfg_t;

  localparam kfl_dd_cfg_t KflDdCfgDefault = '{
    NumCh:     3,
    TagW:      20,
    NExpMin:   10,
    NExpMax:   16,
    GlitchW:   8,
    DacW:      16,
    FracW:     24,
    IntW:      40,
    GainW:     24,
    ShiftW:    6,
    CntW:      8,
    WdW:       24,
    AuxExpMax: 10,
    AuxW:      28,
    EvtCntW:   16,
    AddrW:     12,
    DataW:     32,
    MixStages: 3
  };

  // fixed widths of the shared structs
  localparam int unsigned MaxCh = 4;
  localparam int unsigned TagW = 20;
  localparam int unsigned NExpW = 5;
  localparam int unsigned GlitchW = 8;
  localparam int unsigned LosBeatsW = 3;
  localparam int unsigned PhaseW = 17;
  localparam int unsigned FreqW = 21;
  localparam int unsigned DacW = 16;
  localparam int unsigned FracW = 24;
  localparam int unsigned IntW = 40;
  localparam int unsigned GainW = 24;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned CntW = 8;
  localparam int unsigned WdW = 24;
  localparam int unsigned AuxExpW = 4;
  localparam int unsigned AuxW = 28;
  localparam int unsigned AuxCntW = 11;
  localparam int unsigned EvtCntW = 16;
  localparam int unsigned HoldStepW = 16;
  localparam int unsigned AvgShiftW = 5;
  localparam int unsigned AddrW = 12;
  localparam int unsigned DataW = 32;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned MacW = 48;
  localparam int unsigned MulAW = 18;
  localparam int unsigned MulBW = 24;

  // channels
  localparam int unsigned ChRef = 0;
  localparam int unsigned ChFb = 1;
  localparam int unsigned ChAux = 2;

  // interrupt bits
  localparam int unsigned IrqHLock = 0;
  localparam int unsigned IrqHUnlock = 1;
  localparam int unsigned IrqMLock = 2;
  localparam int unsigned IrqMUnlock = 3;
  localparam int unsigned IrqLos = 4;
  localparam int unsigned IrqHoldover = 5;
  localparam int unsigned IrqShiftDone = 6;
  localparam int unsigned IrqAuxDone = 7;
  localparam int unsigned IrqTagErr = 8;
  localparam int unsigned NumIrq = 9;

  // mac request ports, in priority order
  localparam int unsigned MacPortHelper = 0;
  localparam int unsigned MacPortMain = 1;
  localparam int unsigned MacPortAux = 2;
  localparam int unsigned NumMacReq = 3;

  // loops
  localparam int unsigned LoopHelper = 0;
  localparam int unsigned LoopMain = 1;
  localparam int unsigned NumLoop = 2;

  typedef enum logic [1:0] {
    LOOP_OFF,
    LOOP_FREQ,
    LOOP_PHASE,
    LOOP_HOLD
  } kfl_dd_mode_e;

  // helper-domain settings, sent across as one bundle
  typedef struct packed {
    logic run;
    logic [MaxCh-1:0] ch_en;
    logic [NExpW-1:0] nexp;
    logic [GlitchW-1:0] glitch;
    logic [LosBeatsW-1:0] los_beats;
  } kfl_dd_hset_t;

  // one beat-edge stamp, helper to system
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic gap;
    logic glitch;
    logic overrun;
  } kfl_dd_stamp_t;

  // phase detector settings
  typedef struct packed {
    logic [MaxCh-1:0] ch_en;
    logic [NExpW-1:0] nexp;
    logic [PhaseW-2:0] sp_h;
    logic [WdW-1:0] wd_ticks;
    logic [AuxExpW-1:0] aux_exp;
    logic [$clog2(MaxCh)-1:0] aux_ch;
  } kfl_dd_pd_cfg_t;

  // settings of one loop
  typedef struct packed {
    logic enable;
    logic hold;
    logic pol;
    logic [DacW-1:0] bias;
    logic [GainW-1:0] kp;
    logic [ShiftW-1:0] kp_shift;
    logic [GainW-1:0] ki;
    logic [ShiftW-1:0] ki_shift;
    logic [GainW-1:0] kf;
    logic [ShiftW-1:0] kf_shift;
    logic [PhaseW-2:0] lock_thr;
    logic [PhaseW-2:0] unlock_thr;
    logic [CntW-1:0] lock_cnt;
    logic [CntW-1:0] unlock_cnt;
    logic [FreqW-2:0] freq_thr;
    logic [CntW-1:0] freq_cnt;
    logic [DacW-1:0] search;
    logic [HoldStepW-1:0] hold_step;
    logic [AvgShiftW-1:0] avg_shift;
  } kfl_dd_loop_cfg_t;

  // servo settings
  typedef struct packed {
    kfl_dd_loop_cfg_t helper;
    kfl_dd_loop_cfg_t main;
    logic [NExpW-1:0] nexp;
    logic [PhaseW-2:0] sp_m;
    logic [PhaseW-2:0] slew;
    logic hold_en;
    logic helper_ext;
  } kfl_dd_srv_cfg_t;

  // one loop update, phase detector to servo
  typedef struct packed {
    logic phase_ok;
    logic signed [PhaseW-1:0] phase;
    logic freq_ok;
    logic signed [FreqW-1:0] freq;
  } kfl_dd_upd_t;

  // loss indications, phase detector to servo
  typedef struct packed {
    logic ref_lost;
    logic fb_lost;
    logic ref_search;
    logic fb_search;
  } kfl_dd_loss_t;

  // mac operations
  typedef enum logic [2:0] {
    MOP_AUX_FIRST,
    MOP_AUX_ADD,
    MOP_FREQ,
    MOP_PHASE,
    MOP_SEARCH,
    MOP_HOLD
  } kfl_dd_mop_e;

  // a mac request carries every operand, so the owner keeps its own state
  typedef struct packed {
    kfl_dd_mop_e op;
    logic neg;
    logic signed [FreqW-1:0] err;
    logic signed [IntW-1:0] acc;
    logic signed [IntW-1:0] avg;
    logic [GainW-1:0] gain_p;
    logic [ShiftW-1:0] shift_p;
    // FREQ takes Kf and FREQ_THR in the integral gain and the lock threshold
    logic [GainW-1:0] gain_i;
    logic [ShiftW-1:0] shift_i;
    logic [FreqW-2:0] lock_thr;
    logic [PhaseW-2:0] unlock_thr;
    logic [DacW-1:0] search;
    logic [AvgShiftW-1:0] avg_shift;
    logic [DacW-1:0] bias;
    logic stop_hi;
    logic stop_lo;
    logic upd_avg;
  } kfl_dd_mac_req_t;

  typedef struct packed {
    logic signed [IntW-1:0] acc;
    logic signed [IntW-1:0] out;
    logic signed [IntW-1:0] avg;
    logic [DacW-1:0] dac;
    logic err_sat;
    logic acc_sat;
    logic acc_held;
    logic out_sat;
    logic out_hi;
    logic out_lo;
    logic avg_sat;
    logic dac_sat;
    logic lock_ok;
    logic unlock_hit;
  } kfl_dd_mac_rsp_t;

  // phase detector status
  typedef struct packed {
    logic [MaxCh-1:0][TagW-1:0] tag;
    logic [MaxCh-1:0] los;
    logic helper_ready;
    logic helper_lost;
    logic signed [PhaseW-1:0] e_h;
    logic signed [FreqW-1:0] f_h;
    logic signed [PhaseW-1:0] e_m;
    logic signed [FreqW-1:0] f_m;
    logic signed [AuxW-1:0] aux_mean;
    logic [AuxCntW-1:0] aux_count;
    logic [EvtCntW-1:0] overruns;
    logic [EvtCntW-1:0] glitches;
  } kfl_dd_pd_stat_t;

  // status of one loop
  typedef struct packed {
    kfl_dd_mode_e mode;
    logic locked;
    logic signed [IntW-1:0] integ;
    logic signed [IntW-1:0] avg;
    logic [DacW-1:0] dac;
    logic i_sat;
    logic out_sat;
    logic avg_sat;
    logic dac_sat;
  } kfl_dd_loop_stat_t;

  typedef struct packed {
    kfl_dd_loop_stat_t helper;
    kfl_dd_loop_stat_t main;
    logic [PhaseW-2:0] sp_m;
    logic slewing;
  } kfl_dd_srv_stat_t;

  // servo events, one tick each
  typedef struct packed {
    logic h_lock;
    logic h_unlock;
    logic m_lock;
    logic m_unlock;
    logic holdover;
    logic shift_done;
  } kfl_dd_srv_evt_t;

  typedef struct packed {
    logic psel;
    logic penable;
    logic pwrite;
    logic [AddrW-1:0] paddr;
    logic [DataW-1:0] pwdata;
    logic [StrbW-1:0] pstrb;
    logic [2:0] pprot;
  } kfl_dd_apb_req_t;

  typedef struct packed {
    logic [DataW-1:0] prdata;
    logic pready;
    logic pslverr;
  } kfl_dd_apb_rsp_t;

endpackage
