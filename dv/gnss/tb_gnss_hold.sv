`timescale 1ps / 1ps

module tb_gnss_hold;
  import kfl_gnss_pkg::*;
  import kfl_gnss_plant_pkg::*;
  import kfl_gnss_edge_pkg::*;

  localparam int Period = 2353;
  localparam longint LatencyUnits = 384;
  localparam longint RoutineTicks = 300;
  localparam y_word_t YFull = 48'sh7FFF_FFFF_FFFF;
  localparam int unsigned StatReserved = 7;

  typedef enum int {
    RtPulse,
    RtClose,
    RtOther
  } routine_e;

  typedef enum int {
    EvPulse,
    EvClose,
    EvLoad
  } event_e;

  typedef struct {
    event_e kind;
    longint tick;
    longint te;
    longint slot;
    y_word_t word;
  } event_t;

  // clock
  logic clk;
  logic rst_n;
  longint tick;

  initial begin
    clk = 1'b0;
    #(Period / 2 + 1);
    forever begin
      clk = 1'b1;
      #(Period / 2);
      clk = 1'b0;
      #(Period - Period / 2);
    end
  end

  always @(posedge clk) tick <= tick + 1;

  // design
  kfl_apb_if apb (.clk(clk));

  logic gnss_pps;
  logic pps;
  logic [3:0] pps_fine;
  logic [47:0] freq_word;
  logic freq_load;
  logic irq;

  kfl_gnss_top u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .psel_i     (apb.psel),
    .penable_i  (apb.penable),
    .pwrite_i   (apb.pwrite),
    .paddr_i    (apb.paddr),
    .pwdata_i   (apb.pwdata),
    .pstrb_i    (apb.pstrb),
    .pprot_i    (apb.pprot),
    .prdata_o   (apb.prdata),
    .pready_o   (apb.pready),
    .pslverr_o  (apb.pslverr),
    .irq_o      (irq),
    .gnss_pps_i (gnss_pps),
    .pps_o      (pps),
    .pps_fine_o (pps_fine),
    .freq_word_o(freq_word),
    .freq_load_o(freq_load)
  );

  // test state
  string test_name;
  string metric_name;
  longint cycle_budget;
  int error_count;
  int report_count;
  bit verbose;

  task automatic fail(input string message);
    error_count++;
    report_count++;
    if (report_count <= 40) $error("[tick %0d] %s", tick, message);
    else if (report_count == 41) $error("further reports suppressed");
  endtask

  // settings, as last written
  longint tps;
  bit osc_mode;
  int min_high;
  int los_slots;
  int w_exp;
  int d_shift;
  y_word_t y_max;
  y_word_t y_bias;
  y_word_t y_bias_pending;
  int kp_mant;
  int kp_shift;
  bit ctrl_en;
  bit gnss_ok;
  bit jam_en;
  bit hold_en;
  bit learn_en;
  longint delay_units;

  // models
  longint unsigned plant_seed;
  kfl_gnss_plant plant;
  kfl_gnss_edge_model tod;
  kfl_gnss_learn_model learn;
  kfl_gnss_pin_t pins[$];
  kfl_gnss_qerr_wr_t due[$];

  // apb
  semaphore bus;

  task automatic reg_write_err(input logic [11:0] addr, input logic [31:0] data, output logic err);
    bus.get(1);
    apb.write(addr, data, 4'hF, err);
    bus.put(1);
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic err;
    reg_write_err(addr, data, err);
    if (err !== 1'b0) fail($sformatf("write of 0x%08h to 0x%03h refused", data, addr));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    logic err;
    bus.get(1);
    apb.read(addr, data, err);
    bus.put(1);
    if (err !== 1'b0) fail($sformatf("read of 0x%03h refused", addr));
  endtask

  // a 40- or 48-bit value, LO first; HI holds the sign extension
  task automatic read_wide(input logic [11:0] addr, input int width, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(addr, low);
    reg_read(addr + 12'h4, high);
    value = {high, low};
    if (value != ((value <<< (64 - width)) >>> (64 - width))) begin
      fail($sformatf("0x%03h reads 0x%016h, not sign-extended from %0d bits", addr, value, width));
    end
  endtask

  task automatic read_y(input logic [11:0] addr, output y_word_t value);
    longint wide;
    read_wide(addr, 48, wide);
    value = wide[47:0];
    if (wide[63:48] != {16{wide[47]}}) fail($sformatf("0x%03h: upper bits 0x%04h", addr, wide[63:48]));
  endtask

  task automatic write_ctrl();
    logic [31:0] value;
    value = '0;
    value[CtrlEn] = ctrl_en;
    value[CtrlSteer] = osc_mode;
    value[CtrlGnssOk] = gnss_ok;
    value[CtrlJamEn] = jam_en;
    value[CtrlHoldEn] = hold_en;
    value[CtrlLearnEn] = learn_en;
    reg_write(RegCtrl, value);
  endtask

  task automatic write_word(input logic [11:0] addr, input y_word_t value);
    reg_write(addr, value[31:0]);
    reg_write(addr + 12'h4, 32'(signed'(value[47:32])));
  endtask

  // gain g per pulse at this TPS, as mantissa and shift
  function automatic void gain_for(input real g, output int mant, output int shift);
    real k_eff;
    k_eff = g * 4503599627370496.0 / (real'(tps) * 256.0);
    for (int k = 31; k >= -16; k--) begin
      real scaled;
      scaled = (k >= 0) ? k_eff * real'(longint'(1) << k) : k_eff / real'(longint'(1) << -k);
      if (scaled < 262143.0) begin
        mant = int'(scaled);
        shift = k;
        return;
      end
    end
    mant = 262143;
    shift = -16;
  endfunction

  function automatic logic [31:0] gain_word(int mant, int shift);
    return (mant & 32'h0003_FFFF) | ((shift & 32'h3F) << GainShiftLsb);
  endfunction

  // P or I of a gain, negated after the shift
  function automatic y_word_t gain_term(int mant, int shift, longint e);
    logic signed [127:0] product;
    product = 128'(signed'(longint'(mant))) * 128'(signed'(e));
    product = (shift >= 0) ? product >>> shift : product <<< -shift;
    return sat48(-product);
  endfunction

  function automatic longint clamp_e(longint value);
    if (value > 64'sd8388607) return 64'sd8388607;
    if (value < -64'sd8388608) return -64'sd8388608;
    return value;
  endfunction

  function automatic real abs_real(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic y_word_t y_of(real frac);
    return y_word_t'(longint'(frac * 4503599627370496.0));
  endfunction

  // monitor of the ports and the models, every edge
  event_t events[$];
  bit monitor_on;
  bit anchored;
  bit edge_due;
  pps_edge_t edge_expected;
  logic pps_prev;
  logic pps_in_prev;
  longint detect_edge;
  longint qual_tick;
  longint pending_te;
  int edges_checked;
  int edge_errors;
  int edges_divisor_differ;
  longint last_close_slot;
  longint early_loads;

  // true time error of the time scale at the current edge, in ticks, unwrapped
  function automatic real true_te(longint n);
    real reading;
    real gnss;
    reading = real'(tod.sec * tps) + tod.position();
    gnss = plant.true_time(real'(n)) - plant.rx.phase - plant.rx.delay;
    return reading - gnss;
  endfunction

  initial forever begin
    bit edge_seen;
    pps_edge_t edge_out;
    bit close_seen;
    slot_close_t close_out;
    logic pps_in;
    @(posedge clk);
    if (monitor_on && rst_n === 1'b1) begin
      // 1PPS of the tick that ends here
      if (!anchored) begin
        if (pps === 1'b1 && pps_prev !== 1'b1) begin
          tod.anchor(tick - 1, 1);
          anchored = 1'b1;
          if (pps_fine !== 4'd15) fail($sformatf("first 1PPS fine code %0d, expected 15", pps_fine));
          if (early_loads != 0) fail("a non-zero increment was loaded before the first 1PPS");
          edges_checked++;
        end
      end else begin
        if (pps === 1'b1 && pps_prev !== 1'b1) begin
          if (!edge_due) begin
            edge_errors++;
            fail($sformatf("1PPS rose in tick %0d, the model has no edge there", tick - 1));
          end else if (int'(pps_fine) != edge_expected.fine) begin
            edge_errors++;
            fail($sformatf("1PPS in tick %0d fine code %0d, model %0d", tick - 1, pps_fine, edge_expected.fine));
          end
          edges_checked++;
          if (edge_expected.fine != edge_expected.fine_divided) edges_divisor_differ++;
        end else if (edge_due) begin
          edge_errors++;
          fail($sformatf("model 1PPS edge in tick %0d (fine %0d) missing", tick - 1, edge_expected.fine));
        end
      end
      pps_prev = pps;
      if (irq !== 1'b0) fail("irq_o high with IRQ_EN at 0");

      // a word loaded in the tick that ends here
      if (freq_load === 1'b1) begin
        if (anchored) tod.load(tick - 1, freq_word);
        else if (!osc_mode && freq_word !== '0) early_loads++;
        events.push_back('{kind: EvLoad, tick: tick - 1, te: 0, slot: 0, word: freq_word});
        plant.load(tick, freq_word);
      end

      // update of this edge
      edge_due = 1'b0;
      if (anchored) begin
        tod.advance(edge_seen, edge_out, close_seen, close_out);
        if (tod.n != tick) fail($sformatf("edge model at %0d, clock edge %0d", tod.n, tick));
        edge_due = edge_seen;
        edge_expected = edge_out;
        if (close_seen) begin
          last_close_slot = close_out.slot;
          events.push_back('{kind: EvClose, tick: tick, te: 0, slot: close_out.slot, word: '0});
        end
        if (detect_edge == tick) pending_te = tod.te_now(LatencyUnits);
        if (qual_tick == tick) begin
          events.push_back('{kind: EvPulse, tick: qual_tick, te: pending_te, slot: last_close_slot + 1, word: '0});
        end
        if (tod.replay_errors != 0) begin
          fail($sformatf("%0d edge model events changed by a late jam", tod.replay_errors));
          tod.replay_errors = 0;
        end
      end

      // input as the synchronizer samples it here; the pulse routine of a
      // pulse sampled here is triggered in its qualification tick
      pps_in = gnss_pps;
      if (pps_in === 1'b1 && pps_in_prev !== 1'b1) begin
        detect_edge = tick + 1;
        qual_tick = tick + ((min_high == 0) ? 64'sd1 : longint'(min_high));
      end
      pps_in_prev = pps_in;
    end

    // receiver pin changes inside the tick that begins here
    if (plant != null) begin
      plant.clock_edge(tick, pins, due);
      foreach (pins[index]) begin
        automatic kfl_gnss_pin_t pin = pins[index];
        fork
          begin
            // a change right at the edge comes with a zero delay
            // verilator lint_off ZERODLY
            #(longint'(pin.delay_ps));
            // verilator lint_on ZERODLY
            gnss_pps = pin.level;
          end
        join_none
      end
    end
  end

  // routine watcher: pairs every load with its pulse or close, reads the
  // results back and runs the learning model
  typedef struct {
    routine_e kind;
    longint tick;
    y_word_t word;
    longint te;
    longint slot;
    logic [31:0] status;
    longint te_c;
    y_word_t integ;
    y_word_t a;
    y_word_t d;
    int win_count;
  } record_t;

  record_t records[$];
  event routine_done;
  int routines;
  event_t requests[$];

  // servo state as last read back, and at each close
  logic [31:0] status;
  logic [31:0] close_status;
  logic [31:0] close_statuses[longint];
  y_word_t cur_y;
  y_word_t cur_i;
  int jams;
  int empty_run;
  bit los_now;
  bit hold_model;
  bit slot_filled[longint];

  // holdover recursion from the a and d read back
  bit rb_valid;
  p_word_t rb_p;
  y_word_t rb_d;
  int hold_closes;
  int hold_errors;
  int learn_errors;
  int windows_seen;
  int windows_learned;
  int cuts_checked;

  function automatic kfl_gnss_mode_e mode_of(logic [1:0] value);
    return kfl_gnss_mode_e'(value);
  endfunction

  task automatic handle_pulse(event_t load, event_t request);
    record_t rec;
    logic [31:0] raw;
    longint value;
    rec.kind = RtPulse;
    rec.tick = load.tick;
    rec.word = load.word;
    rec.te = request.te;
    rec.slot = request.slot;
    slot_filled[request.slot] = 1'b1;
    los_now = 1'b0;
    reg_read(RegIrqRaw, raw);
    read_wide(RegTecLo, 40, value);
    rec.te_c = value;
    if (raw[IrqJam]) begin
      longint step;
      step = -((rec.te_c + 8) >>> 4);
      if (step >= tps * 8) step = tps * 8 - 1;
      if (step <= -tps * 8) step = -tps * 8 + 1;
      tod.step_late(load.tick, step);
      reg_write(RegIrqRaw, 32'd1 << IrqJam);
      jams++;
      if (verbose) $display("jam of %0d sixteenths in tick %0d", step, load.tick);
    end
    if (rec.te_c != request.te - delay_units) begin
      fail($sformatf("pulse of slot %0d: te_c %0d, model te %0d less DELAY %0d", request.slot, rec.te_c,
                     request.te, delay_units));
    end
    read_y(RegILo, rec.integ);
    reg_read(RegStatus, rec.status);
    status = rec.status;
    cur_i = rec.integ;
    cur_y = load.word;
    if (verbose) begin
      $display("pulse slot %0d load tick %0d (%0t ps): te_c %0.2f ticks, y 0x%012h, i 0x%012h, STATUS 0x%04h", rec.slot,
               rec.tick, $time, real'(rec.te_c) / 256.0, rec.word, rec.integ, rec.status[15:0]);
    end
    records.push_back(rec);
  endtask

  task automatic handle_close(event_t load, event_t request);
    record_t rec;
    kfl_gnss_mode_e mode_used;
    bit locked;
    bit running;
    bit filled;
    y_word_t expected;
    logic [31:0] count;
    rec.kind = RtClose;
    rec.tick = load.tick;
    rec.word = load.word;
    rec.slot = request.slot;

    // loss of signal from the run of empty slots
    filled = slot_filled.exists(request.slot);
    if (filled) slot_filled.delete(request.slot);
    empty_run = filled ? 0 : empty_run + 1;
    if (empty_run >= los_slots) los_now = 1'b1;

    // The mode is read at the close, because an outlier run can change it
    // without a routine. LOS rises in the close tick, and the routine of that
    // close already runs in HOLDOVER.
    if (close_statuses.exists(request.slot)) begin
      mode_used = mode_of(close_statuses[request.slot][1:0]);
      locked = close_statuses[request.slot][StatLocked];
      close_statuses.delete(request.slot);
    end else begin
      fail($sformatf("no status read at the close of slot %0d", request.slot));
      mode_used = mode_of(status[1:0]);
      locked = status[StatLocked];
    end
    if (mode_used == GM_TRACK && locked && hold_en && (los_now || !gnss_ok)) mode_used = GM_HOLDOVER;
    if (mode_used == GM_HOLDOVER && !hold_model) learn.enter_holdover(cur_i);
    hold_model = mode_used == GM_HOLDOVER;
    running = mode_used == GM_TRACK && locked && learn_en && !los_now && gnss_ok;

    expected = (mode_used == GM_OFF) ? y_bias : cur_y;
    if (mode_used == GM_OFF) begin
      learn.cut();
    end else begin
      learn.close(running, cur_i);
      if (learn.window_end) windows_seen++;
      if (learn.slope_done) windows_learned++;
      if (mode_used == GM_HOLDOVER) begin
        expected = learn.hold_y();
        cur_i = expected;
      end
    end
    if (load.word !== expected) begin
      learn_errors++;
      fail($sformatf("close of slot %0d (mode %0d): y 0x%012h, model 0x%012h", request.slot, mode_used,
                     load.word, expected));
    end

    // the same prediction from the values read back
    if (mode_used != GM_OFF && rb_valid && !learn.window_end) begin
      rb_p = sat64(128'(rb_p) + 128'(rb_d));
    end
    if (mode_used == GM_HOLDOVER && rb_valid) begin
      y_word_t from_readback;
      from_readback = sat_ymax((128'(rb_p) + 128'(1 << 15)) >>> 16, y_max);
      hold_closes++;
      if (load.word !== from_readback) begin
        hold_errors++;
        fail($sformatf("holdover close of slot %0d: y 0x%012h, p recursion from a and d read back 0x%012h",
                       request.slot, load.word, from_readback));
      end
    end
    cur_y = load.word;

    reg_read(RegStatus, rec.status);
    status = rec.status;
    read_y(RegALo, rec.a);
    read_y(RegDLo, rec.d);
    reg_read(RegWinCount, count);
    rec.win_count = int'(count);
    if (learn.window_end) begin
      rb_valid = 1'b1;
      rb_d = rec.d;
      rb_p = sat64((128'(rec.a) <<< 16) + (128'(rec.d) <<< (w_exp - 1)));
    end

    if (rec.a !== learn.a || rec.d !== learn.d || rec.win_count != learn.win_count) begin
      learn_errors++;
      fail($sformatf("close of slot %0d: a 0x%012h d 0x%012h windows %0d, model a 0x%012h d 0x%012h windows %0d",
                     request.slot, rec.a, rec.d, rec.win_count, learn.a, learn.d, learn.win_count));
      learn.a = rec.a;
      learn.d = rec.d;
      learn.win_count = rec.win_count;
    end
    if (rec.status[StatLearned] !== learn.learned) begin
      learn_errors++;
      fail($sformatf("close of slot %0d: LEARNED %0b, model %0b", request.slot, rec.status[StatLearned],
                     learn.learned));
    end
    if (mode_used != GM_OFF && (rec.status[StatPSat] !== learn.p_sat || rec.status[StatDSat] !== learn.d_sat)) begin
      learn_errors++;
      fail($sformatf("close of slot %0d: P_SAT D_SAT %0b%0b, model %0b%0b", request.slot, rec.status[StatPSat],
                     rec.status[StatDSat], learn.p_sat, learn.d_sat));
    end
    if (rec.status[StatReserved] !== 1'b0) begin
      fail($sformatf("close of slot %0d: reserved STATUS bit %0d reads %b", request.slot, StatReserved,
                     rec.status[StatReserved]));
    end
    if (learn.sum_overflow) begin
      learn_errors++;
      fail($sformatf("close of slot %0d: the model's window sum left 64 bits", request.slot));
      learn.sum_overflow = 1'b0;
    end
    if (rec.status[StatLos] !== los_now) begin
      fail($sformatf("close of slot %0d: LOS %0b, expected %0b after %0d empty slots", request.slot,
                     rec.status[StatLos], los_now, empty_run));
    end
    if (verbose) begin
      $display("close slot %0d load tick %0d: mode %0d running %0b, y 0x%012h, a 0x%012h, d 0x%012h, windows %0d, STATUS 0x%04h",
               rec.slot, rec.tick, mode_used, running, rec.word, rec.a, rec.d, rec.win_count, rec.status[15:0]);
    end
    records.push_back(rec);
  endtask

  initial begin
    forever begin
      event_t ev;
      wait (events.size() > 0);
      ev = events.pop_front();
      if (ev.kind != EvLoad) begin
        requests.push_back(ev);
        if (ev.kind == EvClose) begin
          reg_read(RegStatus, close_status);
          close_statuses[ev.slot] = close_status;
        end
        continue;
      end
      begin
        int pick;
        pick = -1;
        foreach (requests[index]) begin
          if (requests[index].tick < ev.tick && ev.tick - requests[index].tick <= RoutineTicks) begin
            pick = index;
            break;
          end
        end
        if (pick < 0) begin
          record_t rec;
          rec.kind = RtOther;
          rec.tick = ev.tick;
          rec.word = ev.word;
          cur_y = ev.word;
          records.push_back(rec);
        end else begin
          event_t request;
          request = requests[pick];
          for (int index = 0; index < pick; index++) begin
            if (requests[index].kind == EvClose) fail($sformatf("close in tick %0d had no load", requests[index].tick));
          end
          // pop rather than slice, because Verilator returns one entry for an empty q[1:$]
          for (int index = 0; index <= pick; index++) void'(requests.pop_front());
          if (request.kind == EvPulse) handle_pulse(ev, request);
          else handle_close(ev, request);
        end
      end
      while (requests.size() > 0 && ev.tick - requests[0].tick > RoutineTicks) begin
        if (requests[0].kind == EvClose) fail($sformatf("close in tick %0d had no load", requests[0].tick));
        void'(requests.pop_front());
      end
      routines++;
      ->routine_done;
    end
  end

  // watchdog
  initial begin
    wait (cycle_budget > 0 && tick > cycle_budget);
    $fatal(1, "watchdog: %s ran past its budget of %0d cycles", test_name, cycle_budget);
  end

  // setup
  // settings for a test; the servo stays off until start_servo
  task automatic configure(longint tps_value, bit osc, real offset, real aging, real phase_ticks);
    real compress;
    real f0;
    tps = tps_value;
    osc_mode = osc;
    compress = RealTps / real'(tps);
    plant = new(plant_seed, real'(tps));
    plant.osc.set_offset(offset / compress);
    plant.osc.set_aging(aging / compress);
    plant.osc.set_steer(osc, osc ? 64.0 : 0.0);
    plant.sw.enabled = 1'b0;
    plant.rx.phase = phase_ticks;
    plant.rx.width = 64.0;
    plant.rx.saw_on = 1'b0;
    // the constructor gets !osc unmasked in the Verilator build, so the mode is set after it
    tod = new(tps, 1'b1);
    tod.digital = !osc;
    f0 = offset;
    y_bias = osc ? y_of(-f0) : y_of(1.0 / (1.0 + f0) - 1.0);
    y_bias_pending = y_bias;
    y_bias = '0;

    reg_write(RegTps, 32'(tps));
    reg_write(RegPpsWidth, 32'(tps / 8));
    min_high = 4;
    reg_write(RegPulseCfg, (los_slots << LosSlotsLsb) | min_high);
    reg_write(RegDelay, 32'(delay_units));
    reg_write(RegYMaxLo, y_max[31:0]);
    reg_write(RegYMaxHi, {17'b0, y_max[46:32]});
    reg_write(RegLearn, (d_shift << DShiftLsb) | w_exp);
    learn = new(w_exp, d_shift, y_max);
    write_ctrl();
  endtask

  task automatic set_loop(real gp, real gi, real gf);
    int mant;
    int shift;
    gain_for(gp, mant, shift);
    kp_mant = mant;
    kp_shift = shift;
    reg_write(RegKp, gain_word(mant, shift));
    gain_for(gi, mant, shift);
    reg_write(RegKi, gain_word(mant, shift));
    gain_for(gf, mant, shift);
    reg_write(RegKf, gain_word(mant, shift));
  endtask

  task automatic set_thresholds(real lock_ticks, real unlock_ticks, int lock_cnt, int unlock_cnt,
                                int outlier_cnt, int reacq_cnt, real freq_ticks, int freq_cnt,
                                real jam_ticks, real win_ticks);
    reg_write(RegLockThr, 32'(longint'(lock_ticks * 256.0)));
    reg_write(RegUnlockThr, 32'(longint'(unlock_ticks * 256.0)));
    reg_write(RegCounts, (reacq_cnt << ReacqCntLsb) | (outlier_cnt << OutlierCntLsb) | (unlock_cnt << UnlockCntLsb) |
              lock_cnt);
    reg_write(RegFreq, (freq_cnt << FreqCntLsb) | 32'(longint'(freq_ticks * 256.0)));
    reg_write(RegJamThr, 32'(longint'(jam_ticks * 256.0)));
    reg_write(RegWin, 32'(longint'(win_ticks * 256.0)));
  endtask

  // Pulses start after the model's anchor, and a software step then puts the
  // time scale onto the receiver's second before EN, because the increment
  // counts only from the first close after Y_BIAS.
  task automatic start_servo();
    longint step;
    logic err;
    wait (anchored);
    y_bias = y_bias_pending;
    write_word(RegYBiasLo, y_bias);
    plant.start(1);
    wait_pulses(2);
    step = -((records[$].te_c + 8) >>> 4);
    reg_write(RegStepTicks, 32'(step >>> 4));
    reg_write(RegStepFine, 32'(step & 15));
    reg_write_err(RegCmd, 32'd1 << CmdTodStep, err);
    if (err !== 1'b0) fail("TOD_STEP refused while off");
    tod.step_late(tick, step);
    wait_pulses(1);
    if (records[$].te_c > 512 || records[$].te_c < -512) begin
      fail($sformatf("te_c %0.2f ticks after the start step", real'(records[$].te_c) / 256.0));
    end
    ctrl_en = 1'b1;
    write_ctrl();
  endtask

  task automatic read_status();
    reg_read(RegStatus, status);
  endtask

  task automatic wait_closes(int count);
    int seen;
    seen = 0;
    while (seen < count) begin
      @(routine_done);
      if (records.size() > 0 && records[$].kind == RtClose) seen++;
    end
  endtask

  task automatic wait_pulses(int count);
    int seen;
    seen = 0;
    while (seen < count) begin
      @(routine_done);
      if (records.size() > 0 && records[$].kind == RtPulse) seen++;
    end
  endtask

  task automatic wait_mode(kfl_gnss_mode_e mode, int max_routines);
    int seen;
    seen = 0;
    while (mode_of(status[1:0]) != mode) begin
      @(routine_done);
      seen++;
      if (seen > max_routines) begin
        fail($sformatf("mode %0d not reached within %0d routines, STATUS 0x%08h", mode, max_routines, status));
        return;
      end
    end
  endtask

  task automatic wait_locked(int max_routines);
    int seen;
    seen = 0;
    while (!(status[StatLocked] && mode_of(status[1:0]) == GM_TRACK)) begin
      @(routine_done);
      seen++;
      if (seen > max_routines) begin
        fail($sformatf("no lock within %0d routines, STATUS 0x%08h", max_routines, status));
        return;
      end
    end
  endtask

  // true second of the receiver that falls in the next local second
  function automatic int next_second();
    return int'($floor(plant.true_time(real'(tick)) / real'(tps))) + 1;
  endfunction

  function automatic void gap(int first, int count);
    for (int k = first; k < first + count; k++) plant.rx.gap[k] = 1'b1;
  endfunction

  // learned drift that the oscillator's aging asks for, in 2^-16 y LSB per slot
  function automatic real drift_expected();
    real f;
    real per_second;
    f = plant.osc.freq(real'(tick), plant.true_time(real'(tick)));
    per_second = plant.osc.compress * plant.osc.aging;
    if (osc_mode) return -per_second * 4503599627370496.0 * 65536.0;
    return -per_second / ((1.0 + f) * (1.0 + f)) * 4503599627370496.0 * 65536.0;
  endfunction

  task automatic defaults();
    los_slots = 3;
    w_exp = 3;
    d_shift = 2;
    y_max = YFull;
    delay_units = 0;
    ctrl_en = 1'b0;
    gnss_ok = 1'b1;
    jam_en = 1'b0;
    hold_en = 1'b1;
    learn_en = 1'b1;
  endtask

  // holdover learning acceptance
  task automatic test_hold_learn(int windows, int hold_slots, bit osc);
    real aging;
    real te_entry;
    real te_end;
    real aging_error;
    real drift;
    real drift_model;
    real drift_share;
    longint value;
    int entry_second;
    aging = 3.0e-7;
    w_exp = 3;
    d_shift = 3;
    learn_en = 1'b0;
    configure(4096, osc, 1.0e-3, aging, 5.0);
    set_loop(0.07, 0.0025, 0.5);
    set_thresholds(16.0, 128.0, 4, 8, 8, 3, 4.0, 2, 64.0, 256.0);
    start_servo();
    wait_locked(200);

    // Learning is enabled 100 slots after lock, when the loop follows the
    // aging ramp; slopes taken during the lock transient bias d low.
    wait_closes(100);
    learn_en = 1'b1;
    write_ctrl();
    while (windows_seen < windows) @(routine_done);

    drift = real'(longint'(rb_d));
    drift_model = drift_expected();
    drift_share = (drift - drift_model) / drift_model;
    $display("METRIC %s_windows=%0d learned_slopes=%0d drift=%0.4e model_drift=%0.4e drift_error=%0.4f", metric_name,
             windows_seen, windows_learned, drift, drift_model, drift_share);
    if (windows_seen < 8) fail($sformatf("only %0d windows learned", windows_seen));
    if (drift_share > 0.05 || drift_share < -0.05) begin
      fail($sformatf("learned drift %0.4e off the aging's %0.4e by %0.2f%%", drift, drift_model, 100.0 * drift_share));
    end

    // GNSS gone
    entry_second = next_second() + 2;
    gap(entry_second, hold_slots + los_slots + 2);
    wait_mode(GM_HOLDOVER, 4 * los_slots + 8);
    te_entry = true_te(tick);
    hold_closes = 0;
    while (hold_closes < hold_slots) @(routine_done);
    te_end = true_te(tick);
    aging_error = 0.5 * aging * real'(hold_slots) * real'(hold_slots) * real'(tps);
    $display("METRIC %s_slots=%0d te_entry_ticks=%0.2f te_end_ticks=%0.2f aging_alone_ticks=%0.1f share=%0.4f hold_y_checked=%0d hold_y_errors=%0d",
             metric_name, hold_slots, te_entry, te_end, aging_error, (te_end - te_entry) / aging_error, hold_closes, hold_errors);
    if (abs_real(te_end - te_entry) > 0.1 * aging_error) begin
      fail($sformatf("holdover time error %0.1f ticks after %0d slots, over 10%% of the aging's %0.1f", te_end - te_entry,
                     hold_slots, aging_error));
    end
    if (hold_closes < hold_slots || hold_errors != 0) fail("holdover y did not follow the prediction at every slot");

    // the pulse that returns is measured against the same time error
    wait_pulses(1);
    read_wide(RegTeLo, 40, value);
    $display("METRIC %s_return_te_ticks=%0.2f true_te_ticks=%0.2f", metric_name, real'(value) / 256.0, true_te(tick));
  endtask

  // holdover entry and exit, by LOS and by GNSS_OK, with every 1PPS edge checked
  task automatic test_hold_edges(bit osc);
    int first_count;
    int entry_second;
    w_exp = 2;
    configure(4096, osc, -0.016, 1.0e-7, 5.0);
    plant.rx.noise_ps = 2000.0;
    set_loop(0.07, 0.0025, 0.5);
    set_thresholds(16.0, 128.0, 4, 8, 8, 3, 4.0, 2, 64.0, 256.0);
    start_servo();
    wait_locked(200);
    while (windows_learned < 2) @(routine_done);
    first_count = edges_checked;

    entry_second = next_second() + 2;
    gap(entry_second, los_slots + 6);
    wait_mode(GM_HOLDOVER, 4 * los_slots + 8);
    wait_mode(GM_TRACK, 40);
    if (!status[StatLocked]) fail("lock lost across holdover by LOS");
    wait_pulses(6);

    gnss_ok = 1'b0;
    write_ctrl();
    wait_closes(1);
    read_status();
    if (mode_of(status[1:0]) != GM_HOLDOVER) fail($sformatf("no HOLDOVER after GNSS_OK fell, STATUS 0x%08h", status));
    wait_closes(5);
    gnss_ok = 1'b1;
    write_ctrl();
    wait_mode(GM_TRACK, 40);
    wait_pulses(6);
    $display("METRIC hold_edges_%s edges_across=%0d hold_y_checked=%0d", osc ? "osc" : "digital",
             edges_checked - first_count, hold_closes);
    if (edges_checked - first_count < 20) fail("too few 1PPS edges across holdover");
    if (!osc && edges_divisor_differ == 0) fail("no 1PPS edge where the 1 + y divisor changes the fine code");
    if (hold_closes < 8) fail("too few holdover closes checked");
  endtask

  // holdover exit far off at TPS 2^17, where the clamp engages
  task automatic test_hold_clamp(bit jam);
    int returning;
    int first_jams;
    int clamped;
    int after;
    int slew_errors;
    int word_errors;
    longint te_prev;
    y_word_t i_exit;
    y_word_t y_prev;
    longint te_min;
    real slew_sum;
    real slew_expected;
    int slews;
    bit prev_clamped;
    y_word_t rec_exit_word;
    record_t rec;
    los_slots = 2;
    learn_en = 1'b0;
    jam_en = jam;
    configure(131072, 1'b0, 1.0e-4, 0.0, 5.0);
    set_loop(0.07, 0.0025, 0.5);
    set_thresholds(16.0, 128.0, 3, 4, 8, 2, 4.0, 2, 64.0, 4096.0);
    start_servo();
    wait_locked(100);
    first_jams = jams;

    returning = next_second() + 2 + los_slots + 2;
    gap(returning - los_slots - 2, los_slots + 2);
    plant.rx.jump_at[returning] = 60000.0;
    wait_mode(GM_HOLDOVER, 4 * los_slots + 8);
    wait_mode(GM_TRACK, 40);
    rec = records[$];
    i_exit = rec.integ;
    if (rec.word !== cur_y) fail("y stepped at the holdover exit");
    te_prev = rec.te_c;
    y_prev = rec.word;
    rec_exit_word = rec.word;
    prev_clamped = rec.te_c > 64'sd8388607 || rec.te_c < -64'sd8388608;
    slews = 0;
    clamped = 0;
    after = 0;
    slew_errors = 0;
    word_errors = 0;
    te_min = rec.te_c;
    slew_sum = 0.0;
    $display("METRIC hold_clamp_exit_te_ticks=%0.1f jams_at_exit=%0d", real'(rec.te_c) / 256.0, jams - first_jams);

    while (after < 30) begin
      wait_pulses(1);
      rec = records[$];
      if (rec.te_c < te_min) te_min = rec.te_c;
      if (!jam && prev_clamped) begin
        // the word loaded after the previous clamped pulse set this slew
        real y_needed;
        real slew;
        y_needed = 1.0 / (1.0 + plant.osc.freq(real'(tick), plant.true_time(real'(tick)))) - 1.0;
        slew = real'(rec.te_c - te_prev);
        slew_expected = (real'(longint'(y_prev)) / 4503599627370496.0 - y_needed) * real'(tps) * 256.0;
        if (abs_real(slew - slew_expected) > 384.0) begin
          slew_errors++;
          fail($sformatf("slew %0.1f units a pulse, the clamped word gives %0.1f", slew, slew_expected));
        end
        if (prev_clamped && y_prev != rec_exit_word) begin
          slew_sum += slew;
          slews++;
        end
      end
      if (rec.te_c > 64'sd8388607 || rec.te_c < -64'sd8388608) begin
        y_word_t expected;
        clamped++;
        expected = sat_ymax(128'(i_exit) + 128'(gain_term(kp_mant, kp_shift, clamp_e(rec.te_c))), y_max);
        if (rec.word !== expected || rec.integ !== i_exit || !rec.status[StatClamp]) begin
          word_errors++;
          fail($sformatf("clamped pulse: y 0x%012h i 0x%012h CLAMP %0b, expected y 0x%012h i 0x%012h CLAMP 1",
                         rec.word, rec.integ, rec.status[StatClamp], expected, i_exit));
        end
      end else begin
        after++;
      end
      prev_clamped = rec.te_c > 64'sd8388607 || rec.te_c < -64'sd8388608;
      te_prev = rec.te_c;
      y_prev = rec.word;
    end
    $display("METRIC hold_clamp_%s clamped_pulses=%0d mean_slew_ticks=%0.1f kp_clamp_ticks=%0.1f min_te_ticks=%0.1f jams=%0d",
             jam ? "jam" : "slew", clamped, (slews > 0) ? slew_sum / real'(slews) / 256.0 : 0.0,
             real'(longint'(gain_term(kp_mant, kp_shift, 64'sd8388607))) / 4503599627370496.0 * real'(tps),
             real'(te_min) / 256.0, jams - first_jams);
    if (te_min < -64'sd8388608) fail($sformatf("te overshot past the far clamp to %0.1f ticks", real'(te_min) / 256.0));
    if (jam) begin
      if (jams - first_jams != 1) fail($sformatf("%0d jams at the far exit, expected exactly one", jams - first_jams));
      if (clamped != 0) fail("te clamped after the exit jam");
    end else begin
      if (jams != first_jams) fail("a jam with JAM_EN clear");
      if (clamped < 5) fail($sformatf("only %0d clamped pulses", clamped));
    end
  endtask

  // i and y against Y_MAX in ACQUIRE, with the frequency error reversing
  task automatic test_hold_sat_iy();
    int kf_mant;
    int kf_shift;
    longint freq_thr;
    longint te_prev;
    bit have_prev;
    y_word_t integ;
    int at_high;
    int at_low;
    int left_high;
    record_t rec;
    int reverse_second;
    bit i_sat;
    learn_en = 1'b0;
    y_max = 48'sh0000_0100_0000_0000;
    configure(4096, 1'b0, -4.0e-4, 0.0, 5.0);
    y_bias_pending = '0;
    set_loop(0.07, 0.0025, 0.25);
    gain_for(0.25, kf_mant, kf_shift);
    freq_thr = 26;
    set_thresholds(16.0, 128.0, 4, 8, 8, 3, real'(freq_thr) / 256.0, 4, 64.0, 256.0);
    start_servo();
    integ = y_bias;
    i_sat = 1'b0;
    have_prev = 1'b0;
    at_high = 0;
    at_low = 0;
    left_high = 0;
    reverse_second = -1;
    for (int pulse = 0; pulse < 60; pulse++) begin
      wait_pulses(1);
      rec = records[$];
      if (mode_of(rec.status[1:0]) != GM_ACQUIRE) fail($sformatf("mode %0d, ACQUIRE expected", mode_of(rec.status[1:0])));
      if (have_prev) begin
        longint step;
        step = rec.te_c - te_prev;
        if (step > freq_thr || step < -freq_thr) begin
          logic signed [127:0] next_i;
          next_i = 128'(integ) + 128'(gain_term(kf_mant, kf_shift, clamp_e(step)));
          i_sat = next_i > 128'(y_max) || next_i < -128'(y_max);
          integ = sat_ymax(next_i, y_max);
        end
      end
      te_prev = rec.te_c;
      have_prev = 1'b1;
      if (rec.integ !== integ || rec.word !== integ) begin
        fail($sformatf("ACQUIRE pulse %0d: i 0x%012h y 0x%012h, expected 0x%012h", pulse, rec.integ, rec.word, integ));
        integ = rec.integ;
      end
      // I_SAT tells whether the last write of i clipped, and the write y = i clears Y_SAT
      if (rec.status[StatISat] !== i_sat || rec.status[StatYSat] !== 1'b0) begin
        fail($sformatf("ACQUIRE pulse %0d: I_SAT %0b Y_SAT %0b, expected %0b 0", pulse, rec.status[StatISat],
                       rec.status[StatYSat], i_sat));
      end
      if (rec.integ == y_max) at_high++;
      if (rec.integ == -y_max) at_low++;
      if (reverse_second > 0 && at_high > 0 && rec.integ != y_max && at_low == 0) left_high++;
      if (pulse == 20) begin
        reverse_second = next_second() + 2;
        plant.osc.temp_step(8.0e-4 / plant.osc.compress, real'(reverse_second));
      end
    end
    $display("METRIC hold_sat_iy pulses_at_high=%0d pulses_leaving=%0d pulses_at_low=%0d", at_high, left_high, at_low);
    if (at_high < 5) fail("i never held at +Y_MAX");
    if (left_high < 1) fail("i did not leave +Y_MAX when the error reversed");
    if (at_low < 5) fail("i never held at -Y_MAX after the reversal");
  endtask

  // d and p at their limits, and a and d written by software
  task automatic test_hold_sat_dp();
    logic err;
    logic [31:0] data;
    int d_low;
    int d_left;
    int p_high;
    int y_high;
    int p_left;
    record_t rec;
    real shift_at;
    y_word_t y_limit;
    w_exp = 2;
    d_shift = 1;
    configure(4096, 1'b0, 1.0e-4, 3.0e-6, 5.0);
    set_loop(0.07, 0.0025, 0.5);
    set_thresholds(16.0, 128.0, 4, 8, 8, 3, 4.0, 2, 64.0, 256.0);
    start_servo();
    wait_locked(200);

    // aging beyond the drift word: d rests at its negative limit
    d_low = 0;
    while (d_low < 3) begin
      wait_closes(1);
      rec = records[$];
      if (learn.window_end && rec.d == -48'sh8000_0000_0000) d_low++;
      if (learn.window_end && rec.status[StatDSat] !== (rec.d == -48'sh8000_0000_0000 || rec.d == 48'sh7FFF_FFFF_FFFF)) begin
        fail($sformatf("D_SAT %0b with d 0x%012h", rec.status[StatDSat], rec.d));
      end
      if (windows_seen > 40) begin
        fail("d never reached its limit");
        break;
      end
    end

    // the aging reverses without a frequency step
    shift_at = plant.true_time(real'(tick)) / real'(tps);
    plant.osc.set_offset(plant.osc.offset + 2.0 * plant.osc.aging * shift_at);
    plant.osc.set_aging(-plant.osc.aging);
    d_left = 0;
    while (d_left == 0) begin
      wait_closes(1);
      rec = records[$];
      if (learn.window_end && rec.d != -48'sh8000_0000_0000) d_left++;
      if (windows_seen > 80) begin
        fail("d did not leave its limit after the aging reversed");
        break;
      end
    end
    $display("METRIC hold_sat_d windows_at_limit=%0d left_after_windows=%0d d=0x%012h", d_low, windows_seen, rec.d);

    // a and d are refused while learning runs
    read_status();
    if (!status[StatLearning]) fail("learning not running");
    reg_write_err(RegALo, 32'h1234_5678, err);
    if (err !== 1'b1) fail("A_LO write taken while learning runs");
    reg_write_err(RegDHi, 32'h0000_0001, err);
    if (err !== 1'b1) fail("D_HI write taken while learning runs");

    // learning off, a and d loaded near the top
    learn_en = 1'b0;
    wait_closes(1);
    write_ctrl();
    read_status();
    if (status[StatLearning]) fail("learning still running with LEARN_EN clear");
    reg_write(RegDLo, 32'hFFFF_FFFF);
    reg_write(RegDHi, 32'h0000_7FFF);
    learn.write_d(48'sh7FFF_FFFF_FFFF);
    reg_write(RegALo, 32'hFFFF_FFFF);
    reg_write(RegAHi, 32'h0000_7FFF);
    learn.write_a(48'sh7FFF_FFFF_FFFF);
    rb_valid = 1'b1;
    rb_p = learn.p;
    rb_d = learn.d;
    reg_read(RegWinCount, data);
    if (int'(data) != learn.win_count) fail($sformatf("window count %0d after the a write, model %0d", data,
                                                       learn.win_count));

    // holdover on the loaded values
    gnss_ok = 1'b0;
    write_ctrl();
    p_high = 0;
    y_high = 0;
    y_limit = y_max;
    while (p_high < 3) begin
      wait_closes(1);
      rec = records[$];
      if (hold_model && learn.p == 64'sh7FFF_FFFF_FFFF_FFFF) p_high++;
      if (hold_model && rec.word == y_limit) y_high++;
      if (hold_model && (rec.status[StatPSat] !== (learn.p == 64'sh7FFF_FFFF_FFFF_FFFF) || rec.status[StatYSat] !== (rec.word == y_limit))) begin
        fail($sformatf("P_SAT %0b Y_SAT %0b with p 0x%016h y 0x%012h", rec.status[StatPSat], rec.status[StatYSat],
                       learn.p, rec.word));
      end
      if (hold_closes > 10) break;
    end
    if (p_high < 3 || y_high < 3) fail("p and y did not rest at their limits in holdover");

    // d reversed by software in holdover
    reg_write(RegDLo, 32'h0000_0000);
    reg_write(RegDHi, 32'h0000_8000);
    learn.write_d(-48'sh8000_0000_0000);
    rb_d = learn.d;
    p_left = 0;
    repeat (3) begin
      wait_closes(1);
      rec = records[$];
      if (learn.p != 64'sh7FFF_FFFF_FFFF_FFFF && rec.word != y_limit && !rec.status[StatPSat] && !rec.status[StatYSat]) p_left++;
    end
    $display("METRIC hold_sat_p closes_at_limit=%0d closes_after_reverse_off_limit=%0d hold_y_checked=%0d", p_high,
             p_left, hold_closes);
    if (p_left < 3) fail("p and y did not leave their limits when d reversed");
  endtask

  // after a cut the first complete window only sets a, and the next one gives the slope
  task automatic expect_relearn(string cause);
    int windows_before;
    int waited;
    y_word_t d_before;
    waited = 0;
    while (status[StatLearning]) begin
      @(routine_done);
      waited++;
      if (waited > 60) begin
        fail($sformatf("%s: learning never stopped", cause));
        return;
      end
    end
    waited = 0;
    while (!status[StatLearning]) begin
      @(routine_done);
      waited++;
      if (waited > 200) begin
        fail($sformatf("%s: learning never resumed, STATUS 0x%08h", cause, status));
        return;
      end
    end
    windows_before = windows_seen;
    d_before = rb_d;
    while (windows_seen < windows_before + 1) @(routine_done);
    if (learn.slope_done || rb_d !== d_before) begin
      fail($sformatf("%s: the first window after the cut moved d from 0x%012h to 0x%012h", cause, d_before, rb_d));
    end
    while (windows_seen < windows_before + 2) @(routine_done);
    if (!learn.slope_done) fail($sformatf("%s: the second window after the cut gave no slope", cause));
    $display("cut by %s: windows %0d and %0d after it, d 0x%012h", cause, windows_before + 1, windows_before + 2, rb_d);
    cuts_checked++;
  endtask

  task automatic test_hold_cut();
    int first_count;
    w_exp = 2;
    hold_en = 1'b0;
    jam_en = 1'b1;
    configure(4096, 1'b0, 1.0e-4, 2.0e-7, 5.0);
    set_loop(0.07, 0.0025, 0.5);
    set_thresholds(16.0, 128.0, 4, 8, 2, 3, 4.0, 2, 64.0, 256.0);
    start_servo();
    wait_locked(200);
    while (windows_learned < 2) @(routine_done);

    // loss of lock
    wait_closes(2);
    reg_write(RegUnlockThr, 32'd0);
    reg_write(RegCounts, (32'd3 << ReacqCntLsb) | (32'd2 << OutlierCntLsb) | (32'd1 << UnlockCntLsb) | 32'd4);
    while (status[StatLocked]) @(routine_done);
    set_thresholds(16.0, 128.0, 4, 8, 2, 3, 4.0, 2, 64.0, 256.0);
    expect_relearn("loss of lock");

    // LOS without holdover
    gap(next_second() + 2, los_slots + 1);
    expect_relearn("LOS");

    // holdover
    hold_en = 1'b1;
    write_ctrl();
    gap(next_second() + 2, los_slots + 2);
    expect_relearn("holdover");

    // a phase jump, ACQUIRE and a jam
    first_count = jams;
    plant.rx.jump_at[next_second() + 2] = 300.0;
    expect_relearn("jam");
    if (jams != first_count + 1) fail($sformatf("%0d jams after the phase jump, expected one", jams - first_count));

    // disable
    y_bias = cur_y;
    write_word(RegYBiasLo, y_bias);
    wait_closes(1);
    ctrl_en = 1'b0;
    write_ctrl();
    wait_mode(GM_OFF, 8);
    wait_closes(1);
    ctrl_en = 1'b1;
    write_ctrl();
    expect_relearn("disable");
    $display("METRIC hold_cut cuts=%0d windows=%0d slopes=%0d learn_errors=%0d", cuts_checked, windows_seen,
             windows_learned, learn_errors);
    if (cuts_checked != 5) fail($sformatf("%0d of 5 cuts checked", cuts_checked));
  endtask

  task automatic run_test();
    int windows;
    int hold_slots;
    case (test_name)
      "hold_learn": begin
        int steer;
        windows = 16;
        hold_slots = 2000;
        steer = 0;
        void'($value$plusargs("WINDOWS=%d", windows));
        void'($value$plusargs("HOLD_SLOTS=%d", hold_slots));
        void'($value$plusargs("STEER=%d", steer));
        if (steer != 0) metric_name = "hold_learn_osc";
        cycle_budget = (longint'(windows) * 8 + longint'(hold_slots) + 500) * 4096;
        test_hold_learn(windows, hold_slots, steer != 0);
      end
      "hold_edges": begin
        int steer;
        steer = 0;
        void'($value$plusargs("STEER=%d", steer));
        cycle_budget = 200 * 4096;
        test_hold_edges(steer != 0);
      end
      "hold_clamp": begin
        int jam;
        jam = 0;
        void'($value$plusargs("JAM=%d", jam));
        cycle_budget = 90 * 131072;
        test_hold_clamp(jam != 0);
      end
      "hold_sat_iy": begin
        cycle_budget = 100 * 4096;
        test_hold_sat_iy();
      end
      "hold_sat_dp": begin
        cycle_budget = 500 * 4096;
        test_hold_sat_dp();
      end
      "hold_cut": begin
        cycle_budget = 600 * 4096;
        test_hold_cut();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
  endtask

  initial begin
    error_count = 0;
    report_count = 0;
    cycle_budget = 0;
    tick = 0;
    routines = 0;
    jams = 0;
    monitor_on = 1'b0;
    anchored = 1'b0;
    edge_due = 1'b0;
    edges_checked = 0;
    edge_errors = 0;
    edges_divisor_differ = 0;
    last_close_slot = 0;
    early_loads = 0;
    empty_run = 0;
    los_now = 1'b0;
    hold_model = 1'b0;
    rb_valid = 1'b0;
    hold_closes = 0;
    hold_errors = 0;
    learn_errors = 0;
    windows_seen = 0;
    windows_learned = 0;
    cuts_checked = 0;
    status = '0;
    cur_y = '0;
    cur_i = '0;
    gnss_pps = 1'b0;
    pps_prev = 1'b0;
    pps_in_prev = 1'b0;
    detect_edge = -1;
    qual_tick = -1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "hold_learn";
    metric_name = test_name;
    verbose = $test$plusargs("VERBOSE");
    bus = new(1);
    plant_seed = longint'($urandom());
    defaults();

    apb.idle();
    rst_n = 1'b1;
    #100;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk iff apb.pready === 1'b1);
    monitor_on = 1'b1;

    run_test();

    $display("METRIC %s_edges_checked=%0d edges_off_exact_crossing=%0d edge_errors=%0d jams=%0d", metric_name, edges_checked,
             edges_divisor_differ, edge_errors, jams);
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
