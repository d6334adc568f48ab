package kfl_pkg;

  // block configuration
  typedef struct packed {
    int unsigned TickW;
    int unsigned FineW;
    int unsigned AdcW;
    int unsigned SampW;
    int unsigned CiW;
    int unsigned WinW;
    int unsigned LasSumW;
    int unsigned LiaW;
    int unsigned YW;
    int unsigned WordW;
    int unsigned DacW;
    int unsigned LasIntW;
    int unsigned GainW;
    int unsigned ShiftW;
    int unsigned PatW;
    int unsigned CntW;
    int unsigned TodW;
    int unsigned FracW;
    int unsigned AddrW;
    int unsigned DataW;
    int unsigned LoadOffset;
    int unsigned AluChain;
    int unsigned CnvHigh;
    int unsigned SlewMax;
  } kfl_cfg_t;

  localparam kfl_cfg_t KflCfgDefault = '{
    TickW:      24,
    FineW:      4,
    AdcW:       18,
    SampW:      10,
    CiW:        10,
    WinW:       28,
    LasSumW:    30,
    LiaW:       36,
    YW:         33,
    WordW:      48,
    DacW:       16,
    LasIntW:    24,
    GainW:      24,
    ShiftW:     6,
    PatW:       7,
    CntW:       8,
    TodW:       32,
    FracW:      52,
    AddrW:      12,
    DataW:      32,
    LoadOffset: 160,
    AluChain:   320,
    CnvHigh:    4,
    SlewMax:    32'h1000_0000
  };

  // fixed widths of the shared structs
  localparam int unsigned TickW = 24;
  localparam int unsigned FineW = 4;
  localparam int unsigned DurW = TickW + FineW;
  localparam int unsigned AdcW = 18;
  localparam int unsigned SampW = 10;
  localparam int unsigned CiW = 10;
  localparam int unsigned WinW = 28;
  localparam int unsigned LasSumW = 30;
  localparam int unsigned LiaW = 36;
  localparam int unsigned YW = 33;
  localparam int unsigned WordW = 48;
  localparam int unsigned DacW = 16;
  localparam int unsigned LasIntW = 24;
  localparam int unsigned GainW = 24;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned PatW = 7;
  localparam int unsigned CntW = 8;
  localparam int unsigned TodW = 32;
  localparam int unsigned FracW = 52;
  localparam int unsigned AddrW = 12;
  localparam int unsigned DataW = 32;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned AluW = 48;
  localparam int unsigned MulAW = 18;
  localparam int unsigned MulBW = 24;
  localparam int unsigned ImmW = 12;
  localparam int unsigned NumIrq = 6;
  localparam int unsigned NumAluReq = 6;

  // interrupt bits
  localparam int unsigned IrqLock = 0;
  localparam int unsigned IrqUnlock = 1;
  localparam int unsigned IrqAdcFault = 2;
  localparam int unsigned IrqHoldover = 3;
  localparam int unsigned IrqCfgErr = 4;
  localparam int unsigned IrqSeqFault = 5;

  // alu request ports, in priority order
  localparam int unsigned AluPortWord = 0;
  localparam int unsigned AluPortClkWin = 1;
  localparam int unsigned AluPortLasWin = 2;
  localparam int unsigned AluPortSrv = 3;
  localparam int unsigned AluPortLasSrv = 4;
  localparam int unsigned AluPortCheck = 5;

  // routine flag bits
  localparam int unsigned FlagNeg = 0;
  localparam int unsigned FlagFirst = 1;
  localparam int unsigned FlagClose = 2;
  localparam int unsigned FlagAux = 3;
  localparam int unsigned NumFlags = 4;

  typedef enum logic [2:0] {
    PH_IDLE,
    PH_GUARD,
    PH_PUMP,
    PH_DARK,
    PH_DETECT,
    PH_DEAD
  } kfl_phase_e;

  typedef enum logic [2:0] {
    MODE_IDLE,
    MODE_ACQUIRE,
    MODE_LOCKED,
    MODE_HOLDOVER,
    MODE_SWEEP
  } kfl_mode_e;

  typedef enum logic [3:0] {
    R_WORD,
    R_CLK_WIN,
    R_LAS_WIN,
    R_SERVO,
    R_DRIFT,
    R_SWEEP,
    R_LAS_SRV,
    R_CHECK
  } kfl_routine_e;

  // register-bus operand addresses, grouped by owner
  typedef enum logic [6:0] {
    // kfl_alu
    OP_ZERO,
    OP_IMM,
    OP_T0,
    OP_T1,
    // kfl_lia
    OP_WIN_SUM,
    OP_WIN_DARK,
    OP_RC,
    OP_AC,
    OP_RL,
    OP_AL,
    OP_AL_LO,
    OP_AL_HI,
    OP_LZ,
    OP_LDAC_MID,
    OP_LDAC_HI,
    OP_LDAC_LO,
    // kfl_srv
    OP_ERR,
    OP_ERR_LO,
    OP_ERR_HI,
    OP_PTERM,
    OP_ITERM,
    OP_GTERM,
    OP_FINT,
    OP_DRIFT,
    OP_DRIFT_LO16,
    OP_RESIDUE,
    OP_Y,
    OP_LOCK_CMP,
    OP_UNLOCK_CMP,
    OP_LEVEL,
    OP_BEST,
    OP_BEST_CMP,
    OP_OFFSET,
    OP_MAG,
    OP_BEST_OFF,
    OP_DETUNE,
    OP_MIN_CMP,
    // kfl_syn
    OP_INT_NEXT,
    OP_OUT_NEXT,
    // kfl_tod
    OP_SLEW_NEXT,
    // kfl_reg, shadows and software registers
    OP_NOMINAL,
    OP_N_DET,
    OP_KP,
    OP_KI,
    OP_KD,
    OP_LOCK_THR,
    OP_UNLOCK_THR,
    OP_LAS_GAIN,
    OP_LAS_BIAS,
    OP_LAS_DEPTH,
    OP_SWEEP_STEP,
    OP_SWEEP_MIN,
    // kfl_reg, staging values read by CHECK
    OP_STG_GUARD,
    OP_STG_PUMP,
    OP_STG_DARK,
    OP_STG_DETECT,
    OP_STG_DEAD,
    OP_STG_SETTLE,
    OP_STG_DARK_LEAD,
    OP_STG_CI,
    OP_STG_TIMEOUT,
    OP_STG_SCK_HALF,
    OP_STG_CAPTURE,
    OP_STG_N_DET,
    OP_STG_DET_DELAY,
    OP_STG_N_LAS,
    OP_STG_LAS_DELAY,
    OP_CHK
  } kfl_opnd_e;

  typedef struct packed {
    logic [TickW-1:0] ticks;
    logic [FineW-1:0] fine;
  } kfl_dur_t;

  // operating configuration, from the shadow registers
  typedef struct packed {
    kfl_dur_t guard;
    kfl_dur_t pump;
    kfl_dur_t dark;
    kfl_dur_t detect;
    kfl_dur_t dead;
    logic [15:0] settle;
    logic [15:0] dark_lead;
  } kfl_seq_cfg_t;

  typedef struct packed {
    logic [CiW-1:0] conv_interval;
    logic [CiW-1:0] conv_timeout;
    logic [2:0] sck_half;
    logic [3:0] capture_delay;
    logic [SampW-1:0] n_det;
    logic [CiW-1:0] det_delay;
    logic [SampW-1:0] n_las;
    logic [CiW-1:0] las_delay;
    logic [7:0] mod_half;
    logic [7:0] mod_lag;
    logic [7:0] mod_blank;
  } kfl_acq_cfg_t;

  typedef struct packed {
    logic [PatW-1:0] p_clk;
    logic [PatW-1:0] p_las;
    logic clk_pol;
    logic las_pol;
  } kfl_lia_cfg_t;

  typedef struct packed {
    logic [WordW-1:0] nominal;
    logic [31:0] delta;
    logic [31:0] lock_thr;
    logic [31:0] unlock_thr;
    logic [CntW-1:0] lock_cnt;
    logic [CntW-1:0] unlock_cnt;
    logic [CntW-1:0] fault_cnt;
    logic [7:0] sweep_span;
    logic [7:0] sweep_dwell;
  } kfl_srv_cfg_t;

  typedef struct packed {
    kfl_seq_cfg_t seq;
    kfl_acq_cfg_t acq;
    kfl_lia_cfg_t lia;
    kfl_srv_cfg_t srv;
  } kfl_op_cfg_t;

  // software controls that are not staged
  typedef struct packed {
    logic enable;
    logic auto_hold;
    logic auto_sweep;
  } kfl_ctrl_t;

  typedef struct packed {
    logic go;
    logic hold;
    logic sweep;
    logic stop;
  } kfl_mode_cmd_t;

  // the time scale is a library unit with its own package
  typedef kfl_tod_pkg::kfl_tod_ctrl_t kfl_tod_ctrl_t;
  typedef kfl_tod_pkg::kfl_tod_stat_t kfl_tod_stat_t;

  // status gathered for the register file
  typedef struct packed {
    logic running;
    logic [1:0] step;
    kfl_mode_e mode;
    logic [YW-1:0] y;
    logic [YW-1:0] fint;
    logic [AluW-1:0] drift;
    logic [LiaW-1:0] err;
    logic [LasIntW-1:0] lz;
    logic [DacW-1:0] las_word;
    logic y_sat;
    logic i_sat;
    logic d_sat;
    logic ac_sat;
    logic al_sat;
    logic lz_sat;
    logic word_sat;
  } kfl_stat_t;

  // sequencer events, one tick each unless noted
  typedef struct packed {
    logic running;
    kfl_phase_e phase;
    logic [1:0] step;
    logic cycle_start;
    logic load;
    logic dark_cnv;
    logic pump_start;
    logic dark_start;
    logic detect_start;
    logic dead_start;
    logic pattern_last;
    logic apply;
  } kfl_seq_evt_t;

  // kfl_acq to kfl_lia, one record a window
  typedef struct packed {
    logic las;
    logic ok;
    logic [1:0] step;
    logic [LasSumW-1:0] sum;
    logic [AdcW-1:0] dark;
  } kfl_win_rec_t;

  // kfl_lia to kfl_srv, one record a pattern
  typedef struct packed {
    logic valid;
    logic period;
    logic [LiaW-1:0] value;
  } kfl_pat_rec_t;

  typedef struct packed {
    kfl_routine_e routine;
    logic [NumFlags-1:0] flags;
  } kfl_alu_req_t;

  typedef struct packed {
    logic done;
  } kfl_alu_rsp_t;

  typedef struct packed {
    logic neg;
    logic zero;
    logic sat;
    logic carry;
  } kfl_alu_flags_t;

  typedef struct packed {
    kfl_opnd_e rd_a;
    kfl_opnd_e rd_b;
    kfl_opnd_e rd_c;
    logic wr_valid;
    kfl_opnd_e wr_addr;
    logic [AluW-1:0] wr_data;
    kfl_alu_flags_t wr_flags;
  } kfl_rbus_req_t;

  typedef struct packed {
    logic [AluW-1:0] a;
    logic [AluW-1:0] b;
    logic [AluW-1:0] c;
  } kfl_rbus_rsp_t;

  typedef struct packed {
    logic psel;
    logic penable;
    logic pwrite;
    logic [AddrW-1:0] paddr;
    logic [DataW-1:0] pwdata;
    logic [StrbW-1:0] pstrb;
    logic [2:0] pprot;
  } kfl_apb_req_t;

  typedef struct packed {
    logic [DataW-1:0] prdata;
    logic pready;
    logic pslverr;
  } kfl_apb_rsp_t;

endpackage
