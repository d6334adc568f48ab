package srv_model_pkg;
  import kfl_pkg::*;

  localparam longint YMax = (64'sd1 <<< 32) - 1;
  localparam longint YMin = -(64'sd1 <<< 32);
  localparam longint DMax = (64'sd1 <<< 47) - 1;
  localparam longint DMin = -(64'sd1 <<< 47);
  localparam longint EMax = (64'sd1 <<< 35) - 1;
  localparam longint EMin = -(64'sd1 <<< 35);
  localparam longint Mask16 = 64'hFFFF;

  typedef enum int {
    CMD_NONE,
    CMD_GO,
    CMD_SWEEP,
    CMD_HOLD,
    CMD_STOP
  } cmd_e;

  // one routine the servo must request for a record
  typedef struct {
    kfl_routine_e routine;
    logic [NumFlags-1:0] flags;
    logic [NumFlags-1:0] care;
  } step_t;

  typedef struct {
    longint mant;
    int shift;
  } gain_t;

  // shadows and controls the servo works with
  typedef struct {
    gain_t kp;
    gain_t ki;
    gain_t kd;
    longint lock_thr;
    longint unlock_thr;
    longint sweep_step;
    longint sweep_min;
    int lock_cnt;
    int unlock_cnt;
    int fault_cnt;
    int span;
    int dwell;
    bit clk_pol;
    bit auto_hold;
    bit auto_sweep;
  } srv_cfg_t;

  function automatic srv_cfg_t cfg_reset();
    srv_cfg_t c;
    c.kp = '{mant: 0, shift: 18};
    c.ki = '{mant: 0, shift: 18};
    c.kd = '{mant: 0, shift: 18};
    c.lock_thr = 0;
    c.unlock_thr = 64'hFFFF_FFFF;
    c.sweep_step = 0;
    c.sweep_min = 0;
    c.lock_cnt = 4;
    c.unlock_cnt = 4;
    c.fault_cnt = 4;
    c.span = 1;
    c.dwell = 1;
    c.clk_pol = 1'b0;
    c.auto_hold = 1'b0;
    c.auto_sweep = 1'b0;
    return c;
  endfunction

  function automatic longint clamp(longint x, longint lo, longint hi);
    if (x < lo) return lo;
    if (x > hi) return hi;
    return x;
  endfunction

  function automatic longint iabs(longint x);
    return (x < 0) ? -x : x;
  endfunction

  // floor(floor(e * K / 2^18) / 2^(k - 18))
  function automatic longint term(longint e, gain_t g);
    return ((e * g.mant) >>> 18) >>> (g.shift - 18);
  endfunction

  function automatic bit applies(cmd_e c, kfl_mode_e m);
    case (c)
      CMD_GO: return m == MODE_IDLE || m == MODE_HOLDOVER;
      CMD_HOLD: return m == MODE_ACQUIRE || m == MODE_LOCKED || m == MODE_SWEEP;
      CMD_SWEEP: return m != MODE_IDLE;
      CMD_STOP: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  class srv_model;
    srv_cfg_t c;

    // servo state
    kfl_mode_e mode;
    longint y;
    longint i;
    longint d;
    longint p;
    longint r;
    longint err;
    bit err_known;
    bit d_sat;

    // last-good copies; the entry copy has two readings until a LOCKED update replaces it
    longint good_i;
    longint good_d;
    longint good_i_alt;
    bit good_alt;
    longint entry_i;

    // detector counters and what the next boundary must do
    int lock_count;
    int unlock_count;
    int fault_count;
    int fault_kept;
    bit fault_due_kept;
    bit pend[cmd_e];
    bit lock_due;
    bit loss_due;
    bit fault_due;
    bit sweep_end;
    bit sweep_ok;

    // sweep search
    int cand;
    int dwell_count;
    longint level;
    longint best;
    longint best_off;
    longint mag;
    longint offset;
    longint won_off;

    // record in progress
    longint value;
    step_t steps[$];

    // values the bus writes of the last routine must carry
    longint wr_err;
    longint wr_p;
    longint wr_i;
    longint wr_g;
    longint wr_fint;
    longint wr_drift;
    longint wr_y;
    longint wr_residue;
    longint wr_level;
    bit last_integ;

    // outcome of the last boundary
    int exp_lock;
    int exp_unlock;
    int exp_holdover;
    int exp_clear;
    bit clear_free;
    string reading;

    function new();
      c = cfg_reset();
      reset();
    endfunction

    function void reset();
      mode = MODE_IDLE;
      y = 0;
      i = 0;
      d = 0;
      p = 0;
      r = 0;
      err = 0;
      err_known = 1'b1;
      d_sat = 1'b0;
      good_i = 0;
      good_d = 0;
      good_i_alt = 0;
      good_alt = 1'b0;
      entry_i = 0;
      lock_count = 0;
      unlock_count = 0;
      fault_count = 0;
      fault_kept = 0;
      pend.delete();
      clear_dues();
      restart_sweep();
      steps.delete();
      exp_lock = 0;
      exp_unlock = 0;
      exp_holdover = 0;
      exp_clear = 0;
      clear_free = 1'b0;
      reading = "";
    endfunction

    function void clear_dues();
      lock_due = 1'b0;
      loss_due = 1'b0;
      fault_due = 1'b0;
      fault_due_kept = 1'b0;
      sweep_end = 1'b0;
      sweep_ok = 1'b0;
    endfunction

    function void restart_sweep();
      cand = 0;
      dwell_count = 0;
      level = 0;
      best = 0;
      best_off = 0;
      mag = 0;
      offset = 0;
    endfunction

    function bit y_at_limit();
      return y == YMax || y == YMin;
    endfunction

    function bit i_at_limit();
      return i == YMax || i == YMin;
    endfunction

    function int last_cand();
      return 2 * c.span;
    endfunction

    // routines a record asks for, in order, and the detector bookkeeping of the record
    function void record(bit valid, bit period, longint val);
      step_t s;
      value = val;
      steps.delete();
      err_known = 1'b0;
      // the second count is the reading in which a mode change keeps the count
      if (mode == MODE_ACQUIRE || mode == MODE_LOCKED) begin
        if (valid) begin
          fault_count = 0;
          fault_kept = 0;
        end else begin
          if (fault_count < 255) fault_count++;
          if (fault_kept < 255) fault_kept++;
          if (c.auto_hold && fault_count >= c.fault_cnt) fault_due = 1'b1;
          if (c.auto_hold && fault_kept >= c.fault_cnt) fault_due_kept = 1'b1;
        end
      end
      case (mode)
        MODE_ACQUIRE, MODE_LOCKED: begin
          if (valid && period) begin
            s.routine = R_SERVO;
            s.flags = '0;
            s.flags[FlagNeg] = c.clk_pol;
            s.care = '0;
            s.care[FlagNeg] = 1'b1;
            steps.push_back(s);
          end
        end
        MODE_SWEEP: begin
          if (valid) begin
            s.routine = R_SWEEP;
            s.flags = '0;
            s.care = '0;
            s.flags[FlagFirst] = dwell_count == 0;
            s.flags[FlagClose] = dwell_count >= c.dwell - 1;
            s.care[FlagFirst] = 1'b1;
            s.care[FlagClose] = 1'b1;
            // the next candidate's sign and growth matter only where a dwell closes
            if (s.flags[FlagClose] && cand != last_cand()) begin
              s.flags[FlagAux] = (cand + 1) % 2 == 1;
              s.flags[FlagNeg] = (cand + 1) % 2 == 0;
              s.care[FlagAux] = 1'b1;
              s.care[FlagNeg] = 1'b1;
            end
            steps.push_back(s);
          end
        end
        default: ;
      endcase
      if (mode != MODE_IDLE) begin
        s.routine = R_DRIFT;
        s.flags = '0;
        s.care = '0;
        steps.push_back(s);
      end
    endfunction

    function void servo();
      longint e;
      longint pt;
      longint it;
      longint gt;
      longint dx;
      bit lock_pass;
      bit unlock_fail;
      e = clamp(c.clk_pol ? -value : value, EMin, EMax);
      pt = term(e, c.kp);
      it = term(e, c.ki);
      gt = term(e, c.kd);
      lock_pass = iabs(e) <= c.lock_thr;
      unlock_fail = iabs(e) > c.unlock_thr;
      last_integ = !unlock_fail && !(y == YMax && it > 0) && !(y == YMin && it < 0);
      wr_err = e;
      wr_p = pt;
      wr_i = it;
      wr_g = gt;
      wr_fint = clamp(i + it, YMin, YMax);
      dx = d + gt;
      wr_drift = clamp(dx, DMin, DMax);
      if (last_integ) begin
        i = wr_fint;
        d = wr_drift;
        d_sat = wr_drift != dx;
      end
      y = clamp(i + pt, YMin, YMax);
      wr_y = y;
      p = pt;
      err = e;
      err_known = 1'b1;
      if (mode == MODE_ACQUIRE) begin
        lock_count = lock_pass ? lock_count + 1 : 0;
        if (lock_count > 255) lock_count = 255;
        if (lock_count >= c.lock_cnt) begin
          lock_due = 1'b1;
          entry_i = i;
        end
      end
      if (mode == MODE_LOCKED) begin
        unlock_count = unlock_fail ? unlock_count + 1 : 0;
        if (unlock_count > 255) unlock_count = 255;
        if (unlock_count >= c.unlock_cnt) loss_due = 1'b1;
        if (lock_pass) begin
          good_i = i;
          good_d = d;
          good_alt = 1'b0;
        end
      end
    endfunction

    function void drift();
      longint s;
      s = r + (d & Mask16);
      r = s & Mask16;
      wr_residue = r;
      i = clamp(i + (d >>> 16) + (s >>> 16), YMin, YMax);
      wr_fint = i;
      y = clamp(i + p, YMin, YMax);
      wr_y = y;
    endfunction

    function void sweep();
      bit first;
      bit close;
      bit aux;
      bit neg;
      first = dwell_count == 0;
      close = dwell_count >= c.dwell - 1;
      aux = (cand + 1) % 2 == 1;
      neg = (cand + 1) % 2 == 0;
      level = first ? value : clamp(level + value, EMin, EMax);
      wr_level = level;
      if (close) begin
        if (cand == 0 || level > best) begin
          best = level;
          best_off = offset;
        end
        mag = clamp(mag + (aux ? c.sweep_step : 0), YMin, YMax);
        offset = clamp(neg ? -mag : mag, YMin, YMax);
        if (cand == last_cand()) begin
          sweep_end = 1'b1;
          sweep_ok = best >= c.sweep_min;
          won_off = best_off;
          if (sweep_ok) i = clamp(i + best_off, YMin, YMax);
        end
        cand++;
        dwell_count = 0;
      end else begin
        dwell_count++;
      end
    endfunction

    function void command(bit go, bit hold, bit sweep_cmd, bit stop);
      if (go) pend[CMD_GO] = 1'b1;
      if (hold) pend[CMD_HOLD] = 1'b1;
      if (sweep_cmd) pend[CMD_SWEEP] = 1'b1;
      if (stop) pend[CMD_STOP] = 1'b1;
    endfunction

    // winner among pending commands; filter drops commands that do not apply first
    function cmd_e winner(bit filter);
      cmd_e order[4] = '{CMD_STOP, CMD_HOLD, CMD_SWEEP, CMD_GO};
      foreach (order[k]) begin
        if (pend.exists(order[k]) && pend[order[k]]) begin
          if (applies(order[k], mode)) return order[k];
          if (!filter) return CMD_NONE;
        end
      end
      return CMD_NONE;
    endfunction

    // mode the boundary gives with a given winning command
    function kfl_mode_e next_mode(cmd_e w);
      case (w)
        CMD_STOP: return MODE_IDLE;
        CMD_HOLD: return MODE_HOLDOVER;
        CMD_SWEEP: return MODE_SWEEP;
        CMD_GO: return MODE_ACQUIRE;
        default: ;
      endcase
      if (loss_due) return c.auto_hold ? MODE_HOLDOVER : (c.auto_sweep ? MODE_SWEEP : MODE_ACQUIRE);
      if (lock_due) return MODE_LOCKED;
      if (fault_due) return MODE_HOLDOVER;
      if (sweep_end && sweep_ok) return MODE_ACQUIRE;
      return mode;
    endfunction

    function void fold();
      i = y;
      p = 0;
    endfunction

    function void enter(kfl_mode_e m);
      if (m != mode) begin
        lock_count = 0;
        unlock_count = 0;
        fault_count = 0;
      end
      if (m == MODE_SWEEP) restart_sweep();
      if (m == MODE_ACQUIRE || m == MODE_SWEEP) exp_clear = 1;
      if (m == MODE_HOLDOVER && mode != MODE_HOLDOVER) exp_holdover = 1;
      mode = m;
    endfunction

    // end of the last tick of a pattern, or a command taking effect with the sequencer
    // stopped; the flags take the other reading of points the specification leaves open
    function void boundary(bit alt_priority, bit alt_entry, bit alt_fault = 1'b0);
      cmd_e w;
      exp_lock = 0;
      exp_unlock = 0;
      exp_holdover = 0;
      exp_clear = 0;
      clear_free = 1'b0;
      reading = "";
      w = winner(!alt_priority);
      if (alt_priority && w != winner(1'b1)) reading = "priority before applicability";
      if (alt_fault && fault_due_kept != fault_due) begin
        reading = {reading, reading == "" ? "" : ", ", "fault count kept over mode changes"};
        fault_due = fault_due_kept;
        fault_count = fault_kept;
      end
      if (w != CMD_NONE) begin
        fold();
        enter(next_mode(w));
      end else if (loss_due) begin
        exp_unlock = 1;
        if (alt_entry && good_alt) begin
          reading = {reading, reading == "" ? "" : ", ", "entry copy taken at the update"};
          good_i = good_i_alt;
        end
        // the restore is a write of d that is not clamped
        i = good_i;
        d = good_d;
        d_sat = 1'b0;
        p = 0;
        y = i;
        enter(next_mode(CMD_NONE));
      end else if (lock_due) begin
        fold();
        good_i = i;
        good_d = d;
        good_i_alt = entry_i;
        good_alt = 1'b1;
        exp_lock = 1;
        enter(MODE_LOCKED);
      end else if (fault_due) begin
        fold();
        enter(MODE_HOLDOVER);
      end else if (sweep_end) begin
        if (sweep_ok) begin
          enter(MODE_ACQUIRE);
          restart_sweep();
        end else begin
          exp_unlock = 1;
          clear_free = 1'b1;
          restart_sweep();
        end
      end
      pend.delete();
      clear_dues();
    endfunction
  endclass

endpackage
