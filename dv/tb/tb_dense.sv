`timescale 1ps / 1ps

module tb_dense;
  import kfl_pkg::*;

  localparam time FirstRise = 1177;
  localparam time HighTime = 1176;
  localparam time LowTime = 1177;
  localparam int LoadOffset = 160;
  localparam longint LoadTicks = longint'(LoadOffset);
  localparam int AluChain = 320;

  // registers
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrCmd = 12'h008;
  localparam logic [11:0] AddrStatus = 12'h00C;
  localparam logic [11:0] AddrIrqRaw = 12'h010;
  localparam logic [11:0] AddrFaults = 12'h01C;
  localparam logic [11:0] AddrTGuard = 12'h040;
  localparam logic [11:0] AddrTPump = 12'h044;
  localparam logic [11:0] AddrTDark = 12'h048;
  localparam logic [11:0] AddrTDetect = 12'h04C;
  localparam logic [11:0] AddrTDead = 12'h050;
  localparam logic [11:0] AddrGuardCfg = 12'h054;
  localparam logic [11:0] AddrAdcConv = 12'h058;
  localparam logic [11:0] AddrDetWin = 12'h060;
  localparam logic [11:0] AddrLasWin = 12'h064;
  localparam logic [11:0] AddrLiaCfg = 12'h074;
  localparam logic [11:0] AddrNominalLo = 12'h078;
  localparam logic [11:0] AddrNominalHi = 12'h07C;
  localparam logic [11:0] AddrDelta = 12'h080;
  localparam logic [11:0] AddrKp = 12'h084;
  localparam logic [11:0] AddrKi = 12'h088;
  localparam logic [11:0] AddrKd = 12'h08C;
  localparam logic [11:0] AddrCounts = 12'h098;

  localparam int CmdCommit = 0;
  localparam int CmdGo = 1;
  localparam int StatusPending = 0;

  // densest legal settings
  localparam int ConvInterval = 170;
  localparam int ConvTimeout = 150;
  localparam int DeadMin = 2 * ConvInterval + AluChain;
  localparam int Settle = 1;
  localparam int DarkLead = 159;
  localparam int LasDelay = 11;
  localparam int NLas = 1;
  localparam int DetDelay = 167;
  localparam int NDet = 1;
  localparam logic [47:0] Nominal = 48'h1234_5678_9ABC;
  localparam logic [31:0] Delta = 32'h0001_0000;

  // odd, so that every readout ends on a 1 bit, because a readout that ends on 0
  // trips the stale busy level listed as even_code_boundary
  localparam logic [17:0] AdcCode = 18'h1A2B3;

  logic        clk;
  logic        rst_n;
  logic        adc_cnv;
  logic        adc_sck;
  logic        adc_sdi;
  logic        adc_sdo;
  logic        light;
  logic [ 3:0] light_fine;
  // verilator lint_off UNUSEDSIGNAL
  logic        irq;
  logic [15:0] laser_dac_word;
  logic        laser_dac_load;
  logic        pps;
  logic [ 3:0] pps_fine;
  // verilator lint_on UNUSEDSIGNAL
  logic [47:0] syn_int_word;
  logic        syn_int_load;
  logic [47:0] syn_out_word;
  logic        syn_out_load;
  logic [17:0] adc_code;
  logic        adc_drop;

  kfl_apb_if apb (.clk(clk));

  kfl_top dut (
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
      .laser_dac_word_o(laser_dac_word),
      .laser_dac_load_o(laser_dac_load),
      .syn_int_word_o  (syn_int_word),
      .syn_int_load_o  (syn_int_load),
      .syn_out_word_o  (syn_out_word),
      .syn_out_load_o  (syn_out_load),
      .pps_o           (pps),
      .pps_fine_o      (pps_fine)
  );

  kfl_adc_model adc (
      .cnv   (adc_cnv),
      .sck   (adc_sck),
      .sdi   (adc_sdi),
      .sdo   (adc_sdo),
      .code_i(adc_code),
      .drop_i(adc_drop)
  );

  initial begin
    clk = 1'b0;
    #(FirstRise);
    forever begin
      clk = 1'b1;
      #(HighTime);
      clk = 1'b0;
      #(LowTime);
    end
  end

  string  test_name;
  int     cycles;
  longint budget;
  longint tick;
  int     errors;

  always @(posedge clk) begin
    tick <= tick + 1;
    if (tick > budget)
      $fatal(1, "watchdog: %s ran past its budget of %0d ticks", test_name, budget);
  end

  function automatic void fail(string message);
    errors++;
    $error("tick %0d: %s", tick, message);
  endfunction

  // durations in sixteenths, phase order GUARD to DEAD
  int duration[5];

  // edge model: a phase from fine code f lasts floor((f + d) / 16) ticks
  function automatic void cycle_model(int start_fine, output int phase_ticks[5],
                                      output int phase_fine[5], output int next_fine);
    int fine;
    fine = start_fine;
    for (int p = 0; p < 5; p++) begin
      phase_fine[p] = fine;
      phase_ticks[p] = (fine + duration[p]) / 16;
      fine = (fine + duration[p]) % 16;
    end
    next_fine = fine;
  endfunction

  // recorded ports, one entry a tick
  byte unsigned light_log[$];
  longint int_loads[$];
  longint out_loads[$];
  logic [47:0] int_words[$];
  logic [47:0] out_words[$];
  longint log_start;
  bit logging = 1'b0;
  longint enable_tick;

  // alu traffic between the units, for the load figures only
  longint word_grants[$];
  longint word_dones[$];
  longint check_grants[$];
  longint check_dones[$];
  longint servo_grants[$];
  longint drift_grants[$];
  int las_srv_grants;

  initial
    forever begin
      @(negedge clk);
      if (logging) begin
        if (light_log.size() == 0) log_start = tick;
        light_log.push_back(byte'({light_fine, light}));
        if (syn_int_load === 1'b1) begin
          int_loads.push_back(tick);
          int_words.push_back(syn_int_word);
        end
        if (syn_out_load === 1'b1) begin
          out_loads.push_back(tick);
          out_words.push_back(syn_out_word);
        end
        if (dut.alu_req_valid[AluPortWord] && dut.alu_req_ready[AluPortWord])
          word_grants.push_back(tick);
        if (dut.alu_rsp[AluPortWord].done) word_dones.push_back(tick);
        if (dut.alu_req_valid[AluPortCheck] && dut.alu_req_ready[AluPortCheck])
          check_grants.push_back(tick);
        if (dut.alu_rsp[AluPortCheck].done) check_dones.push_back(tick);
        if (dut.alu_req_valid[AluPortSrv] && dut.alu_req_ready[AluPortSrv]) begin
          if (dut.alu_req[AluPortSrv].routine == R_SERVO) servo_grants.push_back(tick);
          if (dut.alu_req[AluPortSrv].routine == R_DRIFT) drift_grants.push_back(tick);
        end
        if (dut.alu_req_valid[AluPortLasSrv] && dut.alu_req_ready[AluPortLasSrv]) las_srv_grants++;
      end
    end

  // apb helpers, called in the falling half of a tick
  task automatic write_reg(logic [11:0] addr, logic [31:0] data, bit expect_err = 1'b0);
    logic err;
    apb.write(addr, data, 4'hF, err);
    if (err !== expect_err) fail($sformatf("write of %h to 0x%03h: PSLVERR %b", data, addr, err));
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] data);
    logic err;
    apb.read(addr, data, err);
    if (err !== 1'b0) fail($sformatf("read of 0x%03h refused", addr));
  endtask

  // write with its access phase in tick access
  task automatic write_at(longint access, logic [11:0] addr, logic [31:0] data);
    if (tick > access - 2) fail($sformatf("access tick %0d already passed", access));
    while (tick < access - 2) @(negedge clk);
    write_reg(addr, data);
  endtask

  task automatic wait_not_pending(int limit);
    logic [31:0] status;
    longint start = tick;
    do begin
      read_reg(AddrStatus, status);
      if (tick - start > longint'(limit)) begin
        fail($sformatf("STATUS.PENDING still set %0d ticks after the commit", tick - start));
        return;
      end
      if (status[StatusPending]) repeat (40) @(negedge clk);
    end while (status[StatusPending]);
  endtask

  task automatic write_staging(int dead_ticks, int guard_fine, int pump_fine, int dark_fine);
    duration[0] = (LoadOffset + Settle) * 16 + guard_fine;
    duration[1] = (LasDelay + (NLas - 1) * ConvInterval + 1) * 16 + pump_fine;
    duration[2] = 2 * 16 + dark_fine;
    duration[3] = (DetDelay + (NDet - 1) * ConvInterval + 1) * 16;
    duration[4] = dead_ticks * 16;
    write_reg(AddrTGuard, duration[0]);
    write_reg(AddrTPump, duration[1]);
    write_reg(AddrTDark, duration[2]);
    write_reg(AddrTDetect, duration[3]);
    write_reg(AddrTDead, duration[4]);
    write_reg(AddrGuardCfg, DarkLead << 16 | Settle);
    write_reg(AddrAdcConv, ConvTimeout << 16 | ConvInterval);
    write_reg(AddrDetWin, DetDelay << 16 | NDet);
    write_reg(AddrLasWin, LasDelay << 16 | NLas);
    write_reg(AddrLiaCfg, 32'h0000_0101);
    write_reg(AddrNominalLo, Nominal[31:0]);
    write_reg(AddrNominalHi, 32'(Nominal[47:32]));
    write_reg(AddrDelta, Delta);
    write_reg(AddrKp, 32'h1408_0000);
    write_reg(AddrKi, 32'h1802_0000);
    write_reg(AddrKd, 32'h2001_0000);
    // the largest lock count keeps the servo in ACQUIRE for the whole run
    write_reg(AddrCounts, 32'h0004_04FF);
  endtask

  // cycle boundaries from the anchor, extended on demand
  longint boundaries[$];
  int boundary_fine[$];

  function automatic void extend_boundaries(longint last);
    int phase_ticks[5];
    // only the tick counts are needed here
    // verilator lint_off UNUSEDSIGNAL
    int phase_fine[5];
    // verilator lint_on UNUSEDSIGNAL
    int next_fine;
    longint b;
    while (boundaries[$] <= last) begin
      b = boundaries[$];
      cycle_model(boundary_fine[$], phase_ticks, phase_fine, next_fine);
      for (int p = 0; p < 5; p++) b += longint'(phase_ticks[p]);
      boundaries.push_back(b);
      boundary_fine.push_back(next_fine);
    end
  endfunction

  // offsets of the COMMIT access phase from a cycle boundary, so that CHECK holds the
  // alu across the boundary or meets the chain in DEAD
  int commit_offsets[$] = '{
      -1,
      -2,
      -3,
      -4,
      -6,
      -10,
      -20,
      -40,
      -80,
      -110,
      -123,
      -124,
      -125,
      -130,
      -160,
      -200,
      -240,
      -280,
      -300,
      -340,
      -380,
      -400,
      -420,
      -440,
      -460,
      -500,
      -560,
      -620,
      -659,
      0,
      1,
      2
  };
  int commits;

  task automatic commit_loop(longint stop_tick);
    longint target;
    int offset;
    int k;
    while (tick < stop_tick) begin
      wait_not_pending(20000);
      if (commits < commit_offsets.size()) offset = commit_offsets[commits];
      else if ($urandom_range(1, 0) == 0) offset = -int'($urandom_range(123, 1));
      else offset = -int'($urandom_range(659, 0));
      extend_boundaries(tick + 20000);
      k = 0;
      while (boundaries[k] + longint'(offset) < tick + 4) k++;
      // a random cycle of the pattern, so the boundary is not always the first one
      k += $urandom_range(3, 0);
      target = boundaries[k] + longint'(offset);
      if (target >= stop_tick) break;
      write_at(target, AddrCmd, 32'd1 << CmdCommit);
      commits++;
    end
  endtask

  task automatic start_run(int dead_ticks, int guard_fine, int pump_fine, int dark_fine);
    logic [31:0] data;
    write_staging(dead_ticks, guard_fine, pump_fine, dark_fine);
    write_reg(AddrCmd, 32'd1 << CmdCommit);
    wait_not_pending(2000);
    read_reg(AddrIrqRaw, data);
    if (data[IrqCfgErr]) fail($sformatf("first commit refused, IRQ_RAW %h", data));
    write_reg(AddrCmd, 32'd1 << CmdGo);
    repeat (4) @(negedge clk);
    enable_tick = tick + 2;
    write_reg(AddrCtrl, 32'h1);
    while (int_loads.size() == 0) @(negedge clk);
    boundaries.push_back(int_loads[0] - LoadTicks);
    boundary_fine.push_back(0);
  endtask

  // post-run checks against the edge model
  int checked_cycles;
  int missing_loads;
  int check_overlaps;
  longint word_done_worst;

  task automatic check_record(longint last_tick);
    int phase_ticks[5];
    int phase_fine[5];
    int next_fine;
    int int_index;
    int out_index;
    int step;
    longint t;
    longint b;
    byte unsigned seen;
    byte unsigned want;
    logic [47:0] want_int;
    int edge_errors;

    edge_errors = 0;
    if (boundaries[0] != enable_tick + 2)
      fail($sformatf(
           "first GUARD tick %0d, expected two ticks after the ENABLE access (%0d)",
           boundaries[0],
           enable_tick + 2
           ));

    // stopped sequencer before the first GUARD
    for (t = log_start; t < boundaries[0]; t++) begin
      if (light_log[t-log_start] != 0) begin
        fail($sformatf(
             "light_o %0d, light_fine_o %0d before the first GUARD",
             light_log[t-log_start] & 1,
             light_log[t-log_start] >> 1
             ));
        break;
      end
    end

    extend_boundaries(last_tick);
    int_index = 0;
    out_index = 0;
    for (int k = 0; boundaries[k+1] <= last_tick; k++) begin
      b = boundaries[k];
      step = k % 4;
      cycle_model(boundary_fine[k], phase_ticks, phase_fine, next_fine);

      // light and its fine code, every tick
      t = b;
      for (int p = 0; p < 5; p++) begin
        want = byte'({4'(phase_fine[p]), p == 1 || p == 3});
        for (int n = 0; n < phase_ticks[p]; n++) begin
          seen = light_log[t-log_start];
          if (seen != want && edge_errors < 10) begin
            edge_errors++;
            fail($sformatf(
                 "cycle %0d phase %0d tick %0d: light %0d fine %0d, model %0d fine %0d",
                 k,
                 p,
                 t,
                 seen & 1,
                 seen >> 1,
                 want & 1,
                 want >> 1
                 ));
          end
          t++;
        end
      end
      if (t != boundaries[k+1] || next_fine != boundary_fine[k+1])
        fail("edge model out of step with its boundaries");

      // one strobe on each port, LOAD_OFFSET ticks after the boundary
      want_int = Nominal + ((step == 1 || step == 2) ? -48'(Delta) : 48'(Delta));
      if (int_index < int_loads.size() && int_loads[int_index] == b + LoadTicks) begin
        if (int_words[int_index] !== want_int)
          fail($sformatf(
               "cycle %0d: interrogation word %h, expected %h", k, int_words[int_index], want_int));
        int_index++;
      end else begin
        missing_loads++;
        fail($sformatf("cycle %0d: no syn_int_load_o at tick %0d", k, b + LoadTicks));
      end
      while (int_index < int_loads.size() && int_loads[int_index] < boundaries[k+1]) begin
        fail($sformatf("cycle %0d: extra syn_int_load_o at tick %0d", k, int_loads[int_index]));
        int_index++;
      end
      if (out_index < out_loads.size() && out_loads[out_index] == b + LoadTicks) begin
        if (out_words[out_index] !== '0)
          fail($sformatf("cycle %0d: output word %h, expected 0", k, out_words[out_index]));
        out_index++;
      end else begin
        fail($sformatf("cycle %0d: no syn_out_load_o at tick %0d", k, b + LoadTicks));
      end
      while (out_index < out_loads.size() && out_loads[out_index] < boundaries[k+1]) begin
        fail($sformatf("cycle %0d: extra syn_out_load_o at tick %0d", k, out_loads[out_index]));
        out_index++;
      end

      // alu load at this boundary
      foreach (check_grants[i]) begin
        if (check_grants[i] < b && i < check_dones.size() && check_dones[i] >= b) check_overlaps++;
      end
      foreach (word_dones[i]) begin
        if (word_dones[i] >= b && word_dones[i] < b + LoadTicks && word_dones[i] - b > word_done_worst)
          word_done_worst = word_dones[i] - b;
      end

      // SERVO and DRIFT once for every pattern
      if (step == 3) begin
        int servos = 0;
        int drifts = 0;
        foreach (servo_grants[i])
        if (servo_grants[i] >= boundaries[k-3] && servo_grants[i] < boundaries[k+1]) servos++;
        foreach (drift_grants[i])
        if (drift_grants[i] >= boundaries[k-3] && drift_grants[i] < boundaries[k+1]) drifts++;
        if (servos != 1 || drifts != 1)
          fail($sformatf(
               "pattern ending in cycle %0d: %0d SERVO and %0d DRIFT routines", k, servos, drifts));
      end
      checked_cycles++;
    end
  endtask

  task automatic finish_checks(bit expect_cfg_err);
    logic [31:0] irq_raw;
    logic [31:0] faults;
    read_reg(AddrIrqRaw, irq_raw);
    read_reg(AddrFaults, faults);
    check_record(tick - 1);
    if (irq_raw[IrqAdcFault]) fail("IRQ_RAW.ADC_FAULT set");
    if (irq_raw[IrqSeqFault]) fail("IRQ_RAW.SEQ_FAULT set");
    if (irq_raw[IrqCfgErr] != expect_cfg_err)
      fail($sformatf("IRQ_RAW.CFG_ERR %b, expected %b", irq_raw[IrqCfgErr], expect_cfg_err));
    if (faults != 0) fail($sformatf("FAULTS %h", faults));
    if (check_grants.size() != commits + 1 + int'(expect_cfg_err))
      fail($sformatf(
           "%0d CHECK routines for %0d commits",
           check_grants.size(),
           commits + 1 + int'(expect_cfg_err)
           ));
    $display(
        "commits: %0d, CHECK across a boundary %0d times, latest WORD done %0d ticks after a boundary",
        commits, check_overlaps, word_done_worst);
    $display("routines: %0d WORD, %0d SERVO, %0d DRIFT, %0d LAS_SRV, %0d CHECK", word_grants.size(),
             servo_grants.size(), drift_grants.size(), las_srv_grants, check_grants.size());
    $display("METRIC dense_cycles=%0d late_words=%0d adc_faults=%0d", checked_cycles,
             faults[31:16], faults[15:0]);
    $display("METRIC dense_check_at_boundary=%0d word_done_worst=%0d", check_overlaps,
             word_done_worst);
    if (missing_loads != 0) $display("cycles without a load in the edge model: %0d", missing_loads);
    if (checked_cycles < cycles)
      fail($sformatf("only %0d of %0d cycles checked", checked_cycles, cycles));
  endtask

  function automatic longint cycle_end(int count);
    extend_boundaries(boundaries[0] + 64'(count) * 2000);
    return boundaries[count];
  endfunction

  task automatic run_dense_timing();
    longint stop;
    start_run(DeadMin, 0, 0, 0);
    stop = cycle_end(cycles);
    commit_loop(stop - 2000);
    while (tick < stop + 2) @(negedge clk);
    finish_checks(1'b0);
  endtask

  // one tick above DEAD_MIN with fine codes that add up to one tick a cycle, then a
  // commit one tick below it that must be refused while the cycles run on
  task automatic run_dead_min();
    longint stop;
    logic [31:0] irq_raw;
    start_run(DeadMin + 1, 5, 3, 8);
    stop = cycle_end(cycles - 20);
    commit_loop(stop - 2000);
    wait_not_pending(20000);
    write_reg(AddrTDead, (DeadMin - 1) * 16);
    write_reg(AddrCmd, 32'd1 << CmdCommit);
    wait_not_pending(2 * AluChain);
    read_reg(AddrIrqRaw, irq_raw);
    if (!irq_raw[IrqCfgErr]) fail("commit with T_DEAD one tick below DEAD_MIN was accepted");
    stop = cycle_end(cycles);
    while (tick < stop + 2) @(negedge clk);
    finish_checks(1'b1);
  endtask

  initial begin
    errors = 0;
    tick = 0;
    commits = 0;
    checked_cycles = 0;
    missing_loads = 0;
    check_overlaps = 0;
    word_done_worst = 0;
    las_srv_grants = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "dense_timing";
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 400;
    if (!$value$plusargs("BUDGET=%d", budget)) budget = 64'(cycles) * 1100 + 20000;

    // 110 ticks of conversion time
    adc.conv_time_ns = 258.8;
    adc_code = AdcCode;
    adc_drop = 1'b0;
    apb.idle();
    // a falling edge of the reset, so that a random start state is reset before the first clock
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;
    logging = 1'b1;
    repeat (3) @(negedge clk);

    case (test_name)
      "dense_timing": run_dense_timing();
      "dense_dead_min": run_dead_min();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
