// verilator lint_off UNUSEDSIGNAL
// each routine takes the whole settings struct and reads only its own fields
package kfl_gnss_srv_model_pkg;
  import kfl_gnss_pkg::*;

  typedef logic signed [127:0] wide_t;

  localparam wide_t One = 128'sd1;
  localparam wide_t S48Max = (One <<< 47) - 1;
  localparam wide_t S48Min = -(One <<< 47);
  localparam wide_t S64Max = (One <<< 63) - 1;
  localparam wide_t S64Min = -(One <<< 63);
  localparam wide_t S40Max = (One <<< 39) - 1;
  localparam wide_t S40Min = -(One <<< 39);
  localparam wide_t S24Max = (One <<< 23) - 1;
  localparam wide_t S24Min = -(One <<< 23);

  function automatic wide_t sxw(wide_t v, int w);
    return (v <<< (128 - w)) >>> (128 - w);
  endfunction

  function automatic wide_t absw(wide_t v);
    return v < 0 ? -v : v;
  endfunction

  function automatic wide_t sat(wide_t v, wide_t lo, wide_t hi, ref bit clipped);
    clipped = (v > hi) || (v < lo);
    if (v > hi) return hi;
    if (v < lo) return lo;
    return v;
  endfunction

  // x >>> k, a left shift for negative k
  function automatic wide_t shift_k(wide_t v, int k);
    if (k >= 0) return v >>> k;
    return v <<< (-k);
  endfunction

  // sat48((mant * x) >>> k) with the gain's signed k
  function automatic wide_t gain_term(wide_t x, kfl_gnss_gain_t g);
    wide_t prod;
    bit unused;
    prod = wide_t'(g.mant) * x;
    return sat(shift_k(prod, int'(g.shift)), S48Min, S48Max, unused);
  endfunction

  // J = -((te_c + 8) >>> 4), limited to |J| < TPS*8
  function automatic wide_t jam_of(wide_t te_c, logic [TickW-1:0] tps);
    wide_t j;
    wide_t lim;
    bit unused;
    j = -((te_c + 8) >>> 4);
    lim = wide_t'(tps) * 8 - 1;
    return sat(j, -lim, lim, unused);
  endfunction

  function automatic wide_t correction(kfl_gnss_pulse_t pl, logic [RecipW-1:0] recip);
    if (!pl.qerr_use) return 0;
    return (wide_t'(pl.qerr) * wide_t'(recip) + (One <<< 23)) >>> 24;
  endfunction

  // changes between routines counted while events wait; the count clears only in a tick with no event waiting
  localparam int MaxChangesAhead = 4;

  // pulses the pulse queue holds, head and tail; a pulse that finds both full is dropped
  localparam int PulseEntries = 2;

  // bounds in ticks from the event tick, for pulse events at least two ticks apart as the front end sends them
  localparam longint PulseGrantBound = 77;
  localparam longint PulseLoadBound = 124;

  // bounds at the servo's port, where a pulse can follow the one before it in the next tick
  localparam longint PulseGrantPortBound = 78;
  localparam longint PulseLoadPortBound = 125;
  localparam longint CloseGrantBound = 56;
  localparam longint CloseLoadBound = 74;
  localparam longint LonePulseGrantBound = 10;

  // writes of a or d at the servo's own port can go ahead of a window-ending close
  localparam longint CloseLoadPortBound = 78;

  typedef enum int {
    PickNone,
    PickChange,
    PickPulse,
    PickClose,
    PickLoad
  } pick_e;

  // what an idle tick does: one change, or a grant. The close port wins unless the head of the pulse queue
  // arrived before the close, and the queued LOAD runs only when no event waits. pulse_at is the head's
  // event tick
  function automatic pick_e pick_next(bit change_due, int changes_ahead, bit pulse_waits, longint pulse_at,
                                      bit close_waits, longint close_at, bit load_due);
    bit waits;
    waits = pulse_waits || close_waits;
    if (change_due && (!waits || changes_ahead < MaxChangesAhead)) return PickChange;
    if (close_waits && !(pulse_waits && pulse_at < close_at)) return PickClose;
    if (pulse_waits) return PickPulse;
    if (load_due) return PickLoad;
    return PickNone;
  endfunction

  // what a routine or a mode change leaves at its load tick
  typedef struct {
    string kind;
    string op;
    wide_t y;
    wide_t inc;
    wide_t slew;
    bit jam;
    wide_t jam_step;
    kfl_gnss_srv_evt_t evt;
  } result_t;

  // verilator lint_off DECLFILENAME
  class gnss_srv_model;
    // verilator lint_on DECLFILENAME
    kfl_gnss_mode_e mode;
    bit locked;
    wide_t i;
    wide_t y;
    wide_t te_c;
    wide_t prev_te_c;
    bit prev_valid;
    int freq_count;
    int lock_count;
    int unlock_count;
    int outlier_count;
    bit jump_pending;
    int reacq_count;
    bit jam_skip;
    bit clamp;
    bit i_sat;
    bit y_sat;
    bit p_sat;
    bit d_sat;
    bit learned;
    bit learning;
    wide_t sum;
    int n;
    wide_t a;
    wide_t d;
    wide_t p;
    int win_count;
    bit chain;
    bit have_window;
    bit cut;

    // what the last step did, for the testbench's scenario counts
    string note[$];

    function new();
      reset();
    endfunction

    function void reset();
      mode = GM_OFF;
      locked = 0;
      i = 0;
      y = 0;
      te_c = 0;
      prev_te_c = 0;
      prev_valid = 0;
      freq_count = 0;
      lock_count = 0;
      unlock_count = 0;
      outlier_count = 0;
      jump_pending = 0;
      reacq_count = 0;
      jam_skip = 0;
      clamp = 0;
      i_sat = 0;
      y_sat = 0;
      p_sat = 0;
      d_sat = 0;
      learned = 0;
      learning = 0;
      sum = 0;
      n = 0;
      a = 0;
      d = 0;
      p = 0;
      win_count = 0;
      chain = 0;
      have_window = 0;
      cut = 0;
      note.delete();
    endfunction

    function wide_t ymax(kfl_gnss_srv_cfg_t c);
      return wide_t'(c.y_max);
    endfunction

    // load tick values from y and the settings of the routine
    function result_t load_of(string kind, kfl_gnss_srv_cfg_t c);
      result_t r;
      wide_t steered;
      bit unused;
      r.kind = kind;
      r.op = "";
      r.y = y;
      steered = c.steer ? 0 : y;
      r.inc = steered;
      r.slew = sat(steered + wide_t'(c.slew_rate), S48Min, S48Max, unused);
      if (unused) note.push_back("slew word saturated");
      r.jam = 0;
      r.jam_step = 0;
      r.evt = '0;
      return r;
    endfunction

    function void restart_counts();
      jump_pending = 0;
      freq_count = 0;
      lock_count = 0;
      unlock_count = 0;
      outlier_count = 0;
      reacq_count = 0;
    endfunction

    function void stop_learning();
      cut = 1;
    endfunction

    // a close routine takes the cut at its grant; a cut during the routine acts on the next one
    function bit take_cut();
      bit was;
      was = cut;
      cut = 0;
      return was;
    endfunction

    function bit runs(kfl_gnss_srv_cfg_t c, bit los);
      return mode == GM_TRACK && locked && c.learn_en && !los && c.gnss_ok;
    endfunction

    // learning runs, checked in every tick; any tick without it cuts the window
    function bit watch(kfl_gnss_srv_cfg_t c, bit los);
      learning = runs(c, los);
      if (!learning) stop_learning();
      return learning;
    endfunction

    function void do_jam(ref result_t r, kfl_gnss_srv_cfg_t c);
      r.jam = 1;
      r.jam_step = jam_of(te_c, c.tps);
      r.evt.jam = 1;
      jam_skip = 1;
      stop_learning();
      note.push_back(r.jam_step == -((te_c + 8) >>> 4) ? "jam" : "jam at the TPS*8 limit");
    endfunction

    // pulse routine
    function result_t pulse(kfl_gnss_srv_cfg_t c, bit los, kfl_gnss_pulse_t pl);
      result_t r;
      wide_t corr;
      wide_t e;
      wide_t term_p;
      wide_t term_i;
      wide_t next_i;
      bit hold;
      bit clipped;
      bit settled;
      string op;
      kfl_gnss_srv_evt_t ev;
      ev = '0;
      ev.pulse_done = 1;
      settled = 0;

      corr = correction(pl, c.tick_recip);
      if (c.saw_sign) te_c = sat(wide_t'(pl.te) - wide_t'(c.delay) + corr, S40Min, S40Max, clipped);
      else te_c = sat(wide_t'(pl.te) - wide_t'(c.delay) - corr, S40Min, S40Max, clipped);
      if (clipped) note.push_back("te_c saturated to 40 bits");
      clamp = te_c > S24Max || te_c < S24Min;
      e = clamp ? (te_c > 0 ? S24Max : S24Min) : te_c;
      if (clamp) note.push_back("te_c clamped");
      case (mode)
        GM_ACQUIRE: op = jam_skip ? "MEAS" : "ACQ";
        GM_TRACK: op = jam_skip ? "MEAS" : "TRACK";
        default: op = "MEAS";
      endcase

      case (mode)
        GM_OFF: begin
          y = wide_t'(c.y_bias);
        end

        GM_ACQUIRE: begin
          if (jam_skip) begin
            jam_skip = 0;
            note.push_back("pulse after a jam");
          end else if (pl.follows && prev_valid) begin
            wide_t delta;
            wide_t dc;
            delta = te_c - prev_te_c;
            dc = sat(delta, S24Min, S24Max, clipped);
            if (absw(delta) > wide_t'(c.freq_thr)) begin
              i = sat(i - gain_term(dc, c.kf), -ymax(c), ymax(c), i_sat);
              freq_count = 0;
              note.push_back(clipped ? "frequency step clamped" : "frequency step");
              if (i_sat) note.push_back("i saturated in ACQUIRE");
            end else begin
              freq_count++;
              settled = freq_count >= int'(c.freq_cnt);
              note.push_back("frequency within FREQ_THR");
            end
          end else begin
            note.push_back("ACQUIRE pulse without a previous");
          end
          if (op == "ACQ") begin
            y = i;
            y_sat = 0;
          end
          prev_te_c = te_c;
          prev_valid = 1;
        end

        GM_TRACK: begin
          if (jam_skip) begin
            jam_skip = 0;
            note.push_back("pulse after a jam");
          end else begin
            term_p = gain_term(e, c.kp);
            term_i = gain_term(e, c.ki);
            hold = clamp || (y >= ymax(c) && term_i < 0) || (y <= -ymax(c) && term_i > 0);
            if (!hold) i = sat(i - term_i, -ymax(c), ymax(c), i_sat);
            else note.push_back(clamp ? "i held by the clamp" : "i held at the y limit");
            next_i = i;
            y = sat(next_i - term_p, -ymax(c), ymax(c), y_sat);
            if (i_sat && !hold) note.push_back(i > 0 ? "i saturated high" : "i saturated low");
            if (y_sat) note.push_back(y > 0 ? "y saturated high" : "y saturated low");
            if (!locked) begin
              if (absw(te_c) <= wide_t'(c.lock_thr)) lock_count++;
              else lock_count = 0;
              if (lock_count > 0 && lock_count >= int'(c.lock_cnt)) begin
                locked = 1;
                unlock_count = 0;
                ev.lock = 1;
                note.push_back("lock");
              end
            end else begin
              if (absw(te_c) > wide_t'(c.unlock_thr)) unlock_count++;
              else unlock_count = 0;
              if (unlock_count > 0 && unlock_count >= int'(c.unlock_cnt)) begin
                locked = 0;
                lock_count = 0;
                ev.unlock = 1;
                stop_learning();
                note.push_back("unlock");
              end
            end
          end
        end

        default: begin
          reacq_count++;
          if (reacq_count >= int'(c.reacq_cnt)) begin
            ev.recover = 1;
            mode = GM_TRACK;
            i = y;
            restart_counts();
            jam_skip = 0;
            r = load_of("pulse", c);
            if (c.jam_en && absw(te_c) > wide_t'(c.jam_thr)) do_jam(r, c);
            note.push_back(r.jam ? "recover with a jam" : "recover without a jam");
            ev.jam = r.jam;
            r.evt = ev;
            r.op = op;
            return r;
          end
        end
      endcase

      // frequency settled
      if (settled) begin
        r = load_of("pulse", c);
        mode = GM_TRACK;
        restart_counts();
        if (c.jam_en && absw(te_c) > wide_t'(c.jam_thr)) do_jam(r, c);
        note.push_back(r.jam ? "ACQUIRE to TRACK with a jam" : "ACQUIRE to TRACK without a jam");
        ev.jam = r.jam;
        r.evt = ev;
        r.op = op;
        return r;
      end

      r = load_of("pulse", c);
      r.evt = ev;
      r.op = op;
      return r;
    endfunction

    // close routine
    function result_t close(kfl_gnss_srv_cfg_t c, bit los, bit cut_at_grant, kfl_gnss_close_t cl);
      result_t r;
      kfl_gnss_srv_evt_t ev;
      bit running;
      bit clipped;
      string op;
      int w;
      clipped = 0;
      ev = '0;
      w = int'(c.w_exp);
      if (w < 2) w = 2;
      if (w > 16) w = 16;

      running = mode == GM_TRACK && locked && c.learn_en && !los && c.gnss_ok;
      if (cut_at_grant || !running) begin
        if (n > 0) note.push_back("window cut");
        sum = 0;
        n = 0;
        chain = 0;
      end

      if (mode == GM_OFF) begin
        y = wide_t'(c.y_bias);
        r = load_of("close", c);
        r.evt = ev;
        r.op = "LOAD";
        return r;
      end
      op = mode == GM_HOLDOVER ? "HOLD" : running ? "LEARN" : "ADVANCE";

      if (running) begin
        sum = sum + i;
        if (sum > S64Max || sum < S64Min) note.push_back("window sum outside 64 bits");
        n++;
        if (n >= (1 << w)) begin
          wide_t a_new;
          a_new = sat(sum >>> w, S48Min, S48Max, clipped);
          if (chain) begin
            wide_t d_new;
            bit s1;
            bit s2;
            d_new = sat((a_new - a) <<< (16 - w), S48Min, S48Max, s1);
            s2 = 0;
            if (!learned) begin
              note.push_back("first slope");
              d = d_new;
              learned = 1;
              ev.learned = 1;
            end else begin
              d = sat(d + ((d_new - d) >>> int'(c.d_shift)), S48Min, S48Max, s2);
              note.push_back("later slope");
            end
            d_sat = s1 || s2;
            if (d_sat) note.push_back("d saturated");
          end else begin
            note.push_back("window without a slope");
          end
          a = a_new;
          p = sat((a <<< 16) + (d <<< (w - 1)), S64Min, S64Max, p_sat);
          if (p_sat) note.push_back("p saturated");
          if (win_count < (1 << WinCntW) - 1) win_count++;
          have_window = 1;
          chain = 1;
          op = "WINDOW";
          sum = 0;
          n = 0;
          note.push_back($sformatf("window end at W = %0d", w));
        end else begin
          p = sat(p + d, S64Min, S64Max, p_sat);
        end
      end else begin
        p = sat(p + d, S64Min, S64Max, p_sat);
        if (p_sat) note.push_back("p saturated");
      end

      if (mode == GM_HOLDOVER) begin
        if (!cl.filled) reacq_count = 0;
        y = sat((p + (One <<< 15)) >>> 16, -ymax(c), ymax(c), y_sat);
        i = y;
        note.push_back("holdover close");
        if (y_sat) note.push_back("y saturated in HOLDOVER");
      end
      r = load_of("close", c);
      r.evt = ev;
      r.op = op;
      return r;
    endfunction

    // an accepted pulse restarts the outlier count as it arrives
    function void pulse_arrived();
      outlier_count = 0;
    endfunction

    // outlier from the pulse front end, counted as it arrives; the jump waits for a routine boundary
    function void outlier(kfl_gnss_srv_cfg_t c);
      if (mode == GM_TRACK) begin
        outlier_count++;
        if (outlier_count >= int'(c.outlier_cnt)) jump_pending = 1;
      end else if (mode == GM_HOLDOVER) begin
        reacq_count = 0;
        note.push_back("outlier in HOLDOVER");
      end
    endfunction

    // mode changes between routines; returns 1 with a load to expect
    function bit boundary(kfl_gnss_srv_cfg_t c, bit los, ref result_t r, ref kfl_gnss_srv_evt_t ev);
      if (mode != GM_OFF && !c.en) begin
        mode = GM_OFF;
        locked = 0;
        prev_valid = 0;
        jam_skip = 0;
        restart_counts();
        stop_learning();
        y = wide_t'(c.y_bias);
        r = load_of("off", c);
        note.push_back("EN cleared");
        return 1;
      end
      if (mode == GM_OFF && c.en) begin
        mode = GM_ACQUIRE;
        i = wide_t'(c.y_bias);
        y = i;
        i_sat = 0;
        y_sat = 0;
        prev_valid = 0;
        jam_skip = 0;
        restart_counts();
        note.push_back("EN set");
        return 0;
      end
      if (jump_pending && mode == GM_TRACK) begin
        ev.phase_jump = 1;
        if (locked) ev.unlock = 1;
        locked = 0;
        mode = GM_ACQUIRE;
        prev_valid = 0;
        restart_counts();
        stop_learning();
        note.push_back("phase jump");
        return 0;
      end
      if (mode == GM_TRACK && locked && c.hold_en && (los || !c.gnss_ok)) begin
        mode = GM_HOLDOVER;
        ev.holdover = 1;
        reacq_count = 0;
        outlier_count = 0;
        if (!have_window) p = i <<< 16;
        stop_learning();
        note.push_back(los ? "HOLDOVER by LOS" : "HOLDOVER by GNSS_OK");
        return 0;
      end
      return 0;
    endfunction

    // the first change between routines that is due, in priority order, or an empty string
    function string change_due(kfl_gnss_srv_cfg_t c, bit los, bit write_waits);
      if (mode != GM_OFF && !c.en) return "off";
      if (mode == GM_OFF && c.en) return "on";
      if (write_waits) return "write";
      if (jump_pending && mode == GM_TRACK) return "jump";
      if (mode == GM_TRACK && locked && c.hold_en && (los || !c.gnss_ok)) return "holdover";
      return "";
    endfunction

    // routine of a pulse granted now
    function string pulse_op();
      case (mode)
        GM_ACQUIRE: return jam_skip ? "MEAS" : "ACQ";
        GM_TRACK: return jam_skip ? "MEAS" : "TRACK";
        default: return "MEAS";
      endcase
    endfunction

    // routine of a close granted now, with the settings and LOS of the grant tick
    function string close_op(kfl_gnss_srv_cfg_t c, bit los, bit cut_at_grant);
      int w;
      int filled;
      if (mode == GM_OFF) return "LOAD";
      if (mode == GM_HOLDOVER) return "HOLD";
      if (!runs(c, los)) return "ADVANCE";
      w = int'(c.w_exp);
      if (w < 2) w = 2;
      if (w > 16) w = 16;
      filled = (cut_at_grant ? 0 : n) + 1;
      return filled >= (1 << w) ? "WINDOW" : "LEARN";
    endfunction

    // the LOAD routine queued when EN is cleared, with the settings of its grant tick
    function result_t load(kfl_gnss_srv_cfg_t c);
      result_t r;
      if (mode == GM_OFF) y = wide_t'(c.y_bias);
      r = load_of("LOAD routine", c);
      r.op = "LOAD";
      return r;
    endfunction

    // software write of a learned value
    function void learn_write(kfl_gnss_learn_wr_t wr);
      if (wr.a_load) begin
        a = wide_t'(wr.value);
        p = a <<< 16;
        p_sat = 0;
        if (win_count < (1 << WinCntW) - 1) win_count++;
        have_window = 1;
        note.push_back("a written");
      end
      if (wr.d_load) begin
        d = wide_t'(wr.value);
        d_sat = 0;
        learned = 1;
        note.push_back("d written");
      end
    endfunction
  endclass

endpackage
