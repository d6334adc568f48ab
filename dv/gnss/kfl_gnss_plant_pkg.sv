`timescale 1ps / 1ps

// the package holds several classes, named after their models
// verilator lint_off DECLFILENAME
package kfl_gnss_plant_pkg;

  localparam real Pi = 3.14159265358979323846;
  localparam real TickPs = 2353.0;
  localparam real RealTps = 425.0e6;
  localparam real YLsb = 1.0 / 4503599627370496.0;

  // a pin change inside the current tick
  typedef struct {
    real delay_ps;
    logic level;
  } kfl_gnss_pin_t;

  // one pulse of the receiver, in true time (nominal ticks)
  typedef struct {
    int second;
    real tau;
    real width;
    bit main;
    bit present;
    int saw_ps;
    real noise_ps;
    int qerr_ps;
  } kfl_gnss_rx_pulse_t;

  // one QERR write of the software model
  typedef struct {
    int second;
    real tau;
    int err_ps;
    int tag;
  } kfl_gnss_qerr_wr_t;

  class kfl_gnss_rng;
    longint unsigned state;
    bit have_spare;
    real spare;

    function new(longint unsigned seed);
      state = seed ^ 64'hD1B5_4A32_D192_ED03;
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

  // Local oscillator. Simulation ticks n run at the nominal period, and true
  // time tau (in nominal ticks) follows dtau/dn = 1 / (1 + f(n)). The steered
  // part of f settles exponentially onto each loaded word, which is solved in
  // closed form; offset and aging are taken per sub-step of at most MaxStep.
  class kfl_gnss_osc;
    localparam real MaxStep = 256.0;

    real tps;
    real compress;
    real offset;
    real aging;
    real temp_delta;
    real temp_at;
    bit steered;
    real settle;

    real n0;
    real tau0;
    real y0;
    real y_target;

    function new(real tps_value);
      tps = tps_value;
      compress = RealTps / tps_value;
      offset = 0.0;
      aging = 0.0;
      temp_delta = 0.0;
      temp_at = 1.0e30;
      steered = 1'b0;
      settle = 0.0;
      n0 = 0.0;
      tau0 = 0.0;
      y0 = 0.0;
      y_target = 0.0;
    endfunction

    // settings in real-time units, scaled by the compression here
    function void set_offset(real value);
      offset = value;
    endfunction

    function void set_aging(real per_second);
      aging = per_second;
    endfunction

    function void temp_step(real delta, real at_second);
      temp_delta = delta;
      temp_at = at_second;
    endfunction

    function void set_steer(bit enable, real settle_ticks);
      steered = enable;
      settle = settle_ticks;
    endfunction

    // free-running fractional offset at true time tau, compressed
    function real base(real tau);
      real seconds;
      seconds = tau / tps;
      return compress * (offset + aging * seconds + ((seconds >= temp_at) ? temp_delta : 0.0));
    endfunction

    function real steer_at(real n);
      if (!steered) return 0.0;
      if (settle <= 0.0 || n <= n0) return (n <= n0) ? y0 : y_target;
      return y_target + (y0 - y_target) * $exp(-(n - n0) / settle);
    endfunction

    // total fractional offset at tick n, for a tau near that tick
    function real freq(real n, real tau);
      return base(tau) + steer_at(n);
    endfunction

    // true time that h ticks add from tick m, where the steered part is b
    // away from its target and the rest of the offset is a
    function real span(real h, real a, real b);
      if (!steered || settle <= 0.0 || b == 0.0) return h / (1.0 + a);
      return (h + settle * $ln((1.0 + a + b * $exp(-h / settle)) / (1.0 + a + b))) / (1.0 + a);
    endfunction

    function real steer_gap(real m);
      if (!steered || settle <= 0.0) return 0.0;
      return (y0 - y_target) * $exp(-(m - n0) / settle);
    endfunction

    function real steer_base();
      return steered ? y_target : 0.0;
    endfunction

    // true time at tick n (n at or after the last anchor; earlier ticks are
    // taken back at the anchor's rate)
    function real tau_at(real n);
      real m;
      real tau;
      real h;
      real a;
      if (n < n0) return tau0 - (n0 - n) / (1.0 + freq(n0, tau0));
      m = n0;
      tau = tau0;
      while (m < n) begin
        h = n - m;
        if (h > MaxStep) h = MaxStep;
        a = base(tau + 0.5 * h) + steer_base();
        tau += span(h, a, steer_gap(m));
        m += h;
      end
      return tau;
    endfunction

    // tick at which true time reaches tau, as a real tick position
    function real tick_of(real tau_target);
      real m;
      real tau;
      real h;
      real a;
      real b;
      real step;
      if (tau_target <= tau0) return n0 - (tau0 - tau_target) * (1.0 + freq(n0, tau0));
      m = n0;
      tau = tau0;
      forever begin
        a = base(tau + 0.5 * MaxStep) + steer_base();
        b = steer_gap(m);
        step = span(MaxStep, a, b);
        if (tau + step >= tau_target) break;
        tau += step;
        m += MaxStep;
      end
      // solve inside the sub-step
      h = (tau_target - tau) * (1.0 + a + b);
      repeat (4) begin
        real rate;
        rate = 1.0 + a + ((steered && settle > 0.0) ? b * $exp(-h / settle) : 0.0);
        h += (tau_target - tau - span(h, a, b)) * rate;
      end
      return m + h;
    endfunction

    // move the anchor to tick n, so later calls start there
    function void advance(real n);
      real tau;
      real y;
      if (n <= n0) return;
      tau = tau_at(n);
      y = steer_at(n);
      n0 = n;
      tau0 = tau;
      y0 = y;
    endfunction

    // a frequency word taking effect at tick n (OSC steering)
    function void load(real n, real y);
      advance(n);
      y_target = y;
      if (settle <= 0.0) y0 = y;
    endfunction
  endclass

  // GNSS receiver. Pulse k is placed at true time k * TPS + phase + delay,
  // moved to the nearest edge of the receiver's own clock (the sawtooth, which
  // the receiver reports) and by Gaussian noise (which it does not).
  class kfl_gnss_rx;
    kfl_gnss_rng rng;
    real tps;
    real phase;
    real delay;
    real noise_ps;
    real clock_hz;
    real slip;
    real slip_rate;
    real theta;
    real width;
    int report_sign;
    bit saw_on;

    // faults by second
    bit gap[int];
    real glitch_at[int];
    real glitch_width;
    real double_at[int];
    real jump_at[int];
    real delay_at[int];

    function new(longint unsigned seed, real tps_value);
      rng = new(seed);
      tps = tps_value;
      phase = 0.0;
      delay = 0.0;
      noise_ps = 0.0;
      clock_hz = 48.0e6;
      slip = 0.0;
      slip_rate = 0.0;
      theta = 0.0;
      width = 64.0;
      report_sign = 1;
      saw_on = 1'b1;
      glitch_width = 2.0;
    endfunction

    // sawtooth advance per second in receiver clock cycles; a slip near zero
    // holds the error nearly still (a bridge), a slip rate sweeps through one
    function void set_saw(real hz, real cycles_per_second, real cycles_per_second2, real start_cycles);
      clock_hz = hz;
      slip = cycles_per_second;
      slip_rate = cycles_per_second2;
      theta = start_cycles;
      saw_on = 1'b1;
    endfunction

    function real clock_ps();
      return 1.0e12 / clock_hz;
    endfunction

    // second k: its report (also for a gap, with present clear) and the
    // pulses at the pin, appended in time order; call for k = 1, 2, ... in turn
    function void second(int k, output kfl_gnss_rx_pulse_t p, ref kfl_gnss_rx_pulse_t pulses[$]);
      real saw;
      real x;
      if (jump_at.exists(k)) phase += jump_at[k];
      if (delay_at.exists(k)) delay = delay_at[k];
      theta += slip + slip_rate * real'(k);
      x = theta - $floor(theta);
      saw = saw_on ? clock_ps() * (x - 0.5) : 0.0;

      p.second = k;
      p.main = 1'b1;
      p.present = !gap.exists(k);
      p.saw_ps = int'(saw);
      p.noise_ps = (noise_ps > 0.0) ? noise_ps * rng.gauss() : 0.0;
      p.qerr_ps = report_sign * p.saw_ps;
      p.tau = real'(k) * tps + phase + delay + (real'(p.saw_ps) + p.noise_ps) / TickPs;
      p.width = width;

      if (glitch_at.exists(k) && glitch_at[k] < 0.0) pulses.push_back(extra(p, glitch_at[k], glitch_width));
      if (p.present) pulses.push_back(p);
      if (glitch_at.exists(k) && glitch_at[k] >= 0.0) pulses.push_back(extra(p, glitch_at[k], glitch_width));
      if (double_at.exists(k)) pulses.push_back(extra(p, double_at[k], width));
    endfunction

    function kfl_gnss_rx_pulse_t extra(kfl_gnss_rx_pulse_t p, real offset_ticks, real width_ticks);
      kfl_gnss_rx_pulse_t e;
      e = p;
      e.main = 1'b0;
      e.present = 1'b1;
      e.tau = p.tau + offset_ticks;
      e.width = width_ticks;
      return e;
    endfunction
  endclass

  // Software that copies each receiver report into QERR a set time before the
  // pulse, with the tag of the slot the pulse will fall in.
  class kfl_gnss_sw;
    kfl_gnss_rng rng;
    real lead;
    int slot_base;
    bit enabled;

    bit miss[int];
    real late[int];
    int twice[int];
    int tag_shift[int];

    function new(longint unsigned seed);
      rng = new(seed);
      lead = 0.0;
      slot_base = 0;
      enabled = 1'b1;
    endfunction

    // slot number of the pulse of second k; override for a test that moves it
    virtual function int slot_of(int k);
      return k + slot_base;
    endfunction

    // writes that belong to the report of a main pulse, in time order
    function void plan(kfl_gnss_rx_pulse_t p, real ideal_tau, ref kfl_gnss_qerr_wr_t writes[$]);
      kfl_gnss_qerr_wr_t w;
      if (!enabled || miss.exists(p.second)) return;
      w.second = p.second;
      w.err_ps = p.qerr_ps;
      w.tag = slot_of(p.second) & 15;
      if (tag_shift.exists(p.second)) w.tag = (w.tag + tag_shift[p.second]) & 15;
      w.tau = late.exists(p.second) ? ideal_tau + late[p.second] : ideal_tau - lead;
      if (twice.exists(p.second)) begin
        kfl_gnss_qerr_wr_t first;
        first = w;
        first.err_ps = twice[p.second];
        first.tau = w.tau - 0.25 * lead;
        writes.push_back(first);
      end
      writes.push_back(w);
    endfunction
  endclass

  // Oscillator, receiver and software together, as pin changes and QERR
  // writes per simulation tick. Call clock_edge() at every rising clock edge n,
  // after any load() of that edge.
  class kfl_gnss_plant;
    localparam real Lookahead = 1.5;

    kfl_gnss_osc osc;
    kfl_gnss_rx rx;
    kfl_gnss_sw sw;
    real tps;
    real period_ps;
    bit active_low;
    bit running;
    int next_second;
    int last_second;

    kfl_gnss_rx_pulse_t pulses[$];
    kfl_gnss_rx_pulse_t sent[$];
    kfl_gnss_qerr_wr_t writes[$];
    real changes_tau[$];
    int changes_step[$];
    int depth;
    real next_tick;

    function new(longint unsigned seed, real tps_value);
      tps = tps_value;
      period_ps = TickPs;
      osc = new(tps_value);
      rx = new(seed, tps_value);
      sw = new(seed + 64'd101);
      sw.lead = 0.25 * tps_value;
      active_low = 1'b0;
      running = 1'b0;
      next_second = 1;
      last_second = 32'h7FFF_FFFF;
      depth = 0;
      next_tick = -1.0;
    endfunction

    // pulses from second first to second last
    function void start(int first, int last = 32'h7FFF_FFFF);
      next_second = first;
      last_second = last;
      running = 1'b1;
      next_tick = -1.0;
    endfunction

    function void stop();
      running = 1'b0;
    endfunction

    function void load(longint n, logic signed [47:0] word);
      if (!osc.steered) return;
      osc.load(real'(n), real'(word) * YLsb);
      next_tick = -1.0;
    endfunction

    // ideal true time of second k, without sawtooth and noise
    function real ideal(int k);
      return real'(k) * tps + rx.phase + rx.delay;
    endfunction

    function void insert_change(real tau, int step);
      int index;
      index = changes_tau.size();
      while (index > 0 && changes_tau[index-1] > tau) index--;
      changes_tau.insert(index, tau);
      changes_step.insert(index, step);
    endfunction

    function void insert_write(kfl_gnss_qerr_wr_t w);
      int index;
      index = writes.size();
      while (index > 0 && writes[index-1].tau > w.tau) index--;
      writes.insert(index, w);
    endfunction

    // generate the seconds that begin before tau plus a margin
    function void fill(real tau);
      while (running && next_second <= last_second && ideal(next_second) < tau + Lookahead * tps) begin
        kfl_gnss_rx_pulse_t batch[$];
        kfl_gnss_rx_pulse_t report;
        kfl_gnss_qerr_wr_t planned[$];
        rx.second(next_second, report, batch);
        foreach (batch[i]) begin
          insert_change(batch[i].tau, 1);
          insert_change(batch[i].tau + batch[i].width, -1);
        end
        sent.push_back(report);
        sw.plan(report, ideal(next_second), planned);
        foreach (planned[j]) insert_write(planned[j]);
        next_second++;
      end
    endfunction

    function real earliest();
      real t;
      t = 1.0e30;
      if (changes_tau.size() > 0) t = changes_tau[0];
      if (writes.size() > 0 && writes[0].tau < t) t = writes[0].tau;
      return t;
    endfunction

    function void clock_edge(longint n, ref kfl_gnss_pin_t pins[$], ref kfl_gnss_qerr_wr_t due[$]);
      real tau_next;
      real first;
      pins.delete();
      due.delete();
      if (next_tick >= 0.0 && real'(n) + 1.0 <= next_tick) return;

      osc.advance(real'(n));
      tau_next = osc.tau_at(real'(n) + 1.0);
      fill(tau_next);

      while (writes.size() > 0 && writes[0].tau < tau_next) due.push_back(writes.pop_front());
      while (changes_tau.size() > 0 && changes_tau[0] < tau_next) begin
        real at;
        int old_depth;
        kfl_gnss_pin_t pin;
        at = osc.tick_of(changes_tau.pop_front());
        old_depth = depth;
        depth += changes_step.pop_front();
        if ((old_depth == 0) != (depth == 0)) begin
          pin.delay_ps = (at > real'(n)) ? (at - real'(n)) * period_ps : 0.0;
          pin.level = (depth > 0) ^ active_low;
          pins.push_back(pin);
        end
      end

      first = earliest();
      if (running && next_second <= last_second) begin
        real refill;
        refill = ideal(next_second) - Lookahead * tps;
        if (refill < first) first = refill;
      end
      next_tick = (first < 1.0e29) ? $floor(osc.tick_of(first)) : 1.0e30;
    endfunction

    // true time at a tick position, and its distance to the nearest true
    // second in ticks
    function real true_time(real n);
      return osc.tau_at(n);
    endfunction

    function real second_error(real n);
      real tau;
      tau = osc.tau_at(n);
      return tau - tps * $floor(tau / tps + 0.5);
    endfunction
  endclass

endpackage
