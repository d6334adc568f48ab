`timescale 1ps / 1ps

// the package holds several classes, named after their models
// verilator lint_off DECLFILENAME
package kfl_gnss_model_pkg;

  localparam longint ClampMax = (64'sd1 <<< 23) - 1;
  localparam longint ClampMin = -(64'sd1 <<< 23);

  typedef enum int {
    ModeOff = 0,
    ModeAcquire = 1,
    ModeTrack = 2,
    ModeHoldover = 3
  } kfl_gnss_model_mode_e;

  // settings that the servo and the front end use, as plain integers
  typedef struct {
    longint tps;
    bit steer_osc;
    bit saw_sign;
    bit saw_req;
    bit jam_en;
    bit hold_en;
    bit gnss_ok;
    longint delay;
    longint tick_recip;
    longint kp_mant;
    int kp_shift;
    longint ki_mant;
    int ki_shift;
    longint kf_mant;
    int kf_shift;
    longint lock_thr;
    longint unlock_thr;
    int lock_cnt;
    int unlock_cnt;
    int outlier_cnt;
    int reacq_cnt;
    longint freq_thr;
    int freq_cnt;
    longint jam_thr;
    longint y_max;
    longint y_bias;
    longint win;
    int min_high;
    int los_slots;
  } kfl_gnss_model_cfg_t;

  function automatic longint clamp(longint value, longint low, longint high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic longint abs64(longint value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic real abs_real(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // x >>> k for k >= 0, x <<< -k for k < 0
  function automatic longint shift(longint value, int k);
    if (k >= 0) return value >>> k;
    return value <<< (-k);
  endfunction

  function automatic longint sign_extend(longint value, int bits);
    longint m;
    m = 64'sd1 <<< (bits - 1);
    value = value & ((64'sd1 <<< bits) - 1);
    return (value ^ m) - m;
  endfunction

  // gain mantissa and shift for a real gain in y LSB per phase unit, with the
  // mantissa in the top octave of its 18 bits where the shift allows
  function automatic void gain_word(real gain, output longint mant, output int k);
    real m;
    k = 0;
    m = gain;
    while (m < 131072.0 && k < 31) begin
      m = m * 2.0;
      k++;
    end
    while (m >= 262144.0 && k > -16) begin
      m = m / 2.0;
      k--;
    end
    mant = longint'(m);
    if (mant > 262143) mant = 262143;
  endfunction

  function automatic real gain_value(longint mant, int k);
    return real'(mant) * (2.0 ** (-k));
  endfunction

  // time scale position from the increment words and steps seen at the ports,
  // exact in units of 2^-52 tick; tick() runs once per clock edge
  class kfl_gnss_scale;
    longint tps;
    logic signed [127:0] pos;
    longint sec;
    longint inc;
    bit osc;
    longint step_next;
    longint n;

    function new(longint tps_value);
      tps = tps_value;
      osc = 1'b0;
      reset(0);
    endfunction

    function void reset(longint edge_index);
      pos = '0;
      sec = 0;
      inc = 0;
      step_next = 0;
      n = edge_index;
    endfunction

    // edge m: X(m) = X(m-1) + 1 + inc(m-2) + step of tick m-1, then the load
    // of tick m-1 sets inc(m-1)
    function void tick(bit load, longint word);
      logic signed [127:0] modulus;
      modulus = 128'(tps) <<< 52;
      pos = pos + (128'sd1 <<< 52) + 128'(inc) + (128'(step_next) <<< 48);
      step_next = 0;
      while (pos >= modulus) begin
        pos = pos - modulus;
        sec++;
      end
      while (pos < 0) begin
        pos = pos + modulus;
        sec--;
      end
      if (load) inc = osc ? 0 : word;
      n++;
    endfunction

    // a step of j sixteenths in the current tick, seen in the next position
    function void step(longint sixteenths);
      step_next += sixteenths;
    endfunction

    function longint ticks();
      return longint'(pos >>> 52);
    endfunction

    // position floored to a phase unit
    function longint phase();
      return longint'(pos >>> 44);
    endfunction

    function real position();
      return real'(pos) / 4503599627370496.0;
    endfunction
  endclass

  // te of a stamp: position in phase units less the latency, wrapped
  function automatic longint te_of(longint phase_units, longint tps);
    longint s;
    s = phase_units - 384;
    if (s < 0) s += tps * 256;
    if (s >= tps * 128) s -= tps * 256;
    return s;
  endfunction

  // result of one pulse routine
  typedef struct {
    longint te;
    longint te_c;
    longint y;
    longint i;
    bit jam;
    longint jam_step;
    bit lock;
    bit unlock;
    bit updated;
    kfl_gnss_model_mode_e mode;
  } kfl_gnss_pulse_result_t;

  // servo, per pulse, in exact integers
  class kfl_gnss_servo;
    kfl_gnss_model_cfg_t cfg;
    kfl_gnss_model_mode_e mode;
    longint i;
    longint y;
    bit locked;
    int lock_run;
    int unlock_run;
    int freq_run;
    bit prev_valid;
    longint te_c_prev;
    bit after_jam;
    int outlier_run;
    bit clamp_active;
    int jams;
    int pulses;
    int lock_pulse;

    function new();
      mode = ModeOff;
      i = 0;
      y = 0;
      locked = 1'b0;
      lock_run = 0;
      unlock_run = 0;
      freq_run = 0;
      prev_valid = 1'b0;
      te_c_prev = 0;
      after_jam = 1'b0;
      outlier_run = 0;
      clamp_active = 1'b0;
      jams = 0;
      pulses = 0;
      lock_pulse = -1;
    endfunction

    function void set_cfg(kfl_gnss_model_cfg_t value);
      cfg = value;
    endfunction

    function longint sat(longint value);
      return clamp(value, -cfg.y_max, cfg.y_max);
    endfunction

    function void enable();
      mode = ModeAcquire;
      i = cfg.y_bias;
      y = cfg.y_bias;
      prev_valid = 1'b0;
      freq_run = 0;
      locked = 1'b0;
      lock_run = 0;
      unlock_run = 0;
      outlier_run = 0;
      after_jam = 1'b0;
    endfunction

    function longint correction(bit use_qerr, longint qerr);
      if (!use_qerr) return 0;
      return (qerr * cfg.tick_recip + (64'sd1 <<< 23)) >>> 24;
    endfunction

    function longint te_c_of(longint te, bit use_qerr, longint qerr);
      longint corr;
      corr = correction(use_qerr, qerr);
      return cfg.saw_sign ? te + corr - cfg.delay : te - corr - cfg.delay;
    endfunction

    // an outlier seen by the front end
    function bit outlier(output bit unlock);
      unlock = 1'b0;
      if (mode != ModeTrack) return 1'b0;
      outlier_run++;
      if (outlier_run < cfg.outlier_cnt) return 1'b0;
      outlier_run = 0;
      unlock = locked;
      locked = 1'b0;
      lock_run = 0;
      unlock_run = 0;
      mode = ModeAcquire;
      prev_valid = 1'b0;
      freq_run = 0;
      return 1'b1;
    endfunction

    function kfl_gnss_pulse_result_t pulse(longint te, bit use_qerr, longint qerr, bit follows);
      kfl_gnss_pulse_result_t r;
      longint te_c;
      longint e;
      bit skip;
      r.te = te;
      r.jam = 1'b0;
      r.jam_step = 0;
      r.lock = 1'b0;
      r.unlock = 1'b0;
      r.updated = 1'b0;
      te_c = te_c_of(te, use_qerr, qerr);
      r.te_c = te_c;
      e = clamp(te_c, ClampMin, ClampMax);
      clamp_active = (te_c != e);
      skip = after_jam;
      after_jam = 1'b0;
      outlier_run = 0;
      pulses++;

      case (mode)
        ModeAcquire: begin
          if (!skip && follows && prev_valid) begin
            longint d;
            longint dc;
            d = te_c - te_c_prev;
            dc = clamp(d, ClampMin, ClampMax);
            if (abs64(d) > cfg.freq_thr) begin
              i = sat(i - shift(cfg.kf_mant * dc, cfg.kf_shift));
              freq_run = 0;
            end else begin
              freq_run++;
            end
            r.updated = 1'b1;
          end
          y = i;
          te_c_prev = te_c;
          prev_valid = 1'b1;
          if (freq_run >= cfg.freq_cnt) begin
            if (cfg.jam_en && abs64(te_c) > cfg.jam_thr) begin
              longint j;
              longint limit;
              j = -((te_c + 8) >>> 4);
              limit = cfg.tps * 8 - 1;
              r.jam = 1'b1;
              r.jam_step = clamp(j, -limit, limit);
              after_jam = 1'b1;
              jams++;
            end
            mode = ModeTrack;
            freq_run = 0;
            lock_run = 0;
            unlock_run = 0;
          end
        end
        ModeTrack: begin
          if (!skip) begin
            longint p;
            longint step_i;
            bit hold;
            p = -shift(cfg.kp_mant * e, cfg.kp_shift);
            step_i = -shift(cfg.ki_mant * e, cfg.ki_shift);
            hold = clamp_active || (y >= cfg.y_max && step_i > 0) || (y <= -cfg.y_max && step_i < 0);
            if (!hold) i = sat(i + step_i);
            y = sat(i + p);
            r.updated = 1'b1;
          end
          // the pulse after a jam only measures, so it does not count for lock
          if (skip) begin
          end else if (abs64(te_c) <= cfg.lock_thr) lock_run++;
          else lock_run = 0;
          if (skip) begin
          end else if (!locked && lock_run >= cfg.lock_cnt) begin
            locked = 1'b1;
            r.lock = 1'b1;
            unlock_run = 0;
            if (lock_pulse < 0) lock_pulse = pulses;
          end else if (locked) begin
            if (abs64(te_c) > cfg.unlock_thr) unlock_run++;
            else unlock_run = 0;
            if (unlock_run >= cfg.unlock_cnt) begin
              locked = 1'b0;
              r.unlock = 1'b1;
              lock_run = 0;
              unlock_run = 0;
            end
          end
        end
        default: ;
      endcase

      if (mode == ModeOff) y = cfg.y_bias;
      r.y = y;
      r.i = i;
      r.mode = mode;
      return r;
    endfunction
  endclass

  // pulse checks of the front end, for the pulses that the testbench drives
  typedef enum int {
    PulseIgnored,
    PulseDouble,
    PulseOutlier,
    PulseSawMiss,
    PulseAccepted
  } kfl_gnss_check_e;

  class kfl_gnss_front;
    kfl_gnss_model_cfg_t cfg;
    bit ref_valid;
    longint ref_te;
    bit fresh;
    longint qerr;
    int tag;
    longint last_closed;
    bit filled;
    bit prev_filled;
    bit seen;
    int empty_run;
    bit los;
    int overwrites;
    int saw_misses;
    int outliers;
    int doubles;

    function new();
      ref_valid = 1'b0;
      ref_te = 0;
      fresh = 1'b0;
      qerr = 0;
      tag = 0;
      last_closed = -1;
      filled = 1'b0;
      prev_filled = 1'b0;
      seen = 1'b0;
      empty_run = 0;
      los = 1'b0;
      overwrites = 0;
      saw_misses = 0;
      outliers = 0;
      doubles = 0;
    endfunction

    function void set_cfg(kfl_gnss_model_cfg_t value);
      cfg = value;
    endfunction

    function void qerr_write(longint err, int tag_value);
      if (fresh) overwrites++;
      fresh = 1'b1;
      qerr = err;
      tag = tag_value;
    endfunction

    // a slot close; returns 1 when LOS rises
    function bit close();
      bit rose;
      rose = 1'b0;
      last_closed++;
      prev_filled = filled;
      if (!filled) begin
        empty_run++;
        if (empty_run >= cfg.los_slots && !los) begin
          los = 1'b1;
          ref_valid = 1'b0;
          rose = 1'b1;
        end
      end
      filled = 1'b0;
      seen = 1'b0;
      return rose;
    endfunction

    function void jam(longint sixteenths);
      if (ref_valid) ref_te += sixteenths * 16;
    endfunction

    // checks of one qualified pulse; win_en is TRACK or HOLDOVER
    function kfl_gnss_check_e check(longint te, bit win_en, output bit use_qerr, output longint used_qerr,
                                    output bit follows);
      longint slot;
      slot = last_closed + 1;
      use_qerr = 1'b0;
      used_qerr = 0;
      follows = prev_filled;
      if (!cfg.gnss_ok) return PulseIgnored;
      if (seen) begin
        doubles++;
        return PulseDouble;
      end
      seen = 1'b1;
      if (win_en && ref_valid && abs64(te - ref_te) > cfg.win) begin
        outliers++;
        return PulseOutlier;
      end
      if (fresh && tag == int'(slot & 15)) begin
        use_qerr = 1'b1;
        used_qerr = qerr;
        fresh = 1'b0;
      end else begin
        saw_misses++;
        if (cfg.saw_req) return PulseSawMiss;
      end
      ref_te = te;
      ref_valid = 1'b1;
      filled = 1'b1;
      los = 1'b0;
      empty_run = 0;
      return PulseAccepted;
    endfunction
  endclass

endpackage
