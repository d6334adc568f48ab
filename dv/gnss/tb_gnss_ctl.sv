`timescale 1ps / 1ps

module tb_gnss_ctl;
  import kfl_gnss_ctl_model_pkg::*;

  localparam longint Period = 2353;
  localparam longint FirstRise = 1177;
  localparam longint HighTime = 1176;
  localparam int MaxReports = 40;
  localparam bit [31:0] AllIrq = (32'd1 << NumIrq) - 1;

  // clock and tick numbering
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever begin
      #(FirstRise) clk = 1'b1;
      #(HighTime) clk = 1'b0;
    end
  end

  function automatic longint now_tick();
    return $time < FirstRise ? 0 : longint'(($time - FirstRise) / Period) + 1;
  endfunction

  function automatic longint edge_time(longint tick);
    return FirstRise + (tick - 1) * Period;
  endfunction

  task automatic at_tick(longint target);
    forever begin
      if (now_tick() > target) $fatal(1, "testbench: tick %0d already passed at %0d", target, now_tick());
      if (now_tick() == target && clk === 1'b0) break;
      @(negedge clk);
      #1;
    end
  endtask

  task automatic wait_ticks(longint count);
    at_tick(now_tick() + count);
  endtask

  // design
  kfl_apb_if apb (.clk(clk));

  logic gnss_pps;
  logic irq;
  logic pps;
  logic [FineW-1:0] pps_fine;
  logic [YW-1:0] freq_word;
  logic freq_load;

  kfl_gnss_top dut (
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

  // checks and the cycle watchdog
  int errors = 0;
  int report_total = 0;
  longint watchdog_ticks = 400_000;
  string test_name;
  bit verbose;

  function automatic void fail(string message);
    errors++;
    report_total++;
    if (report_total <= MaxReports) $error("tick %0d: %s", now_tick(), message);
    else if (report_total == MaxReports + 1) $error("further reports suppressed");
  endfunction

  always @(posedge clk) begin
    if (now_tick() > watchdog_ticks)
      $fatal(1, "watchdog: %s ran past its budget of %0d ticks", test_name, watchdog_ticks);
  end

  // model and what the monitor counts
  gnss_ctl_model model;
  longint release_tick = -1;
  bit edge_level;
  bit level_before;
  bit prev_pps;
  longint reads_checked;
  longint errs_checked;
  longint pps_edges;
  longint load_count;
  longint last_load_tick;
  longint reset_ticks_checked;

  bit skip_compare;

  always @(posedge clk) edge_level <= gnss_pps;

  task automatic check_access();
    bit write;
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0] strb;
    bit expect_err;
    bit [31:0] expect_data;
    bit [31:0] mask;
    write = apb.pwrite;
    addr = apb.paddr;
    data = apb.pwdata;
    strb = apb.pstrb;
    expect_err = model.refused(write, addr, data, strb);
    errs_checked++;
    if (apb.pslverr !== expect_err)
      fail($sformatf("%s %s: pslverr %b, model %b", write ? "write" : "read", model.name(addr), apb.pslverr,
                     expect_err));
    if (!write) begin
      if (expect_err) begin
        if (apb.prdata !== 32'h0) fail($sformatf("refused read of %s returned 0x%08h", model.name(addr), apb.prdata));
      end else begin
        model.expected_read(addr, expect_data, mask);
        if (skip_compare) mask = 0;
        if (mask != 0) reads_checked++;
        if ((apb.prdata & mask) !== (expect_data & mask)) begin
          fail($sformatf("read %s 0x%08h, model 0x%08h (compared bits 0x%08h)", model.name(addr), apb.prdata,
                         expect_data, mask));
        end
        model.read_side_effects(addr);
      end
    end else if (!expect_err) begin
      model.write(addr, data, strb);
    end
  endtask

  int traced_pulses;
  int traced_closes;
  int traced_jams;
  longint traced_loads;
  kfl_gnss_mode_e traced_mode;
  bit traced_los;
  bit traced_locked;

  task automatic trace_model();
    while (traced_pulses < model.pulses.size()) begin
      $display("trace %0d: pulse te %0d slot %0d accepted %b ignored %b double %b outlier %b saw_miss %b qerr_use %b",
               now_tick(), model.pulses[traced_pulses].te, model.pulses[traced_pulses].slot,
               model.pulses[traced_pulses].accepted, model.pulses[traced_pulses].ignored,
               model.pulses[traced_pulses].double_pulse, model.pulses[traced_pulses].outlier,
               model.pulses[traced_pulses].saw_miss, model.pulses[traced_pulses].qerr_use);
      traced_pulses++;
    end
    while (traced_closes < model.closes.size()) begin
      $display("trace %0d: close slot %0d, empty run %0d, los %b", now_tick(), model.closes[traced_closes],
               model.empty_run, model.los);
      traced_closes++;
    end
    while (traced_jams < model.jams.size()) begin
      $display("trace %0d: jam %0d sixteenths", now_tick(), model.jams[traced_jams]);
      traced_jams++;
    end
    if (model.loads != traced_loads) begin
      $display("trace %0d: load, word 0x%012h, te_c %0d", now_tick(), freq_word, model.te_c_read);
      traced_loads = model.loads;
    end
    if (model.mode != traced_mode || model.los != traced_los || model.locked != traced_locked)
      $display("trace %0d: mode %s locked %b los %b", now_tick(), model.mode.name(), model.locked, model.los);
    traced_mode = model.mode;
    traced_los = model.los;
    traced_locked = model.locked;
  endtask

  task automatic observe();
    longint t;
    string problem;
    t = now_tick();

    if (rst_n !== 1'b1) begin
      reset_ticks_checked++;
      if (apb.pready !== 1'b0) fail("pready_o high while rst_ni is asserted");
      if (freq_load !== 1'b0) fail("freq_load_o high while rst_ni is asserted");
      if (pps !== 1'b0) fail("pps_o high while rst_ni is asserted");
      if (irq !== 1'b0) fail("irq_o high while rst_ni is asserted");
    end

    if (t == release_tick) begin
      model.release_reset(t);
    end else if (model.running && rst_n === 1'b1) begin
      model.tick(t, level_before, freq_load === 1'b1, sext(longint'(freq_word), YW), problem);
      if (problem != "") fail(problem);
      while (model.alarms.size() > 0) fail(model.alarms.pop_front());
      if (freq_load === 1'b1) begin
        load_count++;
        last_load_tick = t;
      end
    end
    level_before = t == release_tick ? 1'b0 : edge_level;

    // irq_o shows this tick's IRQ_RAW and IRQ_EN, before this tick's access acts
    if (model.running && irq !== model.irq_line())
      fail($sformatf("irq_o %b, model %b (IRQ_RAW 0x%03h, IRQ_EN 0x%03h)", irq, model.irq_line(), model.irq_raw,
                     model.rw[RegIrqEn]));

    if (verbose && model.running) trace_model();

    if (model.running && apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pready === 1'b1) check_access();

    if (model.running) begin
      if (model.tod.pps_rise) begin
        pps_edges++;
        if (!(pps === 1'b1 && !prev_pps) || pps_fine !== 4'(model.tod.pps_fine))
          fail($sformatf("1PPS rise with fine %0d expected, seen pps %b (before %b) fine %0d", model.tod.pps_fine,
                         pps, prev_pps, pps_fine));
      end else if (pps === 1'b1 && !prev_pps) fail("1PPS rise that the time scale model does not make");
      if (pps !== model.tod.pps()) fail($sformatf("pps_o %b, model %b", pps, model.tod.pps()));
    end

    if (model.running) model.tod.end_of_tick();
    prev_pps = pps === 1'b1;
  endtask

  always @(negedge clk) if ($time >= FirstRise) observe();

  // bus accesses
  bit last_err;

  task automatic wr(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    logic [31:0] unused;
    logic err;
    apb.transfer(1'b1, addr, data, strb, unused, err);
    last_err = err;
  endtask

  task automatic rd(bit [11:0] addr, output bit [31:0] data);
    logic [31:0] value;
    logic err;
    apb.transfer(1'b0, addr, '0, '0, value, err);
    data = value;
    last_err = err;
  endtask

  task automatic rd_only(bit [11:0] addr);
    bit [31:0] unused;
    rd(addr, unused);
  endtask

  // the test's own expectation on top of the model's
  task automatic wr_expect(bit [11:0] addr, bit [31:0] data, bit refused, string what);
    wr(addr, data);
    if (last_err !== refused) fail($sformatf("%s: pslverr %b, expected %b", what, last_err, refused));
  endtask

  // an access whose access phase falls in a given tick
  task automatic wr_at(longint access_tick, bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    at_tick(access_tick - 2);
    wr(addr, data, strb);
  endtask

  // a read in a given access tick, which the test judges itself
  task automatic rd_at(longint access_tick, bit [11:0] addr, output bit [31:0] data);
    at_tick(access_tick - 2);
    skip_compare = 1'b1;
    rd(addr, data);
    skip_compare = 1'b0;
  endtask

  // reset
  task automatic apply_reset(longint low_ticks);
    rst_n = 1'b0;
    release_tick = -1;
    model.running = 0;
    wait_ticks(low_ticks);
    rst_n = 1'b1;
    release_tick = now_tick() + 2;
    at_tick(release_tick);
  endtask

  // pulses on gnss_pps_i, as active levels before the polarity
  bit pol;
  int pulses_driven;

  task automatic drive_level(bit active);
    gnss_pps = active ^ pol;
  endtask

  // a pulse rising within tick rise_tick, which the synchronizer first samples at the next edge
  task automatic raw_pulse(longint rise_tick, longint offset, longint width_ticks);
    fork
      begin
        // verilator lint_off ZERODLY
        #(edge_time(rise_tick) + offset - $time);
        drive_level(1'b1);
        #(width_ticks * Period);
        // verilator lint_on ZERODLY
        drive_level(1'b0);
      end
    join_none
    pulses_driven++;
  endtask

  // detection tick whose stamp gives te, found on the model's position with the increment held
  function automatic longint detect_tick_for(longint te);
    longint tps_units;
    longint target;
    longint guess;
    longint phase;
    tps_units = model.tps() * 256;
    target = te + 384;
    if (target < 0) target += tps_units;
    if (target >= tps_units) target -= tps_units;
    // model.now is the last tick the monitor has seen, which may be one behind now_tick()
    guess = (target - model.tod.phase()) / 256;
    if (guess < 6) guess += model.tps();
    guess -= 3;
    for (longint m = guess; m < guess + 8; m++) begin
      phase = model.tod.predict_phase(m);
      if (phase >= target && phase - target < 256 + 256) return model.now + m;
    end
    return model.now + guess;
  endfunction

  // a pulse whose stamp is te, in the first place after at least a few ticks from now
  task automatic pulse_te(longint te, longint width_ticks, output longint detect);
    longint offset;
    detect = detect_tick_for(te);
    offset = 200 + longint'($urandom_range(0, 1900));
    raw_pulse(detect - 2, offset, width_ticks);
  endtask

  // settings most tests start from
  task automatic setup_basic(bit [31:0] tps, bit [15:0] min_high, bit [3:0] los_slots);
    wr(RegTps, tps);
    wr(RegPpsWidth, 32'd64);
    wr(RegPulseCfg, (32'(los_slots) << LosSlotsLsb) | 32'(min_high));
    wr(RegIrqEn, AllIrq);
    wr(RegCtrl, 32'd1 << CtrlGnssOk);
  endtask

  // wait until no routine waits, and a few ticks for their interrupt bits
  task automatic wait_routines(longint limit);
    longint start;
    start = now_tick();
    while (model.busy()) begin
      if (now_tick() - start > limit) begin
        fail($sformatf("%0d events still waiting after %0d ticks", model.routines.size(), limit));
        break;
      end
      @(negedge clk);
      #1;
    end
    wait_ticks(4);
  endtask

  // software polls IRQ_RAW for PULSE, as a handler would see it
  task automatic wait_pulse_irq();
    bit [31:0] raw;
    longint start;
    start = now_tick();
    do begin
      rd(RegIrqRaw, raw);
      if (now_tick() - start > 400) begin
        fail("no PULSE within 400 ticks of the detection");
        break;
      end
    end while (!raw[IrqPulse]);
  endtask

  task automatic read_pulse_regs();
    rd_only(RegTeHi);
    rd_only(RegTeLo);
    rd_only(RegTeHi);
    rd_only(RegSlot);
    rd_only(RegTecLo);
    rd_only(RegTecHi);
    rd_only(RegStatus);
    rd_only(RegIrqRaw);
  endtask

  task automatic read_counters();
    for (int c = 0; c < NumCounters; c++) rd_only(RegGlitchCnt + 12'(4 * c));
  endtask

  task automatic clear_irq(bit [31:0] bits = AllIrq);
    wr(RegIrqRaw, bits);
  endtask

  // tick of the next slot close, from the model's position with the increment held
  function automatic longint next_close_tick();
    longint half;
    longint ticks;
    half = model.tps() / 2;
    ticks = model.tod.ticks;
    if (ticks < half) return model.now + (half - ticks);
    return model.now + (model.tps() - ticks) + half;
  endfunction

  task automatic wait_close();
    longint closes;
    closes = longint'(model.closes.size());
    while (longint'(model.closes.size()) == closes) begin
      @(negedge clk);
      #1;
    end
  endtask

  task automatic expect_mode(kfl_gnss_mode_e mode, string what);
    bit [31:0] status;
    rd(RegStatus, status);
    if (model.mode != mode) fail($sformatf("%s: model mode %s, test expects %s", what, model.mode.name(), mode.name()));
    if (status[1:0] !== mode) fail($sformatf("%s: STATUS 0x%08h, expected mode %s", what, status, mode.name()));
  endtask

  task automatic expect_counter(int counter, longint value, string what);
    bit [31:0] data;
    rd(RegGlitchCnt + 12'(4 * counter), data);
    if (data !== 32'(value)) fail($sformatf("%s: counter %0d reads %0d, expected %0d", what, counter, data, value));
  endtask

  task automatic expect_word(bit [11:0] addr, bit [31:0] value, string what);
    bit [31:0] data;
    rd(addr, data);
    if (data !== value) fail($sformatf("%s 0x%08h, expected 0x%08h", what, data, value));
  endtask

  task automatic expect_irq(int irq_bit, bit value, string what);
    bit [31:0] data;
    rd(RegIrqRaw, data);
    if (data[irq_bit] !== value) fail($sformatf("%s: IRQ_RAW[%0d] %b, expected %b", what, irq_bit, data[irq_bit], value));
  endtask

  // a pulse at te in the slot that opens at the next close, then its routine
  task automatic pulse_in_next_slot(longint te, longint width = 16);
    longint detect;
    wait_close();
    wait_ticks(4);
    pulse_te(te, width, detect);
    at_tick(detect + width + 4);
    wait_routines(1000);
  endtask

  // a pulse whose synchronizer output rises in a given tick
  task automatic pulse_detected_at(longint detect, longint width = 16);
    raw_pulse(detect - 2, 200 + longint'($urandom_range(0, 1900)), width);
  endtask

  task automatic read_all();
    foreach (model.map[i]) rd_only(model.map[i].addr);
  endtask

  // servo running in OSC mode, where y never moves the time scale
  task automatic setup_servo(bit jam_en, bit [7:0] freq_cnt, bit [7:0] lock_cnt, bit [7:0] outlier_cnt,
                             bit [7:0] reacq_cnt, bit [31:0] win, bit hold_en);
    wr(RegWin, win);
    wr(RegFreq, (32'(freq_cnt) << FreqCntLsb) | 32'h00FF_FFFF);
    wr(RegCounts, (32'(reacq_cnt) << ReacqCntLsb) | (32'(outlier_cnt) << OutlierCntLsb) | (32'd2 << UnlockCntLsb) |
       32'(lock_cnt));
    wr(RegLockThr, 32'h00FF_FFFF);
    wr(RegUnlockThr, 32'h00FF_FFFF);
    wr(RegJamThr, 32'd0);
    wr(RegKp, 32'd1000);
    wr(RegKi, 32'd10);
    wr(RegKf, 32'd100);
    wr(RegYMaxLo, 32'hFFFF_FFFF);
    wr(RegYMaxHi, 32'h0000_0FFF);
    wr(RegCtrl, (32'd1 << CtrlGnssOk) | (32'd1 << CtrlSteer) | (32'(jam_en) << CtrlJamEn) | (32'(hold_en) << CtrlHoldEn));
    wr(RegCtrl, (32'd1 << CtrlGnssOk) | (32'd1 << CtrlSteer) | (32'(jam_en) << CtrlJamEn) | (32'(hold_en) << CtrlHoldEn) |
       (32'd1 << CtrlEn));
    wait_ticks(8);
  endtask

  // register reset values and the ID
  task automatic test_reg_reset();
    bit [31:0] data;
    watchdog_ticks = 20_000;
    read_all();
    rd(RegId, data);
    if (data !== GnssBlockId) fail($sformatf("ID 0x%08h, expected 0x%08h", data, GnssBlockId));
    foreach (model.map[i]) begin
      if (model.map[i].addr inside {RegILo, RegIHi, RegYLo, RegYHi, RegALo, RegAHi, RegDLo, RegDHi, RegWinCount,
                                    RegTeLo, RegTeHi, RegTecLo, RegTecHi, RegSlot, RegStatus, RegIrqRaw}) begin
        rd(model.map[i].addr, data);
        if (data !== 32'h0) fail($sformatf("%s reads 0x%08h after reset, expected 0", model.map[i].name, data));
      end
    end
    $display("METRIC registers=%0d", model.map.size());
  endtask

  // read-write masks and byte strobes
  task automatic test_reg_access();
    bit [31:0] data;
    bit [3:0] strb;
    longint writes;
    watchdog_ticks = 60_000;
    writes = 0;
    foreach (model.map[i]) begin
      if (model.map[i].access != AccRw || model.map[i].addr inside {RegCtrl, RegTps}) continue;
      for (longint k = 0; k < 6; k++) begin
        data = $urandom();
        strb = k == 0 ? 4'hF : 4'($urandom_range(0, 15));
        wr(model.map[i].addr, data, strb);
        rd_only(model.map[i].addr);
        writes++;
      end
      wr(model.map[i].addr, 32'hFFFF_FFFF);
      rd_only(model.map[i].addr);
      wr(model.map[i].addr, 32'h0);
      rd_only(model.map[i].addr);
    end

    // TPS far above any position the time scale has reached, then back
    for (longint k = 0; k < 4; k++) begin
      wr(RegTps, 32'h0100_0000 | $urandom(), k == 0 ? 4'hF : 4'hC | 4'($urandom_range(0, 3)));
      rd_only(RegTps);
      writes++;
    end
    wr(RegTps, 32'd8192);
    rd_only(RegTps);

    // CTRL without EN and POL, so nothing starts and no edge appears
    for (longint k = 0; k < 8; k++) begin
      data = $urandom() & ~((32'd1 << CtrlEn) | (32'd1 << CtrlPol));
      wr(RegCtrl, data, 4'($urandom_range(1, 15)));
      rd_only(RegCtrl);
      writes++;
    end
    wr(RegCtrl, 32'h0);

    // counters clear on any write, QERR shows the last write
    for (int c = 0; c < NumCounters; c++) begin
      wr(RegGlitchCnt + 12'(4 * c), $urandom(), 4'($urandom_range(1, 15)));
      rd_only(RegGlitchCnt + 12'(4 * c));
    end
    wr(RegQerr, 32'h0A02_1234);
    rd_only(RegQerr);
    wr(RegQerr, 32'h0503_FFFF);
    rd_only(RegQerr);
    for (int k = 0; k < 6; k++) begin
      wr(RegQerr, $urandom(), 4'($urandom_range(1, 14)));
      wait_ticks(2);
      rd_only(RegQerr);
    end
    rd_only(RegStatus);
    rd_only(RegCmd);
    rd_only(RegSecSet);

    // learned values, written while learning is not running
    wr(RegALo, 32'h89AB_CDEF);
    wr(RegAHi, 32'h0000_8123);
    rd_only(RegALo);
    rd_only(RegAHi);
    rd_only(RegWinCount);
    wr(RegDLo, 32'h1357_9BDF);
    wr(RegDHi, 32'h0000_7FFE);
    rd_only(RegDLo);
    rd_only(RegDHi);
    rd_only(RegStatus);
    rd(RegAHi, data);
    if (data !== 32'hFFFF_8123) fail($sformatf("A_HI 0x%08h, expected the sign-extended 0xFFFF8123", data));

    // partial writes keep the servo's bytes
    wr(RegALo, 32'h0000_0055, 4'h1);
    wr(RegAHi, 32'h0000_0042, 4'h1);
    wait_ticks(4);
    rd_only(RegALo);
    rd_only(RegAHi);
    rd_only(RegWinCount);
    expect_irq(IrqLearned, 1'b0, "a write of d sets LEARNED without an interrupt");
    read_all();
    $display("METRIC rw_writes=%0d", writes);
  endtask

  // unmapped addresses and writes to read-only registers
  task automatic test_reg_errors();
    bit [11:0] unmapped[$];
    bit [31:0] data;
    longint refused_count;
    watchdog_ticks = 30_000;
    setup_basic(8192, 3, 3);
    refused_count = 0;
    unmapped = '{12'h0DC, 12'h0E0, 12'h0FC, 12'h100, 12'h200, 12'h400, 12'h800, 12'hFFC};
    foreach (unmapped[i]) begin
      wr_expect(unmapped[i], 32'hFFFF_FFFF, 1'b1, $sformatf("write to unmapped 0x%03h", unmapped[i]));
      rd(unmapped[i], data);
      if (last_err !== 1'b1 || data !== 32'h0)
        fail($sformatf("read of unmapped 0x%03h: pslverr %b, data 0x%08h", unmapped[i], last_err, data));
      refused_count += 2;
    end
    foreach (model.map[i]) begin
      if (model.map[i].access != AccRo) continue;
      wr_expect(model.map[i].addr, 32'hFFFF_FFFF, 1'b1, $sformatf("write to read-only %s", model.map[i].name));
      rd_only(model.map[i].addr);
      refused_count++;
    end
    read_all();
    $display("METRIC refused_accesses=%0d", refused_count);
  endtask

  // each refusal of the register rules, then the same write where it is allowed
  task automatic test_refusals();
    bit [31:0] ctrl_run;
    bit [31:0] data;
    watchdog_ticks = 200_000;

    // TPS range, while the time scale is still below the new second
    wr_expect(RegTps, 32'd4095, 1'b1, "TPS 4095");
    wr_expect(RegTps, 32'h0000_0FFF, 1'b1, "TPS 0xFFF");
    wr_expect(RegTps, 32'd4096, 1'b0, "TPS 4096");
    wr_expect(RegTps, 32'h0000_0000, 1'b1, "TPS 0");
    wr(RegTps, 32'h0000_0FFF, 4'h2);
    if (last_err !== 1'b1) fail("TPS byte write that leaves 0xF00 not refused");
    wr_expect(RegTps, 32'd8192, 1'b0, "TPS 8192");
    wr(RegPpsWidth, 32'd64);
    wr(RegPulseCfg, (32'd15 << LosSlotsLsb) | 32'd3);
    wr(RegIrqEn, AllIrq);

    // field ranges
    wr_expect(RegKp, 32'h2F00_0001, 1'b1, "KP shift -17");
    wr_expect(RegKp, 32'h3000_0001, 1'b0, "KP shift -16");
    wr_expect(RegKi, 32'h2000_0001, 1'b1, "KI shift -32");
    wr_expect(RegKf, 32'h1F00_0001, 1'b0, "KF shift 31");
    wr_expect(RegLearn, 32'h0000_0301, 1'b1, "LEARN W 1");
    wr_expect(RegLearn, 32'h0000_0311, 1'b1, "LEARN W 17");
    wr_expect(RegLearn, 32'h0000_0302, 1'b0, "LEARN W 2");
    wr_expect(RegLearn, 32'h0000_0310, 1'b0, "LEARN W 16");
    wr_expect(RegPulseCfg, 32'h0000_0003, 1'b1, "LOS_SLOTS 0");
    wr_expect(RegPulseCfg, 32'h0001_0003, 1'b0, "LOS_SLOTS 1");
    wr(RegPulseCfg, 32'h0000_0003, 4'h1);
    if (last_err !== 1'b0) fail("PULSE_CFG byte write keeping LOS_SLOTS refused");
    wr(RegPulseCfg, 32'h0000_0003, 4'h4);
    if (last_err !== 1'b1) fail("PULSE_CFG byte write clearing LOS_SLOTS not refused");
    wr(RegPulseCfg, (32'd15 << LosSlotsLsb) | 32'd3);
    rd(RegCtrl + 12'd1, data);
    if (last_err !== 1'b1) fail("read of CTRL + 1 not refused");
    wr_expect(RegCtrl + 12'd2, 32'hFFFF_FFFF, 1'b1, "write to CTRL + 2");
    rd_only(RegCtrl);

    // learned values while OFF
    wr_expect(RegALo, 32'h1000, 1'b0, "A_LO while OFF");
    wr_expect(RegAHi, 32'h0, 1'b0, "A_HI while OFF");

    // EN alone makes the servo not off, before the mode moves
    wr(RegCtrl, (32'd1 << CtrlGnssOk) | (32'd1 << CtrlEn));
    wr_expect(RegTps, 32'd8192, 1'b1, "TPS right after EN");
    wr_expect(RegCtrl, (32'd1 << CtrlGnssOk) | (32'd1 << CtrlEn) | (32'd1 << CtrlSteer), 1'b1,
              "STEER right after EN");
    wr(RegCtrl, 32'd1 << CtrlGnssOk);
    wait_ticks(20);
    expect_mode(GM_OFF, "EN cleared with no routine");

    // servo running
    setup_servo(1'b0, 1, 1, 3, 2, 32'h00FF_FFFF, 1'b0);
    expect_mode(GM_ACQUIRE, "after EN");
    ctrl_run = model.rw[RegCtrl];
    wr_expect(RegCtrl, ctrl_run & ~(32'd1 << CtrlSteer), 1'b1, "STEER change while ACQUIRE");
    wr_expect(RegCtrl, ctrl_run | (32'd1 << CtrlHoldEn), 1'b0, "CTRL change keeping STEER while ACQUIRE");
    wr_expect(RegCtrl, ctrl_run, 1'b0, "CTRL back");
    wr_expect(RegTps, 32'd8192, 1'b1, "TPS while ACQUIRE");
    wr_expect(RegCmd, 32'h1 << CmdTodStep, 1'b1, "CMD.TOD_STEP while ACQUIRE");
    wr_expect(RegCmd, 32'h1 << CmdSlewStart, 1'b1, "CMD.SLEW_START while ACQUIRE");
    wr_expect(RegCmd, 32'h1 << CmdSlewStop, 1'b1, "CMD.SLEW_STOP while ACQUIRE");
    wr_expect(RegSecSet, 32'd77, 1'b1, "SEC_SET while ACQUIRE");

    // learning: TRACK, locked, LEARN_EN
    pulse_in_next_slot(256 * 10);
    pulse_in_next_slot(256 * 10);
    pulse_in_next_slot(256 * 10);
    expect_mode(GM_TRACK, "after the frequency count");
    if (!model.locked) fail("testbench: the model did not lock");
    wr(RegCtrl, ctrl_run | (32'd1 << CtrlLearnEn));
    pulse_in_next_slot(256 * 10);
    rd(RegStatus, data);
    if (!data[StatLearning]) fail("STATUS.LEARNING low with TRACK, lock and LEARN_EN");
    wr_expect(RegALo, 32'h2000, 1'b1, "A_LO while learning");
    wr_expect(RegAHi, 32'h1, 1'b1, "A_HI while learning");
    wr_expect(RegDLo, 32'h2000, 1'b1, "D_LO while learning");
    wr_expect(RegDHi, 32'h1, 1'b1, "D_HI while learning");
    wr(RegCtrl, ctrl_run);
    pulse_in_next_slot(256 * 10);
    wr_expect(RegALo, 32'h2000, 1'b0, "A_LO with learning stopped while TRACK");
    wr_expect(RegAHi, 32'h0, 1'b0, "A_HI with learning stopped while TRACK");
    wr_expect(RegDLo, 32'h2000, 1'b0, "D_LO with learning stopped while TRACK");
    wr_expect(RegDHi, 32'h1, 1'b0, "D_HI with learning stopped while TRACK");

    // OFF again: the same writes are taken
    wr(RegCtrl, ctrl_run & ~(32'd1 << CtrlEn));
    wait_routines(2000);
    wait_ticks(20);
    expect_mode(GM_OFF, "after EN cleared");
    wr_expect(RegCtrl, ctrl_run & ~(32'd1 << CtrlEn) & ~(32'd1 << CtrlSteer), 1'b0, "STEER change while OFF");
    wr_expect(RegStepTicks, 32'd0, 1'b0, "STEP_TICKS");
    wr_expect(RegStepFine, 32'd0, 1'b0, "STEP_FINE");
    wr_expect(RegCmd, 32'h1 << CmdTodStep, 1'b0, "CMD.TOD_STEP while OFF");
    wait_ticks(4);
    rd(RegTodTicks, data);
    wr_expect(RegSecSet, 32'd77, 1'b0, "SEC_SET while OFF");
    wait_ticks(4);
    rd_only(RegTodTicks);
    rd_only(RegTodSec);
    if (model.tod.ticks < model.tps() - 20) wr_expect(RegTps, 32'd8192, 1'b0, "TPS while OFF");

    // slew armed, then running: EN refused; after SLEW_STOP and after the end, taken
    wr(RegSlewRate, 32'd0);
    wr(RegSlewTicks, 32'd100_000);
    wr_expect(RegCmd, 32'h1 << CmdSlewStart, 1'b0, "CMD.SLEW_START while OFF");
    wait_ticks(4);
    rd(RegStatus, data);
    if (!data[StatSlewActive]) fail("STATUS.SLEW_ACTIVE low with a slew armed");
    wr_expect(RegCtrl, model.rw[RegCtrl] | (32'd1 << CtrlEn), 1'b1, "EN with a slew armed");
    wait_close();
    wait_routines(1000);
    rd(RegStatus, data);
    if (!data[StatSlewActive]) fail("STATUS.SLEW_ACTIVE low with a slew running");
    wr_expect(RegCtrl, model.rw[RegCtrl] | (32'd1 << CtrlEn), 1'b1, "EN with a slew running");
    wr_expect(RegCmd, 32'h1 << CmdSlewStop, 1'b0, "CMD.SLEW_STOP while OFF");
    wait_ticks(4);
    rd(RegStatus, data);
    if (data[StatSlewActive]) fail("STATUS.SLEW_ACTIVE high after SLEW_STOP");
    wr(RegSlewTicks, 32'd3000);
    wr_expect(RegCmd, 32'h1 << CmdSlewStart, 1'b0, "CMD.SLEW_START, short");
    wait_close();
    wait_routines(1000);
    wr_expect(RegCtrl, model.rw[RegCtrl] | (32'd1 << CtrlEn), 1'b1, "EN with a short slew running");
    wait_ticks(3100);
    rd(RegStatus, data);
    if (data[StatSlewActive]) fail("STATUS.SLEW_ACTIVE high after the slew's length");
    wr_expect(RegCtrl, model.rw[RegCtrl] | (32'd1 << CtrlEn), 1'b0, "EN after the slew ended");
    wait_ticks(8);
    expect_mode(GM_ACQUIRE, "EN after the slew");
    read_all();
  endtask

  // a slew of length 0, armed until the next load, which starts nothing
  task automatic test_slew_empty();
    bit [31:0] data;
    watchdog_ticks = 100_000;
    setup_basic(8192, 3, 15);
    wr(RegSlewRate, 32'h7FFF_FFFF);
    wr(RegSlewTicks, 32'd0);
    wr_expect(RegCmd, 32'h1 << CmdSlewStart, 1'b0, "CMD.SLEW_START with SLEW_TICKS 0");
    wait_ticks(4);
    rd(RegStatus, data);
    wait_close();
    wait_routines(1000);
    rd(RegStatus, data);
    if (data[StatSlewActive]) fail("STATUS.SLEW_ACTIVE high after the load of an empty slew");
    wait_close();
    wait_routines(1000);
    read_all();
  endtask

  // slews that meet the load ticks of the OFF close routines
  task automatic test_slew_loads();
    bit [31:0] data;
    watchdog_ticks = 200_000;
    setup_basic(8192, 3, 15);
    wr(RegSlewRate, 32'h7FFF_FFFF);

    // a slew over two more loads
    wr(RegSlewTicks, 32'd20_000);
    wr_expect(RegCmd, 32'h1 << CmdSlewStart, 1'b0, "CMD.SLEW_START over two loads");
    for (int k = 0; k < 3; k++) begin
      wait_close();
      wait_routines(1000);
      rd_only(RegTodTicks);
      rd(RegStatus, data);
      if (!data[StatSlewActive]) fail($sformatf("STATUS.SLEW_ACTIVE low at load %0d of the slew", k));
    end
    wait_close();
    wait_routines(1000);
    rd(RegStatus, data);
    if (data[StatSlewActive]) fail("STATUS.SLEW_ACTIVE high after the slew's length");

    // slews of about one second, ending from four ticks before to four after the next load
    for (int offset = -4; offset <= 4; offset++) begin
      wr(RegSlewTicks, 8192 + offset);
      wr_expect(RegCmd, 32'h1 << CmdSlewStart, 1'b0, "CMD.SLEW_START of one second");
      wait_close();
      wait_routines(1000);
      wait_close();
      wait_routines(1000);
      wait_ticks(8);
      rd_only(RegTodTicks);
      rd(RegStatus, data);
      if (data[StatSlewActive]) fail($sformatf("STATUS.SLEW_ACTIVE high after a slew of %0d ticks", 8192 + offset));
    end
    read_all();
  endtask

  // write-one-to-clear, enables and the interrupt line
  task automatic test_irq();
    bit [31:0] data;
    watchdog_ticks = 150_000;
    setup_basic(8192, 3, 2);
    wr(RegIrqEn, 32'h0);

    // PULSE and SAW_MISS from a pulse without a report, LOS from two empty slots
    pulse_in_next_slot(256 * 100);
    rd(RegIrqRaw, data);
    if (data[IrqPulse] !== 1'b1 || data[IrqSawMiss] !== 1'b1) fail($sformatf("IRQ_RAW 0x%03h after a pulse", data));
    if (irq !== 1'b0) fail("irq_o high with IRQ_EN clear");
    rd_only(RegIrqStatus);
    wr(RegIrqEn, 32'h1 << IrqSawMiss);
    wait_ticks(3);
    if (irq !== 1'b1) fail("irq_o low with SAW_MISS raw and enabled");
    rd_only(RegIrqStatus);
    wr(RegIrqRaw, 32'h1 << IrqPulse);
    wait_ticks(3);
    if (irq !== 1'b1) fail("irq_o low after clearing another bit");
    rd_only(RegIrqRaw);

    // a W1C on an unstrobed byte lane and a zero write leave the bits
    wr(RegIrqRaw, 32'h1 << IrqSawMiss, 4'hD);
    rd_only(RegIrqRaw);
    wr(RegIrqRaw, 32'h0);
    rd_only(RegIrqRaw);
    wr(RegIrqRaw, 32'h1 << IrqSawMiss);
    wait_ticks(3);
    if (irq !== 1'b0) fail("irq_o high after its only bit was cleared");
    rd_only(RegIrqRaw);

    // LOS
    wr(RegIrqEn, 32'h1 << IrqLos);
    while (!model.los) begin
      @(negedge clk);
      #1;
    end
    wait_ticks(6);
    rd(RegIrqRaw, data);
    if (!data[IrqLos]) fail("LOS not raised after two empty slots");
    if (irq !== 1'b1) fail("irq_o low with LOS raw and enabled");
    rd_only(RegStatus);
    wr(RegIrqEn, 32'h0);
    wait_ticks(3);
    if (irq !== 1'b0) fail("irq_o high after IRQ_EN cleared");
    wr(RegIrqEn, AllIrq);
    wr(RegIrqRaw, AllIrq);
    rd_only(RegIrqRaw);
    rd_only(RegIrqStatus);
    wait_ticks(3);
    if (irq !== 1'b0) fail("irq_o high with every bit cleared");

    // LOS stays as a status bit while its interrupt bit is cleared, and falls on the next pulse
    rd(RegStatus, data);
    if (!data[StatLos]) fail("STATUS.LOS low during loss of signal");
    pulse_in_next_slot(256 * 100);
    rd(RegStatus, data);
    if (data[StatLos]) fail("STATUS.LOS high after an accepted pulse");
    read_all();
  endtask

  // a W1C write in the tick in which an event sets the same bit
  task automatic test_irq_collision();
    bit [31:0] data;
    longint close_tick;
    longint delta;
    longint outcome[int];
    watchdog_ticks = 400_000;
    setup_basic(8192, 3, 1);
    for (delta = -3; delta <= 4; delta++) begin
      // an accepted pulse clears LOS, then the next empty slot raises it
      pulse_in_next_slot(256 * 100);
      wr(RegIrqRaw, 32'h1 << IrqLos);
      close_tick = next_close_tick();
      if (model.slot_filled) close_tick += model.tps();
      wr_at(close_tick + model.lat.front_event + model.lat.front_irq - 1 + delta, RegIrqRaw, 32'h1 << IrqLos);
      wait_ticks(8);
      rd(RegIrqRaw, data);
      outcome[int'(delta)] = longint'(data[IrqLos]);
      if (delta == 0 && data[IrqLos] !== model.lat.event_wins)
        fail($sformatf("W1C in the tick LOS is set: IRQ_RAW.LOS %b, the event must %s", data[IrqLos],
                       model.lat.event_wins ? "win" : "lose"));
    end
    foreach (outcome[d]) $display("collision offset %0d: LOS bit %0d", d, outcome[d]);
    $display("METRIC w1c_collision_bit=%0d", outcome[0]);

    // the same for PULSE, set by the servo in the tick after the load tick
    for (delta = -1; delta <= 1; delta++) begin
      longint detect;
      longint load_tick;
      wait_close();
      wait_routines(1000);
      clear_irq();
      detect = model.now + 100;
      load_tick = detect + model.min_high() - 1 + model.lat.front_event + PulseOffLatency.event_to_load;
      pulse_detected_at(detect);
      wr_at(load_tick + delta, RegIrqRaw, 32'h1 << IrqPulse);
      wait_ticks(8);
      rd(RegIrqRaw, data);
      if (model.pulse_done_ticks.size() == 0 || model.pulse_done_ticks[$] != load_tick)
        fail($sformatf("PULSE routine did not load in tick %0d", load_tick));
      if (delta <= 0 && data[IrqPulse] !== 1'b1)
        fail($sformatf("W1C %0d ticks from the PULSE load tick cleared the bit", delta));
      if (delta > 0 && data[IrqPulse] !== 1'b0)
        fail($sformatf("W1C %0d ticks after the PULSE load tick left the bit", delta));
    end

    // a counter cleared in the tick its event counts reads 1
    for (delta = -1; delta <= 1; delta++) begin
      longint detect;
      longint event_tick;
      wait_close();
      wait_routines(1000);
      detect = model.now + 100;
      event_tick = detect + model.min_high() - 1 + model.lat.front_event;
      pulse_detected_at(detect);
      wr_at(event_tick + delta, RegPulseCnt, 32'h0);
      wait_ticks(8);
      rd(RegPulseCnt, data);
      if (data !== (delta <= 0 ? 32'd1 : 32'd0))
        fail($sformatf("PULSE_CNT %0d after a clear %0d ticks from its event, expected %0d", data, delta,
                       delta <= 0 ? 1 : 0));
    end
  endtask

  // stamps at random positions with the servo OFF
  task automatic stamps(int count, bit osc, longint bias, bit polarity);
    longint te;
    longint span;
    watchdog_ticks = 60_000 + longint'(count) * 20_000;
    pol = polarity;
    gnss_pps = pol;
    setup_basic(8192, 3, 15);
    wr(RegYBiasLo, 32'(bias));
    wr(RegYBiasHi, 32'(bias >>> 32));
    wr(RegCtrl, (32'd1 << CtrlGnssOk) | (32'(osc) << CtrlSteer) | (32'(polarity) << CtrlPol));
    wr(RegDelay, 32'h00FF_F000);
    span = model.tps() * 128 - 256 * 40;
    for (int k = 0; k < count; k++) begin
      longint detect;
      te = longint'($urandom_range(0, 32'(2 * span))) - span;
      wait_close();
      wait_ticks(4);
      pulse_te(te, 16, detect);
      at_tick(detect);
      wait_pulse_irq();
      read_pulse_regs();
      clear_irq(32'h1 << IrqPulse);
      wait_routines(1000);
    end
    rd_only(RegYLo);
    rd_only(RegYHi);
    rd_only(RegTodTicks);
    rd_only(RegTodSec);
    read_counters();
    $display("METRIC stamps_checked=%0d", count);
  endtask

  // pulses with their stamps close to the edges of the second
  task automatic test_stamps_edge();
    longint targets[$];
    longint half;
    watchdog_ticks = 600_000;
    setup_basic(8192, 3, 15);
    wr(RegYBiasLo, 32'h5678_9ABC);
    wr(RegYBiasHi, 32'h0000_0003);
    half = model.tps() * 128;
    for (longint k = 0; k < 8; k++) begin
      targets.push_back(half - 256 * 3 + 96 * k);
      targets.push_back(-half + 64 * k);
    end
    // around the close, the pulse qualifies on either side of it
    for (longint k = 0; k < 6; k++) targets.push_back(half - 256 * (6 - k) - 100);
    foreach (targets[i]) begin
      wait_close();
      wait_ticks(4);
      begin
        longint detect;
        if (targets[i] < 0) begin
          // the place is just after this close, so the pulse goes a whole second later
          wait_ticks(model.tps() / 4);
        end
        pulse_te(targets[i], 16, detect);
        at_tick(detect + 20);
      end
      wait_routines(1000);
      clear_irq(32'h1 << IrqPulse);
      read_pulse_regs();
      read_counters();
    end
    $display("METRIC edge_stamps=%0d", targets.size());
  endtask

  // stamps exactly on the edges of te: with y = 2^-8 the position gains 257 phase units a tick
  // and no fraction below them, so a software step of j sixteenths can place any stamp exactly
  task automatic test_stamps_boundary();
    longint units;
    longint targets[$];
    longint target;
    longint phase_now;
    longint found_k;
    longint found_j;
    longint need;
    bit [31:0] data;
    watchdog_ticks = 400_000;
    setup_basic(8192, 3, 15);
    wr(RegYBiasLo, 32'h0000_0000);
    wr(RegYBiasHi, 32'h0000_1000);
    wait_close();
    wait_routines(1000);
    wait_close();
    wait_routines(1000);
    units = model.tps() * 256;
    targets = '{-model.tps() * 128, model.tps() * 128 - 1, -model.tps() * 128 + 1, 0, -1, model.tps() * 128 - 256};
    foreach (targets[i]) begin
      wait_close();
      wait_routines(1000);
      if (model.tod.inc_prev != (longint'(1) <<< 44) || model.tod.inc_now != (longint'(1) <<< 44))
        fail("testbench: the increment is not 2^-8");
      if ((model.tod.frac & ((longint'(1) <<< 44) - 1)) != 0) fail("testbench: fraction below a phase unit");
      target = targets[i] + 384;
      if (target < 0) target += units;
      phase_now = model.tod.phase();
      found_k = -1;
      found_j = 0;
      for (longint k = 40; k < 40 + model.tps(); k++) begin
        need = (target - phase_now - 257 * k) % units;
        if (need < 0) need += units;
        if (need % 16 == 0 && need / 16 < 257) begin
          found_k = k;
          found_j = need / 16;
          break;
        end
      end
      if (found_k < 0) begin
        fail($sformatf("testbench: no place for te %0d", targets[i]));
        continue;
      end
      found_k += model.now;
      wr(RegStepTicks, 32'(found_j / 16));
      wr(RegStepFine, 32'(found_j % 16));
      wr(RegCmd, 32'h1 << CmdTodStep);
      if (model.now + 4 > found_k) fail("testbench: the step comes after the pulse");
      pulse_detected_at(found_k);
      at_tick(found_k + 10);
      wait_routines(1000);
      if (model.pulses[$].te != targets[i])
        fail($sformatf("testbench: the model stamps %0d, aimed at %0d", model.pulses[$].te, targets[i]));
      rd(RegTeLo, data);
      if (data !== 32'(targets[i])) fail($sformatf("TE_LO 0x%08h for a pulse at te %0d", data, targets[i]));
      read_pulse_regs();
    end
    $display("METRIC boundary_stamps=%0d", targets.size());
  endtask

  // MIN_HIGH qualification and glitches
  task automatic test_min_high();
    longint detect;
    longint glitches;
    watchdog_ticks = 400_000;
    setup_basic(8192, 5, 15);
    glitches = 0;
    for (longint k = 0; k < 4; k++) begin
      wait_close();
      wait_ticks(100);
      detect = now_tick() + 200;
      pulse_detected_at(detect, 4);
      glitches++;
      pulse_detected_at(detect + 20, 1);
      glitches++;
      pulse_detected_at(detect + 40, 5 + k);
      at_tick(detect + 60);
      wait_routines(1000);
      read_pulse_regs();
      read_counters();
    end
    expect_counter(CntGlitch, glitches, "glitches at MIN_HIGH 5");

    // MIN_HIGH 1 and 0 both take a pulse one tick wide
    for (int setting = 1; setting >= 0; setting--) begin
      wr(RegPulseCfg, (32'd15 << LosSlotsLsb) | setting);
      wait_close();
      wait_ticks(100);
      detect = now_tick() + 100;
      pulse_detected_at(detect, 1);
      at_tick(detect + 10);
      wait_routines(1000);
      read_pulse_regs();
      read_counters();
    end

    // a pulse that drops one tick short, then a long one in the same slot
    wr(RegPulseCfg, (32'd15 << LosSlotsLsb) | 32'd12);
    wait_close();
    wait_ticks(100);
    detect = now_tick() + 100;
    pulse_detected_at(detect, 11);
    pulse_detected_at(detect + 30, 12);
    at_tick(detect + 60);
    wait_routines(1000);
    read_pulse_regs();
    read_counters();
    // POL written while a pulse waits for qualification: dropped, no glitch, no edge
    wr(RegPulseCfg, (32'd15 << LosSlotsLsb) | 32'd40);
    wait_close();
    wait_ticks(100);
    detect = model.now + 100;
    pulse_detected_at(detect, 60);
    wr_at(detect + 10, RegCtrl, (32'd1 << CtrlGnssOk) | (32'd1 << CtrlPol));
    at_tick(detect + 150);
    read_pulse_regs();
    read_counters();
    wr(RegCtrl, 32'd1 << CtrlGnssOk);
    wait_ticks(100);
    wait_routines(1000);
    read_pulse_regs();
    read_counters();
    $display("METRIC glitches=%0d", model.counters[CntGlitch]);
  endtask

  // every slot closes once across software steps and seconds loads
  task automatic software_step(longint position, bit [31:0] step);
    wr(RegStepTicks, step);
    wr(RegStepFine, 32'd0);
    while (model.tod.ticks != position - 2) begin
      @(negedge clk);
      #1;
    end
    wr(RegCmd, 32'h1 << CmdTodStep);
  endtask

  task automatic test_slots_step();
    longint empties;
    longint detect_step;
    longint half;
    bit [31:0] data;
    watchdog_ticks = 400_000;
    setup_basic(8192, 3, 2);
    half = model.tps() / 2;

    // forward past TPS/2: the slot closes in the step's tick, once
    pulse_in_next_slot(256 * 50);
    rd(RegEmptyCnt, data);
    empties = longint'(data);
    wait_close();
    software_step(half - 300, 600);
    wait_ticks(10);
    rd(RegEmptyCnt, data);
    if (longint'(data) != empties + 1) fail($sformatf("EMPTY %0d after a step forward past TPS/2, expected %0d", data, empties + 1));
    rd_only(RegStatus);
    wait_close();
    wait_ticks(10);
    rd(RegEmptyCnt, data);
    if (longint'(data) != empties + 2) fail($sformatf("EMPTY %0d a second later, expected %0d", data, empties + 2));
    rd_only(RegStatus);
    rd_only(RegIrqRaw);

    // back before TPS/2 after the close: no second close
    pulse_in_next_slot(256 * 50);
    rd(RegEmptyCnt, data);
    empties = longint'(data);
    wait_close();
    software_step(half + 300, -600);
    wait_ticks(700);
    rd(RegEmptyCnt, data);
    if (longint'(data) != empties) fail($sformatf("EMPTY %0d after a step back before TPS/2, expected %0d", data, empties));
    begin
      longint detect;
      pulse_te(256 * 50, 16, detect);
      at_tick(detect + 20);
      wait_routines(1000);
      wait_close();
      wait_routines(1000);
    end
    read_pulse_regs();
    rd(RegEmptyCnt, data);
    if (longint'(data) != empties) fail($sformatf("EMPTY %0d after the next pulse, expected %0d", data, empties));

    // across the second, both ways, with pulses in the slots around
    wait_close();
    software_step(model.tps() - 100, 400);
    pulse_in_next_slot(256 * 20);
    read_pulse_regs();
    wait_close();
    software_step(200, -500);
    pulse_in_next_slot(-256 * 20);
    read_pulse_regs();
    read_counters();

    // seconds loads before and after TPS/2, forward and back
    wait_close();
    while (model.tod.ticks != 1000) begin
      @(negedge clk);
      #1;
    end
    wr(RegSecSet, 32'd1000);
    pulse_in_next_slot(256 * 30);
    read_pulse_regs();
    wait_ticks(100);
    wr(RegSecSet, 32'd2000);
    pulse_in_next_slot(256 * 30);
    read_pulse_regs();
    wait_ticks(100);
    wr(RegSecSet, 32'd5);
    pulse_in_next_slot(-256 * 30);
    read_pulse_regs();
    rd_only(RegTodTicks);
    rd_only(RegTodSec);
    read_counters();
    rd_only(RegStatus);

    // a seconds load after the close re-bases to the new second itself
    wait_close();
    wait_routines(1000);
    rd(RegEmptyCnt, data);
    empties = longint'(data);
    wr(RegSecSet, 32'd3000);
    wait_ticks(10);
    rd(RegEmptyCnt, data);
    if (longint'(data) != empties) fail($sformatf("EMPTY %0d after SEC_SET past TPS/2, expected %0d", data, empties));
    pulse_in_next_slot(256 * 30);
    read_pulse_regs();
    rd(RegSlot, data);
    if (data != 3002) fail($sformatf("SLOT %0d after SEC_SET 3000 past TPS/2, expected 3002", data));

    // a step from below TPS/2 across the end of the second: half a tick of fraction first, so the
    // largest step allowed carries the position past the wrap
    wait_close();
    wait_routines(1000);
    wr(RegStepTicks, 32'd0);
    wr(RegStepFine, 32'd8);
    wr(RegCmd, 32'h1 << CmdTodStep);
    wait_ticks(4);
    if (model.tod.frac != (longint'(1) <<< 51)) fail("testbench: no half tick of fraction after the fine step");
    rd(RegEmptyCnt, data);
    empties = longint'(data);
    wr(RegStepTicks, 32'(model.tps() / 2 - 1));
    wr(RegStepFine, 32'd15);
    // access in tick n + 2, so the step is added in the update from X(n + 3) = TPS/2 - 1/2
    while (model.tod.ticks != model.tps() / 2 - 4) begin
      @(negedge clk);
      #1;
    end
    wr(RegCmd, 32'h1 << CmdTodStep);
    wait_ticks(10);
    if (model.tod.ticks > 20) fail($sformatf("testbench: the step left the position at tick %0d", model.tod.ticks));
    rd(RegEmptyCnt, data);
    if (longint'(data) != empties + 1)
      fail($sformatf("EMPTY %0d after a step across the end of the second, expected %0d", data, empties + 1));
    pulse_te(256 * 100, 16, detect_step);
    at_tick(detect_step + 20);
    wait_routines(1000);
    read_pulse_regs();
    wait_close();
    wait_routines(1000);
    rd(RegEmptyCnt, data);
    if (longint'(data) != empties + 1)
      fail($sformatf("EMPTY %0d after the next close, expected %0d", data, empties + 1));
    read_counters();

    // slot numbers across the wrap of the seconds count
    wait_close();
    wait_routines(1000);
    wr(RegSecSet, 32'hFFFF_FFFE);
    for (int k = 0; k < 3; k++) begin
      pulse_in_next_slot(256 * 40);
      read_pulse_regs();
    end
    rd(RegSlot, data);
    if (data != 32'h0000_0002) fail($sformatf("SLOT 0x%08h after the seconds wrap, expected 2", data));
    read_counters();

    // a pulse qualified just before, in and just after the close tick
    for (longint offset = -1; offset <= 1; offset++) begin
      longint close_tick;
      longint slot_open;
      wait_close();
      wait_routines(1000);
      close_tick = next_close_tick();
      slot_open = (model.last_closed + 1) & 64'hFFFF_FFFF;
      pulse_detected_at(close_tick + offset - model.min_high() + 1);
      at_tick(close_tick + 40);
      wait_routines(1000);
      rd(RegSlot, data);
      if (data != 32'(offset < 0 ? slot_open : slot_open + 1))
        fail($sformatf("pulse qualified %0d ticks from the close in slot %0d, expected %0d", offset, data,
                       offset < 0 ? slot_open : slot_open + 1));
      read_pulse_regs();
    end
    $display("METRIC closes=%0d", model.closes.size());
  endtask

  // a jam of each sign in ACQUIRE, with pulses at a fixed true time
  task automatic jam_slots(bit forward);
    longint period;
    longint first_detect;
    longint te;
    longint empties;
    bit [31:0] data;
    watchdog_ticks = 300_000;
    setup_basic(8192, 3, 15);
    period = model.tps();
    setup_servo(1'b1, 2, 2, 3, 2, 256 * 64, 1'b0);

    // the place in the second, read where the pulses would fall with no jam
    te = forward ? -(model.tps() * 128 - 256 * 20) : model.tps() * 128 - 256 * 8;
    wait_close();
    wait_ticks(4);
    first_detect = detect_tick_for(te);
    for (longint k = 0; k < 7; k++) begin
      if (k == 1) begin
        rd(RegEmptyCnt, data);
        empties = longint'(data);
      end
      pulse_detected_at(first_detect + k * period);
      at_tick(first_detect + k * period + 24);
      wait_routines(1000);
      clear_irq(32'h1 << IrqPulse);
      read_pulse_regs();
      read_counters();
      rd_only(RegTodTicks);
      rd_only(RegTodSec);
    end
    if (model.jams.size() != 1) fail($sformatf("testbench: the model made %0d jams, expected 1", model.jams.size()));
    rd(RegIrqRaw, data);
    if (!data[IrqJam]) fail("no JAM interrupt");
    expect_counter(CntOutlier, 0, "outliers after the jam");
    expect_counter(CntEmpty, empties, "empty slots across the jam");
    expect_counter(CntDouble, 0, "double pulses across the jam");
    expect_mode(GM_TRACK, "after the jam");
    if (model.jams.size() > 0) $display("METRIC jam_sixteenths=%0d", model.jams[0]);
  endtask

  // a counter stops at 0xFFFF: one-tick glitches at MIN_HIGH 2
  task automatic test_count_saturate();
    bit [31:0] data;
    longint glitches;
    watchdog_ticks = 700_000;
    setup_basic(8192, 2, 15);
    wait_ticks(20);
    glitches = 65_540;
    for (longint k = 0; k < glitches; k++) begin
      #(Period / 2 + 7);
      drive_level(1'b1);
      #(Period);
      drive_level(1'b0);
      #(Period * 2 - Period / 2 - 7);
    end
    wait_ticks(10);
    pulses_driven += int'(glitches);
    rd(RegGlitchCnt, data);
    if (data !== 32'h0000_FFFF) fail($sformatf("GLITCH_CNT 0x%08h after %0d glitches, expected 0xFFFF", data, glitches));
    read_counters();
    wr(RegGlitchCnt, 32'h0);
    rd(RegGlitchCnt, data);
    if (data !== 32'h0) fail($sformatf("GLITCH_CNT 0x%08h after the clear", data));
    $display("METRIC glitches_driven=%0d", glitches);
  endtask

  // second pulse in a slot
  task automatic test_err_double();
    longint detect;
    watchdog_ticks = 200_000;
    setup_basic(8192, 3, 15);
    for (longint k = 0; k < 3; k++) begin
      wait_close();
      wait_ticks(200);
      detect = now_tick() + 100;
      pulse_detected_at(detect);
      pulse_detected_at(detect + 300 + 100 * k);
      if (k == 2) pulse_detected_at(detect + 1000);
      at_tick(detect + 1100);
      wait_routines(1000);
      read_pulse_regs();
      read_counters();
    end
    expect_counter(CntDouble, 4, "double pulses");
    expect_counter(CntPulses, 3, "accepted pulses");
  endtask

  // outliers in TRACK, and OUTLIER_CNT in a row
  task automatic test_err_outlier_track();
    bit [31:0] data;
    watchdog_ticks = 400_000;
    setup_basic(8192, 3, 15);
    setup_servo(1'b0, 1, 1, 3, 2, 1000, 1'b0);
    for (longint k = 0; k < 4; k++) pulse_in_next_slot(256 * 10);
    expect_mode(GM_TRACK, "before the outliers");
    clear_irq();
    pulse_in_next_slot(256 * 10 + 3000);
    pulse_in_next_slot(256 * 10 - 3000);
    read_counters();
    expect_mode(GM_TRACK, "after two outliers");
    pulse_in_next_slot(256 * 10 + 300);
    pulse_in_next_slot(256 * 10 + 3300);
    pulse_in_next_slot(256 * 10 - 2700);
    expect_mode(GM_TRACK, "after two outliers following an accepted pulse");
    pulse_in_next_slot(256 * 10 + 3300);
    wait_ticks(20);
    rd(RegIrqRaw, data);
    if (!data[IrqPhaseJump]) fail("no PHASE_JUMP after OUTLIER_CNT outliers");
    if (!data[IrqUnlock]) fail("no UNLOCK with the phase jump");
    expect_mode(GM_ACQUIRE, "after the phase jump");
    expect_counter(CntOutlier, 5, "outliers");
    read_pulse_regs();
    pulse_in_next_slot(256 * 40);
    read_pulse_regs();
    read_counters();

    // back to TRACK, then the window edge: with y = 0 every te is 128 modulo 256
    for (longint k = 0; k < 3; k++) pulse_in_next_slot(256 * 10);
    expect_mode(GM_TRACK, "before the window edge");
    wr(RegCounts, (32'd2 << ReacqCntLsb) | (32'd100 << OutlierCntLsb) | (32'd2 << UnlockCntLsb) | 32'd1);
    wr(RegWin, 32'd256 * 4);
    pulse_in_next_slot(256 * 10);
    pulse_in_next_slot(256 * 14);
    pulse_in_next_slot(256 * 10);
    expect_counter(CntOutlier, 5, "|te - ref| equal to WIN");
    wr(RegWin, 32'd256 * 4 - 1);
    pulse_in_next_slot(256 * 14);
    expect_counter(CntOutlier, 6, "|te - ref| one above WIN");
    wr(RegWin, 32'd256 * 4);
    pulse_in_next_slot(256 * 6);
    expect_counter(CntOutlier, 6, "|te - ref| equal to WIN below the reference");

    // an outlier, then a good pulse in the same slot: the second is a double pulse
    begin
      longint detect;
      longint doubles;
      bit [31:0] double_count;
      rd(RegDoubleCnt, double_count);
      doubles = longint'(double_count);
      wait_close();
      wait_ticks(20);
      detect = detect_tick_for(-256 * 40);
      pulse_detected_at(detect);
      at_tick(detect + 20);
      pulse_te(256 * 6, 16, detect);
      at_tick(detect + 40);
      wait_routines(1000);
      read_pulse_regs();
      expect_counter(CntDouble, doubles + 1, "good pulse after an outlier in the same slot");
      expect_counter(CntOutlier, 7, "outlier before the good pulse");
    end
    read_counters();
  endtask

  // outliers in HOLDOVER, entered with GNSS_OK low
  task automatic test_err_outlier_holdover();
    bit [31:0] data;
    bit [31:0] ctrl_run;
    watchdog_ticks = 400_000;
    setup_basic(8192, 3, 15);
    setup_servo(1'b0, 1, 1, 3, 3, 1000, 1'b1);
    for (longint k = 0; k < 4; k++) pulse_in_next_slot(256 * 10);
    rd(RegStatus, data);
    if (!data[StatLocked]) fail("not locked before holdover");
    ctrl_run = model.rw[RegCtrl];
    wr(RegCtrl, ctrl_run & ~(32'd1 << CtrlGnssOk));
    wait_close();
    wait_routines(1000);
    expect_mode(GM_HOLDOVER, "GNSS_OK low");
    expect_irq(IrqHoldover, 1'b1, "holdover entry");
    wr(RegCtrl, ctrl_run);
    pulse_in_next_slot(256 * 10 + 3000);
    pulse_in_next_slot(256 * 10);
    pulse_in_next_slot(256 * 10);
    pulse_in_next_slot(256 * 10 - 3000);
    expect_mode(GM_HOLDOVER, "an outlier restarts the count");
    expect_counter(CntOutlier, 2, "outliers in holdover");
    pulse_in_next_slot(256 * 10);
    pulse_in_next_slot(256 * 10);
    pulse_in_next_slot(256 * 10);
    wait_ticks(20);
    expect_irq(IrqRecover, 1'b1, "after REACQ_CNT pulses");
    expect_mode(GM_TRACK, "after recovery");
    read_counters();
    read_pulse_regs();

    // holdover through LOS: the reference is void, so a far pulse is taken, then checked against
    wr(RegPulseCfg, (32'd2 << LosSlotsLsb) | 32'd3);
    clear_irq();
    while (!model.los) begin
      @(negedge clk);
      #1;
    end
    wait_routines(1000);
    wait_ticks(10);
    expect_mode(GM_HOLDOVER, "LOS");
    expect_irq(IrqHoldover, 1'b1, "holdover entry on LOS");
    expect_irq(IrqLos, 1'b1, "LOS");
    pulse_in_next_slot(256 * 10 + 200_000);
    expect_mode(GM_HOLDOVER, "first pulse after LOS");
    pulse_in_next_slot(256 * 10);
    expect_counter(CntOutlier, 3, "pulse far from the new reference in holdover");
    rd(RegStatus, data);
    if (data[StatLos]) fail("LOS high after an accepted pulse");
    read_counters();
    read_pulse_regs();
  endtask

  // p2 checked against the window around the tick in which p1's jam moves the reference
  task automatic jam_window_once(longint offset, output bit outlier);
    bit [31:0] data;
    bit [31:0] ctrl_run;
    longint first_pulse;
    longint first_jam;
    longint detect;
    longint qualify;
    longint jam_tick;
    longint second_te;
    longint outliers;
    longint accepted;
    int start_pulse;
    pulse_rec_t second;

    start_pulse = model.pulses.size();
    setup_basic(4096, 8, 15);
    setup_servo(1'b0, 1, 1, 3, 1, 32'(model.tps() * 192), 1'b1);
    for (longint k = 0; k < 4; k++) pulse_in_next_slot(256 * 10);
    rd(RegStatus, data);
    if (!data[StatLocked]) fail("not locked before holdover");

    // holdover through GNSS_OK low, then back with JAM_EN set
    ctrl_run = model.rw[RegCtrl];
    wr(RegCtrl, ctrl_run & ~(32'd1 << CtrlGnssOk));
    wait_close();
    wait_routines(1000);
    expect_mode(GM_HOLDOVER, "GNSS_OK low");
    wr(RegCtrl, ctrl_run | (32'd1 << CtrlJamEn));
    wr(RegJamThr, 32'd16);
    clear_irq();

    // p1 just before the close recovers and jams by about -TPS/2 ticks, in its load tick q + 34
    first_pulse = longint'(model.pulses.size());
    first_jam = longint'(model.jams.size());
    wait_close();
    wait_ticks(4);
    detect = detect_tick_for(model.tps() * 128 - 256 * 20);
    qualify = detect + model.min_high() - 1;
    jam_tick = qualify + 34;
    pulse_detected_at(detect);

    // p2 after the close, detected before the jam and qualified at offset ticks from it
    pulse_detected_at(jam_tick + offset - model.min_high() + 1);
    at_tick(jam_tick + offset + 24);
    wait_routines(1000);
    read_pulse_regs();
    read_counters();

    if (longint'(model.pulses.size()) != first_pulse + 2 || longint'(model.jams.size()) != first_jam + 1) begin
      fail($sformatf("testbench: %0d pulses and %0d jams in the model, expected 2 and 1",
                     longint'(model.pulses.size()) - first_pulse, longint'(model.jams.size()) - first_jam));
      outlier = 1'b0;
      return;
    end
    if (!model.pulses[first_pulse].accepted) fail("testbench: the model rejects p1");
    if (model.jam_ticks[first_jam] != jam_tick)
      fail($sformatf("testbench: jam in tick %0d, expected %0d", model.jam_ticks[first_jam], jam_tick));
    second = model.pulses[first_pulse+1];
    if (second.tick - model.jam_ticks[first_jam] != offset)
      fail($sformatf("testbench: p2 qualified %0d ticks after the jam, expected %0d",
                     second.tick - model.jam_ticks[first_jam], offset));
    if (second.double_pulse || second.ignored) fail("testbench: p2 is not checked against the window");
    outlier = second.outlier;

    // outcome as the model has it
    outliers = 0;
    accepted = 0;
    for (int i = start_pulse; i < model.pulses.size(); i++) begin
      if (model.pulses[i].outlier) outliers++;
      if (model.pulses[i].accepted) accepted++;
    end
    expect_counter(CntOutlier, outliers, $sformatf("outliers, p2 at jam offset %0d", offset));
    expect_counter(CntPulses, accepted, $sformatf("accepted pulses, p2 at jam offset %0d", offset));
    rd(RegTeLo, data);
    second_te = longint'(data);
    rd(RegTeHi, data);
    second_te = (longint'($signed(data)) <<< 32) | second_te;
    if (second_te != second.te)
      fail($sformatf("TE %0d after p2 at jam offset %0d, model %0d", second_te, offset, second.te));
    $display("p2 at jam offset %0d: te %0d, %s", offset, second.te, outlier ? "outlier" : "accepted");
  endtask

  task automatic test_jam_window();
    bit outlier[longint];
    watchdog_ticks = 400_000;
    for (longint offset = -1; offset <= 3; offset++) begin
      if (offset > -1) apply_reset(2);
      jam_window_once(offset, outlier[offset]);
    end

    // the sweep must reach both sides of the reference move
    if (!outlier[0]) fail("testbench: the model accepts p2 against the reference before the jam");
    if (outlier[1]) fail("testbench: the model rejects p2 against the moved reference");
  endtask

  // EN cleared in HOLDOVER, after a holdover close
  task automatic test_holdover_off();
    bit [31:0] data;
    bit [31:0] ctrl_run;
    watchdog_ticks = 300_000;
    setup_basic(8192, 3, 15);
    setup_servo(1'b0, 1, 1, 3, 3, 1000, 1'b1);
    for (longint k = 0; k < 4; k++) pulse_in_next_slot(256 * 10);
    rd(RegStatus, data);
    if (!data[StatLocked]) fail("not locked before holdover");
    ctrl_run = model.rw[RegCtrl];
    wr(RegCtrl, ctrl_run & ~(32'd1 << CtrlGnssOk));
    wait_close();
    wait_routines(1000);
    expect_mode(GM_HOLDOVER, "GNSS_OK low");
    wait_close();
    wait_routines(1000);
    expect_mode(GM_HOLDOVER, "after a holdover close");

    wr(RegCtrl, ctrl_run & ~(32'd1 << CtrlGnssOk) & ~(32'd1 << CtrlEn));
    wait_routines(2000);
    wait_ticks(20);
    expect_mode(GM_OFF, "EN cleared in HOLDOVER");
    rd(RegStatus, data);
    if (data[StatLocked]) fail("LOCKED set after EN cleared in HOLDOVER");

    // pulses are measured again with GNSS_OK high, the servo off
    wr(RegCtrl, ctrl_run & ~(32'd1 << CtrlEn));
    pulse_in_next_slot(256 * 10);
    pulse_in_next_slot(256 * 12);
    expect_mode(GM_OFF, "pulses while OFF");
    read_pulse_regs();
    read_counters();
  endtask

  // LOS, its clearing, and the void reference after it
  task automatic test_los();
    bit [31:0] data;
    longint close_tick;
    watchdog_ticks = 400_000;
    setup_basic(8192, 3, 3);
    setup_servo(1'b0, 1, 1, 3, 3, 1000, 1'b0);
    for (longint k = 0; k < 4; k++) pulse_in_next_slot(256 * 10);
    expect_mode(GM_TRACK, "before the gap");
    clear_irq();
    while (model.empty_run < 2) begin
      wait_close();
      wait_ticks(10);
      rd(RegStatus, data);
      if (data[StatLos]) fail($sformatf("LOS after %0d empty slots of 3", model.empty_run));
    end
    close_tick = next_close_tick();
    at_tick(close_tick - 3);
    rd_only(RegStatus);
    wait_ticks(4);
    rd(RegStatus, data);
    if (!data[StatLos]) fail("no LOS at the third empty close");
    if (data[StatRefValid]) fail("reference still valid at LOS");
    expect_irq(IrqLos, 1'b1, "LOS");
    expect_mode(GM_TRACK, "LOS without holdover");

    // a pulse far from the old reference is taken
    pulse_in_next_slot(256 * 10 + 100_000);
    rd(RegStatus, data);
    if (data[StatLos]) fail("LOS still high after an accepted pulse");
    if (!data[StatRefValid]) fail("reference not valid after the first pulse");
    expect_counter(CntOutlier, 0, "outliers after LOS");
    read_pulse_regs();
    pulse_in_next_slot(256 * 10 + 100_000 + 400);
    pulse_in_next_slot(256 * 10);
    expect_counter(CntOutlier, 1, "outliers against the new reference");
    read_counters();
  endtask

  // GNSS_OK low: pulses ignored, slots empty
  task automatic test_gnss_ok_low();
    bit [31:0] data;
    watchdog_ticks = 300_000;
    setup_basic(8192, 3, 4);
    pulse_in_next_slot(256 * 20);
    read_pulse_regs();
    wr(RegCtrl, 32'h0);
    for (longint k = 0; k < 5; k++) begin
      pulse_in_next_slot(256 * (30 + k));
      read_pulse_regs();
      read_counters();
    end
    rd(RegStatus, data);
    if (!data[StatLos]) fail("no LOS with GNSS_OK low");
    expect_counter(CntPulses, 1, "pulses accepted");
    expect_counter(CntDouble, 0, "double pulses with GNSS_OK low");
    wr(RegCtrl, 32'h1 << CtrlGnssOk);
    pulse_in_next_slot(256 * 40);
    read_pulse_regs();
    read_counters();

    // an ignored pulse does not make a later one in the slot a double pulse
    begin
      longint detect;
      wait_close();
      wr(RegCtrl, 32'h0);
      wait_ticks(20);
      detect = model.now + 100;
      pulse_detected_at(detect);
      at_tick(detect + 40);
      read_pulse_regs();
      wr(RegCtrl, 32'h1 << CtrlGnssOk);
      pulse_detected_at(detect + 200);
      at_tick(detect + 260);
      wait_routines(1000);
      read_pulse_regs();
      expect_counter(CntDouble, 0, "pulse after an ignored one");
      expect_counter(CntPulses, 3, "pulse after an ignored one");
    end
  endtask

  // sawtooth pairing with its reports
  longint saw_corrected;
  longint saw_flagged;

  function automatic bit [31:0] qerr_word(longint err, longint slot);
    return (32'(slot & 15) << QerrTagLsb) | 32'(err & 32'h3FFFF);
  endfunction

  task automatic saw_pulse(longint te, int report, longint err);
    longint detect;
    longint slot;
    longint qualify;
    wait_close();
    wait_ticks(4);
    slot = (model.last_closed + 1) & 64'hFFFF_FFFF;
    detect = detect_tick_for(te);
    qualify = detect + model.min_high() - 1;
    pulse_detected_at(detect);
    case (report)
      0: wr(RegQerr, qerr_word(err, slot));
      1: ;
      2: begin
        wr(RegQerr, qerr_word(err + 999, slot));
        wr(RegQerr, qerr_word(err, slot));
      end
      3: wr(RegQerr, qerr_word(err, slot + 1));
      4: begin
        at_tick(qualify + 30);
        wr(RegQerr, qerr_word(err, slot));
      end
      default: ;
    endcase
    if (now_tick() < qualify + 30) at_tick(qualify + 30);
    wait_routines(1000);
    clear_irq(32'h1 << IrqPulse);
    read_pulse_regs();
    rd_only(RegQerr);
    if (model.pulses.size() > 0 && model.pulses[$].qerr_use) saw_corrected++;
    else saw_flagged++;
  endtask

  // a report written in ticks around the qualification tick
  task automatic saw_write_near(longint offset);
    longint detect;
    longint slot;
    longint qualify;
    wait_close();
    wait_ticks(40);
    slot = (model.last_closed + 1) & 64'hFFFF_FFFF;
    wr(RegQerr, qerr_word(-3000, slot));
    detect = now_tick() + 60;
    qualify = detect + model.min_high() - 1;
    pulse_detected_at(detect);
    wr_at(qualify - model.lat.qerr_write + offset, RegQerr, qerr_word(5000 + offset, slot + 1));
    at_tick(qualify + 30);
    wait_routines(1000);
    read_pulse_regs();
    rd_only(RegQerr);
    rd_only(RegOverwriteCnt);
  endtask

  task automatic saw_pairing(bit saw_req);
    longint errs[$];
    watchdog_ticks = 1_500_000;
    saw_corrected = 0;
    saw_flagged = 0;
    setup_basic(8192, 3, 15);
    wr(RegDelay, 32'h0000_0123);
    for (int sign = 0; sign < 2; sign++) begin
      wr(RegCtrl, (32'd1 << CtrlGnssOk) | (32'(saw_req) << CtrlSawReq) | (sign << CtrlSawSign));
      saw_pulse(256 * 30, 0, 12_345);
      saw_pulse(-256 * 30, 0, -131_072);
      saw_pulse(256 * 31, 0, 131_071);
      saw_pulse(256 * 32, 1, 0);
      saw_pulse(256 * 33, 2, 777);
      saw_pulse(256 * 34, 3, -555);
      saw_pulse(256 * 35, 0, 4321);
      saw_pulse(256 * 36, 4, 999);
      saw_pulse(256 * 37, 0, 1000);
      saw_pulse(256 * 38, 0, -2);
    end

    // a rejected double pulse between two reports
    begin
      longint detect;
      longint slot;
      wait_close();
      wait_ticks(20);
      slot = (model.last_closed + 1) & 64'hFFFF_FFFF;
      wr(RegQerr, qerr_word(1111, slot));
      detect = now_tick() + 40;
      pulse_detected_at(detect);
      at_tick(detect + 30);
      wr(RegQerr, qerr_word(2222, slot + 1));
      pulse_detected_at(detect + 200);
      at_tick(detect + 260);
      wait_routines(1000);
      read_pulse_regs();
      rd_only(RegQerr);
      saw_pulse(256 * 40, 1, 0);
      read_pulse_regs();
    end

    // a pulse rejected for its report leaves the slot to the double check
    begin
      longint detect;
      longint slot;
      wait_close();
      wait_ticks(20);
      slot = (model.last_closed + 1) & 64'hFFFF_FFFF;
      detect = model.now + 40;
      pulse_detected_at(detect);
      at_tick(detect + 30);
      wr(RegQerr, qerr_word(3333, slot));
      pulse_detected_at(detect + 200);
      at_tick(detect + 260);
      wait_routines(1000);
      read_pulse_regs();
      rd_only(RegQerr);
      read_counters();
    end

    // reports written around the acceptance tick
    for (longint offset = -2; offset <= 2; offset++) saw_write_near(offset);

    // no lock-up: reports and pulses in step again
    for (longint k = 0; k < 3; k++) saw_pulse(256 * 20, 0, 100 * k);
    read_counters();
    rd_only(RegStatus);
    $display("METRIC saw_corrected=%0d saw_flagged=%0d", saw_corrected, saw_flagged);
  endtask

  // when the registers show a qualified pulse and a close, from the tick of each
  function automatic int first_seen(bit seen[6]);
    for (int o = 0; o < 6; o++) if (seen[o]) return o;
    return -1;
  endfunction

  task automatic test_front_timing();
    bit [11:0] pulse_regs[5];
    string pulse_names[5];
    bit [11:0] close_regs[3];
    string close_names[3];
    bit seen[6];
    bit [31:0] data;
    bit [31:0] earlier;
    longint detect;
    longint qualify;
    longint close_tick;
    longint latency;
    watchdog_ticks = 1_200_000;
    pulse_regs = '{RegTeLo, RegSlot, RegPulseCnt, RegSawMissCnt, RegIrqRaw};
    pulse_names = '{"te_read", "slot_read", "pulse_count", "saw_miss_count", "saw_miss_irq"};
    close_regs = '{RegEmptyCnt, RegStatus, RegIrqRaw};
    close_names = '{"empty_count", "los_status", "los_irq"};
    setup_basic(8192, 3, 1);

    // a pulse qualified in tick q, each register read once in tick q + o
    foreach (pulse_regs[r]) begin
      for (int o = 0; o < 6; o++) begin
        wait_close();
        wait_routines(1000);
        clear_irq();
        rd(pulse_regs[r], earlier);
        detect = model.now + 200 + 3 * o + 17 * r;
        qualify = detect + model.min_high() - 1;
        pulse_detected_at(detect);
        rd_at(qualify + longint'(o), pulse_regs[r], data);
        case (r)
          0: seen[o] = data == 32'(model.pulses[$].te);
          1: seen[o] = data == 32'(model.pulses[$].slot);
          4: seen[o] = data[IrqSawMiss];
          default: seen[o] = data != earlier;
        endcase
      end
      latency = longint'(first_seen(seen));
      $display("METRIC %s_ticks_after_qualification=%0d", pulse_names[r], latency);
      if (r >= 2 && latency != model.lat.front_event + 1)
        fail($sformatf("%s seen %0d ticks after the qualification tick, expected %0d", pulse_names[r], latency,
                       model.lat.front_event + 1));
      if (r < 2 && latency != model.lat.front_event)
        fail($sformatf("%s seen %0d ticks after the qualification tick, expected %0d", pulse_names[r], latency,
                       model.lat.front_event));
      if (latency < 0) fail($sformatf("%s not seen within 5 ticks", pulse_names[r]));
    end

    // a filled slot, then an empty one whose close raises LOS, read in tick c + o
    foreach (close_regs[r]) begin
      for (int o = 0; o < 6; o++) begin
        pulse_in_next_slot(256 * 100);
        clear_irq();
        rd(close_regs[r], earlier);
        close_tick = next_close_tick() + model.tps();
        rd_at(close_tick + longint'(o), close_regs[r], data);
        case (r)
          0: seen[o] = data != earlier;
          1: seen[o] = data[StatLos];
          default: seen[o] = data[IrqLos];
        endcase
      end
      latency = longint'(first_seen(seen));
      $display("METRIC %s_ticks_after_close=%0d", close_names[r], latency);
      if (latency != model.lat.front_event + (r == 1 ? 0 : 1))
        fail($sformatf("%s seen %0d ticks after the close, expected %0d", close_names[r], latency,
                       model.lat.front_event + (r == 1 ? 0 : 1)));
    end
  endtask

  // reset in the middle of traffic, an access in the first tick after it
  task automatic test_reset_mid();
    longint release_at;
    longint detect;
    logic [31:0] rdata;
    logic err;
    watchdog_ticks = 200_000;
    setup_basic(8192, 3, 15);
    wr(RegYBiasLo, 32'h1234_5678);
    wr(RegPpsWidth, 32'd7000);
    pulse_in_next_slot(256 * 100);
    pulse_in_next_slot(256 * 100);

    // a pulse in flight, bus reads running, a routine under way and pps_o high when the reset falls
    wait_close();
    wait_ticks(100);
    detect = model.now + 10;
    pulse_detected_at(detect, 200);
    fork
      begin : traffic
        forever rd_only(RegTps);
      end
      begin
        at_tick(detect + model.min_high() - 1 + 12);
        #(Period / 3);
        if (pps !== 1'b1) fail("testbench: pps_o low when the reset falls");
        if (!model.busy()) fail("testbench: no routine under way when the reset falls");
        rst_n = 1'b0;
        model.running = 0;
        release_tick = -1;
      end
    join_any
    disable traffic;
    apb.idle();
    wait_ticks(300);
    if (freq_load !== 1'b0 || pps !== 1'b0 || apb.pready !== 1'b0 || irq !== 1'b0) fail("outputs not low in reset");

    // setup in the last tick of the internal reset, access in the first tick after it
    rst_n = 1'b1;
    release_at = now_tick() + 2;
    release_tick = release_at;
    apb.transfer(1'b0, RegId, '0, '0, rdata, err);
    if (now_tick() != release_at + 1) fail($sformatf("first read ended in tick %0d, access tick %0d", now_tick(), release_at));
    if (rdata !== GnssBlockId || err !== 1'b0)
      fail($sformatf("first read after reset: 0x%08h err %b", rdata, err));
    rd_only(RegTps);
    read_all();
    setup_basic(8192, 3, 15);
    for (longint k = 0; k < 3; k++) begin
      pulse_in_next_slot(256 * (100 + 7 * k));
      read_pulse_regs();
    end
    read_all();
    $display("METRIC reset_ticks_checked=%0d", reset_ticks_checked);
  endtask

  // random start state: reset, then every register and a few pulses
  task automatic test_rand_init();
    watchdog_ticks = 200_000;
    read_all();
    setup_basic(8192, 3, 15);
    for (longint k = 0; k < 4; k++) begin
      pulse_in_next_slot(256 * (1000 - 300 * k));
      read_pulse_regs();
    end
    read_counters();
  endtask

  // routine latency from the qualification tick
  task automatic latency_once(longint detect, output longint to_load, output longint to_irq, output longint close_load);
    longint qualify;
    longint loads_before;
    longint start;
    qualify = detect + model.min_high() - 1;
    pulse_detected_at(detect);
    close_load = -1;
    at_tick(qualify);
    start = qualify;
    to_load = -1;
    to_irq = -1;
    loads_before = longint'(model.pulse_done_ticks.size());
    while (now_tick() - start < 600 && (to_load < 0 || to_irq < 0)) begin
      if (to_load < 0 && longint'(model.pulse_done_ticks.size()) > loads_before) to_load = model.pulse_done_ticks[$] - qualify;
      if (to_irq < 0 && irq === 1'b1) to_irq = now_tick() - qualify;
      @(negedge clk);
      #1;
    end
    if (to_load < 0 || to_irq < 0) fail("no load or PULSE interrupt within 600 ticks");
  endtask

  // one mode: a pulse with the unit free, one right after a close, and a close alone
  task automatic latency_mode(string mode_name, routine_latency_t pulse_lat, routine_latency_t close_lat);
    longint free_load;
    longint free_irq;
    longint busy_load;
    longint busy_irq;
    longint unused;
    longint close_tick;
    longint close_load;
    longint loads_before;
    longint expected;

    wait_close();
    wait_routines(1000);
    latency_once(model.now + 1000, free_load, free_irq, unused);
    wait_routines(1000);
    clear_irq();

    wait_close();
    wait_routines(1000);
    close_tick = next_close_tick();
    latency_once(close_tick + 2 - model.min_high(), busy_load, busy_irq, unused);
    wait_routines(1000);
    clear_irq();

    wait_close();
    close_tick = model.now;
    loads_before = load_count;
    while (load_count == loads_before && now_tick() - close_tick < 600) begin
      @(negedge clk);
      #1;
    end
    close_load = last_load_tick - close_tick;

    $display("METRIC %s_pulse_load_ticks_free=%0d %s_pulse_irq_ticks_free=%0d", mode_name, free_load, mode_name,
             free_irq);
    $display("METRIC %s_pulse_load_ticks_busy=%0d %s_pulse_irq_ticks_busy=%0d", mode_name, busy_load, mode_name,
             busy_irq);
    $display("METRIC %s_close_load_ticks=%0d", mode_name, close_load);
    if (free_load >= 256 || busy_load >= 256 || close_load >= 256)
      fail($sformatf("%s routine latency at or above 256 ticks: %0d, %0d, %0d", mode_name, free_load, busy_load,
                     close_load));

    // the front end's event lag, then the servo's own figures
    expected = model.lat.front_event + pulse_lat.event_to_load;
    if (free_load != expected) fail($sformatf("%s pulse, unit free: load %0d ticks after q, expected %0d", mode_name,
                                              free_load, expected));
    expected = model.lat.front_event + close_lat.event_to_load + pulse_lat.grant_to_load - 1;
    if (busy_load != expected) fail($sformatf("%s pulse behind a close: load %0d ticks after q, expected %0d", mode_name,
                                              busy_load, expected));
    expected = model.lat.front_event + close_lat.event_to_load;
    if (close_load != expected) fail($sformatf("%s close: load %0d ticks after the close, expected %0d", mode_name,
                                               close_load, expected));
    if (free_irq != free_load + 1 || busy_irq != busy_load + 1)
      fail($sformatf("%s PULSE on irq_o %0d and %0d ticks after q, expected the tick after the load", mode_name,
                     free_irq, busy_irq));
  endtask

  task automatic test_latency();
    watchdog_ticks = 300_000;
    setup_basic(8192, 3, 15);
    wr(RegIrqEn, 32'h1 << IrqPulse);
    latency_mode("off", PulseOffLatency, CloseOffLatency);
    setup_servo(1'b0, 1, 1, 3, 2, 32'h00FF_FFFF, 1'b0);
    wr(RegIrqEn, 32'h1 << IrqPulse);
    for (longint k = 0; k < 3; k++) pulse_in_next_slot(256 * 10);
    clear_irq();
    expect_mode(GM_TRACK, "latency in TRACK");
    latency_mode("track", PulseTrackLatency, CloseTrackLatency);
  endtask

  // event routines that the model ended from index from on, whose load ticks freq_load_o matched tick by
  // tick: in event order and within the bounds
  task automatic check_routines(int from, string what, output longint worst_grant, output longint worst_load);
    routine_t routine;
    routine_t previous;
    longint grant_bound;
    longint load_bound;
    longint busy_until;
    bit have;
    worst_grant = 0;
    worst_load = 0;
    have = 0;
    busy_until = -1;
    for (int k = 0; k < from; k++) if (model.done[k].kind != RoutineLoad) busy_until = model.done[k].load;
    for (int k = from; k < model.done.size(); k++) begin
      routine = model.done[k];
      if (routine.kind == RoutineLoad) continue;
      if (routine.grant - routine.event_tick > worst_grant) worst_grant = routine.grant - routine.event_tick;
      if (routine.load - routine.event_tick > worst_load) worst_load = routine.load - routine.event_tick;
      grant_bound = routine.kind == RoutineClose ? CloseGrantBound : GrantBound;
      load_bound = routine.kind == RoutineClose ? CloseLoadBound : LoadBound;

      // a pulse with no event routine ahead of it unfinished in its event tick
      if (routine.kind == RoutinePulse && busy_until <= routine.event_tick) grant_bound = LoneGrantBound;
      if (routine.grant - routine.event_tick > grant_bound)
        fail($sformatf("%s: %s of event tick %0d granted in %0d, over the bound of %0d ticks", what,
                       routine.kind.name(), routine.event_tick, routine.grant, grant_bound));
      if (routine.load - routine.event_tick > load_bound)
        fail($sformatf("%s: %s of event tick %0d loads in %0d, over the bound of %0d ticks", what,
                       routine.kind.name(), routine.event_tick, routine.load, load_bound));
      if (have && (routine.event_tick < previous.event_tick ||
                   (routine.event_tick == previous.event_tick && routine.kind == RoutineClose)))
        fail($sformatf("%s: %s of event tick %0d ran after the %s of event tick %0d", what, routine.kind.name(),
                       routine.event_tick, previous.kind.name(), previous.event_tick));
      previous = routine;
      busy_until = routine.load;
      have = 1;
    end
  endtask

  // one routine for every accepted pulse and every close since reset, none left waiting
  task automatic check_no_loss(string what);
    longint accepted;
    longint pulse_routines;
    longint close_routines;
    accepted = 0;
    pulse_routines = 0;
    close_routines = 0;
    foreach (model.pulses[k]) if (model.pulses[k].accepted) accepted++;
    foreach (model.done[k]) begin
      if (model.done[k].kind == RoutinePulse) pulse_routines++;
      if (model.done[k].kind == RoutineClose) close_routines++;
    end
    if (model.busy()) fail($sformatf("%s: %0d events still waiting", what, model.routines.size()));
    foreach (model.lost[k])
      fail($sformatf("%s: the pulse of event tick %0d (slot %0d) was overwritten in its queue and ran no routine",
                     what, model.lost[k].event_tick, model.lost[k].slot));
    if (pulse_routines + longint'(model.lost.size()) != accepted)
      fail($sformatf("%s: %0d pulse routines and %0d lost for %0d accepted pulses", what, pulse_routines,
                     model.lost.size(), accepted));
    if (close_routines != longint'(model.closes.size()))
      fail($sformatf("%s: %0d close routines for %0d closes", what, close_routines, model.closes.size()));
    expect_counter(CntPulses, accepted, what);
  endtask

  // pulses of slots N and N + 1 qualified around the close of N, with a learned-value write
  // whose change falls in the tick after the first pulse event when held is set
  task automatic neighbour_pair(longint ahead, longint spacing, longint width, bit held);
    longint close_tick;
    longint first;
    longint slot;
    int from;
    wait_close();
    wait_routines(1000);
    slot = (model.last_closed + 1) & 64'hFFFF_FFFF;
    close_tick = next_close_tick();
    first = close_tick - ahead;
    from = model.done.size();
    pulse_detected_at(first - width + 1, width);
    pulse_detected_at(first + spacing - width + 1, width);
    if (held) wr_at(first + model.lat.front_event - 1, RegAHi, 32'(spacing * 16 + ahead));

    // te_c and y of the first pulse, read before the second one's routine ends
    while (model.done.size() == from) begin
      @(negedge clk);
      #1;
    end
    rd_only(RegTecLo);
    rd_only(RegTecHi);
    rd_only(RegYLo);
    rd_only(RegYHi);
    rd_only(RegStatus);
    wait_routines(1000);
    read_pulse_regs();
    rd_only(RegYLo);
    rd_only(RegYHi);

    if (model.done.size() < from + 3 || model.done[from].kind != RoutinePulse || model.done[from].slot != slot ||
        model.done[from+1].kind != RoutineClose || model.done[from+1].slot != slot ||
        model.done[from+2].kind != RoutinePulse || model.done[from+2].slot != ((slot + 1) & 64'hFFFF_FFFF))
      fail($sformatf("pulses %0d ticks apart, %0d ahead of the close%s: not pulse, close, pulse of slots %0d and %0d",
                     spacing, ahead, held ? ", held" : "", slot, slot + 1));
    if (verbose && model.done.size() >= from + 3)
      for (int k = from; k < from + 3; k++)
        $display("pair %0d/%0d%s: %s %s event %0d grant %0d load %0d", spacing, ahead, held ? " held" : "",
                 model.done[k].kind.name(), model.done[k].op.name(), model.done[k].event_tick, model.done[k].grant,
                 model.done[k].load);
  endtask

  task automatic neighbours(bit acquire);
    longint widths[3];
    longint pairs;
    longint worst_grant;
    longint worst_load;
    int from;
    watchdog_ticks = 2_500_000;
    setup_basic(8192, 1, 15);
    wr(RegYBiasLo, 32'h5678_9ABC);
    wr(RegYBiasHi, 32'h0000_1234);
    wr(RegCtrl, (32'd1 << CtrlGnssOk) | (32'd1 << CtrlSteer));
    if (acquire) begin
      // every pulse that follows a filled slot makes a frequency step, and ACQUIRE never ends
      wr(RegFreq, 32'd200 << FreqCntLsb);
      wr(RegKf, (32'd4 << GainShiftLsb) | 32'd3);
      wr(RegYMaxLo, 32'hFFFF_FFFF);
      wr(RegYMaxHi, 32'h0000_7FFF);
      wr(RegCtrl, (32'd1 << CtrlGnssOk) | (32'd1 << CtrlSteer) | (32'd1 << CtrlEn));
      wait_ticks(8);
    end
    expect_mode(acquire ? GM_ACQUIRE : GM_OFF, "before the pulse pairs");
    from = model.done.size();
    pairs = 0;

    // MIN_HIGH 0 acts as 1, and with 1 two qualifications are two ticks apart at least
    widths = '{0, 1, 3};
    foreach (widths[w]) begin
      longint width;
      width = widths[w] == 0 ? 1 : widths[w];
      wr(RegPulseCfg, (32'd15 << LosSlotsLsb) | 32'(widths[w]));
      for (longint spacing = width + 1; spacing <= (widths[w] == 0 ? 2 : width + 5); spacing++) begin
        for (longint ahead = 1; ahead <= spacing; ahead++) begin
          neighbour_pair(ahead, spacing, width, 1'b0);
          pairs++;
          if (ahead <= 2) begin
            neighbour_pair(ahead, spacing, width, 1'b1);
            pairs++;
          end
        end
      end
    end
    expect_mode(acquire ? GM_ACQUIRE : GM_OFF, "after the pulse pairs");
    check_routines(from, "pulse pairs", worst_grant, worst_load);
    check_no_loss("pulse pairs");
    read_all();
    $display("METRIC pairs=%0d worst_event_to_grant=%0d worst_event_to_load=%0d", pairs, worst_grant, worst_load);
  endtask

  // back-to-back writes, two ticks each, cycling through a list
  task automatic write_burst(bit [11:0] addrs[$], bit [31:0] words[$], longint count);
    int index;
    @(posedge clk);
    for (longint k = 0; k < count; k++) begin
      index = int'(k % longint'(addrs.size()));
      apb.psel <= 1'b1;
      apb.penable <= 1'b0;
      apb.pwrite <= 1'b1;
      apb.paddr <= addrs[index];
      apb.pwdata <= words[index];
      apb.pstrb <= 4'hF;
      apb.pprot <= '0;
      @(posedge clk);
      apb.penable <= 1'b1;
      @(posedge clk);
    end
    apb.idle();
  endtask

  // pulses in eight slots from the next close on: mid-slot, and two pairs around a close twelve ticks
  // apart, more than a pulse can be held back by a load and four changes
  task automatic storm_pulses(output longint first_close);
    longint tps;
    wait_close();
    wait_routines(1000);
    first_close = next_close_tick();
    tps = model.tps();
    pulse_detected_at(first_close - tps / 2 + 11, 1);
    pulse_detected_at(first_close + tps - 5, 1);
    pulse_detected_at(first_close + tps + 7, 1);
    pulse_detected_at(first_close + 3 * tps - tps / 2 + 5, 1);
    pulse_detected_at(first_close + 4 * tps - 1, 1);
    pulse_detected_at(first_close + 4 * tps + 11, 1);
    pulse_detected_at(first_close + 6 * tps - tps / 2 + 29, 1);
    pulse_detected_at(first_close + 7 * tps - tps / 2 + 3, 1);
  endtask

  // writes at the fastest APB rate while pulses and closes arrive
  task automatic holdoff(string kind);
    bit [11:0] addrs[$];
    bit [31:0] words[$];
    bit [31:0] base;
    longint first_close;
    longint start;
    longint count;
    longint worst_grant;
    longint worst_load;
    longint changes_before;
    longint holds_before;
    longint offset;
    int from;
    watchdog_ticks = 400_000;
    setup_basic(8192, 1, 15);
    wr(RegYBiasLo, 32'h0BAD_F00D);
    wr(RegYBiasHi, 32'h0000_0321);
    base = (32'd1 << CtrlGnssOk) | (32'd1 << CtrlSteer) | (32'd1 << CtrlEn);
    if (kind == "ctrl") begin
      setup_servo(1'b0, 1, 1, 3, 1, 32'h00FF_FFFF, 1'b1);
      for (longint k = 0; k < 3; k++) pulse_in_next_slot(256 * 10);
      rd_only(RegStatus);
      if (!model.locked || model.mode != GM_TRACK) fail("testbench: not locked in TRACK ahead the writes");
      base = model.rw[RegCtrl] & ~(32'd1 << CtrlHoldEn);
      wr(RegALo, 32'h3456_789A);
      wr(RegDLo, 32'h0001_0000);
    end else begin
      wr(RegFreq, 32'd200 << FreqCntLsb);
      wr(RegKf, (32'd4 << GainShiftLsb) | 32'd3);
      wr(RegYMaxLo, 32'hFFFF_FFFF);
      wr(RegYMaxHi, 32'h0000_7FFF);
      wr(RegCtrl, base);
      wait_ticks(8);
    end

    // the list: EN alone, EN with learned-value commits, or HOLD_EN and GNSS_OK with them
    case (kind)
      "en": begin
        addrs = '{RegCtrl, RegCtrl};
        words = '{base & ~32'd1, base};
      end
      "en_learned": begin
        addrs = '{RegCtrl, RegAHi, RegCtrl, RegAHi};
        words = '{base & ~32'd1, 32'h0000_0012, base, 32'h0000_0034};
      end
      default: begin
        addrs = '{RegCtrl, RegAHi, RegCtrl, RegAHi, RegCtrl, RegAHi, RegCtrl, RegAHi};
        words = '{base | (32'd1 << CtrlHoldEn), 32'h0000_0012, base & ~(32'd1 << CtrlGnssOk), 32'h0000_0034,
                  (base | (32'd1 << CtrlHoldEn)) & ~(32'd1 << CtrlGnssOk), 32'h0000_0056, base, 32'h0000_0078};
      end
    endcase

    storm_pulses(first_close);
    start = first_close - model.tps() / 2 - 300;
    if ($value$plusargs("STORM_OFFSET=%d", offset)) start += offset;
    count = (4 * model.tps() + 300) / 2;
    count -= count % longint'(addrs.size());
    from = model.done.size();
    changes_before = model.changes_made;
    holds_before = model.limit_holds;
    at_tick(start);
    write_burst(addrs, words, count);

    // the second half with d in place of a
    if (kind != "en") begin
      foreach (addrs[k]) if (addrs[k] == RegAHi) addrs[k] = RegDHi;
      foreach (words[k]) if (addrs[k] == RegDHi) words[k] = 32'(k);
    end
    write_burst(addrs, words, count);
    wait_routines(2000);
    wait_ticks(20);

    check_routines(from, $sformatf("writes of %s", kind), worst_grant, worst_load);
    check_no_loss($sformatf("writes of %s", kind));
    read_all();
    $display("METRIC %s_writes=%0d changes=%0d change_limit_holds=%0d worst_event_to_grant=%0d worst_event_to_load=%0d",
             kind, 2 * count, model.changes_made - changes_before, model.limit_holds - holds_before, worst_grant,
             worst_load);
  endtask

  // five changes due behind a TRACK routine with its slot's close queued: two learned-value commits,
  // the holdover entry, a third commit and EN cleared; the fifth waits for the close routine
  task automatic test_change_limit();
    bit [31:0] ctrl_run;
    longint detect;
    longint qualify;
    longint load_tick;
    int from;
    watchdog_ticks = 200_000;
    setup_basic(8192, 1, 15);
    setup_servo(1'b0, 1, 1, 3, 1, 32'h00FF_FFFF, 1'b1);
    for (longint k = 0; k < 3; k++) pulse_in_next_slot(256 * 10);
    if (!model.locked || model.mode != GM_TRACK) fail("testbench: not locked in TRACK");
    ctrl_run = model.rw[RegCtrl];
    wr(RegALo, 32'h0000_1000);
    wr(RegDLo, 32'h0000_0100);

    // the pulse routine ends in t = q + 43, the close event is c + 3 = q + 23
    wait_close();
    wait_routines(1000);
    detect = next_close_tick() - 20;
    qualify = detect;
    load_tick = qualify + model.lat.front_event + 1 + grant_to_load(OpTrack);
    from = model.done.size();
    pulse_detected_at(detect, 1);
    at_tick(load_tick - 7);
    write_burst('{RegAHi, RegCtrl, RegAHi, RegDHi, RegCtrl},
                '{32'h0000_0001, ctrl_run & ~(32'd1 << CtrlGnssOk), 32'h0000_0002, 32'h0000_0000,
                  ctrl_run & ~(32'd1 << CtrlGnssOk) & ~(32'd1 << CtrlEn)}, 5);
    wait_routines(1000);
    wait_ticks(10);

    if (model.done.size() < from + 2 || model.done[from].load != load_tick || model.done[from+1].kind != RoutineClose)
      fail("testbench: the pulse routine and its close did not run as planned");
    else if (model.done[from+1].grant != load_tick + 4 || model.done[from+1].op != OpHold)
      fail($sformatf("testbench: the close is granted in %0d as %s, expected %0d as a HOLD routine",
                     model.done[from+1].grant, model.done[from+1].op.name(), load_tick + 4));
    expect_mode(GM_OFF, "EN cleared behind the close");
    rd_only(RegALo);
    rd_only(RegAHi);
    rd_only(RegDLo);
    rd_only(RegDHi);
    rd_only(RegWinCount);
    read_pulse_regs();
    rd_only(RegYLo);
    rd_only(RegYHi);
    $display("METRIC change_limit_holds=%0d", model.limit_holds);
  endtask

  // EN cleared and set again before the queued load is granted: the change back to ACQUIRE does not
  // drop the load, which then runs in ACQUIRE
  task automatic test_load_after_enable();
    bit [31:0] ctrl_run;
    longint close_load;
    int from;
    watchdog_ticks = 100_000;
    setup_basic(8192, 1, 15);
    wr(RegYBiasLo, 32'h0000_0999);
    ctrl_run = (32'd1 << CtrlGnssOk) | (32'd1 << CtrlSteer) | (32'd1 << CtrlEn);
    wr(RegCtrl, ctrl_run);
    wait_close();
    wait_routines(1000);

    // the close routine of ACQUIRE loads in c + 14: OFF then, a commit, and ACQUIRE again
    close_load = next_close_tick() + model.lat.front_event + 1 + grant_to_load(OpAdvance);
    from = model.done.size();
    at_tick(close_load - 5);
    write_burst('{RegCtrl, RegAHi, RegCtrl}, '{ctrl_run & ~32'd1, 32'h0000_0001, ctrl_run}, 3);
    wait_routines(1000);
    wait_ticks(10);
    if (model.done.size() != from + 2 || model.done[from+1].kind != RoutineLoad ||
        model.done[from+1].grant != close_load + 3 || model.done[from+1].mode != GM_ACQUIRE)
      fail("testbench: the queued load is not granted in ACQUIRE three ticks after the close routine");
    expect_mode(GM_ACQUIRE, "EN set again");
    rd_only(RegYLo);
    rd_only(RegYHi);
    rd_only(RegALo);
  endtask

  // OFF with the servo idle, then a pulse whose MEAS routine has its load tick in load_tick
  task automatic pulse_routine_ahead(output longint load_tick);
    longint detect;
    watchdog_ticks = 100_000;
    setup_basic(8192, 1, 15);
    wait_close();
    wait_routines(1000);
    detect = model.now + 100;
    load_tick = detect + model.lat.front_event + 1 + grant_to_load(OpMeas);
    pulse_detected_at(detect, 1);
  endtask

  // a commit of d while a commit of a waits behind a routine: both are held and one change in the
  // routine's load tick applies them
  task automatic test_learned_replace();
    bit [31:0] data;
    longint load_tick;
    pulse_routine_ahead(load_tick);
    wr(RegALo, 32'h0000_7777);
    wr(RegDLo, 32'h0000_3333);
    wr_at(load_tick - 20, RegAHi, 32'h0000_0005);
    wr_at(load_tick - 10, RegDHi, 32'h0000_0006);

    // the change is made in the load tick and shows from the tick after
    at_tick(load_tick - 2);
    rd(RegALo, data);
    if (data !== 32'h0) fail($sformatf("A_LO 0x%08h in the load tick, expected the old a", data));
    rd(RegDLo, data);
    if (data !== 32'h0000_3333) fail($sformatf("D_LO 0x%08h after the load tick, expected the new d", data));
    wait_routines(1000);
    wait_ticks(10);
    expect_word(RegALo, 32'h0000_7777, "A_LO");
    expect_word(RegAHi, 32'h0000_0005, "A_HI");
    expect_word(RegDLo, 32'h0000_3333, "D_LO");
    expect_word(RegDHi, 32'h0000_0006, "D_HI");
    expect_word(RegWinCount, 32'd1, "WIN_COUNT after the write of a");
    rd(RegStatus, data);
    if (data[StatLearned] !== 1'b1) fail("STATUS.LEARNED 0 after the write of d");
    expect_irq(IrqLearned, 1'b0, "a software write of d");
  endtask

  // commits of a, d, a and d while a routine runs: each later write replaces the waiting write of its own
  // value only, and the one change in the load tick applies the last a and the last d and counts one window
  task automatic test_learned_same();
    longint load_tick;
    pulse_routine_ahead(load_tick);
    wr(RegALo, 32'h0000_0A01);
    wr(RegDLo, 32'h0000_0D01);
    wr_at(load_tick - 28, RegAHi, 32'h0000_0011);
    wr(RegDHi, 32'h0000_0022);
    wr(RegALo, 32'h0000_0A02);
    wr(RegAHi, 32'h0000_0033);
    wr(RegDLo, 32'h0000_0D02);
    wr(RegDHi, 32'h0000_0044);
    if (now_tick() + 2 >= load_tick) fail("testbench: the writes ran into the load tick");
    wait_routines(1000);
    wait_ticks(10);
    expect_word(RegALo, 32'h0000_0A02, "A_LO, the later write");
    expect_word(RegAHi, 32'h0000_0033, "A_HI, the later write");
    expect_word(RegDLo, 32'h0000_0D02, "D_LO, the later write");
    expect_word(RegDHi, 32'h0000_0044, "D_HI, the later write");
    expect_word(RegWinCount, 32'd1, "WIN_COUNT after one change");
    if (model.changes_made != 1) fail($sformatf("testbench: the model made %0d changes, expected 1", model.changes_made));
    rd_only(RegStatus);
  endtask

  // te_c pushed past either end of the clamp by DELAY, in OFF and in locked TRACK, where i holds
  task automatic test_clamp_status();
    bit [31:0] data;
    bit [31:0] delays[4];
    watchdog_ticks = 300_000;
    setup_basic(8192, 1, 15);
    delays = '{32'h0080_0000, 32'h0, 32'h007F_FFFF, 32'h0000_0100};
    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1) begin
        setup_servo(1'b0, 1, 1, 3, 1, 32'h00FF_FFFF, 1'b0);
        for (longint k = 0; k < 3; k++) pulse_in_next_slot(256 * 10);
        if (!model.locked || model.mode != GM_TRACK) fail("testbench: not locked in TRACK");
      end
      foreach (delays[k]) begin
        wr(RegDelay, delays[k]);
        pulse_in_next_slot(k == 2 ? -256 * 10 : 256 * 10);
        rd(RegStatus, data);
        if (data[StatClamp] !== (k == 0 || k == 2))
          fail($sformatf("STATUS 0x%08h with DELAY 0x%06h, CLAMP expected %0d", data, delays[k], k == 0 || k == 2));
        rd_only(RegTecLo);
        rd_only(RegTecHi);
        rd_only(RegYLo);
        rd_only(RegYHi);
      end
    end
  endtask

  // neighbouring-slot pulses three ticks apart with a LOAD granted in the first pulse's event tick,
  // after EN was cleared in ACQUIRE
  task automatic test_pair_behind_load();
    bit [31:0] data;
    longint close_tick;
    longint first;
    longint event_tick;
    longint slot;
    longint worst_grant;
    longint worst_load;
    longint expected[4];
    int from;
    watchdog_ticks = 200_000;
    setup_basic(8192, 1, 15);
    wr(RegYBiasLo, 32'h0000_0AAA);
    wr(RegFreq, 32'd200 << FreqCntLsb);
    wr(RegYMaxLo, 32'hFFFF_FFFF);
    wr(RegCtrl, (32'd1 << CtrlGnssOk) | (32'd1 << CtrlSteer) | (32'd1 << CtrlEn));
    pulse_in_next_slot(256 * 40);
    wait_close();
    wait_routines(1000);
    close_tick = next_close_tick();
    first = close_tick - 1;
    slot = (model.last_closed + 1) & 64'hFFFF_FFFF;
    from = model.done.size();
    pulse_detected_at(first, 1);
    pulse_detected_at(first + 3, 1);

    // the change to OFF in the tick before the first pulse event, so the LOAD is granted in it
    wr_at(first + model.lat.front_event - 2, RegCtrl, (32'd1 << CtrlGnssOk) | (32'd1 << CtrlSteer));

    // te_c between the LOAD and the close's routine in the model, for the report
    rd_at(first + model.lat.front_event + grant_to_load(OpLoad) + grant_to_load(OpMeas) + 2, RegTecLo, data);
    $display("TEC_LO 0x%08h %0d ticks after the first pulse event", data,
             grant_to_load(OpLoad) + grant_to_load(OpMeas) + 2);
    wait_routines(1000);
    wait_ticks(10);
    expect_mode(GM_OFF, "EN cleared ahead of a pulse pair");
    read_pulse_regs();
    rd_only(RegYLo);

    // LOAD in the first event tick, then pulse N, close N as the load of OFF and pulse N + 1, each
    // granted in the load tick of the one before
    event_tick = first + model.lat.front_event;
    expected[0] = event_tick + grant_to_load(OpLoad);
    expected[1] = expected[0] + grant_to_load(OpMeas);
    expected[2] = expected[1] + grant_to_load(OpLoad);
    expected[3] = expected[2] + grant_to_load(OpMeas);
    if (model.done.size() != from + 4) fail($sformatf("%0d routines, expected 4", model.done.size() - from));
    else begin
      if (model.done[from].kind != RoutineLoad || model.done[from+1].kind != RoutinePulse ||
          model.done[from+1].slot != slot || model.done[from+2].kind != RoutineClose ||
          model.done[from+2].slot != slot || model.done[from+3].kind != RoutinePulse ||
          model.done[from+3].slot != ((slot + 1) & 64'hFFFF_FFFF))
        fail($sformatf("routines not in the order LOAD, pulse %0d, close %0d, pulse %0d", slot, slot, slot + 1));
      for (int k = 0; k < 4; k++)
        if (model.done[from+k].load != expected[k])
          fail($sformatf("routine %0d of the pair loads in %0d, expected %0d", k, model.done[from+k].load,
                         expected[k]));
    end
    check_routines(from, "pulse pair behind a LOAD", worst_grant, worst_load);
    check_no_loss("pulse pair behind a LOAD");
    $display("METRIC lost_pulses=%0d worst_event_to_grant=%0d worst_event_to_load=%0d", model.lost.size(),
             worst_grant, worst_load);
  endtask

  // locked TRACK with learning, stopped where the next close ends a window with the slope chain intact
  task automatic learn_to_window_end();
    for (int k = 0; k < 4; k++) begin
      if (model.mode == GM_TRACK && model.locked) break;
      pulse_in_next_slot(256 * 10);
    end
    if (!model.locked || model.mode != GM_TRACK) fail("testbench: not locked in TRACK");
    // a pulse in every slot but the last moves i, so the slopes are not 0
    for (int k = 0; k < 16; k++) begin
      longint detect;
      wait_close();
      wait_routines(1000);
      if (model.slope_chain && model.learn_slots == 3 && model.servo_learning()) break;
      wait_ticks(4);
      pulse_te(256 * (10 + 7 * (longint'(k) % 5)), 16, detect);
      at_tick(detect + 20);
      wait_routines(1000);
    end
    if (!model.slope_chain || model.learn_slots != 3) fail("testbench: no window end with its slope chain ahead");
  endtask

  // pulses of slots N and N + 1 two ticks apart around a close that ends a learning window, so pulse
  // N + 1 waits behind a TRACK and a WINDOW routine, then the same with EN cleared in the window's last
  // ticks (one change, MEAS) and with EN cleared and set again (two changes, ACQ)
  task automatic test_pair_window();
    bit [31:0] ctrl_run;
    longint close_tick;
    longint slot;
    longint expected_grant;
    longint expected_load;
    longint worst_grant;
    longint worst_load;
    longint run_grant;
    longint run_load;
    servo_op_e expected_op;
    int from;
    watchdog_ticks = 400_000;
    setup_basic(8192, 1, 15);
    setup_servo(1'b0, 1, 1, 3, 1, 32'h00FF_FFFF, 1'b0);
    wr(RegLearn, (32'd1 << 8) | 32'd2);
    ctrl_run = model.rw[RegCtrl] | (32'd1 << CtrlLearnEn);
    wr(RegCtrl, ctrl_run);
    worst_grant = 0;
    worst_load = 0;

    for (int variant = 0; variant < 3; variant++) begin
      if (variant > 0) wr(RegCtrl, ctrl_run);
      learn_to_window_end();
      close_tick = next_close_tick();
      slot = (model.last_closed + 1) & 64'hFFFF_FFFF;
      from = model.done.size();
      pulse_detected_at(close_tick - 2, 1);
      pulse_detected_at(close_tick, 1);

      // the window routine loads in c + 76, where EN reads 0, and EN reads 1 from the tick after
      at_tick(close_tick + 8);
      if (variant > 0) begin
        at_tick(close_tick + 72);
        if (variant == 1) write_burst('{RegCtrl}, '{ctrl_run & ~32'd1}, 1);
        else write_burst('{RegCtrl, RegCtrl}, '{ctrl_run & ~32'd1, ctrl_run}, 2);
      end
      wait_routines(1000);
      wait_ticks(10);

      expected_grant = close_tick - 2 + model.lat.front_event + 1 + grant_to_load(OpTrack) + grant_to_load(OpWindow) +
                       longint'(variant);
      expected_op = variant == 0 ? OpTrack : (variant == 1 ? OpMeas : OpAcq);
      expected_load = expected_grant + grant_to_load(expected_op);
      if (model.done.size() != from + 3 || model.done[from].kind != RoutinePulse || model.done[from].slot != slot ||
          model.done[from+1].kind != RoutineClose || model.done[from+1].op != OpWindow ||
          model.done[from+2].kind != RoutinePulse || model.done[from+2].slot != ((slot + 1) & 64'hFFFF_FFFF))
        fail($sformatf("variant %0d: not pulse %0d, window close %0d, pulse %0d", variant, slot, slot, slot + 1));
      if (verbose)
        for (int k = from; k < model.done.size(); k++)
          $display("window pair %0d: %s %s slot %0d event %0d grant %0d load %0d", variant, model.done[k].kind.name(),
                   model.done[k].op.name(), model.done[k].slot, model.done[k].event_tick, model.done[k].grant,
                   model.done[k].load);
      else if (model.done[from+2].grant != expected_grant || model.done[from+2].load != expected_load ||
               model.done[from+2].op != expected_op)
        fail($sformatf("variant %0d: pulse %0d granted in %0d as %s loading in %0d, expected %0d as %s in %0d", variant,
                       slot + 1, model.done[from+2].grant, model.done[from+2].op.name(), model.done[from+2].load,
                       expected_grant, expected_op.name(), expected_load));
      check_routines(from, $sformatf("pair around a window end, variant %0d", variant), run_grant, run_load);
      if (run_grant > worst_grant) worst_grant = run_grant;
      if (run_load > worst_load) worst_load = run_load;
      rd_only(RegALo);
      rd_only(RegAHi);
      rd_only(RegDLo);
      rd_only(RegDHi);
      rd_only(RegWinCount);
      read_pulse_regs();
      rd_only(RegYLo);
      rd_only(RegYHi);
    end
    check_no_loss("pairs around a window end");
    $display("METRIC worst_event_to_grant=%0d worst_event_to_load=%0d windows=%0d d=%0d", worst_grant, worst_load,
             model.win_count, model.d_value);
    if (!model.learned || model.d_value == 0) fail("testbench: no slope other than 0 was learned");
  endtask

  // a write whose access phase is in tick access, then a read with its access phase gap ticks later
  task automatic write_read(bit [11:0] write_addr, bit [31:0] write_data, bit [11:0] read_addr, longint gap,
                            output longint access, output bit [31:0] read_data);
    at_tick(now_tick());
    @(posedge clk);
    apb.psel <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite <= 1'b1;
    apb.paddr <= write_addr;
    apb.pwdata <= write_data;
    apb.pstrb <= 4'hF;
    apb.pprot <= '0;
    @(posedge clk);
    apb.penable <= 1'b1;
    access = now_tick();
    for (longint k = 2; k < gap; k++) begin
      @(posedge clk);
      apb.psel <= 1'b0;
      apb.penable <= 1'b0;
    end
    @(posedge clk);
    apb.psel <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite <= 1'b0;
    apb.paddr <= read_addr;
    apb.pwdata <= '0;
    apb.pstrb <= '0;
    @(posedge clk);
    apb.penable <= 1'b1;
    @(negedge clk);
    read_data = apb.prdata;
    @(posedge clk);
    apb.idle();
  endtask

  // changes between routines with the servo idle, read back in the first tick that shows them and in the
  // tick before where the bus can reach it
  task automatic test_change_timing();
    bit [31:0] data;
    bit [31:0] ctrl_run;
    longint access;
    longint close_tick;
    longint loads_before;
    watchdog_ticks = 300_000;
    setup_basic(8192, 1, 15);
    wr(RegYBiasLo, 32'h0000_4321);
    wait_close();
    wait_routines(1000);

    // EN set reads ACQUIRE from a + 2, EN cleared reads OFF from a + 2 and loads Y_BIAS in a + 8
    write_read(RegCtrl, (32'd1 << CtrlGnssOk) | (32'd1 << CtrlSteer) | 32'd1, RegStatus, 2, access, data);
    if (data[1:0] !== GM_ACQUIRE) fail($sformatf("STATUS 0x%08h two ticks after EN was set, expected ACQUIRE", data));
    wait_ticks(4);
    loads_before = model.loads;
    write_read(RegCtrl, (32'd1 << CtrlGnssOk) | (32'd1 << CtrlSteer), RegStatus, 2, access, data);
    if (data[1:0] !== GM_OFF) fail($sformatf("STATUS 0x%08h two ticks after EN was cleared, expected OFF", data));
    at_tick(access + 8);
    if (model.loads != loads_before + 1 || last_load_tick != access + 8 || freq_word !== 48'h4321)
      fail($sformatf("Y_BIAS not loaded in a + 8 = %0d after EN was cleared (last load %0d, word 0x%012h)",
                     access + 8, last_load_tick, freq_word));

    // a pulse event in a or a + 1 is granted in a + 2 and its MEAS routine is the load of Y_BIAS in
    // a + 32, while one in a + 2 comes after a LOAD granted in its event tick
    for (longint offset = 0; offset < 3; offset++) begin
      longint clear_access;
      wr(RegCtrl, (32'd1 << CtrlGnssOk) | (32'd1 << CtrlSteer) | 32'd1);
      wait_close();
      wait_routines(1000);
      clear_access = model.now + 200;
      loads_before = model.loads;
      pulse_detected_at(clear_access + offset - model.lat.front_event, 1);
      wr_at(clear_access, RegCtrl, (32'd1 << CtrlGnssOk) | (32'd1 << CtrlSteer));
      wait_routines(1000);
      if (offset < 2 && (model.loads != loads_before + 1 || model.done[$].kind != RoutinePulse ||
                         model.done[$].load != clear_access + 32))
        fail($sformatf("pulse event in a + %0d: not one MEAS load in a + 32", offset));
      if (offset == 2 && (model.loads != loads_before + 2 || model.done[$-1].kind != RoutineLoad ||
                          model.done[$-1].load != clear_access + 8 || model.done[$].load != clear_access + 38))
        fail("pulse event in a + 2: not a LOAD in a + 8 and the MEAS routine in a + 38");
      if (freq_word !== 48'h4321) fail($sformatf("freq_word_o 0x%012h after EN was cleared", freq_word));
      rd_only(RegYLo);
      rd_only(RegStatus);
    end

    // a commit of a or d reads back from a + 3, not a + 2
    wr(RegALo, 32'h0000_1111);
    write_read(RegAHi, 32'h0000_0022, RegALo, 2, access, data);
    if (data !== 32'h0) fail($sformatf("A_LO 0x%08h in a + 2, expected the old a", data));
    wr(RegALo, 32'h0000_3333);
    write_read(RegAHi, 32'h0000_0044, RegALo, 3, access, data);
    if (data !== 32'h0000_3333) fail($sformatf("A_LO 0x%08h in a + 3, expected the new a", data));
    wr(RegDLo, 32'h0000_5555);
    write_read(RegDHi, 32'h0000_0066, RegStatus, 2, access, data);
    if (data[StatLearned] !== 1'b0) fail("STATUS.LEARNED 1 in a + 2 of the first write of d");
    wr(RegDLo, 32'h0000_7777);
    write_read(RegDHi, 32'h0000_0088, RegDLo, 3, access, data);
    if (data !== 32'h0000_7777) fail($sformatf("D_LO 0x%08h in a + 3, expected the new d", data));
    rd_only(RegWinCount);
    rd_only(RegStatus);

    // GNSS_OK cleared in locked TRACK with HOLD_EN reads HOLDOVER from a + 2
    setup_servo(1'b0, 1, 1, 3, 1, 32'h00FF_FFFF, 1'b1);
    for (longint k = 0; k < 3; k++) pulse_in_next_slot(256 * 10);
    if (!model.locked || model.mode != GM_TRACK) fail("testbench: not locked in TRACK");
    ctrl_run = model.rw[RegCtrl];
    wait_ticks(100);
    write_read(RegCtrl, ctrl_run & ~(32'd1 << CtrlGnssOk), RegStatus, 2, access, data);
    if (data[1:0] !== GM_HOLDOVER) fail($sformatf("STATUS 0x%08h in a + 2 of GNSS_OK cleared, expected HOLDOVER", data));
    wr(RegCtrl, ctrl_run);

    // with LOS_SLOTS at 1 an empty close raises LOS, with TRACK in c + 3 and HOLDOVER from c + 4
    wr(RegPulseCfg, (32'd1 << LosSlotsLsb) | 32'd1);
    for (int trial = 0; trial < 2; trial++) begin
      pulse_in_next_slot(256 * 10);
      pulse_in_next_slot(256 * 10);
      if (!model.locked || model.mode != GM_TRACK) fail("testbench: not back in locked TRACK");
      wait_close();
      wait_routines(1000);
      close_tick = next_close_tick();
      at_tick(close_tick + 1 + longint'(trial));
      rd(RegStatus, data);
      if (trial == 0 && (data[1:0] !== GM_TRACK || !data[StatLos]))
        fail($sformatf("STATUS 0x%08h in c + 3 of the close that raises LOS, expected TRACK with LOS", data));
      if (trial == 1 && data[1:0] !== GM_HOLDOVER)
        fail($sformatf("STATUS 0x%08h in c + 4 of the close that raises LOS, expected HOLDOVER", data));
      wait_routines(1000);
    end
    expect_irq(IrqHoldover, 1'b1, "holdover entries");
    rd_only(RegYLo);
    rd_only(RegYHi);
  endtask

  // random pulse pairs around closes with random bursts of writes near them. Without track the writes
  // toggle EN and commit learned values, in ACQUIRE, where every following pulse makes a frequency step,
  // and in OFF. With track the loop locks at once and learns over windows of four slots, and the writes
  // also toggle GNSS_OK and HOLD_EN, which enter HOLDOVER, cut windows and refuse the commits.
  task automatic test_order_random(bit track);
    bit [31:0] ctrl_run;
    bit [11:0] addrs[$];
    bit [31:0] words[$];
    longint close_tick;
    longint ahead;
    longint spacing;
    longint start;
    longint worst_grant;
    longint worst_load;
    longint rounds;
    int writes;
    bit [31:0] ctrl_now;
    int kind;
    longint ops[8];
    int from;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 150;
    watchdog_ticks = 100_000 + rounds * 20_000;
    setup_basic(8192, 1, 15);
    wr(RegYBiasLo, 32'h0000_6789);
    if (track) begin
      setup_servo(1'b0, 1, 1, 3, 1, 32'h00FF_FFFF, 1'b1);
      wr(RegLearn, (32'd2 << 8) | 32'd2);
      ctrl_run = model.rw[RegCtrl] | (32'd1 << CtrlLearnEn);
    end else begin
      wr(RegFreq, 32'd200 << FreqCntLsb);
      wr(RegKf, (32'd4 << GainShiftLsb) | 32'd3);
      wr(RegYMaxLo, 32'hFFFF_FFFF);
      wr(RegYMaxHi, 32'h0000_7FFF);
      ctrl_run = (32'd1 << CtrlGnssOk) | (32'd1 << CtrlSteer) | 32'd1;
    end
    wr(RegCtrl, ctrl_run);
    from = model.done.size();

    for (longint round = 0; round < rounds; round++) begin
      wait_close();
      wait_routines(1000);
      close_tick = next_close_tick();
      ahead = longint'($urandom_range(1, 12));
      spacing = longint'($urandom_range(2, 14));
      pulse_detected_at(close_tick - ahead, 1);
      if ($urandom_range(0, 3) != 0) pulse_detected_at(close_tick - ahead + spacing, 1);

      // one to 40 writes, the first within 60 ticks of the close
      addrs.delete();
      words.delete();
      // with track a round writes nothing, commits only, or toggles one CTRL bit among commits
      writes = int'($urandom_range(1, 40));
      kind = track ? int'($urandom_range(0, 4)) : 3;
      if (kind == 0) writes = 0;
      ctrl_now = model.rw[RegCtrl];
      for (int k = 0; k < writes; k++) begin
        case ($urandom_range(0, 3))
          0, 1: begin
            case (kind)
              1: ctrl_now[CtrlHoldEn] = !ctrl_now[CtrlHoldEn];
              2: ctrl_now[CtrlGnssOk] = !ctrl_now[CtrlGnssOk];
              3: ctrl_now[CtrlEn] = !ctrl_now[CtrlEn];
              default: ;
            endcase
            addrs.push_back(RegCtrl);
            words.push_back(ctrl_now);
          end
          2: begin
            addrs.push_back(RegAHi);
            words.push_back($urandom_range(0, 255));
          end
          default: begin
            addrs.push_back(RegDHi);
            words.push_back($urandom_range(0, 255));
          end
        endcase
      end
      start = close_tick - 20 + longint'($urandom_range(0, 80));
      at_tick(start);
      if (writes > 0) write_burst(addrs, words, longint'(addrs.size()));
      if (now_tick() < close_tick + 20) at_tick(close_tick + 20);
      wait_routines(1000);
      if (track || $urandom_range(0, 1) == 1) wr(RegCtrl, ctrl_run);
      if (round % 10 == 0) begin
        rd_only(RegALo);
        rd_only(RegDLo);
        rd_only(RegWinCount);
        rd_only(RegStatus);
        rd_only(RegYLo);
      end
    end
    wait_routines(1000);
    check_routines(from, "random order rounds", worst_grant, worst_load);
    check_no_loss("random order rounds");
    read_all();
    $display("METRIC rounds=%0d changes=%0d change_limit_holds=%0d worst_event_to_grant=%0d worst_event_to_load=%0d",
             rounds, model.changes_made, model.limit_holds, worst_grant, worst_load);
    ops = '{default: 0};
    foreach (model.done[k]) ops[int'(model.done[k].op)]++;
    $display("METRIC window_routines=%0d hold_routines=%0d track_routines=%0d acq_routines=%0d holdover_entries=%0d",
             ops[int'(OpWindow)], ops[int'(OpHold)], ops[int'(OpTrack)], ops[int'(OpAcq)], model.holdover_entries);
  endtask

  // EN cleared while a routine runs with another queued: the queued routine runs next, in OFF
  task automatic test_en_off_queued();
    longint close_tick;
    longint slot_load;
    longint expected;
    int from;
    watchdog_ticks = 200_000;
    setup_basic(8192, 1, 15);
    wr(RegYBiasLo, 32'h0000_5555);
    wr(RegYBiasHi, 32'h0000_0007);
    wr(RegFreq, 32'd200 << FreqCntLsb);
    wr(RegYMaxLo, 32'hFFFF_FFFF);
    wr(RegYMaxHi, 32'h0000_7FFF);
    wr(RegCtrl, (32'd1 << CtrlGnssOk) | (32'd1 << CtrlSteer) | (32'd1 << CtrlEn));

    // a close runs with the next slot's pulse queued, and EN is cleared during the close routine
    pulse_in_next_slot(256 * 40);
    wait_close();
    wait_routines(1000);
    close_tick = next_close_tick();
    from = model.done.size();
    pulse_detected_at(close_tick + 2);
    wr_at(close_tick + 6, RegCtrl, (32'd1 << CtrlGnssOk) | (32'd1 << CtrlSteer));
    wait_routines(1000);
    wait_ticks(10);
    expect_mode(GM_OFF, "EN cleared during a close routine");

    // close event c + 3, granted c + 4, loads c + 14, the pulse granted in OFF the tick after
    slot_load = close_tick + model.lat.front_event + 1 + grant_to_load(OpAdvance);
    expected = slot_load + 1 + grant_to_load(OpMeas);
    if (model.done.size() != from + 2 || model.done[from].load != slot_load || model.done[from+1].load != expected ||
        model.done[from+1].kind != RoutinePulse)
      fail($sformatf("testbench: the model does not load the close in %0d and the queued pulse in %0d", slot_load,
                     expected));
    if (model.done.size() >= from + 2 && model.done[from+1].op != OpMeas)
      fail("testbench: the queued pulse does not run as a measurement in OFF");
    rd_only(RegYLo);
    rd_only(RegYHi);
    read_pulse_regs();

    // a pulse runs with the close queued: the close runs as the load
    wr(RegCtrl, (32'd1 << CtrlGnssOk) | (32'd1 << CtrlSteer) | (32'd1 << CtrlEn));
    wait_ticks(8);
    wait_close();
    wait_routines(1000);
    close_tick = next_close_tick();
    from = model.done.size();
    pulse_detected_at(close_tick - 10);
    wr_at(close_tick, RegCtrl, (32'd1 << CtrlGnssOk) | (32'd1 << CtrlSteer));
    wait_routines(1000);
    wait_ticks(10);
    if (model.done.size() != from + 2 || model.done[from+1].kind != RoutineClose ||
        model.done[from+1].op != OpLoad || model.done[from+1].load != model.done[from].load + 1 + grant_to_load(OpLoad))
      fail("testbench: the queued close does not run as the load of OFF after the pulse");
    rd_only(RegYLo);
    rd_only(RegYHi);
    read_pulse_regs();
    check_no_loss("EN cleared with a queued routine");
  endtask

  // tick in which the position first shows a count, with the increment at 0
  function automatic longint count_tick(longint count);
    longint ahead;
    ahead = count - model.tod.ticks;
    if (ahead <= 0) ahead += model.tps();
    return model.now + ahead;
  endfunction

  // TPS written a few hundred ticks below the count, so the wrap leaves that many ticks past the second
  task automatic test_pps_fine_wrap();
    longint count;
    longint below;
    longint access;
    bit [31:0] tps_new;
    bit seen;
    watchdog_ticks = 150_000;
    setup_basic(8192, 3, 15);
    for (longint k = 0; k < 12; k++) begin
      at_tick(count_tick(1000));
      wr(RegTps, 32'd8192);

      count = 4900 + longint'($urandom_range(0, 200));
      below = 300 + 2 * longint'($urandom_range(0, 99)) + k % 2;
      tps_new = 32'(count - below);
      access = count_tick(count);
      wr_at(access, RegTps, tps_new);

      // the new TPS counts from the update at the end of the next tick, which wraps to below + 2 ticks
      seen = 0;
      for (longint t = access + 1; t <= access + 3 && !seen; t++) begin
        at_tick(t);
        if (pps === 1'b1) begin
          seen = 1;
          if (pps_fine !== 4'd0)
            fail($sformatf("TPS %0d written at count %0d: pps_fine_o %0d at the 1PPS rise, %0d ticks past the second, expected 0",
                           tps_new, count, pps_fine, below + 2));
        end
      end
      if (!seen) fail($sformatf("TPS %0d written at count %0d: no 1PPS within 3 ticks of the write",
                                tps_new, count));
      wait_ticks(100);
    end
    rd_only(RegTodTicks);
    rd_only(RegTodSec);
  endtask

  // PPS_WIDTH above TPS keeps pps_o high, and a width of 0 ends the pulse at the next wrap
  task automatic test_pps_width_zero();
    longint wrap;
    watchdog_ticks = 60_000;
    setup_basic(4096, 3, 15);
    wr(RegPpsWidth, 32'd6000);

    // the first wrap raises the pulse, the second restarts it
    wrap = count_tick(4095);
    at_tick(wrap + 1);
    if (pps !== 1'b1) fail("PPS_WIDTH 6,000 at TPS 4,096: pps_o low after the first wrap, expected high");
    wrap = count_tick(4095);
    at_tick(wrap + 1);
    if (pps !== 1'b1) fail("PPS_WIDTH 6,000 at TPS 4,096: pps_o low after the second wrap, expected high");

    at_tick(count_tick(2000));
    wr(RegPpsWidth, 32'd0);
    wrap = count_tick(4095);
    at_tick(wrap);
    if (pps !== 1'b1) fail("PPS_WIDTH written 0 during the pulse: pps_o low before the wrap, expected high");
    for (longint t = wrap + 1; t <= wrap + 4; t++) begin
      at_tick(t);
      if (pps !== 1'b0)
        fail($sformatf("PPS_WIDTH written 0 during the pulse: pps_o high %0d ticks after the wrap, expected low",
                       t - wrap));
    end

    // no pulse at a wrap with a width of 0, then a normal one
    wrap = count_tick(4095);
    at_tick(wrap + 2);
    if (pps !== 1'b0) fail("PPS_WIDTH 0: pps_o high after a wrap, expected low");
    wr(RegPpsWidth, 32'd64);
    wrap = count_tick(4095);
    at_tick(wrap + 1);
    if (pps !== 1'b1) fail("PPS_WIDTH 64 after 0: pps_o low after the wrap, expected high");
    at_tick(wrap + 70);
    if (pps !== 1'b0) fail("PPS_WIDTH 64 after 0: pps_o high 70 ticks after the wrap, expected low");
  endtask

  // a learned value read back as A_LO or D_LO and then the high word
  task automatic expect_learned(bit [11:0] low_addr, longint value, string what);
    expect_word(low_addr, 32'(value), $sformatf("%s: low word", what));
    expect_word(low_addr + 12'h4, 32'(sext(value >>> 32, 16)), $sformatf("%s: high word", what));
  endtask

  // writes of the learned values with no byte strobe, for a and then for d
  task automatic test_nostrobe_learned();
    bit [11:0] low_addr;
    string name;
    watchdog_ticks = 30_000;
    setup_basic(8192, 3, 15);
    for (int v = 0; v < 2; v++) begin
      low_addr = v == 0 ? RegALo : RegDLo;
      name = v == 0 ? "A" : "D";

      wr(low_addr, 32'hAABB_CCDD);
      wr(low_addr, 32'h1122_3344, 4'h0);
      wr(low_addr + 12'h4, 32'h0000_5566);
      wait_ticks(10);
      expect_learned(low_addr, 64'h5566_AABB_CCDD,
                     $sformatf("%s_LO 0xAABBCCDD, %s_LO 0x11223344 with no strobe, %s_HI 0x5566", name, name, name));

      wr(low_addr, 32'h0A0B_0C0D);
      wr(low_addr + 12'h4, 32'h0000_7777, 4'h0);
      wait_ticks(10);
      expect_learned(low_addr, 64'h5566_AABB_CCDD,
                     $sformatf("%s_LO 0x0A0B0C0D staged, %s_HI 0x7777 with no strobe", name, name));

      // the stage is still the last strobed low word
      wr(low_addr + 12'h4, 32'h0000_0123);
      wait_ticks(10);
      expect_learned(low_addr, 64'h0123_0A0B_0C0D, $sformatf("%s_HI 0x0123 after the unstrobed write", name));
    end
  endtask

  // QERR written with no byte strobe, alone and over a fresh report
  task automatic test_nostrobe_qerr();
    bit [31:0] report;
    longint slot;
    longint detect;
    watchdog_ticks = 150_000;
    setup_basic(4096, 3, 15);

    wr(RegQerr, 32'h0A01_2345, 4'h0);
    wait_ticks(6);
    expect_word(RegQerr, 32'h0, "QERR 0x0A012345 with no strobe after reset: QERR");
    expect_counter(CntOverwrite, 0, "QERR with no strobe after reset: OVERWRITE_CNT");

    // a fresh report stays the one the pulse uses
    wait_close();
    wait_ticks(4);
    slot = (model.last_closed + 1) & 64'hFFFF_FFFF;
    report = qerr_word(1234, slot);
    wr(RegQerr, report);
    wr(RegQerr, 32'h0F03_FFFF, 4'h0);
    wait_ticks(6);
    expect_word(RegQerr, report | (32'd1 << QerrFreshBit),
                $sformatf("QERR 0x%08h, then 0x0F03FFFF with no strobe: QERR", report));
    expect_counter(CntOverwrite, 0, "QERR over a fresh report with no strobe: OVERWRITE_CNT");
    detect = detect_tick_for(256 * 40);
    pulse_detected_at(detect);
    at_tick(detect + 30);
    wait_routines(1000);
    read_pulse_regs();
    expect_counter(CntSawMiss, 0, "pulse after a fresh report and an unstrobed QERR write: SAW_MISS_CNT");
    expect_word(RegQerr, report, "QERR after the pulse used the report");

    // a used report is not made fresh again, so the pulse 16 slots on has no report
    wr(RegQerr, 32'h0, 4'h0);
    wait_ticks(6);
    expect_word(RegQerr, report, $sformatf("used report 0x%08h, then QERR with no strobe: QERR", report));
    while (model.last_closed != ((slot + 15) & 64'hFFFF_FFFF)) wait_close();
    wait_ticks(4);
    detect = detect_tick_for(256 * 40);
    pulse_detected_at(detect);
    at_tick(detect + 30);
    wait_routines(1000);
    read_pulse_regs();
    expect_counter(CntSawMiss, 1,
                   $sformatf("pulse of slot %0d after an unstrobed QERR write over the used report of slot %0d: SAW_MISS_CNT",
                             slot + 16, slot));
    read_counters();
  endtask

  // SEC_SET with no byte strobe around a wrapping update
  task automatic test_nostrobe_sec();
    longint wrap;
    longint seconds;
    bit [31:0] data;
    watchdog_ticks = 60_000;
    setup_basic(4096, 3, 15);
    for (longint offset = -2; offset <= 1; offset++) begin
      wrap = count_tick(4095);
      if (wrap + offset - 2 <= now_tick()) wrap += model.tps();
      seconds = model.tod.sec + (wrap - now_tick() > model.tps() ? 2 : 1);
      wr_at(wrap + offset, RegSecSet, 32'h0000_1234, 4'h0);
      at_tick(wrap + 6);
      rd(RegTodTicks, data);
      expect_word(RegTodSec, 32'(seconds),
                  $sformatf("SEC_SET with no strobe, access %0d ticks from the tick whose update wraps: TOD_SEC", offset));
      wait_ticks(200);
    end

    // lane 1 alone: the other lanes follow the update of the load tick, so a wrap in the tick
    // before the load, in the load's own update or after it is kept in the low byte
    for (longint offset = -2; offset <= 1; offset++) begin
      wrap = count_tick(4095);
      if (wrap + offset - 2 <= now_tick()) wrap += model.tps();
      seconds = model.tod.sec + (wrap - now_tick() > model.tps() ? 2 : 1);
      wr_at(wrap + offset, RegSecSet, 32'h0000_1200, 4'h2);
      at_tick(wrap + 6);
      rd(RegTodTicks, data);
      expect_word(RegTodSec, (32'(seconds) & 32'hFFFF_00FF) | 32'h0000_1200,
                  $sformatf("SEC_SET of lane 1 only, access %0d ticks from the tick whose update wraps: TOD_SEC",
                            offset));
      wr(RegSecSet, 32'h0000_0003);
      wait_ticks(200);
    end
  endtask

  // loads, EMPTY_CNT and LOS of one TPS write in OFF, judged some ticks after the last close due
  task automatic expect_closes(longint loads_since, longint loads, longint empty, bit los, string what);
    bit [31:0] data;
    if (load_count - loads_since != loads)
      fail($sformatf("%s: %0d loads, expected %0d", what, load_count - loads_since, loads));
    expect_counter(CntEmpty, empty, $sformatf("%s: EMPTY_CNT", what));
    rd(RegStatus, data);
    if (data[StatLos] !== los) fail($sformatf("%s: STATUS.LOS %b, expected %b", what, data[StatLos], los));
    expect_irq(IrqLos, los, $sformatf("%s: LOS interrupt", what));
  endtask

  task automatic pulse_soon(longint te);
    longint detect;
    pulse_te(te, 16, detect);
    at_tick(detect + 30);
    wait_routines(1000);
  endtask

  // TPS raised in OFF in the last quarter of the second, and lowered at the same count
  task automatic test_tps_raise();
    longint count;
    longint loads;
    string what;
    watchdog_ticks = 200_000;
    setup_basic(4096, 3, 1);
    wr(RegIrqEn, 32'h0);

    // slot 1 filled and closed, then TPS 16,384 while slot 2 is open
    pulse_in_next_slot(256 * 100);
    wait_close();
    wait_routines(200);
    clear_irq();
    wr(RegEmptyCnt, 32'h0);
    count = 3100 + longint'($urandom_range(0, 900));
    what = $sformatf("TPS 4,096 raised to 16,384 at count %0d after slot 1 closed", count);
    loads = load_count;
    wr_at(count_tick(count), RegTps, 32'd16384);
    at_tick(count_tick(8192) + 40);
    expect_closes(loads, 0, 0, 1'b0, $sformatf("%s, by count 8,232", what));
    pulse_soon(256 * 100);
    at_tick(count_tick(8192) + 40);
    expect_closes(loads, 2, 0, 1'b0, $sformatf("%s, after the filled close of slot 2", what));

    // slot 3 filled, then TPS 4,096 at the same count closes it at once
    pulse_soon(256 * 100);
    at_tick(count_tick(2000));
    clear_irq();
    wr(RegEmptyCnt, 32'h0);
    count = 3100 + longint'($urandom_range(0, 900));
    what = $sformatf("TPS 16,384 lowered to 4,096 at count %0d before slot 3 closed", count);
    loads = load_count;
    wr_at(count_tick(count), RegTps, 32'd4096);
    wait_ticks(40);
    expect_closes(loads, 1, 0, 1'b0, $sformatf("%s, 40 ticks on", what));
    at_tick(count_tick(2048) + 40);
    expect_closes(loads, 2, 1, 1'b1, $sformatf("%s, after the empty close of slot 4", what));

    // the run of empty slots counts one close of slot 5 with LOS_SLOTS at 2
    wr(RegPulseCfg, (32'd2 << LosSlotsLsb) | 32'd3);
    pulse_soon(256 * 100);
    wait_close();
    wait_routines(200);
    clear_irq();
    wr(RegEmptyCnt, 32'h0);
    count = 3100 + longint'($urandom_range(0, 900));
    what = $sformatf("TPS 4,096 raised to 16,384 at count %0d after slot 5 closed, LOS_SLOTS 2", count);
    loads = load_count;
    wr_at(count_tick(count), RegTps, 32'd16384);

    // past count 8,192 of second 5, then past the close of slot 6, which no pulse fills
    at_tick(count_tick(8192) + 40);
    at_tick(count_tick(8192) + 40);
    expect_closes(loads, 1, 1, 1'b0, $sformatf("%s, after the empty close of slot 6", what));
    read_counters();
  endtask

  task automatic run_test(string name);
    case (name)
      "reg_reset": test_reg_reset();
      "reg_access": test_reg_access();
      "reg_errors": test_reg_errors();
      "refusals": test_refusals();
      "slew_loads": test_slew_loads();
      "slew_empty": test_slew_empty();
      "irq": test_irq();
      "irq_collision": test_irq_collision();
      "stamps_digital": stamps(40, 1'b0, 64'h0000_1234_5678_9ABC, 1'b0);
      "stamps_osc": stamps(30, 1'b1, 64'h0000_2000_0000_0001, 1'b0);
      "stamps_polarity": stamps(30, 1'b0, -64'sh0000_0876_5432_1001, 1'b1);
      "stamps_edge": test_stamps_edge();
      "stamps_boundary": test_stamps_boundary();
      "min_high": test_min_high();
      "slots_step": test_slots_step();
      "jam_forward": jam_slots(1'b1);
      "jam_back": jam_slots(1'b0);
      "err_double": test_err_double();
      "count_saturate": test_count_saturate();
      "err_outlier_track": test_err_outlier_track();
      "err_outlier_holdover": test_err_outlier_holdover();
      "jam_window": test_jam_window();
      "holdover_off": test_holdover_off();
      "los": test_los();
      "gnss_ok_low": test_gnss_ok_low();
      "saw_pairing": saw_pairing(1'b0);
      "saw_pairing_req": saw_pairing(1'b1);
      "reset_mid": test_reset_mid();
      "rand_init": test_rand_init();
      "latency": test_latency();
      "front_timing": test_front_timing();
      "neighbours_off": neighbours(1'b0);
      "neighbours_acquire": neighbours(1'b1);
      "holdoff_en": holdoff("en");
      "holdoff_en_learned": holdoff("en_learned");
      "holdoff_ctrl": holdoff("ctrl");
      "en_off_queued": test_en_off_queued();
      "pair_behind_load": test_pair_behind_load();
      "change_limit": test_change_limit();
      "learned_replace": test_learned_replace();
      "load_after_enable": test_load_after_enable();
      "pair_window": test_pair_window();
      "change_timing": test_change_timing();
      "learned_same": test_learned_same();
      "clamp_status": test_clamp_status();
      "order_random": test_order_random(1'b0);
      "order_random_track": test_order_random(1'b1);
      "pps_fine_wrap": test_pps_fine_wrap();
      "pps_width_zero": test_pps_width_zero();
      "nostrobe_learned": test_nostrobe_learned();
      "nostrobe_qerr": test_nostrobe_qerr();
      "nostrobe_sec": test_nostrobe_sec();
      "tps_raise": test_tps_raise();
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    if (test_name == "") $fatal(1, "no +TEST=<name> given");
    verbose = $test$plusargs("VERBOSE");
    model = new();
    model.trace = $test$plusargs("TRACE");
    pol = 1'b0;
    gnss_pps = 1'b0;
    apb.idle();

    // the reset falls just after time 0, so a random start state is reset as at power-up
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    wait_ticks(4);
    apply_reset(2);
    run_test(test_name);
    wait_ticks(8);
    $display("summary: %0d reads and %0d pslverr outcomes compared, %0d 1PPS edges, %0d loads, %0d pulses driven",
             reads_checked, errs_checked, pps_edges, load_count, pulses_driven);
    $display("METRIC busy_compared_high=%0d busy_compared_low=%0d", model.busy_compared[1], model.busy_compared[0]);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
