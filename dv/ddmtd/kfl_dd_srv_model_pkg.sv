package kfl_dd_srv_model_pkg;
  import kfl_dd_pkg::*;

  localparam longint S40Max = (64'sd1 <<< 39) - 1;
  localparam longint S40Min = -(64'sd1 <<< 39);
  localparam longint S18Max = (64'sd1 <<< 17) - 1;
  localparam longint S18Min = -(64'sd1 <<< 17);
  localparam longint U16Max = 65535;
  localparam int OpenHoldExit = 1;
  localparam int OpenHoldTarget = 2;
  localparam int OpenBiasLeave = 3;

  // latency from grant to response, per operation
  function automatic int mac_latency(kfl_dd_mop_e op);
    case (op)
      MOP_PHASE: return 41;
      MOP_FREQ: return 24;
      MOP_SEARCH: return 12;
      MOP_HOLD: return 5;
      default: return 4;
    endcase
  endfunction

  function automatic longint sx(longint v, int w);
    return (v <<< (64 - w)) >>> (64 - w);
  endfunction

  function automatic longint clamp(longint v, longint lo, longint hi, ref bit clamped);
    clamped = (v > hi) || (v < lo);
    if (v > hi) return hi;
    if (v < lo) return lo;
    return v;
  endfunction

  function automatic longint absl(longint v);
    return v < 0 ? -v : v;
  endfunction

  // floor(x * K / 2^k)
  function automatic longint term(longint x, longint gain, int shift);
    return (x * gain) >>> shift;
  endfunction

  function automatic int nexp_of(logic [NExpW-1:0] nexp);
    if (nexp < NExpW'(10)) return 10;
    if (nexp > NExpW'(16)) return 16;
    return int'(nexp);
  endfunction

  typedef struct {
    longint acc;
    longint out;
    longint avg;
    longint dac;
    bit err_sat;
    bit acc_sat;
    bit acc_held;
    bit out_sat;
    bit out_hi;
    bit out_lo;
    bit avg_sat;
    bit dac_sat;
    bit lock_ok;
    bit unlock_hit;
  } mac_res_t;

  // exact results of one mac operation from its request
  function automatic mac_res_t mac_compute(kfl_dd_mac_req_t r);
    mac_res_t o;
    longint err;
    longint ep;
    longint t0;
    longint p;
    longint exact;
    longint dsum;
    longint step;
    bit gate;
    bit c;

    err = sx(longint'(r.err), FreqW);
    o.acc = sx(longint'(r.acc), IntW);
    o.avg = sx(longint'(r.avg), IntW);
    o.out = 0;
    o.dac = 0;
    {o.err_sat, o.acc_sat, o.acc_held, o.out_sat, o.out_hi, o.out_lo} = '0;
    {o.avg_sat, o.dac_sat, o.lock_ok, o.unlock_hit} = '0;
    exact = 0;

    case (r.op)
      MOP_PHASE, MOP_FREQ: begin
        ep = clamp(r.neg ? -err : err, S18Min, S18Max, c);
        o.err_sat = c;
        o.lock_ok = absl(err) <= longint'(r.lock_thr);
        t0 = term(ep, longint'(r.gain_i), int'(r.shift_i));
        if (r.op == MOP_PHASE) begin
          o.unlock_hit = absl(err) > longint'(r.unlock_thr);
          gate = !((r.stop_hi && t0 > 0) || (r.stop_lo && t0 < 0));
          o.acc_held = !gate;
          o.acc = clamp(o.acc + (gate ? t0 : 0), S40Min, S40Max, c);
          o.acc_sat = c;
          p = term(ep, longint'(r.gain_p), int'(r.shift_p));
          exact = o.acc + p;
        end else begin
          o.acc = clamp(o.acc + t0, S40Min, S40Max, c);
          o.acc_sat = c;
          exact = o.acc;
        end
      end
      MOP_SEARCH: begin
        step = sx(longint'(r.search), DacW) <<< FracW;
        o.acc = clamp(r.neg ? o.acc - step : o.acc + step, S40Min, S40Max, c);
        o.acc_sat = c;
        exact = o.acc;
      end
      MOP_HOLD: begin
        o.dac = clamp(longint'(r.bias) + (o.avg >>> FracW), 0, U16Max, c);
        o.dac_sat = c;
      end
      MOP_AUX_FIRST: begin
        o.acc = clamp(err, S40Min, S40Max, c);
        o.acc_sat = c;
      end
      MOP_AUX_ADD: begin
        o.acc = clamp(o.acc + err, S40Min, S40Max, c);
        o.acc_sat = c;
      end
      default: ;
    endcase

    if (r.op inside {MOP_PHASE, MOP_FREQ, MOP_SEARCH}) begin
      o.out = clamp(exact, S40Min, S40Max, c);
      o.out_sat = c;
      dsum = longint'(r.bias) + (o.out >>> FracW);
      o.dac = clamp(dsum, 0, U16Max, c);
      o.dac_sat = c;
      o.out_hi = (exact >= S40Max) || (dsum >= U16Max);
      o.out_lo = (exact <= S40Min) || (dsum <= 0);
    end

    if (r.op == MOP_PHASE) begin
      t0 = o.acc - o.avg;
      o.avg = clamp(o.avg + (r.upd_avg ? (t0 >>> int'(r.avg_shift)) : 0), S40Min, S40Max, c);
      o.avg_sat = c;
    end
    return o;
  endfunction

  function automatic kfl_dd_loop_cfg_t loop_cfg(kfl_dd_srv_cfg_t cfg, int l);
    return l == LoopHelper ? cfg.helper : cfg.main;
  endfunction

  // inputs of one tick, as sampled at its closing edge
  typedef struct {
    kfl_dd_srv_cfg_t cfg;
    bit [NumLoop-1:0] bias_load;
    bit [NumLoop-1:0] upd_valid;
    kfl_dd_upd_t upd[NumLoop];
    kfl_dd_loss_t loss;
    bit aux_valid;
  } tick_in_t;

  typedef struct {
    kfl_dd_mode_e mode;
    bit locked;
    longint i;
    longint avg;
    bit hi;
    bit lo;
    int cnt_freq;
    int cnt_lock;
    int cnt_unlock;
    bit i_sat;
    bit out_sat;
    bit avg_sat;
    bit dac_sat;

    // queue and search
    bit q_valid;
    kfl_dd_upd_t q;
    bit search_pend;
    bit search_prev;

    // request and operation in flight
    bit req_valid;
    kfl_dd_mop_e req_op;
    kfl_dd_upd_t req_upd;
    bit busy;
    longint rsp_at;
    kfl_dd_mac_req_t run_req;
    longint run_target;
    longint run_slew;
    longint run_n;

    // hold
    bit ramp;
    bit hold_sent;
    bit target_valid;
    longint target;
    longint timer;

    // dac word and strobe as shown in this tick
    longint word;
    bit load;
    bit ev_lock;
    bit ev_unlock;

    // bookkeeping for the testbench
    longint take_tick;
    bit take_idle;
  } loop_t;

  // a load that the specification leaves open, resolved by the design
  typedef struct {
    bit open;
    int kind;
    longint word_a;
    bit load_a;
    longint word_b;
    bit load_b;
  } open_load_t;

  class dd_srv_model;
    loop_t lp[NumLoop];
    longint sp_m;
    bit ev_holdover;
    bit ev_shift_done;
    bit first;
    longint mac_free_at;
    longint tick;

    // filled by step() for the testbench
    bit [NumMacReq-1:0] grant;
    kfl_dd_mac_req_t grant_req[NumLoop];
    bit [NumMacReq-1:0] rsp_due;
    bit [NumLoop-1:0] took;
    bit [NumLoop-1:0] decided;
    kfl_dd_mop_e decided_op[NumLoop];
    bit [NumLoop-1:0] dropped;
    bit [NumLoop-1:0] mode_change;
    kfl_dd_mode_e mode_from[NumLoop];
    bit [NumLoop-1:0] resp_done;
    kfl_dd_mop_e resp_op[NumLoop];
    mac_res_t resp_res[NumLoop];
    bit [NumLoop-1:0] ramp_step;
    bit [NumLoop-1:0] search_edge;
    bit [NumLoop-1:0] pend_at_change;
    open_load_t open_load[NumLoop];
    longint aux_rsp_at;
    bit aux_busy;
    bit sp_moved;
    longint sp_before;

    function new();
      reset();
    endfunction

    function void reset();
      for (int l = 0; l < NumLoop; l++) begin
        lp[l].mode = LOOP_OFF;
        lp[l].locked = 1'b0;
        lp[l].i = 0;
        lp[l].avg = 0;
        lp[l].hi = 1'b0;
        lp[l].lo = 1'b0;
        lp[l].cnt_freq = 0;
        lp[l].cnt_lock = 0;
        lp[l].cnt_unlock = 0;
        {lp[l].i_sat, lp[l].out_sat, lp[l].avg_sat, lp[l].dac_sat} = '0;
        lp[l].q_valid = 1'b0;
        lp[l].q = '0;
        lp[l].search_pend = 1'b0;
        lp[l].search_prev = 1'b0;
        lp[l].req_valid = 1'b0;
        lp[l].req_op = MOP_FREQ;
        lp[l].req_upd = '0;
        lp[l].busy = 1'b0;
        lp[l].rsp_at = -1;
        lp[l].run_req = '0;
        lp[l].run_target = 0;
        lp[l].run_slew = 0;
        lp[l].run_n = 1024;
        lp[l].ramp = 1'b0;
        lp[l].hold_sent = 1'b0;
        lp[l].target_valid = 1'b0;
        lp[l].target = 0;
        lp[l].timer = 0;
        lp[l].word = 'h8000;
        lp[l].load = 1'b0;
        lp[l].ev_lock = 1'b0;
        lp[l].ev_unlock = 1'b0;
        lp[l].take_tick = -1;
        lp[l].take_idle = 1'b0;
        open_load[l] = '{default: 0};
      end
      sp_m = 0;
      ev_holdover = 1'b0;
      ev_shift_done = 1'b0;
      first = 1'b1;
      mac_free_at = 0;
      aux_rsp_at = -1;
      aux_busy = 1'b0;
      tick = 0;
    endfunction

    function bit free(int l);
      return !lp[l].busy && !lp[l].req_valid;
    endfunction

    function bit ready(int l);
      return !lp[l].q_valid;
    endfunction

    function longint target_of(kfl_dd_srv_cfg_t cfg);
      longint n;
      n = 64'sd1 <<< nexp_of(cfg.nexp);
      return longint'(cfg.sp_m) % n;
    endfunction

    function bit slewing(kfl_dd_srv_cfg_t cfg);
      return lp[LoopMain].mode != LOOP_OFF && sp_m != target_of(cfg);
    endfunction

    // request of loop l as the design should present it at its grant
    function kfl_dd_mac_req_t build_req(int l, kfl_dd_srv_cfg_t cfg);
      kfl_dd_mac_req_t r;
      kfl_dd_loop_cfg_t c;
      loop_t s;
      s = lp[l];
      c = loop_cfg(cfg, l);
      r = '0;
      r.op = s.req_op;
      r.neg = c.pol;
      r.acc = IntW'(s.i);
      r.avg = IntW'(s.avg);
      r.bias = c.bias;
      case (s.req_op)
        MOP_FREQ: begin
          r.err = FreqW'(s.req_upd.freq);
          r.gain_i = c.kf;
          r.shift_i = c.kf_shift;
          r.lock_thr = c.freq_thr;
        end
        MOP_PHASE: begin
          r.err = FreqW'(sx(longint'(s.req_upd.phase), PhaseW));
          r.gain_p = c.kp;
          r.shift_p = c.kp_shift;
          r.gain_i = c.ki;
          r.shift_i = c.ki_shift;
          r.lock_thr = (FreqW - 1)'(c.lock_thr);
          r.unlock_thr = c.unlock_thr;
          r.avg_shift = c.avg_shift;
          r.stop_hi = s.hi;
          r.stop_lo = s.lo;
          r.upd_avg = s.locked;
        end
        MOP_SEARCH: r.search = c.search;
        default: ;
      endcase
      return r;
    endfunction

    // enter a mode between updates
    function loop_t enter(loop_t n, int l, kfl_dd_mode_e mode, bit ramp, kfl_dd_srv_cfg_t cfg);
      kfl_dd_mode_e from;
      from = n.mode;
      mode_change[l] = 1'b1;
      mode_from[l] = from;
      n.mode = mode;
      n.cnt_freq = 0;
      n.cnt_lock = 0;
      n.cnt_unlock = 0;
      n.search_pend = 1'b0;
      case (mode)
        LOOP_OFF: begin
          n.i = 0;
          n.avg = 0;
          n.hi = 1'b0;
          n.lo = 1'b0;
          n.locked = 1'b0;
          {n.i_sat, n.out_sat, n.avg_sat, n.dac_sat} = '0;
          n.word = longint'(loop_cfg(cfg, l).bias);
          n.load = 1'b1;
          n.target_valid = 1'b0;
          n.ramp = 1'b0;
        end
        LOOP_HOLD: begin
          n.locked = 1'b0;
          n.ramp = ramp;
          n.hold_sent = 1'b0;
          n.timer = 0;
          n.target_valid = !ramp;
          n.target = n.word;
          if (l == LoopMain) ev_holdover = 1'b1;
        end
        LOOP_FREQ: begin
          if (from == LOOP_HOLD && n.ramp) n.i = n.avg;
          n.target_valid = 1'b0;
          n.ramp = 1'b0;
        end
        default: ;
      endcase
      return n;
    endfunction

    // one tick, from the state shown in it to the state of the next
    function void step(tick_in_t in);
      loop_t s[NumLoop];
      loop_t n[NumLoop];
      bit [NumMacReq-1:0] want;
      kfl_dd_loop_cfg_t c;
      longint nn;
      longint tgt;
      longint d;
      longint distance;
      longint h;
      bit search_in;
      bit lost;
      bit first_load;

      s = lp;
      n = lp;
      grant = '0;
      rsp_due = '0;
      took = '0;
      decided = '0;
      dropped = '0;
      mode_change = '0;
      resp_done = '0;
      ramp_step = '0;
      search_edge = '0;
      pend_at_change = '0;
      sp_moved = 1'b0;
      sp_before = sp_m;
      ev_holdover = 1'b0;
      ev_shift_done = 1'b0;
      for (int l = 0; l < NumLoop; l++) begin
        n[l].load = 1'b0;
        n[l].ev_lock = 1'b0;
        n[l].ev_unlock = 1'b0;
        open_load[l] = '{default: 0};
      end

      // first tick after reset
      first_load = first;
      if (first) begin
        for (int l = 0; l < NumLoop; l++) begin
          n[l].word = longint'(loop_cfg(in.cfg, l).bias);
          n[l].load = 1'b1;
        end
        first = 1'b0;
      end

      // responses
      for (int l = 0; l < NumLoop; l++) begin
        if (s[l].busy && s[l].rsp_at == tick) begin
          mac_res_t r;
          r = mac_compute(s[l].run_req);
          rsp_due[l] = 1'b1;
          resp_done[l] = 1'b1;
          resp_op[l] = s[l].run_req.op;
          resp_res[l] = r;
          n[l].busy = 1'b0;
          c = loop_cfg(in.cfg, l);
          if (s[l].run_req.op == MOP_HOLD) begin
            n[l].target = r.dac;
            n[l].target_valid = 1'b1;
            n[l].timer = 0;
          end else begin
            n[l].i = r.acc;
            n[l].hi = r.out_hi;
            n[l].lo = r.out_lo;
            n[l].i_sat = r.acc_sat;
            n[l].out_sat = r.out_sat;
            n[l].dac_sat = r.dac_sat;
            n[l].word = r.dac;
            n[l].load = 1'b1;
            if (s[l].run_req.op == MOP_FREQ) begin
              n[l].cnt_freq = r.lock_ok ? (s[l].cnt_freq < 255 ? s[l].cnt_freq + 1 : 255) : 0;
              if (r.lock_ok && n[l].cnt_freq >= (c.freq_cnt == 0 ? 1 : int'(c.freq_cnt)) &&
                  (l == LoopHelper || s[LoopHelper].locked ||
                   (in.cfg.helper_ext && s[LoopHelper].mode == LOOP_OFF))) begin
                n[l].mode = LOOP_PHASE;
                n[l].search_pend = 1'b0;
                n[l].cnt_freq = 0;
                n[l].cnt_lock = 0;
                n[l].cnt_unlock = 0;
                mode_change[l] = 1'b1;
                mode_from[l] = LOOP_FREQ;
              end
            end else if (s[l].run_req.op == MOP_PHASE) begin
              if (s[l].locked) begin
                n[l].avg = r.avg;
                n[l].avg_sat = r.avg_sat;
                n[l].cnt_unlock = r.unlock_hit ? s[l].cnt_unlock + 1 : 0;
                if (r.unlock_hit && n[l].cnt_unlock >= (c.unlock_cnt == 0 ? 1 : int'(c.unlock_cnt))) begin
                  n[l].locked = 1'b0;
                  n[l].ev_unlock = 1'b1;
                  n[l].mode = LOOP_FREQ;
                  n[l].search_pend = 1'b0;
                  n[l].cnt_freq = 0;
                  n[l].cnt_lock = 0;
                  n[l].cnt_unlock = 0;
                  mode_change[l] = 1'b1;
                  mode_from[l] = LOOP_PHASE;
                end
              end else begin
                n[l].avg_sat = r.avg_sat;
                n[l].cnt_lock = r.lock_ok ? s[l].cnt_lock + 1 : 0;
                if (r.lock_ok && n[l].cnt_lock >= (c.lock_cnt == 0 ? 1 : int'(c.lock_cnt))) begin
                  n[l].locked = 1'b1;
                  n[l].ev_lock = 1'b1;
                  n[l].avg = r.acc;
                  n[l].cnt_lock = 0;
                end
              end
            end
            // setpoint slew
            if (l == LoopMain && s[l].run_req.op inside {MOP_FREQ, MOP_PHASE}) begin
              nn = s[l].run_n;
              tgt = s[l].run_target;
              d = ((tgt - sp_m) % nn + nn) % nn;
              distance = (d >= nn / 2) ? nn - d : d;
              if (s[l].run_slew == 0 || distance <= s[l].run_slew) begin
                if (sp_m != tgt) ev_shift_done = 1'b1;
                sp_m = tgt;
              end else if (d >= nn / 2) begin
                sp_m = ((sp_m - s[l].run_slew) % nn + nn) % nn;
              end else begin
                sp_m = (sp_m + s[l].run_slew) % nn;
              end
              sp_moved = 1'b1;
            end
          end
        end
      end
      if (aux_busy && aux_rsp_at == tick) begin
        rsp_due[MacPortAux] = 1'b1;
        aux_busy = 1'b0;
      end

      // grant, fixed priority
      want = {in.aux_valid, s[LoopMain].req_valid, s[LoopHelper].req_valid};
      if (tick >= mac_free_at) begin
        for (int p = 0; p < NumMacReq; p++) begin
          if (want[p]) begin
            grant[p] = 1'b1;
            break;
          end
        end
      end
      for (int l = 0; l < NumLoop; l++) begin
        if (grant[l]) begin
          grant_req[l] = build_req(l, in.cfg);
          n[l].req_valid = 1'b0;
          n[l].busy = 1'b1;
          n[l].run_req = grant_req[l];
          n[l].rsp_at = tick + longint'(mac_latency(s[l].req_op));
          n[l].run_n = 64'sd1 <<< nexp_of(in.cfg.nexp);
          n[l].run_target = target_of(in.cfg);
          n[l].run_slew = longint'(in.cfg.slew);
          mac_free_at = n[l].rsp_at;
        end
      end
      if (grant[MacPortAux]) begin
        aux_busy = 1'b1;
        aux_rsp_at = tick + 4;
        mac_free_at = aux_rsp_at;
      end

      // between updates, the first of a mode change, the hold request, the waiting update and a search step
      lost = in.loss.ref_lost;
      for (int l = 0; l < NumLoop; l++) begin
        c = loop_cfg(in.cfg, l);
        search_in = (l == LoopHelper) ? in.loss.ref_search : in.loss.fb_search;
        search_edge[l] = search_in && !s[l].search_prev;
        n[l].search_prev = search_in;
        if (free(l)) begin
          if (!c.enable && s[l].mode != LOOP_OFF) begin
            n[l] = enter(n[l], l, LOOP_OFF, 1'b0, in.cfg);
          end else if (s[l].mode == LOOP_OFF && c.enable) begin
            n[l] = enter(n[l], l, LOOP_FREQ, 1'b0, in.cfg);
          end else if (s[l].mode inside {LOOP_FREQ, LOOP_PHASE} && c.hold) begin
            n[l] = enter(n[l], l, LOOP_HOLD, 1'b1, in.cfg);
          end else if (s[l].mode == LOOP_PHASE && lost && l == LoopHelper) begin
            n[l] = enter(n[l], l, LOOP_HOLD, 1'b0, in.cfg);
          end else if (s[l].mode == LOOP_PHASE && lost && s[l].locked && in.cfg.hold_en) begin
            n[l] = enter(n[l], l, LOOP_HOLD, 1'b1, in.cfg);
          end else if (s[l].mode == LOOP_HOLD && !c.hold && !lost && s[l].target_valid && s[l].word == s[l].target) begin
            n[l] = enter(n[l], l, LOOP_FREQ, 1'b0, in.cfg);
          end else if (s[l].mode == LOOP_HOLD && s[l].ramp && !s[l].hold_sent) begin
            n[l].req_valid = 1'b1;
            n[l].req_op = MOP_HOLD;
            n[l].hold_sent = 1'b1;
            decided[l] = 1'b1;
            decided_op[l] = MOP_HOLD;
          end else if (s[l].q_valid) begin
            n[l].q_valid = 1'b0;
            if (s[l].mode == LOOP_FREQ && s[l].q.freq_ok) begin
              n[l].req_valid = 1'b1;
              n[l].req_op = MOP_FREQ;
              n[l].req_upd = s[l].q;
              decided[l] = 1'b1;
              decided_op[l] = MOP_FREQ;
            end else if (s[l].mode == LOOP_PHASE && s[l].q.phase_ok) begin
              n[l].req_valid = 1'b1;
              n[l].req_op = MOP_PHASE;
              n[l].req_upd = s[l].q;
              decided[l] = 1'b1;
              decided_op[l] = MOP_PHASE;
            end else begin
              dropped[l] = 1'b1;
            end
          end else if (s[l].search_pend && s[l].mode == LOOP_FREQ) begin
            n[l].req_valid = 1'b1;
            n[l].req_op = MOP_SEARCH;
            n[l].search_pend = 1'b0;
            decided[l] = 1'b1;
            decided_op[l] = MOP_SEARCH;
          end
        end
        if (search_edge[l] && s[l].mode == LOOP_FREQ && !mode_change[l]) begin
          n[l].search_pend = 1'b1;
          pend_at_change[l] = 1'b0;
        end else if (search_edge[l] && s[l].mode == LOOP_FREQ) begin
          pend_at_change[l] = 1'b1;
        end

        // hold ramp
        if (s[l].mode == LOOP_HOLD && s[l].target_valid && s[l].ramp) begin
          h = (c.hold_step == 0) ? 1 : longint'(c.hold_step);
          if (s[l].timer + 1 >= h) begin
            n[l].timer = 0;
            ramp_step[l] = 1'b1;
            if (n[l].mode == LOOP_OFF) begin
              // entry to OFF loads BIAS instead
            end else if (s[l].word != s[l].target) begin
              if (n[l].mode == LOOP_HOLD) begin
                n[l].word = s[l].word + (s[l].target > s[l].word ? 1 : -1);
                n[l].load = 1'b1;
              end else begin
                open_load[l] = '{1'b1, OpenHoldExit, s[l].word, 1'b0, s[l].word + (s[l].target > s[l].word ? 1 : -1), 1'b1};
              end
            end else begin
              open_load[l] = '{1'b1, OpenHoldTarget, s[l].word, 1'b0, s[l].word, 1'b1};
            end
          end else begin
            n[l].timer = s[l].timer + 1;
          end
        end

        // bias strobe while OFF
        if (s[l].mode == LOOP_OFF && in.bias_load[l]) begin
          n[l].word = longint'(c.bias);
          n[l].load = 1'b1;
        end
        if (s[l].mode == LOOP_OFF && (in.bias_load[l] || first_load) && mode_change[l])
          open_load[l] = '{1'b1, OpenBiasLeave, n[l].word, 1'b1, s[l].word, 1'b0};

        // queue
        if (in.upd_valid[l] && !s[l].q_valid) begin
          n[l].q_valid = 1'b1;
          n[l].q = in.upd[l];
          took[l] = 1'b1;
          n[l].take_tick = tick;
          n[l].take_idle = free(l) && !s[l].q_valid;
        end
      end

      // setpoint follows the target while MAIN is OFF
      if (s[LoopMain].mode == LOOP_OFF) sp_m = target_of(in.cfg);

      lp = n;
      tick++;
    endfunction

    // the design took the other reading of an open load
    function void take_open(int l, bit b);
      if (b) begin
        lp[l].word = open_load[l].word_b;
        lp[l].load = open_load[l].load_b;
      end
    endfunction
  endclass

endpackage
