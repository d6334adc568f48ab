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
  localparam longint GrantLimit = PulseGrantPortBound;
  localparam longint LoadLimit = PulseLoadPortBound;
  localparam longint CloseGrantLimit = CloseGrantBound;
  localparam int QuietTicks = 4;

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
  string toggle_kind;
  bit allow_tail;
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
    bit is_load;
    kfl_gnss_pulse_t pl;
    kfl_gnss_close_t cl;
    longint at;
    longint id;
    bit busy;
    bit late;
    bit alone;
    bit adjacent;
    bit writes_ahead;
  } event_t;

  event_t pending[$];
  bit in_flight;
  event_t flight;
  string flight_op;
  kfl_gnss_srv_cfg_t flight_cfg;
  bit flight_los;
  bit flight_cut;
  longint flight_grant;
  longint flight_load_at;
  bit load_due;
  bit load_late;
  int changes_ahead;
  kfl_gnss_learn_wr_t a_write;
  kfl_gnss_learn_wr_t d_write;
  longint events_in[2];
  longint routines_done[2];
  longint lost_by_reset[2];
  longint dropped;
  longint granted_ids[$];
  longint last_pulse_at = -10;
  longint last_pulse_wait;
  longint last_close_wait;
  int quiet;
  kfl_gnss_srv_cfg_t last_cfg;
  bit last_los;
  logic [TickW+FineW-1:0] last_jam;
  logic [YW-1:0] last_word;
  bit word_known;
  wide_t early_slew;
  longint change_at = -10;
  string change_kind;
  longint last_close = -100;
  kfl_gnss_mode_e change_mode;
  bit change_locked;
  kfl_gnss_srv_evt_t change_evt;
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
      if (model.note[0] == "window sum outside 64 bits") fail("window sum", "the model's window sum left 64 bits");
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
               w48(stat.d), {stat.clamp, stat.i_sat, stat.y_sat, stat.p_sat, stat.d_sat});
  endfunction

  function automatic string flight_kind();
    return flight.is_load ? "LOAD" : flight.is_pulse ? "pulse" : "close";
  endfunction

  function automatic string event_text(event_t e);
    return $sformatf("%s of tick %0d", e.is_pulse ? "pulse" : "close", e.at);
  endfunction

  // the mac routine of the request on a port, as the model names it
  function automatic string request_op(int port);
    string name;
    name = mac_req[port].op.name();
    return name.len() > 4 ? name.substr(4, name.len() - 1) : name;
  endfunction

  function automatic longint grant_limit(event_t e);
    if (!e.is_pulse) return CloseGrantLimit;
    return e.adjacent ? PulseGrantPortBound : PulseGrantBound;
  endfunction

  // a grant starts the routine of the waiting event on that port, or the queued LOAD on the close port
  function automatic void start_routine(int port);
    int index;
    bit is_pulse;
    string kind;
    is_pulse = port == MacPortPulse;
    index = -1;
    foreach (pending[k]) if (pending[k].is_pulse == is_pulse && index < 0) index = k;
    if (index < 0 && (is_pulse || !load_due)) begin
      fail("grant", $sformatf("%s port granted with no event waiting%s", is_pulse ? "pulse" : "close",
                              is_pulse ? "" : " and no LOAD due"));
      return;
    end
    if (index >= 0) begin
      flight = pending[index];
      pending.delete(index);
      if (granted_ids.size() > 0 && flight.id < granted_ids[$])
        fail("order", $sformatf("%s granted after a later event", event_text(flight)));
      granted_ids.push_back(flight.id);
      if (granted_ids.size() > 8) void'(granted_ids.pop_front());
      if (load_due) hit($sformatf("due LOAD taken by a %s routine", is_pulse ? "pulse" : "close"));
    end else begin
      flight = '{default: 0};
      flight.is_load = 1'b1;
      flight.at = tick;
      hit("LOAD routine after EN cleared");
      if (model.mode != GM_OFF) hit("LOAD routine granted after EN was set again");
    end
    load_due = 1'b0;
    in_flight = 1'b1;
    flight_grant = tick;
    flight_cfg = cfg;
    flight_los = los;
    flight_cut = 1'b0;
    if (flight.is_load) begin
      flight_op = "LOAD";
    end else if (is_pulse) begin
      flight_op = model.pulse_op();
    end else begin
      flight_cut = model.take_cut();
      flight_op = model.close_op(cfg, los, flight_cut);
    end
    kind = flight_kind();
    flight_load_at = tick + longint'(op_latency(flight_op));
    if (request_op(port) != flight_op)
      fail("routine", $sformatf("%s granted in tick %0d requests %s, %s expected (mode %s)", kind, tick,
                                request_op(port), flight_op, model.mode.name()));
    if (!flight.is_load) begin
      latency($sformatf("%s event to grant", kind), int'(tick - flight.at));
      if (is_pulse) last_pulse_wait = tick - flight.at;
      else last_close_wait = tick - flight.at;
      if (is_pulse && !flight.adjacent) latency("spaced pulse event to grant", int'(tick - flight.at));
      if (tick - flight.at > grant_limit(flight))
        fail("grant bound", $sformatf("%s granted %0d ticks after its event, %0d at most", event_text(flight),
                                      tick - flight.at, grant_limit(flight)));
      if (flight.alone) begin
        latency("lone pulse event to grant", int'(tick - flight.at));
        if (tick - flight.at > LonePulseGrantBound)
          fail("grant bound", $sformatf("%s with no event ahead of it granted %0d ticks after its event, %0d at most",
                                        event_text(flight), tick - flight.at, LonePulseGrantBound));
      end
      if (flight.busy) hit({kind, " routine waited"});
    end
  endfunction

  // grants of this tick against the pick of the model; a routine may ask the mac again while it runs
  function automatic void check_grants(pick_e pick);
    int granted;
    int want;
    string what;
    granted = -1;
    for (int p = 0; p < NumMacReq; p++) begin
      if (mac_req_valid[p] && mac_req_ready[p]) begin
        if (granted >= 0) fail("grant", "both mac ports granted in one tick");
        granted = p;
      end
    end
    if (in_flight && tick > flight_grant) begin
      if (granted >= 0 && (granted == MacPortPulse) != (flight.is_pulse && !flight.is_load))
        fail("grant", $sformatf("port %0d granted while the %s routine granted in tick %0d runs", granted,
                                flight_kind(), flight_grant));
      return;
    end
    case (pick)
      PickPulse: want = MacPortPulse;
      PickClose, PickLoad: want = MacPortClose;
      default: want = -1;
    endcase
    case (pick)
      PickPulse, PickClose: begin
        foreach (pending[k])
          if (pending[k].is_pulse == (pick == PickPulse) && what == "")
            what = $sformatf("the %s", event_text(pending[k]));
      end
      PickLoad: what = "the LOAD queued when EN was cleared";
      PickChange: what = $sformatf("no routine, because the change '%s' takes the tick", change_kind);
      default: what = "no routine";
    endcase
    if (granted == want) begin
      if (granted >= 0) start_routine(granted);
      return;
    end
    if (granted < 0) begin
      foreach (pending[k])
        if (pending[k].is_pulse == (pick == PickPulse) && pick != PickLoad && !pending[k].late && want >= 0) begin
          pending[k].late = 1'b1;
          fail("grant tick", $sformatf("idle tick %0d: %s expected to be granted, no grant seen", tick, what));
          break;
        end
      if (pick == PickLoad && !load_late) begin
        load_late = 1'b1;
        fail("grant tick", $sformatf("idle tick %0d: %s expected to be granted, no grant seen", tick, what));
      end
      return;
    end
    fail(want < 0 ? "grant tick" : "order",
         $sformatf("tick %0d: %s port granted, %s expected (pending %s)", tick,
                   granted == MacPortPulse ? "pulse" : "close", what, pending_text()));
    start_routine(granted);
  endfunction

  function automatic string pending_text();
    string text;
    text = load_due ? "LOAD due" : "";
    foreach (pending[k]) text = {text, text == "" ? "" : ", ", event_text(pending[k])};
    return text == "" ? "none" : text;
  endfunction

  // a change between routines, made in this idle tick
  function automatic void make_change(string kind);
    result_t r;
    kfl_gnss_srv_evt_t ev;
    ev = '0;
    if (kind == "write") begin
      if (a_write.a_load && d_write.d_load) hit("one change applies a and d");
      if (a_write.a_load) model.learn_write(a_write);
      if (d_write.d_load) model.learn_write(d_write);
      a_write = '0;
      d_write = '0;
    end else if (model.boundary(cfg, los, r, ev)) begin
      if (load_due) hit("EN cleared with a LOAD already due");
      load_due = 1'b1;
      load_late = 1'b0;
    end
    add_events(ev);
    hit({"change ", kind});
    change_at = tick;
    change_kind = kind;
    change_mode = model.mode;
    change_locked = model.locked;
    change_evt = ev;
    take_notes();
  endfunction

  // the tick after a change shows its mode, its events and the values it set
  function automatic void check_change();
    string what;
    what = "";
    if (stat.mode != change_mode || stat.locked != change_locked)
      what = $sformatf(" mode %s locked %0d, %s %0d expected", stat.mode.name(), stat.locked, change_mode.name(),
                       change_locked);
    if (change_kind == "write") begin
      if (w48(stat.a) != model.a) what = {what, $sformatf(" a %0d/%0d", model.a, w48(stat.a))};
      if (w48(stat.d) != model.d) what = {what, $sformatf(" d %0d/%0d", model.d, w48(stat.d))};
      if (int'(stat.win_count) != model.win_count)
        what = {what, $sformatf(" win_count %0d/%0d", model.win_count, stat.win_count)};
      if (stat.learned != model.learned) what = {what, $sformatf(" LEARNED %0d/%0d", model.learned, stat.learned)};
      if (stat.p_sat != model.p_sat) what = {what, $sformatf(" P_SAT %0d/%0d", model.p_sat, stat.p_sat)};
      if (stat.d_sat != model.d_sat) what = {what, $sformatf(" D_SAT %0d/%0d", model.d_sat, stat.d_sat)};
    end
    if (change_kind == "on") begin
      if (w48(stat.y) != model.y) what = {what, $sformatf(" y %0d/%0d", model.y, w48(stat.y))};
      if (w48(stat.integ) != model.i) what = {what, $sformatf(" i %0d/%0d", model.i, w48(stat.integ))};
      if (stat.i_sat || stat.y_sat) what = {what, " I_SAT or Y_SAT still set"};
    end
    if (what != "")
      fail("change", $sformatf("the tick after the change '%s' of tick %0d (expected/seen):%s", change_kind,
                               change_at, what));
    check_evt(change_evt, {"the tick after the change ", change_kind});
  endfunction

  // the load tick of the routine in flight
  function automatic void finish_routine();
    result_t r;
    string kind;
    int lat;
    kind = flight_kind();
    if (flight.is_load) r = model.load(flight_cfg);
    else if (flight.is_pulse) r = model.pulse(flight_cfg, flight_los, flight.pl);
    else r = model.close(flight_cfg, flight_los, flight_cut, flight.cl);
    if (r.op != flight_op)
      fail("routine", $sformatf("%s routine granted in tick %0d as %s ran as %s in the model", kind, flight_grant,
                                flight_op, r.op));
    if (freq_load) begin
      check_load(r);
      check_evt(r.evt, {kind, " ", r.op});
    end
    take_notes();
    latency($sformatf("%s grant to load", r.op), int'(tick - flight_grant));
    if (!flight.is_load) begin
      longint limit;
      lat = int'(tick - flight.at);
      latency($sformatf("%s event to load %s", kind, flight.busy ? "busy" : "free"), lat);
      if (flight.is_pulse) limit = flight.adjacent ? PulseLoadPortBound : PulseLoadBound;
      else if (flight.writes_ahead) limit = CloseLoadPortBound;
      else limit = CloseLoadBound;
      if (!flight.is_pulse) latency(flight.writes_ahead ? "close event to load behind writes" :
                                    "close event to load without writes", lat);
      if (flight.is_pulse && !flight.adjacent) latency("spaced pulse event to load", lat);
      if (longint'(lat) > limit || longint'(lat) >= Budget)
        fail("load bound", $sformatf("%s loaded %0d ticks after its event, %0d at most", event_text(flight), lat,
                                     limit));
      routines_done[flight.is_pulse]++;
    end
    in_flight = 1'b0;
    check_stat($sformatf("in the load tick of the %s routine", kind));
  endfunction

  // monitor, once a tick on the values of the tick that ends
  function automatic void monitor();
    bit active;
    bit changed;
    logic [7:0] bits;
    pick_e pick;
    string change;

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

    // the routine in flight loads at its grant tick plus its latency
    if (in_flight && tick == flight_load_at) begin
      active = 1'b1;
      if (!freq_load)
        fail("load tick", $sformatf("%s routine %s granted in tick %0d: no load tick in tick %0d", flight_kind(),
                                    flight_op, flight_grant, tick));
      finish_routine();
    end else if (freq_load) begin
      active = 1'b1;
      if (in_flight)
        fail("load tick", $sformatf("load tick in tick %0d, the %s routine %s granted in tick %0d loads in %0d", tick,
                                    flight_kind(), flight_op, flight_grant, flight_load_at));
      else fail("load tick", $sformatf("load tick with no routine running, y %0d", w48(freq_word)));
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
    if (change_at == tick - 1) check_change();

    // an idle tick makes one change between routines or grants one routine
    // the count of changes is shared by events that wait one after another, and clears in a tick with none
    changed = 1'b0;
    pick = PickNone;
    void'(model.watch(cfg, los));
    if (pending.size() == 0) changes_ahead = 0;
    if (!in_flight) begin
      bit pulse_in;
      bit close_in;
      longint pulse_at;
      longint close_at;
      pulse_in = 1'b0;
      close_in = 1'b0;
      pulse_at = 0;
      close_at = 0;
      foreach (pending[k]) begin
        if (pending[k].is_pulse && !pulse_in) begin
          pulse_in = 1'b1;
          pulse_at = pending[k].at;
        end else if (!pending[k].is_pulse) begin
          close_in = 1'b1;
          close_at = pending[k].at;
        end
      end
      change = model.change_due(cfg, los, a_write.a_load || d_write.d_load);
      pick = pick_next(change != "", changes_ahead, pulse_in, pulse_at, close_in, close_at, load_due);
      if (pick == PickChange) begin
        if (pulse_in || close_in) begin
          changes_ahead++;
          hit($sformatf("change %0d made while an event waits", changes_ahead));
          if (pulse_in && close_in && pulse_at < close_at) hit("change while a pulse waits ahead of its close");
          if (pending.size() == 3) hit("change while two pulses and a close wait");
          if (change == "write") foreach (pending[k]) if (!pending[k].is_pulse) pending[k].writes_ahead = 1'b1;
        end
        make_change(change);
        changed = 1'b1;
      end else if (change != "") begin
        hit("change deferred behind a waiting event");
        if (pending.size() == 3) hit("change deferred while two pulses and a close wait");
      end
      if (pick == PickClose && change inside {"holdover", "jump"})
        hit("close granted while a holdover entry or phase jump is held back");
      if (pick == PickPulse && close_in) hit("close steps aside for an older pulse");
      if (pick == PickPulse && load_due) hit("pulse granted ahead of the due LOAD");
      void'(model.watch(cfg, los));
    end
    check_grants(pick);
    if (in_flight && tick > flight_grant && !stat.busy) fail("status", "BUSY clear while a routine runs");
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
    // a learned-value write is held in the servo at the end of the tick in which it arrives
    if (learn_wr.a_load || learn_wr.d_load) begin
      active = 1'b1;
      if (in_flight) hit("learned value written during a routine");
      if (learn_wr.a_load) begin
        if (a_write.a_load) hit("waiting write of a replaced");
        a_write = learn_wr;
        a_write.d_load = 1'b0;
      end
      if (learn_wr.d_load) begin
        if (d_write.d_load) hit("waiting write of d replaced");
        d_write = learn_wr;
        d_write.a_load = 1'b0;
      end
    end

    if (close_valid) begin
      event_t e;
      active = 1'b1;
      e = '{default: 0};
      e.cl = close_ev;
      e.at = tick;
      e.id = events_in[0] + events_in[1];
      e.busy = in_flight || pending.size() > 0;
      foreach (pending[k])
        if (!pending[k].is_pulse) fail("queue", $sformatf("close in tick %0d while the close of tick %0d waits", tick,
                                                          pending[k].at));
      pending.push_back(e);
      events_in[0]++;
    end
    if (pulse_valid) begin
      event_t e;
      int waiting;
      active = 1'b1;
      waiting = 0;
      e = '{default: 0};
      e.is_pulse = 1'b1;
      e.pl = pulse;
      e.at = tick;
      e.id = events_in[0] + events_in[1];
      e.busy = in_flight || pending.size() > 0;
      e.alone = pending.size() == 0 && (!in_flight || flight.is_load);
      e.adjacent = tick - last_pulse_at < 2;
      if (e.adjacent) hit("pulse events in neighbouring ticks");
      last_pulse_at = tick;
      foreach (pending[k]) if (pending[k].is_pulse) waiting++;
      if (waiting == 1) hit("pulse waits second in the pulse queue");
      if (waiting >= PulseEntries) begin
        hit("pulse dropped with both entries full");
        fail("lost event", $sformatf("pulse of tick %0d found both pulse entries full and was dropped", tick));
        dropped++;
      end else begin
        pending.push_back(e);
      end
      events_in[1]++;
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
    if (active || !quiet_now()) quiet = 0;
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
    return !in_flight && pending.size() == 0 && !load_due && !a_write.a_load && !d_write.d_load && !pulse_valid &&
        !close_valid;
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

  // pulse and close strobes for the next tick, with the slot bookkeeping of the pulse front end
  function automatic void drive(bit do_pulse, kfl_gnss_pulse_t pl, bit do_close);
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
  endfunction

  // pulse and close strobes, one tick; here a close never meets its own slot's pulse still waiting, as when
  // half a second lies between a pulse and the close of its slot, and closes are more than 80 ticks apart
  task automatic strobe(bit do_pulse, kfl_gnss_pulse_t pl, bit do_close);
    while ((do_pulse && pulse_waits()) || (do_close && (close_waits() || pulse_waits() || tick - last_close <= 80)))
      @(negedge clk);
    drive(do_pulse, pl, do_close);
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
    foreach (pending[k]) lost_by_reset[pending[k].is_pulse]++;
    if (in_flight && !flight.is_load) lost_by_reset[flight.is_pulse]++;
    pending.delete();
    in_flight = 1'b0;
    load_due = 1'b0;
    load_late = 1'b0;
    changes_ahead = 0;
    a_write = '0;
    d_write = '0;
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
    last_pulse_at = -10;
    word_known = 1'b0;
    change_at = -10;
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
    if (randinit || randinit_mac) forced_cases();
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

  // timed sequences: strobes for one tick at a time
  task automatic step_tick();
    @(negedge clk);
    pulse_valid = 1'b0;
    close_valid = 1'b0;
  endtask

  function automatic kfl_gnss_pulse_t near_pulse();
    return make_pulse(te_for(rnd(-600, 600), 1'b0, '0), 1'b0, '0);
  endfunction

  function automatic void drive_write();
    learn_wr.a_load = coin();
    learn_wr.d_load = !learn_wr.a_load;
    learn_wr.value = YW'(coin() ? rnd(-100000, 100000) : sxw(wide_t'({$urandom(), $urandom()}), YW));
  endfunction

  // waits until a close in the next tick keeps closes more than 80 ticks apart
  task automatic close_room();
    while (tick + 1 - last_close <= 80) @(negedge clk);
  endtask

  function automatic void expect_step_aside(int asides, string what);
    if (seen("close steps aside for an older pulse") != asides + 1)
      fail("test sequence", $sformatf("%s: the close did not step aside once for the older pulse", what));
    else hit({"older pulse ahead of its close, ", what});
  endfunction

  // a pulse in the tick before its own slot's close, and a change between routines in the close's tick:
  // 0 a learned-value write, 1 EN flipped, 2 GNSS_OK cleared (holdover entry)
  task automatic older_pulse_change(int how);
    int asides;
    string what;
    settle();
    close_room();
    asides = seen("close steps aside for an older pulse");
    drive(1'b1, near_pulse(), 1'b0);
    if (how == 0) begin
      learn_wr.a_load = coin();
      learn_wr.d_load = !learn_wr.a_load;
      learn_wr.value = YW'(rnd(-100000, 100000));
    end
    step_tick();
    learn_wr = '0;
    drive(1'b0, '0, 1'b1);
    case (how)
      0: what = "a learned-value write takes the idle tick";
      1: begin
        cfg.en = !cfg.en;
        what = cfg.en ? "EN set takes the idle tick" : "EN cleared takes the idle tick";
      end
      default: begin
        cfg.gnss_ok = 1'b0;
        what = "holdover entry takes the idle tick";
      end
    endcase
    step_tick();
    settle();
    expect_step_aside(asides, what);
  endtask

  // EN cleared on a quiet unit starts the LOAD routine; a pulse and its slot's close arrive while it runs
  task automatic older_pulse_load(int delay, bit en_back);
    int asides;
    int loads;
    settle();
    close_room();
    ticks(8);
    asides = seen("close steps aside for an older pulse");
    loads = seen("LOAD routine after EN cleared");
    cfg.en = 1'b0;
    step_tick();
    ticks(delay);
    drive(1'b1, near_pulse(), 1'b0);
    step_tick();
    drive(1'b0, '0, 1'b1);
    if (en_back) cfg.en = 1'b1;
    step_tick();
    settle();
    if (seen("LOAD routine after EN cleared") != loads + 1)
      fail("test sequence", "EN cleared on a quiet unit started no LOAD routine");
    expect_step_aside(asides, en_back ? "LOAD running, then EN set" : "LOAD running");
  endtask

  // a pulse waits behind a close routine while EN flips in every tick, faster than register writes can, so
  // that a fifth change is due and the cap of changes grants the pulse
  task automatic capped_changes();
    int deferred;
    settle();
    close_room();
    if (!cfg.en) enable(1'b1);
    deferred = seen("change deferred behind a waiting event");
    drive(1'b0, '0, 1'b1);
    step_tick();
    ticks(1);
    drive(1'b1, near_pulse(), 1'b0);
    for (int k = 0; k < 24; k++) begin
      step_tick();
      cfg.en = !cfg.en;
    end
    cfg.en = 1'b1;
    settle();
    if (seen("change deferred behind a waiting event") == deferred)
      fail("test sequence", "EN flipped in every tick deferred no change behind the waiting pulse");
  endtask

  // the grants of the last three events are those of the three events from first_id on, in event order
  function automatic void expect_three(longint first_id, string what);
    int size;
    size = granted_ids.size();
    if (size < 3 || granted_ids[size-3] != first_id || granted_ids[size-2] != first_id + 1 ||
        granted_ids[size-1] != first_id + 2)
      fail("order", $sformatf("%s: events %0d to %0d were not granted in that order", what, first_id, first_id + 2));
  endfunction

  // a pulse held back by a LOAD (0) or by changes (1) while its slot's close and the next slot's pulse arrive:
  // the second pulse waits behind it in the pulse queue, and the routines run pulse N, close N, pulse N + 1
  task automatic held_pulse(int how);
    longint first_id;
    longint lost;
    int asides;
    string what;
    settle();
    close_room();
    ticks(8);
    if (!cfg.en) enable(1'b1);
    lost = dropped;
    asides = seen("close steps aside for an older pulse");
    if (how == 0) begin
      cfg.en = 1'b0;
      step_tick();
      ticks(1);
    end
    first_id = events_in[0] + events_in[1];
    drive(1'b1, near_pulse(), 1'b0);
    if (how == 1) drive_write();
    step_tick();
    learn_wr = '0;
    drive(1'b0, '0, 1'b1);
    if (how == 1) cfg.en = 1'b0;
    step_tick();
    if (how == 1) cfg.en = 1'b1;
    drive(1'b1, near_pulse(), 1'b0);
    step_tick();
    if (how == 1) cfg.en = 1'b0;
    settle();
    what = how == 0 ? "pulse held back by a LOAD" : "pulse held back by changes";
    if (dropped != lost) fail("lost event", {what, ": a pulse was dropped"});
    expect_three(first_id, what);
    if (seen("close steps aside for an older pulse") != asides + 1)
      fail("test sequence", {what, ": the close did not step aside once for the older pulse"});
    hit({what, ", pulse N, close N, pulse N + 1"});
  endtask

  task automatic test_pulse_tail(int n);
    cfg_defaults();
    cfg.freq_cnt = 8'd1;
    enable(1'b1);
    for (int k = 0; k < n; k++) held_pulse(k % 2);
    need("pulse held back by a LOAD, pulse N, close N, pulse N + 1", n / 2);
    need("pulse held back by changes, pulse N, close N, pulse N + 1", n / 2);
    need("pulse waits second in the pulse queue", n);
  endtask

  // drive from the negedge ahead of tick when, so that the values are seen in that tick
  task automatic until_tick(longint when);
    while (tick < when - 1) @(negedge clk);
  endtask

  function automatic void drive_commit(bit is_d);
    learn_wr.a_load = !is_d;
    learn_wr.d_load = is_d;
    learn_wr.value = YW'(rnd(-100000, 100000));
  endfunction

  // P(N) in TRACK is granted in tick G, with the window-ending close C(N) in G and P(N+1) in G + 1, so that
  // P(N+1) waits for both routines and four changes. Pace 0 keeps to the register rate and ends in ACQUIRE,
  // so that P(N+1) runs as ACQ. Pace 1 flips EN in every tick, and pace 2 commits learned values ahead of the
  // WINDOW routine, which only the servo's own ports allow. With adjacent set P(N+1) comes in G, a tick after
  // P(N), which the front end never sends
  task automatic worst_case(int pace, bit adjacent = 0);
    longint grant;
    longint aim;
    cfg.en = 1'b1;
    cfg.learn_en = 1'b1;
    to_lock();
    for (int k = 0; k < 64 && !(model.runs(cfg, los) && model.n == (1 << int'(cfg.w_exp)) - 1); k++)
      slot_with(rnd(-300, 300));
    if (!(model.runs(cfg, los) && model.n == (1 << int'(cfg.w_exp)) - 1))
      fail("test sequence", "no learning window one close from its end after 64 slots");
    settle();
    close_room();
    grant = tick + 2;
    drive(1'b1, near_pulse(), 1'b0);
    step_tick();
    drive(adjacent, near_pulse(), 1'b1);
    step_tick();
    if (!adjacent) begin
      drive(1'b1, near_pulse(), 1'b0);
      step_tick();
    end

    case (pace)
      0: begin
        until_tick(grant + 41);
        cfg.en = 1'b0;
        cfg.learn_en = 1'b0;
        until_tick(grant + 73);
        drive_commit(1'b0);
        step_tick();
        learn_wr = '0;
        until_tick(grant + 75);
        drive_commit(1'b1);
        step_tick();
        learn_wr = '0;
        until_tick(grant + 77);
        cfg.en = 1'b1;
      end
      1: begin
        until_tick(grant + 41);
        cfg.en = 1'b0;
        cfg.learn_en = 1'b0;
        until_tick(grant + 74);
        for (int k = 0; k < 5; k++) begin
          cfg.en = k % 2 == 1;
          @(negedge clk);
        end
        cfg.en = 1'b1;
      end
      default: begin
        until_tick(grant + 38);
        for (int k = 0; k < 4; k++) begin
          drive_commit(k % 2 == 1);
          @(negedge clk);
        end
        learn_wr = '0;
        until_tick(grant + 50);
        cfg.en = 1'b0;
        until_tick(grant + 60);
        drive_commit(1'b0);
        step_tick();
        learn_wr = '0;
      end
    endcase
    settle();
    aim = adjacent ? PulseGrantPortBound : PulseGrantBound;
    if (last_pulse_wait != aim)
      fail("test sequence", $sformatf("the second pulse waited %0d ticks, the sequence aims at %0d", last_pulse_wait,
                                      aim));
    case (pace)
      0: hit(adjacent ? "worst case with pulses in neighbouring ticks" : "worst case at the register rate");
      1: hit("worst case with EN flipped in every tick");
      default: hit("worst case with commits ahead of the window close");
    endcase
    cfg.en = 1'b1;
    cfg.learn_en = 1'b1;
  endtask

  // EN cleared on a quiet unit queues a LOAD, granted in the event tick of P(N); C(N) follows in the next
  // tick. EN set and three commits at the servo's port make four changes, so P(N) runs as ACQ 10 ticks after
  // its event and C(N) is granted 56 ticks after its own
  task automatic worst_close();
    longint start;
    settle();
    if (model.mode == GM_OFF) enable(1'b1);
    close_room();
    ticks(8);
    cfg.en = 1'b0;
    step_tick();
    start = tick;
    drive(1'b1, near_pulse(), 1'b0);
    step_tick();
    drive(1'b0, '0, 1'b1);
    cfg.en = 1'b1;
    step_tick();
    until_tick(start + 7);
    for (int k = 0; k < 3; k++) begin
      drive_commit(k % 2 == 1);
      @(negedge clk);
    end
    learn_wr = '0;
    settle();
    if (last_pulse_wait != LonePulseGrantBound || last_close_wait != CloseGrantLimit)
      fail("test sequence", $sformatf("the pulse waited %0d and the close %0d ticks, the sequence aims at %0d and %0d",
                                      last_pulse_wait, last_close_wait, LonePulseGrantBound, CloseGrantLimit));
    hit("worst case of a close");
  endtask

  task automatic test_worst(int n);
    cfg_defaults();
    cfg.freq_cnt = 8'd1;
    cfg.lock_thr = 24'd5000;
    cfg.w_exp = 5'd2;
    enable(1'b1);
    for (int k = 0; k < n; k++) begin
      case (k % 5)
        3: worst_close();
        4: worst_case(0, 1'b1);
        default: worst_case(k % 5);
      endcase
    end
    need("worst case at the register rate", n / 5);
    need("worst case with EN flipped in every tick", n / 5);
    need("worst case with commits ahead of the window close", n / 5);
    need("worst case of a close", n / 5);
    need("worst case with pulses in neighbouring ticks", n / 5);
    need("change deferred behind a waiting event", 2 * (n / 5));
    reached("spaced pulse event to grant", PulseGrantBound);
    reached("spaced pulse event to load", PulseLoadBound);
    reached("pulse event to grant", PulseGrantPortBound);
    reached("pulse event to load busy", PulseLoadPortBound);
    reached("close event to grant", CloseGrantLimit);
    reached("close event to load busy", CloseLoadPortBound);
    reached("close event to load behind writes", CloseLoadPortBound);
    reached("close event to load without writes", CloseLoadBound);
    reached("lone pulse event to grant", LonePulseGrantBound);
  endtask

  function automatic void reached(string kind, longint bound);
    if (!lat_max.exists(kind) || longint'(lat_max[kind]) != bound)
      fail("test sequence", $sformatf("the longest %s is %0d ticks, not the bound of %0d", kind,
                                      lat_max.exists(kind) ? lat_max[kind] : -1, bound));
  endfunction

  task automatic test_pulse_older(int n);
    cfg_defaults();
    cfg.freq_cnt = 8'd1;
    cfg.hold_en = 1'b1;
    cfg.reacq_cnt = 8'd2;
    enable(1'b1);
    for (int k = 0; k < n; k++) begin
      case (k % 8)
        0: older_pulse_change(0);
        1: begin
          if (cfg.en) enable(1'b0);
          older_pulse_change(1);
        end
        2: begin
          if (!cfg.en) enable(1'b1);
          older_pulse_change(1);
        end
        3: begin
          if (!cfg.en) enable(1'b1);
          to_lock();
          older_pulse_change(2);
          expect_mode(GM_HOLDOVER, "GNSS_OK cleared while locked");
          cfg.gnss_ok = 1'b1;
          repeat (2) slot_with(rnd(-300, 300));
          expect_mode(GM_TRACK, "REACQ_CNT pulses");
        end
        4, 5: begin
          if (!cfg.en) enable(1'b1);
          older_pulse_load($urandom_range(4, 0), k % 8 == 5);
        end
        6: capped_changes();
        default: begin
          // same sequences with the unit in OFF and no change due: the pulse is granted in the close's tick
          slot_with(rnd(-300, 300));
        end
      endcase
    end
    need("older pulse ahead of its close, a learned-value write takes the idle tick", n / 8);
    need("older pulse ahead of its close, EN set takes the idle tick", n / 8);
    need("older pulse ahead of its close, EN cleared takes the idle tick", n / 8);
    need("older pulse ahead of its close, holdover entry takes the idle tick", n / 8);
    need("older pulse ahead of its close, LOAD running", n / 8);
    need("older pulse ahead of its close, LOAD running, then EN set", n / 8);
    need("change 4 made while an event waits", n / 8);
  endtask

  // register-rate changes: one access every two ticks or more, each a CTRL bit or a learned-value commit
  bit toggling;
  bit toggler_running;

  task automatic toggler(string kind);
    string now;
    toggler_running = 1'b1;
    while (toggling) begin
      @(negedge clk);
      learn_wr = '0;
      @(negedge clk);
      if ($urandom_range(3, 0) == 0) ticks($urandom_range(8, 1));
      now = kind;
      if (kind == "mixed") begin
        case ($urandom_range(4, 0))
          0: now = "en";
          1: now = "hold_en";
          2: now = "gnss_ok";
          default: now = "write";
        endcase
      end
      case (now)
        "en": cfg.en = !cfg.en;
        "hold_en": cfg.hold_en = !cfg.hold_en;
        "gnss_ok": cfg.gnss_ok = !cfg.gnss_ok;
        default: if (!learning_now()) drive_write();
      endcase
      hit({"register access ", now});
    end
    @(negedge clk);
    learn_wr = '0;
    toggler_running = 1'b0;
  endtask

  // one slot of events placed around its close
  task automatic fast_slot(bit with_outliers);
    int gap;
    case ($urandom_range(9, 0))
      0, 1: begin
        ticks($urandom_range(150, 0));
        strobe(1'b1, near_pulse(), 1'b0);
        ticks($urandom_range(150, 20));
        send_close();
      end
      2, 3: begin
        // the pulse in the tick before its own slot's close
        close_room();
        while (pulse_waits()) @(negedge clk);
        drive(1'b1, near_pulse(), 1'b0);
        step_tick();
        drive(1'b0, '0, 1'b1);
        step_tick();
        hit("pulse one tick before its own close");
      end
      4, 5: begin
        // pulses of neighbouring slots a few ticks apart, with the close between them
        close_room();
        while (pulse_waits()) @(negedge clk);
        drive(1'b1, near_pulse(), 1'b0);
        step_tick();
        ticks($urandom_range(3, 0));
        drive(1'b0, '0, 1'b1);
        step_tick();
        gap = $urandom_range(8, 0);
        ticks(gap);
        if (pulse_waits() && !(allow_tail && coin())) begin
          hit("neighbouring pulse held back, the first still waits");
          while (pulse_waits()) @(negedge clk);
        end
        drive(1'b1, near_pulse(), 1'b0);
        step_tick();
        hit("neighbouring slots' pulses with the close between");
        ticks($urandom_range(120, 0));
        send_close();
      end
      6: begin
        close_room();
        while (pulse_waits() || close_waits()) @(negedge clk);
        drive(1'b1, near_pulse(), 1'b1);
        step_tick();
        ticks($urandom_range(120, 0));
        send_close();
      end
      7: begin
        ticks($urandom_range(100, 0));
        send_close();
      end
      default: begin
        strobe(1'b1, near_pulse(), 1'b0);
        ticks($urandom_range(40, 2));
        send_close();
      end
    endcase
    if (with_outliers && model.mode == GM_TRACK && $urandom_range(5, 0) == 0) begin
      ticks($urandom_range(40, 0));
      if (!in_flight || !flight.is_pulse) begin
        outlier = 1'b1;
        @(negedge clk);
        outlier = 1'b0;
      end
    end
  endtask

  task automatic test_toggle(int n, string kind);
    cfg_defaults();
    cfg.freq_cnt = 8'd1;
    cfg.lock_cnt = 8'd2;
    cfg.reacq_cnt = 8'd2;
    cfg.outlier_cnt = 8'd2;
    cfg.hold_en = 1'b1;
    cfg.learn_en = kind inside {"hold_en", "gnss_ok"};
    cfg.w_exp = 5'd2;
    los_slots = 1;
    enable(1'b1);
    if (kind != "en") to_lock();
    toggling = 1'b1;
    fork
      toggler(kind);
    join_none
    for (int k = 0; k < n; k++) fast_slot(kind == "mixed");
    toggling = 1'b0;
    while (toggler_running) @(negedge clk);
    cfg.gnss_ok = 1'b1;
    settle();
    need("pulse one tick before its own close", n / 8);
    need("neighbouring slots' pulses with the close between", n / 8);
    case (kind)
      "en": begin
        need("change off", n / 4);
        need("change on", n / 4);
        need("LOAD routine after EN cleared", n / 8);
        need("due LOAD taken by a pulse routine", 4);
      end
      "write": begin
        need("change write", n);
        need("one change applies a and d", n / 20);
      end
      "mixed": begin
        need("change write", n / 4);
        need("one change applies a and d", n / 20);
        need("change off", n / 4);
        need("change 4 made while an event waits", n / 200);
      end
      default: need("change holdover", n / 20);
    endcase
    if (kind inside {"en", "write", "mixed"}) need("change 1 made while an event waits", n / 20);
    if (allow_tail) need("pulse waits second in the pulse queue");
    // at the register rate the count never holds a holdover entry or a phase jump back past a close
    if (seen("close granted while a holdover entry or phase jump is held back") > 0)
      fail("change order", "a holdover entry or phase jump was held back past a close routine");
  endtask

  // a random initial state gives the random sequence no guarantee of its cases, so these are forced
  task automatic forced_cases();
    cfg.en = 1'b0;
    settle();
    cfg_defaults();
    cfg.freq_cnt = 8'd2;
    enable(1'b1);
    slot_with(0);
    slot_with(5000);
    slot_with(5100);
    slot_with(5200);
    expect_mode(GM_TRACK, "frequency settled after a step");
    to_lock();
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
      "pulse_older": test_pulse_older(count);
      "pulse_tail": test_pulse_tail(count);
      "worst": test_worst(count);
      "toggle": test_toggle(count, toggle_kind);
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
    if (!$value$plusargs("KIND=%s", toggle_kind)) toggle_kind = "en";
    allow_tail = $test$plusargs("TAIL");
    if (!$value$plusargs("BUDGET=%d", budget)) budget = 64'(count) * 2000 + 400000;
    if (!$value$plusargs("MAX_ERRORS=%d", max_errors)) max_errors = 200;
    if (!$value$plusargs("TRACE_FROM=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("TRACE_TO=%d", trace_to)) trace_to = -1;
    randinit = $test$plusargs("RANDINIT");
    randinit_mac = $test$plusargs("RANDINIT_MAC");
    model = new();
    if (longint'(GrantBound) != PulseGrantPortBound || longint'(LoadBound) != PulseLoadPortBound ||
        MaxChanges != MaxChangesAhead)
      fail("package bounds", $sformatf("GrantBound %0d, LoadBound %0d and MaxChanges %0d, %0d, %0d and %0d expected",
                                       GrantBound, LoadBound, MaxChanges, PulseGrantPortBound, PulseLoadPortBound,
                                       MaxChangesAhead));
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
    if (events_in[0] != routines_done[0] + lost_by_reset[0])
      fail("routine count", $sformatf("%0d close events, %0d close routines ran and %0d were lost to a reset",
                                      events_in[0], routines_done[0], lost_by_reset[0]));
    if (events_in[1] != routines_done[1] + lost_by_reset[1] + dropped)
      fail("routine count", $sformatf("%0d pulse events, %0d pulse routines ran, %0d lost to a reset, %0d dropped",
                                      events_in[1], routines_done[1], lost_by_reset[1], dropped));

    summary();
    foreach (lat_min[kind])
      $display("METRIC gnss_srv_latency_%s min=%0d max=%0d%s", metric_name(kind), lat_min[kind], lat_max[kind],
               $sformatf(" grant_bound=%0d load_bound=%0d budget=%0d", GrantLimit, LoadLimit, Budget));
    $display("METRIC gnss_srv_ticks=%0d errors=%0d pulses_dropped=%0d", tick, errors, dropped);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
