`timescale 1ps / 1ps

package kfl_ref_pkg;

  import kfl_pkg::*;

  localparam longint YMax = 64'sd4294967295;
  localparam longint YMin = -64'sd4294967296;
  localparam longint LiaMax = 64'sd34359738367;
  localparam longint LiaMin = -64'sd34359738368;
  localparam longint DriftMax = 64'sd140737488355327;
  localparam longint DriftMin = -64'sd140737488355328;
  localparam longint WordMax = 64'sd281474976710655;
  localparam longint LasIntMax = 64'sd8388607;
  localparam longint LasIntMin = -64'sd8388608;

  function automatic longint clamp(longint value, longint low, longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic longint sat33(longint value);
    return clamp(value, YMin, YMax);
  endfunction

  function automatic longint sat36(longint value);
    return clamp(value, LiaMin, LiaMax);
  endfunction

  function automatic longint sat48(longint value);
    return clamp(value, DriftMin, DriftMax);
  endfunction

  function automatic longint sat_u48(longint value);
    return clamp(value, 0, WordMax);
  endfunction

  function automatic longint abs64(longint value);
    return (value < 0) ? -value : value;
  endfunction

  // floor(e * K / 2^k), the product of every gain
  function automatic longint gain_term(longint e, longint mantissa, int shift);
    return (e * mantissa) >>> shift;
  endfunction

  function automatic int step_weight(int step);
    return (step == 0 || step == 3) ? 1 : -1;
  endfunction

  // verilator lint_off DECLFILENAME
  // the class is named for what it models, not for its package
  // verilator lint_off UNUSEDSIGNAL
  // members read from the testbench are not seen as used inside the package
  // pattern-level model of the lock-ins, servo, modes and words on the
  // integer rules, so words and registers must match the design exactly,
  // with a shadow loop in real arithmetic for the plant-level figures
  class kfl_ref_model;
    // configuration
    longint nominal = 0;
    longint delta = 0;
    int p_clk = 1;
    bit clk_pol = 1'b0;
    longint kp_mantissa = 0;
    longint ki_mantissa = 0;
    longint kd_mantissa = 0;
    int kp_shift = 18;
    int ki_shift = 18;
    int kd_shift = 18;
    longint lock_thr = 0;
    longint unlock_thr = 64'hFFFF_FFFF;
    int lock_cnt = 4;
    int unlock_cnt = 4;
    int fault_cnt = 4;
    longint sweep_step = 0;
    int sweep_span = 1;
    int sweep_dwell = 1;
    longint sweep_min = 0;
    int n_det = 5;
    bit auto_hold = 1'b0;
    bit auto_sweep = 1'b0;

    // laser channel configuration
    int n_las = 0;
    int p_las = 1;
    int mod_half = 2;
    int mod_lag = 0;
    int mod_blank = 0;
    longint las_mantissa = 0;
    int las_shift = 18;
    bit las_pol = 1'b0;
    longint las_bias = 32768;
    longint las_depth = 0;

    // laser channel state
    longint rl = 0;
    longint al = 0;
    int las_count = 0;
    longint lz = 0;
    longint las_mid = 32768;
    longint las_hi = 32768;
    longint las_lo = 32768;
    int las_updates = 0;

    // servo state
    kfl_mode_e mode = MODE_IDLE;
    longint y = 0;
    longint fint = 0;
    longint drift = 0;
    longint pterm = 0;
    longint residue = 0;
    longint err = 0;
    longint last_fint = 0;
    longint last_drift = 0;
    bit lock_lost = 1'b0;
    int lock_count = 0;
    int unlock_count = 0;
    int invalid_run = 0;

    // lock-in state
    longint rc = 0;
    longint ac = 0;
    int valid_count = 0;
    bit cycle_ok[4];

    // sweep state
    longint level = 0;
    longint best = 0;
    longint best_offset = 0;
    longint magnitude = 0;
    longint offset = 0;
    int candidate = 0;
    int dwell_count = 0;

    // pending mode commands and automatic next mode
    bit cmd_go = 1'b0;
    bit cmd_hold = 1'b0;
    bit cmd_sweep = 1'b0;
    bit cmd_stop = 1'b0;
    bit auto_change = 1'b0;
    bit sweep_found = 1'b0;
    kfl_mode_e auto_mode = MODE_IDLE;

    // raw interrupts and counters
    bit [NumIrq-1:0] irq_raw = '0;
    int servo_updates = 0;
    int patterns = 0;
    int valid_patterns = 0;
    bit last_pattern_valid = 1'b0;

    // shadow loop in real arithmetic
    real shadow_y = 0.0;
    real shadow_fint = 0.0;
    real shadow_drift = 0.0;
    real shadow_pterm = 0.0;
    real shadow_last_fint = 0.0;
    real shadow_last_drift = 0.0;
    real shadow_rc = 0.0;
    real shadow_ac = 0.0;

    function void cycle(int step, longint win_sum, longint dark, bit ok, real shadow_sum, real shadow_dark);
      longint value;
      real shadow_value;
      value = win_sum;
      shadow_value = shadow_sum;
      if (mode == MODE_SWEEP) begin
        value = win_sum - longint'(n_det) * dark;
        shadow_value = shadow_sum - real'(n_det) * shadow_dark;
      end else if (step_weight(step) < 0) begin
        value = -value;
        shadow_value = -shadow_value;
      end
      rc = sat36(((step == 0) ? 0 : rc) + value);
      shadow_rc = ((step == 0) ? 0.0 : shadow_rc) + shadow_value;
      cycle_ok[step] = ok;
    endfunction

    function int laser_weight(int j);
      int k;
      int g;
      int r;
      k = j - mod_lag;
      if (k < 0) return 0;
      g = k / mod_half;
      r = k % mod_half;
      if (r < mod_blank) return 0;
      if (n_las - mod_lag < 2 * mod_half * (g / 2 + 1)) return 0;
      return (g % 2 == 0) ? 1 : -1;
    endfunction

    function void laser_cycle(int step, longint las_sum);
      rl = sat36(((step == 0) ? 0 : rl) + las_sum);
    endfunction

    function void laser_servo();
      longint term;
      term = (al * las_mantissa) >>> las_shift;
      lz = clamp(lz + (las_pol ? -term : term), LasIntMin, LasIntMax);
      las_mid = clamp(las_bias + (lz >>> 8), 0, 65535);
      las_hi = clamp(las_mid + las_depth, 0, 65535);
      las_lo = clamp(las_mid - las_depth, 0, 65535);
      al = 0;
      las_count = 0;
      las_updates++;
    endfunction

    function void command(bit go, bit hold, bit sweep, bit stop);
      cmd_go |= go;
      cmd_hold |= hold;
      cmd_sweep |= sweep;
      cmd_stop |= stop;
    endfunction

    // a mode command with the sequencer stopped acts at once
    function void command_now(bit go, bit hold, bit sweep, bit stop);
      command(go, hold, sweep, stop);
      boundary();
    endfunction

    function void pattern_end();
      bit valid;
      bit period;
      longint value;
      real shadow_value;
      int p_eff;

      valid = cycle_ok[0] && cycle_ok[1] && cycle_ok[2] && cycle_ok[3];
      patterns++;
      last_pattern_valid = valid;
      period = 1'b0;
      value = 0;
      shadow_value = 0.0;
      p_eff = (mode == MODE_SWEEP) ? 1 : p_clk;

      // clock lock-in
      if (valid) begin
        valid_patterns++;
        ac = sat36(ac + rc);
        shadow_ac += shadow_rc;
        valid_count++;
        if (valid_count >= p_eff) begin
          period = 1'b1;
          value = ac;
          shadow_value = shadow_ac;
          ac = 0;
          shadow_ac = 0.0;
          valid_count = 0;
        end
      end

      // laser lock-in
      if (valid && n_las > 0) begin
        al = sat36(al + rl);
        las_count++;
        if (las_count >= p_las) laser_servo();
      end

      // servo group
      case (mode)
        MODE_ACQUIRE, MODE_LOCKED: begin
          if (period) servo(value, shadow_value);
          drift_update();
          if (valid) invalid_run = 0;
          else invalid_run++;
          if (auto_hold && invalid_run >= fault_cnt && !auto_change) begin
            auto_change = 1'b1;
            auto_mode = MODE_HOLDOVER;
          end
        end
        MODE_HOLDOVER: drift_update();
        MODE_SWEEP: begin
          if (period) sweep_update(value);
          drift_update();
        end
        default: ;
      endcase

      boundary();
    endfunction

    function void servo(longint value, real shadow_value);
      longint p;
      longint i;
      longint g;
      bit lock_pass;
      bit unlock_fail;
      bit integrate;

      err = sat36(clk_pol ? -value : value);
      p = gain_term(err, kp_mantissa, kp_shift);
      i = gain_term(err, ki_mantissa, ki_shift);
      g = gain_term(err, kd_mantissa, kd_shift);
      lock_pass = abs64(err) <= lock_thr;
      unlock_fail = abs64(err) > unlock_thr;
      integrate = !unlock_fail && !(y == YMax && i > 0) && !(y == YMin && i < 0);
      if (integrate) begin
        fint = sat33(fint + i);
        drift = sat48(drift + g);
      end
      pterm = p;
      y = sat33(fint + pterm);
      servo_updates++;

      // shadow servo
      shadow_value = clk_pol ? -shadow_value : shadow_value;
      shadow_fint += shadow_value * real'(ki_mantissa) / (2.0 ** ki_shift);
      shadow_drift += shadow_value * real'(kd_mantissa) / (2.0 ** kd_shift);
      shadow_pterm = shadow_value * real'(kp_mantissa) / (2.0 ** kp_shift);
      shadow_y = shadow_fint + shadow_pterm;

      // lock detector
      if (mode == MODE_ACQUIRE) begin
        lock_count = lock_pass ? lock_count + 1 : 0;
        if (lock_count >= lock_cnt && !auto_change) begin
          auto_change = 1'b1;
          auto_mode = MODE_LOCKED;
          irq_raw[IrqLock] = 1'b1;
        end
      end else if (mode == MODE_LOCKED) begin
        if (lock_pass) save_last_good();
        unlock_count = unlock_fail ? unlock_count + 1 : 0;
        if (unlock_count >= unlock_cnt && !auto_change) begin
          lock_lost = 1'b1;
          auto_change = 1'b1;
          auto_mode = auto_hold ? MODE_HOLDOVER : (auto_sweep ? MODE_SWEEP : MODE_ACQUIRE);
        end
      end
    endfunction

    function void save_last_good();
      last_fint = fint;
      last_drift = drift;
      shadow_last_fint = shadow_fint;
      shadow_last_drift = shadow_drift;
    endfunction

    function void drift_update();
      longint sum;
      longint carry;
      sum = residue + (drift & 64'hFFFF);
      residue = sum & 64'hFFFF;
      carry = sum >>> 16;
      fint = sat33(fint + (drift >>> 16) + carry);
      y = sat33(fint + pterm);

      shadow_fint += shadow_drift / 65536.0;
      shadow_y = shadow_fint + shadow_pterm;
    endfunction

    // the sweep reads the pattern value through ERR, so ERR shows it
    function void sweep_update(longint value);
      err = value;
      level = sat36(((dwell_count == 0) ? 0 : level) + value);
      dwell_count++;
      if (dwell_count < sweep_dwell) return;

      dwell_count = 0;
      if (candidate == 0 || level > best) begin
        best = level;
        best_offset = offset;
      end
      candidate++;
      if (candidate == 2 * sweep_span + 1) begin
        if (best >= sweep_min) begin
          fint = sat33(fint + best_offset);
          y = sat33(fint);
          if (!auto_change) begin
            auto_change = 1'b1;
            auto_mode = MODE_ACQUIRE;
            sweep_found = 1'b1;
          end
        end else begin
          irq_raw[IrqUnlock] = 1'b1;
        end
        candidate = 0;
        magnitude = 0;
        offset = 0;
      end else begin
        if (candidate % 2 == 1) magnitude = sat33(magnitude + sweep_step);
        offset = sat33((candidate % 2 == 0) ? -magnitude : magnitude);
      end
    endfunction

    // mode change at the end of the last tick of a pattern
    // a command that applies wins over a loss of lock or a sweep end at the same boundary
    function void boundary();
      kfl_mode_e next;
      bit change;
      bit fold;
      next = mode;
      change = 1'b0;
      fold = 1'b1;
      if (cmd_stop) begin
        next = MODE_IDLE;
        change = 1'b1;
      end else if (cmd_hold && (mode == MODE_ACQUIRE || mode == MODE_LOCKED || mode == MODE_SWEEP)) begin
        next = MODE_HOLDOVER;
        change = 1'b1;
      end else if (cmd_sweep && mode != MODE_IDLE && !cmd_hold) begin
        next = MODE_SWEEP;
        change = 1'b1;
      end else if (cmd_go && (mode == MODE_IDLE || mode == MODE_HOLDOVER) && !cmd_hold && !cmd_sweep) begin
        next = MODE_ACQUIRE;
        change = 1'b1;
      end else if (auto_change) begin
        next = auto_mode;
        change = 1'b1;
        if (lock_lost) begin
          irq_raw[IrqUnlock] = 1'b1;
          fint = last_fint;
          drift = last_drift;
          pterm = 0;
          y = fint;
          shadow_fint = shadow_last_fint;
          shadow_drift = shadow_last_drift;
          shadow_pterm = 0.0;
          shadow_y = shadow_fint;
          fold = 1'b0;
        end
        if (sweep_found) fold = 1'b0;
      end
      cmd_go = 1'b0;
      cmd_hold = 1'b0;
      cmd_sweep = 1'b0;
      cmd_stop = 1'b0;
      auto_change = 1'b0;
      lock_lost = 1'b0;
      sweep_found = 1'b0;
      if (change) enter(next, fold);
    endfunction

    function void enter(kfl_mode_e next, bit fold);
      lock_count = 0;
      unlock_count = 0;
      invalid_run = 0;
      if (fold) begin
        fint = y;
        pterm = 0;
        shadow_fint = shadow_y;
        shadow_pterm = 0.0;
      end
      case (next)
        MODE_ACQUIRE: clear_channels();
        MODE_LOCKED: save_last_good();
        MODE_HOLDOVER: irq_raw[IrqHoldover] = 1'b1;
        MODE_SWEEP: begin
          clear_channels();
          candidate = 0;
          magnitude = 0;
          offset = 0;
          dwell_count = 0;
          level = 0;
        end
        default: ;
      endcase
      mode = next;
    endfunction

    // apply clears the lock-ins and runs the laser servo once on the cleared sum
    function void apply();
      clear_channels();
      laser_servo();
    endfunction

    function void clear_channels();
      ac = 0;
      rc = 0;
      valid_count = 0;
      shadow_ac = 0.0;
      shadow_rc = 0.0;
      al = 0;
      rl = 0;
      las_count = 0;
    endfunction

    function longint int_word(int step);
      longint x;
      if (mode == MODE_SWEEP) x = offset;
      else x = (step_weight(step) < 0) ? -delta : delta;
      return sat_u48(sat_u48(nominal + y) + x);
    endfunction

    function bit int_word_clamped(int step);
      longint base;
      longint x;
      if (mode == MODE_SWEEP) x = offset;
      else x = (step_weight(step) < 0) ? -delta : delta;
      base = nominal + y;
      if (base != sat_u48(base)) return 1'b1;
      return (base + x) != sat_u48(base + x);
    endfunction

    function longint out_word();
      return y;
    endfunction

    function real shadow_int_word(int step);
      real x;
      if (mode == MODE_SWEEP) x = real'(offset);
      else x = real'(step_weight(step)) * real'(delta);
      return shadow_y + x;
    endfunction
  endclass
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_on DECLFILENAME

endpackage
