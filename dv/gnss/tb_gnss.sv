`timescale 1ps / 1ps

module tb_gnss;

  import kfl_gnss_pkg::*;
  import kfl_gnss_plant_pkg::*;
  import kfl_gnss_model_pkg::*;

  localparam longint PeriodPs = 2353;
  localparam longint FirstEdgePs = PeriodPs / 2 + 1;
  localparam real TickNs = 2.353;

  // clock
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    #(FirstEdgePs);
    forever begin
      clk = 1'b1;
      #(PeriodPs / 2);
      clk = 1'b0;
      #(PeriodPs - PeriodPs / 2);
    end
  end

  // index of the rising edge at the current time, or of the last one
  function automatic longint edge_now();
    longint now;
    now = longint'($time);
    if (now < FirstEdgePs) return -1;
    return (now - FirstEdgePs) / PeriodPs;
  endfunction

  // design
  kfl_apb_if apb (.clk(clk));

  logic irq;
  logic gnss_pps;
  logic pps;
  logic [FineW-1:0] pps_fine;
  logic signed [YW-1:0] freq_word;
  logic freq_load;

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

  // test settings
  string test_name;
  longint cycle_budget;
  int error_count;
  int report_count;
  bit verbose;

  task automatic fail(input string message);
    error_count++;
    report_count++;
    if (report_count <= 40) $error("%s", message);
    else if (report_count == 41) $error("further reports suppressed");
  endtask

  // watchdog
  initial begin
    do @(posedge clk); while (!(cycle_budget > 0 && edge_now() > cycle_budget));
    $fatal(1, "watchdog: %s ran past its budget of %0d cycles", test_name, cycle_budget);
  end

  // apb
  semaphore bus;

  task automatic bus_access(input bit write_access, input logic [11:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata, output logic err);
    bus.get(1);
    apb.transfer(write_access, addr, data, 4'hF, rdata, err);
    bus.put(1);
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic err;
    bus.get(1);
    apb.write(addr, data, 4'hF, err);
    bus.put(1);
    if (err !== 1'b0) fail($sformatf("write of 0x%08h to 0x%03h refused", data, addr));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    logic err;
    bus_access(1'b0, addr, '0, data, err);
    if (err !== 1'b0) fail($sformatf("read of 0x%03h refused", addr));
  endtask

  task automatic read_wide(input logic [11:0] low, input int bits, output longint value);
    logic [31:0] lo;
    logic [31:0] hi;
    reg_read(low, lo);
    reg_read(low + 12'h4, hi);
    value = sign_extend({hi, lo}, bits);
  endtask

  // plant and models
  kfl_gnss_plant plant;
  kfl_gnss_scale scale;
  kfl_gnss_servo servo;
  kfl_gnss_front front;
  kfl_gnss_model_cfg_t cfg;
  longint unsigned plant_seed;
  bit pol;
  bit model_on;
  longint scale_start;

  // routines in the order the design runs them, each ending in one load
  typedef struct {
    bit pulse;
    longint start;
    longint y;
    bit jam;
    longint jam_step;
    longint te;
    longint te_c;
    int mode;
    bit locked;
    int index;
  } routine_t;

  routine_t routines[$];
  routine_t readbacks[$];
  int pulse_loads;
  int close_loads;
  int latency_max;
  int latency_min;
  int model_pulses;
  int model_outliers;
  int model_phase_jumps;
  int model_los_rises;
  int model_unlocks;

  // pulse routines seen at the load, for the tests to read
  typedef struct {
    int index;
    longint load_tick;
    longint te;
    longint te_c;
    longint y;
    int mode;
    bit locked;
  } pulse_rec_t;

  pulse_rec_t pulse_log[$];

  // 1PPS output against GNSS time, in ticks
  real pps_err[$];
  longint pps_tick[$];
  bit pps_seen;

  // receiver pulse in the synchronizer's view
  int high_run;
  bit armed;
  longint detect_edge;
  longint qualify_edge;
  longint te_pending;
  bit te_ready;
  bit pulse_pending;

  // QERR writes due
  kfl_gnss_qerr_wr_t qerr_due[$];

  function automatic longint min_high();
    return (cfg.min_high == 0) ? 64'd1 : longint'(cfg.min_high);
  endfunction

  function automatic bit win_en();
    return servo.mode == ModeTrack || servo.mode == ModeHoldover;
  endfunction

  task automatic push_close();
    routine_t r;
    r.pulse = 1'b0;
    r.start = edge_now();
    r.y = (servo.mode == ModeOff) ? cfg.y_bias : servo.y;
    r.jam = 1'b0;
    r.jam_step = 0;
    r.te = 0;
    r.te_c = 0;
    r.mode = servo.mode;
    r.locked = servo.locked;
    r.index = -1;
    routines.push_back(r);
  endtask

  // the checks and the servo of one qualified pulse
  task automatic qualify(input longint m);
    kfl_gnss_check_e result;
    bit use_qerr;
    longint qerr;
    bit follows;
    result = front.check(te_pending, win_en(), use_qerr, qerr, follows);
    if (verbose) $display("model: pulse at edge %0d te %0d slot %0d check %s", m, te_pending,
                          front.last_closed + 1, result.name());
    case (result)
      PulseAccepted: begin
        kfl_gnss_pulse_result_t res;
        routine_t r;
        res = servo.pulse(te_pending, use_qerr, qerr, follows);
        model_pulses++;
        r.pulse = 1'b1;
        r.start = m;
        r.y = res.y;
        r.jam = res.jam;
        r.jam_step = res.jam_step;
        r.te = res.te;
        r.te_c = res.te_c;
        r.mode = res.mode;
        r.locked = servo.locked;
        r.index = model_pulses;
        routines.push_back(r);
      end
      PulseOutlier: begin
        bit unlock;
        model_outliers++;
        if (servo.outlier(unlock)) model_phase_jumps++;
        if (unlock) model_unlocks++;
      end
      default: ;
    endcase
  endtask

  // everything that happens at rising edge m, in the design's order
  task automatic on_edge(input longint m);
    bit load;
    longint word;
    bit level;
    kfl_gnss_pin_t pins[$];
    kfl_gnss_qerr_wr_t due[$];

    load = (freq_load === 1'b1);
    word = sign_extend(longint'(freq_word), YW);
    if (load && model_on) begin
      routine_t r;
      if (routines.size() == 0) begin
        fail($sformatf("load of y %0d at tick %0d with no routine in the model", word, m - 1));
      end else begin
        r = routines.pop_front();
        if (r.jam) begin
          scale.step(r.jam_step);
          front.jam(r.jam_step);
        end
        if (word != r.y) begin
          fail($sformatf("%s routine %0d (from tick %0d) loaded y %0d, model %0d", r.pulse ? "pulse" : "close",
                         r.index, r.start, word, r.y));
        end
        if (r.pulse) begin
          pulse_rec_t p;
          int latency;
          latency = int'(m - 1 - r.start);
          if (latency > latency_max) latency_max = latency;
          if (latency < latency_min) latency_min = latency;
          pulse_loads++;
          p.index = r.index;
          p.load_tick = m - 1;
          p.te = r.te;
          p.te_c = r.te_c;
          p.y = r.y;
          p.mode = r.mode;
          p.locked = r.locked;
          pulse_log.push_back(p);
          readbacks.push_back(r);
        end else begin
          close_loads++;
        end
      end
    end
    if (load) plant.load(m, freq_word);

    // time scale position X(m)
    if (model_on && m >= scale_start) scale.tick(load, word);

    // slot close
    if (model_on && m >= scale_start && scale.ticks() >= (cfg.tps >>> 1) && scale.sec > front.last_closed) begin
      if (front.close()) model_los_rises++;
      push_close();
    end

    // synchronizer view of the pin
    level = gnss_pps ^ pol;
    if (te_ready && m == detect_edge + 1) begin
      te_pending = te_of(scale.phase(), cfg.tps);
      te_ready = 1'b0;
    end
    if (pulse_pending && m == qualify_edge) begin
      pulse_pending = 1'b0;
      if (model_on) qualify(m);
    end
    if (level === 1'b1) begin
      if (armed) begin
        armed = 1'b0;
        high_run = 0;
        detect_edge = m;
        te_ready = 1'b1;
      end
      if (high_run >= 0) begin
        high_run++;
        if (longint'(high_run) == min_high()) begin
          pulse_pending = 1'b1;
          qualify_edge = m + 1;
          high_run = -1;
        end
      end
    end else begin
      armed = 1'b1;
      high_run = 0;
    end

    // no interrupt is enabled
    if (model_on && m >= scale_start && irq !== 1'b0) fail($sformatf("irq_o %b at edge %0d with IRQ_EN 0", irq, m));

    // receiver and software
    plant.clock_edge(m, pins, due);
    foreach (pins[i]) drive_pin(pins[i]);
    foreach (due[i]) qerr_due.push_back(due[i]);

    // 1PPS output, delayed by its fine code less the fixed 15/16 tick
    if (pps === 1'b1 && !pps_seen && model_on) begin
      real at;
      real tau;
      real err;
      at = real'(m - 1) + (real'(pps_fine) - 15.0) / 16.0;
      tau = plant.true_time(at) - plant.rx.phase;
      err = tau - plant.tps * $floor(tau / plant.tps + 0.5);
      pps_err.push_back(err);
      pps_tick.push_back(m - 1);
    end
    pps_seen = (pps === 1'b1);
  endtask

  // pin changes land strictly between clock edges
  task automatic drive_pin(input kfl_gnss_pin_t pin);
    fork
      begin
        longint delay;
        delay = longint'(pin.delay_ps);
        if (delay < 1) delay = 1;
        if (delay > PeriodPs - 1) delay = PeriodPs - 1;
        // the delay is always between 1 ps and a period less 1 ps
        // verilator lint_off ZERODLY
        #(delay);
        // verilator lint_on ZERODLY
        gnss_pps = pin.level;
      end
    join_none
  endtask

  always @(posedge clk) begin
    if (plant != null) on_edge(edge_now());
  end

  // software writes each report as it falls due
  initial begin
    forever begin
      kfl_gnss_qerr_wr_t w;
      while (qerr_due.size() == 0) @(posedge clk);
      w = qerr_due.pop_front();
      reg_write(RegQerr, {4'd0, 4'(w.tag), 6'd0, 18'(w.err_ps)});
      front.qerr_write(longint'(w.err_ps), w.tag);
      if (verbose) $display("QERR write second %0d err %0d tag %0d at tick %0d", w.second, w.err_ps, w.tag,
                            edge_now());
    end
  end

  // te, te_c, mode and lock read back after each pulse routine
  int jams_seen;
  int lock_irqs;
  int unlock_irqs;
  int phase_jump_irqs;
  int los_irqs;

  initial begin
    forever begin
      routine_t r;
      longint value;
      logic [31:0] status;
      logic [31:0] raw;
      while (readbacks.size() == 0) @(posedge clk);
      r = readbacks.pop_front();
      read_wide(RegTeLo, TeW, value);
      if (value != r.te) fail($sformatf("pulse %0d: TE %0d, model %0d", r.index, value, r.te));
      read_wide(RegTecLo, TeW, value);
      if (value != r.te_c) fail($sformatf("pulse %0d: TE_C %0d, model %0d", r.index, value, r.te_c));
      reg_read(RegStatus, status);
      if (readbacks.size() == 0 && routines.size() == 0) begin
        if (int'(status[1:0]) != servo.mode) begin
          fail($sformatf("pulse %0d: mode %0d, model %0d", r.index, status[1:0], servo.mode));
        end
        if (status[StatLocked] !== servo.locked) begin
          fail($sformatf("pulse %0d: LOCKED %0d, model %0d", r.index, status[StatLocked], servo.locked));
        end
      end
      reg_read(RegIrqRaw, raw);
      if (raw != 0) reg_write(RegIrqRaw, raw);
      if (raw[IrqJam]) jams_seen++;
      if (raw[IrqLock]) lock_irqs++;
      if (raw[IrqUnlock]) unlock_irqs++;
      if (raw[IrqPhaseJump]) phase_jump_irqs++;
      if (raw[IrqLos]) los_irqs++;
      if (verbose) $display("pulse %0d: te %0d te_c %0d y %0d mode %0d locked %0d", r.index, r.te, r.te_c, r.y,
                            r.mode, r.locked);
    end
  end

  // configuration
  function automatic real loop_gain();
    return 256.0 * real'(cfg.tps) * YLsb;
  endfunction

  function automatic void default_cfg(longint tps_value);
    real g;
    cfg.tps = tps_value;
    cfg.steer_osc = 1'b0;
    cfg.saw_sign = 1'b0;
    cfg.saw_req = 1'b0;
    cfg.jam_en = 1'b1;
    cfg.hold_en = 1'b0;
    cfg.gnss_ok = 1'b1;
    cfg.delay = 0;
    cfg.tick_recip = longint'(TickRecipReset);
    g = 256.0 * real'(tps_value) * YLsb;
    gain_word(0.25 / g, cfg.kp_mant, cfg.kp_shift);
    gain_word(0.02 / g, cfg.ki_mant, cfg.ki_shift);
    gain_word(0.75 / g, cfg.kf_mant, cfg.kf_shift);
    cfg.lock_thr = 4 * 256;
    cfg.unlock_thr = 40 * 256;
    cfg.lock_cnt = 8;
    cfg.unlock_cnt = 4;
    cfg.outlier_cnt = 3;
    cfg.reacq_cnt = 4;
    cfg.freq_thr = 4 * 256;
    cfg.freq_cnt = 3;
    cfg.jam_thr = 64 * 256;
    cfg.y_max = (64'sd1 <<< 47) - 1;
    cfg.y_bias = 0;
    cfg.win = longint'(WinReset);
    cfg.min_high = int'(MinHighReset);
    cfg.los_slots = 3;
  endfunction

  function automatic logic [31:0] gain_reg(logic [GainW-1:0] mant, logic [KShiftW-1:0] k);
    return {2'd0, k, 6'd0, mant};
  endfunction

  function automatic logic [31:0] ctrl_word(bit en);
    logic [31:0] value;
    value = '0;
    value[CtrlEn] = en;
    value[CtrlSteer] = cfg.steer_osc;
    value[CtrlPol] = pol;
    value[CtrlGnssOk] = cfg.gnss_ok;
    value[CtrlSawReq] = cfg.saw_req;
    value[CtrlSawSign] = cfg.saw_sign;
    value[CtrlJamEn] = cfg.jam_en;
    value[CtrlHoldEn] = cfg.hold_en;
    return value;
  endfunction

  task automatic write_settings();
    reg_write(RegTps, 32'(cfg.tps));
    reg_write(RegPpsWidth, 32'(cfg.tps / 8));
    reg_write(RegPulseCfg, {12'd0, 4'(cfg.los_slots), 16'(cfg.min_high)});
    reg_write(RegWin, 32'(cfg.win));
    reg_write(RegDelay, {8'd0, 24'(cfg.delay)});
    reg_write(RegTickRecip, {8'd0, 24'(cfg.tick_recip)});
    reg_write(RegKp, gain_reg(GainW'(cfg.kp_mant), KShiftW'(cfg.kp_shift)));
    reg_write(RegKi, gain_reg(GainW'(cfg.ki_mant), KShiftW'(cfg.ki_shift)));
    reg_write(RegKf, gain_reg(GainW'(cfg.kf_mant), KShiftW'(cfg.kf_shift)));
    reg_write(RegLockThr, 32'(cfg.lock_thr));
    reg_write(RegUnlockThr, 32'(cfg.unlock_thr));
    reg_write(RegCounts, {8'(cfg.reacq_cnt), 8'(cfg.outlier_cnt), 8'(cfg.unlock_cnt), 8'(cfg.lock_cnt)});
    reg_write(RegFreq, {8'(cfg.freq_cnt), 24'(cfg.freq_thr)});
    reg_write(RegJamThr, 32'(cfg.jam_thr));
    reg_write(RegYMaxLo, cfg.y_max[31:0]);
    reg_write(RegYMaxHi, {17'd0, cfg.y_max[46:32]});
    reg_write(RegYBiasLo, cfg.y_bias[31:0]);
    reg_write(RegYBiasHi, {16'd0, cfg.y_bias[47:32]});
    reg_write(RegCtrl, ctrl_word(1'b0));
  endtask

  // reset, models and plant for a test at a given TPS
  task automatic start_block(input longint tps_value);
    longint rise_edge;
    plant = new(plant_seed, real'(tps_value));
    scale = new(tps_value);
    servo = new();
    front = new();
    scale.osc = cfg.steer_osc;
    servo.set_cfg(cfg);
    front.set_cfg(cfg);
    plant.active_low = pol;
    gnss_pps = pol;
    high_run = 0;
    armed = 1'b0;
    te_ready = 1'b0;
    pulse_pending = 1'b0;
    pps_seen = 1'b0;
    routines.delete();
    readbacks.delete();
    pulse_log.delete();
    pps_err.delete();
    pps_tick.delete();
    pulse_loads = 0;
    close_loads = 0;
    latency_max = 0;
    latency_min = 1 << 30;
    model_pulses = 0;
    model_outliers = 0;
    model_phase_jumps = 0;
    model_los_rises = 0;
    model_unlocks = 0;

    // the reset falls after time 0, so a random initial state sees an
    // asserting edge; the time scale counts from the third edge after the
    // release, X = 1 there
    apb.idle();
    rst_n = 1'b1;
    #100;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;
    rise_edge = edge_now();
    scale.reset(0);
    scale_start = rise_edge + 3;
    model_on = 1'b1;
    repeat (4) @(posedge clk);
  endtask

  task automatic enable();
    reg_write(RegCtrl, ctrl_word(1'b1));
    servo.enable();
  endtask

  // first second whose pulse the plant has not made yet, plus a margin
  function automatic int future_second(int margin);
    return plant.next_second + margin;
  endfunction

  task automatic wait_pulses(input int count);
    int target;
    target = pulse_loads + count;
    while (pulse_loads < target) @(posedge clk);
    // let the read-back of the last one finish
    while (readbacks.size() > 0) @(posedge clk);
    repeat (40) @(posedge clk);
  endtask

  task automatic wait_lock(input int max_pulses, output int pulses);
    int start;
    start = pulse_loads;
    while (!servo.locked && pulse_loads - start < max_pulses) wait_pulses(1);
    pulses = servo.locked ? pulse_loads : -1;
  endtask

  // slot of the first pulse, for the tags of the software model
  function automatic void set_slot_base();
    real at;
    at = plant.osc.tick_of(plant.ideal(1)) - real'(scale_start) + 1.0;
    plant.sw.slot_base = int'($floor(at / real'(cfg.tps) + 0.5)) - 1;
  endfunction

  function automatic void stats(input real values[$], output real mean, output real rms, output real sd);
    real sum;
    real sum2;
    sum = 0.0;
    sum2 = 0.0;
    foreach (values[i]) begin
      sum += values[i];
      sum2 += values[i] * values[i];
    end
    mean = sum / real'(values.size());
    rms = $sqrt(sum2 / real'(values.size()));
    sd = $sqrt(sum2 / real'(values.size()) - mean * mean);
  endfunction

  // tests
  // sawtooth acceptance, with the correction on or off
  task automatic test_sawtooth(input bit correction, input bit opposite_sign, input int pulses);
    int lock_at;
    int first;
    real errors[$];
    real mean;
    real rms;
    real sd;
    real span;
    bit in_bounds;
    default_cfg(4096);
    start_block(4096);
    plant.osc.set_offset(0.05e-6);
    plant.rx.phase = 30.0;
    plant.rx.delay = 5.0;
    cfg.delay = 5 * 256;
    cfg.saw_sign = opposite_sign;
    plant.rx.report_sign = opposite_sign ? -1 : 1;
    servo.set_cfg(cfg);
    front.set_cfg(cfg);
    plant.rx.noise_ps = 2000.0;
    // the sawtooth advance per second sweeps through zero in the middle of
    // the measurement, so one bridge there holds for tens of seconds
    span = 0.06 / real'(pulses);
    plant.rx.set_saw(48.0e6, -span * (60.0 + 0.5 * real'(pulses)), span, 0.3);
    plant.sw.enabled = correction;
    set_slot_base();
    write_settings();
    plant.start(1);
    enable();

    wait_lock(80, lock_at);
    if (lock_at < 0) begin
      fail("no lock within 80 pulses");
      return;
    end
    wait_pulses(20);
    first = pps_err.size();
    wait_pulses(pulses);
    for (int k = first; k < first + pulses && k < pps_err.size(); k++) errors.push_back(pps_err[k] * TickNs);
    if (errors.size() < pulses) fail($sformatf("%0d 1PPS edges over %0d pulses", errors.size(), pulses));
    stats(errors, mean, rms, sd);
    in_bounds = (mean >= -1.0 && mean <= 1.0 && rms < 2.0);
    $display("METRIC sawtooth_correction=%0d saw_sign=%0d pulses=%0d mean_ns=%0.3f rms_ns=%0.3f sd_ns=%0.3f lock_pulse=%0d",
             correction, opposite_sign, errors.size(), mean, rms, sd, lock_at);
    if (correction && !in_bounds) fail($sformatf("with the correction, mean %0.3f ns and rms %0.3f ns", mean, rms));
    if (!correction && in_bounds) fail($sformatf("without the correction, mean %0.3f ns and rms %0.3f ns are both inside",
                                               mean, rms));
    if (correction && (front.saw_misses > 0)) fail($sformatf("%0d sawtooth misses", front.saw_misses));
  endtask

  // acquisition from an offset and a phase error, at TPS = 2^17
  task automatic test_acquire(input real offset_ppm, input real phase_s, input int after);
    int lock_at;
    int first;
    real worst;
    default_cfg(1 << 17);
    cfg.steer_osc = $test$plusargs("STEER_OSC");
    start_block(1 << 17);
    if (cfg.steer_osc) plant.osc.set_steer(1'b1, 256.0);
    plant.osc.set_offset(offset_ppm * 1.0e-6);
    plant.rx.phase = phase_s * real'(cfg.tps);
    plant.rx.noise_ps = 2000.0;
    plant.rx.saw_on = 1'b0;
    plant.sw.enabled = 1'b0;
    write_settings();
    plant.start(1);
    enable();

    wait_lock(100, lock_at);
    if (lock_at < 0) begin
      fail($sformatf("no lock within 100 pulses, mode %0d", servo.mode));
      return;
    end
    first = pps_err.size();
    wait_pulses(after);
    worst = 0.0;
    for (int k = first; k < pps_err.size(); k++) begin
      real e;
      e = pps_err[k] * TickNs;
      if (abs_real(e) > abs_real(worst)) worst = e;
      if (abs_real(e) > 10.0) fail($sformatf("1PPS at tick %0d off by %0.2f ns after lock", pps_tick[k], e));
    end
    if (servo.jams != 1) fail($sformatf("model made %0d jams", servo.jams));
    if (jams_seen != 1) fail($sformatf("%0d JAM interrupts, one expected", jams_seen));
    if (lock_irqs != 1) fail($sformatf("%0d LOCK interrupts, one expected", lock_irqs));
    $display("METRIC acquire_osc=%0d offset_ppm=%0.1f phase_s=%0.2f lock_pulse=%0d jams=%0d worst_after_lock_ns=%0.2f edges=%0d",
             cfg.steer_osc, offset_ppm, phase_s, lock_at, jams_seen, worst, pps_err.size() - first);
  endtask

  // expected responses from gnss_loop_tf.py
  real tf_te[$];
  real tf_y[$];
  real tf_freq[$];
  real tf_freq_step;
  string tf_mode;
  longint tf_tps;
  longint tf_kp[2];
  longint tf_ki[2];
  real tf_settle;
  real tf_step;
  real tf_noise;
  real tf_output_var;
  real tf_te_var;
  real tf_rel_sd;
  int tf_samples;

  task automatic read_tf_file(input string path);
    int fd;
    string line;
    string key;
    int index;
    real te;
    real y;
    real te_freq;
    fd = $fopen(path, "r");
    tf_te.delete();
    tf_y.delete();
    tf_freq.delete();
    if (fd == 0) begin
      fail($sformatf("cannot open %s, written by gnss_loop_tf.py", path));
      return;
    end
    while ($fgets(line, fd) != 0) begin
      if (line.len() == 0 || line.getc(0) == "#") continue;
      if ($sscanf(line, "mode %s", key) == 1) tf_mode = key;
      else if ($sscanf(line, "tps %d", tf_tps) == 1) continue;
      else if ($sscanf(line, "kp %d %d", tf_kp[0], tf_kp[1]) == 2) continue;
      else if ($sscanf(line, "ki %d %d", tf_ki[0], tf_ki[1]) == 2) continue;
      else if ($sscanf(line, "settle %f", tf_settle) == 1) continue;
      else if ($sscanf(line, "step_ticks %f", tf_step) == 1) continue;
      else if ($sscanf(line, "noise_ticks %f", tf_noise) == 1) continue;
      else if ($sscanf(line, "samples %d", tf_samples) == 1) continue;
      else if ($sscanf(line, "output_var_ticks2 %f", tf_output_var) == 1) continue;
      else if ($sscanf(line, "te_var_ticks2 %f", tf_te_var) == 1) continue;
      else if ($sscanf(line, "var_rel_sd %f", tf_rel_sd) == 1) continue;
      else if ($sscanf(line, "count %d", index) == 1) continue;
      else if ($sscanf(line, "freq_step_ticks %f", tf_freq_step) == 1) continue;
      else if ($sscanf(line, "%d %f %f %f", index, te, y, te_freq) == 4) begin
        if (index != tf_te.size()) fail($sformatf("%s: response row %0d out of order", path, index));
        tf_te.push_back(te);
        tf_y.push_back(y);
        tf_freq.push_back(te_freq);
      end
      else if ($sscanf(line, "latency %f", te) == 1) continue;
    end
    $fclose(fd);
    if (tf_te.size() == 0) fail($sformatf("no response in %s", path));
  endtask

  // lock at the file's gains in its steering mode
  task automatic lock_from_file(input string path, output int lock_at);
    lock_at = -1;
    read_tf_file(path);
    if (tf_te.size() == 0) return;
    default_cfg(tf_tps);
    cfg.steer_osc = (tf_mode == "osc");
    cfg.kp_mant = tf_kp[0];
    cfg.kp_shift = int'(tf_kp[1]);
    cfg.ki_mant = tf_ki[0];
    cfg.ki_shift = int'(tf_ki[1]);
    start_block(tf_tps);
    if (cfg.steer_osc) begin
      plant.osc.set_steer(1'b1, tf_settle);
      plant.osc.set_offset(0.2e-6);
    end
    plant.rx.phase = 25.0;
    plant.rx.saw_on = 1'b0;
    plant.sw.enabled = 1'b0;
    write_settings();
    plant.start(1);
    enable();
    wait_lock(80, lock_at);
    if (lock_at < 0) fail("no lock within 80 pulses");
  endtask

  // receiver delay step while locked, te per pulse against the response
  task automatic test_step(input string path);
    real y_base;
    real y_worst;
    real y_peak;
    real y_tolerance;
    int lock_at;
    int from;
    int second;
    real base;
    real worst;
    real tolerance;
    int count;
    lock_from_file(path, lock_at);
    if (lock_at < 0) return;
    wait_pulses(40);

    base = 0.0;
    y_base = 0.0;
    from = pulse_log.size();
    wait_pulses(16);
    count = 0;
    for (int k = from; k < pulse_log.size(); k++) begin
      base += real'(pulse_log[k].te);
      y_base += real'(pulse_log[k].y);
      count++;
    end
    base /= real'(count);
    y_base /= real'(count);

    // every pulse is accepted here, so pulse k marks second k
    second = future_second(1);
    plant.rx.delay_at[second] = plant.rx.delay + tf_step;
    while (plant.next_second <= second) @(posedge clk);
    wait_pulses(tf_te.size() + 2);
    from = -1;
    foreach (pulse_log[k]) if (pulse_log[k].index == second) from = k;
    if (from < 0) begin
      fail($sformatf("no pulse of second %0d", second));
      return;
    end

    worst = 0.0;
    y_worst = 0.0;
    y_peak = 0.0;
    foreach (tf_y[j]) if (abs_real(tf_y[j]) > y_peak) y_peak = abs_real(tf_y[j]);
    // te is stamped to a phase unit in DIGITAL mode, but to whole ticks in OSC
    // mode, where the increment is 0; the baseline is a mean of such values
    tolerance = ((tf_mode == "osc") ? 384.0 : 160.0) + 0.01 * abs_real(tf_step * 256.0);
    y_tolerance = (gain_value(cfg.kp_mant, cfg.kp_shift) + gain_value(cfg.ki_mant, cfg.ki_shift)) * tolerance +
                  0.01 * y_peak;
    for (int j = 0; j < tf_te.size(); j++) begin
      real seen;
      if (from + j >= pulse_log.size()) begin
        fail($sformatf("only %0d pulses after the step", j));
        break;
      end
      seen = real'(pulse_log[from + j].y) - y_base;
      if (abs_real(seen - tf_y[j]) > y_worst) y_worst = abs_real(seen - tf_y[j]);
      if (abs_real(seen - tf_y[j]) > y_tolerance) begin
        fail($sformatf("pulse %0d after the step: y %0.0f, response %0.0f LSB", j, seen, tf_y[j]));
      end
      seen = real'(pulse_log[from + j].te) - base;
      if (abs_real(seen - tf_te[j]) > worst) worst = abs_real(seen - tf_te[j]);
      if (abs_real(seen - tf_te[j]) > tolerance) begin
        fail($sformatf("pulse %0d after the step: te %0.1f, response %0.1f phase units", j, seen, tf_te[j]));
      end
      if (verbose) $display("step pulse %0d te %0.1f response %0.1f", j, seen, tf_te[j]);
    end
    $display("METRIC step_%s_max_deviation_units=%0.1f tolerance_units=%0.1f step_units=%0.0f latency_ticks=%0d..%0d",
             tf_mode, worst, tolerance, tf_step * 256.0, latency_min, latency_max);
    $display("METRIC step_%s_y_max_deviation_lsb=%0.0f tolerance_lsb=%0.0f peak_lsb=%0.0f", tf_mode, y_worst,
             y_tolerance, y_peak);
  endtask

  // oscillator frequency step while locked, te per pulse against the response
  task automatic test_freq_step(input string path);
    int lock_at;
    int from;
    int second;
    int count;
    real base;
    real worst;
    real tolerance;
    real peak;
    lock_from_file(path, lock_at);
    if (lock_at < 0) return;
    wait_pulses(40);

    base = 0.0;
    from = pulse_log.size();
    wait_pulses(16);
    count = 0;
    for (int k = from; k < pulse_log.size(); k++) begin
      base += real'(pulse_log[k].te);
      count++;
    end
    base /= real'(count);

    // the step falls at true second k, just before the pulse of second k,
    // so the pulse of k + 1 is the first to carry a whole second of it
    second = future_second(1);
    plant.osc.temp_step(tf_freq_step / real'(cfg.tps) / plant.osc.compress, real'(second));
    while (plant.next_second <= second) @(posedge clk);
    wait_pulses(tf_freq.size() + 2);
    from = -1;
    foreach (pulse_log[k]) if (pulse_log[k].index == second) from = k;
    if (from < 0) begin
      fail($sformatf("no pulse of second %0d", second));
      return;
    end

    worst = 0.0;
    peak = 0.0;
    foreach (tf_freq[j]) if (abs_real(tf_freq[j]) > peak) peak = abs_real(tf_freq[j]);
    tolerance = ((tf_mode == "osc") ? 384.0 : 160.0) + 0.02 * peak;
    for (int j = 0; j < tf_freq.size(); j++) begin
      real seen;
      if (from + j >= pulse_log.size()) begin
        fail($sformatf("only %0d pulses after the frequency step", j));
        break;
      end
      seen = real'(pulse_log[from + j].te) - base;
      if (abs_real(seen - tf_freq[j]) > worst) worst = abs_real(seen - tf_freq[j]);
      if (abs_real(seen - tf_freq[j]) > tolerance) begin
        fail($sformatf("pulse %0d after the frequency step: te %0.1f, response %0.1f phase units", j, seen,
                       tf_freq[j]));
      end
      if (verbose) $display("frequency step pulse %0d te %0.1f response %0.1f", j, seen, tf_freq[j]);
    end
    $display("METRIC freq_step_%s_max_deviation_units=%0.1f tolerance_units=%0.1f peak_units=%0.1f step_ticks_per_s=%0.2f",
             tf_mode, worst, tolerance, peak, tf_freq_step);
  endtask

  // receiver noise while locked, output and te variance against the model
  task automatic test_noise(input string path, input int samples);
    int lock_at;
    int first;
    int from;
    real errors[$];
    real tes[$];
    real out_mean;
    real te_mean;
    real rms;
    real sd;
    real out_var;
    real te_var;
    real tolerance;
    read_tf_file(path);
    if (tf_te.size() == 0) return;
    pol = 1'b1;
    lock_from_file(path, lock_at);
    if (lock_at < 0) return;
    plant.rx.noise_ps = tf_noise * TickPs;
    wait_pulses(40);
    first = pps_err.size();
    from = pulse_log.size();
    wait_pulses(samples);
    for (int k = first; k < first + samples && k < pps_err.size(); k++) errors.push_back(pps_err[k]);
    for (int k = from; k < from + samples && k < pulse_log.size(); k++) tes.push_back(real'(pulse_log[k].te) / 256.0);
    stats(errors, out_mean, rms, sd);
    out_var = sd * sd;
    stats(tes, te_mean, rms, sd);
    te_var = sd * sd;
    tolerance = 3.5 * tf_rel_sd * $sqrt(real'(tf_samples) / real'(samples));
    $display("METRIC noise_%s_output_var_ticks2=%0.4f model=%0.4f te_var_ticks2=%0.4f model=%0.4f tolerance=%0.3f samples=%0d",
             tf_mode, out_var, tf_output_var, te_var, tf_te_var, tolerance, samples);
    $display("METRIC noise_%s_output_mean_ticks=%0.3f te_mean_ticks=%0.3f rms_ticks=%0.3f", tf_mode, out_mean,
             te_mean, rms);
    if (abs_real(out_var / tf_output_var - 1.0) > tolerance) begin
      fail($sformatf("1PPS variance %0.4f tick^2, model %0.4f", out_var, tf_output_var));
    end
    if (abs_real(te_var / tf_te_var - 1.0) > tolerance) begin
      fail($sformatf("te variance %0.4f tick^2, model %0.4f", te_var, tf_te_var));
    end
  endtask

  // GNSS time jumps while locked: outliers, PHASE_JUMP, ACQUIRE, relock
  task automatic test_phase_jump();
    int lock_at;
    int relock_at;
    int second;
    logic [31:0] value;
    default_cfg(4096);
    start_block(4096);
    plant.osc.set_offset(0.05e-6);
    plant.rx.phase = 20.0;
    plant.rx.noise_ps = 500.0;
    plant.rx.saw_on = 1'b0;
    plant.sw.enabled = 1'b0;
    write_settings();
    plant.start(1);
    enable();
    wait_lock(80, lock_at);
    if (lock_at < 0) begin
      fail("no lock within 80 pulses");
      return;
    end
    wait_pulses(10);
    jams_seen = 0;
    lock_irqs = 0;
    unlock_irqs = 0;
    phase_jump_irqs = 0;
    reg_write(RegOutlierCnt, 32'd0);
    second = future_second(1);
    plant.rx.jump_at[second] = 600.0;

    while (model_phase_jumps == 0 && plant.next_second < second + 10) @(posedge clk);
    if (model_phase_jumps != 1) fail("the model saw no phase jump");
    wait_lock(80, relock_at);
    if (relock_at < 0) fail($sformatf("no relock within 80 pulses after the phase jump, mode %0d", servo.mode));
    wait_pulses(4);
    reg_read(RegOutlierCnt, value);
    if (int'(value) != cfg.outlier_cnt) fail($sformatf("OUTLIER_CNT %0d, expected %0d", value, cfg.outlier_cnt));
    if (phase_jump_irqs != 1) fail($sformatf("%0d PHASE_JUMP interrupts", phase_jump_irqs));
    if (unlock_irqs != 1) fail($sformatf("%0d UNLOCK interrupts", unlock_irqs));
    if (jams_seen != 1) fail($sformatf("%0d JAM interrupts after the phase jump", jams_seen));
    if (lock_irqs != 1) fail($sformatf("%0d LOCK interrupts after the phase jump", lock_irqs));
    $display("METRIC phase_jump_outliers=%0d relock_pulses=%0d jams=%0d", value, relock_at - lock_at, jams_seen);
  endtask

  // LOS while locked with HOLD_EN clear: i and y hold, no mode change
  task automatic test_los_track();
    int lock_at;
    int second;
    longint y_before;
    longint i_before;
    longint value;
    logic [31:0] status;
    default_cfg(4096);
    start_block(4096);
    plant.osc.set_offset(0.05e-6);
    plant.rx.phase = 20.0;
    plant.rx.noise_ps = 500.0;
    plant.rx.saw_on = 1'b0;
    plant.sw.enabled = 1'b0;
    write_settings();
    plant.start(1);
    enable();
    wait_lock(80, lock_at);
    if (lock_at < 0) begin
      fail("no lock within 80 pulses");
      return;
    end
    wait_pulses(4);
    los_irqs = 0;
    second = future_second(1);
    for (int k = second; k < second + cfg.los_slots + 3; k++) plant.rx.gap[k] = 1'b1;

    // y and i after the last pulse before the gap
    while (front.empty_run == 0) @(posedge clk);
    read_wide(RegYLo, YW, y_before);
    read_wide(RegILo, YW, i_before);
    if (y_before != servo.y || i_before != servo.i) begin
      fail($sformatf("before LOS: y %0d i %0d, model %0d %0d", y_before, i_before, servo.y, servo.i));
    end

    // through the gap, until the pulses are back
    while (plant.next_second < second + cfg.los_slots + 3) @(posedge clk);
    while (model_los_rises == 0 && plant.next_second < second + cfg.los_slots + 4) @(posedge clk);
    if (model_los_rises != 1) fail("the model saw no LOS");
    reg_read(RegStatus, status);
    if (!status[StatLos]) fail("STATUS.LOS clear after the empty slots");
    if (int'(status[1:0]) != int'(ModeTrack)) fail($sformatf("mode %0d during LOS, TRACK expected", status[1:0]));
    if (!status[StatLocked]) fail("lock lost during LOS");
    read_wide(RegYLo, YW, value);
    if (value != y_before) fail($sformatf("y moved during LOS: %0d, before %0d", value, y_before));
    read_wide(RegILo, YW, value);
    if (value != i_before) fail($sformatf("i moved during LOS: %0d, before %0d", value, i_before));
    wait_pulses(6);
    reg_read(RegStatus, status);
    if (status[StatLos]) fail("STATUS.LOS still set after the pulses returned");
    if (int'(status[1:0]) != int'(ModeTrack) || !status[StatLocked]) fail("not locked in TRACK after LOS");
    if (los_irqs != 1) fail($sformatf("%0d LOS interrupts", los_irqs));
    $display("METRIC los_track_empty_slots=%0d y_held=%0d", cfg.los_slots + 3, y_before);
  endtask

  task automatic run_test();
    int pulses;
    int after;
    int samples;
    real offset;
    real phase;
    string path;
    case (test_name)
      "sawtooth": begin
        bit correction;
        pulses = 1000;
        correction = 1'b1;
        void'($value$plusargs("PULSES=%d", pulses));
        if ($test$plusargs("SAW_OFF")) correction = 1'b0;
        cycle_budget = longint'(pulses) * 4096 + 200 * 4096;
        test_sawtooth(correction, $test$plusargs("SAW_SIGN"), pulses);
      end
      "acquire": begin
        offset = 5.0;
        phase = 0.3;
        after = 20;
        void'($value$plusargs("OFFSET_PPM=%f", offset));
        void'($value$plusargs("PHASE_S=%f", phase));
        void'($value$plusargs("AFTER=%d", after));
        cycle_budget = (longint'(after) + 110) << 17;
        test_acquire(offset, phase, after);
      end
      "step": begin
        if (!$value$plusargs("TF_FILE=%s", path)) path = "";
        cycle_budget = 400 * 4096;
        test_step(path);
      end
      "freq_step": begin
        if (!$value$plusargs("TF_FILE=%s", path)) path = "";
        cycle_budget = 400 * 4096;
        test_freq_step(path);
      end
      "noise": begin
        if (!$value$plusargs("TF_FILE=%s", path)) path = "";
        samples = 600;
        void'($value$plusargs("SAMPLES=%d", samples));
        cycle_budget = longint'(samples) * 4096 + 200 * 4096;
        test_noise(path, samples);
      end
      "phase_jump": begin
        cycle_budget = 300 * 4096;
        test_phase_jump();
      end
      "los_track": begin
        cycle_budget = 200 * 4096;
        test_los_track();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
  endtask

  initial begin
    error_count = 0;
    report_count = 0;
    cycle_budget = 0;
    model_on = 1'b0;
    jams_seen = 0;
    lock_irqs = 0;
    unlock_irqs = 0;
    phase_jump_irqs = 0;
    los_irqs = 0;
    pol = 1'b0;
    gnss_pps = 1'b0;
    rst_n = 1'b1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "sawtooth";
    verbose = $test$plusargs("VERBOSE");
    plant_seed = longint'($urandom());
    bus = new(1);

    run_test();

    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
