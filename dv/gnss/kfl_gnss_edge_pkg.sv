`timescale 1ps / 1ps

// the package holds two models, named after what they model
// verilator lint_off DECLFILENAME
package kfl_gnss_edge_pkg;

  localparam int unsigned PosFracW = 52;
  localparam int unsigned PosPhaseW = 8;
  localparam int unsigned EdgeWordW = 48;
  localparam int unsigned PredFracW = 16;

  typedef logic signed [95:0] tod_pos_t;
  typedef logic signed [EdgeWordW-1:0] y_word_t;
  typedef logic signed [63:0] p_word_t;

  typedef struct {
    longint tick;
    int fine;
    longint sec;
    int fine_divided;
  } pps_edge_t;

  typedef struct {
    longint tick;
    longint slot;
  } slot_close_t;

  typedef struct {
    longint at;
    y_word_t word;
  } word_load_t;

  typedef struct {
    longint at;
    longint sixteenths;
  } tod_step_t;

  typedef struct {
    longint n;
    longint sec;
    tod_pos_t pos;
    longint last_closed;
  } tod_snap_t;

  function automatic bit same_edge(pps_edge_t left, pps_edge_t right);
    return left.tick == right.tick && left.fine == right.fine && left.sec == right.sec;
  endfunction

  function automatic bit same_close(slot_close_t left, slot_close_t right);
    return left.tick == right.tick && left.slot == right.slot;
  endfunction

  // saturating helpers
  function automatic y_word_t sat48(logic signed [127:0] value);
    if (value > 128'sh7FFF_FFFF_FFFF) return 48'sh7FFF_FFFF_FFFF;
    if (value < -128'sh8000_0000_0000) return -48'sh8000_0000_0000;
    return y_word_t'(value);
  endfunction

  function automatic p_word_t sat64(logic signed [127:0] value);
    if (value > 128'sh7FFF_FFFF_FFFF_FFFF) return 64'sh7FFF_FFFF_FFFF_FFFF;
    if (value < -128'sh8000_0000_0000_0000) return 64'sh8000_0000_0000_0000;
    return p_word_t'(value);
  endfunction

  function automatic bit is_sat48(logic signed [127:0] value);
    return value > 128'sh7FFF_FFFF_FFFF || value < -128'sh8000_0000_0000;
  endfunction

  function automatic bit is_sat64(logic signed [127:0] value);
    return value > 128'sh7FFF_FFFF_FFFF_FFFF || value < -128'sh8000_0000_0000_0000;
  endfunction

  function automatic y_word_t sat_ymax(logic signed [127:0] value, y_word_t y_max);
    if (value > 128'(y_max)) return y_max;
    if (value < -128'(y_max)) return -y_max;
    return y_word_t'(value);
  endfunction

  // time scale position X(n) after every clock edge n, from the increment words
  // and steps seen at the block's ports
  class kfl_gnss_edge_model;
    longint tps;
    bit digital;
    int load_lag;
    int step_lag;

    longint n;
    longint sec;
    tod_pos_t pos;
    longint last_closed;

    word_load_t loads[$];
    tod_step_t steps[$];
    tod_snap_t snaps[$];
    pps_edge_t edges[$];
    slot_close_t closes[$];
    int replay_errors;

    // load_lag 1: the update at the end of the load tick still adds the old word
    function new(longint tps_value, bit digital_mode, int load_lag_value = 1, int step_lag_value = 0);
      tps = tps_value;
      digital = digital_mode;
      load_lag = load_lag_value;
      step_lag = step_lag_value;
      n = 0;
      sec = 0;
      pos = '0;
      last_closed = 0;
      replay_errors = 0;
    endfunction

    // the first 1PPS edge with a zero increment lands exactly on the second
    function void anchor(longint tick, longint second);
      n = tick;
      sec = second;
      pos = '0;
      last_closed = second - 1;
    endfunction

    function y_word_t inc_at(longint edge_index);
      y_word_t word;
      word = '0;
      foreach (loads[index]) begin
        if (loads[index].at <= edge_index) word = loads[index].word;
        else break;
      end
      return word;
    endfunction

    function longint step_at(longint edge_index);
      longint total;
      total = 0;
      foreach (steps[index]) if (steps[index].at == edge_index) total += steps[index].sixteenths;
      return total;
    endfunction

    function bit has_step(longint edge_index);
      foreach (steps[index]) if (steps[index].at == edge_index) return 1'b1;
      return 1'b0;
    endfunction

    // a word that freq_load_o carries in tick `tick`
    function void load(longint tick, y_word_t word);
      tod_snap_t snap;
      snap = '{n: n, sec: sec, pos: pos, last_closed: last_closed};
      snaps.push_back(snap);
      if (snaps.size() > 16) void'(snaps.pop_front());
      loads.push_back('{at: tick + 1 + longint'(load_lag), word: digital ? word : '0});
      while (loads.size() > 64) void'(loads.pop_front());
    endfunction

    // the fine code of the exact crossing, with the 1 + y divisor, for comparison
    function int fine_divided(y_word_t inc);
      real r;
      r = position() / (1.0 + real'(longint'(inc)) / 4503599627370496.0);
      return (r < 1.0) ? 15 - int'($floor(16.0 * r)) : 0;
    endfunction

    // one update: from X(n) to X(n+1)
    function void advance_one(output bit edge_seen, output pps_edge_t edge_out, output bit close_seen,
                              output slot_close_t close_out);
      tod_pos_t delta;
      tod_pos_t second_len;
      bit stepped;
      longint half;
      n++;
      half = tps / 2;
      edge_seen = 1'b0;
      close_seen = 1'b0;
      second_len = tod_pos_t'(tps) <<< PosFracW;
      delta = (tod_pos_t'(1) <<< PosFracW) + tod_pos_t'(inc_at(n));
      stepped = has_step(n);
      if (stepped) delta += tod_pos_t'(step_at(n)) <<< (PosFracW - 4);
      pos += delta;
      if (pos >= second_len) begin
        pos -= second_len;
        sec++;
        if (!stepped) begin
          edge_seen = 1'b1;
          edge_out.tick = n;
          edge_out.sec = sec;
          edge_out.fine = (pos < (tod_pos_t'(1) <<< PosFracW)) ? 15 - int'(pos[PosFracW-1-:4]) : 0;
          edge_out.fine_divided = fine_divided(inc_at(n));
        end
      end else if (pos < 0) begin
        pos += second_len;
        sec--;
      end
      if ((pos >>> PosFracW) >= tod_pos_t'(half) && sec > last_closed) begin
        close_seen = 1'b1;
        close_out.tick = n;
        close_out.slot = sec;
        last_closed = sec;
      end
    endfunction

    function void advance(output bit edge_seen, output pps_edge_t edge_out, output bit close_seen,
                          output slot_close_t close_out);
      advance_one(edge_seen, edge_out, close_seen, close_out);
      if (edge_seen) begin
        edges.push_back(edge_out);
        if (edges.size() > 64) void'(edges.pop_front());
      end
      if (close_seen) begin
        closes.push_back(close_out);
        if (closes.size() > 64) void'(closes.pop_front());
      end
    endfunction

    // A jam is known only after its pulse routine has been read back, so it is
    // entered late: the model goes back to the last load at or before the step
    // and runs forward again. Events already given out must not change.
    function void step_late(longint tick, longint sixteenths);
      longint at;
      longint now;
      int pick;
      pps_edge_t replay_edges[$];
      slot_close_t replay_closes[$];
      bit edge_seen;
      pps_edge_t edge_out;
      bit close_seen;
      slot_close_t close_out;
      at = tick + 1 + longint'(step_lag);
      steps.push_back('{at: at, sixteenths: sixteenths});
      while (steps.size() > 16) void'(steps.pop_front());
      if (at > n) return;
      pick = -1;
      foreach (snaps[index]) if (snaps[index].n < at) pick = index;
      if (pick < 0) begin
        replay_errors++;
        return;
      end
      now = n;
      n = snaps[pick].n;
      sec = snaps[pick].sec;
      pos = snaps[pick].pos;
      last_closed = snaps[pick].last_closed;
      while (n < now) begin
        advance_one(edge_seen, edge_out, close_seen, close_out);
        if (edge_seen) replay_edges.push_back(edge_out);
        if (close_seen) replay_closes.push_back(close_out);
      end
      foreach (edges[index]) begin
        if (edges[index].tick <= snaps[pick].n) continue;
        if (replay_edges.size() == 0 || !same_edge(replay_edges[0], edges[index])) replay_errors++;
        else void'(replay_edges.pop_front());
      end
      foreach (closes[index]) begin
        if (closes[index].tick <= snaps[pick].n) continue;
        if (replay_closes.size() == 0 || !same_close(replay_closes[0], closes[index])) replay_errors++;
        else void'(replay_closes.pop_front());
      end
      replay_errors += replay_edges.size() + replay_closes.size();
    endfunction

    // the stamp of a pulse whose detection tick begins at this edge, in phase units
    function longint te_now(longint latency_units);
      longint stamp;
      longint half;
      stamp = longint'(pos >>> (PosFracW - PosPhaseW)) - latency_units;
      if (stamp < 0) stamp += tps * 256;
      half = tps * 128;
      return (stamp < half) ? stamp : stamp - tps * 256;
    endfunction

    // the position in ticks within the second, as a real
    function real position();
      return real'(longint'(pos >>> PosFracW)) + real'(longint'(pos[PosFracW-1:20])) / 4294967296.0;
    endfunction
  endclass

  // learning and prediction, as the close routine runs them
  class kfl_gnss_learn_model;
    int w;
    int d_shift;
    y_word_t y_max;

    p_word_t sum;
    int count;
    y_word_t a;
    y_word_t d;
    p_word_t p;
    bit chain;
    bit have_window;
    int win_count;
    bit learned;
    // the testbench reads these flags through the handle
    // verilator lint_off UNUSEDSIGNAL
    bit sum_overflow;
    bit p_sat;
    bit d_sat;
    bit window_end;
    bit slope_done;
    // verilator lint_on UNUSEDSIGNAL

    function new(int w_value, int d_shift_value, y_word_t y_max_value);
      w = w_value;
      d_shift = d_shift_value;
      y_max = y_max_value;
      sum = '0;
      count = 0;
      a = '0;
      d = '0;
      p = '0;
      chain = 1'b0;
      have_window = 1'b0;
      win_count = 0;
      learned = 1'b0;
      sum_overflow = 1'b0;
      p_sat = 1'b0;
      d_sat = 1'b0;
    endfunction

    function void cut();
      sum = '0;
      count = 0;
      chain = 1'b0;
    endfunction

    function void add_d();
      logic signed [127:0] next_p;
      next_p = 128'(p) + 128'(d);
      p_sat = is_sat64(next_p);
      p = sat64(next_p);
    endfunction

    // one slot close outside OFF, with the integrator of the close's grant tick
    function void close(bit running, y_word_t integ);
      logic signed [127:0] next_sum;
      logic signed [127:0] a_new;
      logic signed [127:0] slope;
      logic signed [127:0] d_new_wide;
      y_word_t d_new;
      logic signed [127:0] d_next;
      logic signed [127:0] next_p;
      window_end = 1'b0;
      slope_done = 1'b0;
      if (!running) begin
        cut();
        add_d();
        return;
      end
      // the window sum is a plain add, which cannot leave 64 bits with W <= 16
      next_sum = 128'(sum) + 128'(integ);
      if (is_sat64(next_sum)) sum_overflow = 1'b1;
      sum = p_word_t'(next_sum);
      count++;
      if (count < (1 << w)) begin
        add_d();
        return;
      end
      window_end = 1'b1;
      a_new = 128'(sat48(128'(sum) >>> w));
      if (chain) begin
        slope = a_new - 128'(a);
        d_new_wide = slope <<< (16 - w);
        d_new = sat48(d_new_wide);
        if (!learned) begin
          d_sat = is_sat48(d_new_wide);
          d = d_new;
        end else begin
          d_next = 128'(d) + ((128'(d_new) - 128'(d)) >>> d_shift);
          d_sat = is_sat48(d_new_wide) || is_sat48(d_next);
          d = sat48(d_next);
        end
        learned = 1'b1;
        slope_done = 1'b1;
      end
      a = y_word_t'(a_new);
      next_p = (128'(a) <<< PredFracW) + (128'(d) <<< (w - 1));
      p_sat = is_sat64(next_p);
      p = sat64(next_p);
      win_count = (win_count + 1) & 32'h0000_FFFF;
      have_window = 1'b1;
      sum = '0;
      count = 0;
      chain = 1'b1;
    endfunction

    // holdover y after the close's p update
    function y_word_t hold_y();
      logic signed [127:0] rounded;
      rounded = (128'(p) + 128'(1 << (PredFracW - 1))) >>> PredFracW;
      return sat_ymax(rounded, y_max);
    endfunction

    function bit hold_y_sat();
      logic signed [127:0] rounded;
      rounded = (128'(p) + 128'(1 << (PredFracW - 1))) >>> PredFracW;
      return rounded >= 128'(y_max) || rounded <= -128'(y_max);
    endfunction

    // holdover entry without a complete window
    function void enter_holdover(y_word_t integ);
      if (!have_window) p = p_word_t'(integ) <<< PredFracW;
    endfunction

    function void write_a(y_word_t value);
      a = value;
      p = p_word_t'(value) <<< PredFracW;
      p_sat = 1'b0;
      win_count = (win_count + 1) & 32'h0000_FFFF;
      have_window = 1'b1;
    endfunction

    function void write_d(y_word_t value);
      d = value;
      d_sat = 1'b0;
      learned = 1'b1;
    endfunction
  endclass

endpackage
