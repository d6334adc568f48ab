`timescale 1ps / 1ps

// verilator lint_off UNUSEDSIGNAL
// the checks take whole settings and event structs, and each reads only some fields
module tb_gnss_srv;
  import kfl_gnss_pkg::*;
  import kfl_gnss_srv_model_pkg::*;

  localparam longint Period = 2353;
  localparam longint FirstRise = 1177;
  localparam longint HighTime = 1176;
  localparam int MaxShown = 6;
  localparam longint Budget = 256;
  localparam longint WorstLatency = 118;
  localparam int QuietTicks = 4;
  localparam longint BoundaryLoadWait = 16;

  // clock, first rise late so that a random start state can be read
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

  // servo and mac, wired as in the block's top
  kfl_gnss_srv_cfg_t cfg;
  logic pulse_valid;
  kfl_gnss_pulse_t pulse;
  logic close_valid;
  kfl_gnss_close_t close_ev;
  logic outlier;
  logic los;
  kfl_gnss_learn_wr_t learn_wr;
  logic win_en;
  logic jam_valid;
  kfl_gnss_jam_t jam;
  logic [YW-1:0] freq_word;
  logic freq_load;
  logic inc_load;
  logic [YW-1:0] inc_word;
  logic slew_load;
  logic [YW-1:0] slew_word;
  kfl_gnss_srv_evt_t evt;
  kfl_gnss_srv_stat_t stat;
  logic [NumMacReq-1:0] mac_req_valid;
  logic [NumMacReq-1:0] mac_req_ready;
  kfl_gnss_mac_req_t mac_req[NumMacReq];
  logic [NumMacReq-1:0] mac_rsp_valid;
  kfl_gnss_mac_rsp_t mac_rsp;

  kfl_gnss_srv #(
    .CFG       (KflGnssCfgDefault),
    .cfg_t     (kfl_gnss_srv_cfg_t),
    .pulse_t   (kfl_gnss_pulse_t),
    .close_t   (kfl_gnss_close_t),
    .jam_t     (kfl_gnss_jam_t),
    .learn_wr_t(kfl_gnss_learn_wr_t),
    .evt_t     (kfl_gnss_srv_evt_t),
    .stat_t    (kfl_gnss_srv_stat_t),
    .mac_req_t (kfl_gnss_mac_req_t),
    .mac_rsp_t (kfl_gnss_mac_rsp_t)
  ) u_srv (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .cfg_i          (cfg),
    .pulse_valid_i  (pulse_valid),
    .pulse_i        (pulse),
    .close_valid_i  (close_valid),
    .close_i        (close_ev),
    .outlier_i      (outlier),
    .los_i          (los),
    .learn_wr_i     (learn_wr),
    .win_en_o       (win_en),
    .jam_valid_o    (jam_valid),
    .jam_o          (jam),
    .freq_word_o    (freq_word),
    .freq_load_o    (freq_load),
    .inc_load_o     (inc_load),
    .inc_word_o     (inc_word),
    .slew_load_o    (slew_load),
    .slew_word_o    (slew_word),
    .mac_req_valid_o(mac_req_valid),
    .mac_req_ready_i(mac_req_ready),
    .mac_req_o      (mac_req),
    .mac_rsp_valid_i(mac_rsp_valid),
    .mac_rsp_i      (mac_rsp),
    .evt_o          (evt),
    .stat_o         (stat)
  );

  kfl_gnss_mac #(
    .NumReq(NumMacReq),
    .req_t (kfl_gnss_mac_req_t),
    .rsp_t (kfl_gnss_mac_rsp_t)
  ) u_mac (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .req_valid_i(mac_req_valid),
    .req_ready_o(mac_req_ready),
    .req_i      (mac_req),
    .rsp_valid_o(mac_rsp_valid),
    .rsp_o      (mac_rsp)
  );

  // run state
  gnss_srv_model model;
  string test_name;
  longint tick;
  longint budget;
  int count;
  int errors;
  int max_errors;
  int shown[string];
  string first_case[string];
  int cov[string];
  int lat_min[string];
  int lat_max[string];
  bit randinit;
  bit randinit_mac;
  bit randinit_checked;
  longint trace_from;
  longint trace_to;

  // events waiting for a routine, in arrival order
  typedef struct {
    bit is_pulse;
    kfl_gnss_pulse_t pl;
    kfl_gnss_close_t cl;
    longint at;
    bit busy;
  } event_t;

  event_t pending[$];
  bit in_flight;
  event_t flight;
  kfl_gnss_srv_cfg_t flight_cfg;
  bit flight_los;
  bit flight_cut;
  longint flight_grant;
  result_t boundary_loads[$];
  longint boundary_at[$];
  int quiet;
  kfl_gnss_srv_cfg_t last_cfg;
  bit last_los;
  logic [TickW+FineW-1:0] last_jam;
  logic [YW-1:0] last_word;
  bit word_known;
  wide_t early_slew;
  longint load_grant;
  longint last_load = -10;
  longint last_change = -10;
  longint change_at = -10;
  longint last_close = -100;
  kfl_gnss_mode_e change_mode;
  bit change_locked;
  kfl_gnss_srv_evt_t change_evt;
  kfl_gnss_learn_wr_t held_writes[$];
  longint early_slew_at = -10;
  int evt_want[8];
  int evt_seen[8];
  string evt_names[8] = '{"PULSE", "LOCK", "UNLOCK", "HOLDOVER", "RECOVER", "JAM", "PHASE_JUMP", "LEARNED"};

  // slot bookkeeping of the pulse front end, kept by the drivers
  logic [TickW-1:0] slot;
  bit slot_filled;
  bit prev_filled;
  int empty_run;
  int los_slots;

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

  function automatic void need(string name, int times = 1);
    if (seen(name) < times) fail("scenario", $sformatf("%s reached %0d times, %0d wanted", name, seen(name), times));
  endfunction

  function automatic void latency(string kind, int value);
    if (!lat_min.exists(kind) || value < lat_min[kind]) lat_min[kind] = value;
    if (!lat_max.exists(kind) || value > lat_max[kind]) lat_max[kind] = value;
  endfunction

  function automatic bit coin();
    return $urandom_range(1, 0) == 1;
  endfunction

  function automatic wide_t rnd(wide_t low, wide_t high);
    return low + wide_t'($urandom_range(32'(high - low), 0));
  endfunction

  function automatic wide_t w48(logic [YW-1:0] v);
    return sxw(wide_t'(v), YW);
  endfunction

  // model notes become scenario counts
  function automatic void take_notes();
    while (model.note.size() > 0) begin
      if (tick >= trace_from && tick <= trace_to) $display("trace %0d model: %s", tick, model.note[0]);
      hit(model.note.pop_front());
    end
  endfunction

  function automatic void add_events(kfl_gnss_srv_evt_t ev);
    logic [7:0] bits;
    bits = ev;
    for (int k = 0; k < 8; k++) if (bits[7-k]) evt_want[k]++;
  endfunction

  // checks

  function automatic void check_value(string what, wide_t want, wide_t got, string where);
    if (want != got) fail(what, $sformatf("%s expected %0d, seen %0d (%s)", what, want, got, where));
  endfunction

  function automatic void check_load(result_t r);
    string where;
    where = $sformatf("%s load, mode %s", r.kind, model.mode.name());
    check_value("freq_word_o", r.y, w48(freq_word), where);
    check_value("inc_word_o", r.inc, w48(inc_word), where);
    check_value("slew_word_o", r.slew, w48(slew_word), where);
    if (early_slew_at == tick - 1) begin
      check_value("slew_word_o", r.slew, early_slew, {where, ", a tick ahead of the load tick"});
      hit("slew word also loaded a tick ahead");
    end
    check_value("jam_valid_o", wide_t'(r.jam), wide_t'(jam_valid), where);
    if (r.jam && jam_valid) begin
      check_value("jam_o", r.jam_step, sxw(wide_t'(jam.step), TickW + FineW), where);
      if (jam.step !== last_jam) fail("jam_o", "jam_o changed in the tick of jam_valid_o");
    end
    add_events(r.evt);
    hit({r.kind, " load"});
  endfunction

  // grant to load tick of each mac routine
  function automatic int op_latency(string op);
    case (op)
      "MEAS": return 30;
      "ACQ": return 47;
      "TRACK": return 39;
      "LOAD": return 6;
      "ADVANCE": return 10;
      "LEARN": return 14;
      "WINDOW": return 35;
      "HOLD": return 15;
      default: return -1;
    endcase
  endfunction

  // a waiting routine is granted in the load tick of the one ahead, a free one in the tick after its event,
  // unless changes between routines took idle ticks first (one each, at most four)
  function automatic void check_grant_tick(event_t e);
    longint due;
    string kind;
    kind = e.is_pulse ? "pulse" : "close";
    due = e.at + 1 > last_load ? e.at + 1 : last_load;
    if (tick == due) hit({kind, " granted on time"});
    else if (last_change >= due - 1 && tick > due && tick <= due + 5) hit({kind, " grant after changes between routines"});
    else fail("grant tick", $sformatf("%s of tick %0d granted in tick %0d, tick %0d expected (last load %0d)", kind,
                                      e.at, tick, due, last_load));
  endfunction

  function automatic void check_evt(kfl_gnss_srv_evt_t want, string where);
    if (evt != want) fail("events", $sformatf("events in the load tick %b, %b expected (%s)", evt, want, where));
  endfunction

  function automatic void check_stat(string where);
    string what;
    what = "";
    if (stat.mode != model.mode) what = {what, $sformatf(" mode %s/%s", model.mode.name(), stat.mode.name())};
    if (stat.locked != model.locked) what = {what, $sformatf(" locked %0d/%0d", model.locked, stat.locked)};
    if (win_en != (model.mode inside {GM_TRACK, GM_HOLDOVER}))
      what = {what, $sformatf(" win_en_o -/%0d", win_en)};
    if (sxw(wide_t'(stat.te_c), TeW) != model.te_c)
      what = {what, $sformatf(" te_c %0d/%0d", model.te_c, sxw(wide_t'(stat.te_c), TeW))};
    if (w48(stat.y) != model.y) what = {what, $sformatf(" y %0d/%0d", model.y, w48(stat.y))};
    if (w48(stat.integ) != model.i) what = {what, $sformatf(" i %0d/%0d", model.i, w48(stat.integ))};
    if (w48(stat.a) != model.a) what = {what, $sformatf(" a %0d/%0d", model.a, w48(stat.a))};
    if (w48(stat.d) != model.d) what = {what, $sformatf(" d %0d/%0d", model.d, w48(stat.d))};
    if (int'(stat.win_count) != model.win_count)
      what = {what, $sformatf(" win_count %0d/%0d", model.win_count, stat.win_count)};
    if (stat.clamp != model.clamp) what = {what, $sformatf(" CLAMP %0d/%0d", model.clamp, stat.clamp)};
    if (stat.i_sat != model.i_sat) what = {what, $sformatf(" I_SAT %0d/%0d", model.i_sat, stat.i_sat)};
    if (stat.y_sat != model.y_sat) what = {what, $sformatf(" Y_SAT %0d/%0d", model.y_sat, stat.y_sat)};
    if (stat.sum_sat != model.sum_sat) what = {what, $sformatf(" SUM_SAT %0d/%0d", model.sum_sat, stat.sum_sat)};
    if (stat.p_sat != model.p_sat) what = {what, $sformatf(" P_SAT %0d/%0d", model.p_sat, stat.p_sat)};
    if (stat.d_sat != model.d_sat) what = {what, $sformatf(" D_SAT %0d/%0d", model.d_sat, stat.d_sat)};
    if (stat.learned != model.learned) what = {what, $sformatf(" LEARNED %0d/%0d", model.learned, stat.learned)};
    if (stat.learning != model.runs(cfg, los))
      what = {what, $sformatf(" LEARNING %0d/%0d", model.runs(cfg, los), stat.learning)};
    if (what != "") fail("status", $sformatf("status differs (expected/seen) %s:%s", where, what));
  endfunction

  function automatic void check_events(string where);
    for (int k = 0; k < 8; k++)
      if (evt_want[k] != evt_seen[k])
        fail({evt_names[k], " event"}, $sformatf("%s events: %0d expected, %0d seen (%s)", evt_names[k],
                                                 evt_want[k], evt_seen[k], where));
  endfunction

  function automatic void trace();
    $display("trace %0d mode %s/%s flight %0d pend %0d mac v %b r %b rsp %b load %0d y %0d jam %0d evt %b busy %0d",
             tick, model.mode.name(), stat.mode.name(), in_flight, pending.size(), mac_req_valid, mac_req_ready,
             mac_rsp_valid, freq_load, w48(freq_word), jam_valid, evt, stat.busy);
    if (freq_load)
      $display("trace %0d model i %0d y %0d a %0d d %0d p %0d n %0d | seen i %0d y %0d a %0d d %0d flags %b", tick,
               model.i, model.y, model.a, model.d, model.p, model.n, w48(stat.integ), w48(stat.y), w48(stat.a),
               w48(stat.d), {stat.clamp, stat.i_sat, stat.y_sat, stat.sum_sat, stat.p_sat, stat.d_sat});
  endfunction

  // monitor, once a tick on the values of the tick that ends
  function automatic void monitor();
    result_t r;
    kfl_gnss_srv_evt_t ev;
    bit active;
    bit changed;
    logic [7:0] bits;

    tick++;
    if (tick > budget) $fatal(1, "watchdog: %s ran past its budget of %0d ticks", test_name, budget);
    if ($isunknown({win_en, jam_valid, freq_load, inc_load, slew_load, evt, mac_req_valid, mac_req_ready,
                    mac_rsp_valid}) || $isunknown({freq_word, inc_word, slew_word, stat}))
      fail("unknown", "servo or mac output unknown");
    if (tick >= trace_from && tick <= trace_to) trace();
    active = 1'b0;

    // load tick; the slew word may load in the tick ahead of it too, with the same word
    if (inc_load != freq_load)
      fail("load strobes", $sformatf("freq_load_o %0d, inc_load_o %0d", freq_load, inc_load));
    if (early_slew_at == tick - 1 && !freq_load)
      fail("slew load tick", "slew_load_o in a tick that is not followed by a load tick");
    if (slew_load && !freq_load) begin
      early_slew = w48(slew_word);
      early_slew_at = tick;
    end
    if (freq_load && !slew_load) fail("slew load tick", "load tick without slew_load_o");
    if (jam_valid && !freq_load) fail("jam_valid_o", "jam_valid_o outside a load tick");
    if (freq_load) begin
      active = 1'b1;
      if (boundary_loads.size() > 0 && !in_flight) begin
        r = boundary_loads.pop_front();
        void'(boundary_at.pop_front());
        check_load(r);
        check_evt(r.evt, "LOAD routine");
        latency("LOAD routine grant to load", int'(tick - load_grant));
        if (int'(tick - load_grant) != op_latency("LOAD"))
          fail("latency", $sformatf("LOAD routine took %0d ticks from grant to load tick, %0d specified",
                                    tick - load_grant, op_latency("LOAD")));
        check_stat("after the LOAD routine");
        last_load = tick;
      end else if (in_flight) begin
        if (flight.is_pulse) r = model.pulse(flight_cfg, flight_los, flight.pl);
        else r = model.close(flight_cfg, flight_los, flight_cut, flight.cl);
        check_load(r);
        check_evt(r.evt, {r.kind, " ", r.op});
        take_notes();
        begin
          string kind;
          int lat;
          int want;
          kind = flight.is_pulse ? "pulse" : "close";
          lat = int'(tick - flight.at);
          want = op_latency(r.op);
          latency($sformatf("%s event to load %s", kind, flight.at + 1 == flight_grant ? "free" : "busy"), lat);
          latency($sformatf("%s grant to load", r.op), int'(tick - flight_grant));
          if (int'(tick - flight_grant) != want)
            fail("latency", $sformatf("%s %s routine took %0d ticks from grant to load tick, %0d specified", kind,
                                      r.op, tick - flight_grant, want));
          if (longint'(lat) >= Budget || longint'(lat) > WorstLatency)
            fail("latency", $sformatf("%s routine took %0d ticks from its event to its load tick, %0d at most", kind,
                                      lat, WorstLatency));
        end
        in_flight = 1'b0;
        check_stat("in the load tick");
        last_load = tick;
        while (held_writes.size() > 0) model.learn_write(held_writes.pop_front());
        take_notes();
      end else begin
        fail("load", $sformatf("load tick with no routine and no mode change, y %0d", w48(freq_word)));
      end
    end
    last_jam = jam.step;
    if (word_known && !freq_load && freq_word != last_word)
      fail("freq_word_o", "freq_word_o changed outside a load tick");
    last_word = freq_word;
    word_known = 1'b1;

    // events
    bits = evt;
    for (int k = 0; k < 8; k++) if (bits[7-k]) evt_seen[k]++;

    // a change between routines shows in the status and the events of the next tick
    if (change_at == tick - 1) begin
      if (stat.mode != change_mode || stat.locked != change_locked)
        fail("change timing", $sformatf("mode %s locked %0d in the tick after a change, %s %0d expected",
                                        stat.mode.name(), stat.locked, change_mode.name(), change_locked));
      check_evt(change_evt, "the tick after a change between routines");
    end

    // mode changes between routines
    changed = 1'b0;
    void'(model.watch(cfg, los));
    if (!in_flight) begin
      ev = '0;
      if (model.boundary(cfg, los, r, ev)) begin
        boundary_loads.push_back(r);
        boundary_at.push_back(tick);
      end
      add_events(ev);
      if (model.note.size() > 0) begin
        changed = 1'b1;
        last_change = tick;
        change_at = tick;
        change_mode = model.mode;
        change_locked = model.locked;
        change_evt = ev;
      end
      take_notes();
      void'(model.watch(cfg, los));
    end
    if (boundary_loads.size() > 0 && tick - boundary_at[0] > BoundaryLoadWait) begin
      fail("load", $sformatf("no load of Y_BIAS %0d ticks after EN was cleared", tick - boundary_at[0]));
      void'(boundary_loads.pop_front());
      void'(boundary_at.pop_front());
    end

    // grants; a routine may ask the mac more than once, and its first grant is its grant tick
    for (int p = 0; p < NumMacReq; p++) begin
      if (mac_req_valid[p] && mac_req_ready[p]) begin
        bit is_pulse;
        int index;
        active = 1'b1;
        is_pulse = p == MacPortPulse;
        if (in_flight) begin
          if (flight.is_pulse != is_pulse)
            fail("grant", $sformatf("%s grant while a %s routine runs", is_pulse ? "pulse" : "close",
                                    flight.is_pulse ? "pulse" : "close"));
        end else if (boundary_loads.size() > 0 && !is_pulse && !close_waits()) begin
          hit("LOAD routine after EN cleared");
          load_grant = tick;
        end else if (pending.size() == 0) begin
          fail("grant", $sformatf("%s grant with no event waiting", is_pulse ? "pulse" : "close"));
        end else begin
          index = 0;
          if (boundary_loads.size() > 0) begin
            // a routine that starts ahead of the LOAD routine loads Y_BIAS itself, and the LOAD is dropped
            hit($sformatf("LOAD routine dropped for a %s routine", is_pulse ? "pulse" : "close"));
            void'(boundary_loads.pop_front());
            void'(boundary_at.pop_front());
          end
          if (pending[0].is_pulse != is_pulse) begin
            fail("order", $sformatf("%s granted ahead of the %s that arrived first", is_pulse ? "pulse" : "close",
                                    pending[0].is_pulse ? "pulse" : "close"));
            foreach (pending[k]) if (pending[k].is_pulse == is_pulse) index = k;
          end
          flight = pending[index];
          pending.delete(index);
          check_grant_tick(flight);
          in_flight = 1'b1;
          flight_grant = tick;
          flight_cfg = cfg;
          flight_los = los;
          flight_cut = is_pulse ? 1'b0 : model.take_cut();
          if (flight.busy) hit({is_pulse ? "pulse" : "close", " routine waited"});
        end
      end
    end
    if (in_flight && tick > flight_grant && !stat.busy) fail("status", "BUSY clear while a routine runs");
    if (in_flight && tick - flight_grant >= Budget)
      fail("latency", $sformatf("routine granted at tick %0d has not loaded", flight_grant));
    if (pending.size() > 0 && tick - pending[0].at >= Budget) begin
      fail("lost event", $sformatf("%s event of tick %0d has waited a whole budget without a grant; dropped",
                                   pending[0].is_pulse ? "pulse" : "close", pending[0].at));
      void'(pending.pop_front());
    end

    // inputs of this tick
    if (outlier) begin
      active = 1'b1;
      if (in_flight && flight.is_pulse && model.mode != GM_TRACK)
        fail("test sequence", "outlier sent while a pulse routine that can change the mode runs");
      if (in_flight) hit(flight.is_pulse ? "outlier during a pulse routine" : "outlier during a close routine");
      model.outlier(cfg);
      take_notes();
    end
    if (learn_wr.a_load || learn_wr.d_load) begin
      active = 1'b1;
      if (in_flight) begin
        held_writes.push_back(learn_wr);
        hit("learned value written during a routine");
      end else begin
        model.learn_write(learn_wr);
        take_notes();
      end
    end
    if (close_valid) begin
      event_t e;
      active = 1'b1;
      e.is_pulse = 1'b0;
      e.cl = close_ev;
      e.pl = '0;
      e.at = tick;
      e.busy = in_flight || pending.size() > 0;
      foreach (pending[k]) if (!pending[k].is_pulse) fail("queue", "second close while one waits");
      pending.push_back(e);
    end
    if (pulse_valid) begin
      event_t e;
      active = 1'b1;
      e.is_pulse = 1'b1;
      e.pl = pulse;
      e.cl = '0;
      e.at = tick;
      e.busy = in_flight || pending.size() > 0;
      foreach (pending[k]) if (pending[k].is_pulse) fail("queue", "second pulse while one waits");
      pending.push_back(e);
      model.pulse_arrived();
      if (close_valid) hit("pulse and close in one tick");
      else if (e.busy) hit("pulse while the unit is busy");
    end else if (close_valid && in_flight) begin
      hit(flight.is_pulse ? "close while a pulse routine runs" : "close while a close routine runs");
    end

    // status after each load, and whenever the unit has been quiet
    if (cfg != last_cfg || los != last_los || changed) active = 1'b1;
    last_cfg = cfg;
    last_los = los;
    if (active || in_flight || pending.size() > 0 || boundary_loads.size() > 0) quiet = 0;
    else quiet++;
    if (quiet == QuietTicks) begin
      check_stat("quiet");
      check_events("quiet");
      if (stat.busy) fail("status", "BUSY set while the unit is quiet");
    end
  endfunction

  always @(negedge rst_n) begin
    #1;
    if (rst_n === 1'b0) check_reset_values();
  end

  function automatic void check_reset_values();
    if (freq_load !== 1'b0 || inc_load !== 1'b0 || slew_load !== 1'b0 || jam_valid !== 1'b0)
      fail("reset", "load or jam strobes not 0 during reset");
    if (evt !== '0 || mac_req_valid !== '0 || mac_rsp_valid !== '0)
      fail("reset", "events, mac requests or responses not 0 during reset");
  endfunction

  always @(posedge clk) begin
    if (rst_n === 1'b1) monitor();
    else check_reset_values();
  end

  // drivers

  task automatic ticks(int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic bit quiet_now();
    return !in_flight && pending.size() == 0 && boundary_loads.size() == 0 && !pulse_valid && !close_valid;
  endfunction

  task automatic settle(int extra = QuietTicks + 1);
    int q;
    q = 0;
    while (q < extra) begin
      @(negedge clk);
      if (quiet_now()) q++;
      else q = 0;
    end
  endtask

  function automatic bit pulse_waits();
    foreach (pending[k]) if (pending[k].is_pulse) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit close_waits();
    foreach (pending[k]) if (!pending[k].is_pulse) return 1'b1;
    return 1'b0;
  endfunction

  // one accepted pulse of the current slot
  function automatic kfl_gnss_pulse_t make_pulse(wide_t te, bit use_qerr, logic signed [QerrW-1:0] qerr);
    kfl_gnss_pulse_t pl;
    pl.te = TeW'(te);
    pl.slot = slot;
    pl.follows = prev_filled;
    pl.qerr_use = use_qerr;
    pl.qerr = use_qerr ? qerr : QerrW'($urandom());
    return pl;
  endfunction

  // te that gives the wanted te_c with the current settings
  function automatic wide_t te_for(wide_t te_c, bit use_qerr, logic signed [QerrW-1:0] qerr);
    kfl_gnss_pulse_t pl;
    wide_t corr;
    wide_t lim;
    wide_t te;
    bit unused;
    pl = '0;
    pl.qerr_use = use_qerr;
    pl.qerr = qerr;
    corr = correction(pl, cfg.tick_recip);
    te = cfg.saw_sign ? te_c - corr + wide_t'(cfg.delay) : te_c + corr + wide_t'(cfg.delay);
    lim = wide_t'(cfg.tps) * 128;
    return sat(te, -lim, lim - 1, unused);
  endfunction

  // pulse and close strobes, one tick; a close never meets its own slot's pulse still waiting, because
  // half a second lies between a pulse and the close of its slot, and closes are more than 80 ticks apart
  task automatic strobe(bit do_pulse, kfl_gnss_pulse_t pl, bit do_close);
    while ((do_pulse && pulse_waits()) || (do_close && (close_waits() || pulse_waits() || tick - last_close <= 80)))
      @(negedge clk);
    if (do_close) begin
      last_close = tick + 1;
      close_valid = 1'b1;
      close_ev.slot = slot;
      close_ev.filled = slot_filled;
      if (!slot_filled) begin
        empty_run++;
        if (empty_run == los_slots && !los) begin
          los = 1'b1;
          hit("LOS raised");
        end
      end
      prev_filled = slot_filled;
      slot_filled = 1'b0;
      slot++;
    end
    if (do_pulse) begin
      pl.slot = slot;
      pl.follows = prev_filled;
      pulse_valid = 1'b1;
      pulse = pl;
      slot_filled = 1'b1;
      empty_run = 0;
      los = 1'b0;
    end
    @(negedge clk);
    pulse_valid = 1'b0;
    close_valid = 1'b0;
  endtask

  task automatic send_pulse(wide_t te_c, bit use_qerr = 0, logic signed [QerrW-1:0] qerr = 0);
    if (!cfg.gnss_ok) return;
    strobe(1'b1, make_pulse(te_for(te_c, use_qerr, qerr), use_qerr, qerr), 1'b0);
  endtask

  task automatic send_close();
    strobe(1'b0, '0, 1'b1);
  endtask

  task automatic send_outlier(bit at_once = 0);
    if (!at_once) settle();
    if (!win_en || !cfg.gnss_ok) return;
    outlier = 1'b1;
    @(negedge clk);
    outlier = 1'b0;
  endtask

  task automatic write_learned(bit is_d, wide_t value, bit at_once = 0);
    if (!at_once) settle();
    learn_wr.a_load = !is_d;
    learn_wr.d_load = is_d;
    learn_wr.value = YW'(value);
    @(negedge clk);
    learn_wr = '0;
  endtask

  // one slot: a pulse with te_c, or none, then the close
  task automatic slot_with(wide_t te_c, bit has_pulse = 1, int gap = 40);
    if (has_pulse) send_pulse(te_c, coin(), QerrW'($urandom_range(2000, 0) - 1000));
    ticks(gap);
    send_close();
    ticks(gap);
  endtask

  task automatic empty_slot(int gap = 40);
    ticks(gap);
    send_close();
    ticks(gap);
  endtask

  // settings

  function automatic kfl_gnss_gain_t gain(logic [GainW-1:0] mant, int shift);
    kfl_gnss_gain_t g;
    g.mant = mant;
    g.shift = KShiftW'(shift);
    return g;
  endfunction

  task automatic cfg_defaults();
    cfg = '0;
    cfg.gnss_ok = 1'b1;
    cfg.tick_recip = TickRecipReset;
    cfg.kp = gain(18'h2_0000, 10);
    cfg.ki = gain(18'h0_8000, 14);
    cfg.kf = gain(18'h1_0000, 8);
    cfg.lock_thr = 24'd2000;
    cfg.unlock_thr = 24'd20000;
    cfg.lock_cnt = 8'd3;
    cfg.unlock_cnt = 8'd2;
    cfg.outlier_cnt = 8'd3;
    cfg.reacq_cnt = 8'd3;
    cfg.freq_thr = 24'd500;
    cfg.freq_cnt = 8'd2;
    cfg.jam_thr = 32'd100_000;
    cfg.y_max = YMaxW'(64'h0000_7FFF_FFFF_FFFF);
    cfg.y_bias = 48'sd1_000_000;
    cfg.w_exp = 5'd2;
    cfg.d_shift = 4'd2;
    cfg.slew_rate = 32'sd0;
    cfg.tps = 32'd8192;
    los_slots = 3;
  endtask

  task automatic enable(bit value);
    cfg.en = value;
    settle();
  endtask

  // ACQUIRE to TRACK with no jam, then lock
  task automatic to_track();
    if (model.mode == GM_OFF) enable(1'b1);
    while (model.mode == GM_ACQUIRE) slot_with(rnd(-100, 100));
    settle();
  endtask

  task automatic to_lock();
    to_track();
    while (model.mode == GM_TRACK && !model.locked) slot_with(rnd(-200, 200));
    settle();
  endtask

  // reset

  task automatic reset_dut(int hold = 3);
    check_randinit();
    if (clk === 1'b1) @(negedge clk);
    #(Period / 5);
    rst_n = 1'b0;
    clear_bench();
    repeat (hold) @(negedge clk);
    rst_n = 1'b1;
    model.reset();
  endtask

  // reset at a random point inside a tick, released after a later edge
  task automatic reset_async(int hold);
    int offset;
    @(negedge clk);
    offset = coin() ? $urandom_range(1170, 5) : $urandom_range(2340, 1190);
    // verilator lint_off ZERODLY
    #(offset);
    // verilator lint_on ZERODLY
    rst_n = 1'b0;
    hit("reset inside a tick");
    if (in_flight) hit("reset during a routine");
    if (pending.size() > 0) hit("reset with an event waiting");
    clear_bench();
    repeat (hold + 1) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    model.reset();
  endtask

  function automatic void clear_bench();
    pending.delete();
    boundary_loads.delete();
    boundary_at.delete();
    in_flight = 1'b0;
    quiet = 0;
    pulse_valid = 1'b0;
    close_valid = 1'b0;
    outlier = 1'b0;
    learn_wr = '0;
    los = 1'b0;
    slot_filled = 1'b0;
    prev_filled = 1'b0;
    empty_run = 0;
    early_slew_at = -10;
    word_known = 1'b0;
    last_load = -10;
    last_change = -10;
    change_at = -10;
    held_writes.delete();
    for (int k = 0; k < 8; k++) begin
      evt_want[k] = 0;
      evt_seen[k] = 0;
    end
  endfunction

  task automatic check_randinit();
    if (randinit_mac && !randinit_checked) begin
      randinit_checked = 1'b1;
      if ($isunknown(mac_rsp) || mac_rsp == '0)
        fail("randinit", "random initial state not seen at the mac response before reset");
      else $display("random initial state seen before reset: mac te_c %h", mac_rsp.te_c);
    end
    if (randinit && !randinit_checked) begin
      randinit_checked = 1'b1;
      if ($isunknown({stat.integ, stat.y, stat.a, stat.d}) || {stat.integ, stat.y, stat.a, stat.d} == '0)
        fail("randinit", "random initial state not seen at the servo status before reset");
      else $display("random initial state seen before reset: i %h y %h", stat.integ, stat.y);
    end
  endtask

  // expectations of the test sequence itself

  function automatic void expect_mode(kfl_gnss_mode_e mode, string why);
    if (model.mode != mode)
      fail("test sequence", $sformatf("%s: the model is in %s, %s expected", why, model.mode.name(), mode.name()));
  endfunction

  // random settings

  function automatic kfl_gnss_gain_t rand_gain(bit wide_shift = 1);
    int shift;
    shift = wide_shift && $urandom_range(3, 0) == 0 ? int'(rnd(-16, 31)) : int'(rnd(4, 20));
    return gain(coin() ? GainW'($urandom_range(32'h3_FFFF, 0)) : GainW'($urandom_range(32'h0_4000, 0)), shift);
  endfunction

  function automatic wide_t rand_ymax();
    case ($urandom_range(3, 0))
      0: return (One <<< 47) - 1;
      1: return wide_t'($urandom_range(32'hFFFF_FFFF, 1));
      default: return (One <<< rnd(24, 46)) + wide_t'($urandom());
    endcase
  endfunction

  // one random field, never STEER, TPS or EN, which the register file takes only while OFF
  task automatic rand_field();
    case ($urandom_range(21, 0))
      0: cfg.kp = rand_gain();
      1: cfg.ki = rand_gain();
      2: cfg.kf = rand_gain();
      3: cfg.delay = DelayW'(coin() ? rnd(-3000, 3000) : longint'($urandom()));
      4: cfg.tick_recip = RecipW'(coin() ? TickRecipReset : 24'($urandom()));
      5: cfg.saw_sign = coin();
      6: cfg.lock_thr = ThrW'(coin() ? rnd(0, 4000) : longint'($urandom()));
      7: cfg.unlock_thr = ThrW'(coin() ? rnd(1000, 40000) : longint'($urandom()));
      8: cfg.lock_cnt = CntW'(rnd(0, 5));
      9: cfg.unlock_cnt = CntW'(rnd(0, 4));
      10: cfg.outlier_cnt = CntW'(rnd(0, 4));
      11: cfg.reacq_cnt = CntW'(rnd(0, 4));
      12: cfg.freq_thr = ThrW'(coin() ? rnd(0, 2000) : longint'($urandom()));
      13: cfg.freq_cnt = CntW'(rnd(0, 4));
      14: cfg.jam_thr = JamThrW'(coin() ? rnd(0, 200000) : longint'($urandom()));
      15: cfg.y_max = YMaxW'(rand_ymax());
      16: cfg.y_bias = YW'(coin() ? rnd(-100000, 100000) : sxw(wide_t'({$urandom(), $urandom()}), 40));
      17: begin
        cfg.d_shift = DShiftW'($urandom());
        if (coin()) cfg.w_exp = WExpW'(rnd(2, 5));
      end
      18: cfg.slew_rate = $urandom();
      19: cfg.jam_en = coin();
      20: cfg.hold_en = coin();
      default: cfg.learn_en = coin();
    endcase
  endtask

  task automatic off_fields();
    cfg.steer = coin();
    cfg.tps = TickW'(coin() ? rnd(4096, 70000) : rnd(4096, wide_t'(32'h3FFF_FFFF)));
    cfg.w_exp = WExpW'(rnd(2, 4));
  endtask

  function automatic wide_t rand_te_c();
    wide_t half;
    if ($urandom_range(9, 0) < 6) begin
      if (model.mode == GM_ACQUIRE && model.prev_valid) begin
        half = wide_t'(cfg.freq_thr) / 2;
        return model.prev_te_c + rnd(-half, half);
      end
      half = wide_t'(cfg.lock_thr);
      return rnd(-half, half);
    end
    case ($urandom_range(11, 0))
      0: return rnd(-40000, 40000);
      1: return coin() ? wide_t'(cfg.lock_thr) : -wide_t'(cfg.lock_thr);
      2: return coin() ? wide_t'(cfg.unlock_thr) + 1 : -wide_t'(cfg.unlock_thr) - 1;
      3: return coin() ? S24Max + rnd(0, 2) : S24Min - rnd(0, 2);
      4: return sxw(wide_t'($urandom()), 28);
      5: return coin() ? wide_t'(cfg.tps) * 128 - 1 : -wide_t'(cfg.tps) * 128;
      default: return rnd(-1500, 1500);
    endcase
  endfunction

  // learning runs by the model's view, so that learned values are written only when it does not
  function automatic bit learning_now();
    return model.mode == GM_TRACK && model.locked && cfg.learn_en && !los && cfg.gnss_ok;
  endfunction

  // one slot with its pulse and close placed at random, sometimes in one tick
  task automatic rand_slot(wide_t te_c);
    kfl_gnss_pulse_t pl;
    bit use_qerr;
    logic signed [QerrW-1:0] qerr;
    use_qerr = coin();
    qerr = QerrW'(coin() ? rnd(-2000, 2000) : longint'($urandom()));
    ticks($urandom_range(3, 0) == 0 ? $urandom_range(300, 0) : $urandom_range(20, 0));
    pl = make_pulse(te_for(te_c, use_qerr, qerr), use_qerr, qerr);
    case ($urandom_range(5, 0))
      0: begin
        // the close of the last slot and this pulse in one tick
        if (cfg.gnss_ok) strobe(1'b1, pl, 1'b1);
        else strobe(1'b0, pl, 1'b1);
        ticks($urandom_range(300, 0));
        send_close();
      end
      1: begin
        // close while the pulse routine runs
        if (cfg.gnss_ok) strobe(1'b1, pl, 1'b0);
        ticks($urandom_range(40, 0));
        send_close();
      end
      default: begin
        if (cfg.gnss_ok) strobe(1'b1, pl, 1'b0);
        ticks($urandom_range(300, 0));
        send_close();
      end
    endcase
  endtask

  task automatic random_action(bit with_reset = 0);
    int pick;
    pick = $urandom_range(99, 0);
    if (pick < 50) begin
      rand_slot(rand_te_c());
    end else if (pick < 58) begin
      empty_slot($urandom_range(100, 0));
    end else if (pick < 63) begin
      send_outlier();
      ticks($urandom_range(100, 0));
      send_close();
    end else if (pick < 73) begin
      // a setting written at any time, also while a routine runs
      if (!quiet_now()) hit("settings changed during a routine");
      rand_field();
      ticks($urandom_range(30, 0));
    end else if (pick < 77) begin
      if (cfg.en && $urandom_range(3, 0) == 0) begin
        if (!quiet_now()) hit("EN cleared during a routine");
        cfg.en = 1'b0;
        settle();
        off_fields();
      end else if (!cfg.en) begin
        off_fields();
        ticks(2);
        cfg.en = 1'b1;
      end
      ticks($urandom_range(30, 0));
    end else if (pick < 81) begin
      settle();
      cfg.gnss_ok = $urandom_range(3, 0) != 0;
      ticks($urandom_range(30, 0));
    end else if (pick < 85) begin
      settle();
      case ($urandom_range(2, 0))
        0: cfg.hold_en = $urandom_range(3, 0) != 0;
        1: cfg.learn_en = $urandom_range(3, 0) != 0;
        default: cfg.jam_en = coin();
      endcase
      ticks($urandom_range(30, 0));
    end else if (pick < 88) begin
      settle();
      if (!learning_now()) write_learned(coin(), coin() ? rnd(-100000, 100000) :
                                         sxw(wide_t'({$urandom(), $urandom()}), YW));
    end else if (pick < 93 && with_reset) begin
      reset_async($urandom_range(3, 1));
      cfg_defaults();
      off_fields();
      cfg.en = coin();
    end else begin
      ticks($urandom_range(200, 0));
    end
  endtask

  task automatic random_setup();
    cfg_defaults();
    off_fields();
    repeat (8) rand_field();
    cfg.lock_thr = ThrW'(rnd(500, 3000));
    cfg.freq_thr = ThrW'(rnd(200, 3000));
    cfg.en = 1'b1;
    cfg.learn_en = 1'b1;
    cfg.hold_en = 1'b1;
    settle();
  endtask

  task automatic test_random(int n, bit with_reset = 0);
    random_setup();
    for (int k = 0; k < n; k++) random_action(with_reset);
    need("pulse load", n / 4);
    need("close load", n / 4);
    need("lock");
    need("frequency step");
    need("ACQUIRE to TRACK without a jam");
  endtask

  // directed tests

  task automatic test_basic();
    wide_t start[7];
    start = '{0, 3000, -2000, 100, 150, 120, 130};
    cfg_defaults();
    cfg.learn_en = 1'b1;
    cfg.hold_en = 1'b1;
    enable(1'b1);
    expect_mode(GM_ACQUIRE, "EN set");
    foreach (start[k]) slot_with(start[k]);
    to_lock();
    for (int k = 0; k < 16; k++) slot_with(-300 + 20 * k);
    repeat (los_slots + 4) empty_slot();
    expect_mode(GM_HOLDOVER, "LOS");
    for (int k = 0; k < 4; k++) slot_with(rnd(-100, 100));
    expect_mode(GM_TRACK, "REACQ_CNT pulses");
    enable(1'b0);
    expect_mode(GM_OFF, "EN cleared");
    slot_with(500);
    need("frequency step", 2);
    need("ACQUIRE to TRACK without a jam");
    need("lock");
    need("first slope");
    need("HOLDOVER by LOS");
    need("holdover close", 2);
    need("recover without a jam");
    need("EN cleared");
  endtask

  task automatic test_gains(int n);
    cfg_defaults();
    cfg.freq_cnt = 8'd1;
    cfg.tps = 32'd1 << 20;
    enable(1'b1);
    to_track();
    for (int k = 0; k < n; k++) begin
      cfg.kp = rand_gain();
      cfg.ki = rand_gain();
      if (k % 16 == 0) cfg.y_max = YMaxW'(rand_ymax());
      slot_with(rand_te_c(), 1, $urandom_range(30, 0));
      if (cfg.kp.shift[KShiftW-1] || cfg.ki.shift[KShiftW-1]) hit("negative k");
    end
    need("negative k", n / 20);
    need("pulse load", n);
  endtask

  task automatic test_qerr(int n);
    cfg_defaults();
    cfg.tps = 32'd1 << 22;
    cfg.freq_cnt = 8'd1;
    for (int k = 0; k < n; k++) begin
      bit use_qerr;
      logic signed [QerrW-1:0] qerr;
      if (k == n / 2) enable(1'b1);
      cfg.saw_sign = coin();
      cfg.tick_recip = RecipW'(coin() ? TickRecipReset : 24'($urandom()));
      cfg.delay = DelayW'(coin() ? rnd(-3000, 3000) : longint'($urandom()));
      use_qerr = $urandom_range(3, 0) != 0;
      case ($urandom_range(3, 0))
        0: qerr = 18'h1_FFFF;
        1: qerr = 18'h2_0000;
        default: qerr = QerrW'($urandom());
      endcase
      hit(qerr < 0 ? "negative QERR" : "positive QERR");
      hit(cfg.saw_sign ? "SAW_SIGN 1" : "SAW_SIGN 0");
      send_pulse(sxw(wide_t'($urandom()), 26), use_qerr, qerr);
      ticks($urandom_range(40, 0));
      send_close();
      ticks($urandom_range(40, 0));
    end
    need("negative QERR", n / 4);
    need("positive QERR", n / 4);
    need("SAW_SIGN 1", n / 4);
    need("SAW_SIGN 0", n / 4);
  endtask

  task automatic test_clamp();
    wide_t edges[10];
    cfg_defaults();
    cfg.tps = 32'd1 << 20;
    cfg.freq_cnt = 8'd1;
    cfg.kp = gain(18'h0_0100, 16);
    cfg.ki = gain(18'h0_0040, 20);
    enable(1'b1);
    to_track();
    edges = '{S24Max, S24Max + 1, S24Min, S24Min - 1, S24Max + 1000, S24Min - 1000, One <<< 30, -(One <<< 30),
              S24Max - 1, S24Min + 1};
    foreach (edges[k]) begin
      slot_with(edges[k]);
      slot_with(rnd(-100, 100));
    end
    // a far-off loop slews at the clamp's rate
    for (int k = 0; k < 6; k++) slot_with(S24Max + 5000 * k);
    need("te_c clamped", 10);
    need("i held by the clamp", 10);
  endtask

  task automatic test_sat();
    cfg_defaults();
    cfg.freq_cnt = 8'd1;
    cfg.y_max = YMaxW'(64'd1 << 30);
    cfg.y_bias = '0;
    cfg.kp = gain(18'h1_0000, 2);
    cfg.ki = gain(18'h0_8000, 0);
    enable(1'b1);
    to_track();
    for (int round = 0; round < 3; round++) begin
      for (int k = 0; k < 12; k++) slot_with(3_000_000 + rnd(-1000, 1000));
      for (int k = 0; k < 12; k++) slot_with(-3_000_000 + rnd(-1000, 1000));
      if (round == 1) begin
        cfg.y_max = YMaxW'((One <<< 47) - 1);
        cfg.kp = gain(18'h3_FFFF, -16);
        cfg.ki = gain(18'h3_FFFF, -16);
        cfg.slew_rate = 32'sh7FFF_FFFF;
      end
      if (round == 2) cfg.slew_rate = 32'sh8000_0000;
    end
    for (int k = 0; k < 20; k++) slot_with(coin() ? 3_000_000 : -3_000_000);
    need("i saturated high");
    need("i saturated low");
    need("y saturated high");
    need("y saturated low");
    need("i held at the y limit", 4);
    need("slew word saturated", 2);
    // Y_MAX of 0
    cfg.y_max = '0;
    for (int k = 0; k < 6; k++) slot_with(k < 3 ? 1000 : -1000);
  endtask

  task automatic test_acquire(int n);
    cfg_defaults();
    cfg.tps = 32'd1 << 20;
    for (int k = 0; k < n; k++) begin
      cfg.freq_thr = ThrW'(rnd(0, 3000));
      cfg.freq_cnt = CntW'(rnd(1, 4));
      cfg.kf = rand_gain();
      cfg.y_max = YMaxW'(coin() ? (One <<< 47) - 1 : rand_ymax());
      enable(1'b1);
      for (int s = 0; s < 16 && model.mode == GM_ACQUIRE; s++) begin
        wide_t base;
        base = rnd(-200000, 200000);
        case ($urandom_range(5, 0))
          0: empty_slot(20);
          1: slot_with(coin() ? S24Max * 2 : S24Min * 2, 1, 20);
          2: slot_with(base + (coin() ? wide_t'(cfg.freq_thr) : -wide_t'(cfg.freq_thr)), 1, 20);
          default: slot_with(model.prev_te_c + rnd(-2000, 2000), 1, 20);
        endcase
      end
      enable(1'b0);
    end
    need("frequency step", n);
    need("frequency step clamped");
    need("frequency within FREQ_THR", n);
    need("ACQUIRE pulse without a previous", n);
    need("ACQUIRE to TRACK without a jam", n / 4);
  endtask

  task automatic test_jam();
    cfg_defaults();
    cfg.jam_en = 1'b1;
    cfg.jam_thr = 32'd1000;
    cfg.freq_cnt = 8'd1;
    cfg.hold_en = 1'b1;
    // rounding of J around each sixteenth, both signs
    for (int k = 0; k < 40; k++) begin
      wide_t te_c;
      te_c = (k % 2 == 0 ? 1 : -1) * (5000 + k * 7) + rnd(-8, 8);
      cfg.tps = 32'd8192;
      enable(1'b1);
      slot_with(te_c);
      slot_with(te_c);
      expect_mode(GM_TRACK, "settled frequency");
      slot_with(te_c + 40);
      slot_with(rnd(-50, 50));
      enable(1'b0);
    end
    // the TPS*8 limit with TPS at its least
    cfg.tps = 32'd4096;
    for (int k = 0; k < 6; k++) begin
      wide_t te_c;
      cfg.delay = DelayW'(k < 3 ? -(One <<< 22) : (One <<< 22));
      te_c = k < 3 ? wide_t'(cfg.tps) * 128 + 100 * k : -wide_t'(cfg.tps) * 128 - 100 * k;
      enable(1'b1);
      slot_with(te_c);
      slot_with(te_c);
      slot_with(rnd(-50, 50));
      enable(1'b0);
    end
    // the widest TPS with te_c saturated to 40 bits
    cfg.tps = 32'hFFFF_FFFF;
    for (int k = 0; k < 2; k++) begin
      cfg.delay = DelayW'(k == 0 ? -(One <<< 23) : (One <<< 23) - 1);
      enable(1'b1);
      slot_with(k == 0 ? S40Max + (One <<< 23) : S40Min - (One <<< 23));
      slot_with(k == 0 ? S40Max + (One <<< 23) : S40Min - (One <<< 23));
      slot_with(0);
      enable(1'b0);
    end

    // a jam on the way out of HOLDOVER
    cfg.delay = '0;
    cfg.tps = 32'd8192;
    cfg.jam_thr = 32'd200;
    enable(1'b1);
    slot_with(0);
    slot_with(0);
    to_lock();
    cfg.gnss_ok = 1'b0;
    settle();
    expect_mode(GM_HOLDOVER, "GNSS_OK low");
    repeat (3) empty_slot();
    cfg.gnss_ok = 1'b1;
    repeat (4) slot_with(90000);
    slot_with(10);
    need("jam", 40);
    need("jam at the TPS*8 limit", 8);
    need("te_c saturated to 40 bits", 4);
    need("pulse after a jam", 40);
    need("recover with a jam");
  endtask

  task automatic test_lock();
    cfg_defaults();
    cfg.freq_cnt = 8'd1;
    enable(1'b1);
    to_track();
    for (int round = 0; round < 8; round++) begin
      cfg.lock_cnt = CntW'(rnd(1, 4));
      cfg.unlock_cnt = CntW'(rnd(1, 4));
      cfg.lock_thr = ThrW'(rnd(100, 3000));
      cfg.unlock_thr = ThrW'(rnd(3000, 30000));
      // broken runs, then a full one at the threshold
      slot_with(wide_t'(cfg.lock_thr));
      slot_with(wide_t'(cfg.lock_thr) + 1);
      for (int k = 0; k < int'(cfg.lock_cnt) + 1; k++)
        slot_with(coin() ? wide_t'(cfg.lock_thr) : -wide_t'(cfg.lock_thr));
      if (!model.locked) fail("test sequence", "no lock after LOCK_CNT pulses at LOCK_THR");
      slot_with(wide_t'(cfg.unlock_thr));
      slot_with(-wide_t'(cfg.unlock_thr) - 1);
      slot_with(0);
      for (int k = 0; k < int'(cfg.unlock_cnt) + 1; k++)
        slot_with(coin() ? wide_t'(cfg.unlock_thr) + 1 : -wide_t'(cfg.unlock_thr) - 1);
      if (model.locked) fail("test sequence", "still locked after UNLOCK_CNT pulses over UNLOCK_THR");
      repeat (2) empty_slot();
    end
    need("lock", 8);
    need("unlock", 8);
  endtask

  task automatic test_outlier();
    cfg_defaults();
    cfg.freq_cnt = 8'd1;
    cfg.hold_en = 1'b1;
    for (int round = 0; round < 4; round++) begin
      cfg.outlier_cnt = CntW'(round + 1);
      enable(1'b1);
      if (round % 2 == 0) to_lock();
      else to_track();
      // a run cut by an accepted pulse, then a full run
      for (int k = 0; k + 1 < int'(cfg.outlier_cnt); k++) begin
        send_outlier();
        empty_slot();
      end
      slot_with(0);
      expect_mode(GM_TRACK, "outlier run cut");
      for (int k = 0; k < int'(cfg.outlier_cnt); k++) begin
        send_outlier();
        empty_slot();
      end
      expect_mode(GM_ACQUIRE, "OUTLIER_CNT outliers");
      slot_with(100);
      slot_with(120);
      enable(1'b0);
    end
    // outliers restart the count of HOLDOVER
    cfg.reacq_cnt = 8'd3;
    cfg.outlier_cnt = 8'd2;
    enable(1'b1);
    to_lock();
    repeat (los_slots) empty_slot();
    expect_mode(GM_HOLDOVER, "LOS");
    slot_with(50);
    slot_with(50);
    send_outlier();
    empty_slot();
    send_outlier();
    empty_slot();
    expect_mode(GM_HOLDOVER, "outliers in HOLDOVER");
    repeat (3) slot_with(40);
    expect_mode(GM_TRACK, "REACQ_CNT pulses");
    need("phase jump", 4);
    need("outlier in HOLDOVER", 2);
  endtask

  task automatic test_holdover();
    cfg_defaults();
    cfg.freq_cnt = 8'd1;
    cfg.learn_en = 1'b1;
    cfg.w_exp = 5'd2;
    cfg.reacq_cnt = 8'd3;
    // LOS without HOLD_EN, then unlocked with HOLD_EN: no HOLDOVER
    enable(1'b1);
    to_lock();
    repeat (los_slots + 2) empty_slot();
    expect_mode(GM_TRACK, "LOS without HOLD_EN");
    slot_with(10);
    cfg.hold_en = 1'b1;
    cfg.unlock_cnt = 8'd1;
    slot_with(50000);
    repeat (los_slots + 1) empty_slot();
    expect_mode(GM_TRACK, "LOS while unlocked");
    to_lock();
    // by LOS with no complete window, an empty slot restarting the count, no jam
    enable(1'b0);
    enable(1'b1);
    to_lock();
    repeat (los_slots) empty_slot();
    expect_mode(GM_HOLDOVER, "LOS");
    repeat (5) empty_slot();
    slot_with(100);
    slot_with(100);
    empty_slot();
    repeat (3) slot_with(200);
    expect_mode(GM_TRACK, "REACQ_CNT pulses");
    // by GNSS_OK with windows learned, exit through a jam
    for (int k = 0; k < 24; k++) slot_with(-400 + 10 * k);
    cfg.gnss_ok = 1'b0;
    settle();
    expect_mode(GM_HOLDOVER, "GNSS_OK low");
    repeat (10) empty_slot();
    cfg.gnss_ok = 1'b1;
    cfg.jam_en = 1'b1;
    cfg.jam_thr = 32'd5000;
    repeat (3) slot_with(70000);
    slot_with(20);
    expect_mode(GM_TRACK, "REACQ_CNT pulses");
    // GNSS_OK low outside TRACK and locked changes nothing
    cfg.gnss_ok = 1'b0;
    cfg.hold_en = 1'b0;
    settle();
    repeat (3) empty_slot();
    cfg.gnss_ok = 1'b1;
    settle();
    need("HOLDOVER by LOS");
    need("HOLDOVER by GNSS_OK");
    need("recover without a jam");
    need("recover with a jam");
    need("holdover close", 15);
  endtask

  // i drifts by a set step each pulse, so the windows see a slope
  task automatic learn_run(int slots, wide_t te_c);
    for (int k = 0; k < slots; k++) slot_with(te_c + rnd(-3, 3), 1, 20);
  endtask

  task automatic test_learn();
    cfg_defaults();
    cfg.freq_cnt = 8'd1;
    cfg.learn_en = 1'b1;
    cfg.lock_thr = 24'd5000;
    cfg.unlock_thr = 24'd50000;
    cfg.ki = gain(18'h1_0000, 4);
    cfg.kp = gain(18'h1_0000, 6);
    for (int w = 2; w <= 4; w++) begin
      cfg.w_exp = WExpW'(w);
      cfg.d_shift = DShiftW'(rnd(0, 5));
      enable(1'b1);
      to_lock();
      learn_run(5 << w, 900);
      // cut by unlock
      cfg.unlock_cnt = 8'd1;
      learn_run(1, 60000);
      learn_run(1, 100);
      cfg.unlock_cnt = 8'd2;
      to_lock();
      learn_run(3 << w, -700);
      // cut by LOS, by LEARN_EN and by EN
      repeat (los_slots) empty_slot(20);
      learn_run(3 << w, 500);
      cfg.learn_en = 1'b0;
      settle();
      learn_run(2, 500);
      cfg.learn_en = 1'b1;
      learn_run(3 << w, 300);
      learn_run(1 << (w - 1), 300);
      // LEARN_EN and GNSS_OK low for a few ticks between two closes cut the window too
      settle();
      cfg.learn_en = 1'b0;
      ticks($urandom_range(4, 1));
      cfg.learn_en = 1'b1;
      learn_run(3 << w, -200);
      learn_run(1 << (w - 1), 100);
      settle();
      cfg.gnss_ok = 1'b0;
      ticks($urandom_range(4, 1));
      cfg.gnss_ok = 1'b1;
      learn_run(3 << w, 400);
      // holdover on the prediction, entered mid-window
      cfg.hold_en = 1'b1;
      repeat (los_slots + 5) empty_slot(20);
      expect_mode(GM_HOLDOVER, "LOS after learning");
      learn_run(int'(cfg.reacq_cnt), 300);
      cfg.hold_en = 1'b0;
      enable(1'b0);
    end
    need("window end at W = 2", 8);
    need("window end at W = 3", 8);
    need("window end at W = 4", 8);
    need("first slope");
    need("later slope", 8);
    need("window cut", 14);
    need("window without a slope", 8);
    need("holdover close", 15);
  endtask

  task automatic test_learn_sat();
    cfg_defaults();
    cfg.freq_cnt = 8'd1;
    cfg.learn_en = 1'b1;
    cfg.lock_thr = 24'hFF_FFFF;
    cfg.unlock_thr = 24'hFF_FFFF;
    cfg.w_exp = 5'd2;
    cfg.kp = gain(18'h3_FFFF, -16);
    cfg.ki = gain(18'h3_FFFF, -16);
    // slopes of full scale saturate d
    enable(1'b1);
    to_lock();
    for (int k = 0; k < 16; k++) slot_with(k < 8 ? 4_000_000 : -4_000_000, 1, 20);
    enable(1'b0);
    // p at both limits
    write_learned(0, (One <<< 47) - 1);
    write_learned(1, (One <<< 47) - 1);
    enable(1'b1);
    repeat (4) slot_with(0, 1, 20);
    enable(1'b0);
    write_learned(0, -(One <<< 47));
    write_learned(1, -(One <<< 47));
    enable(1'b1);
    repeat (4) slot_with(0, 1, 20);
    // holdover from a prediction beyond Y_MAX
    enable(1'b0);
    write_learned(0, (One <<< 47) - 1);
    write_learned(1, One <<< 40);
    cfg.y_max = YMaxW'(One <<< 40);
    cfg.hold_en = 1'b1;
    cfg.learn_en = 1'b0;
    cfg.kp = gain(18'h1_0000, 10);
    cfg.ki = gain(18'h0_8000, 14);
    enable(1'b1);
    to_lock();
    repeat (los_slots + 4) empty_slot(20);
    expect_mode(GM_HOLDOVER, "LOS");
    need("d saturated");
    need("p saturated", 2);
    need("y saturated in HOLDOVER", 2);
  endtask

  task automatic test_learn_write();
    cfg_defaults();
    cfg.freq_cnt = 8'd1;
    cfg.hold_en = 1'b1;
    cfg.w_exp = 5'd3;
    // store written while OFF, then holdover from it
    write_learned(0, wide_t'(5_000_000));
    write_learned(1, -wide_t'(3_000_000));
    enable(1'b1);
    to_lock();
    repeat (los_slots + 8) empty_slot(20);
    expect_mode(GM_HOLDOVER, "LOS");
    repeat (3) slot_with(0, 1, 20);
    // d alone with no window, then a while unlocked in TRACK
    reset_dut();
    cfg_defaults();
    cfg.freq_cnt = 8'd1;
    cfg.hold_en = 1'b1;
    cfg.w_exp = 5'd3;
    write_learned(1, wide_t'(77_777));
    enable(1'b1);
    to_lock();
    repeat (los_slots + 6) empty_slot(20);
    expect_mode(GM_HOLDOVER, "LOS with no window");
    repeat (3) slot_with(0, 1, 20);
    enable(1'b0);
    enable(1'b1);
    to_track();
    write_learned(0, -wide_t'(123_456_789));
    for (int k = 0; k < 4; k++) begin
      send_close();
      ticks($urandom_range(6, 1));
      write_learned(k[0], rnd(-100000, 100000), 1'b1);
      settle();
    end
    cfg.learn_en = 1'b1;
    to_lock();
    for (int k = 0; k < 24; k++) slot_with(200, 1, 20);
    need("a written", 4);
    need("d written", 4);
    need("learned value written during a routine", 4);
    need("holdover close", 14);
  endtask

  // window count held at its limit by writes of a while learning is off
  task automatic test_win_count();
    cfg_defaults();
    for (int k = 0; k < (1 << WinCntW) + 2; k++) write_learned(0, wide_t'(k));
    settle();
    if (stat.win_count != '1) fail("window count", $sformatf("%0d after %0d writes of a", stat.win_count, (1 << WinCntW) + 2));
    need("a written", (1 << WinCntW) + 2);
  endtask

  task automatic test_order(int n);
    cfg_defaults();
    cfg.freq_cnt = 8'd1;
    cfg.hold_en = 1'b1;
    cfg.learn_en = 1'b1;
    enable(1'b1);
    for (int k = 0; k < n; k++) begin
      kfl_gnss_pulse_t pl;
      pl = make_pulse(te_for(rnd(-800, 800), 1'b0, '0), 1'b0, '0);
      case (k % 5)
        0: strobe(1'b1, pl, 1'b1);
        4: begin
          // the next slot's pulse rejected as an outlier while this slot's close runs
          strobe(1'b1, pl, 1'b0);
          settle();
          send_close();
          ticks($urandom_range(6, 1));
          if (model.mode == GM_TRACK) send_outlier(1'b1);
        end
        1: begin
          strobe(1'b1, pl, 1'b0);
          ticks($urandom_range(60, 0));
          send_close();
        end
        2: begin
          send_close();
          ticks($urandom_range(60, 0));
          strobe(1'b1, pl, 1'b0);
        end
        default: begin
          strobe(1'b1, pl, 1'b0);
          send_close();
        end
      endcase
      ticks($urandom_range(300, 0));
      if (k == n / 2) cfg.gnss_ok = 1'b1;
    end
    need("pulse and close in one tick", n / 10);
    need("close while a pulse routine runs", n / 10);
    need("pulse while the unit is busy", n / 10);
    need("close routine waited", n / 10);
    need("pulse routine waited", n / 10);
    need("outlier during a close routine", n / 40);
  endtask

  task automatic test_settings(int n);
    cfg_defaults();
    cfg.freq_cnt = 8'd2;
    cfg.learn_en = 1'b1;
    enable(1'b1);
    for (int k = 0; k < n; k++) begin
      if (coin()) send_pulse(rand_te_c() >>> $urandom_range(12, 0), coin(), QerrW'($urandom()));
      else send_close();
      // around the grant tick, which follows the event tick on a free unit
      ticks(coin() ? $urandom_range(3, 0) : $urandom_range(50, 0));
      if (!quiet_now()) hit("settings changed during a routine");
      repeat ($urandom_range(4, 1)) rand_field();
      ticks($urandom_range(200, 0));
    end
    need("settings changed during a routine", n / 3);
  endtask

  task automatic test_enable(int n);
    cfg_defaults();
    cfg.freq_cnt = 8'd1;
    cfg.learn_en = 1'b1;
    cfg.hold_en = 1'b1;
    for (int k = 0; k < n; k++) begin
      off_fields();
      cfg.y_bias = YW'(rnd(-100000, 100000));
      ticks(2);
      cfg.en = 1'b1;
      ticks($urandom_range(3, 0));
      repeat ($urandom_range(12, 0)) slot_with(rnd(-600, 600), $urandom_range(7, 0) != 0, $urandom_range(60, 0));
      if (coin()) send_pulse(rnd(-500, 500));
      else send_close();
      ticks(coin() ? $urandom_range(3, 0) : $urandom_range(40, 0));
      if (in_flight) hit("EN cleared during a routine");
      cfg.en = 1'b0;
      cfg.y_bias = YW'(rnd(-100000, 100000));
      ticks($urandom_range(60, 0));
      if (coin()) slot_with(rnd(-600, 600));
      settle();
    end
    need("EN cleared", n / 2);
    need("EN cleared during a routine", n / 8);
  endtask

  task automatic test_reset(int n);
    random_setup();
    for (int k = 0; k < n; k++) begin
      random_action();
      if ($urandom_range(9, 0) == 0) begin
        if (coin()) begin
          send_pulse(rnd(-500, 500));
          ticks($urandom_range(30, 0));
        end
        reset_async($urandom_range(3, 1));
        random_setup();
      end
    end
    need("reset during a routine", 3);
  endtask

  // each routine from an idle unit and behind the other one
  task automatic test_latency(int n);
    cfg_defaults();
    cfg.freq_cnt = 8'd1;
    cfg.learn_en = 1'b1;
    cfg.hold_en = 1'b1;
    enable(1'b1);
    for (int k = 0; k < n; k++) begin
      kfl_gnss_pulse_t pl;
      pl = make_pulse(te_for(rnd(-800, 800), 1'b0, '0), 1'b0, '0);
      case (k % 3)
        0: begin
          settle();
          strobe(1'b1, pl, 1'b0);
          settle();
          send_close();
        end
        1: begin
          settle();
          strobe(1'b1, pl, 1'b1);
        end
        default: begin
          settle();
          send_close();
          ticks($urandom_range(6, 1));
          strobe(1'b1, pl, 1'b0);
        end
      endcase
      settle();
    end
  endtask

  task automatic run_test();
    case (test_name)
      "basic": test_basic();
      "gains": test_gains(count);
      "qerr": test_qerr(count);
      "clamp": test_clamp();
      "sat": test_sat();
      "acquire": test_acquire(count);
      "jam": test_jam();
      "lock": test_lock();
      "outlier": test_outlier();
      "holdover": test_holdover();
      "learn": test_learn();
      "learn_sat": test_learn_sat();
      "learn_write": test_learn_write();
      "win_count": test_win_count();
      "order": test_order(count);
      "settings": test_settings(count);
      "enable": test_enable(count);
      "reset": test_reset(count);
      "latency": test_latency(count);
      "random": test_random(count);
      "random_reset": test_random(count, 1'b1);
      default: fail("setup", $sformatf("unknown test %s", test_name));
    endcase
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
    foreach (lat_min[kind]) $display("latency %-32s %0d to %0d ticks", kind, lat_min[kind], lat_max[kind]);
    foreach (first_case[kind]) $display("first failure [%s] %s (%0d in all)", kind, first_case[kind], shown[kind]);
  endfunction

  initial begin
    errors = 0;
    tick = 0;
    randinit_checked = 1'b0;
    rst_n = 1'b1;
    slot = 32'd100;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("COUNT=%d", count)) count = 400;
    if (!$value$plusargs("BUDGET=%d", budget)) budget = 64'(count) * 2000 + 400000;
    if (!$value$plusargs("MAX_ERRORS=%d", max_errors)) max_errors = 200;
    if (!$value$plusargs("TRACE_FROM=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("TRACE_TO=%d", trace_to)) trace_to = -1;
    randinit = $test$plusargs("RANDINIT");
    randinit_mac = $test$plusargs("RANDINIT_MAC");
    model = new();
    cfg_defaults();
    last_cfg = cfg;
    last_los = 1'b0;
    pulse = '0;
    close_ev = '0;
    clear_bench();
    #(FirstRise);
    reset_dut();
    run_test();
    settle();
    ticks(4);

    summary();
    foreach (lat_min[kind])
      $display("METRIC gnss_srv_latency_%s min=%0d max=%0d%s", metric_name(kind), lat_min[kind], lat_max[kind],
               $sformatf(" bound=%0d budget=%0d", WorstLatency, Budget));
    $display("METRIC gnss_srv_ticks=%0d errors=%0d", tick, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
