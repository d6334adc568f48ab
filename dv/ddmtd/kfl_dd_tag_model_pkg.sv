package kfl_dd_tag_model_pkg;
  import kfl_dd_pkg::*;

  localparam int unsigned TagMask = (1 << TagW) - 1;
  localparam real Pi = 3.14159265358979323846;

  function automatic int unsigned n_of(kfl_dd_hset_t set);
    int unsigned e;
    e = set.nexp;
    if (e < 10) e = 10;
    if (e > 16) e = 16;
    return 1 << e;
  endfunction

  function automatic int unsigned g_of(kfl_dd_hset_t set);
    return (set.glitch < 2) ? 2 : set.glitch;
  endfunction

  function automatic int unsigned los_of(kfl_dd_hset_t set);
    return ((set.los_beats < 2) ? 2 : set.los_beats) * n_of(set);
  endfunction

  // xorshift64* with a Box-Muller normal, so that a seed gives the same run
  // in every simulator
  class kfl_dd_tag_rng;
    longint unsigned state;
    bit have_spare;
    real spare;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 1;
      have_spare = 1'b0;
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function real uniform();
      return (real'(next() >> 11) + 0.5) / 9007199254740992.0;
    endfunction

    function int unsigned range(int unsigned lo, int unsigned hi);
      return lo + int'(next() % longint'(hi - lo + 1));
    endfunction

    function real gauss();
      real radius;
      real angle;
      if (have_spare) begin
        have_spare = 1'b0;
        return spare;
      end
      radius = $sqrt(-2.0 * $ln(uniform()));
      angle = 2.0 * Pi * uniform();
      spare = radius * $sin(angle);
      have_spare = 1'b1;
      return radius * $cos(angle);
    endfunction
  endclass

  // one sampled clock seen at helper edges. With the helper at f*N/(N+1),
  // the input phase at helper edge k is k*beat - phase cycles modulo 1, and
  // the level is high in the first half of each cycle. Each sample draws its
  // own jitter for the nearest input edge, because consecutive helper edges
  // fall in consecutive input cycles.
  class kfl_dd_tag_input;
    real beat;
    real phase;
    real sigma;
    bit stuck;
    bit stuck_level;
    kfl_dd_tag_rng rng;

    function new(longint unsigned seed);
      rng = new(seed);
      beat = 1.0 / 1024.0;
      phase = 0.0;
      sigma = 0.0;
      stuck = 1'b0;
      stuck_level = 1'b0;
    endfunction

    // period and jitter in ps, helper offset from f*N/(N+1) in parts per million
    function void setup(int unsigned n, real period_ps, real jitter_ps, real phase_cycles,
                        real helper_ppm);
      real ratio;
      ratio = (real'(n) + 1.0) / real'(n) * (1.0 + helper_ppm * 1.0e-6);
      beat  = ratio - 1.0;
      sigma = jitter_ps / period_ps;
      phase = phase_cycles - $floor(phase_cycles);
    endfunction

    function real cycle_phase(longint k);
      real x;
      x = real'(k) * beat - phase;
      return x - $floor(x);
    endfunction

    function bit level(longint k);
      real p;
      real d;
      real j;
      if (stuck) return stuck_level;
      p = cycle_phase(k);
      j = (sigma > 0.0) ? sigma * rng.gauss() : 0.0;
      if (p < 0.25) return (p - j) >= 0.0;
      if (p >= 0.75) return (p - 1.0 - j) >= 0.0;
      d = p - 0.5;
      return (d - j) < 0.0;
    endfunction

    // real helper-edge index of the jitter-free rising beat edge nearest to k
    function real edge_near(real k);
      real m;
      m = $floor(k * beat - phase + 0.5);
      return (m + phase) / beat;
    endfunction
  endclass

  // deglitcher, flags and loss of signal of one channel, stepped once per
  // helper edge with the sample that the edge handles
  class kfl_dd_tag_model;
    bit open;
    int unsigned zero_run;
    int unsigned zeros;
    int unsigned ones;
    int unsigned index;
    int unsigned first_tag;
    longint first_k;

    bit gap;
    bit glitch;
    bit overrun;

    longint timer;
    bit los;
    bit toggle;

    bit valid;
    kfl_dd_stamp_t stamp;
    longint stamp_k;
    bit have_stamp;

    // events of the latest step
    bit ev_open;
    bit ev_close;
    bit ev_abandon;
    bit ev_take;
    bit ev_drop;
    bit ev_expiry;
    bit ev_idle;
    bit ev_los_end;

    function new();
      reset();
    endfunction

    function void reset();
      open = 1'b0;
      zero_run = 0;
      zeros = 0;
      ones = 0;
      index = 0;
      gap = 1'b1;
      glitch = 1'b0;
      overrun = 1'b0;
      timer = 0;
      los = 1'b0;
      toggle = 1'b0;
      valid = 1'b0;
      have_stamp = 1'b0;
      clear_events();
    endfunction

    function void clear_events();
      ev_open = 1'b0;
      ev_close = 1'b0;
      ev_abandon = 1'b0;
      ev_take = 1'b0;
      ev_drop = 1'b0;
      ev_expiry = 1'b0;
      ev_idle = 1'b0;
      ev_los_end = 1'b0;
    endfunction

    // x is the sample taken at edge k, handled here at edge k + 3 with run,
    // the settings, the counter and the crossing's ready as sampled at it
    function void step(bit x, longint k, bit run, kfl_dd_hset_t set, int unsigned count, bit ready);
      int unsigned g;
      int unsigned n;
      int unsigned limit;
      bit was_los;
      g = g_of(set);
      n = n_of(set);
      limit = los_of(set);
      was_los = los;
      clear_events();

      // take or drop of the stamp shown in the cycle before
      if (valid) begin
        if (ready) begin
          ev_take = 1'b1;
          gap = 1'b0;
          glitch = 1'b0;
          overrun = 1'b0;
        end else begin
          ev_drop = 1'b1;
          gap = 1'b1;
          overrun = 1'b1;
        end
      end
      valid = 1'b0;

      if (!run) begin
        ev_idle = 1'b1;
        open = 1'b0;
        zero_run = 0;
        timer = 0;
        los = 1'b0;
        gap = 1'b1;
        return;
      end

      // window
      if (!open) begin
        if (x && zero_run >= g) begin
          ev_open = 1'b1;
          open = 1'b1;
          index = 0;
          zeros = 0;
          ones = 1;
          first_tag = (count - 3) & TagMask;
          first_k = k;
        end else if (x) begin
          zero_run = 0;
        end else if (zero_run < 255) begin
          zero_run++;
        end
      end else begin
        index++;
        if (x) begin
          ones++;
        end else begin
          zeros++;
          ones = 0;
        end
        if (ones >= g) begin
          ev_close = 1'b1;
          open = 1'b0;
          zero_run = 0;
          valid = 1'b1;
          stamp.tag = TagW'((first_tag + zeros) & TagMask);
          stamp.gap = gap;
          stamp.glitch = glitch;
          stamp.overrun = overrun;
          stamp_k = first_k + zeros;
          have_stamp = 1'b1;
        end else if (index == n / 4 - 1) begin
          ev_abandon = 1'b1;
          open = 1'b0;
          zero_run = 0;
          glitch = 1'b1;
          gap = 1'b1;
        end
      end

      // loss of signal
      if (valid) begin
        timer = 0;
        los = 1'b0;
        ev_los_end = was_los;
      end else begin
        timer++;
        if (timer >= limit) begin
          timer = 0;
          ev_expiry = 1'b1;
          los = 1'b1;
          toggle = ~toggle;
          gap = 1'b1;
        end
      end
    endfunction
  endclass

  // delivery rules of one kfl_dd_cdc. Every accepted word arrives once and in
  // order. A word in flight at a reset of either side may be lost, and after a
  // destination reset the latest word may arrive once more.
  class kfl_dd_xfer_check;
    typedef struct {
      longint data;
      realtime t;
      int epoch;
      bit may_lose;
    } word_t;

    string name;
    word_t queue[$];
    longint last;
    bit have_last;
    bit again_ok;
    int epoch;
    int accepted;
    int delivered;
    int lost;
    int again;
    int errors;

    function new(string label);
      name = label;
      have_last = 1'b0;
      again_ok = 1'b0;
      epoch = 0;
      accepted = 0;
      delivered = 0;
      lost = 0;
      again = 0;
      errors = 0;
    endfunction

    function void accept(longint data, realtime t);
      word_t w;
      w.data = data;
      w.t = t;
      w.epoch = epoch;
      w.may_lose = 1'b0;
      queue.push_back(w);
      accepted++;
    endfunction

    function void src_reset();
      foreach (queue[i]) queue[i].may_lose = 1'b1;
      epoch++;
    endfunction

    function void retime();
      epoch++;
    endfunction

    function void dst_reset();
      foreach (queue[i]) queue[i].may_lose = 1'b1;
      again_ok  = have_last;
      have_last = 1'b0;
      epoch++;
    endfunction

    // returns 1 when the word is allowed, with its accept time in t and clean
    // set when no reset or clock change came between
    function bit deliver(longint data, output realtime t, output bit clean);
      t = 0;
      clean = 1'b0;
      while (queue.size() > 1 && queue[0].may_lose && queue[0].data != data) begin
        void'(queue.pop_front());
        lost++;
      end
      if (queue.size() > 0 && queue[0].data == data) begin
        t = queue[0].t;
        clean = (queue[0].epoch == epoch);
        void'(queue.pop_front());
        delivered++;
        again_ok = 1'b0;
        last = data;
        have_last = 1'b1;
        return 1'b1;
      end
      if (again_ok && data == last) begin
        again++;
        again_ok  = 1'b0;
        have_last = 1'b1;
        return 1'b1;
      end
      errors++;
      return 1'b0;
    endfunction

    // words still waiting that no reset excuses
    function int unsigned missing();
      int unsigned count;
      count = 0;
      foreach (queue[i]) if (!queue[i].may_lose) count++;
      return count;
    endfunction
  endclass

endpackage
