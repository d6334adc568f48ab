`timescale 1ps / 1ps

package kfl_ctl_model_pkg;

  localparam longint LoadOffset = 160;
  localparam longint AluChain = 320;
  localparam longint SlewMax = 64'h1000_0000;

  localparam int unsigned PhGuard = 0;
  localparam int unsigned PhPump = 1;
  localparam int unsigned PhDark = 2;
  localparam int unsigned PhDetect = 3;
  localparam int unsigned PhDead = 4;

  // register map
  typedef enum {
    ACC_RW,
    ACC_RO,
    ACC_WO,
    ACC_W1C,
    ACC_ST
  } access_e;

  typedef struct {
    bit [11:0]       addr;
    string           name;
    access_e access;
    bit [31:0]       reset;
    bit [31:0]       mask;
  } reg_entry_t;

  localparam bit [11:0] AddrId = 12'h000;
  localparam bit [11:0] AddrCtrl = 12'h004;
  localparam bit [11:0] AddrCmd = 12'h008;
  localparam bit [11:0] AddrStatus = 12'h00C;
  localparam bit [11:0] AddrIrqRaw = 12'h010;
  localparam bit [11:0] AddrIrqEn = 12'h014;
  localparam bit [11:0] AddrIrqStatus = 12'h018;
  localparam bit [11:0] AddrFaults = 12'h01C;
  localparam bit [11:0] AddrTGuard = 12'h040;
  localparam bit [11:0] AddrTPump = 12'h044;
  localparam bit [11:0] AddrTDark = 12'h048;
  localparam bit [11:0] AddrTDetect = 12'h04C;
  localparam bit [11:0] AddrTDead = 12'h050;
  localparam bit [11:0] AddrGuardCfg = 12'h054;
  localparam bit [11:0] AddrAdcConv = 12'h058;
  localparam bit [11:0] AddrAdcSpi = 12'h05C;
  localparam bit [11:0] AddrDetWin = 12'h060;
  localparam bit [11:0] AddrLasWin = 12'h064;
  localparam bit [11:0] AddrLasMod = 12'h068;
  localparam bit [11:0] AddrLasDac = 12'h06C;
  localparam bit [11:0] AddrLasGain = 12'h070;
  localparam bit [11:0] AddrLiaCfg = 12'h074;
  localparam bit [11:0] AddrNominalLo = 12'h078;
  localparam bit [11:0] AddrNominalHi = 12'h07C;
  localparam bit [11:0] AddrDelta = 12'h080;
  localparam bit [11:0] AddrKp = 12'h084;
  localparam bit [11:0] AddrKi = 12'h088;
  localparam bit [11:0] AddrKd = 12'h08C;
  localparam bit [11:0] AddrLockThr = 12'h090;
  localparam bit [11:0] AddrUnlockThr = 12'h094;
  localparam bit [11:0] AddrCounts = 12'h098;
  localparam bit [11:0] AddrSweepStep = 12'h09C;
  localparam bit [11:0] AddrSweepCfg = 12'h0A0;
  localparam bit [11:0] AddrSweepMin = 12'h0A4;
  localparam bit [11:0] AddrYLo = 12'h100;
  localparam bit [11:0] AddrYHi = 12'h104;
  localparam bit [11:0] AddrILo = 12'h108;
  localparam bit [11:0] AddrIHi = 12'h10C;
  localparam bit [11:0] AddrDLo = 12'h110;
  localparam bit [11:0] AddrDHi = 12'h114;
  localparam bit [11:0] AddrErrLo = 12'h118;
  localparam bit [11:0] AddrErrHi = 12'h11C;
  localparam bit [11:0] AddrLasInt = 12'h120;
  localparam bit [11:0] AddrLasWord = 12'h124;
  localparam bit [11:0] AddrTodTicks = 12'h180;
  localparam bit [11:0] AddrTodSec = 12'h184;
  localparam bit [11:0] AddrTps = 12'h188;
  localparam bit [11:0] AddrPpsWidth = 12'h18C;
  localparam bit [11:0] AddrStepTicks = 12'h190;
  localparam bit [11:0] AddrStepFine = 12'h194;
  localparam bit [11:0] AddrSlewRate = 12'h198;
  localparam bit [11:0] AddrSlewTicks = 12'h19C;

  // command bits, the full set although some tests use only a few
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned CmdCommit = 0;
  localparam int unsigned CmdGo = 1;
  localparam int unsigned CmdHold = 2;
  localparam int unsigned CmdSweep = 3;
  localparam int unsigned CmdStop = 4;
  localparam int unsigned CmdTodStep = 8;
  localparam int unsigned CmdSlewStart = 9;
  localparam int unsigned CmdSlewStop = 10;
  /* verilator lint_on UNUSEDPARAM */

  // status bits
  localparam int unsigned StPending = 0;
  localparam int unsigned StArmed = 1;
  localparam int unsigned StRunning = 2;
  localparam int unsigned StSlewActive = 15;

  typedef reg_entry_t reg_map_t[$];

  function automatic reg_map_t reg_map();
    reg_map_t map;
    map.push_back('{AddrId, "ID", ACC_RO, 32'h4B46_4C01, 32'hFFFF_FFFF});
    map.push_back('{AddrCtrl, "CTRL", ACC_RW, 32'h0, 32'h0000_0007});
    map.push_back('{AddrCmd, "CMD", ACC_WO, 32'h0, 32'h0000_071F});
    map.push_back('{AddrStatus, "STATUS", ACC_RO, 32'h0, 32'h0000_FFFF});
    map.push_back('{AddrIrqRaw, "IRQ_RAW", ACC_W1C, 32'h0, 32'h0000_003F});
    map.push_back('{AddrIrqEn, "IRQ_EN", ACC_RW, 32'h0, 32'h0000_003F});
    map.push_back('{AddrIrqStatus, "IRQ_STATUS", ACC_RO, 32'h0, 32'h0000_003F});
    map.push_back('{AddrFaults, "FAULTS", ACC_RO, 32'h0, 32'hFFFF_FFFF});
    map.push_back('{AddrTGuard, "T_GUARD", ACC_ST, 32'h0000_1000, 32'h0FFF_FFFF});
    map.push_back('{AddrTPump, "T_PUMP", ACC_ST, 32'h0000_8000, 32'h0FFF_FFFF});
    map.push_back('{AddrTDark, "T_DARK", ACC_ST, 32'h0002_0000, 32'h0FFF_FFFF});
    map.push_back('{AddrTDetect, "T_DETECT", ACC_ST, 32'h0000_4000, 32'h0FFF_FFFF});
    map.push_back('{AddrTDead, "T_DEAD", ACC_ST, 32'h0000_3000, 32'h0FFF_FFFF});
    map.push_back('{AddrGuardCfg, "GUARD_CFG", ACC_ST, 32'h0064_0040, 32'hFFFF_FFFF});
    map.push_back('{AddrAdcConv, "ADC_CONV", ACC_ST, 32'h0096_00AA, 32'h03FF_03FF});
    map.push_back('{AddrAdcSpi, "ADC_SPI", ACC_ST, 32'h0000_0302, 32'h0000_0F07});
    map.push_back('{AddrDetWin, "DET_WIN", ACC_ST, 32'h000A_0005, 32'h03FF_03FF});
    map.push_back('{AddrLasWin, "LAS_WIN", ACC_ST, 32'h0064_0008, 32'h03FF_03FF});
    map.push_back('{AddrLasMod, "LAS_MOD", ACC_ST, 32'h0000_0002, 32'h00FF_FFFF});
    map.push_back('{AddrLasDac, "LAS_DAC", ACC_ST, 32'h0100_8000, 32'hFFFF_FFFF});
    map.push_back('{AddrLasGain, "LAS_GAIN", ACC_ST, 32'h1200_0000, 32'hBFFF_FFFF});
    map.push_back('{AddrLiaCfg, "LIA_CFG", ACC_ST, 32'h0000_0101, 32'h0001_7F7F});
    map.push_back('{AddrNominalLo, "NOMINAL_LO", ACC_ST, 32'h0, 32'hFFFF_FFFF});
    map.push_back('{AddrNominalHi, "NOMINAL_HI", ACC_ST, 32'h0, 32'h0000_FFFF});
    map.push_back('{AddrDelta, "DELTA", ACC_ST, 32'h0, 32'hFFFF_FFFF});
    map.push_back('{AddrKp, "KP", ACC_ST, 32'h1200_0000, 32'h3FFF_FFFF});
    map.push_back('{AddrKi, "KI", ACC_ST, 32'h1200_0000, 32'h3FFF_FFFF});
    map.push_back('{AddrKd, "KD", ACC_ST, 32'h1200_0000, 32'h3FFF_FFFF});
    map.push_back('{AddrLockThr, "LOCK_THR", ACC_ST, 32'h0, 32'hFFFF_FFFF});
    map.push_back('{AddrUnlockThr, "UNLOCK_THR", ACC_ST, 32'hFFFF_FFFF, 32'hFFFF_FFFF});
    map.push_back('{AddrCounts, "COUNTS", ACC_ST, 32'h0004_0404, 32'h00FF_FFFF});
    map.push_back('{AddrSweepStep, "SWEEP_STEP", ACC_ST, 32'h0, 32'hFFFF_FFFF});
    map.push_back('{AddrSweepCfg, "SWEEP_CFG", ACC_ST, 32'h0000_0101, 32'h0000_FFFF});
    map.push_back('{AddrSweepMin, "SWEEP_MIN", ACC_ST, 32'h0, 32'hFFFF_FFFF});
    map.push_back('{AddrYLo, "Y_LO", ACC_RO, 32'h0, 32'hFFFF_FFFF});
    map.push_back('{AddrYHi, "Y_HI", ACC_RO, 32'h0, 32'hFFFF_FFFF});
    map.push_back('{AddrILo, "I_LO", ACC_RO, 32'h0, 32'hFFFF_FFFF});
    map.push_back('{AddrIHi, "I_HI", ACC_RO, 32'h0, 32'hFFFF_FFFF});
    map.push_back('{AddrDLo, "D_LO", ACC_RO, 32'h0, 32'hFFFF_FFFF});
    map.push_back('{AddrDHi, "D_HI", ACC_RO, 32'h0, 32'hFFFF_FFFF});
    map.push_back('{AddrErrLo, "ERR_LO", ACC_RO, 32'h0, 32'hFFFF_FFFF});
    map.push_back('{AddrErrHi, "ERR_HI", ACC_RO, 32'h0, 32'hFFFF_FFFF});
    map.push_back('{AddrLasInt, "LAS_INT", ACC_RO, 32'h0, 32'hFFFF_FFFF});
    map.push_back('{AddrLasWord, "LAS_WORD", ACC_RO, 32'h0000_8000, 32'hFFFF_FFFF});
    map.push_back('{AddrTodTicks, "TOD_TICKS", ACC_RO, 32'h0, 32'hFFFF_FFFF});
    map.push_back('{AddrTodSec, "TOD_SEC", ACC_RW, 32'h0, 32'hFFFF_FFFF});
    map.push_back('{AddrTps, "TPS", ACC_RW, 32'h1954_FC40, 32'hFFFF_FFFF});
    map.push_back('{AddrPpsWidth, "PPS_WIDTH", ACC_RW, 32'h0288_7FA0, 32'hFFFF_FFFF});
    map.push_back('{AddrStepTicks, "STEP_TICKS", ACC_RW, 32'h0, 32'hFFFF_FFFF});
    map.push_back('{AddrStepFine, "STEP_FINE", ACC_RW, 32'h0, 32'h0000_000F});
    map.push_back('{AddrSlewRate, "SLEW_RATE", ACC_RW, 32'h0, 32'hFFFF_FFFF});
    map.push_back('{AddrSlewTicks, "SLEW_TICKS", ACC_RW, 32'h0, 32'hFFFF_FFFF});
    return map;
  endfunction

  function automatic bit is_staged(bit [11:0] addr);
    return addr >= AddrTGuard && addr <= AddrSweepMin && addr[1:0] == 2'b00;
  endfunction

  function automatic bit [31:0] merge_lanes(bit [31:0] old_value, bit [31:0] data, bit [3:0] strb);
    bit [31:0] result = old_value;
    for (int lane = 0; lane < 4; lane++) begin
      if (strb[lane]) result[lane*8+:8] = data[lane*8+:8];
    end
    return result;
  endfunction

  // interrogation word, clamped when either sum leaves 0 .. 2^48 - 1
  localparam longint WordMax = (64'd1 << 48) - 1;

  typedef struct {
    longint word;
    bit     clamped;
  } int_word_t;

  function automatic int_word_t interrogation_word(longint nominal, longint y, longint x);
    int_word_t result;
    longint sum = nominal + y;
    result.clamped = 0;
    if (sum < 0 || sum > WordMax) begin
      sum = sum < 0 ? 0 : WordMax;
      result.clamped = 1;
    end
    sum += x;
    if (sum < 0 || sum > WordMax) begin
      sum = sum < 0 ? 0 : WordMax;
      result.clamped = 1;
    end
    result.word = sum;
    return result;
  endfunction

  // staging image, indexed by address
  typedef bit [31:0] stage_t[bit [11:0]];

  function automatic stage_t stage_reset();
    stage_t   image;
    reg_map_t map = reg_map();
    foreach (map[i]) if (map[i].access == ACC_ST) image[map[i].addr] = map[i].reset;
    return image;
  endfunction

  typedef struct {
    longint dur[5];
    longint settle;
    longint dark_lead;
    longint ci;
    longint timeout;
    longint sck_half;
    longint capture;
    longint n_det;
    longint det_delay;
    longint n_las;
    longint las_delay;
  } seq_cfg_t;

  function automatic seq_cfg_t decode(stage_t image);
    seq_cfg_t cfg;
    cfg.dur[PhGuard] = longint'(image[AddrTGuard][27:0]);
    cfg.dur[PhPump] = longint'(image[AddrTPump][27:0]);
    cfg.dur[PhDark] = longint'(image[AddrTDark][27:0]);
    cfg.dur[PhDetect] = longint'(image[AddrTDetect][27:0]);
    cfg.dur[PhDead] = longint'(image[AddrTDead][27:0]);
    cfg.settle = longint'(image[AddrGuardCfg][15:0]);
    cfg.dark_lead = longint'(image[AddrGuardCfg][31:16]);
    cfg.ci = longint'(image[AddrAdcConv][9:0]);
    cfg.timeout = longint'(image[AddrAdcConv][25:16]);
    cfg.sck_half = longint'(image[AddrAdcSpi][2:0]);
    cfg.capture = longint'(image[AddrAdcSpi][11:8]);
    cfg.n_det = longint'(image[AddrDetWin][9:0]);
    cfg.det_delay = longint'(image[AddrDetWin][25:16]);
    cfg.n_las = longint'(image[AddrLasWin][9:0]);
    cfg.las_delay = longint'(image[AddrLasWin][25:16]);
    return cfg;
  endfunction

  // commit rules, bit n set when Cn fails
  function automatic bit [13:0] rule_failures(stage_t image);
    bit [13:0] fail = '0;
    seq_cfg_t c = decode(image);
    longint g = c.dur[PhGuard] >> 4;
    longint p = c.dur[PhPump] >> 4;
    longint k = c.dur[PhDark] >> 4;
    longint e = c.dur[PhDetect] >> 4;
    longint x = c.dur[PhDead] >> 4;
    longint mod_half = longint'(image[AddrLasMod][7:0]);
    longint mod_blank = longint'(image[AddrLasMod][23:16]);
    longint p_clk = longint'(image[AddrLiaCfg][6:0]);
    longint p_las = longint'(image[AddrLiaCfg][14:8]);
    bit [23:0] counts = image[AddrCounts][23:0];
    bit [15:0] sweep = image[AddrSweepCfg][15:0];

    for (int ph = 0; ph < 5; ph++) if (c.dur[ph] < 32) fail[0] = 1'b1;
    if (g < LoadOffset + c.settle) fail[1] = 1'b1;
    if (g < c.dark_lead + 2 || c.dark_lead < 1) fail[2] = 1'b1;
    if (x < 2 * c.ci + AluChain) fail[3] = 1'b1;
    if (c.n_det < 1 || c.n_det > 1000 || c.det_delay < 1 ||
        e < c.det_delay + (c.n_det - 1) * c.ci + 1)
      fail[4] = 1'b1;
    if (c.n_las > 1000) fail[5] = 1'b1;
    if (c.n_las > 0 && (c.las_delay < 1 || p < c.las_delay + (c.n_las - 1) * c.ci + 1))
      fail[5] = 1'b1;
    if (c.n_las > 0 && c.dark_lead + c.las_delay < c.ci) fail[6] = 1'b1;
    if (c.n_las > 0 && p - c.las_delay - (c.n_las - 1) * c.ci + k + c.det_delay < c.ci)
      fail[7] = 1'b1;
    if (c.n_las == 0 && c.dark_lead + p + k + c.det_delay < c.ci) fail[7] = 1'b1;
    if (c.ci < c.timeout + 1) fail[8] = 1'b1;
    if (c.ci < 36 * c.sck_half + c.capture + 7 || c.sck_half < 1 || c.capture < 2 ||
        c.capture > 2 * c.sck_half + 1)
      fail[9] = 1'b1;
    if (mod_half < 1 || mod_blank >= mod_half) fail[10] = 1'b1;
    if (image[AddrKp][29:24] < 18 || image[AddrKi][29:24] < 18 || image[AddrKd][29:24] < 18 ||
        image[AddrLasGain][29:24] < 18)
      fail[11] = 1'b1;
    if (p_clk < 1 || p_clk > 64 || p_las < 1 || p_las > 64) fail[12] = 1'b1;
    if (counts[7:0] < 1 || counts[15:8] < 1 || counts[23:16] < 1 || sweep[7:0] < 1 ||
        sweep[15:8] < 1)
      fail[13] = 1'b1;
    return fail;
  endfunction

  // sequencer edge model, positions in sixteenths of a tick
  /* verilator lint_off DECLFILENAME */
  // the models are classes of this package
  class seq_model;
    seq_cfg_t cfg;
    seq_cfg_t staged;
    bit       armed;
    longint   armed_from;
    longint   stop_from;
    bit       running;
    int       phase;
    int       step;
    longint   phase_start;
    longint   phase_fine;
    longint   next_start;
    longint   next_fine;
    longint   cycle_start;
    longint   guard_ticks;
    longint   cycles;
    longint   patterns;
    /* verilator lint_off UNUSEDSIGNAL */
    // read by the testbench
    longint   last_apply;
    /* verilator lint_on UNUSEDSIGNAL */
    longint   cnv_queue   [$];

    function new(seq_cfg_t initial_cfg);
      cfg = initial_cfg;
      running = 0;
      armed = 0;
      stop_from = -1;
      last_apply = -1;
      cycles = 0;
      patterns = 0;
    endfunction

    function longint cycle_length();
      longint total = 0;
      for (int ph = 0; ph < 5; ph++) total += cfg.dur[ph];
      return total;
    endfunction

    function void begin_phase(int ph, longint t, longint fine);
      longint sum = fine + cfg.dur[ph];
      phase = ph;
      phase_start = t;
      phase_fine = fine;
      next_start = t + sum / 16;
      next_fine = sum % 16;
      case (ph)
        PhGuard: begin
          cycle_start = t;
          guard_ticks = sum / 16;
          cnv_queue.push_back(t + guard_ticks - cfg.dark_lead);
        end
        PhPump: begin
          for (longint j = 0; j < cfg.n_las; j++)
          cnv_queue.push_back(t + cfg.las_delay + j * cfg.ci);
        end
        PhDetect: begin
          for (longint j = 0; j < cfg.n_det; j++)
          cnv_queue.push_back(t + cfg.det_delay + j * cfg.ci);
        end
        default: ;
      endcase
    endfunction

    function void start(longint first_guard);
      running = 1;
      step = 0;
      stop_from = -1;
      begin_phase(PhGuard, first_guard, 0);
    endfunction

    function void halt();
      running = 0;
      armed   = 0;
      cnv_queue.delete();
    endfunction

    function void arm(seq_cfg_t next_cfg, longint first_armed_tick);
      staged = next_cfg;
      armed = 1;
      armed_from = first_armed_tick;
    endfunction

    // returns 1 when a cycle ended in this tick's transition
    function bit advance(longint t);
      if (!running || t != next_start) return 0;
      if (phase != PhDead) begin
        begin_phase(phase + 1, t, next_fine);
        return 0;
      end
      cycles++;
      if (step == 3) begin
        patterns++;
        if (armed && armed_from <= t - 1) begin
          cfg = staged;
          armed = 0;
          last_apply = t - 1;
          step = 0;
        end else begin
          step = 0;
        end
      end else begin
        step++;
      end
      if (stop_from >= 0 && t - 1 >= stop_from) begin
        running = 0;
        return 1;
      end
      begin_phase(PhGuard, t, next_fine);
      return 1;
    endfunction

    function bit light();
      return running && (phase == PhPump || phase == PhDetect);
    endfunction

    function longint fine();
      return running ? phase_fine : 0;
    endfunction

    function bit load_tick(longint t);
      return running && t == cycle_start + LoadOffset;
    endfunction

    // start tick of the cycle that begins n cycles after the current one, constant config
    function longint future_cycle_start(int n);
      longint position = cycle_start * 16 + (phase == PhGuard ? phase_fine : 0);
      longint offset = 0;
      if (phase != PhGuard) begin
        // rebuild the current cycle start position from the phase walk
        position = phase_start * 16 + phase_fine;
        for (int ph = phase - 1; ph >= 0; ph--) position -= cfg.dur[ph];
      end
      offset = position + n * cycle_length();
      return offset / 16;
    endfunction
  endclass

  // time-of-day model, one update per tick
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  // the testbench sets and reads several members through the handle
  class tod_model;
    localparam longint FracMask = (64'd1 << 52) - 1;

    longint tps;
    longint width;
    longint ticks;
    longint frac;
    longint sec;
    longint snap_sec;
    longint wraps;

    // increment register, shown in the previous, current and next tick
    longint inc_prev;
    longint inc_now;
    longint inc_y;
    longint tps_next;

    longint slew_rate;
    longint slew_ticks;
    longint slew_left;
    longint armed_rate;
    longint armed_ticks;
    bit     slew_armed;
    bit     slew_active;

    bit     step_armed;
    bit     step_pending;
    int     step_wraps;
    longint step_ticks;
    longint step_fine;
    bit     sec_pending;
    bit [31:0] sec_data;
    bit [3:0] sec_strb;

    longint pps_left;
    bit     pps_rise;
    bit     pps_edge;
    int     pps_fine;

    function new();
      tps = 64'h1954_FC40;
      tps_next = tps;
      width = 64'h0288_7FA0;
      reset_state();
    endfunction

    function void reset_state();
      tps = 64'h1954_FC40;
      tps_next = tps;
      width = 64'h0288_7FA0;
      ticks = 0;
      frac = 0;
      sec = 0;
      snap_sec = 0;
      wraps = 0;
      inc_prev = 0;
      inc_now = 0;
      inc_y = 0;
      slew_rate = 0;
      slew_ticks = 0;
      slew_left = 0;
      armed_rate = 0;
      armed_ticks = 0;
      slew_armed = 0;
      slew_active = 0;
      step_armed = 0;
      step_pending = 0;
      step_wraps = 0;
      sec_pending = 0;
      pps_left = 0;
      pps_rise = 0;
      pps_edge = 0;
      pps_fine = 0;
    endfunction

    // the update made in the previous tick, giving the state shown in this one
    function void update();
      longint sum = frac + inc_prev;
      bit wrapped = 0;
      bit was_high = pps_left > 0;
      ticks += 1 + (sum >>> 52);
      frac = sum & FracMask;
      if (step_pending) begin
        frac += step_fine << 48;
        ticks += step_ticks + (frac >>> 52);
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
      // unstrobed lanes keep the seconds that this update leaves, wrap included
      if (sec_pending) sec = longint'(merge_lanes(32'(sec), sec_data, sec_strb));
      if (pps_left > 0) pps_left--;
      pps_rise = wrapped && !step_pending;
      if (wrapped && step_pending) step_wraps++;
      if (pps_rise) begin
        wraps++;
        pps_left = width;
        pps_fine = ticks >= 1 ? 0 : 15 - int'(frac >>> 48);
      end

      // a wrap during a pulse restarts it without an edge, and a width of 0 gives no pulse
      pps_edge = pps_rise && pps_left > 0 && !was_high;

      // a step takes the update at the end of the tick after its access
      step_pending = step_armed;
      step_armed = 0;
      sec_pending = 0;
      tps = tps_next;
    endfunction

    // events seen in this tick act from the next one
    function void load(longint y);
      inc_y = y;
      if (slew_armed) begin
        slew_armed  = 0;
        slew_rate   = armed_rate;
        slew_ticks  = armed_ticks;
        slew_active = slew_ticks > 0;
        slew_left   = slew_ticks;
      end
    endfunction

    function void slew_start(longint rate, longint length);
      slew_armed  = 1;
      armed_rate  = rate;
      armed_ticks = length;
    endfunction

    function void slew_stop();
      slew_armed  = 0;
      slew_active = 0;
    endfunction

    function void end_of_tick();
      inc_prev = inc_now;
      inc_now  = slew_active ? inc_y + slew_rate : inc_y;
      if (slew_active) begin
        slew_left--;
        if (slew_left <= 0) slew_active = 0;
      end
    endfunction

    function bit pps();
      return pps_left > 0;
    endfunction
  endclass

  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

endpackage
