`timescale 1ps / 1ps

module tb_dd_srv;
  import kfl_dd_pkg::*;
  import kfl_dd_srv_model_pkg::*;

  localparam longint Period = 2353;
  localparam longint FirstRise = 1177;
  localparam longint HighTime = 1176;
  int max_errors = 400;
  localparam int MaxShown = 6;
  localparam longint NoTick = -1;

  // system clock, first rise late so that a random start state can be read
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    #(FirstRise + 10 * Period);
    forever begin
      clk = 1'b1;
      #(HighTime) clk = 1'b0;
      #(Period - HighTime);
    end
  end

  // servo and mac
  kfl_dd_srv_cfg_t cfg;
  logic [NumLoop-1:0] bias_load;
  logic [NumLoop-1:0] upd_valid;
  logic [NumLoop-1:0] upd_ready;
  kfl_dd_upd_t upd[NumLoop];
  kfl_dd_loss_t loss;
  logic [NumMacReq-1:0] mac_valid;
  logic [NumMacReq-1:0] mac_ready;
  kfl_dd_mac_req_t mac_req[NumMacReq];
  logic [NumMacReq-1:0] mac_rsp_valid;
  kfl_dd_mac_rsp_t mac_rsp;
  logic [NumLoop-1:0] srv_valid;
  kfl_dd_mac_req_t srv_req[NumLoop];
  logic aux_valid;
  kfl_dd_mac_req_t aux_req;
  logic [PhaseW-2:0] sp_m;
  kfl_dd_srv_stat_t stat;
  kfl_dd_srv_evt_t evt;
  logic [DacW-1:0] dac_word[NumLoop];
  logic [NumLoop-1:0] dac_load;

  kfl_dd_srv #(
      .CFG   (KflDdCfgDefault),
      .cfg_t (kfl_dd_srv_cfg_t),
      .upd_t (kfl_dd_upd_t),
      .loss_t(kfl_dd_loss_t),
      .req_t (kfl_dd_mac_req_t),
      .rsp_t (kfl_dd_mac_rsp_t),
      .stat_t(kfl_dd_srv_stat_t),
      .evt_t (kfl_dd_srv_evt_t)
  ) u_srv (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .bias_load_i    (bias_load),
      .h_upd_valid_i  (upd_valid[LoopHelper]),
      .h_upd_ready_o  (upd_ready[LoopHelper]),
      .h_upd_i        (upd[LoopHelper]),
      .m_upd_valid_i  (upd_valid[LoopMain]),
      .m_upd_ready_o  (upd_ready[LoopMain]),
      .m_upd_i        (upd[LoopMain]),
      .loss_i         (loss),
      .mac_req_valid_o(srv_valid),
      .mac_req_ready_i(mac_ready[MacPortMain:MacPortHelper]),
      .mac_req_o      (srv_req),
      .mac_rsp_valid_i(mac_rsp_valid[MacPortMain:MacPortHelper]),
      .mac_rsp_i      (mac_rsp),
      .sp_m_o         (sp_m),
      .stat_o         (stat),
      .evt_o          (evt),
      .dac_h_word_o   (dac_word[LoopHelper]),
      .dac_h_load_o   (dac_load[LoopHelper]),
      .dac_m_word_o   (dac_word[LoopMain]),
      .dac_m_load_o   (dac_load[LoopMain])
  );

  kfl_dd_mac #(
      .CFG   (KflDdCfgDefault),
      .NumReq(NumMacReq),
      .req_t (kfl_dd_mac_req_t),
      .rsp_t (kfl_dd_mac_rsp_t)
  ) u_mac (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(mac_valid),
      .req_ready_o(mac_ready),
      .req_i      (mac_req),
      .rsp_valid_o(mac_rsp_valid),
      .rsp_o      (mac_rsp)
  );

  assign mac_valid = {aux_valid, srv_valid};
  assign mac_req[MacPortHelper] = srv_req[LoopHelper];
  assign mac_req[MacPortMain] = srv_req[LoopMain];
  assign mac_req[MacPortAux] = aux_req;

  // run state
  dd_srv_model model;
  string test_name;
  longint tick;
  longint budget;
  int errors;
  int shown[string];
  string first_case[string];
  int cov[string];
  int reading[string];
  bit randinit;
  bit randinit_mac;
  bit paced;
  bit burst;
  bit early_exit;
  int aux_rate;
  bit in_reset;
  longint pace_until[NumLoop];
  bit randinit_checked;

  // drivers
  kfl_dd_upd_t pend[NumLoop][$];
  bit [NumLoop-1:0] taken;
  bit aux_taken;
  kfl_dd_mac_req_t cap_req[NumMacReq];
  kfl_dd_mop_e cap_op[NumMacReq];

  // latency bookkeeping
  longint take_at[NumLoop];
  bit take_idle[NumLoop];
  longint decide_at[NumLoop];
  longint grant_at[NumLoop];
  kfl_dd_mop_e run_op[NumLoop];
  longint search_at[NumLoop];
  longint hold_entry_at[NumLoop];
  int lat_min[string];
  int lat_max[string];
  bit other_busy[NumLoop];
  longint last_hold_load[NumLoop];
  longint prev_word[NumLoop];
  bit prev_slewing;
  logic [PhaseW-2:0] prev_sp_m;
  kfl_dd_mode_e prev_main_mode;
  bit [NumLoop-1:0] hold_step_changed;
  bit [NumLoop-1:0] exit_waited;
  logic [HoldStepW-1:0] last_hold_step[NumLoop];

  function automatic void fail(string kind, string message);
    errors++;
    if (!shown.exists(kind)) begin
      shown[kind] = 0;
      first_case[kind] = $sformatf("tick %0d: %s", tick, message);
    end
    if (shown[kind] < MaxShown) $error("tick %0d [%s] %s", tick, kind, message);
    shown[kind]++;
    if (errors >= max_errors) begin
      summary();
      $display("stopping after %0d errors", errors);
      $display("TEST FAILED (%0d errors)", errors);
      $finish;
    end
  endfunction

  function automatic void hit(string name);
    if (!cov.exists(name)) cov[name] = 0;
    cov[name]++;
  endfunction

  function automatic int seen(string name);
    return cov.exists(name) ? cov[name] : 0;
  endfunction

  function automatic void need(string name, int count = 1);
    if (seen(name) < count)
      fail("scenario", $sformatf("%s reached %0d times, %0d wanted", name, seen(name), count));
  endfunction

  function automatic void read_as(string point, string choice);
    string key;
    key = {point, ": ", choice};
    if (!reading.exists(key)) reading[key] = 0;
    reading[key]++;
  endfunction

  function automatic void latency(string kind, int value);
    if (!lat_min.exists(kind) || value < lat_min[kind]) lat_min[kind] = value;
    if (!lat_max.exists(kind) || value > lat_max[kind]) lat_max[kind] = value;
  endfunction

  function automatic string loop_name(int l);
    return l == LoopHelper ? "HELPER" : "MAIN";
  endfunction

  function automatic bit coin();
    return $urandom_range(1, 0) == 1;
  endfunction

  function automatic longint rnd(longint low, longint high);
    return low + longint'($urandom_range(32'(high - low), 0));
  endfunction

  function automatic longint s40(logic [IntW-1:0] v);
    return sx(longint'(v), IntW);
  endfunction

  // monitor

  function automatic void check_word(int l, string what, longint want, longint got);
    if (want != got)
      fail($sformatf("%s %s", loop_name(l), what),
           $sformatf("%s %s expected %0d, seen %0d (mode %s)", loop_name(l), what, want, got,
                     model.lp[l].mode.name()));
  endfunction

  function automatic void check_outputs();
    kfl_dd_loop_stat_t st;
    bit sl_now;
    for (int l = 0; l < NumLoop; l++) begin
      st = (l == LoopHelper) ? stat.helper : stat.main;

      // open loads first
      if (model.open_load[l].open) begin
        string point;
        case (model.open_load[l].kind)
          OpenHoldTarget: point = "ramp step with the word at its target";
          OpenHoldExit: point = "ramp step in the tick that leaves HOLD";
          default: point = "BIAS load (strobe or first tick after reset) in the tick that leaves OFF";
        endcase
        if (longint'(dac_word[l]) == model.open_load[l].word_a && dac_load[l] == model.open_load[l].load_a) begin
          read_as(point, model.open_load[l].load_a ? "load" : "no load");
        end else if (longint'(dac_word[l]) == model.open_load[l].word_b &&
                     dac_load[l] == model.open_load[l].load_b) begin
          read_as(point, model.open_load[l].load_b ? "load" : "no load");
          model.take_open(l, 1'b1);
        end
      end

      check_word(l, "DAC word", longint'(model.lp[l].word), longint'(dac_word[l]));
      check_word(l, "DAC strobe", longint'(model.lp[l].load), longint'(dac_load[l]));
      check_word(l, "mode", longint'(model.lp[l].mode), longint'(st.mode));
      check_word(l, "lock", longint'(model.lp[l].locked), longint'(st.locked));
      check_word(l, "integrator i", longint'(model.lp[l].i), longint'(s40(st.integ)));
      check_word(l, "average avg", longint'(model.lp[l].avg), longint'(s40(st.avg)));
      check_word(l, "status DAC word", longint'(model.lp[l].word), longint'(st.dac));
      check_word(l, "I_SAT", longint'(model.lp[l].i_sat), longint'(st.i_sat));
      check_word(l, "OUT_SAT", longint'(model.lp[l].out_sat), longint'(st.out_sat));
      check_word(l, "AVG_SAT", longint'(model.lp[l].avg_sat), longint'(st.avg_sat));
      check_word(l, "DAC_SAT", longint'(model.lp[l].dac_sat), longint'(st.dac_sat));
      check_word(l, "update ready", longint'(model.ready(l)), longint'(upd_ready[l]));
      check_word(l, "mac request valid", longint'(model.lp[l].req_valid), longint'(srv_valid[l]));
    end
    check_word(LoopHelper, "LOCK event", longint'(model.lp[LoopHelper].ev_lock), longint'(evt.h_lock));
    check_word(LoopHelper, "UNLOCK event", longint'(model.lp[LoopHelper].ev_unlock), longint'(evt.h_unlock));
    check_word(LoopMain, "LOCK event", longint'(model.lp[LoopMain].ev_lock), longint'(evt.m_lock));
    check_word(LoopMain, "UNLOCK event", longint'(model.lp[LoopMain].ev_unlock), longint'(evt.m_unlock));
    check_word(LoopMain, "HOLDOVER event", longint'(model.ev_holdover), longint'(evt.holdover));
    check_word(LoopMain, "SHIFT_DONE event", longint'(model.ev_shift_done), longint'(evt.shift_done));
    check_word(LoopMain, "sp_m_o", longint'(model.sp_m), longint'(sp_m));
    check_word(LoopMain, "status sp_m", longint'(model.sp_m), longint'(stat.sp_m));

    // setpoint steps of at most SLEW the short way, or onto the target, without the model
    if (sp_m != prev_sp_m && model.lp[LoopMain].mode != LOOP_OFF && prev_main_mode != LOOP_OFF) begin
      longint n;
      longint d;
      n = model.lp[LoopMain].run_n;
      d = ((longint'(sp_m) - longint'(prev_sp_m)) % n + n) % n;
      if (d > n / 2) d = n - d;
      if (d > model.lp[LoopMain].run_slew && longint'(sp_m) != model.lp[LoopMain].run_target)
        fail("MAIN setpoint step", $sformatf("sp_m moved from %0d to %0d, %0d tag units with SLEW %0d", prev_sp_m,
                                             sp_m, d, model.lp[LoopMain].run_slew));
      if (d > 0) hit(d > 1 && d == n / 2 ? "setpoint step of N/2" : "setpoint step");
    end
    prev_sp_m = sp_m;
    prev_main_mode = model.lp[LoopMain].mode;

    // SLEWING of this tick's state or of the last tick's
    sl_now = model.slewing(cfg);
    if (stat.slewing == sl_now && stat.slewing == prev_slewing) begin
    end else if (stat.slewing == sl_now) begin
      read_as("SLEWING", "from this tick's sp_m and target");
    end else if (stat.slewing == prev_slewing) begin
      read_as("SLEWING", "registered, one tick late");
    end else begin
      fail("MAIN SLEWING", $sformatf("SLEWING expected %0d, seen %0d", sl_now, stat.slewing));
    end
    prev_slewing = sl_now;

    // hold ramp of one LSB per load and HOLD_STEP between loads, without the model
    for (int l = 0; l < NumLoop; l++) begin
      if (dac_load[l] && model.lp[l].mode == LOOP_HOLD) begin
        longint step;
        longint h;
        step = longint'(dac_word[l]) - prev_word[l];
        h = loop_cfg(cfg, l).hold_step == 0 ? 1 : longint'(loop_cfg(cfg, l).hold_step);
        if (step > 1 || step < -1)
          fail($sformatf("%s ramp", loop_name(l)), $sformatf("HOLD load moved the word by %0d LSB", step));
        if (last_hold_load[l] != NoTick && tick - last_hold_load[l] < h && !hold_step_changed[l])
          fail($sformatf("%s ramp", loop_name(l)),
               $sformatf("HOLD loads %0d ticks apart with HOLD_STEP %0d", tick - last_hold_load[l], h));
        last_hold_load[l] = tick;
        hold_step_changed[l] = 1'b0;
        hit(step > 0 ? "ramp step up" : step < 0 ? "ramp step down" : "ramp load at target");
      end
      if (model.lp[l].mode != LOOP_HOLD) last_hold_load[l] = NoTick;
      if (dac_load[l]) prev_word[l] = longint'(dac_word[l]);
    end
  endfunction

  function automatic void check_req(int l);
    kfl_dd_mac_req_t w;
    kfl_dd_mac_req_t g;
    string what;
    w = model.grant_req[l];
    g = srv_req[l];
    what = "";
    if (g.op != w.op) what = {what, " op"};
    case (w.op)
      MOP_FREQ: begin
        if (g.neg != w.neg) what = {what, " neg"};
        if (g.err != w.err) what = {what, " err"};
        if (g.acc != w.acc) what = {what, " acc"};
        if (g.gain_i != w.gain_i || g.shift_i != w.shift_i) what = {what, " Kf"};
        if (g.lock_thr != w.lock_thr) what = {what, " FREQ_THR"};
        if (g.bias != w.bias) what = {what, " bias"};
      end
      MOP_PHASE: begin
        if (g.neg != w.neg) what = {what, " neg"};
        if (g.err != w.err) what = {what, " err"};
        if (g.acc != w.acc) what = {what, " acc"};
        if (g.avg != w.avg) what = {what, " avg"};
        if (g.gain_p != w.gain_p || g.shift_p != w.shift_p) what = {what, " Kp"};
        if (g.gain_i != w.gain_i || g.shift_i != w.shift_i) what = {what, " Ki"};
        if (g.lock_thr != w.lock_thr) what = {what, " LOCK_THR"};
        if (g.unlock_thr != w.unlock_thr) what = {what, " UNLOCK_THR"};
        if (g.avg_shift != w.avg_shift) what = {what, " AVG_SHIFT"};
        if (g.bias != w.bias) what = {what, " bias"};
        if (g.stop_hi != w.stop_hi || g.stop_lo != w.stop_lo) what = {what, " stop"};
        if (g.upd_avg != w.upd_avg) what = {what, " upd_avg"};
      end
      MOP_SEARCH: begin
        if (g.neg != w.neg) what = {what, " neg"};
        if (g.acc != w.acc) what = {what, " acc"};
        if (g.search != w.search) what = {what, " search"};
        if (g.bias != w.bias) what = {what, " bias"};
      end
      MOP_HOLD: begin
        if (g.avg != w.avg) what = {what, " avg"};
        if (g.bias != w.bias) what = {what, " bias"};
      end
      default: ;
    endcase
    if (what != "")
      fail($sformatf("%s request", loop_name(l)),
           $sformatf("%s %s request at its grant differs in:%s", loop_name(l), w.op.name(), what));
  endfunction

  function automatic void check_rsp(int p);
    mac_res_t w;
    string what;
    kfl_dd_mop_e op;
    op = cap_req[p].op;
    w = mac_compute(cap_req[p]);
    what = "";
    if (op != MOP_HOLD && s40(mac_rsp.acc) != w.acc) what = {what, $sformatf(" acc %0d/%0d", w.acc, s40(mac_rsp.acc))};
    if (op != MOP_HOLD && mac_rsp.acc_sat != w.acc_sat) what = {what, " acc_sat"};
    if (op inside {MOP_PHASE, MOP_FREQ, MOP_SEARCH}) begin
      if (s40(mac_rsp.out) != w.out) what = {what, $sformatf(" out %0d/%0d", w.out, s40(mac_rsp.out))};
      if (mac_rsp.out_sat != w.out_sat) what = {what, " out_sat"};
      if (mac_rsp.out_hi != w.out_hi || mac_rsp.out_lo != w.out_lo) what = {what, " out_hi/lo"};
    end
    if (op inside {MOP_PHASE, MOP_FREQ, MOP_SEARCH, MOP_HOLD}) begin
      if (longint'(mac_rsp.dac) != w.dac) what = {what, $sformatf(" dac %0d/%0d", w.dac, mac_rsp.dac)};
      if (mac_rsp.dac_sat != w.dac_sat) what = {what, " dac_sat"};
    end
    if (op inside {MOP_PHASE, MOP_FREQ}) begin
      if (mac_rsp.err_sat != w.err_sat) what = {what, " err_sat"};
      if (mac_rsp.lock_ok != w.lock_ok) what = {what, " lock_ok"};
    end
    if (op == MOP_PHASE) begin
      if (s40(mac_rsp.avg) != w.avg) what = {what, $sformatf(" avg %0d/%0d", w.avg, s40(mac_rsp.avg))};
      if (mac_rsp.avg_sat != w.avg_sat) what = {what, " avg_sat"};
      if (mac_rsp.acc_held != w.acc_held) what = {what, " acc_held"};
      if (mac_rsp.unlock_hit != w.unlock_hit) what = {what, " unlock_hit"};
    end
    if (what != "")
      fail("mac response", $sformatf("port %0d %s response differs (expected/seen):%s; granted acc %0d err %0d",
                                     p, op.name(), what, s40(cap_req[p].acc), sx(longint'(cap_req[p].err), FreqW)));
  endfunction

  longint trace_from;
  longint trace_to;

  function automatic void trace();
    $display("trace %0d mac valid %b ready %b rsp %b acc %0d | aux op %s acc %0d err %0d", tick, mac_valid, mac_ready,
             mac_rsp_valid, s40(mac_rsp.acc), aux_req.op.name(), s40(aux_req.acc), sx(longint'(aux_req.err), FreqW));
    for (int l = 0; l < NumLoop; l++) begin
      kfl_dd_loop_stat_t st;
      st = (l == LoopHelper) ? stat.helper : stat.main;
      $display("trace %0d %s en %0d hold %0d lost %0d | seen %s i %0d avg %0d word %0d/%0d val %0d rdy %0d | model %s i %0d avg %0d word %0d/%0d val %0d rdy %0d busy %0d tgt %0d/%0d",
               tick, loop_name(l), loop_cfg(cfg, l).enable, loop_cfg(cfg, l).hold, loss.ref_lost, st.mode.name(),
               s40(st.integ), s40(st.avg), dac_word[l], dac_load[l], srv_valid[l], upd_ready[l],
               model.lp[l].mode.name(), model.lp[l].i, model.lp[l].avg, model.lp[l].word, model.lp[l].load,
               model.lp[l].req_valid, model.ready(l), model.lp[l].busy, model.lp[l].target_valid,
               model.lp[l].target);
    end
  endfunction

  function automatic void monitor();
    tick_in_t in;
    tick++;
    if (tick > budget) $fatal(1, "watchdog: %s ran past its budget of %0d ticks", test_name, budget);
    if ($isunknown({dac_word[0], dac_word[1], dac_load, upd_ready, srv_valid, mac_ready, mac_rsp_valid, evt, stat, sp_m}))
      fail("unknown", "servo or mac output unknown");

    for (int l = 0; l < NumLoop; l++) begin
      if (loop_cfg(cfg, l).hold_step != last_hold_step[l]) hold_step_changed[l] = 1'b1;
      last_hold_step[l] = loop_cfg(cfg, l).hold_step;
    end
    if (tick >= trace_from && tick <= trace_to) trace();
    check_outputs();

    in.cfg = cfg;
    in.bias_load = bias_load;
    in.upd_valid = upd_valid;
    in.upd = upd;
    in.loss = loss;
    in.aux_valid = aux_valid;
    for (int l = 0; l < NumLoop; l++) taken[l] = upd_valid[l] && upd_ready[l];
    aux_taken = aux_valid && mac_ready[MacPortAux];
    for (int l = 0; l < NumLoop; l++) other_busy[l] = !model.free(1 - l) || model.aux_busy || aux_valid;

    model.step(in);

    // grants and responses
    for (int p = 0; p < NumMacReq; p++) begin
      if (mac_ready[p] != model.grant[p])
        fail("mac grant", $sformatf("port %0d grant expected %0d, seen %0d", p, model.grant[p], mac_ready[p]));
      if (mac_rsp_valid[p] != model.rsp_due[p])
        fail("mac response valid", $sformatf("port %0d response expected %0d, seen %0d", p, model.rsp_due[p],
                                             mac_rsp_valid[p]));
      if (mac_rsp_valid[p]) check_rsp(p);
      if (mac_ready[p] && mac_valid[p]) begin
        cap_req[p] = mac_req[p];
        if (p < NumLoop && model.grant[p]) check_req(p);
      end
    end

    bookkeeping();
  endfunction

  // latencies and scenario counts, from the model's view of this tick
  function automatic void bookkeeping();
    for (int l = 0; l < NumLoop; l++) begin
      string ln;
      ln = loop_name(l);
      if (model.lp[l].mode == LOOP_HOLD && model.lp[l].ramp && !loop_cfg(cfg, l).hold && !loss.ref_lost &&
          !(model.lp[l].target_valid && model.lp[l].word == model.lp[l].target))
        exit_waited[l] = 1'b1;
      if (model.took[l]) begin
        take_at[l] = tick;
        take_idle[l] = model.lp[l].take_idle;
        hit("update taken");
      end
      if (model.dropped[l]) hit($sformatf("%s update dropped in %s", ln, model.lp[l].mode.name()));
      if (model.decided[l]) begin
        decide_at[l] = tick;
        if (model.decided_op[l] == MOP_SEARCH) hit("search step");
      end
      if (model.grant[l]) begin
        grant_at[l] = tick;
        run_op[l] = model.lp[l].run_req.op;
        if (grant_at[l] > decide_at[l] + 1) hit("grant waited");
      end
      if (model.pend_at_change[l]) hit("search pulse in the tick of a mode change");
      if (model.search_edge[l]) begin
        search_at[l] = tick;
        if (model.lp[l].search_pend) hit("search pulse taken");
        else hit("search pulse ignored");
      end
      if (model.mode_change[l]) begin
        hit($sformatf("%s %s to %s", ln, model.mode_from[l].name(), model.lp[l].mode.name()));
        if (exit_waited[l] && model.lp[l].mode == LOOP_FREQ) begin
          hit("HOLD left after a ramp that outlived its HOLD bit or REF loss");
          hit($sformatf("%s HOLD left at the end of the ramp", ln));
        end
        exit_waited[l] = 1'b0;
        if (model.lp[l].mode == LOOP_HOLD) hold_entry_at[l] = tick;
      end
      if (model.resp_done[l]) begin
        mac_res_t r;
        int lat;
        r = model.resp_res[l];
        lat = int'(tick + 1 - take_at[l]);
        case (model.resp_op[l])
          MOP_FREQ, MOP_PHASE: begin
            string k;
            k = $sformatf("%s %s", ln, model.resp_op[l].name());
            if (take_idle[l] && grant_at[l] == decide_at[l] + 1 && take_at[l] + 1 == decide_at[l]) begin
              latency({k, " free"}, lat);
            end else if (take_idle[l] && take_at[l] + 1 == decide_at[l]) begin
              latency({k, " shared"}, lat);
            end
            take_idle[l] = 1'b0;
          end
          MOP_SEARCH: begin
            if (grant_at[l] == decide_at[l] + 1 && decide_at[l] == search_at[l] + 1)
              latency($sformatf("%s search free", ln), int'(tick + 1 - search_at[l]));
          end
          MOP_HOLD: begin
            if (grant_at[l] == decide_at[l] + 1 && decide_at[l] == hold_entry_at[l] + 1)
              latency($sformatf("%s hold target free", ln), int'(tick - hold_entry_at[l]));
            hit(r.dac > model.lp[l].word ? "hold target above" : r.dac < model.lp[l].word ?
                "hold target below" : "hold target at word");
          end
          default: ;
        endcase
        if (r.acc_sat) hit(r.acc >= 0 ? "i clamped high" : "i clamped low");
        if (r.out_sat) hit(r.out >= 0 ? "u clamped high" : "u clamped low");
        if (r.dac_sat) hit(r.dac > 0 ? "DAC clamped high" : "DAC clamped low");
        if (r.acc_held) hit(r.out_hi || model.lp[l].hi ? "integration held high" : "integration held low");
        if (model.resp_op[l] == MOP_PHASE && model.resp_res[l].avg == S40Max) hit("avg at high limit");
        if (model.resp_op[l] == MOP_PHASE && model.resp_res[l].avg == S40Min) hit("avg at low limit");
        if (model.lp[l].ev_lock) hit($sformatf("%s lock", ln));
        if (model.lp[l].ev_unlock) hit($sformatf("%s unlock", ln));
      end
    end
    if (model.ev_holdover) hit("holdover");
    if (model.ev_shift_done) hit("shift done");
    if (model.sp_moved && model.sp_m != model.sp_before) hit("sp_m moved");
    if (model.grant[MacPortAux]) hit("aux grant");
  endfunction

  // reset checks, also between edges
  always @(negedge rst_n) begin
    #1;
    if (rst_n === 1'b0) check_reset_values();
  end

  function automatic void check_reset_values();
    if (dac_word[0] !== 16'h8000 || dac_word[1] !== 16'h8000 || dac_load !== '0)
      fail("reset", $sformatf("DAC words %h %h and strobes %b during reset, 8000 8000 00 expected", dac_word[0],
                              dac_word[1], dac_load));
    if (evt !== '0 || srv_valid !== '0 || mac_rsp_valid !== '0)
      fail("reset", "events, mac requests or responses not 0 during reset");
  endfunction

  always @(posedge clk) begin
    if (rst_n === 1'b1) monitor();
    else check_reset_values();
  end

  // drivers


  always @(negedge clk) begin
    if (rst_n !== 1'b1) begin
      upd_valid = '0;
      aux_valid = 1'b0;
      taken = '0;
      aux_taken = 1'b0;
    end else begin
      for (int l = 0; l < NumLoop; l++) begin
        if (upd_valid[l] && taken[l]) begin
          void'(pend[l].pop_front());
          upd_valid[l] = 1'b0;
          taken[l] = 1'b0;
        end
        if (!upd_valid[l] && pend[l].size() > 0 && tick >= pace_until[l]) begin
          upd_valid[l] = 1'b1;
          upd[l] = pend[l][0];
        end
      end
      if (aux_valid && aux_taken) begin
        aux_valid = 1'b0;
        aux_taken = 1'b0;
      end
      if (!aux_valid && aux_rate > 0 && $urandom_range(99, 0) < aux_rate) begin
        aux_req = rand_aux();
        aux_valid = 1'b1;
      end
    end
  end

  function automatic kfl_dd_mac_req_t rand_aux();
    kfl_dd_mac_req_t r;
    r = '0;
    r.op = coin() ? MOP_AUX_FIRST : MOP_AUX_ADD;
    r.err = FreqW'($urandom());
    case ($urandom_range(3, 0))
      0: r.acc = IntW'(S40Max - longint'($urandom_range(1000, 0)));
      1: r.acc = IntW'(S40Min + longint'($urandom_range(1000, 0)));
      default: r.acc = IntW'({$urandom(), $urandom()});
    endcase
    r.avg = IntW'({$urandom(), $urandom()});
    r.gain_p = GainW'($urandom());
    r.bias = DacW'($urandom());
    return r;
  endfunction

  task automatic ticks(int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic kfl_dd_upd_t mk_upd(longint phase, longint freq, bit phase_ok = 1'b1, bit freq_ok = 1'b1);
    kfl_dd_upd_t u;
    u.phase_ok = phase_ok;
    u.phase = PhaseW'(phase);
    u.freq_ok = freq_ok;
    u.freq = FreqW'(freq);
    return u;
  endfunction

  task automatic push(int l, kfl_dd_upd_t u);
    pend[l].push_back(u);
  endtask

  // the loop is idle once its queue and request are empty for two ticks
  function automatic bit loop_quiet(int l);
    return pend[l].size() == 0 && !upd_valid[l] && model.free(l) && !model.lp[l].q_valid &&
        !model.lp[l].search_pend;
  endfunction

  task automatic settle(int extra = 2);
    int quiet;
    quiet = 0;
    while (quiet < extra) begin
      @(negedge clk);
      if (loop_quiet(0) && loop_quiet(1) && model.mode_change == '0) quiet++;
      else quiet = 0;
    end
  endtask

  // one update through to its response
  task automatic run(int l, longint phase, longint freq, bit phase_ok = 1'b1, bit freq_ok = 1'b1);
    push(l, mk_upd(phase, freq, phase_ok, freq_ok));
    settle();
  endtask

  task automatic pulse_bias(int l);
    bias_load[l] = 1'b1;
    @(negedge clk);
    bias_load[l] = 1'b0;
  endtask

  task automatic pulse_search(int l, int width = 1);
    if (l == LoopHelper) loss.ref_search = 1'b1;
    else loss.fb_search = 1'b1;
    repeat (width) @(negedge clk);
    if (l == LoopHelper) loss.ref_search = 1'b0;
    else loss.fb_search = 1'b0;
  endtask

  // settings

  function automatic kfl_dd_loop_cfg_t loop_defaults();
    kfl_dd_loop_cfg_t c;
    c = '0;
    c.bias = 16'h8000;
    c.kp = 24'h40_0000;
    c.kp_shift = 6'd20;
    c.ki = 24'h10_0000;
    c.ki_shift = 6'd22;
    c.kf = 24'h80_0000;
    c.kf_shift = 6'd20;
    c.lock_thr = 16'd64;
    c.unlock_thr = 16'd1024;
    c.lock_cnt = 8'd16;
    c.unlock_cnt = 8'd4;
    c.freq_thr = 20'd16;
    c.freq_cnt = 8'd8;
    c.search = 16'd0;
    c.hold_step = 16'd425;
    c.avg_shift = 5'd8;
    return c;
  endfunction

  task automatic set_loop(int l, kfl_dd_loop_cfg_t c);
    if (l == LoopHelper) cfg.helper = c;
    else cfg.main = c;
  endtask

  function automatic kfl_dd_loop_cfg_t get_loop(int l);
    return l == LoopHelper ? cfg.helper : cfg.main;
  endfunction

  task automatic set_enable(int l, bit value);
    kfl_dd_loop_cfg_t c;
    c = get_loop(l);
    c.enable = value;
    set_loop(l, c);
  endtask

  task automatic set_hold(int l, bit value);
    kfl_dd_loop_cfg_t c;
    c = get_loop(l);
    c.hold = value;
    set_loop(l, c);
  endtask

  task automatic cfg_defaults();
    cfg = '0;
    cfg.helper = loop_defaults();
    cfg.main = loop_defaults();
    cfg.nexp = 5'd14;
    cfg.sp_m = '0;
    cfg.slew = 16'h10;
    cfg.hold_en = 1'b0;
    cfg.helper_ext = 1'b0;
  endtask

  // expectations

  function automatic void expect_mode(int l, kfl_dd_mode_e mode, string why);
    if (model.lp[l].mode != mode)
      fail("test sequence", $sformatf("%s: the model has %s in %s, %s expected", why, loop_name(l),
                                      model.lp[l].mode.name(), mode.name()));
  endfunction

  function automatic void expect_lock(int l, bit value, string why);
    if (model.lp[l].locked != value)
      fail("test sequence", $sformatf("%s: the model has %s lock %0d, %0d expected", why, loop_name(l),
                                      model.lp[l].locked, value));
  endfunction

  // reset

  task automatic reset_dut(int hold = 3);
    check_randinit();
    if (clk === 1'b1) @(negedge clk);
    #(Period / 5);
    rst_n = 1'b0;
    in_reset = 1'b1;
    for (int l = 0; l < NumLoop; l++) pend[l].delete();
    bias_load = '0;
    repeat (hold) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    model.reset();
    exit_waited = '0;
    prev_slewing = 1'b0;
    prev_main_mode = LOOP_OFF;
    for (int l = 0; l < NumLoop; l++) begin
      last_hold_load[l] = NoTick;
      prev_word[l] = 'h8000;
      take_idle[l] = 1'b0;
    end
  endtask

  // reset at a random point inside a tick and released after a later edge, as the synchronizer does
  task automatic reset_async(int hold);
    int offset;
    longint fall_at;
    @(negedge clk);
    offset = coin() ? $urandom_range(1170, 5) : $urandom_range(2340, 1190);
    // verilator lint_off ZERODLY
    #(offset);
    // verilator lint_on ZERODLY
    fall_at = $time;
    rst_n = 1'b0;
    in_reset = 1'b1;
    hit("reset inside a tick");
    if (!model.free(0) || !model.free(1)) hit("reset during an update");
    for (int l = 0; l < NumLoop; l++) pend[l].delete();
    bias_load = '0;
    repeat (hold + 1) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("reset from %0t to %0t, after tick %0d", fall_at, $time, tick);
    in_reset = 1'b0;
    model.reset();
    exit_waited = '0;
    prev_slewing = 1'b0;
    prev_main_mode = LOOP_OFF;
    for (int l = 0; l < NumLoop; l++) begin
      last_hold_load[l] = NoTick;
      prev_word[l] = 'h8000;
      take_idle[l] = 1'b0;
    end
  endtask

  task automatic check_randinit();
    if (randinit_mac && !randinit_checked) begin
      randinit_checked = 1'b1;
      if ($isunknown({mac_rsp.acc, mac_rsp.out, mac_rsp.avg}) || {mac_rsp.acc, mac_rsp.out, mac_rsp.avg} == '0)
        fail("randinit", "random initial state not seen at the mac response before reset");
      else
        $display("random initial state seen before reset: mac acc %h out %h", mac_rsp.acc, mac_rsp.out);
    end
    if (randinit && !randinit_checked) begin
      randinit_checked = 1'b1;
      if ($isunknown({stat.helper.integ, stat.main.integ, stat.helper.avg, stat.main.avg, sp_m}) ||
          {stat.helper.integ, stat.main.integ, stat.helper.avg, stat.main.avg, sp_m} == '0)
        fail("randinit", "random initial state not seen at the servo outputs before reset");
      else
        $display("random initial state seen before reset: HELPER i %h, MAIN i %h, sp_m %h", stat.helper.integ,
                 stat.main.integ, sp_m);
    end
  endtask

  // building blocks

  task automatic set_field_freq(int l, longint thr, int count);
    kfl_dd_loop_cfg_t c;
    c = get_loop(l);
    c.freq_thr = (FreqW - 1)'(thr);
    c.freq_cnt = CntW'(count);
    set_loop(l, c);
  endtask

  task automatic set_field_lock(int l, longint thr, int count);
    kfl_dd_loop_cfg_t c;
    c = get_loop(l);
    c.lock_thr = (PhaseW - 1)'(thr);
    c.lock_cnt = CntW'(count);
    set_loop(l, c);
  endtask

  task automatic set_field_unlock(int l, longint thr, int count);
    kfl_dd_loop_cfg_t c;
    c = get_loop(l);
    c.unlock_thr = (PhaseW - 1)'(thr);
    c.unlock_cnt = CntW'(count);
    set_loop(l, c);
  endtask

  task automatic set_gains(int l, logic [GainW-1:0] kp, int kp_shift, logic [GainW-1:0] ki, int ki_shift,
                                 logic [GainW-1:0] kf, int kf_shift);
    kfl_dd_loop_cfg_t c;
    c = get_loop(l);
    c.kp = kp;
    c.kp_shift = ShiftW'(kp_shift);
    c.ki = ki;
    c.ki_shift = ShiftW'(ki_shift);
    c.kf = kf;
    c.kf_shift = ShiftW'(kf_shift);
    set_loop(l, c);
  endtask

  task automatic set_bias(int l, logic [DacW-1:0] bias);
    kfl_dd_loop_cfg_t c;
    c = get_loop(l);
    c.bias = bias;
    set_loop(l, c);
  endtask

  task automatic set_hold_step(int l, longint step, int avg_shift = -1);
    kfl_dd_loop_cfg_t c;
    c = get_loop(l);
    c.hold_step = HoldStepW'(step);
    if (avg_shift >= 0) c.avg_shift = AvgShiftW'(avg_shift);
    set_loop(l, c);
  endtask

  task automatic set_search(int l, logic [DacW-1:0] search, bit pol);
    kfl_dd_loop_cfg_t c;
    c = get_loop(l);
    c.search = search;
    c.pol = pol;
    set_loop(l, c);
  endtask

  task automatic set_pol(int l, bit pol);
    kfl_dd_loop_cfg_t c;
    c = get_loop(l);
    c.pol = pol;
    set_loop(l, c);
  endtask

  task automatic switch_on(int l);
    set_enable(l, 1'b1);
    settle();
    expect_mode(l, LOOP_FREQ, "ENABLE set");
  endtask

  task automatic switch_off(int l);
    set_enable(l, 1'b0);
    settle();
    expect_mode(l, LOOP_OFF, "ENABLE cleared");
  endtask

  // FREQ update that hands over at once, with f moving i as given
  task automatic to_phase(int l, longint f = 0);
    kfl_dd_loop_cfg_t keep;
    keep = get_loop(l);
    set_field_freq(l, (64'sd1 <<< 20) - 1, 1);
    run(l, 0, f);
    expect_mode(l, LOOP_PHASE, "one passing FREQ update with FREQ_CNT 1");
    set_loop(l, keep);
  endtask

  task automatic to_lock(int l, longint e = 0);
    kfl_dd_loop_cfg_t keep;
    keep = get_loop(l);
    set_field_lock(l, 65535, 1);
    run(l, e, 0);
    expect_lock(l, 1'b1, "one passing PHASE update with LOCK_CNT 1");
    set_loop(l, keep);
  endtask

  // back to FREQ through a short HOLD that ends at its target
  task automatic back_to_freq(int l);
    kfl_dd_loop_cfg_t keep;
    keep = get_loop(l);
    set_hold_step(l, 1);
    set_hold(l, 1'b1);
    settle();
    wait_ramp(l, 200000);
    set_hold(l, 1'b0);
    set_loop(l, keep);
    settle();
    expect_mode(l, LOOP_FREQ, "HOLD bit set and cleared");
  endtask

  // MAIN can enter PHASE with an exact helper and HELPER OFF
  task automatic main_alone();
    cfg.helper_ext = 1'b1;
    if (model.lp[LoopHelper].mode != LOOP_OFF) switch_off(LoopHelper);
  endtask

  // directed tests

  task automatic test_basic();
    // first load after reset with BIAS other than the reset word
    set_bias(LoopHelper, 16'h1234);
    set_bias(LoopMain, 16'hABCD);
    reset_dut();
    ticks(4);
    if (prev_word[LoopHelper] != 'h1234 || prev_word[LoopMain] != 'hABCD)
      fail("first load", "BIAS not loaded after the reset");

    // BIAS strobe while OFF, and BIAS changes without it
    set_bias(LoopHelper, 16'h2222);
    ticks(3);
    pulse_bias(LoopHelper);
    set_bias(LoopMain, 16'h0001);
    bias_load = 2'b11;
    ticks(1);
    bias_load = 2'b00;
    ticks(3);
    hit("bias strobe in OFF");

    // updates in OFF are dropped
    run(LoopHelper, 5, 5);
    run(LoopMain, 5, 5);
    push(LoopHelper, mk_upd(1, 1));
    push(LoopHelper, mk_upd(2, 2));
    push(LoopHelper, mk_upd(3, 3));
    settle();

    // FREQ updates with the unit free, then both loops at once
    set_bias(LoopHelper, 16'h8000);
    set_bias(LoopMain, 16'h8000);
    switch_on(LoopHelper);
    switch_on(LoopMain);
    pulse_bias(LoopHelper);
    run(LoopHelper, 0, 40);
    run(LoopMain, 0, -40);
    run(LoopHelper, 0, 1000, 1'b1, 1'b0);
    run(LoopHelper, 0, 7, 1'b0, 1'b1);
    push(LoopHelper, mk_upd(0, 100));
    push(LoopMain, mk_upd(0, -100));
    settle();
    push(LoopHelper, mk_upd(0, 3));
    push(LoopHelper, mk_upd(0, 4));
    push(LoopHelper, mk_upd(0, 5));
    push(LoopMain, mk_upd(0, 6));
    settle();

    // PHASE updates
    to_phase(LoopHelper, 10);
    run(LoopHelper, 30, 0);
    run(LoopHelper, -30, 0);
    run(LoopHelper, 30, 0, 1'b0, 1'b1);
    run(LoopHelper, 30, 0, 1'b1, 1'b0);
    main_alone();
    cfg.helper_ext = 1'b1;
    to_phase(LoopMain, -10);
    run(LoopMain, 7, 0);
    set_enable(LoopHelper, 1'b1);
    settle();
    to_phase(LoopHelper, 10);
    push(LoopHelper, mk_upd(-9, 0));
    push(LoopMain, mk_upd(9, 0));
    settle();

    // ENABLE cleared while an update runs and while idle
    push(LoopHelper, mk_upd(12, 0));
    ticks(20);
    set_enable(LoopHelper, 1'b0);
    settle();
    expect_mode(LoopHelper, LOOP_OFF, "ENABLE cleared during an update");
    set_enable(LoopMain, 1'b0);
    settle();
    expect_mode(LoopMain, LOOP_OFF, "ENABLE cleared while idle");

    // ENABLE and a BIAS strobe in one tick, ENABLE pulses shorter than an update
    set_bias(LoopHelper, 16'h4444);
    set_enable(LoopHelper, 1'b1);
    pulse_bias(LoopHelper);
    settle();
    push(LoopHelper, mk_upd(0, 9));
    ticks(3);
    set_enable(LoopHelper, 1'b0);
    ticks(1);
    set_enable(LoopHelper, 1'b1);
    settle();
    set_enable(LoopHelper, 1'b0);
    ticks(1);
    set_enable(LoopHelper, 1'b1);
    settle();

    need("bias strobe in OFF");
    need("HELPER update dropped in LOOP_OFF", 3);
    need("MAIN update dropped in LOOP_OFF");
    need("HELPER update dropped in LOOP_FREQ");
    need("HELPER update dropped in LOOP_PHASE");
    need("HELPER LOOP_OFF to LOOP_FREQ", 2);
    need("HELPER LOOP_FREQ to LOOP_PHASE");
    need("HELPER LOOP_PHASE to LOOP_OFF");
    need("MAIN LOOP_PHASE to LOOP_OFF");
    need("grant waited");
  endtask

  task automatic test_handover();
    // HELPER with FREQ_THR 100 and FREQ_CNT 4
    switch_on(LoopHelper);
    set_field_freq(LoopHelper, 100, 4);
    for (int round = 0; round < 2; round++) begin
      run(LoopHelper, 0, 100);
      run(LoopHelper, 0, -100);
      run(LoopHelper, 0, 0);
      run(LoopHelper, 0, round == 0 ? 101 : -101);
      expect_mode(LoopHelper, LOOP_FREQ, "three passes and a miss by one");
    end
    run(LoopHelper, 0, 99);
    run(LoopHelper, 0, -99);
    run(LoopHelper, 0, 100);
    expect_mode(LoopHelper, LOOP_FREQ, "FREQ_CNT - 1 passes");
    run(LoopHelper, 0, -100);
    expect_mode(LoopHelper, LOOP_PHASE, "FREQ_CNT passes");

    // FREQ_CNT 0 and 1, a frequency error beyond 18 bits, FREQ_CNT changed inside an update
    back_to_freq(LoopHelper);
    set_field_freq(LoopHelper, 100, 0);
    run(LoopHelper, 0, 101);
    expect_mode(LoopHelper, LOOP_FREQ, "miss with FREQ_CNT 0");
    run(LoopHelper, 0, 55);
    expect_mode(LoopHelper, LOOP_PHASE, "one pass with FREQ_CNT 0");
    back_to_freq(LoopHelper);
    set_field_freq(LoopHelper, (64'sd1 <<< 20) - 1, 1);
    run(LoopHelper, 0, -(64'sd1 <<< 20));
    expect_mode(LoopHelper, LOOP_FREQ, "|f| of 2^20 above the largest FREQ_THR");
    run(LoopHelper, 0, (64'sd1 <<< 20) - 1);
    expect_mode(LoopHelper, LOOP_PHASE, "|f| of 2^20 - 1 at the largest FREQ_THR");
    back_to_freq(LoopHelper);
    set_field_freq(LoopHelper, 100, 5);
    run(LoopHelper, 0, 1);
    run(LoopHelper, 0, 1);
    push(LoopHelper, mk_upd(0, 1));
    ticks(10);
    set_field_freq(LoopHelper, 100, 3);
    settle();
    expect_mode(LoopHelper, LOOP_PHASE, "FREQ_CNT lowered to the count before the response");

    // MAIN waits for HELPER lock, with HELPER in PHASE unlocked
    switch_on(LoopMain);
    set_field_freq(LoopMain, 50, 3);
    for (int k = 0; k < 6; k++) run(LoopMain, 0, longint'(k) - 3);
    expect_mode(LoopMain, LOOP_FREQ, "HELPER in PHASE but not locked");
    cfg.helper_ext = 1'b1;
    run(LoopMain, 0, 0);
    expect_mode(LoopMain, LOOP_FREQ, "HELPER_EXT with HELPER not OFF");
    cfg.helper_ext = 1'b0;

    // HELPER locks, MAIN changes on its next pass
    to_lock(LoopHelper);
    run(LoopMain, 0, 51);
    expect_mode(LoopMain, LOOP_FREQ, "a miss after the count saturated");
    run(LoopMain, 0, 50);
    run(LoopMain, 0, -50);
    expect_mode(LoopMain, LOOP_FREQ, "two passes after a miss");
    run(LoopMain, 0, 0);
    expect_mode(LoopMain, LOOP_PHASE, "third pass with HELPER locked");

    // count saturation at 255 with FREQ_CNT 255
    back_to_freq(LoopMain);
    set_hold(LoopHelper, 1'b1);
    settle();
    set_field_freq(LoopMain, 50, 255);
    for (int k = 0; k < 258; k++) push(LoopMain, mk_upd(0, longint'(k) % 101 - 50));
    settle();
    expect_mode(LoopMain, LOOP_FREQ, "258 passes with HELPER in HOLD");
    set_hold(LoopHelper, 1'b0);
    settle();
    to_phase(LoopHelper);
    to_lock(LoopHelper);
    run(LoopMain, 0, 3);
    expect_mode(LoopMain, LOOP_PHASE, "pass after the count saturated at 255");

    // HELPER_EXT with HELPER OFF, and HELPER_EXT at 0 with HELPER OFF
    back_to_freq(LoopMain);
    set_field_freq(LoopMain, 50, 2);
    switch_off(LoopHelper);
    run(LoopMain, 0, 1);
    run(LoopMain, 0, 1);
    expect_mode(LoopMain, LOOP_FREQ, "HELPER OFF without HELPER_EXT");
    cfg.helper_ext = 1'b1;
    run(LoopMain, 0, 1);
    expect_mode(LoopMain, LOOP_PHASE, "HELPER OFF with HELPER_EXT");
    need("HELPER LOOP_FREQ to LOOP_PHASE", 5);
    need("MAIN LOOP_FREQ to LOOP_PHASE", 3);
  endtask

  task automatic test_lock();
    for (int l = 0; l < NumLoop; l++) begin
      if (l == LoopMain) main_alone();
      switch_on(l);
      to_phase(l);
      set_field_lock(l, 50, 5);
      set_field_unlock(l, 300, 3);
      for (int round = 0; round < 2; round++) begin
        run(l, 50, 0);
        run(l, -50, 0);
        run(l, 0, 0);
        run(l, 49, 0);
        run(l, round == 0 ? 51 : -51, 0);
        expect_lock(l, 1'b0, "four passes and a miss by one");
      end
      for (int k = 0; k < 4; k++) run(l, (k % 2) != 0 ? 50 : -50, 0);
      expect_lock(l, 1'b0, "LOCK_CNT - 1 passes");
      run(l, 50, 0);
      expect_lock(l, 1'b1, "LOCK_CNT passes");

      // UNLOCK_CNT - 1 hits and a reset, twice, then UNLOCK_CNT hits
      for (int round = 0; round < 2; round++) begin
        run(l, 301, 0);
        run(l, -301, 0);
        run(l, round == 0 ? 300 : -300, 0);
        expect_lock(l, 1'b1, "two hits and a miss by one");
      end
      run(l, 301, 0);
      run(l, -1000, 0);
      run(l, 301, 0);
      expect_lock(l, 1'b0, "UNLOCK_CNT hits");
      expect_mode(l, LOOP_FREQ, "loss of lock");
      run(l, 0, 2);

      // LOCK_CNT and UNLOCK_CNT of 0 and 1
      to_phase(l);
      set_field_lock(l, 50, 0);
      run(l, 51, 0);
      expect_lock(l, 1'b0, "miss with LOCK_CNT 0");
      run(l, -50, 0);
      expect_lock(l, 1'b1, "pass with LOCK_CNT 0");
      set_field_unlock(l, 300, 0);
      run(l, 300, 0);
      expect_lock(l, 1'b1, "no hit with UNLOCK_CNT 0");
      run(l, -301, 0);
      expect_lock(l, 1'b0, "hit with UNLOCK_CNT 0");
      to_phase(l);
      set_field_lock(l, 0, 1);
      run(l, 1, 0);
      expect_lock(l, 1'b0, "|e| 1 with LOCK_THR 0");
      run(l, 0, 0);
      expect_lock(l, 1'b1, "e 0 with LOCK_THR 0");
      set_field_unlock(l, 0, 1);
      run(l, 0, 0);
      expect_lock(l, 1'b1, "e 0 with UNLOCK_THR 0");
      run(l, -1, 0);
      expect_lock(l, 1'b0, "|e| 1 with UNLOCK_THR 0");

      // extreme errors and the largest thresholds
      to_phase(l);
      set_field_lock(l, 65535, 2);
      run(l, -65536, 0);
      run(l, 65535, 0);
      expect_lock(l, 1'b0, "|e| of 2^16 above the largest LOCK_THR");
      run(l, -65535, 0);
      expect_lock(l, 1'b1, "two passes at the largest LOCK_THR");
      set_field_unlock(l, 65535, 1);
      run(l, 65535, 0);
      expect_lock(l, 1'b1, "|e| at the largest UNLOCK_THR");
      run(l, -65536, 0);
      expect_lock(l, 1'b0, "|e| of 2^16 above the largest UNLOCK_THR");

      // LOCK_CNT lowered between the grant and the response
      to_phase(l);
      set_field_lock(l, 50, 9);
      run(l, 0, 0);
      run(l, 0, 0);
      push(l, mk_upd(0, 0));
      ticks(12);
      set_field_lock(l, 50, 3);
      settle();
      expect_lock(l, 1'b1, "LOCK_CNT lowered to the count before the response");
      switch_off(l);
    end
    need("HELPER lock", 5);
    need("MAIN lock", 5);
    need("HELPER unlock", 4);
    need("MAIN unlock", 4);
  endtask

  // saturation of i, u, avg and the word at both ends, with the error reversing
  task automatic test_sat(int count);
    int reps;
    reps = count < 4 ? 4 : (count > 40 ? 40 : count);
    for (int l = 0; l < NumLoop; l++) begin
      if (l == LoopMain) main_alone();
      for (int pol = 0; pol < 2; pol++) begin
        longint sgn;
        sgn = pol != 0 ? -1 : 1;
        set_pol(l, pol[0]);
        set_bias(l, 16'h8000);
        set_gains(l, 0, 0, 24'hFF_FFFF, 0, 24'hFF_FFFF, 0);
        set_field_freq(l, 0, 8);
        switch_on(l);

        // i to the high limit in FREQ and held there, then reversing
        for (int k = 0; k < 3; k++) run(l, 0, sgn * ((64'sd1 <<< 20) - 1));
        set_bias(l, 16'h8001);
        run(l, 0, sgn * 5);
        run(l, 0, -sgn * 1);
        run(l, 0, -sgn * 1);
        set_bias(l, 16'h8000);
        for (int k = 0; k < 3; k++) run(l, 0, -sgn * (64'sd1 <<< 20));
        set_bias(l, 16'h7FFF);
        run(l, 0, -sgn * 3);
        run(l, 0, sgn * 1);
        set_bias(l, 16'h8000);

        // small gain, within one term of the limit and then across it
        set_gains(l, 0, 0, 24'h00_0001, 0, 24'h10_0000, 0);
        run(l, 0, sgn * 2000);
        for (int k = 0; k < reps; k++) run(l, 0, sgn * (coin() ? 131071 : -131072));

        // PHASE from the high limit, held while I pushes further and free when it reverses
        set_gains(l, 0, 0, 24'hFF_FFFF, 0, 24'hFF_FFFF, 0);
        set_field_freq(l, (64'sd1 <<< 20) - 1, 1);
        run(l, 0, sgn * ((64'sd1 <<< 20) - 1));
        expect_mode(l, LOOP_PHASE, "FREQ_CNT 1 from the limit");
        set_field_lock(l, 0, 255);
        set_field_unlock(l, 65535, 255);
        set_gains(l, 0, 0, 24'h00_1000, 0, 0, 0);
        run(l, sgn * 100, 0);
        run(l, sgn * 1, 0);
        run(l, -sgn * 100, 0);
        run(l, sgn * 200, 0);
        run(l, sgn * 1, 0);
        for (int k = 0; k < 3; k++) run(l, -sgn * 65536, 0);
        set_gains(l, 0, 0, 24'hFF_FFFF, 0, 0, 0);
        for (int k = 0; k < 3; k++) run(l, -sgn * 65536, 0);
        run(l, -sgn * 5, 0);
        run(l, sgn * 5, 0);
        run(l, sgn * 65535, 0);

        // u clamps from P with i inside its range
        switch_off(l);
        switch_on(l);
        to_phase(l);
        set_gains(l, 24'hFF_FFFF, 0, 24'h00_0100, 0, 0, 0);
        for (int k = 0; k < 3; k++) run(l, sgn * 60000, 0);
        run(l, sgn * 3, 0);
        run(l, -sgn * 3, 0);
        for (int k = 0; k < 3; k++) run(l, -sgn * 60000, 0);
        run(l, -sgn * 3, 0);
        run(l, sgn * 3, 0);

        // the DAC range stops integration with i and u inside theirs
        set_gains(l, 0, 0, 24'h10_0000, 0, 0, 0);
        run(l, 0, 0);
        set_bias(l, 16'hFFFF);
        run(l, sgn * 40, 0);
        run(l, sgn * 40, 0);
        run(l, -sgn * 40, 0);
        set_bias(l, 16'h0000);
        run(l, -sgn * 40, 0);
        run(l, -sgn * 40, 0);
        run(l, sgn * 40, 0);
        run(l, sgn * 40, 0);
        set_bias(l, 16'h8000);

        // the average at both limits, with BIAS away from the end that i is driven to
        set_gains(l, 0, 0, 24'hFF_FFFF, 0, 0, 0);
        set_bias(l, 16'h0000);
        for (int k = 0; k < 2; k++) run(l, sgn * 65535, 0);
        set_field_lock(l, 65535, 1);
        set_hold_step(l, 1, 0);
        run(l, sgn * 65535, 0);
        expect_lock(l, 1'b1, "lock with LOCK_CNT 1");
        for (int k = 0; k < 2; k++) run(l, sgn * 65535, 0);
        set_bias(l, 16'hFFFF);
        for (int k = 0; k < 4; k++) run(l, -sgn * 65536, 0);
        set_bias(l, 16'h8000);
        set_hold_step(l, 1, 3);
        for (int k = 0; k < 4; k++) run(l, sgn * 65535, 0);
        for (int k = 0; k < reps; k++) run(l, coin() ? 65535 : -65536, 0);
        switch_off(l);
      end
    end
    need("i clamped high", 4);
    need("i clamped low", 4);
    need("u clamped high", 2);
    need("u clamped low", 2);
    need("DAC clamped high", 2);
    need("DAC clamped low", 2);
    need("integration held high", 2);
    need("integration held low", 2);
    need("avg at high limit", 2);
    need("avg at low limit", 2);
  endtask

  // a locked loop whose word sits far from BIAS + avg because of its last P term
  task automatic locked_with_offset(int l, longint p_err, int avg_shift = 2);
    set_gains(l, 24'h10_0000, 0, 24'h00_0800, 10, 24'h10_0000, 0);
    set_hold_step(l, longint'(get_loop(l).hold_step), avg_shift);
    switch_on(l);
    run(l, 0, 20);
    to_phase(l, 20);
    to_lock(l, 10);
    run(l, 10, 0);
    run(l, p_err, 0);
  endtask

  // until HOLD has its target and the word has reached it
  task automatic wait_ramp(int l, int limit);
    int spent;
    spent = 0;
    while (spent < 200 && !(model.lp[l].mode == LOOP_HOLD && model.lp[l].target_valid)) begin
      @(negedge clk);
      spent++;
    end
    while (spent < limit && model.lp[l].mode == LOOP_HOLD && model.lp[l].word != model.lp[l].target) begin
      @(negedge clk);
      spent++;
    end
  endtask

  task automatic test_hold();
    int steps[6] = '{3, 0, 1, 2, 7, 425};
    int offsets[6] = '{2000, -2000, 1500, -900, 700, -150};

    // MAIN ramps to its average with several HOLD_STEP values, both ways
    main_alone();
    foreach (steps[k]) begin
      set_hold_step(LoopMain, longint'(steps[k]));
      locked_with_offset(LoopMain, longint'(offsets[k]));
      set_hold(LoopMain, 1'b1);
      wait_ramp(LoopMain, 200000);
      ticks(3 * (steps[k] == 0 ? 1 : steps[k]) + 5);
      expect_mode(LoopMain, LOOP_HOLD, "HOLD bit set");
      set_hold(LoopMain, 1'b0);
      settle();
      expect_mode(LoopMain, LOOP_FREQ, "HOLD bit cleared after the ramp");
      run(LoopMain, 0, 1);
      switch_off(LoopMain);
    end

    // HOLD_STEP changed during a ramp
    set_hold_step(LoopMain, 6);
    locked_with_offset(LoopMain, 1500);
    set_hold(LoopMain, 1'b1);
    ticks(100);
    set_hold_step(LoopMain, 2);
    ticks(37);
    set_hold_step(LoopMain, 9);
    ticks(91);
    set_hold_step(LoopMain, 1);
    ticks(3);
    set_hold_step(LoopMain, 0);
    wait_ramp(LoopMain, 20000);
    set_hold(LoopMain, 1'b0);
    settle();
    expect_mode(LoopMain, LOOP_FREQ, "HOLD left after the ramp");
    run(LoopMain, 0, 0);
    switch_off(LoopMain);

    // REF lost during a ramp keeps HOLD, also with the HOLD bit cleared
    cfg.hold_en = 1'b1;
    set_hold_step(LoopMain, 4);
    locked_with_offset(LoopMain, -1800);
    set_hold(LoopMain, 1'b1);
    ticks(60);
    loss.ref_lost = 1'b1;
    ticks(10);
    set_hold(LoopMain, 1'b0);
    ticks(80);
    expect_mode(LoopMain, LOOP_HOLD, "HOLD bit cleared while REF is lost");
    wait_ramp(LoopMain, 20000);
    ticks(20);
    loss.ref_lost = 1'b0;
    settle();
    expect_mode(LoopMain, LOOP_FREQ, "REF back after the ramp");
    switch_off(LoopMain);

    // holdover on REF loss and REF back after the ramp
    set_hold_step(LoopMain, 3);
    locked_with_offset(LoopMain, 2500);
    loss.ref_lost = 1'b1;
    settle();
    expect_mode(LoopMain, LOOP_HOLD, "REF lost with MAIN locked and HOLD_EN");
    wait_ramp(LoopMain, 20000);
    ticks(10);
    loss.ref_lost = 1'b0;
    settle();
    expect_mode(LoopMain, LOOP_FREQ, "REF back after the ramp");
    run(LoopMain, 0, 0);

    // REF lost and back within one MAIN update, then lost during one
    to_phase(LoopMain);
    to_lock(LoopMain);
    push(LoopMain, mk_upd(100, 0));
    ticks(8);
    loss.ref_lost = 1'b1;
    ticks(5);
    loss.ref_lost = 1'b0;
    settle();
    expect_mode(LoopMain, LOOP_PHASE, "REF lost and back during an update");
    push(LoopMain, mk_upd(100, 0));
    ticks(8);
    loss.ref_lost = 1'b1;
    settle();
    expect_mode(LoopMain, LOOP_HOLD, "REF lost during an update");
    ticks(30);
    set_enable(LoopMain, 1'b0);
    ticks(30);
    loss.ref_lost = 1'b0;
    settle();
    expect_mode(LoopMain, LOOP_OFF, "ENABLE cleared in HOLD");

    // ENABLE cleared during a ramp and before the hold target
    set_hold_step(LoopMain, 10);
    locked_with_offset(LoopMain, 800);
    set_hold(LoopMain, 1'b1);
    ticks(45);
    switch_off(LoopMain);
    set_hold(LoopMain, 1'b0);
    locked_with_offset(LoopMain, 800);
    set_hold(LoopMain, 1'b1);
    ticks(3);
    switch_off(LoopMain);
    set_hold(LoopMain, 1'b0);

    // no holdover when MAIN is unlocked or HOLD_EN is 0
    set_hold_step(LoopMain, 3);
    locked_with_offset(LoopMain, 300);
    cfg.hold_en = 1'b0;
    loss.ref_lost = 1'b1;
    ticks(50);
    expect_mode(LoopMain, LOOP_PHASE, "REF lost with HOLD_EN 0");
    loss.ref_lost = 1'b0;
    cfg.hold_en = 1'b1;
    set_field_unlock(LoopMain, 0, 1);
    run(LoopMain, 5, 0);
    expect_lock(LoopMain, 1'b0, "unlock with UNLOCK_THR 0");
    to_phase(LoopMain);
    loss.ref_lost = 1'b1;
    ticks(50);
    expect_mode(LoopMain, LOOP_PHASE, "REF lost with MAIN unlocked");
    loss.ref_lost = 1'b0;
    switch_off(LoopMain);

    // HELPER frozen on REF loss in PHASE, kept in FREQ, ramped by its HOLD bit
    cfg.helper_ext = 1'b0;
    set_hold_step(LoopHelper, 2);
    locked_with_offset(LoopHelper, 900);
    loss.ref_lost = 1'b1;
    ticks(200);
    expect_mode(LoopHelper, LOOP_HOLD, "REF lost with HELPER in PHASE");
    loss.ref_lost = 1'b0;
    settle();
    expect_mode(LoopHelper, LOOP_FREQ, "REF back after a frozen HOLD");
    run(LoopHelper, 0, 3);
    loss.ref_lost = 1'b1;
    ticks(50);
    expect_mode(LoopHelper, LOOP_FREQ, "REF lost with HELPER in FREQ");
    loss.ref_lost = 1'b0;
    to_phase(LoopHelper);
    to_lock(LoopHelper);
    run(LoopHelper, -700, 0);
    set_hold(LoopHelper, 1'b1);
    ticks(30);
    loss.ref_lost = 1'b1;
    set_hold(LoopHelper, 1'b0);
    wait_ramp(LoopHelper, 20000);
    loss.ref_lost = 1'b0;
    settle();
    expect_mode(LoopHelper, LOOP_FREQ, "HELPER back from a ramp");

    // hold target clamped at the top of the DAC range
    set_bias(LoopHelper, 16'hFFF0);
    set_hold_step(LoopHelper, 1);
    to_phase(LoopHelper, 400);
    to_lock(LoopHelper);
    set_bias(LoopHelper, 16'hFFFF);
    set_hold(LoopHelper, 1'b1);
    wait_ramp(LoopHelper, 20000);
    ticks(10);
    set_hold(LoopHelper, 1'b0);
    settle();
    set_bias(LoopHelper, 16'h8000);

    // both HOLD requests at once, MAIN's behind its update and HELPER's
    main_alone();
    set_enable(LoopHelper, 1'b1);
    settle();
    to_phase(LoopHelper);
    to_lock(LoopHelper);
    cfg.helper_ext = 1'b0;
    set_hold_step(LoopMain, 1);
    switch_on(LoopMain);
    to_phase(LoopMain);
    push(LoopMain, mk_upd(40, 0));
    ticks(4);
    set_hold(LoopHelper, 1'b1);
    set_hold(LoopMain, 1'b1);
    settle();
    wait_ramp(LoopHelper, 20000);
    wait_ramp(LoopMain, 20000);
    set_hold(LoopHelper, 1'b0);
    set_hold(LoopMain, 1'b0);
    settle();

    check_latency("MAIN hold target free", 7, 7);
    need("holdover", 4);
    need("ramp step up", 50);
    need("ramp step down", 50);
    need("hold target above");
    need("hold target below");
    need("MAIN LOOP_HOLD to LOOP_FREQ", 8);
    need("HELPER LOOP_PHASE to LOOP_HOLD", 2);
    need("MAIN LOOP_HOLD to LOOP_OFF", 3);
  endtask

  // HOLD bit cleared or REF back before the ramp has reached its target
  task automatic test_hold_exit();
    main_alone();
    cfg.hold_en = 1'b1;

    // HOLD bit cleared in the ticks around a ramp step, with updates arriving during the rest of the ramp
    for (int k = 0; k < 6; k++) begin
      set_hold_step(LoopMain, 5);
      locked_with_offset(LoopMain, 1200);
      set_hold(LoopMain, 1'b1);
      ticks(40 + k);
      set_hold(LoopMain, 1'b0);
      ticks(20);
      expect_mode(LoopMain, LOOP_HOLD, "HOLD bit cleared during the ramp");
      push(LoopMain, mk_upd(3, 3));
      push(LoopMain, mk_upd(4, 4));
      wait_ramp(LoopMain, 20000);
      settle();
      expect_mode(LoopMain, LOOP_FREQ, "ramp at its target after the HOLD bit cleared");
      run(LoopMain, 0, 0);
      switch_off(LoopMain);
    end

    // HOLD bit set for one tick, before the hold target is known
    set_hold_step(LoopMain, 2);
    locked_with_offset(LoopMain, 1200);
    set_hold(LoopMain, 1'b1);
    ticks(1);
    set_hold(LoopMain, 1'b0);
    ticks(3);
    expect_mode(LoopMain, LOOP_HOLD, "HOLD bit set for one tick");
    wait_ramp(LoopMain, 20000);
    settle();
    expect_mode(LoopMain, LOOP_FREQ, "ramp at its target after a one-tick HOLD bit");
    switch_off(LoopMain);

    // HOLD bit set again while the ramp still runs
    set_hold_step(LoopMain, 3);
    locked_with_offset(LoopMain, -1600);
    set_hold(LoopMain, 1'b1);
    ticks(60);
    set_hold(LoopMain, 1'b0);
    ticks(60);
    set_hold(LoopMain, 1'b1);
    ticks(60);
    set_hold(LoopMain, 1'b0);
    wait_ramp(LoopMain, 20000);
    settle();
    switch_off(LoopMain);

    // holdover with REF back before the ramp ends
    set_hold_step(LoopMain, 50);
    locked_with_offset(LoopMain, 2500);
    loss.ref_lost = 1'b1;
    settle();
    expect_mode(LoopMain, LOOP_HOLD, "REF lost with MAIN locked and HOLD_EN");
    ticks(800);
    loss.ref_lost = 1'b0;
    ticks(100);
    expect_mode(LoopMain, LOOP_HOLD, "REF back before the ramp ends");
    for (int k = 0; k < 4; k++) begin
      push(LoopMain, mk_upd(7, 7));
      ticks(150);
    end
    set_hold_step(LoopMain, 1);
    wait_ramp(LoopMain, 20000);
    settle();
    expect_mode(LoopMain, LOOP_FREQ, "ramp at its target after REF came back");
    run(LoopMain, 0, 0);

    // REF lost again during that ramp
    to_phase(LoopMain);
    to_lock(LoopMain, 30);
    run(LoopMain, 2000, 0);
    set_hold_step(LoopMain, 4);
    loss.ref_lost = 1'b1;
    ticks(100);
    loss.ref_lost = 1'b0;
    ticks(100);
    loss.ref_lost = 1'b1;
    ticks(100);
    loss.ref_lost = 1'b0;
    wait_ramp(LoopMain, 20000);
    settle();
    expect_mode(LoopMain, LOOP_FREQ, "ramp at its target after REF came back twice");

    need("MAIN update dropped in LOOP_HOLD", 16);
    need("MAIN HOLD left at the end of the ramp", 10);
    need("MAIN LOOP_HOLD to LOOP_FREQ", 10);
  endtask

  task automatic test_search();
    for (int l = 0; l < NumLoop; l++) begin
      if (l == LoopMain) main_alone();
      set_search(l, 100, 1'b0);
      switch_on(l);
      if (l == LoopHelper) loss.ref_lost = 1'b1;
      else loss.fb_lost = 1'b1;
      ticks(5);

      // single steps, a long pulse, POL, negative SEARCH
      for (int k = 0; k < 3; k++) begin
        pulse_search(l);
        settle();
      end
      pulse_search(l, 30);
      settle();
      set_search(l, 100, 1'b1);
      pulse_search(l);
      settle();
      set_search(l, 16'hFF06, 1'b0);
      pulse_search(l);
      settle();

      // behind a running and a waiting update, one deep
      if (l == LoopHelper) loss.ref_lost = 1'b0;
      else loss.fb_lost = 1'b0;
      push(l, mk_upd(0, 10));
      push(l, mk_upd(0, 20));
      ticks(5);
      pulse_search(l);
      ticks(3);
      pulse_search(l);
      settle();

      // pulses in the tick an update is taken, and in the tick the loop decides
      push(l, mk_upd(0, 5));
      pulse_search(l);
      settle();
      push(l, mk_upd(0, 5));
      ticks(1);
      pulse_search(l);
      settle();

      // a pending step dropped by a mode change
      push(l, mk_upd(0, 5));
      ticks(4);
      pulse_search(l);
      set_hold_step(l, 1);
      set_hold(l, 1'b1);
      settle();
      expect_mode(l, LOOP_HOLD, "HOLD bit with a step pending");
      pulse_search(l);
      settle();
      wait_ramp(l, 100000);
      set_hold(l, 1'b0);
      settle();

      // ignored in PHASE and OFF
      to_phase(l);
      pulse_search(l);
      settle();
      switch_off(l);
      pulse_search(l);
      settle();

      // saturation by search steps
      set_search(l, 16'h7FFF, 1'b0);
      switch_on(l);
      for (int k = 0; k < 20; k++) begin
        pulse_search(l);
        ticks(2);
      end
      settle();
      set_search(l, 16'h8000, 1'b0);
      for (int k = 0; k < 40; k++) begin
        pulse_search(l);
        ticks(14);
      end
      settle();
      switch_off(l);
    end
    check_latency("HELPER search free", 15, 15);
    check_latency("MAIN search free", 15, 15);
    need("search step", 20);
    need("search pulse ignored", 6);
    need("i clamped high", 2);
    need("i clamped low", 2);
  endtask

  task automatic test_slew();
    int sps[8];
    main_alone();
    cfg.nexp = 5'd10;
    cfg.sp_m = 16'd300;
    cfg.slew = 16'd64;
    ticks(3);
    switch_on(LoopMain);

    // forward, then the short way back across 0
    for (int k = 0; k < 8; k++) run(LoopMain, 0, 0);
    cfg.sp_m = 16'd1000;
    for (int k = 0; k < 8; k++) run(LoopMain, 0, 0);

    // redirect during a slew, a target of N/2 away and targets above N
    cfg.sp_m = 16'd400;
    run(LoopMain, 0, 0);
    run(LoopMain, 0, 0);
    cfg.sp_m = 16'd10;
    for (int k = 0; k < 6; k++) run(LoopMain, 0, 0);
    cfg.sp_m = 16'd522;
    for (int k = 0; k < 10; k++) run(LoopMain, 0, 0);
    cfg.sp_m = 16'd4100;
    for (int k = 0; k < 10; k++) run(LoopMain, 0, 0);

    // SLEW 0 and SLEW above N, dropped updates do not move it
    cfg.slew = 16'd0;
    cfg.sp_m = 16'd700;
    run(LoopMain, 0, 0, 1'b1, 1'b0);
    run(LoopMain, 0, 0);
    cfg.slew = 16'd5000;
    cfg.sp_m = 16'd100;
    run(LoopMain, 0, 0);

    // SP_M and SLEW changed between the grant and the response
    cfg.slew = 16'd3;
    push(LoopMain, mk_upd(0, 0));
    ticks(6);
    cfg.sp_m = 16'd900;
    cfg.slew = 16'd1;
    settle();
    for (int k = 0; k < 3; k++) run(LoopMain, 0, 0);

    // PHASE updates slew too, HOLD keeps sp_m, OFF follows the target
    cfg.slew = 16'd16;
    to_phase(LoopMain);
    cfg.sp_m = 16'd200;
    for (int k = 0; k < 4; k++) run(LoopMain, 0, 0);
    set_hold(LoopMain, 1'b1);
    settle();
    cfg.sp_m = 16'd600;
    ticks(20);
    set_hold(LoopMain, 1'b0);
    settle();
    run(LoopMain, 0, 0);
    switch_off(LoopMain);
    sps = '{5, 1023, 1024, 77, 2047, 65535, 0, 3};
    foreach (sps[k]) begin
      cfg.sp_m = 16'(sps[k] - 1);
      ticks(1);
      cfg.sp_m = 16'(sps[k]);
      ticks(3);
    end

    // other sizes of N
    for (int nexp = 11; nexp <= 16; nexp++) begin
      cfg.nexp = NExpW'(nexp);
      cfg.slew = 16'(1 << (nexp - 4));
      cfg.sp_m = 16'($urandom());
      ticks(2);
      switch_on(LoopMain);
      cfg.sp_m = 16'($urandom());
      for (int k = 0; k < 10; k++) run(LoopMain, 0, 0);
      switch_off(LoopMain);
    end
    need("shift done", 8);
    need("sp_m moved", 40);
  endtask

  task automatic test_pol();
    for (int l = 0; l < NumLoop; l++) begin
      if (l == LoopMain) main_alone();
      for (int pol = 0; pol < 2; pol++) begin
        set_pol(l, pol[0]);
        set_gains(l, 24'h12_3456, 12, 24'h65_4321, 14, 24'h11_1111, 8);
        set_search(l, 37, pol[0]);
        switch_on(l);
        run(l, 0, 300);
        run(l, 0, -500);
        if (l == LoopHelper) loss.ref_lost = 1'b1;
        else loss.fb_lost = 1'b1;
        pulse_search(l);
        settle();
        loss = '0;
        to_phase(l, 77);
        run(l, 900, 0);
        run(l, -1300, 0);
        to_lock(l, 5);
        run(l, 100, 0);
        switch_off(l);
      end
    end
  endtask

  // one HELPER and one MAIN update per beat with AUX traffic, against the figures of the interface
  task automatic test_latency(int count);
    int beat;
    main_alone();
    cfg.helper_ext = 1'b0;
    set_gains(LoopHelper, 24'h01_0000, 10, 24'h00_1000, 16, 24'h01_0000, 10);
    set_gains(LoopMain, 24'h01_0000, 10, 24'h00_1000, 16, 24'h01_0000, 10);
    set_field_freq(LoopHelper, 0, 2);
    set_field_freq(LoopMain, 0, 2);
    set_field_lock(LoopHelper, 50, 2);
    set_field_lock(LoopMain, 50, 2);
    set_field_unlock(LoopHelper, 500, 3);
    set_field_unlock(LoopMain, 500, 3);
    set_search(LoopHelper, 5, 1'b0);
    set_search(LoopMain, 16'hFFFB, 1'b0);
    switch_on(LoopHelper);
    switch_on(LoopMain);
    for (beat = 0; beat < count; beat++) begin
      int offset;
      offset = $urandom_range(3, 0) == 0 ? int'(rnd(60, 150)) : int'(rnd(-30, 30));
      if (beat % 40 == 30) begin
        // a beat without stamps on the searching side
        if (model.lp[LoopHelper].mode == LOOP_FREQ) begin
          loss.ref_lost = 1'b1;
          pulse_search(LoopHelper);
          loss.ref_lost = 1'b0;
        end else if (model.lp[LoopMain].mode == LOOP_FREQ) begin
          loss.fb_lost = 1'b1;
          pulse_search(LoopMain);
          loss.fb_lost = 1'b0;
        end
        ticks(200);
        continue;
      end
      if (beat == count / 2) begin
        set_field_freq(LoopHelper, 50, 2);
        set_field_freq(LoopMain, 50, 2);
      end
      if (offset < 0) begin
        push(LoopMain, mk_upd(rnd(-40, 40), rnd(-40, 40)));
        ticks(-offset);
      end
      push(LoopHelper, mk_upd(rnd(-40, 40), rnd(-40, 40)));
      if (offset > 0) ticks(offset);
      if (offset >= 0) push(LoopMain, mk_upd(rnd(-40, 40), rnd(-40, 40)));
      ticks(200 - (offset > 0 ? offset : -offset));
    end
    settle();

    // free-unit figures and the bounds of the interface specification
    check_latency("HELPER MOP_FREQ free", 27, 27);
    check_latency("MAIN MOP_FREQ free", 27, 27);
    check_latency("HELPER MOP_PHASE free", 44, 44);
    check_latency("MAIN MOP_PHASE free", 44, 44);
    check_latency("HELPER MOP_FREQ shared", 27, 67);
    check_latency("MAIN MOP_FREQ shared", 27, 71);
    check_latency("HELPER MOP_PHASE shared", 44, 84);
    check_latency("MAIN MOP_PHASE shared", 44, 88);
    need("HELPER lock");
    need("MAIN lock");
  endtask

  function automatic void check_latency(string kind, int low, int high);
    if (!lat_min.exists(kind)) fail("latency", $sformatf("no %s latency measured", kind));
    else if (lat_min[kind] < low || lat_max[kind] > high)
      fail("latency", $sformatf("%s latency %0d to %0d ticks, %0d to %0d allowed", kind, lat_min[kind],
                                lat_max[kind], low, high));
  endfunction

  // random sequences

  function automatic longint rand_err(int width, longint thr);
    case ($urandom_range(9, 0))
      0: return longint'(coin() ? thr : -thr);
      1: return longint'(coin() ? thr + 1 : -thr - 1);
      2: return sx(longint'($urandom()), width);
      3: return coin() ? (64'sd1 <<< (width - 1)) - 1 : -(64'sd1 <<< (width - 1));
      default: return rnd(-40, 40);
    endcase
  endfunction

  function automatic kfl_dd_loop_cfg_t rand_loop(kfl_dd_loop_cfg_t c);
    case ($urandom_range(13, 0))
      0: begin
        c.kp = GainW'($urandom());
        c.kp_shift = ShiftW'($urandom_range(40, 0));
      end
      1: begin
        c.ki = GainW'($urandom());
        c.ki_shift = ShiftW'($urandom_range(40, 0));
      end
      2: begin
        c.kf = GainW'($urandom());
        c.kf_shift = ShiftW'($urandom_range(40, 0));
      end
      3: c.lock_thr = (PhaseW - 1)'(coin() ? $urandom_range(100, 0) : $urandom());
      4: c.unlock_thr = (PhaseW - 1)'(coin() ? $urandom_range(400, 50) : $urandom());
      5: c.lock_cnt = CntW'($urandom_range(6, 0));
      6: c.unlock_cnt = CntW'($urandom_range(5, 0));
      7: c.freq_thr = (FreqW - 1)'(coin() ? $urandom_range(100, 0) : $urandom());
      8: c.freq_cnt = CntW'($urandom_range(4, 0));
      9: c.search = DacW'(coin() ? $urandom_range(200, 0) - 100 : $urandom());
      10: c.hold_step = HoldStepW'($urandom_range(3, 0) == 0 ? $urandom_range(300, 0) : $urandom_range(6, 0));
      11: c.avg_shift = AvgShiftW'($urandom());
      12: c.bias = DacW'(coin() ? $urandom() : 32'h8000 + $urandom_range(200, 0) - 100);
      default: c.pol = ~c.pol;
    endcase
    return c;
  endfunction

  // a ramp that has not reached its target
  function automatic bit ramping(int l);
    return model.lp[l].mode == LOOP_HOLD && model.lp[l].ramp &&
        (!model.lp[l].target_valid || model.lp[l].word != model.lp[l].target);
  endfunction

  task automatic random_setup();
    for (int l = 0; l < NumLoop; l++) begin
      kfl_dd_loop_cfg_t c;
      c = loop_defaults();
      c.kp_shift = ShiftW'($urandom_range(24, 4));
      c.ki_shift = ShiftW'($urandom_range(28, 8));
      c.kf_shift = ShiftW'($urandom_range(24, 4));
      c.lock_thr = 16'd40;
      c.unlock_thr = 16'd300;
      c.lock_cnt = CntW'($urandom_range(4, 1));
      c.unlock_cnt = CntW'($urandom_range(3, 1));
      c.freq_thr = 20'd40;
      c.freq_cnt = CntW'($urandom_range(3, 1));
      c.search = DacW'($urandom_range(100, 0) - 50);
      c.hold_step = HoldStepW'($urandom_range(4, 0));
      c.avg_shift = AvgShiftW'($urandom_range(6, 0));
      c.enable = 1'b1;
      set_loop(l, c);
    end
    cfg.nexp = NExpW'($urandom_range(16, 10));
    cfg.slew = 16'($urandom_range(64, 0));
    cfg.hold_en = 1'b1;
  endtask

  // one random action of the sequence
  task automatic random_action();
    int l;
    int pick;
    kfl_dd_loop_cfg_t c;
    // long ramps are cut short by a faster HOLD_STEP, so that the sequence keeps moving
    for (int r = 0; r < NumLoop; r++) begin
      longint left;
      left = model.lp[r].target - model.lp[r].word;
      if (left < 0) left = -left;
      if (ramping(r) && model.lp[r].target_valid && get_loop(r).hold_step > 1 &&
          left * longint'(get_loop(r).hold_step) > 20000) begin
        set_hold_step(r, 1);
        hit("HOLD_STEP lowered during a long ramp");
      end
    end
    l = $urandom_range(1, 0);
    c = get_loop(l);
    pick = $urandom_range(99, 0);
    if (pick < 55) begin
      bit lost;
      lost = loss.ref_lost || (l == LoopMain && loss.fb_lost);
      if (!lost) begin
        kfl_dd_upd_t u;
        u = mk_upd(rand_err(PhaseW, longint'(c.lock_thr)), rand_err(FreqW, longint'(c.freq_thr)),
                   $urandom_range(15, 0) != 0, $urandom_range(15, 0) != 0);
        push(l, u);
      end
      if (paced) ticks(coin() ? $urandom_range(60, 0) : $urandom_range(200, 30));
      else ticks($urandom_range(3, 0));
    end else if (pick < 70) begin
      set_loop(l, rand_loop(c));
      ticks($urandom_range(20, 0));
    end else if (pick < 74) begin
      c.enable = $urandom_range(7, 0) != 0;
      set_loop(l, c);
      ticks($urandom_range(30, 0));
    end else if (pick < 79) begin
      c.hold = $urandom_range(3, 0) == 0;
      if (early_exit && ramping(l)) c.hold = 1'b0;
      set_loop(l, c);
      ticks($urandom_range(200, 0));
    end else if (pick < 84) begin
      loss.ref_lost = $urandom_range(3, 0) == 0;
      if (early_exit && (ramping(LoopHelper) || ramping(LoopMain))) loss.ref_lost = 1'b0;
      if (!loss.ref_lost) loss.fb_lost = $urandom_range(5, 0) == 0;
      ticks($urandom_range(100, 0));
    end else if (pick < 89) begin
      if (loss.ref_lost || loss.fb_lost) begin
        if (loss.ref_lost && coin()) pulse_search(LoopHelper, $urandom_range(2, 1));
        else if (loss.fb_lost) pulse_search(LoopMain, $urandom_range(2, 1));
      end
      ticks($urandom_range(40, 0));
    end else if (pick < 92) begin
      bias_load[l] = 1'b1;
      ticks(1);
      bias_load[l] = 1'b0;
      ticks($urandom_range(5, 0));
    end else if (pick < 95) begin
      cfg.sp_m = 16'($urandom());
      cfg.slew = 16'($urandom_range(3, 0) == 0 ? $urandom() : $urandom_range(100, 0));
      ticks($urandom_range(10, 0));
    end else if (pick < 97) begin
      cfg.hold_en = $urandom_range(3, 0) != 0;
      cfg.helper_ext = coin();
    end else begin
      // NEXP changes while tagging is off, so without updates
      settle();
      cfg.nexp = NExpW'($urandom_range(16, 10));
      ticks(3);
    end
  endtask

  task automatic test_random(int count);
    random_setup();
    for (int k = 0; k < count; k++) random_action();
    loss = '0;
    need("update taken", count / 5);
    if (early_exit) need("HOLD left after a ramp that outlived its HOLD bit or REF loss", 5);
    if (aux_rate > 0) need("aux grant", 10);
  endtask

  task automatic test_reset(int count);
    random_setup();
    for (int k = 0; k < count; k++) begin
      random_action();
      if ($urandom_range(19, 0) == 0) begin
        reset_async($urandom_range(3, 1));
        loss = '0;
        random_setup();
      end
    end
    loss = '0;
    need("reset during an update", 4);
  endtask

  function automatic string metric_name(string text);
    string out;
    out = text.tolower();
    for (int k = 0; k < out.len(); k++) if (out[k] == " ") out[k] = "_";
    return out;
  endfunction

  function automatic void summary();
    $display("scenario counts:");
    foreach (cov[name]) $display("  %-44s %0d", name, cov[name]);
    foreach (lat_min[kind]) $display("latency %-28s %0d to %0d ticks", kind, lat_min[kind], lat_max[kind]);
    foreach (reading[key]) $display("open point %s (%0d times)", key, reading[key]);
    foreach (first_case[kind]) $display("first failure [%s] %s (%0d in all)", kind, first_case[kind], shown[kind]);
  endfunction

  initial begin
    int count;
    errors = 0;
    tick = 0;
    in_reset = 1'b0;
    randinit_checked = 1'b0;
    rst_n = 1'b1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("COUNT=%d", count)) count = 400;
    if (!$value$plusargs("BUDGET=%d", budget)) budget = 64'(count) * 400 + 200000;
    if (!$value$plusargs("AUX=%d", aux_rate)) aux_rate = 0;
    randinit = $test$plusargs("RANDINIT");
    randinit_mac = $test$plusargs("RANDINIT_MAC");
    if (!$value$plusargs("TRACE_FROM=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("MAX_ERRORS=%d", max_errors)) max_errors = 400;
    if (!$value$plusargs("TRACE_TO=%d", trace_to)) trace_to = -1;
    burst = $test$plusargs("BURST");
    early_exit = $test$plusargs("EARLY_EXIT");
    paced = !burst;
    model = new();
    cfg_defaults();
    bias_load = '0;
    loss = '0;
    upd_valid = '0;
    aux_valid = 1'b0;
    aux_req = '0;
    for (int l = 0; l < NumLoop; l++) begin
      upd[l] = '0;
      pace_until[l] = 0;
      take_at[l] = 0;
      decide_at[l] = 0;
      grant_at[l] = 0;
      search_at[l] = 0;
      hold_entry_at[l] = 0;
      last_hold_load[l] = NoTick;
      prev_word[l] = 'h8000;
      last_hold_step[l] = '0;
    end
    hold_step_changed = '0;
    exit_waited = '0;
    prev_slewing = 1'b0;
    prev_main_mode = LOOP_OFF;
    prev_sp_m = '0;
    #(FirstRise);
    reset_dut();

    case (test_name)
      "basic": test_basic();
      "handover": test_handover();
      "lock": test_lock();
      "sat": test_sat(count);
      "hold": test_hold();
      "hold_exit": test_hold_exit();
      "search": test_search();
      "slew": test_slew();
      "pol": test_pol();
      "random": test_random(count);
      "latency": test_latency(count);
      "reset": test_reset(count);
      default: fail("setup", $sformatf("unknown test %s", test_name));
    endcase
    settle(4);
    ticks(4);

    summary();
    foreach (lat_min[kind]) $display("METRIC dd_srv_latency_%s min=%0d max=%0d", metric_name(kind), lat_min[kind], lat_max[kind]);
    $display("METRIC dd_srv_ticks=%0d errors=%0d", tick, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
