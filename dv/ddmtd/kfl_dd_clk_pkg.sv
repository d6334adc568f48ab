`timescale 1ps / 1ps

package kfl_dd_clk_pkg;

  localparam real Pi = 3.14159265358979323846;

  class kfl_dd_rng;
    longint unsigned state;
    bit have_spare;
    real spare;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'd1;
      have_spare = 1'b0;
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
      real radius;
      if (have_spare) begin
        have_spare = 1'b0;
        return spare;
      end
      u1 = uniform();
      u2 = uniform();
      radius = $sqrt(-2.0 * $ln(u1));
      spare = radius * $sin(2.0 * Pi * u2);
      have_spare = 1'b1;
      return radius * $cos(2.0 * Pi * u2);
    endfunction
  endclass

  // oscillator phase in cycles, kept as a whole count and a fraction so that
  // long runs lose no resolution
  class kfl_dd_osc;
    real nominal_per_ps;
    real offset;
    real tune_per_lsb;
    real tau_ps;
    real center;
    real y;
    real y_target;
    longint whole;
    real frac;

    function new(real nominal_hz);
      nominal_per_ps = nominal_hz * 1.0e-12;
      offset = 0.0;
      tune_per_lsb = 0.0;
      tau_ps = 0.0;
      center = 32768.0;
      y = 0.0;
      y_target = 0.0;
      whole = 0;
      frac = 0.0;
    endfunction

    // a DAC word moves the target frequency, the output follows with tau
    function void load(int unsigned word);
      y_target = offset + tune_per_lsb * (real'(word) - center);
      if (tau_ps <= 0.0) y = y_target;
    endfunction

    function void set_offset(real value);
      y_target = y_target - offset + value;
      offset = value;
      if (tau_ps <= 0.0) y = y_target;
    endfunction

    function void add_cycles(real cycles);
      real total;
      longint carry;
      total = frac + cycles;
      carry = longint'($floor(total));
      whole += carry;
      frac = total - real'(carry);
    endfunction

    // phase advance over dt with the first-order frequency response solved exactly
    function void advance(real dt_ps);
      real decay;
      real cycles;
      if (tau_ps <= 0.0) begin
        cycles = nominal_per_ps * dt_ps * (1.0 + y);
      end else begin
        decay = $exp(-dt_ps / tau_ps);
        cycles = nominal_per_ps * (dt_ps * (1.0 + y_target) + (y - y_target) * tau_ps * (1.0 - decay));
        y = y_target + (y - y_target) * decay;
      end
      add_cycles(cycles);
    endfunction

    function real period_ps();
      return 1.0 / (nominal_per_ps * (1.0 + y));
    endfunction

    // fraction of the cycle at the current time, which is also the beat phase
    // seen by a helper edge
    function real beat_phase(real delay_ps);
      real x;
      x = frac - delay_ps * nominal_per_ps * (1.0 + y);
      return x - $floor(x);
    endfunction

    // level at the current time, with the edge moved later by delay_ps
    function bit level(real delay_ps, real extra_cycles);
      real x;
      x = frac + extra_cycles - delay_ps * nominal_per_ps * (1.0 + y);
      x = x - $floor(x);
      return x < 0.5;
    endfunction
  endclass

endpackage
