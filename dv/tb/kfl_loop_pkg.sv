`timescale 1ps / 1ps

package kfl_loop_pkg;

  localparam real TickPs = 2353.0;
  localparam real Pi = 3.14159265358979323846;
  localparam int unsigned AdcMax = 262143;

  // the carrier is scaled so that one fringe half-width at the configured
  // dark time is exactly 4096 y LSBs, which puts the carrier near 1.2e17 Hz
  // for the 1000.5-tick dark time of the tests
  localparam real HalfWidthLsb = 4096.0;

  // the classes are named for what they model, not for their package
  // verilator lint_off DECLFILENAME

  // xorshift64* keeps the noise sequence identical in every simulator
  class kfl_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'd1;
    endfunction

    function longint unsigned next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function real uniform();
      return (real'(next() >> 11) + 0.5) / 9007199254740992.0;
    endfunction

    function real gauss();
      real u1;
      real u2;
      u1 = uniform();
      u2 = uniform();
      return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * Pi * u2);
    endfunction
  endclass

  // local oscillator, fractional error in y LSBs
  class kfl_osc_model;
    real offset = 0.0;
    real aging_per_tick = 0.0;
    real temp_step = 0.0;
    real temp_tick = -1.0;
    real temp_tau = 1.0;

    function real error_at(real t);
      real e;
      e = offset + aging_per_tick * t;
      if (temp_tick >= 0.0 && t > temp_tick) e += temp_step * (1.0 - $exp(-(t - temp_tick) / temp_tau));
      return e;
    endfunction
  endclass

  // interrogation synthesizer, first-order settle after each load
  class kfl_syn_model;
    real tau = 8.0;
    real from_value = 0.0;
    real to_value = 0.0;
    real load_tick = 0.0;

    function void load(real word, real t);
      from_value = value_at(t);
      to_value = word;
      load_tick = t;
    endfunction

    function real value_at(real t);
      if (t <= load_tick) return from_value;
      return to_value + (from_value - to_value) * $exp(-(t - load_tick) / tau);
    endfunction

    // integral of the offset over [t0, t1], t0 after the last load
    function real integral(real t0, real t1);
      real a;
      real b;
      a = $exp(-(t0 - load_tick) / tau);
      b = $exp(-(t1 - load_tick) / tau);
      return to_value * (t1 - t0) + (from_value - to_value) * tau * (a - b);
    endfunction
  endclass

  // atoms, cell, laser line and photodetector
  class kfl_plant_model;
    // fringe and envelope
    real dark_nominal = 1000.0;
    real envelope_width = 6.0 * HalfWidthLsb;
    real baseline = 60000.0;
    real contrast = 40000.0;
    real baseline_ramp = 0.0;
    real baseline_step = 0.0;
    real baseline_step_tick = -1.0;

    // atomic line, in y LSBs against the nominal word
    real line = 0.0;
    real line_step = 0.0;
    real line_step_tick = -1.0;

    // detector dark level and noise
    real dark_level = 2000.0;
    real dark_ramp = 0.0;
    real dark_noise = 0.0;
    real shot_scale = 0.0;

    // laser absorption line, in DAC LSBs
    real laser_centre = 32768.0;
    real laser_drift = 0.0;
    real laser_width = 2000.0;
    real laser_depth = 0.5;
    real pump_light = 80000.0;

    // constant error override for saturation tests, 0 when unused
    real forced_error = 0.0;

    function real dark_at(real t);
      return dark_level + dark_ramp * t;
    endfunction

    function real line_at(real t);
      if (line_step_tick >= 0.0 && t >= line_step_tick) return line + line_step;
      return line;
    endfunction

    function real baseline_at(real t);
      real b;
      b = baseline + baseline_ramp * t;
      if (baseline_step_tick >= 0.0 && t >= baseline_step_tick) b += baseline_step;
      return b;
    endfunction

    function real absorption(real word, real t);
      real nu;
      nu = (word - laser_centre - laser_drift * t) / laser_width;
      return laser_depth / (1.0 + nu * nu);
    endfunction

    function real pump_level(real word, real t);
      return pump_light * (1.0 - absorption(word, t));
    endfunction

    // detection light for a mean detuning over a dark time of t_dark ticks
    function real detect_level(real detuning, real t_dark, real laser_word, real t, int weight);
      real phase;
      real env;
      real fringe;
      real a;
      if (forced_error != 0.0) return baseline_at(t) + 0.5 * contrast + weight * forced_error;
      a = (laser_depth > 0.0) ? absorption(laser_word, t) / laser_depth : 1.0;
      phase = 0.5 * Pi * detuning * t_dark / (HalfWidthLsb * dark_nominal);
      env = 1.0 / (1.0 + (detuning / envelope_width) * (detuning / envelope_width));
      fringe = 0.5 + 0.5 * $cos(phase);
      return baseline_at(t) * (1.0 - laser_depth * a) + contrast * a * env * fringe;
    endfunction

    function real noise_sigma(real light);
      real shot;
      shot = (light > 0.0) ? shot_scale * $sqrt(light) : 0.0;
      return $sqrt(shot * shot + dark_noise * dark_noise);
    endfunction

    static function int unsigned to_code(real value);
      if (value <= 0.0) return 0;
      if (value >= real'(AdcMax)) return AdcMax;
      return int'(value);
    endfunction
  endclass
  // verilator lint_on DECLFILENAME

endpackage
