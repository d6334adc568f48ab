`timescale 1ps / 1ps

module tb_loop;

  import kfl_pkg::*;
  import kfl_loop_pkg::*;
  import kfl_ref_pkg::*;

  // register map
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegCmd = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegIrqRaw = 12'h010;
  localparam logic [11:0] RegFaults = 12'h01C;
  localparam logic [11:0] RegTGuard = 12'h040;
  localparam logic [11:0] RegTPump = 12'h044;
  localparam logic [11:0] RegTDark = 12'h048;
  localparam logic [11:0] RegTDetect = 12'h04C;
  localparam logic [11:0] RegTDead = 12'h050;
  localparam logic [11:0] RegGuardCfg = 12'h054;
  localparam logic [11:0] RegAdcConv = 12'h058;
  localparam logic [11:0] RegAdcSpi = 12'h05C;
  localparam logic [11:0] RegDetWin = 12'h060;
  localparam logic [11:0] RegLasWin = 12'h064;
  localparam logic [11:0] RegLasMod = 12'h068;
  localparam logic [11:0] RegLasDac = 12'h06C;
  localparam logic [11:0] RegLasGain = 12'h070;
  localparam logic [11:0] RegLiaCfg = 12'h074;
  localparam logic [11:0] RegNominalLo = 12'h078;
  localparam logic [11:0] RegNominalHi = 12'h07C;
  localparam logic [11:0] RegDelta = 12'h080;
  localparam logic [11:0] RegKp = 12'h084;
  localparam logic [11:0] RegKi = 12'h088;
  localparam logic [11:0] RegKd = 12'h08C;
  localparam logic [11:0] RegLockThr = 12'h090;
  localparam logic [11:0] RegUnlockThr = 12'h094;
  localparam logic [11:0] RegCounts = 12'h098;
  localparam logic [11:0] RegSweepStep = 12'h09C;
  localparam logic [11:0] RegSweepCfg = 12'h0A0;
  localparam logic [11:0] RegSweepMin = 12'h0A4;
  localparam logic [11:0] RegYLo = 12'h100;
  localparam logic [11:0] RegYHi = 12'h104;
  localparam logic [11:0] RegILo = 12'h108;
  localparam logic [11:0] RegIHi = 12'h10C;
  localparam logic [11:0] RegDLo = 12'h110;
  localparam logic [11:0] RegDHi = 12'h114;
  localparam logic [11:0] RegErrLo = 12'h118;
  localparam logic [11:0] RegErrHi = 12'h11C;
  localparam logic [11:0] RegLasInt = 12'h120;
  localparam logic [11:0] RegLasWord = 12'h124;
  localparam logic [11:0] RegTps = 12'h188;
  localparam logic [11:0] RegPpsWidth = 12'h18C;

  localparam int unsigned StatusISat = 9;
  localparam int unsigned StatusDSat = 10;
  localparam int unsigned StatusAlSat = 12;
  localparam int unsigned StatusLzSat = 13;
  localparam int unsigned StatusWordSat = 14;

  localparam int unsigned CmdCommit = 0;
  localparam int unsigned CmdGo = 1;
  localparam int unsigned CmdHold = 2;
  localparam int unsigned CmdSweep = 3;
  localparam int unsigned CmdStop = 4;

  localparam int unsigned LoadOffset = 160;

  // clock and reset
  logic clk;
  logic rst_n;
  longint tick;

  initial begin
    clk = 1'b0;
    forever begin
      #1176 clk = 1'b1;
      #1177 clk = 1'b0;
    end
  end

  always @(posedge clk) tick <= tick + 1;

  // design
  kfl_apb_if apb (.clk(clk));

  // the loop tests leave the interrupt line and the time of day to other tests
  // verilator lint_off UNUSEDSIGNAL
  logic        irq;
  logic        adc_cnv;
  logic        adc_sck;
  logic        adc_sdi;
  logic        adc_sdo;
  logic        light;
  logic [ 3:0] light_fine;
  logic [15:0] laser_word;
  logic        laser_load;
  logic [47:0] int_word;
  logic        int_load;
  logic [47:0] out_word;
  logic        out_load;
  logic        pps;
  logic [ 3:0] pps_fine;
  // verilator lint_on UNUSEDSIGNAL
  logic [17:0] adc_code;
  logic        adc_drop;

  kfl_top u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .psel_i          (apb.psel),
    .penable_i       (apb.penable),
    .pwrite_i        (apb.pwrite),
    .paddr_i         (apb.paddr),
    .pwdata_i        (apb.pwdata),
    .pstrb_i         (apb.pstrb),
    .pprot_i         (apb.pprot),
    .prdata_o        (apb.prdata),
    .pready_o        (apb.pready),
    .pslverr_o       (apb.pslverr),
    .irq_o           (irq),
    .adc_cnv_o       (adc_cnv),
    .adc_sck_o       (adc_sck),
    .adc_sdi_o       (adc_sdi),
    .adc_sdo_i       (adc_sdo),
    .light_o         (light),
    .light_fine_o    (light_fine),
    .laser_dac_word_o(laser_word),
    .laser_dac_load_o(laser_load),
    .syn_int_word_o  (int_word),
    .syn_int_load_o  (int_load),
    .syn_out_word_o  (out_word),
    .syn_out_load_o  (out_load),
    .pps_o           (pps),
    .pps_fine_o      (pps_fine)
  );

  kfl_adc_model u_adc (
    .cnv   (adc_cnv),
    .sck   (adc_sck),
    .sdi   (adc_sdi),
    .sdo   (adc_sdo),
    .code_i(adc_code),
    .drop_i(adc_drop)
  );

  // test settings
  string test_name;
  int unsigned seed;
  longint cycle_budget;
  int error_count;
  bit laser_on;
  bit verbose;
  real conv_ns;

  // operating configuration, durations in sixteenths
  // the Ramsey cycle is compressed to 2061.5 ticks (2421.5 with the laser
  // window) and the ADC to a 60-tick interval, to keep the suite short
  // register fields take only the low bits of these settings
  // verilator lint_off UNUSEDSIGNAL
  int unsigned dur_guard = 240 * 16;
  int unsigned dur_pump = 120 * 16;
  int unsigned dur_dark = 1000 * 16 + 8;
  int unsigned dur_detect = 240 * 16 + 4;
  int unsigned dur_dead = 460 * 16 + 12;
  int unsigned settle = 16;
  int unsigned dark_lead = 40;
  int unsigned conv_interval = 60;
  int unsigned conv_timeout = 50;
  int unsigned sck_half = 1;
  int unsigned capture_delay = 2;
  int unsigned n_det = 4;
  int unsigned det_delay = 8;
  int unsigned n_las = 0;
  int unsigned las_delay = 20;
  int unsigned mod_half = 2;
  int unsigned mod_lag = 0;
  int unsigned mod_blank = 0;
  int unsigned las_bias = 32768;
  int unsigned las_depth = 600;
  int unsigned las_gain = 32'h1200_0000;
  longint nominal = 64'h0000_8000_0000_0000;
  int unsigned phase_duration[5];
  // verilator lint_on UNUSEDSIGNAL

  kfl_ref_model model;
  kfl_plant_model plant;
  kfl_osc_model osc;
  kfl_syn_model syn;
  kfl_syn_model shadow_syn;
  kfl_rng rng;

  task automatic fail(input string message);
    error_count++;
    $error("%s", message);
  endtask

  // apb helpers
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic err;
    apb.write(addr, data, 4'hF, err);
    if (err) fail($sformatf("write of 0x%08h to 0x%03h refused", data, addr));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    logic err;
    apb.read(addr, data, err);
    if (err) fail($sformatf("read of 0x%03h refused", addr));
  endtask

  task automatic command(input int unsigned bit_index);
    reg_write(RegCmd, 32'd1 << bit_index);
    case (bit_index)
      CmdGo: model.command(1'b1, 1'b0, 1'b0, 1'b0);
      CmdHold: model.command(1'b0, 1'b1, 1'b0, 1'b0);
      CmdSweep: model.command(1'b0, 1'b0, 1'b1, 1'b0);
      CmdStop: model.command(1'b0, 1'b0, 1'b0, 1'b1);
      default: ;
    endcase
  endtask

  function automatic logic [31:0] duration(input int unsigned sixteenths);
    return sixteenths & 32'h0FFF_FFFF;
  endfunction

  task automatic configure();
    logic [31:0] status;
    int unsigned polls;

    phase_duration = '{dur_guard, dur_pump, dur_dark, dur_detect, dur_dead};
    reg_write(RegTGuard, duration(dur_guard));
    reg_write(RegTPump, duration(dur_pump));
    reg_write(RegTDark, duration(dur_dark));
    reg_write(RegTDetect, duration(dur_detect));
    reg_write(RegTDead, duration(dur_dead));
    reg_write(RegGuardCfg, {16'(dark_lead), 16'(settle)});
    reg_write(RegAdcConv, {6'd0, 10'(conv_timeout), 6'd0, 10'(conv_interval)});
    reg_write(RegAdcSpi, {20'd0, 4'(capture_delay), 5'd0, 3'(sck_half)});
    reg_write(RegDetWin, {6'd0, 10'(det_delay), 6'd0, 10'(n_det)});
    reg_write(RegLasWin, {6'd0, 10'(las_delay), 6'd0, 10'(n_las)});
    reg_write(RegLasMod, {8'd0, 8'(mod_blank), 8'(mod_lag), 8'(mod_half)});
    reg_write(RegLasDac, {16'(las_depth), 16'(las_bias)});
    reg_write(RegLasGain, las_gain);
    reg_write(RegLiaCfg, {15'd0, model.clk_pol, 1'b0, 7'(model.p_las), 1'b0, 7'(model.p_clk)});
    reg_write(RegNominalLo, nominal[31:0]);
    reg_write(RegNominalHi, {16'd0, nominal[47:32]});
    reg_write(RegDelta, 32'(model.delta));
    reg_write(RegKp, {2'b00, 6'(model.kp_shift), 24'(model.kp_mantissa)});
    reg_write(RegKi, {2'b00, 6'(model.ki_shift), 24'(model.ki_mantissa)});
    reg_write(RegKd, {2'b00, 6'(model.kd_shift), 24'(model.kd_mantissa)});
    reg_write(RegLockThr, 32'(model.lock_thr));
    reg_write(RegUnlockThr, 32'(model.unlock_thr));
    reg_write(RegCounts, {8'd0, 8'(model.fault_cnt), 8'(model.unlock_cnt), 8'(model.lock_cnt)});
    reg_write(RegSweepStep, 32'(model.sweep_step));
    reg_write(RegSweepCfg, {16'd0, 8'(model.sweep_dwell), 8'(model.sweep_span)});
    reg_write(RegSweepMin, 32'(model.sweep_min));
    model.nominal = nominal;
    model.n_det = int'(n_det);
    model.n_las = int'(n_las);
    model.mod_half = int'(mod_half);
    model.mod_lag = int'(mod_lag);
    model.mod_blank = int'(mod_blank);
    model.las_bias = longint'(las_bias);
    model.las_depth = longint'(las_depth);
    model.las_mantissa = longint'(las_gain[23:0]);
    model.las_shift = int'(las_gain[29:24]);
    model.las_pol = las_gain[31];

    reg_write(RegCmd, 32'd1 << CmdCommit);
    polls = 0;
    do begin
      reg_read(RegStatus, status);
      polls++;
    end while ((status[0] || status[1]) && polls < 200);
    if (status[0] || status[1]) fail("commit still pending after 200 polls");
    reg_read(RegIrqRaw, status);
    if (status[IrqCfgErr]) fail("commit refused with CFG_ERR");

    model.apply();
  endtask

  // settings loaded by a commit while the sequencer runs
  bit apply_pending = 1'b0;
  int staged_p_clk;
  int staged_p_las;
  longint staged_kp;
  longint staged_ki;
  longint staged_kd;
  longint staged_lock_thr;
  longint staged_unlock_thr;
  longint staged_sweep_min;
  int unsigned staged_las_depth;

  task automatic stage_current();
    staged_p_clk = model.p_clk;
    staged_p_las = model.p_las;
    staged_kp = model.kp_mantissa;
    staged_ki = model.ki_mantissa;
    staged_kd = model.kd_mantissa;
    staged_lock_thr = model.lock_thr;
    staged_unlock_thr = model.unlock_thr;
    staged_sweep_min = model.sweep_min;
    staged_las_depth = las_depth;
  endtask

  // the apply falls at the end of the pattern in progress, so this must be
  // called early in a pattern
  task automatic commit_running();
    // verilator lint_off UNUSEDSIGNAL
    // only PENDING and ARMED are looked at
    logic [31:0] status;
    // verilator lint_on UNUSEDSIGNAL
    reg_write(RegLiaCfg, {15'd0, model.clk_pol, 1'b0, 7'(staged_p_las), 1'b0, 7'(staged_p_clk)});
    reg_write(RegKp, {2'b00, 6'(model.kp_shift), 24'(staged_kp)});
    reg_write(RegKi, {2'b00, 6'(model.ki_shift), 24'(staged_ki)});
    reg_write(RegKd, {2'b00, 6'(model.kd_shift), 24'(staged_kd)});
    reg_write(RegLockThr, 32'(staged_lock_thr));
    reg_write(RegUnlockThr, 32'(staged_unlock_thr));
    reg_write(RegSweepMin, 32'(staged_sweep_min));
    reg_write(RegLasDac, {16'(staged_las_depth), 16'(las_bias)});
    reg_write(RegCmd, 32'd1 << CmdCommit);
    apply_pending = 1'b1;
    reg_read(RegStatus, status);
    if (!status[0] && !status[1]) fail("commit neither pending nor armed after CMD.COMMIT");
  endtask

  function automatic void apply_staged();
    model.p_clk = staged_p_clk;
    model.p_las = staged_p_las;
    model.kp_mantissa = staged_kp;
    model.ki_mantissa = staged_ki;
    model.kd_mantissa = staged_kd;
    model.lock_thr = staged_lock_thr;
    model.unlock_thr = staged_unlock_thr;
    model.sweep_min = staged_sweep_min;
    las_depth = staged_las_depth;
    model.las_depth = longint'(staged_las_depth);
    model.apply();
    apply_pending = 1'b0;
  endfunction

  // plant and shadow state per cycle
  int light_pulses;
  int cycle_index;
  int load_index;
  real dark_time;
  real detect_time;
  real detect_light;
  real shadow_light;
  real pending_gauss;
  int pending_kind;
  int las_index;

  longint win_sum;
  longint win_dark;
  longint las_sum;
  bit win_ok;
  real shadow_sum;
  real shadow_dark;
  int det_count;

  // residual detuning of the centre frequency, per pattern
  real residual_cycle[4];
  real shadow_residual_cycle[4];
  real residual_pattern;
  real shadow_residual_pattern;
  event pattern_loaded;
  event word_loaded;
  int loaded_step;
  bit word_clamped;

  // drop plan
  int drop_cycle = -1;
  int drop_index = 0;
  int drop_kind = 2;
  int drops_done = 0;

  // sequencer timing check
  longint enable_tick = -1;
  longint first_guard = -1;
  longint edge_position;
  logic [2:0] phase_index;

  function automatic real now_ticks();
    return $realtime / TickPs;
  endfunction

  // time of day driven by the output words seen at the port
  // the model starts at the first 1PPS after TPS is written, where the
  // fraction is still 0 because no word has loaded yet
  // two more copies add each new word one update early and one update late,
  // so that a test can show where its edges tell the readings apart
  localparam int TodSpec = 0;
  localparam int TodEarly = 1;
  localparam int TodLate = 2;
  localparam int TodReadings = 3;
  localparam longint FracMask = (64'sd1 <<< 52) - 1;

  bit tod_on = 1'b0;
  bit tod_synced = 1'b0;
  longint tod_tps;
  longint pps_width;
  longint tod_ticks[TodReadings];
  longint tod_frac[TodReadings];
  longint tod_word;
  longint tod_word_used;
  longint pps_rise_tick = -1;
  int pps_fine_expected;
  int pps_count;
  int pps_apart[TodReadings];
  logic prev_pps = 1'b0;

  // one update, giving the fine code of the 1PPS edge it starts or -1
  function automatic int tod_advance(inout longint ticks, inout longint frac, input longint inc,
                                     input longint tps);
    longint sum;
    sum = frac + inc;
    frac = sum & FracMask;
    ticks += 1 + (sum >>> 52);
    if (ticks < tps) return -1;
    ticks -= tps;
    return (ticks == 0) ? 15 - int'(frac >>> 48) : 0;
  endfunction

  task automatic tod_tick();
    longint inc[TodReadings];
    int code[TodReadings];
    bit expect_high;
    if (!tod_synced) begin
      if (pps === 1'b1 && prev_pps === 1'b0) begin
        tod_synced = 1'b1;
        foreach (tod_ticks[k]) begin
          tod_ticks[k] = 0;
          tod_frac[k] = 0;
          pps_apart[k] = 0;
        end
        tod_word = 0;
        tod_word_used = 0;
        pps_rise_tick = tick;
        pps_fine_expected = 15;
        pps_count = 0;
      end
      prev_pps = pps;
      if (!tod_synced) return;
    end

    // outputs of the update that ended the previous tick
    expect_high = pps_rise_tick >= 0 && tick - pps_rise_tick < pps_width;
    if (pps !== expect_high)
      fail($sformatf("tick %0d: pps_o %b, time-of-day model %b", tick, pps, expect_high));
    if (tick == pps_rise_tick) begin
      if (int'(pps_fine) != pps_fine_expected)
        fail($sformatf("tick %0d: pps_fine_o %0d, time-of-day model %0d", tick, pps_fine, pps_fine_expected));
      pps_count++;
    end
    prev_pps = pps;

    // update at the end of this tick
    // a word loaded in this tick is first added by the next update
    inc[TodSpec] = tod_word;
    inc[TodEarly] = (out_load === 1'b1) ? longint'($signed(out_word)) : tod_word;
    inc[TodLate] = tod_word_used;
    foreach (code[k]) code[k] = tod_advance(tod_ticks[k], tod_frac[k], inc[k], tod_tps);
    if (code[TodSpec] >= 0) begin
      pps_rise_tick = tick + 1;
      pps_fine_expected = code[TodSpec];
      foreach (code[k]) if (code[k] != code[TodSpec]) pps_apart[k]++;
    end
    tod_word_used = tod_word;
    if (out_load === 1'b1) tod_word = longint'($signed(out_word));
  endtask

  // The readings differ in time by the present increment, at most 2^-20
  // tick, so their edges part only where the fraction crosses a sixteenth
  // within one update. TPS is rewritten just after an edge so that the next
  // edge falls on such an update, found by stepping the model ahead with the
  // present increment.
  localparam longint PlanLead = 400;
  localparam longint PlanHorizon = 64'd1 << 20;

  task automatic pps_apart_edge(input int other, input string phase);
    longint ticks[TodReadings];
    longint frac[TodReadings];
    longint other_before;
    longint tps;
    longint rise;
    int count;
    int apart;
    int spec_code;
    int other_code;
    string other_edge;
    string other_name;
    bit found;

    count = pps_count;
    wait (pps_count > count);
    #1;
    if (tod_word != tod_word_used || tod_word != model.y) begin
      fail($sformatf("%s: the increment is still moving, no edge planned", phase));
      return;
    end

    // search
    foreach (ticks[k]) begin
      ticks[k] = tod_ticks[k];
      frac[k] = tod_frac[k];
    end
    found = 1'b0;
    for (longint n = 1; n <= PlanHorizon && !found; n++) begin
      other_before = ticks[other];
      void'(tod_advance(ticks[TodSpec], frac[TodSpec], tod_word, 64'sh7FFF_FFFF_FFFF));
      void'(tod_advance(ticks[other], frac[other], tod_word, 64'sh7FFF_FFFF_FFFF));
      if (n >= PlanLead) begin
        tps = ticks[TodSpec];
        spec_code = 15 - int'(frac[TodSpec] >>> 48);
        if (other_before >= tps || ticks[other] < tps) other_code = -1;
        else if (ticks[other] > tps) other_code = 0;
        else other_code = 15 - int'(frac[other] >>> 48);
        found = other_code != spec_code;
        rise = tick + n + 1;
      end
    end
    if (!found) begin
      fail($sformatf("%s: no update within %0d ticks separates the readings", phase, PlanHorizon));
      return;
    end

    // place the edge
    reg_write(RegTps, 32'(tps));
    tod_tps = tps;
    if (tod_ticks[TodSpec] + 16 > tps || tick + 16 > rise)
      fail($sformatf("%s: TPS %0d written too late", phase, tps));

    // the edge itself
    count = pps_count;
    apart = pps_apart[other];
    wait (pps_count > count);
    if (tick != rise) fail($sformatf("%s: 1PPS in tick %0d, planned for tick %0d", phase, tick, rise));
    if (pps_apart[other] == apart)
      fail($sformatf("%s: the planned edge in tick %0d does not separate the readings", phase, rise));
    if (other == TodEarly) other_name = "early";
    else other_name = "late";
    if (other_code < 0) other_edge = "another tick";
    else other_edge = $sformatf("fine %0d", other_code);
    $display("%s: 1PPS in tick %0d fine %0d, the %s reading gives %s", phase, rise, spec_code,
             other_name, other_edge);
  endtask

  // monitors on the falling edge, half a tick away from every flop
  logic prev_light;

  always @(negedge clk) begin
    if (!rst_n) begin
      prev_light <= 1'b0;
    end else begin
      prev_light <= light;
      monitor_tick();
    end
  end

  task automatic monitor_tick();
    real t;
    t = now_ticks();

    // enable write seen in its access tick
    if (apb.psel && apb.penable && apb.pwrite && apb.paddr == RegCtrl && apb.pwdata[0] && enable_tick < 0)
      enable_tick = tick;

    // synthesizer loads
    if (int_load !== out_load) fail("interrogation and output load strobes differ");
    if (int_load === 1'b1) on_load(t);

    // light edges
    if (light !== prev_light) on_light_edge(t);

    check_schedule();
    check_laser_word();
    if (tod_on) tod_tick();

    // adc stimulus for the next conversion
    drive_adc(t);
  endtask

  // conversion schedule, counted from coarse ticks
  logic prev_cnv;
  longint cnv_rise_tick;
  longint dark_sample_tick;
  int dark_samples;
  int las_samples;
  int det_samples;
  longint pump_tick = -1;
  longint dark_start_tick = -1;
  longint detect_tick = -1;
  bit laser_high;

  always @(negedge clk) prev_cnv <= adc_cnv;

  task automatic check_schedule();
    longint expected;
    if (adc_cnv === 1'b1 && prev_cnv === 1'b0) begin
      cnv_rise_tick = tick;
      if (light === 1'b0) begin
        dark_sample_tick = tick;
        dark_samples++;
      end else if (light_pulses % 2 == 1) begin
        expected = pump_tick + longint'(las_delay) + longint'(las_samples) * longint'(conv_interval);
        if (las_samples >= int'(n_las) || tick != expected)
          fail($sformatf("laser conversion %0d in tick %0d, expected %0d of %0d", las_samples, tick, expected, n_las));
        las_samples++;
      end else begin
        expected = detect_tick + longint'(det_delay) + longint'(det_samples) * longint'(conv_interval);
        if (det_samples >= int'(n_det) || tick != expected)
          fail($sformatf("detection conversion %0d in tick %0d, expected %0d of %0d", det_samples, tick, expected, n_det));
        det_samples++;
      end
    end
    if (adc_cnv === 1'b0 && prev_cnv === 1'b1 && tick - cnv_rise_tick != 4)
      fail($sformatf("CNV high for %0d ticks", tick - cnv_rise_tick));
  endtask

  // laser DAC words: HI after the first pump tick, toggles after every
  // MOD_HALF-th slot, MID after the first dark tick and at the port load
  task automatic check_laser_word();
    bit expect_load;
    longint expect_word;
    longint slot_offset;
    expect_load = 1'b0;
    expect_word = 0;
    if (first_guard < 0 || int_load === 1'b1) begin
      laser_high = 1'b0;
      return;
    end
    slot_offset = tick - 1 - pump_tick - longint'(las_delay);
    if (prev_light === 1'b1 && light_pulses % 2 == 1 && tick == pump_tick + 1) begin
      expect_load = 1'b1;
      expect_word = model.las_hi;
      laser_high = 1'b1;
    end else if (prev_light === 1'b1 && light_pulses % 2 == 1 && pump_tick >= 0 && slot_offset >= 0 &&
                 slot_offset % longint'(conv_interval) == 0 &&
                 (slot_offset / longint'(conv_interval) + 1) % longint'(mod_half) == 0) begin
      expect_load = 1'b1;
      laser_high = !laser_high;
      expect_word = laser_high ? model.las_hi : model.las_lo;
    end else if (dark_start_tick >= 0 && tick == dark_start_tick + 1) begin
      expect_load = 1'b1;
      expect_word = model.las_mid;
      laser_high = 1'b0;
    end
    if (expect_load && (laser_load !== 1'b1 || longint'(laser_word) != expect_word))
      fail($sformatf("tick %0d: laser word %0d load %b, expected %0d", tick, laser_word, laser_load, expect_word));
    if (!expect_load && laser_load !== 1'b0) fail($sformatf("tick %0d: unexpected laser DAC load", tick));
  endtask

  task automatic on_load(input real t);
    int step;
    longint expected_int;
    longint expected_out;
    longint seen_out;
    longint diff;

    step = load_index % 4;
    if (load_index == 0) begin
      first_guard = tick - longint'(LoadOffset);
      if (enable_tick >= 0 && first_guard != enable_tick + 2)
        fail($sformatf("first guard in tick %0d, expected %0d", first_guard, enable_tick + 2));
      edge_position = first_guard * 16;
      phase_index = 0;
    end

    expected_int = model.int_word(step);
    expected_out = model.out_word();
    seen_out = longint'($signed(out_word));
    if (longint'(int_word) != expected_int)
      fail($sformatf("load %0d step %0d: interrogation word 0x%012h, model 0x%012h", load_index, step,
                     int_word, expected_int));
    if (seen_out != expected_out)
      fail($sformatf("load %0d step %0d: output word %0d, model %0d", load_index, step, seen_out, expected_out));

    // the output word never carries the detuning
    diff = longint'(int_word) - seen_out - nominal;
    if (longint'(int_word) > 0 && longint'(int_word) < WordMax) begin
      if (model.mode == MODE_SWEEP) begin
        if (model.sweep_step == 0 || (diff % model.sweep_step) != 0 ||
            abs64(diff) > longint'(model.sweep_span) * model.sweep_step)
          fail($sformatf("load %0d: sweep offset %0d is not a candidate", load_index, diff));
      end else if (diff != step_weight(step) * model.delta) begin
        fail($sformatf("load %0d: int - out - nominal = %0d, expected %0d", load_index, diff,
                       step_weight(step) * model.delta));
      end
    end

    if (laser_load !== 1'b1 || longint'(laser_word) != model.las_mid)
      fail($sformatf("load %0d: laser word %0d load %b, model MID %0d", load_index, laser_word, laser_load,
                     model.las_mid));

    word_clamped = model.int_word_clamped(step);
    loaded_step = step;
    ->word_loaded;

    syn.load(real'(longint'(int_word) - nominal), t);
    shadow_syn.load(model.shadow_int_word(step), t);
    load_index++;
    if (step == 0) ->pattern_loaded;
  endtask

  task automatic check_edge(input string name, input logic [2:0] next_phase);
    longint expected_tick;
    int expected_fine;
    edge_position += longint'(phase_duration[phase_index]);
    phase_index = next_phase;
    expected_tick = edge_position / 16;
    expected_fine = int'(edge_position % 16);
    if (first_guard >= 0 && (tick != expected_tick || light_fine != 4'(expected_fine)))
      fail($sformatf("%s edge in tick %0d fine %0d, expected tick %0d fine %0d", name, tick, light_fine,
                     expected_tick, expected_fine));
  endtask

  task automatic on_light_edge(input real t);
    int step;
    real t_edge;
    real t_dark;
    real mean_offset;
    real shadow_offset;
    real osc_error;
    real line;

    step = cycle_index % 4;
    t_edge = real'(tick) - 0.5 + real'(light_fine) / 16.0;
    if (light === 1'b1) begin
      light_pulses++;
      if (light_pulses % 2 == 1) begin
        check_edge("pump", 1);
        las_index = 0;
        pump_tick = tick;
        las_samples = 0;
        if (dark_samples != 1 || dark_sample_tick != tick - longint'(dark_lead))
          fail($sformatf("%0d dark samples, the last in tick %0d, expected one in tick %0d", dark_samples,
                         dark_sample_tick, tick - longint'(dark_lead)));
        dark_samples = 0;
      end else begin
        check_edge("detect", 3);
        detect_time = t_edge;
        detect_tick = tick;
        det_samples = 0;
        t_dark = detect_time - dark_time;
        if (t_dark < 2.0) fail($sformatf("dark time %0.3f ticks", t_dark));

        // mean detuning over the dark time
        osc_error = osc.error_at(0.5 * (dark_time + detect_time));
        line = plant.line_at(0.5 * (dark_time + detect_time));
        mean_offset = syn.integral(dark_time, detect_time) / t_dark + osc_error - line;
        shadow_offset = shadow_syn.integral(dark_time, detect_time) / t_dark + osc_error - line;
        detect_light = plant.detect_level(mean_offset, t_dark, real'(laser_word), t, step_weight(step));
        shadow_light = plant.detect_level(shadow_offset, t_dark, real'(laser_word), t, step_weight(step));
        residual_cycle[step] = mean_offset - real'(step_weight(step)) * real'(model.delta);
        shadow_residual_cycle[step] = shadow_offset - real'(step_weight(step)) * real'(model.delta);
      end
    end else begin
      if (light_pulses % 2 == 1) begin
        check_edge("dark", 2);
        dark_time = t_edge;
        dark_start_tick = tick;
        if (las_samples != int'(n_las)) fail($sformatf("%0d laser conversions, expected %0d", las_samples, n_las));
      end else begin
        check_edge("dead", 4);
        if (det_samples != int'(n_det))
          fail($sformatf("%0d detection conversions, expected %0d", det_samples, n_det));
        end_cycle(step);
        edge_position += longint'(phase_duration[4]);
        phase_index = 0;
      end
    end
  endtask

  task automatic end_cycle(input int step);
    if (det_count != int'(n_det) && win_ok)
      fail($sformatf("cycle %0d: %0d detection samples, expected %0d", cycle_index, det_count, n_det));
    model.cycle(step, win_sum, win_dark, win_ok, shadow_sum, shadow_dark);
    if (n_las > 0) model.laser_cycle(step, las_sum);
    las_sum = 0;
    win_sum = 0;
    win_dark = 0;
    win_ok = 1'b1;
    shadow_sum = 0.0;
    shadow_dark = 0.0;
    det_count = 0;
    if (step == 3) begin
      residual_pattern = 0.25 * (residual_cycle[0] + residual_cycle[1] + residual_cycle[2] + residual_cycle[3]);
      shadow_residual_pattern = 0.25 * (shadow_residual_cycle[0] + shadow_residual_cycle[1] +
                                        shadow_residual_cycle[2] + shadow_residual_cycle[3]);
      model.pattern_end();
      if (apply_pending) apply_staged();
    end
    cycle_index++;
  endtask

  // kinds: 0 dark sample, 1 laser window, 2 detection window
  task automatic drive_adc(input real t);
    real light_level;
    real value;
    if (light === 1'b0) begin
      pending_kind = 0;
      light_level = 0.0;
    end else if (light_pulses % 2 == 1) begin
      pending_kind = 1;
      light_level = plant.pump_level(real'(laser_word), t);
    end else begin
      pending_kind = 2;
      light_level = detect_light;
    end
    value = plant.dark_at(t) + light_level + plant.noise_sigma(light_level) * pending_gauss;
    adc_code <= 18'(plant.to_code(value));
    adc_drop <= (cycle_index == drop_cycle && pending_kind == drop_kind &&
                 ((pending_kind == 2 && det_count == drop_index) || (pending_kind == 1 && las_index == drop_index) ||
                  pending_kind == 0));
  endtask

  always begin
    @(u_adc.sampled);
    on_sample();
  end

  task automatic on_sample();
    real t;
    real shadow_value;
    t = now_ticks();
    if (u_adc.dropped) begin
      win_ok = 1'b0;
      drops_done++;
      model.irq_raw[IrqAdcFault] = 1'b1;
    end
    shadow_value = plant.dark_at(t) + plant.noise_sigma(shadow_light) * pending_gauss;
    case (pending_kind)
      0: begin
        win_dark = longint'(u_adc.sample_code);
        shadow_dark = plant.dark_at(t) + plant.dark_noise * pending_gauss;
      end
      1: begin
        if (!u_adc.dropped) las_sum += longint'(model.laser_weight(las_index)) * longint'(u_adc.sample_code);
        las_index++;
      end
      default: begin
        if (!u_adc.dropped) win_sum += longint'(u_adc.sample_code);
        shadow_sum += shadow_value + shadow_light;
        det_count++;
      end
    endcase
    pending_gauss = rng.gauss();
  endtask

  // register snapshot against the model
  longint reg_y;
  longint reg_i;
  longint reg_d;
  longint reg_err;
  // only some status and fault fields are compared
  // verilator lint_off UNUSEDSIGNAL
  logic [31:0] reg_status;
  logic [31:0] reg_irq;
  logic [31:0] reg_faults;
  // verilator lint_on UNUSEDSIGNAL
  longint reg_lz;
  longint reg_las_word;
  longint previous_y = 0;
  longint previous_i = 0;
  longint previous_d = 0;

  task automatic read_state();
    logic [31:0] lo;
    // verilator lint_off UNUSEDSIGNAL
    // the upper halves are sign extension
    logic [31:0] hi;
    // verilator lint_on UNUSEDSIGNAL
    reg_read(RegYLo, lo);
    reg_read(RegYHi, hi);
    reg_y = longint'($signed({hi[0], lo}));
    reg_read(RegILo, lo);
    reg_read(RegIHi, hi);
    reg_i = longint'($signed({hi[0], lo}));
    reg_read(RegDLo, lo);
    reg_read(RegDHi, hi);
    reg_d = longint'($signed({hi[15:0], lo}));
    reg_read(RegErrLo, lo);
    reg_read(RegErrHi, hi);
    reg_err = longint'($signed({hi[3:0], lo}));
    reg_read(RegStatus, reg_status);
    reg_read(RegIrqRaw, reg_irq);
    reg_read(RegFaults, reg_faults);
    reg_read(RegLasInt, lo);
    reg_lz = longint'($signed(lo[23:0]));
    reg_read(RegLasWord, lo);
    reg_las_word = longint'(lo[15:0]);
  endtask

  task automatic check_state();
    int checked_bits[4] = '{IrqLock, IrqUnlock, IrqAdcFault, IrqHoldover};
    read_state();
    if (verbose)
      $display("pattern %0d mode %0d y %0d i %0d d %0d e %0d irq 0x%02h faults %0d residual %0.2f shadow %0.2f z %0d mid %0d line %0.1f",
               model.patterns, reg_status[5:3], reg_y, reg_i, reg_d, reg_err, reg_irq[5:0], reg_faults[15:0],
               residual_pattern, shadow_residual_pattern, reg_lz, reg_las_word,
               plant.laser_centre + plant.laser_drift * now_ticks());
    if (reg_y != model.y) fail($sformatf("pattern %0d: y %0d, model %0d", model.patterns, reg_y, model.y));

    // a jump across most of the range is a wrap, never a saturation
    if (reg_y - previous_y > YMax || previous_y - reg_y > YMax)
      fail($sformatf("pattern %0d: y jumped from %0d to %0d", model.patterns, previous_y, reg_y));
    if (reg_i - previous_i > YMax || previous_i - reg_i > YMax)
      fail($sformatf("pattern %0d: i jumped from %0d to %0d", model.patterns, previous_i, reg_i));
    if (reg_d - previous_d > DriftMax || previous_d - reg_d > DriftMax)
      fail($sformatf("pattern %0d: d jumped from %0d to %0d", model.patterns, previous_d, reg_d));
    previous_y = reg_y;
    previous_i = reg_i;
    previous_d = reg_d;
    if (reg_i != model.fint) fail($sformatf("pattern %0d: i %0d, model %0d", model.patterns, reg_i, model.fint));
    if (reg_d != model.drift)
      fail($sformatf("pattern %0d: d %0d, model %0d", model.patterns, reg_d, model.drift));
    if (model.servo_updates > 0 && reg_err != model.err)
      fail($sformatf("pattern %0d: e %0d, model %0d", model.patterns, reg_err, model.err));
    if (reg_status[5:3] != 3'(model.mode))
      fail($sformatf("pattern %0d: mode %0d, model %0d", model.patterns, reg_status[5:3], model.mode));
    foreach (checked_bits[k]) begin
      if (reg_irq[checked_bits[k]] != model.irq_raw[checked_bits[k]])
        fail($sformatf("pattern %0d: IRQ_RAW[%0d] = %0b, model %0b", model.patterns, checked_bits[k],
                       reg_irq[checked_bits[k]], model.irq_raw[checked_bits[k]]));
    end
    if (reg_lz != model.lz) fail($sformatf("pattern %0d: z %0d, model %0d", model.patterns, reg_lz, model.lz));
    if (reg_las_word != model.las_mid)
      fail($sformatf("pattern %0d: LAS_WORD %0d, model %0d", model.patterns, reg_las_word, model.las_mid));
    if (int'(reg_faults[15:0]) != drops_done)
      fail($sformatf("pattern %0d: %0d missing conversions counted, %0d dropped", model.patterns,
                     reg_faults[15:0], drops_done));
  endtask

  task automatic clear_irq(input int unsigned bit_index);
    reg_write(RegIrqRaw, 32'd1 << bit_index);
    model.irq_raw[bit_index] = 1'b0;
  endtask

  // one pattern: wait for its step 0 load, then compare
  task automatic next_pattern();
    @(pattern_loaded);
    check_state();
  endtask

  task automatic start_run();
    reg_write(RegCmd, 32'd1 << CmdGo);
    model.command_now(1'b1, 1'b0, 1'b0, 1'b0);
    reg_write(RegCtrl, {29'd0, model.auto_sweep, model.auto_hold, 1'b1});
  endtask

  // default loop settings
  task automatic default_loop();
    real slope;
    slope = real'(n_det) * plant.contrast * Pi / HalfWidthLsb;
    model.delta = longint'(HalfWidthLsb);
    model.p_clk = 1;
    model.kp_shift = 30;
    model.ki_shift = 30;
    model.kd_shift = 18;
    model.kp_mantissa = longint'(0.3 / slope * (2.0 ** 30));
    model.ki_mantissa = longint'(0.3 / slope * (2.0 ** 30));
    model.kd_mantissa = longint'(0.01 * 65536.0 / slope * (2.0 ** 18));
    model.lock_thr = longint'(0.02 * HalfWidthLsb * slope);
    model.unlock_thr = longint'(0.25 * HalfWidthLsb * slope);
    model.lock_cnt = 4;
    model.unlock_cnt = 2;
    model.fault_cnt = 4;
    model.sweep_step = longint'(HalfWidthLsb);
    model.sweep_span = 4;
    model.sweep_dwell = 1;
    model.sweep_min = 0;
  endtask

  function automatic void enable_laser();
    laser_on = 1'b1;
    n_las = 8;
    mod_half = 2;
    dur_pump = 480 * 16;
    las_gain = {1'b1, 1'b0, 6'd18, 24'd62000};
  endfunction

  // tests
  task automatic test_lock_acq();
    int lock_patterns;
    real residual_sum;
    real shadow_sum_total;
    real residual_mean;
    real model_mean;
    int count;

    default_loop();
    plant.shot_scale = 3.0;
    osc.offset = 0.2 * HalfWidthLsb;
    osc.aging_per_tick = 0.5 / 8246.0;
    configure();
    start_run();

    lock_patterns = -1;
    for (int n = 0; n < 60 && lock_patterns < 0; n++) begin
      next_pattern();
      if (reg_status[5:3] == 3'(MODE_LOCKED) && reg_irq[IrqLock]) lock_patterns = model.patterns;
    end
    if (lock_patterns < 0 || lock_patterns > 40)
      fail($sformatf("lock declared after %0d patterns, the target is 40", lock_patterns));

    residual_sum = 0.0;
    shadow_sum_total = 0.0;
    count = 0;
    for (int n = 0; n < 200; n++) begin
      next_pattern();
      residual_sum += residual_pattern;
      shadow_sum_total += shadow_residual_pattern;
      count++;
      if (reg_status[5:3] != 3'(MODE_LOCKED)) fail($sformatf("lock lost at pattern %0d", model.patterns));
    end
    residual_mean = residual_sum / real'(count) / HalfWidthLsb;
    model_mean = shadow_sum_total / real'(count) / HalfWidthLsb;
    $display("METRIC lock_patterns=%0d residual_mean_hw=%0.5f model_mean_hw=%0.5f", lock_patterns, residual_mean,
             model_mean);
    if (residual_mean - model_mean > 0.01 || model_mean - residual_mean > 0.01)
      fail("mean residual differs from the model's by more than 1% of the half-width");
  endtask

  task automatic test_conv_lost(input int step, input int kind);
    longint y_before;
    longint e_before;
    int updates_before;

    default_loop();
    model.p_clk = 2;
    model.kd_mantissa = 0;
    plant.shot_scale = 3.0;
    osc.offset = 0.1 * HalfWidthLsb;
    configure();
    start_run();
    repeat (6) next_pattern();

    // drop the middle detection sample, or the dark sample, of the chosen step
    drop_kind = kind;
    drop_index = int'(n_det) / 2;
    drop_cycle = cycle_index + step;
    y_before = reg_y;
    e_before = reg_err;
    updates_before = model.servo_updates;
    next_pattern();
    if (drops_done != 1) fail($sformatf("%0d conversions dropped, expected 1", drops_done));
    if (reg_y != y_before) fail($sformatf("y moved from %0d to %0d over the dropped pattern", y_before, reg_y));
    if (reg_err != e_before || model.servo_updates != updates_before)
      fail("a servo update ran on the dropped pattern");
    if (!reg_irq[IrqAdcFault]) fail("ADC_FAULT not raised");
    if (model.last_pattern_valid) fail("the model counted the dropped pattern as valid");
    repeat (6) next_pattern();
  endtask

  task automatic test_servo_sat_reverse();
    bit reached;
    n_det = 4;
    default_loop();
    model.kp_mantissa = 64'hFF_FFFF;
    model.kp_shift = 18;
    model.ki_mantissa = 64'hFF_FFFF;
    model.ki_shift = 18;
    model.kd_mantissa = 0;
    model.lock_thr = 0;
    model.unlock_thr = 64'hFFFF_FFFF;
    forced_plant(100000.0, 131072.0, 0.0);
    configure();
    start_run();

    reached = 1'b0;
    for (int n = 0; n < 80 && !reached; n++) begin
      next_pattern();
      if (reg_y == YMax) reached = 1'b1;
    end
    if (!reached) fail("y did not reach its upper limit");
    repeat (2) begin
      next_pattern();
      if (reg_y != YMax) fail("y left its limit before the error reversed");
      if (!reg_status[8]) fail("STATUS.Y_SAT clear while y sits at its limit");
    end

    // reverse at a pattern boundary so that the whole next pattern sees it
    plant.forced_error = -100000.0;
    next_pattern();
    if (reg_y >= YMax) fail("y did not leave the limit on the first update after the reversal");
    if (reg_status[8]) fail("STATUS.Y_SAT still set after y left its limit");
    repeat (3) next_pattern();
  endtask

  task automatic test_dark_noise();
    real residual_sum;
    real error_sum;
    real bound;
    int count;
    real slope;
    default_loop();
    slope = real'(n_det) * plant.contrast * Pi / HalfWidthLsb;
    plant.dark_noise = 200.0;
    plant.dark_ramp = 300.0 / 2061.5;
    configure();
    start_run();
    repeat (10) next_pattern();
    residual_sum = 0.0;
    error_sum = 0.0;
    count = 0;
    repeat (100) begin
      next_pattern();
      residual_sum += residual_pattern;
      error_sum += real'(reg_err);
      count++;
    end
    residual_sum = residual_sum / real'(count);
    error_sum = error_sum / real'(count) / slope;

    // four standard errors of the dark noise seen through the loop plus one
    // LSB of rounding, where a drift that the weights failed to cancel would
    // leave 2 x N_DET x 300 codes in every error (about 19 LSBs)
    bound = 4.0 * $sqrt(4.0 * real'(n_det)) * plant.dark_noise / slope / $sqrt(real'(count)) + 1.0;
    $display("METRIC dark_residual_mean_lsb=%0.2f dark_error_mean_lsb=%0.2f bound_lsb=%0.2f", residual_sum,
             error_sum, bound);
    if (residual_sum > bound || residual_sum < -bound) fail("dark drift or noise biased the mean residual");
    if (residual_sum > 0.01 * HalfWidthLsb || residual_sum < -0.01 * HalfWidthLsb)
      fail("dark drift biased the mean residual by over 1% of the half-width");
  endtask

  task automatic test_las_acquire(input bit drifting);
    real offset;
    real worst;
    default_loop();
    plant.shot_scale = 3.0;
    plant.dark_level = 5000.0;
    plant.laser_centre = real'(las_bias) + 1200.0;
    if (drifting) plant.laser_drift = 1.5 / 9686.0;
    configure();
    start_run();
    repeat (50) next_pattern();
    worst = 0.0;
    repeat (50) begin
      next_pattern();
      offset = real'(reg_las_word) - (plant.laser_centre + plant.laser_drift * now_ticks());
      if (offset < 0.0) offset = -offset;
      if (offset > worst) worst = offset;
    end
    $display("METRIC laser_offset_max=%0.1f", worst);
    if (worst > 30.0) fail($sformatf("laser word %0.1f DAC LSBs from the line centre", worst));
    if (reg_status[5:3] != 3'(MODE_LOCKED)) fail("clock loop not locked with the laser channel running");
  endtask

  task automatic test_las_conv_lost();
    longint y_before;
    longint z_before;
    default_loop();
    model.kd_mantissa = 0;
    plant.shot_scale = 3.0;
    plant.laser_centre = real'(las_bias) + 300.0;
    configure();
    start_run();
    repeat (8) next_pattern();
    drop_kind = 1;
    drop_index = 3;
    drop_cycle = cycle_index + 2;
    y_before = reg_y;
    z_before = reg_lz;
    next_pattern();
    if (drops_done != 1) fail($sformatf("%0d conversions dropped, expected 1", drops_done));
    if (reg_y != y_before) fail("y moved over a pattern that lost a pump conversion");
    if (reg_lz != z_before) fail("z moved over a pattern that lost a pump conversion");
    if (!reg_irq[IrqAdcFault]) fail("ADC_FAULT not raised");
    repeat (4) next_pattern();
  endtask

  // wait for the clock loop to lock
  task automatic acquire_lock(input int limit);
    int n;
    n = 0;
    do begin
      next_pattern();
      n++;
    end while (reg_status[5:3] != 3'(MODE_LOCKED) && n < limit);
    if (reg_status[5:3] != 3'(MODE_LOCKED)) fail($sformatf("no lock within %0d patterns", limit));
  endtask

  task automatic test_sweep_step(input bit lose_conversion);
    real residual_sum;
    int sweep_patterns;
    longint out_before;
    longint d_step;
    bit dropped;
    default_loop();
    model.auto_sweep = 1'b1;
    plant.shot_scale = 3.0;
    osc.offset = 0.05 * HalfWidthLsb;
    configure();
    start_run();
    acquire_lock(40);
    repeat (10) next_pattern();
    clear_irq(IrqLock);

    // step the line by three half-widths at a pattern boundary
    plant.line_step = 3.0 * HalfWidthLsb;
    plant.line_step_tick = now_ticks();
    sweep_patterns = 0;
    dropped = 1'b0;
    for (int n = 0; n < 60 && !(sweep_patterns > 0 && reg_status[5:3] == 3'(MODE_LOCKED)); n++) begin
      out_before = reg_y;
      next_pattern();
      if (reg_status[5:3] == 3'(MODE_SWEEP)) begin
        sweep_patterns++;
        if (reg_irq[IrqLock]) fail("LOCK raised during the sweep");
        d_step = reg_d >>> 16;
        if (sweep_patterns > 1 && (reg_y - out_before < d_step || reg_y - out_before > d_step + 1))
          fail($sformatf("output word moved by %0d during the sweep, drift allows %0d", reg_y - out_before, d_step));
        if (lose_conversion && !dropped && model.offset == 3 * longint'(HalfWidthLsb)) begin
          drop_kind = 2;
          drop_index = 1;
          drop_cycle = cycle_index + 1;
          dropped = 1'b1;
        end
      end
    end
    if (sweep_patterns == 0) fail("no sweep after the line step");
    if (!reg_irq[IrqUnlock]) fail("UNLOCK not raised after the line step");
    if (lose_conversion && drops_done != 1) fail("the conversion at the central candidate was not dropped");
    if (reg_status[5:3] != 3'(MODE_LOCKED)) fail("no relock after the sweep");

    residual_sum = 0.0;
    repeat (30) begin
      next_pattern();
      residual_sum += residual_pattern;
    end
    residual_sum = residual_sum / 30.0 / HalfWidthLsb;
    $display("METRIC sweep_patterns=%0d relock_residual_hw=%0.4f", sweep_patterns, residual_sum);
    if (residual_sum > 0.05 || residual_sum < -0.05) fail("relocked away from the central fringe");
  endtask

  task automatic check_no_step(input string name, input longint y_old, input longint d_old);
    longint step_size;
    step_size = reg_y - y_old;
    if (step_size < (d_old >>> 16) || step_size > (d_old >>> 16) + 1)
      fail($sformatf("output word stepped by %0d at %s, drift allows %0d", step_size, name, d_old >>> 16));
  endtask

  task automatic test_holdover(input int periods);
    real aging;
    real y_start;
    real slope;
    longint y_old;
    longint d_old;
    default_loop();
    model.p_clk = periods;
    model.kp_mantissa = model.kp_mantissa / longint'(periods);
    model.ki_mantissa = model.ki_mantissa / longint'(periods);
    model.kd_mantissa = model.kd_mantissa * 4;
    model.lock_cnt = 2;
    aging = 8.0;
    plant.shot_scale = 0.3;
    osc.aging_per_tick = aging / 8246.0;
    configure();
    start_run();
    acquire_lock(80);
    repeat (150) next_pattern();

    // enter holdover mid-pattern, so that it takes effect at the pattern end
    @(pattern_loaded);
    y_old = model.y;
    d_old = model.drift;
    command(CmdHold);
    next_pattern();
    if (reg_status[5:3] != 3'(MODE_HOLDOVER)) fail("HOLD did not enter holdover");
    if (!reg_irq[IrqHoldover]) fail("HOLDOVER not raised");
    y_old = reg_y;
    d_old = reg_d;
    next_pattern();
    check_no_step("the first holdover pattern", y_old, d_old);

    y_start = real'(reg_y);
    repeat (40) next_pattern();
    slope = (real'(reg_y) - y_start) / 40.0;
    $display("METRIC holdover_p%0d_slope=%0.3f aging=%0.3f", periods, slope, -aging);
    if (slope + aging > 0.2 * aging || slope + aging < -0.2 * aging)
      fail($sformatf("holdover frequency moves %0.3f per pattern, the aging is %0.3f", slope, aging));

    // leave holdover
    y_old = reg_y;
    d_old = reg_d;
    command(CmdGo);
    next_pattern();
    if (reg_status[5:3] != 3'(MODE_ACQUIRE) && reg_status[5:3] != 3'(MODE_LOCKED))
      fail("GO did not leave holdover");
    check_no_step("holdover exit", y_old, d_old);
    repeat (10) next_pattern();
  endtask

  task automatic test_temp_step();
    real worst;
    real worst_gap;
    real gap;
    default_loop();
    plant.shot_scale = 3.0;
    configure();
    start_run();
    acquire_lock(40);
    repeat (5) next_pattern();
    osc.temp_step = 0.3 * HalfWidthLsb;
    osc.temp_tau = 3.0 * 8246.0;
    osc.temp_tick = now_ticks();
    worst = 0.0;
    worst_gap = 0.0;
    repeat (50) begin
      next_pattern();
      if (reg_status[5:3] != 3'(MODE_LOCKED)) fail("lock lost after the temperature step");
      if (residual_pattern > worst) worst = residual_pattern;
      if (-residual_pattern > worst) worst = -residual_pattern;
      gap = residual_pattern - shadow_residual_pattern;
      if (gap < 0.0) gap = -gap;
      if (gap > worst_gap) worst_gap = gap;
    end
    $display("METRIC temp_step_residual_max_hw=%0.4f model_gap_max_hw=%0.4f", worst / HalfWidthLsb,
             worst_gap / HalfWidthLsb);
    if (worst_gap > 0.01 * HalfWidthLsb) fail("residual after the temperature step departs from the model's by over 1% of the half-width");
  endtask

  task automatic test_loop_tf();
    string path;
    string line;
    int file;
    int count;
    int index;
    int fields;
    real drive[$];
    real expected[$];
    real input_value;
    real expected_value;
    real tolerance;
    real worst;
    int unsigned kp_m;
    int unsigned kp_s;
    int unsigned ki_m;
    int unsigned ki_s;
    int unsigned kd_m;
    int unsigned kd_s;

    if (!$value$plusargs("TF_FILE=%s", path)) begin
      fail("no +TF_FILE given for the expected response");
      return;
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    count = -1;
    kp_m = 0;
    while ($fgets(line, file) > 0) begin
      if (line.substr(0, 0) == "#") continue;
      if (line.substr(0, 5) == "gains ") begin
        fields = $sscanf(line, "gains %d %d %d %d %d %d", kp_m, kp_s, ki_m, ki_s, kd_m, kd_s);
        if (fields != 6) fail($sformatf("unparsed line in %s: %s", path, line));
      end else if (line.substr(0, 5) == "count ") begin
        fields = $sscanf(line, "count %d", count);
        if (fields != 1) fail($sformatf("unparsed line in %s: %s", path, line));
      end else begin
        fields = $sscanf(line, "%d %f %f", index, input_value, expected_value);
        if (fields != 3 || index != drive.size()) fail($sformatf("unparsed line in %s: %s", path, line));
        drive.push_back(input_value);
        expected.push_back(expected_value);
      end
    end
    $fclose(file);
    if (kp_m == 0 || count <= 0 || count != drive.size()) begin
      fail($sformatf("%s holds no complete response", path));
      return;
    end

    default_loop();
    model.kp_mantissa = longint'(kp_m);
    model.kp_shift = int'(kp_s);
    model.ki_mantissa = longint'(ki_m);
    model.ki_shift = int'(ki_s);
    model.kd_mantissa = longint'(kd_m);
    model.kd_shift = int'(kd_s);
    configure();
    start_run();
    repeat (3) next_pattern();

    // the step is 0.1 half-width, so allow 2% of it plus integer rounding
    tolerance = 0.02 * 0.1 * HalfWidthLsb + 3.0;
    worst = 0.0;
    for (int n = 0; n <= count; n++) begin
      next_pattern();
      if (n > 0) begin
        if (verbose) $display("tf %0d drive %0.1f residual %0.2f expected %0.2f", n - 1, drive[n-1],
                              residual_pattern, expected[n-1]);
        if (residual_pattern - expected[n-1] > worst) worst = residual_pattern - expected[n-1];
        if (expected[n-1] - residual_pattern > worst) worst = expected[n-1] - residual_pattern;
      end
      if (n < count) osc.offset = drive[n];
    end
    $display("METRIC loop_tf_max_error_lsb=%0.2f tolerance_lsb=%0.2f", worst, tolerance);
    if (worst > tolerance) fail("closed-loop response departs from the transfer function");
  endtask

  task automatic test_auto_hold_faults();
    longint y_old;
    longint d_old;
    default_loop();
    model.auto_hold = 1'b1;
    model.fault_cnt = 3;
    model.kd_mantissa = 0;
    plant.shot_scale = 3.0;
    configure();
    start_run();
    acquire_lock(40);
    repeat (3) next_pattern();

    // one lost detection conversion in each of FAULT_CNT patterns in a row
    for (int n = 0; n < model.fault_cnt; n++) begin
      drop_kind = 2;
      drop_index = 0;
      drop_cycle = cycle_index + 1;
      y_old = reg_y;
      d_old = reg_d;
      next_pattern();
      check_no_step($sformatf("invalid pattern %0d", n), y_old, d_old);
      if (n < model.fault_cnt - 1 && reg_status[5:3] != 3'(MODE_LOCKED))
        fail($sformatf("mode %0d after %0d invalid patterns", reg_status[5:3], n + 1));
    end
    if (drops_done != model.fault_cnt) fail($sformatf("%0d conversions dropped", drops_done));
    if (reg_status[5:3] != 3'(MODE_HOLDOVER)) fail("no holdover after FAULT_CNT invalid patterns");
    if (!reg_irq[IrqHoldover]) fail("HOLDOVER not raised");
    repeat (3) next_pattern();
  endtask

  task automatic test_sweep_restart();
    longint offset;
    int span_patterns;
    default_loop();
    model.sweep_min = 64'sh7FFF_FFFF;
    plant.shot_scale = 3.0;
    configure();
    start_run();
    acquire_lock(40);
    repeat (3) next_pattern();
    clear_irq(IrqLock);

    // a search whose best level stays under SWEEP_MIN starts again
    command(CmdSweep);
    next_pattern();
    if (reg_status[5:3] != 3'(MODE_SWEEP)) fail("SWEEP command did not enter the sweep");
    span_patterns = 2 * model.sweep_span + 1;
    for (int n = 1; n <= span_patterns + 2; n++) begin
      next_pattern();
      if (reg_status[5:3] != 3'(MODE_SWEEP)) fail("the sweep ended with its best level under SWEEP_MIN");
      if (n < span_patterns && reg_irq[IrqUnlock]) fail("UNLOCK raised before the search finished");
      if (reg_irq[IrqLock]) fail("LOCK raised during the sweep");
    end
    if (!reg_irq[IrqUnlock]) fail("UNLOCK not raised when the search restarted");

    // a SWEEP command in the sweep restarts the search from candidate 0
    command(CmdSweep);
    next_pattern();
    offset = longint'(int_word) - longint'($signed(out_word)) - nominal;
    if (offset != 0) fail($sformatf("sweep offset %0d after the restart, expected 0", offset));
    next_pattern();

    // leave through holdover and acquire again
    command(CmdHold);
    next_pattern();
    if (reg_status[5:3] != 3'(MODE_HOLDOVER)) fail("HOLD did not leave the sweep");
    command(CmdGo);
    next_pattern();
    acquire_lock(40);
  endtask

  // open-loop detector whose error follows plant.forced_error, not the
  // frequency, with no noise
  task automatic forced_plant(input real level, input real baseline = 60000.0,
                             input real dark = 2000.0);
    plant.baseline = baseline;
    plant.contrast = 0.0;
    plant.laser_depth = 0.0;
    plant.dark_level = dark;
    plant.forced_error = level;
  endtask

  task automatic test_stop_idle();
    longint y_idle;
    longint d_idle;
    longint e_idle;
    int updates;
    default_loop();
    plant.shot_scale = 3.0;
    osc.offset = 0.1 * HalfWidthLsb;
    configure();
    start_run();
    acquire_lock(40);
    repeat (5) next_pattern();

    command(CmdStop);
    next_pattern();
    if (reg_status[5:3] != 3'(MODE_IDLE)) fail("STOP did not enter IDLE");
    if (reg_i != reg_y) fail($sformatf("i %0d and y %0d differ in IDLE, P was not folded", reg_i, reg_y));
    y_idle = reg_y;
    d_idle = reg_d;
    e_idle = reg_err;
    updates = model.servo_updates;
    repeat (4) begin
      next_pattern();
      if (reg_y != y_idle || reg_i != y_idle || reg_d != d_idle) fail("servo state moved in IDLE");
      if (reg_err != e_idle || model.servo_updates != updates) fail("a servo update ran in IDLE");
    end

    command(CmdGo);
    next_pattern();
    if (reg_status[5:3] != 3'(MODE_ACQUIRE)) fail("GO did not leave IDLE for ACQUIRE");
    if (reg_y != y_idle) fail($sformatf("y stepped from %0d to %0d at the entry to ACQUIRE", y_idle, reg_y));
    acquire_lock(40);
    repeat (5) next_pattern();
  endtask

  task automatic test_unlock_hold();
    longint y_before;
    longint d_before;
    longint drift_step;
    longint y_old;
    longint d_old;
    default_loop();
    model.auto_hold = 1'b1;
    model.kd_mantissa = model.kd_mantissa * 8;
    model.lock_thr = 100;
    model.unlock_cnt = 1;
    forced_plant(200.0);
    configure();
    start_run();

    // build up a drift rate in ACQUIRE, then lock with a zero error
    repeat (8) next_pattern();
    if (reg_status[5:3] != 3'(MODE_ACQUIRE)) fail("left ACQUIRE with an error above LOCK_THR");
    if (reg_d == 0) fail("no drift rate built up before the lock");
    // 80 codes of error pass the lock test and still move d
    plant.forced_error = 5.0;
    acquire_lock(10);
    repeat (4) next_pattern();

    // step the error far past UNLOCK_THR for one update
    y_before = reg_y;
    d_before = reg_d;
    drift_step = d_before >>> 16;
    plant.forced_error = 20000.0;
    next_pattern();
    if (reg_status[5:3] != 3'(MODE_HOLDOVER)) fail("loss of lock with AUTO_HOLD did not enter holdover");
    if (!reg_irq[IrqUnlock] || !reg_irq[IrqHoldover]) fail("UNLOCK and HOLDOVER not both raised");
    if (reg_d != d_before) fail($sformatf("d %0d after the loss of lock, last-good %0d", reg_d, d_before));
    if (reg_y != reg_i) fail("y differs from i in holdover");
    if (y_before - reg_y < drift_step || y_before - reg_y > drift_step + 1)
      fail($sformatf("y moved from %0d to %0d at the loss of lock, the last-good frequency is one drift step back",
                     y_before, reg_y));

    // drift goes on in holdover
    repeat (6) begin
      y_old = reg_y;
      d_old = reg_d;
      next_pattern();
      check_no_step("holdover after the loss of lock", y_old, d_old);
    end

    // relock and lose the lock on the first LOCKED update, which restores
    // the values copied at the entry to LOCKED
    command(CmdGo);
    plant.forced_error = 5.0;
    next_pattern();
    if (reg_status[5:3] != 3'(MODE_ACQUIRE)) fail("GO did not leave holdover");
    clear_irq(IrqUnlock);
    acquire_lock(10);
    y_before = reg_y;
    d_before = reg_d;
    plant.forced_error = 20000.0;
    next_pattern();
    if (reg_status[5:3] != 3'(MODE_HOLDOVER)) fail("second loss of lock did not enter holdover");
    if (!reg_irq[IrqUnlock]) fail("UNLOCK not raised on the first LOCKED update");
    if (reg_d != d_before) fail($sformatf("d %0d after the second loss of lock, entry value %0d", reg_d, d_before));
    if (reg_y != y_before) fail($sformatf("y %0d after the second loss of lock, entry value %0d", reg_y, y_before));
    repeat (2) next_pattern();

    // HOLD at the boundary of a loss of lock wins, so no restore and no UNLOCK
    command(CmdGo);
    plant.forced_error = 5.0;
    next_pattern();
    clear_irq(IrqUnlock);
    acquire_lock(10);
    plant.forced_error = 20000.0;
    command(CmdHold);
    next_pattern();
    if (reg_status[5:3] != 3'(MODE_HOLDOVER)) fail("HOLD with a loss of lock did not enter holdover");
    if (reg_irq[IrqUnlock]) fail("UNLOCK raised although HOLD won at the same boundary");
    if (reg_y != reg_i) fail("P not folded into i at the HOLD entry");
    repeat (2) next_pattern();
  endtask

  task automatic test_unlock_hold_closed();
    longint last_i;
    longint last_d;
    longint residue;
    longint sum;
    longint expected_y;
    longint p_last;
    longint y_stale;
    int hold_patterns;
    default_loop();
    model.auto_hold = 1'b1;
    model.kd_mantissa = model.kd_mantissa * 4;
    plant.shot_scale = 3.0;
    osc.offset = 0.1 * HalfWidthLsb;
    osc.aging_per_tick = 8.0 / 8246.0;
    configure();
    start_run();
    acquire_lock(40);
    repeat (60) next_pattern();
    if (reg_d >>> 16 == 0) fail("no drift rate learned before the line step");
    clear_irq(IrqLock);

    // step the line by three half-widths at a pattern boundary
    plant.line_step = 3.0 * HalfWidthLsb;
    plant.line_step_tick = now_ticks();
    for (int n = 0; n < 6 && reg_status[5:3] == 3'(MODE_LOCKED); n++) next_pattern();
    if (reg_status[5:3] != 3'(MODE_HOLDOVER)) fail("loss of lock with AUTO_HOLD did not enter holdover");
    if (!reg_irq[IrqUnlock] || !reg_irq[IrqHoldover]) fail("UNLOCK and HOLDOVER not both raised");

    // the P term of the update that declared the loss must leave no trace
    p_last = gain_term(reg_err, model.kp_mantissa, model.kp_shift);
    last_i = model.last_fint;
    last_d = model.last_drift;
    y_stale = sat33(last_i + p_last);
    $display("METRIC unlock_hold_closed_p_last=%0d last_good_i=%0d last_good_d=%0d", p_last, last_i, last_d);
    if (abs64(reg_err) <= model.unlock_thr) fail("the last update before holdover passed the unlock test");
    if (abs64(p_last) < 64 + 4 * abs64(last_d >>> 16))
      fail($sformatf("the last P term %0d is too small to tell from the drift", p_last));
    if (reg_i != last_i || reg_d != last_d)
      fail($sformatf("i %0d d %0d after the loss of lock, last-good %0d and %0d", reg_i, reg_d, last_i, last_d));
    if (reg_y != last_i)
      fail($sformatf("y %0d at holdover entry, last-good i %0d (with the last P it would be %0d)", reg_y, last_i,
                     y_stale));

    // holdover runs on from the last-good i by the last-good drift alone
    residue = model.residue;
    expected_y = last_i;
    hold_patterns = 0;
    repeat (12) begin
      next_pattern();
      sum = residue + (last_d & 64'hFFFF);
      residue = sum & 64'hFFFF;
      expected_y = sat33(expected_y + (last_d >>> 16) + (sum >>> 16));
      hold_patterns++;
      if (reg_status[5:3] != 3'(MODE_HOLDOVER)) fail("holdover left without a command");
      if (reg_y != expected_y || reg_i != expected_y)
        fail($sformatf("holdover pattern %0d: y %0d i %0d, last-good i plus drift %0d", hold_patterns, reg_y, reg_i,
                       expected_y));
      if (reg_d != last_d) fail($sformatf("holdover pattern %0d: d %0d, last-good %0d", hold_patterns, reg_d, last_d));
    end
  endtask

  task automatic test_servo_sat_i();
    int limit_hits;
    n_det = 4;
    default_loop();
    model.kp_mantissa = 0;
    model.ki_mantissa = 64'hFF_FFFF;
    model.ki_shift = 18;
    model.kd_mantissa = 64'hFF_FFFF;
    model.kd_shift = 18;
    model.lock_thr = 0;
    model.unlock_thr = 64'hFFFF_FFFF;
    forced_plant(100000.0, 131072.0, 0.0);
    configure();
    start_run();

    // up to the upper limit, down to the lower one and off it again
    limit_hits = 0;
    for (int leg = 0; leg < 3; leg++) begin
      longint target;
      bit reached;
      target = (leg == 1) ? YMin : YMax;
      plant.forced_error = (leg == 1) ? -100000.0 : 100000.0;
      reached = 1'b0;
      for (int n = 0; n < 110 && !reached; n++) begin
        next_pattern();
        check_sat_bits();
        if (leg == 2 && reg_i < YMax && reg_i > YMin) reached = 1'b1;
        if (leg < 2 && reg_i == target) reached = 1'b1;
      end
      if (!reached) fail($sformatf("i did not reach %s", (leg == 2) ? "the inside of its range" : "its limit"));
      if (leg < 2) begin
        limit_hits++;
        repeat (2) begin
          next_pattern();
          check_sat_bits();
          if (reg_i != target) fail("i left its limit while the error still pushed it there");
        end
      end
    end
    $display("METRIC servo_sat_i_limits=%0d d_reached=%0d", limit_hits, reg_d);
  endtask

  // I_SAT is set at a limit and clear well inside the range
  // d stays far from its limit in any test of this length, so D_SAT must stay clear
  task automatic check_sat_bits();
    if ((reg_i == YMax || reg_i == YMin) && !reg_status[StatusISat])
      fail($sformatf("pattern %0d: STATUS.I_SAT clear with i at its limit", model.patterns));
    if (reg_i < YMax - (64'sd1 <<< 28) && reg_i > YMin + (64'sd1 <<< 28) && reg_status[StatusISat])
      fail($sformatf("pattern %0d: STATUS.I_SAT set with i at %0d", model.patterns, reg_i));
    if (reg_status[StatusDSat] != (reg_d == DriftMax || reg_d == DriftMin))
      fail($sformatf("pattern %0d: STATUS.D_SAT %0b with d at %0d", model.patterns, reg_status[StatusDSat], reg_d));
  endtask

  task automatic test_commit_locked();
    int updates;
    real worst;
    default_loop();
    model.p_clk = 4;
    model.kp_mantissa = model.kp_mantissa / 4;
    model.ki_mantissa = model.ki_mantissa / 4;
    model.lock_thr = model.lock_thr * 4;
    model.unlock_thr = model.unlock_thr * 4;
    model.lock_cnt = 2;
    plant.shot_scale = 3.0;
    osc.offset = 0.1 * HalfWidthLsb;
    configure();
    start_run();
    acquire_lock(80);
    repeat (8) next_pattern();

    // two valid patterns into a lock-in period
    for (int n = 0; n < 4 && model.valid_count != 2; n++) next_pattern();
    if (model.valid_count != 2) fail("no pattern found in the middle of a lock-in period");
    stage_current();
    staged_p_clk = 2;
    staged_kp = model.kp_mantissa * 2;
    staged_ki = model.ki_mantissa * 2;
    staged_lock_thr = model.lock_thr / 2;
    staged_unlock_thr = model.unlock_thr / 2;
    commit_running();
    updates = model.servo_updates;
    next_pattern();
    if (apply_pending) fail("the model saw no apply");
    if (reg_status[0] || reg_status[1]) fail("PENDING or ARMED still set after the apply");
    if (model.servo_updates != updates) fail("the model updated the servo in the apply pattern");

    // the first update under P = 2 comes two patterns after the apply
    next_pattern();
    if (model.servo_updates != updates) fail("servo update after one pattern under P = 2");
    next_pattern();
    if (model.servo_updates != updates + 1) fail("no servo update after two patterns under P = 2");

    worst = 0.0;
    repeat (20) begin
      next_pattern();
      if (reg_status[5:3] != 3'(MODE_LOCKED)) fail("lock lost after the commit");
      if (residual_pattern > worst) worst = residual_pattern;
      if (-residual_pattern > worst) worst = -residual_pattern;
    end
    if (reg_irq[IrqUnlock]) fail("UNLOCK raised after the commit");
    $display("METRIC commit_locked_residual_max_hw=%0.4f", worst / HalfWidthLsb);
    if (worst > 0.1 * HalfWidthLsb) fail("residual over 0.1 half-width after the commit");
  endtask

  // the clock loop of the laser tests stays in ACQUIRE (LOCK_CNT is beyond
  // the test length), so only the laser channel decides the outcome
  task automatic laser_only();
    default_loop();
    model.lock_cnt = 255;
    enable_laser();
    plant.shot_scale = 3.0;
    plant.dark_level = 5000.0;
  endtask

  task automatic settle_laser(input int patterns, input int window, input real limit, input string name);
    real offset;
    real worst;
    repeat (patterns) next_pattern();
    worst = 0.0;
    repeat (window) begin
      next_pattern();
      offset = real'(reg_las_word) - (plant.laser_centre + plant.laser_drift * now_ticks());
      if (offset < 0.0) offset = -offset;
      if (offset > worst) worst = offset;
    end
    $display("METRIC %s_laser_offset_max=%0.1f", name, worst);
    if (worst > limit) fail($sformatf("%s: laser word %0.1f DAC LSBs from the line centre", name, worst));
  endtask

  task automatic test_las_unbalanced(input bit lag_blank);
    laser_only();
    n_las = 15;
    mod_half = 5;
    if (lag_blank) begin
      mod_lag = 1;
      mod_blank = 1;
    end
    dur_pump = 900 * 16;
    plant.pump_light = 200000.0;
    plant.laser_centre = real'(las_bias) + 1200.0;
    las_gain = {1'b1, 1'b0, 6'd18, 24'd20000};
    configure();
    start_run();
    settle_laser(50, 30, 30.0, lag_blank ? "las_lag_blank" : "las_unbalanced");
  endtask

  task automatic test_las_p4();
    longint z_before;
    laser_only();
    model.p_las = 4;
    las_gain = {1'b1, 1'b0, 6'd18, 24'd15500};
    plant.laser_centre = real'(las_bias) + 300.0;
    configure();
    start_run();
    settle_laser(30, 8, 30.0, "las_p4_start");

    // z moves only once every four valid patterns
    for (int n = 0; n < 8; n++) begin
      z_before = reg_lz;
      next_pattern();
      if (model.las_count != 0 && reg_lz != z_before) fail("z moved inside a laser lock-in period");
    end

    // laser step
    plant.laser_centre += 500.0;
    settle_laser(40, 12, 30.0, "las_p4_step");

    // commit in the middle of a laser period, which restarts the count
    for (int n = 0; n < 4 && model.las_count != 2; n++) next_pattern();
    if (model.las_count != 2) fail("no pattern found in the middle of a laser lock-in period");
    stage_current();
    staged_las_depth = las_depth + 100;
    commit_running();
    next_pattern();
    if (apply_pending) fail("the model saw no apply");
    if (model.las_count != 0 && model.las_count != 1) fail("laser count not restarted at the apply");
    settle_laser(12, 12, 30.0, "las_p4_commit");

    // entry to ACQUIRE in the middle of a laser period clears it as well
    command(CmdHold);
    next_pattern();
    if (reg_status[5:3] != 3'(MODE_HOLDOVER)) fail("HOLD did not enter holdover");
    for (int n = 0; n < 4 && model.las_count != 2; n++) next_pattern();
    if (model.las_count != 2) fail("no pattern found in the middle of a laser lock-in period");
    command(CmdGo);
    next_pattern();
    if (reg_status[5:3] != 3'(MODE_ACQUIRE)) fail("GO did not leave holdover");
    settle_laser(8, 8, 30.0, "las_p4_go");
  endtask

  task automatic test_las_sat();
    bit reached;
    laser_only();
    las_gain = {1'b1, 1'b0, 6'd18, 24'hFF_FFFF};
    plant.laser_width = 30000.0;
    plant.laser_centre = 70000.0;
    configure();
    start_run();

    // A_l never saturates in a configuration that passes CHECK, because its
    // largest value is 64 x 4 x 500 x 262143, under 2^35, so AL_SAT must stay clear
    reached = 1'b0;
    for (int n = 0; n < 60 && !reached; n++) begin
      next_pattern();
      if (reg_status[StatusAlSat]) fail("STATUS.AL_SAT set");
      if (reg_lz == LasIntMax) reached = 1'b1;
    end
    if (!reached) fail("z did not reach its upper limit");
    if (reg_las_word != 65535) fail($sformatf("MID %0d with z at its limit", reg_las_word));
    next_pattern();
    if (!reg_status[StatusLzSat]) fail("STATUS.LZ_SAT clear with z pushed against its limit");

    // the line comes back inside the DAC range
    plant.laser_centre = 50000.0;
    reached = 1'b0;
    for (int n = 0; n < 10 && !reached; n++) begin
      next_pattern();
      if (reg_lz < LasIntMax && reg_lz > LasIntMin) reached = 1'b1;
    end
    if (!reached) fail("z did not leave its limit");
    if (reg_status[StatusLzSat]) fail("STATUS.LZ_SAT set after z left its limit");
    if (reg_status[StatusAlSat]) fail("STATUS.AL_SAT set");
  endtask

  task automatic test_word_sat();
    int clamps;
    int checks;
    logic [31:0] status;
    default_loop();
    model.lock_cnt = 255;
    plant.shot_scale = 3.0;
    nominal = WordMax - 1024;
    configure();
    start_run();

    clamps = 0;
    checks = 0;
    repeat (12) begin
      next_pattern();
      if (reg_status[StatusWordSat] != word_clamped)
        fail($sformatf("pattern %0d step 0: STATUS.WORD_SAT %0b, model %0b", model.patterns,
                       reg_status[StatusWordSat], word_clamped));
      if (word_clamped) clamps++;
      checks++;

      // step 1 takes the lower detuning
      do @(word_loaded); while (loaded_step != 1);
      reg_read(RegStatus, status);
      if (status[StatusWordSat] != word_clamped)
        fail($sformatf("pattern %0d step 1: STATUS.WORD_SAT %0b, model %0b", model.patterns,
                       status[StatusWordSat], word_clamped));
      if (word_clamped) clamps++;
      checks++;
    end
    $display("METRIC word_sat_clamped=%0d of %0d", clamps, checks);
    if (clamps == 0) fail("the interrogation word never clamped");
  endtask

  task automatic test_holdover_pps();
    n_det = 4;
    default_loop();
    model.auto_hold = 1'b1;
    model.kp_mantissa = 64'h3F_FFFF;
    model.kp_shift = 18;
    model.ki_mantissa = 64'hFF_FFFF;
    model.ki_shift = 18;
    model.kd_mantissa = 0;
    model.lock_thr = 100;
    model.unlock_thr = 1_700_000;
    model.lock_cnt = 2;
    model.unlock_cnt = 2;
    forced_plant(100000.0, 131072.0, 0.0);

    // a 30011-tick second, started before the first word loads
    tod_tps = 30011;
    pps_width = 200;
    reg_write(RegTps, 32'(tod_tps));
    reg_write(RegPpsWidth, 32'(pps_width));
    tod_on = 1'b1;
    while (!tod_synced && tick < 40_000) @(posedge clk);
    if (!tod_synced) fail("no 1PPS within the first compressed second");
    configure();
    start_run();

    // an error of 1.6e6 integrates y up to its limit
    for (int n = 0; n < 60 && reg_y != YMax; n++) next_pattern();
    if (reg_y != YMax) fail("y did not reach its upper limit");
    pps_apart_edge(TodEarly, "before the entry");
    pps_apart_edge(TodLate, "before the entry");

    // lock on a small error, then lose the lock on a large negative one
    // the first failing update loads y + P for one pattern and the loss
    // restores the last-good y, so the increment steps by about -3.1e7 and back
    next_pattern();
    plant.forced_error = 5.0;
    acquire_lock(10);
    plant.forced_error = -120000.0;
    for (int n = 0; n < 4 && reg_status[5:3] != 3'(MODE_HOLDOVER); n++) next_pattern();
    if (reg_status[5:3] != 3'(MODE_HOLDOVER)) fail("loss of lock with AUTO_HOLD did not enter holdover");
    if (!reg_irq[IrqUnlock] || !reg_irq[IrqHoldover]) fail("UNLOCK and HOLDOVER not both raised");
    if (reg_y != YMax) fail($sformatf("y %0d in holdover, the last-good value is %0d", reg_y, YMax));
    pps_apart_edge(TodEarly, "in holdover");
    pps_apart_edge(TodLate, "in holdover");

    // the first update after GO steps y by about -1.3e8, and y then runs
    // down to its lower limit
    next_pattern();
    command(CmdGo);
    plant.forced_error = -100000.0;
    next_pattern();
    if (reg_status[5:3] != 3'(MODE_ACQUIRE)) fail("GO did not leave holdover");
    for (int n = 0; n < 120 && reg_y != YMin; n++) next_pattern();
    if (reg_y != YMin) fail("y did not reach its lower limit");
    pps_apart_edge(TodEarly, "after the exit");
    pps_apart_edge(TodLate, "after the exit");

    $display("METRIC holdover_pps_count=%0d early_apart=%0d late_apart=%0d", pps_count, pps_apart[TodEarly],
             pps_apart[TodLate]);
    if (pps_count < 20) fail($sformatf("only %0d 1PPS pulses seen", pps_count));
  endtask

  task automatic test_sweep_cmd();
    int sweep_patterns;
    real residual_sum;
    longint offset;
    default_loop();
    model.lock_cnt = 255;
    plant.shot_scale = 3.0;
    plant.line = 3.0 * HalfWidthLsb;
    configure();
    start_run();
    repeat (15) next_pattern();

    for (int round = 0; round < 2; round++) begin
      command(CmdSweep);
      next_pattern();
      if (reg_status[5:3] != 3'(MODE_SWEEP)) fail("SWEEP command did not enter the sweep");

      // the second search is restarted part way through
      if (round == 1) begin
        repeat (3) next_pattern();
        command(CmdSweep);
        next_pattern();
        offset = longint'(int_word) - longint'($signed(out_word)) - nominal;
        if (offset != 0) fail($sformatf("sweep offset %0d after the restart, expected 0", offset));
      end
      sweep_patterns = 0;
      for (int n = 0; n < 30 && reg_status[5:3] == 3'(MODE_SWEEP); n++) begin
        next_pattern();
        sweep_patterns++;
      end
      if (reg_status[5:3] != 3'(MODE_ACQUIRE)) fail("the sweep did not end in ACQUIRE");
      if (reg_irq[IrqLock]) fail("LOCK raised");
      residual_sum = 0.0;
      repeat (20) begin
        next_pattern();
        residual_sum += residual_pattern;
      end
      residual_sum = residual_sum / 20.0 / HalfWidthLsb;
      $display("METRIC sweep_cmd_round=%0d sweep_patterns=%0d residual_hw=%0.4f", round, sweep_patterns,
               residual_sum);
      if (residual_sum > 0.05 || residual_sum < -0.05) fail("acquired away from the central fringe");
    end

    // a search left by HOLD starts again from candidate 0 at the next entry
    command(CmdSweep);
    next_pattern();
    repeat (3) next_pattern();
    command(CmdHold);
    next_pattern();
    if (reg_status[5:3] != 3'(MODE_HOLDOVER)) fail("HOLD did not leave the sweep");
    command(CmdSweep);
    next_pattern();
    if (reg_status[5:3] != 3'(MODE_SWEEP)) fail("SWEEP command did not enter the sweep from holdover");
    offset = longint'(int_word) - longint'($signed(out_word)) - nominal;
    if (offset != 0) fail($sformatf("sweep offset %0d at the new entry, expected 0", offset));

    // a search whose best level stays under SWEEP_MIN starts again
    stage_current();
    staged_sweep_min = 64'sh7FFF_FFFF;
    commit_running();
    for (int n = 0; n < 2 * (2 * model.sweep_span + 1) + 2; n++) begin
      next_pattern();
      if (reg_status[5:3] != 3'(MODE_SWEEP)) fail("the sweep ended with its best level under SWEEP_MIN");
    end
    if (!reg_irq[IrqUnlock]) fail("UNLOCK not raised when the search restarted");
  endtask

  // watchdog
  initial begin
    @(posedge rst_n);
    wait (cycle_budget > 0 && tick > cycle_budget);
    $fatal(1, "watchdog: %s ran past its budget of %0d cycles", test_name, cycle_budget);
  end

  initial begin
    tick = 0;
    error_count = 0;
    light_pulses = 0;
    cycle_index = 0;
    load_index = 0;
    win_ok = 1'b1;
    win_sum = 0;
    win_dark = 0;
    las_sum = 0;
    det_count = 0;
    dark_samples = 0;
    las_samples = 0;
    det_samples = 0;
    cnv_rise_tick = 0;
    dark_sample_tick = -1;
    laser_high = 1'b0;
    adc_code = '0;
    adc_drop = 1'b0;
    cycle_budget = 0;
    laser_on = 1'b0;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "lock_acq";
    if ($test$plusargs("LASER")) laser_on = 1'b1;
    verbose = $test$plusargs("VERBOSE");
    seed = $urandom();

    model = new();
    plant = new();
    osc = new();
    syn = new();
    shadow_syn = new();
    rng = new(longint'(seed) + 64'd1);
    pending_gauss = rng.gauss();

    u_adc.conv_time_ns = 40.0 * TickPs / 1000.0;
    if ($value$plusargs("CONV_NS=%f", conv_ns)) u_adc.conv_time_ns = conv_ns;
    u_adc.out_delay_ns = 1.5;

    apb.idle();

    // a falling reset edge just after time 0 resets a random start state as power-up
    // would, and the monitors stay off because the reset is low at the clock's first edge
    rst_n = 1'b0;
    #1 rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    case (test_name)
      "lock_acq": begin
        cycle_budget = 2_800_000;
        if (laser_on) enable_laser();
        test_lock_acq();
      end
      "conv_lost_s0", "conv_lost_s1", "conv_lost_s2", "conv_lost_s3": begin
        cycle_budget = 200_000;
        test_conv_lost(test_name.substr(11, 11).atoi(), 2);
      end
      "conv_lost_dark": begin
        cycle_budget = 200_000;
        test_conv_lost(2, 0);
      end
      "servo_sat_reverse": begin
        cycle_budget = 1_000_000;
        test_servo_sat_reverse();
      end
      "dark_noise": begin
        cycle_budget = 1_100_000;
        test_dark_noise();
      end
      "las_acquire", "las_track", "las_conv_lost": begin
        cycle_budget = 1_300_000;
        enable_laser();
        if (test_name == "las_conv_lost") test_las_conv_lost();
        else test_las_acquire(test_name == "las_track");
      end
      "sweep_step", "sweep_conv_lost": begin
        cycle_budget = 1_400_000;
        test_sweep_step(test_name == "sweep_conv_lost");
      end
      "holdover_p1", "holdover_p4": begin
        cycle_budget = 2_600_000;
        test_holdover((test_name == "holdover_p4") ? 4 : 1);
      end
      "loop_tf": begin
        cycle_budget = 1_200_000;
        test_loop_tf();
      end
      "auto_hold_faults": begin
        cycle_budget = 500_000;
        test_auto_hold_faults();
      end
      "sweep_restart": begin
        cycle_budget = 900_000;
        test_sweep_restart();
      end
      "temp_step": begin
        cycle_budget = 900_000;
        test_temp_step();
      end
      "stop_idle": begin
        cycle_budget = 1_200_000;
        test_stop_idle();
      end
      "unlock_hold": begin
        cycle_budget = 400_000;
        test_unlock_hold();
      end
      "unlock_hold_closed": begin
        cycle_budget = 1_200_000;
        test_unlock_hold_closed();
      end
      "servo_sat_i": begin
        cycle_budget = 2_400_000;
        test_servo_sat_i();
      end
      "commit_locked": begin
        cycle_budget = 1_500_000;
        test_commit_locked();
      end
      "las_unbalanced", "las_lag_blank": begin
        cycle_budget = 1_200_000;
        test_las_unbalanced(test_name == "las_lag_blank");
      end
      "las_p4": begin
        cycle_budget = 1_800_000;
        test_las_p4();
      end
      "las_sat": begin
        cycle_budget = 800_000;
        test_las_sat();
      end
      "word_sat": begin
        cycle_budget = 200_000;
        test_word_sat();
      end
      "holdover_pps": begin
        cycle_budget = 2_400_000;
        test_holdover_pps();
      end
      "sweep_cmd": begin
        cycle_budget = 900_000;
        test_sweep_cmd();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
