`timescale 1ps / 1ps

module tb_ctl;
  import kfl_ctl_model_pkg::*;

  localparam time FirstRise = 1177;
  localparam time HighTime = 1176;
  localparam time Period = 2353;
  localparam int MaxReports = 12;

  localparam logic [17:0] DefaultCode = 18'd131072;
  localparam bit [4:0] IrqLockBit = 0;
  localparam bit [4:0] IrqUnlockBit = 1;
  localparam bit [4:0] IrqAdcFaultBit = 2;
  localparam bit [4:0] IrqHoldoverBit = 3;
  localparam bit [4:0] IrqCfgErrBit = 4;

  logic        clk;
  logic        rst_n;
  logic        irq;
  logic        adc_cnv;
  logic        adc_sck;
  logic        adc_sdi;
  logic        adc_sdo;
  logic        light;
  logic [ 3:0] light_fine;
  logic [15:0] laser_dac_word;
  logic        laser_dac_load;
  logic [47:0] syn_int_word;
  logic        syn_int_load;
  logic [47:0] syn_out_word;
  logic        syn_out_load;
  logic        pps;
  logic [ 3:0] pps_fine;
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

  // clock and tick numbering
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

  task automatic at_tick(longint target);
    forever begin
      if (now_tick() > target)
        $fatal(1, "testbench: tick %0d already passed at %0d", target, now_tick());
      if (now_tick() == target && clk === 1'b0) break;

      // step past the negedge so that the models have seen this tick
      @(negedge clk);
      #1;
    end
  endtask

  task automatic wait_ticks(longint count);
    at_tick(now_tick() + count);
  endtask

  // checks and counters
  int     errors = 0;
  int     report_count             [string];
  longint watchdog_ticks = 1000000;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic void report(string kind, string message);
    if (!report_count.exists(kind)) report_count[kind] = 0;
    report_count[kind]++;
    if (report_count[kind] <= MaxReports) $display("tick %0d: %s: %s", now_tick(), kind, message);
  endfunction

  always @(posedge clk) begin
    if (now_tick() > watchdog_ticks)
      $fatal(1, "watchdog: test ran past its budget of %0d ticks", watchdog_ticks);
  end

  // models
  seq_model        seq;
  tod_model        tod;
  stage_t          stage;
  stage_t          reset_image;
  reg_map_t        map;

  bit              seq_check = 0;
  bit              tod_check = 0;
  bit              reset_check = 0;
  longint          release_tick = -1;

  longint          edges_checked = 0;
  longint          edge_mismatches = 0;
  longint          tick_mismatches = 0;
  longint          cnv_mismatches = 0;
  longint          load_mismatches = 0;
  longint          windows_checked = 0;
  longint          window_mismatches = 0;
  longint          pps_checked = 0;
  longint          pps_fine_seen         [16];
  longint          pps_mismatches = 0;
  longint          first_load_tick = -1;
  longint          cnv_count             [ 5];
  longint          cycle_n_las;
  longint          cycle_n_det;
  bit              prev_light = 0;
  bit              prev_exp_light = 0;
  bit              prev_cnv = 0;
  bit              prev_pps = 0;

  // apb monitor record
  longint          last_access_tick = -1;
  longint          y_words_seen = 0;
  longint          y_changes = 0;
  longint          last_y = 0;

  // stimulus named in the time-of-day monitor's messages
  string           tod_stimulus = "";

  // register mirrors the time-of-day model needs
  bit       [31:0] step_ticks_reg = 0;
  bit       [31:0] step_fine_reg = 0;
  bit       [31:0] slew_rate_reg = 0;
  bit       [31:0] slew_ticks_reg = 0;

  function automatic string tod_note();
    return tod_stimulus == "" ? "" : {tod_stimulus, ": "};
  endfunction

  function automatic longint sext32(bit [31:0] value);
    return longint'(signed'(value));
  endfunction

  function automatic longint sext48(bit [47:0] value);
    return longint'({{16{value[47]}}, value});
  endfunction

  task automatic handle_access();
    bit [11:0] addr = apb.paddr;
    bit write = apb.pwrite;
    bit [31:0] data = apb.pwdata;
    bit [3:0] strb = apb.pstrb;
    bit err = apb.pslverr;
    last_access_tick = now_tick();
    if (!write && err && apb.prdata !== 32'h0)
      report("prdata", $sformatf("refused read of 0x%03h returned 0x%08h", addr, apb.prdata));
    if (err) return;
    if (write) begin
      case (addr)
        AddrStepTicks: step_ticks_reg = merge_lanes(step_ticks_reg, data, strb);
        AddrStepFine: step_fine_reg = merge_lanes(step_fine_reg, data, strb) & 32'hF;
        AddrSlewRate: slew_rate_reg = merge_lanes(slew_rate_reg, data, strb);
        AddrSlewTicks: slew_ticks_reg = merge_lanes(slew_ticks_reg, data, strb);
        AddrTps: tod.tps_next = longint'(merge_lanes(32'(tod.tps_next), data, strb));
        AddrPpsWidth: tod.width = longint'(merge_lanes(32'(tod.width), data, strb));
        AddrTodSec: begin
          if (strb != 4'h0) begin
            tod.sec_pending = 1;
            tod.sec_data = data;
            tod.sec_strb = strb;
          end
        end
        AddrCmd: begin
          if (strb[1] && data[CmdTodStep]) begin
            tod.step_armed = 1;
            tod.step_ticks = sext32(step_ticks_reg);
            tod.step_fine = longint'(step_fine_reg[3:0]);
          end
          if (strb[1] && data[CmdSlewStart])
            tod.slew_start(sext32(slew_rate_reg), longint'(slew_ticks_reg));
          if (strb[1] && data[CmdSlewStop]) tod.slew_stop();
        end
        default: ;
      endcase
    end else if (tod_check) begin
      if (addr == AddrTodTicks) begin
        if (apb.prdata !== 32'(tod.ticks))
          fail($sformatf("%sTOD_TICKS read 0x%08h in tick %0d, model 0x%08h", tod_note(),
               apb.prdata, now_tick(), 32'(tod.ticks)));
        tod.snap_sec = tod.sec;
      end
      if (addr == AddrTodSec && apb.prdata !== 32'(tod.snap_sec))
        fail($sformatf("%sTOD_SEC read 0x%08h, model snapshot 0x%08h", tod_note(), apb.prdata,
             32'(tod.snap_sec)));
    end
  endtask

  task automatic check_reset_outputs();
    if (apb.pready !== 1'b0 || apb.pslverr !== 1'b0 || apb.prdata !== 32'h0 || irq !== 1'b0 ||
        adc_cnv !== 1'b0 || adc_sck !== 1'b0 || adc_sdi !== 1'b1 || light !== 1'b0 ||
        light_fine !== 4'h0 || laser_dac_word !== 16'h0 || laser_dac_load !== 1'b0 ||
        syn_int_word !== 48'h0 || syn_int_load !== 1'b0 || syn_out_word !== 48'h0 ||
        syn_out_load !== 1'b0 || pps !== 1'b0 || pps_fine !== 4'h0)
      report("reset_output",
             "an output is not at its reset value while the internal reset is asserted");
  endtask

  task automatic check_seq();
    bit exp_light = seq.light();
    longint exp_fine = seq.fine();
    bit exp_edge = exp_light != prev_exp_light;
    bit obs_edge = light != prev_light;
    bit cnv_rise = adc_cnv === 1'b1 && !prev_cnv;
    bit exp_cnv = 0;
    bit exp_load = seq.load_tick(now_tick());

    if (exp_edge) begin
      edges_checked++;
      if (!obs_edge || light_fine !== 4'(exp_fine)) begin
        edge_mismatches++;
        report("edge", $sformatf(
               "light %0b fine %0d expected, seen light %0b fine %0d",
               exp_light,
               exp_fine,
               light,
               light_fine
               ));
      end
    end else if (obs_edge) begin
      edge_mismatches++;
      report("edge", $sformatf("unexpected light edge to %0b (fine %0d)", light, light_fine));
    end
    if (light !== exp_light || light_fine !== 4'(exp_fine)) begin
      tick_mismatches++;
      report("light", $sformatf(
             "light %0b fine %0d expected, seen %0b %0d", exp_light, exp_fine, light, light_fine));
    end

    while (seq.cnv_queue.size() > 0 && seq.cnv_queue[0] < now_tick()) begin
      report("cnv", $sformatf("conversion expected at tick %0d not started", seq.cnv_queue[0]));
      void'(seq.cnv_queue.pop_front());
      cnv_mismatches++;
    end
    if (seq.cnv_queue.size() > 0 && seq.cnv_queue[0] == now_tick()) begin
      exp_cnv = 1;
      void'(seq.cnv_queue.pop_front());
    end
    if (cnv_rise && !exp_cnv) begin
      cnv_mismatches++;
      report("cnv", "unexpected conversion start");
    end
    if (cnv_rise && seq.running) cnv_count[seq.phase]++;

    if (syn_int_load !== exp_load || syn_out_load !== exp_load) begin
      load_mismatches++;
      report("load", $sformatf(
             "load strobes %0b %0b, expected %0b", syn_int_load, syn_out_load, exp_load));
    end
    if (syn_int_load === 1'b1 && first_load_tick < 0) first_load_tick = now_tick();
    prev_exp_light = exp_light;
  endtask

  task automatic close_window_counts();
    longint expected[5];
    expected = '{1, cycle_n_las, 0, cycle_n_det, 0};
    windows_checked++;
    if (cnv_count != expected) begin
      window_mismatches++;
      report("window", $sformatf("conversions per phase %p, expected %p", cnv_count, expected));
    end
    cnv_count = '{0, 0, 0, 0, 0};
  endtask

  task automatic check_tod();
    if (tod.pps_edge) begin
      pps_checked++;
      pps_fine_seen[tod.pps_fine[3:0]]++;
      if (!(pps === 1'b1 && !prev_pps) || pps_fine !== 4'(tod.pps_fine)) begin
        pps_mismatches++;
        report("pps", $sformatf(
               "%s1PPS rise with fine %0d expected, seen pps %0b (before %0b) fine %0d",
               tod_note(),
               tod.pps_fine,
               pps,
               prev_pps,
               pps_fine
               ));
      end
    end else if (pps === 1'b1 && !prev_pps) begin
      pps_mismatches++;
      report("pps", {tod_note(), "unexpected 1PPS rise"});
    end
    if (pps !== tod.pps())
      report("pps_level", $sformatf("%spps %0b, model %0b", tod_note(), pps, tod.pps()));
  endtask

  task automatic observe();
    longint t = now_tick();
    bit resetting = rst_n !== 1'b1 || (release_tick >= 0 && t < release_tick);
    bit cycle_ended;

    if (reset_check && resetting) check_reset_outputs();

    if (t == release_tick) begin
      tod.reset_state();
      tod_check = 1;
      seq_check = 1;
      step_ticks_reg = 0;
      step_fine_reg = 0;
      slew_rate_reg = 0;
      slew_ticks_reg = 0;
    end else if (tod_check) begin
      tod.update();
    end

    if (!seq_check) begin
      prev_exp_light = 0;
      cnv_count = '{0, 0, 0, 0, 0};
    end else begin
      cycle_n_las = seq.cfg.n_las;
      cycle_n_det = seq.cfg.n_det;
      if (seq.running) begin
        cycle_ended = seq.advance(t);
        if (cycle_ended) close_window_counts();
      end
    end

    if (apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pready === 1'b1) handle_access();

    if (tod_check) check_tod();
    if (seq_check) check_seq();

    if (syn_out_load === 1'b1) begin
      longint y = sext48(syn_out_word);
      if (syn_out_word[47:32] !== {16{syn_out_word[32]}})
        report("word", $sformatf("output word 0x%012h is not a sign-extended y", syn_out_word));
      if (y_words_seen > 0 && y != last_y) y_changes++;
      y_words_seen++;
      last_y = y;
      if (tod_check) tod.load(y);
    end
    if (tod_check) tod.end_of_tick();

    prev_light = light;
    prev_cnv   = adc_cnv === 1'b1;
    prev_pps   = pps === 1'b1;
  endtask

  // clk falls from x at time 0, which is no tick
  always @(negedge clk) if ($time >= FirstRise) observe();

  // bus access, all through one process so that the bus tasks expand at one place only
  typedef struct {
    bit        write;
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
    bit        then_read;
    bit [11:0] read_addr;
  } bus_request_t;

  bus_request_t        bus_queue      [$];
  bit           [31:0] bus_rdata;
  bit                  bus_err;
  bit                  bus_write_err;
  longint              bus_issued = 0;
  longint              bus_done = 0;

  initial begin
    bus_request_t request;
    forever begin
      wait (bus_queue.size() > 0);
      request = bus_queue.pop_front();
      if (request.then_read)
        apb.write_read(request.addr, request.data, request.strb, request.read_addr, bus_rdata,
                       bus_write_err, bus_err);
      else if (request.write) apb.write(request.addr, request.data, request.strb, bus_err);
      else apb.read(request.addr, bus_rdata, bus_err);
      bus_done++;
    end
  end

  task automatic bus(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                     output bit [31:0] rdata, output bit err);
    longint ticket;
    bus_issued++;
    ticket = bus_issued;
    bus_queue.push_back('{write, addr, data, strb, 1'b0, 12'h0});
    wait (bus_done == ticket);
    rdata = bus_rdata;
    err   = bus_err;
  endtask

  task automatic write_then_read(bit [11:0] addr, bit [31:0] data, bit [11:0] read_addr,
                                 output bit [31:0] rdata);
    longint ticket;
    bus_issued++;
    ticket = bus_issued;
    bus_queue.push_back('{1'b1, addr, data, 4'hF, 1'b1, read_addr});
    wait (bus_done == ticket);
    rdata = bus_rdata;
    if (bus_write_err) fail($sformatf("write of 0x%08h to 0x%03h refused", data, addr));
    if (bus_err) fail($sformatf("read of 0x%03h refused", read_addr));
  endtask

  task automatic write_raw(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, output bit err);
    bit [31:0] unused_rdata;
    bus(1'b1, addr, data, strb, unused_rdata, err);
    if (!err && is_staged(addr)) stage[addr] = merge_lanes(stage[addr], data, strb);
  endtask

  task automatic wr(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit err;
    write_raw(addr, data, strb, err);
    if (err) fail($sformatf("write of 0x%08h to 0x%03h refused", data, addr));
  endtask

  task automatic wr_refused(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit err;
    bit [31:0] unused_rdata;
    bus(1'b1, addr, data, strb, unused_rdata, err);
    if (!err) fail($sformatf("write of 0x%08h to 0x%03h was not refused", data, addr));
  endtask

  task automatic rd(bit [11:0] addr, output bit [31:0] data);
    bit err;
    bus(1'b0, addr, 32'h0, 4'h0, data, err);
    if (err) fail($sformatf("read of 0x%03h refused", addr));
  endtask

  task automatic expect_reg(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask = 32'hFFFF_FFFF,
                            string what = "");
    bit [31:0] data;
    rd(addr, data);
    if ((data & mask) !== (expected & mask))
      fail($sformatf(
           "%s read 0x%03h: 0x%08h, expected 0x%08h under mask 0x%08h",
           what,
           addr,
           data,
           expected,
           mask
           ));
  endtask

  task automatic command(int bit_index);
    wr(AddrCmd, 32'h1 << bit_index);
  endtask

  // reset sequences
  task automatic apply_reset(longint low_ticks);
    seq_check = 0;
    tod_check = 0;
    seq.halt();
    rst_n = 1'b0;
    release_tick = -1;
    wait_ticks(low_ticks);
    rst_n = 1'b1;
    release_tick = now_tick() + 2;
    at_tick(release_tick);
  endtask

  task automatic check_reset_values();
    bit [31:0] data;
    foreach (map[i]) begin
      if (map[i].addr == AddrTodTicks) begin
        rd(map[i].addr, data);
        continue;
      end
      rd(map[i].addr, data);
      if (data !== map[i].reset)
        fail($sformatf(
             "%s reads 0x%08h after reset, expected 0x%08h", map[i].name, data, map[i].reset));
    end
  endtask

  // configuration and commit
  task automatic write_stage(stage_t image);
    foreach (image[addr]) begin
      if (!stage.exists(addr) || stage[addr] != image[addr]) wr(addr, image[addr]);
    end
  endtask

  task automatic wait_not_pending(output bit [31:0] status);
    int polls = 0;
    do begin
      rd(AddrStatus, status);
      polls++;
      if (polls > 20000) begin
        fail("STATUS.PENDING did not clear");
        break;
      end
    end while (status[StPending]);
  endtask

  // commit with the sequencer stopped, telling whether the design accepted it
  task automatic commit_stopped(string name, output bit accepted, input bit probe_pending = 0);
    bit [31:0] status;
    bit [31:0] raw;
    bit [31:0] dark_before;
    bit [13:0] failures = rule_failures(stage);
    bit expected = failures == 0;
    seq_cfg_t next_cfg = decode(stage);
    stage_t committed = stage;

    command(CmdCommit);
    if (probe_pending) begin
      dark_before = stage[AddrTDark];
      wr_refused(AddrTDark, dark_before + 32'h10);
      wr_refused(AddrCmd, 32'h1 << CmdCommit);
      expect_reg(AddrTDark, dark_before, 32'hFFFF_FFFF, "staging after a refused write");
    end
    wait_not_pending(status);
    rd(AddrIrqRaw, raw);
    accepted = !raw[IrqCfgErrBit];
    if (accepted != expected)
      fail($sformatf(
           "commit %s: model %s (failing rules 0x%04h), design %s",
           name,
           expected ? "accepts" : "refuses",
           failures,
           accepted ? "accepted" : "refused"
           ));
    if (raw[IrqCfgErrBit]) wr(AddrIrqRaw, 32'h1 << IrqCfgErrBit);
    if (status[StArmed]) fail($sformatf("commit %s: ARMED still set after PENDING cleared", name));
    if (accepted) seq.cfg = next_cfg;
    stage = committed;
  endtask

  task automatic commit_ok(string name);
    bit accepted;
    commit_stopped(name, accepted);
    if (!accepted) fail($sformatf("commit %s refused", name));
  endtask

  task automatic start_sequencer(bit [31:0] ctrl_bits = 0);
    wr(AddrCtrl, ctrl_bits | 32'h1);
    seq.start(last_access_tick + 2);
    first_load_tick = -1;
  endtask

  task automatic stop_sequencer(bit [31:0] ctrl_bits = 0);
    bit [31:0] status;
    wr(AddrCtrl, ctrl_bits & ~32'h1);
    seq.stop_from = last_access_tick + 1;
    while (seq.running) @(negedge clk);
    wait_ticks(4);
    rd(AddrStatus, status);
    if (status[StRunning]) fail("STATUS.RUNNING still set after the sequencer stopped");
  endtask

  task automatic run_cycles(longint count, bit [31:0] ctrl_bits = 0);
    longint first_cycle;
    longint anchor;
    start_sequencer(ctrl_bits);
    anchor = seq.cycle_start;
    first_cycle = seq.cycles;
    while (seq.cycles < first_cycle + count - 1) @(negedge clk);
    stop_sequencer(ctrl_bits);
    if (first_load_tick != anchor + LoadOffset)
      fail($sformatf(
           "first syn_int_load_o in tick %0d, expected %0d", first_load_tick, anchor + LoadOffset));
  endtask

  function automatic bit [31:0] dur(longint ticks, longint sixteenths);
    return 32'(ticks * 16 + sixteenths);
  endfunction

  // short cycle used by the rule and boundary tests, about 1,700 ticks
  function automatic stage_t short_image();
    stage_t image = reset_image;
    image[AddrTGuard]  = dur(300, 0);
    image[AddrTPump]   = dur(300, 0);
    image[AddrTDark]   = dur(200, 0);
    image[AddrTDetect] = dur(200, 0);
    image[AddrTDead]   = dur(700, 0);
    image[AddrDetWin]  = 32'h000A_0002;
    image[AddrLasWin]  = 32'h0064_0002;
    return image;
  endfunction

  // field packing
  function automatic bit [31:0] guard_cfg(int settle, int dark_lead);
    return 32'((dark_lead << 16) | settle);
  endfunction

  function automatic bit [31:0] adc_conv(int interval, int timeout);
    return 32'((timeout << 16) | interval);
  endfunction

  function automatic bit [31:0] adc_spi(int sck_half, int capture);
    return 32'((capture << 8) | sck_half);
  endfunction

  function automatic bit [31:0] window(int count, int delay);
    return 32'((delay << 16) | count);
  endfunction

  function automatic bit [31:0] las_mod(int half, int lag, int blank);
    return 32'((blank << 16) | (lag << 8) | half);
  endfunction

  function automatic bit [31:0] gain(int shift, int mantissa);
    return 32'((shift << 24) | mantissa);
  endfunction

  function automatic bit [31:0] lia_cfg(int p_clk, int p_las);
    return 32'((p_las << 8) | p_clk);
  endfunction

  function automatic bit [31:0] counts(int lock, int unlock, int fault);
    return 32'((fault << 16) | (unlock << 8) | lock);
  endfunction

  function automatic bit [31:0] sweep_cfg(int span, int dwell);
    return 32'((dwell << 8) | span);
  endfunction

  // detection level that follows the detuning pattern, for a moving servo
  longint servo_amplitude = 0;
  bit     servo_drive = 0;

  always @(negedge clk) begin
    longint sign;
    longint direction;
    if (servo_drive) begin
      sign = (seq.step == 0 || seq.step == 3) ? 1 : -1;
      direction = (((seq.patterns + 50) / 100) % 2 == 0) ? 1 : -1;
      adc_code <= 18'(longint'(DefaultCode) + sign * direction * servo_amplitude);
    end
  end

  // first tick in which a status bit reads 1 after an access at tick origin, as an interval
  task automatic poll_first(bit [11:0] addr, bit [4:0] bit_index, longint origin, int limit,
                            output longint low, output longint high);
    bit [31:0] data;
    longint previous = origin;
    low  = -1;
    high = -1;
    for (int n = 0; n < limit; n++) begin
      rd(addr, data);
      if (data[bit_index]) begin
        low  = previous + 1 - origin;
        high = last_access_tick - origin;
        return;
      end
      previous = last_access_tick;
    end
  endtask

  function automatic longint narrow_low(longint low[3]);
    longint result = low[0];
    foreach (low[i]) if (low[i] > result) result = low[i];
    return result;
  endfunction

  function automatic longint narrow_high(longint high[3]);
    longint result = high[0];
    foreach (high[i]) if (high[i] < result) result = high[i];
    return result;
  endfunction

  function automatic longint narrow(longint low_a, longint high_a, longint low_b, longint high_b);
    longint low = low_a > low_b ? low_a : low_b;
    longint high = high_a < high_b ? high_a : high_b;
    return low == high ? low : -1;
  endfunction

  // register reset values, access types and byte lanes
  task automatic test_reg_reset();
    bit [11:0] unmapped[] = '{
        12'h020,
        12'h024,
        12'h03C,
        12'h0A8,
        12'h0FC,
        12'h128,
        12'h17C,
        12'h1A0,
        12'h1FC,
        12'h200,
        12'h240,
        12'h440,
        12'h840,
        12'hC40,
        12'hFFC
    };
    bit [11:0] unaligned[] = '{
        12'h001,
        12'h002,
        12'h003,
        12'h005,
        12'h041,
        12'h042,
        12'h043,
        12'h0A6,
        12'h185,
        12'h19E
    };
    bit [3:0] strobes[] = '{4'h1, 4'h2, 4'h4, 4'h8, 4'h3, 4'hC, 4'h5, 4'hA, 4'h0, 4'hF};
    bit [31:0] data;
    bit err;

    watchdog_ticks = 200000;
    apply_reset(5);
    check_reset_values();

    // read-only registers ignore writes
    foreach (map[i]) begin
      if (map[i].access != ACC_RO) continue;
      wr(map[i].addr, ~map[i].reset);
      if (map[i].addr == AddrTodTicks) rd(map[i].addr, data);
      else expect_reg(map[i].addr, map[i].reset, 32'hFFFF_FFFF, {map[i].name, " after a write"});
    end
    wr(AddrIrqRaw, 32'hFFFF_FFFF);
    expect_reg(AddrIrqRaw, 32'h0, 32'hFFFF_FFFF, "IRQ_RAW after writing ones");

    // byte lanes of every read-write and staged register
    foreach (map[i]) begin
      bit [31:0] base = 32'h0;
      bit [31:0] pattern = 32'h5AA5_C33C;
      if (map[i].access != ACC_RW && map[i].access != ACC_ST) continue;
      case (map[i].addr)
        AddrCtrl: pattern = 32'hFFFF_FF06;
        AddrTps: base = 32'h4000_0000;
        AddrSlewRate: pattern = 32'h0A5A_C33C;
        default: ;
      endcase
      foreach (strobes[s]) begin
        wr(map[i].addr, base);
        wr(map[i].addr, pattern, strobes[s]);
        if (map[i].addr == AddrTodSec) rd(AddrTodTicks, data);
        expect_reg(map[i].addr, merge_lanes(base, pattern, strobes[s]), map[i].mask, $sformatf(
                   "%s strobe %04b", map[i].name, strobes[s]));
      end
      wr(map[i].addr, map[i].reset);
    end

    // unmapped and unaligned addresses are refused and change nothing
    foreach (unmapped[i]) begin
      write_raw(unmapped[i], 32'hFFFF_FFFF, 4'hF, err);
      if (!err) fail($sformatf("write to unmapped 0x%03h not refused", unmapped[i]));
      bus(1'b0, unmapped[i], 32'h0, 4'h0, data, err);
      if (!err || data !== 32'h0)
        fail($sformatf("read of unmapped 0x%03h: err %0b data 0x%08h", unmapped[i], err, data));
    end
    foreach (unaligned[i]) begin
      write_raw(unaligned[i], 32'hFFFF_FFFF, 4'hF, err);
      if (!err) fail($sformatf("write to unaligned 0x%03h not refused", unaligned[i]));
      bus(1'b0, unaligned[i], 32'h0, 4'h0, data, err);
      if (!err || data !== 32'h0)
        fail($sformatf("read of unaligned 0x%03h: err %0b data 0x%08h", unaligned[i], err, data));
    end
    wr(AddrTps, 32'h1954_FC40);
    check_reset_values();
  endtask

  // commit rules at, inside and outside every limit
  int case_index = 0;

  typedef struct {
    string     name;
    bit        expect_accept;
    bit [11:0] addr[4];
    bit [31:0] value[4];
    bit        probe;
  } rule_case_t;

  rule_case_t rule_cases[$];

  function automatic void rule_case(string name, bit expect_accept, bit [11:0] a1, bit [31:0] v1,
                                    bit [11:0] a2 = 0, bit [31:0] v2 = 0, bit [11:0] a3 = 0,
                                    bit [31:0] v3 = 0, bit [11:0] a4 = 0, bit [31:0] v4 = 0,
                                    bit probe = 0);
    rule_case_t entry;
    entry.name = name;
    entry.expect_accept = expect_accept;
    entry.addr = '{a1, a2, a3, a4};
    entry.value = '{v1, v2, v3, v4};
    entry.probe = probe;
    rule_cases.push_back(entry);
  endfunction

  task automatic run_rule_case(rule_case_t entry);
    stage_t image = short_image();
    bit accepted;
    bit model_accepts;
    foreach (entry.addr[i]) if (entry.addr[i] != 0) image[entry.addr[i]] = entry.value[i];
    model_accepts = rule_failures(image) == 0;
    if (model_accepts != entry.expect_accept)
      $fatal(1, "testbench: case %s disagrees with the rule model", entry.name);

    // a new guard fine code tells the shadows apart on light_fine_o
    if (image[AddrTGuard][3:0] == seq.cfg.dur[PhGuard][3:0])
      image[AddrTGuard][3:0] = 4'(seq.cfg.dur[PhGuard] + 1);

    write_stage(image);
    commit_stopped(entry.name, accepted, entry.probe);
    run_cycles(1);
    case_index++;
    $display("rule case %0d %s: %s, expected %s", case_index, entry.name,
             accepted ? "accepted" : "refused", entry.expect_accept ? "accepted" : "refused");
  endtask

  task automatic test_commit_rules();
    bit [31:0] status;
    watchdog_ticks = 3000000;
    apply_reset(5);

    // a command acts only through its own byte lane
    wr(AddrCmd, 32'h1 << CmdCommit, 4'hE);
    rd(AddrStatus, status);
    if (status[StPending]) fail("COMMIT acted without its byte lane strobed");
    wait_ticks(200);
    expect_reg(AddrIrqRaw, 32'h0, 32'hFFFF_FFFF, "IRQ_RAW after an unstrobed COMMIT");

    rule_case("base", 1, 0, 0, .probe(1));
    rule_case("pending probe, refused", 0, AddrTDead, dur(10, 0), .probe(1));

    rule_case("C0 dark 2.0", 1, AddrTDark, dur(2, 0), AddrLasWin, window(0, 100));
    rule_case("C0 dark 3.0", 1, AddrTDark, dur(3, 0), AddrLasWin, window(0, 100));
    rule_case("C0 dark 1.15", 0, AddrTDark, dur(1, 15), AddrLasWin, window(0, 100));
    rule_case("C0 dark 1.0", 0, AddrTDark, dur(1, 0), AddrLasWin, window(0, 100));
    rule_case("C0 pump 2.0", 1, AddrTPump, dur(2, 0), AddrLasWin, window(0, 100));
    rule_case("C0 pump 3.0", 1, AddrTPump, dur(3, 0), AddrLasWin, window(0, 100));
    rule_case("C0 pump 1.15", 0, AddrTPump, dur(1, 15), AddrLasWin, window(0, 100));
    rule_case("C0 detect 2.0", 1, AddrTDetect, dur(2, 0), AddrDetWin, window(1, 1));
    rule_case("C0 detect 3.0", 1, AddrTDetect, dur(3, 0), AddrDetWin, window(1, 1));
    rule_case("C0 detect 1.15", 0, AddrTDetect, dur(1, 15), AddrDetWin, window(1, 1));

    rule_case("C1 guard 224", 1, AddrTGuard, dur(224, 0));
    rule_case("C1 guard 225", 1, AddrTGuard, dur(225, 0));
    rule_case("C1 guard 223.15", 0, AddrTGuard, dur(223, 15));
    rule_case("C1 settle 140", 1, AddrGuardCfg, guard_cfg(140, 100));
    rule_case("C1 settle 139", 1, AddrGuardCfg, guard_cfg(139, 100));
    rule_case("C1 settle 141", 0, AddrGuardCfg, guard_cfg(141, 100));

    rule_case("C2 lead 298", 1, AddrGuardCfg, guard_cfg(64, 298));
    rule_case("C2 lead 297", 1, AddrGuardCfg, guard_cfg(64, 297));
    rule_case("C2 lead 299", 0, AddrGuardCfg, guard_cfg(64, 299));
    rule_case("C2 lead 1", 1, AddrGuardCfg, guard_cfg(64, 1), AddrLasWin, window(2, 169), AddrTPump,
              dur(340, 0));
    rule_case("C2 lead 2", 1, AddrGuardCfg, guard_cfg(64, 2), AddrLasWin, window(2, 169), AddrTPump,
              dur(340, 0));
    rule_case("C2 lead 0", 0, AddrGuardCfg, guard_cfg(64, 0), AddrLasWin, window(2, 170), AddrTPump,
              dur(341, 0));

    rule_case("C3 dead 660", 1, AddrTDead, dur(660, 0));
    rule_case("C3 dead 661", 1, AddrTDead, dur(661, 0));
    rule_case("C3 dead 659.15", 0, AddrTDead, dur(659, 15));

    rule_case("C4 n_det 1", 1, AddrDetWin, window(1, 10));
    rule_case("C4 n_det 2", 1, AddrDetWin, window(2, 10));
    rule_case("C4 n_det 0", 0, AddrDetWin, window(0, 10));
    rule_case("C4 n_det 1000", 1, AddrDetWin, window(1000, 10), AddrTDetect, dur(169841, 0));
    rule_case("C4 n_det 999", 1, AddrDetWin, window(999, 10), AddrTDetect, dur(169841, 0));
    rule_case("C4 n_det 1001", 0, AddrDetWin, window(1001, 10), AddrTDetect, dur(170011, 0));
    rule_case("C4 det_delay 1", 1, AddrDetWin, window(2, 1));
    rule_case("C4 det_delay 2", 1, AddrDetWin, window(2, 2));
    rule_case("C4 det_delay 0", 0, AddrDetWin, window(2, 0));
    rule_case("C4 detect 181", 1, AddrTDetect, dur(181, 0));
    rule_case("C4 detect 182", 1, AddrTDetect, dur(182, 0));
    rule_case("C4 detect 180.15", 0, AddrTDetect, dur(180, 15));

    rule_case("C5 n_las 1000", 1, AddrLasWin, window(1000, 100), AddrTPump, dur(169931, 0));
    rule_case("C5 n_las 999", 1, AddrLasWin, window(999, 100), AddrTPump, dur(169931, 0));
    rule_case("C5 n_las 1001", 0, AddrLasWin, window(1001, 100), AddrTPump, dur(170101, 0));
    rule_case("C5 las_delay 1", 1, AddrLasWin, window(2, 1), AddrGuardCfg, guard_cfg(64, 169));
    rule_case("C5 las_delay 2", 1, AddrLasWin, window(2, 2), AddrGuardCfg, guard_cfg(64, 169));
    rule_case("C5 las_delay 0", 0, AddrLasWin, window(2, 0), AddrGuardCfg, guard_cfg(64, 170));
    rule_case("C5 pump 271", 1, AddrTPump, dur(271, 0));
    rule_case("C5 pump 272", 1, AddrTPump, dur(272, 0));
    rule_case("C5 pump 270.15", 0, AddrTPump, dur(270, 15));
    rule_case("C5 n_las 0 delay 0", 1, AddrLasWin, window(0, 0));

    rule_case("C6 las_delay 70", 1, AddrLasWin, window(2, 70));
    rule_case("C6 las_delay 71", 1, AddrLasWin, window(2, 71));
    rule_case("C6 las_delay 69", 0, AddrLasWin, window(2, 69));

    rule_case("C7 dark 159", 1, AddrTPump, dur(271, 0), AddrTDark, dur(159, 0));
    rule_case("C7 dark 160", 1, AddrTPump, dur(271, 0), AddrTDark, dur(160, 0));
    rule_case("C7 dark 158.15", 0, AddrTPump, dur(271, 0), AddrTDark, dur(158, 15));
    rule_case("C7 no laser dark 58", 1, AddrLasWin, window(0, 100), AddrTPump, dur(2, 0), AddrTDark,
              dur(58, 0));
    rule_case("C7 no laser dark 59", 1, AddrLasWin, window(0, 100), AddrTPump, dur(2, 0), AddrTDark,
              dur(59, 0));
    rule_case("C7 no laser dark 57", 0, AddrLasWin, window(0, 100), AddrTPump, dur(2, 0), AddrTDark,
              dur(57, 15));

    rule_case("C8 timeout 169", 1, AddrAdcConv, adc_conv(170, 169));
    rule_case("C8 timeout 168", 1, AddrAdcConv, adc_conv(170, 168));
    rule_case("C8 timeout 170", 0, AddrAdcConv, adc_conv(170, 170));

    // interval at the C9 limit for SCK_HALF 4, one conversion a window
    rule_case("C9 readout 154", 1, AddrAdcConv, adc_conv(154, 150), AddrAdcSpi, adc_spi(4, 3),
              AddrDetWin, window(1, 10), AddrLasWin, window(1, 100));
    rule_case("C9 readout 153", 1, AddrAdcConv, adc_conv(154, 150), AddrAdcSpi, adc_spi(4, 2),
              AddrDetWin, window(1, 10), AddrLasWin, window(1, 100));
    rule_case("C9 readout 155", 0, AddrAdcConv, adc_conv(154, 150), AddrAdcSpi, adc_spi(4, 4),
              AddrDetWin, window(1, 10), AddrLasWin, window(1, 100));
    rule_case("C9 sck_half 1", 1, AddrAdcSpi, adc_spi(1, 3));
    rule_case("C9 sck_half 2", 1, AddrAdcSpi, adc_spi(2, 3));
    rule_case("C9 sck_half 0", 0, AddrAdcSpi, adc_spi(0, 2));
    rule_case("C9 capture 2", 1, AddrAdcSpi, adc_spi(2, 2));
    rule_case("C9 capture 3", 1, AddrAdcSpi, adc_spi(2, 3));
    rule_case("C9 capture 1", 0, AddrAdcSpi, adc_spi(2, 1));
    rule_case("C9 capture 5", 1, AddrAdcSpi, adc_spi(2, 5));
    rule_case("C9 capture 4", 1, AddrAdcSpi, adc_spi(2, 4));
    rule_case("C9 capture 6", 0, AddrAdcSpi, adc_spi(2, 6));

    rule_case("C10 mod_half 1", 1, AddrLasMod, las_mod(1, 0, 0));
    rule_case("C10 mod_half 2", 1, AddrLasMod, las_mod(2, 0, 0));
    rule_case("C10 mod_half 0", 0, AddrLasMod, las_mod(0, 0, 0));
    rule_case("C10 blank 3", 1, AddrLasMod, las_mod(4, 0, 3));
    rule_case("C10 blank 2", 1, AddrLasMod, las_mod(4, 0, 2));
    rule_case("C10 blank 4", 0, AddrLasMod, las_mod(4, 0, 4));

    begin
      bit [11:0] gains[] = '{AddrKp, AddrKi, AddrKd, AddrLasGain};
      string names[] = '{"KP", "KI", "KD", "LAS_GAIN"};
      foreach (gains[g]) begin
        rule_case({"C11 ", names[g], " shift 18"}, 1, gains[g], gain(18, 12345));
        rule_case({"C11 ", names[g], " shift 19"}, 1, gains[g], gain(19, 12345));
        rule_case({"C11 ", names[g], " shift 17"}, 0, gains[g], gain(17, 12345));
      end
    end

    rule_case("C12 P 1", 1, AddrLiaCfg, lia_cfg(1, 1));
    rule_case("C12 P 2", 1, AddrLiaCfg, lia_cfg(2, 1));
    rule_case("C12 P 0", 0, AddrLiaCfg, lia_cfg(0, 1));
    rule_case("C12 P 64", 1, AddrLiaCfg, lia_cfg(64, 1));
    rule_case("C12 P 63", 1, AddrLiaCfg, lia_cfg(63, 1));
    rule_case("C12 P 65", 0, AddrLiaCfg, lia_cfg(65, 1));
    rule_case("C12 P_LAS 1", 1, AddrLiaCfg, lia_cfg(1, 1));
    rule_case("C12 P_LAS 2", 1, AddrLiaCfg, lia_cfg(1, 2));
    rule_case("C12 P_LAS 0", 0, AddrLiaCfg, lia_cfg(1, 0));
    rule_case("C12 P_LAS 64", 1, AddrLiaCfg, lia_cfg(1, 64));
    rule_case("C12 P_LAS 63", 1, AddrLiaCfg, lia_cfg(1, 63));
    rule_case("C12 P_LAS 65", 0, AddrLiaCfg, lia_cfg(1, 65));

    rule_case("C13 LOCK_CNT 1", 1, AddrCounts, counts(1, 4, 4));
    rule_case("C13 LOCK_CNT 2", 1, AddrCounts, counts(2, 4, 4));
    rule_case("C13 LOCK_CNT 0", 0, AddrCounts, counts(0, 4, 4));
    rule_case("C13 UNLOCK_CNT 1", 1, AddrCounts, counts(4, 1, 4));
    rule_case("C13 UNLOCK_CNT 2", 1, AddrCounts, counts(4, 2, 4));
    rule_case("C13 UNLOCK_CNT 0", 0, AddrCounts, counts(4, 0, 4));
    rule_case("C13 FAULT_CNT 1", 1, AddrCounts, counts(4, 4, 1));
    rule_case("C13 FAULT_CNT 2", 1, AddrCounts, counts(4, 4, 2));
    rule_case("C13 FAULT_CNT 0", 0, AddrCounts, counts(4, 4, 0));
    rule_case("C13 SPAN 1", 1, AddrSweepCfg, sweep_cfg(1, 1));
    rule_case("C13 SPAN 2", 1, AddrSweepCfg, sweep_cfg(2, 1));
    rule_case("C13 SPAN 0", 0, AddrSweepCfg, sweep_cfg(0, 1));
    rule_case("C13 DWELL 1", 1, AddrSweepCfg, sweep_cfg(1, 1));
    rule_case("C13 DWELL 2", 1, AddrSweepCfg, sweep_cfg(1, 2));
    rule_case("C13 DWELL 0", 0, AddrSweepCfg, sweep_cfg(1, 0));

    foreach (rule_cases[i]) run_rule_case(rule_cases[i]);
  endtask

  // commit against the pattern boundary
  task automatic test_commit_boundary();
    stage_t image = short_image();
    bit [31:0] status;
    longint low[3];
    longint high[3];
    longint check_latency;
    int offsets[] = '{-40, -1, 0, 1};

    watchdog_ticks = 1500000;
    apply_reset(5);
    image[AddrTGuard] = dur(400, 0);
    write_stage(image);
    commit_ok("boundary base");
    start_sequencer();

    // CHECK latency with the ALU idle, from polls at three phases of the 3-tick read spacing
    for (int parity = 0; parity < 3; parity++) begin
      longint access;
      while (!(seq.step == 1 && seq.phase == PhPump)) @(negedge clk);
      while (!(seq.step == 0 && seq.phase == PhGuard)) @(negedge clk);
      access = seq.cycle_start + 190;
      at_tick(access - 2);
      command(CmdCommit);
      if (last_access_tick != access)
        $fatal(1, "testbench: commit placed at %0d", last_access_tick);
      if (parity > 0) wait_ticks(longint'(parity));
      poll_first(AddrStatus, 5'(StArmed), access, 200, low[parity], high[parity]);
      if (low[parity] < 0) fail("ARMED never seen after a commit");
      seq.arm(seq.cfg, access + high[parity]);
      wait_not_pending(status);
    end
    check_latency = narrow(narrow_low(low), narrow_high(high), 0, 1 << 30);
    $display("commit to first ARMED tick: %0d ticks (polls gave %0d..%0d, %0d..%0d, %0d..%0d)",
             check_latency, low[0], high[0], low[1], high[1], low[2], high[2]);
    if (check_latency < 0) begin
      fail("CHECK latency is not fixed, so the boundary cases cannot be placed");
      return;
    end

    foreach (offsets[k]) begin
      longint last_tick;
      longint access;
      longint armed_tick;
      longint expected_apply;

      while (!(seq.step == 0 && seq.phase == PhPump)) @(negedge clk);
      #1;
      last_tick = seq.future_cycle_start(4) - 1;
      expected_apply = offsets[k] < 0 ? last_tick : seq.future_cycle_start(8) - 1;

      // new durations for this case
      image = stage;
      image[AddrTDark] = dur(200 + 3 * longint'(k), 5 + longint'(k));
      image[AddrTGuard] = dur(400, (seq.cfg.dur[PhGuard] + 1) % 16);
      write_stage(image);

      // the first tick with ARMED set is last_tick + offset + 1
      armed_tick = last_tick + longint'(offsets[k]) + 1;
      access = armed_tick - check_latency;
      at_tick(access - 2);
      command(CmdCommit);
      if (last_access_tick != access)
        $fatal(1, "testbench: commit placed at %0d", last_access_tick);
      seq.arm(decode(stage), armed_tick);

      // ARMED set in the last tick lasts that one tick, which a 3-tick poll can miss
      poll_first(AddrStatus, 5'(StArmed), access, 200, low[0], high[0]);
      if (offsets[k] == -1 && low[0] < 0)
        $display("boundary case -1: ARMED lasted too briefly for the poll, not checked");
      else if (!(low[0] <= check_latency && check_latency <= high[0]))
        fail($sformatf(
             "boundary case %0d: ARMED first seen %0d..%0d ticks after the commit, not %0d",
             offsets[k],
             low[0],
             high[0],
             check_latency
             ));
      while (seq.armed) @(negedge clk);
      $display(
          "boundary case %0d: CHECK done %0d ticks from the pattern's last tick, applied in tick %0d (last tick %0d)",
          offsets[k], offsets[k], seq.last_apply, last_tick);
      if (seq.last_apply != expected_apply)
        $fatal(1, "testbench: model applied at %0d", seq.last_apply);
      wait_ticks(4);
      rd(AddrStatus, status);
      if (status[StPending] || status[StArmed])
        fail($sformatf("boundary case %0d: PENDING or ARMED still set after the apply", offsets[k]
             ));
    end

    // a staging write in the last tick of a pattern, with no commit, changes nothing
    begin
      longint last_tick;
      longint target;
      bit [31:0] new_dark = dur(321, 7);
      while (!(seq.step == 1 && seq.phase == PhPump)) @(negedge clk);
      last_tick = seq.future_cycle_start(3) - 1;
      at_tick(last_tick - 2);
      wr(AddrTDark, new_dark);
      if (last_access_tick != last_tick)
        $fatal(1, "testbench: staging write at %0d", last_access_tick);
      target = seq.cycles + 6;
      while (seq.cycles < target) @(negedge clk);
      expect_reg(AddrTDark, new_dark, 32'hFFFF_FFFF, "staging after a write at the boundary");
    end
    stop_sequencer();
  endtask

  // edges over 2,000 cycles
  task automatic test_edges_2000();
    stage_t image = reset_image;
    longint cycles = 2000;
    void'($value$plusargs("CYCLES=%d", cycles));

    watchdog_ticks = 20100 * cycles + 100000;
    apply_reset(5);
    image[AddrTGuard]  = dur(300, 5);
    image[AddrTPump]   = dur(2000, 9);
    image[AddrTDark]   = dur(14000, 15);
    image[AddrTDetect] = dur(2500, 1);
    image[AddrTDead]   = dur(1199, 12);
    write_stage(image);
    commit_ok("edges");
    $display("cycle length %0d sixteenths", seq.cycle_length());
    run_cycles(cycles);
    if (edges_checked != 4 * cycles)
      fail($sformatf("%0d light edges expected, %0d checked", 4 * cycles, edges_checked));
    if (windows_checked != cycles)
      fail($sformatf("%0d windows expected, %0d checked", cycles, windows_checked));
    $display("METRIC edges_checked=%0d edge_mismatches=%0d", edges_checked, edge_mismatches);
    $display("METRIC windows_checked=%0d window_mismatches=%0d cnv_mismatches=%0d",
             windows_checked, window_mismatches, cnv_mismatches);
  endtask

  // random configurations applied while the sequencer runs
  function automatic longint pick(longint low, longint high);
    return low + longint'($urandom_range(32'(high - low)));
  endfunction

  function automatic stage_t random_image();
    stage_t image;
    longint n_las;
    longint las_delay;
    longint n_det;
    longint det_delay;
    do begin
      image = short_image();
      n_las = pick(0, 3);
      las_delay = pick(70, 200);
      n_det = pick(1, 4);
      det_delay = pick(1, 50);
      image[AddrLasWin] = window(int'(n_las), int'(las_delay));
      image[AddrDetWin] = window(int'(n_det), int'(det_delay));
      image[AddrTGuard] = dur(pick(224, 400), pick(0, 15));
      image[AddrTPump] =
          dur(las_delay + (n_las > 0 ? n_las - 1 : 0) * 170 + pick(1, 300), pick(0, 15));
      image[AddrTDark] = dur(pick(2, 3000), pick(0, 15));
      image[AddrTDetect] = dur(det_delay + (n_det - 1) * 170 + pick(1, 300), pick(0, 15));
      image[AddrTDead] = dur(pick(660, 1200), pick(0, 15));
    end while (rule_failures(
        image
    ) != 0);
    return image;
  endfunction

  task automatic test_edges_rand();
    longint low[3];
    longint high[3];
    longint access;
    longint target;
    int configs = 40;
    void'($value$plusargs("CONFIGS=%d", configs));

    watchdog_ticks = 100000 * longint'(configs) + 100000;
    apply_reset(5);
    write_stage(random_image());
    commit_ok("first random");
    start_sequencer();

    for (int n = 0; n < configs; n++) begin
      while (!(seq.step == 0 && seq.phase == PhPump)) @(negedge clk);
      write_stage(random_image());
      wait_ticks(pick(0, 300));
      command(CmdCommit);
      access = last_access_tick;

      // early in the pattern, so ARMED is set long before its last tick
      poll_first(AddrStatus, 5'(StArmed), access, 200, low[0], high[0]);
      if (low[0] < 0) fail("ARMED never seen after a commit");
      seq.arm(decode(stage), access + high[0]);
      while (seq.armed) @(negedge clk);
      target = seq.cycles + pick(1, 8);
      while (seq.cycles < target) @(negedge clk);
      $display("random configuration %0d applied in tick %0d, cycle %0d sixteenths", n,
               seq.last_apply, seq.cycle_length());
    end
    stop_sequencer();
    $display("METRIC edges_checked=%0d edge_mismatches=%0d", edges_checked, edge_mismatches);
  endtask

  // 1PPS over 2,000 compressed seconds with a moving y
  task automatic test_pps_2000();
    stage_t image = reset_image;
    bit [31:0] lo;
    bit [31:0] hi;
    longint seconds = 2000;
    longint tps = 4999;
    void'($value$plusargs("SECONDS=%d", seconds));

    watchdog_ticks = tps * (seconds + 10) + 100000;
    apply_reset(5);
    wr(AddrTps, 32'(tps));
    wr(AddrPpsWidth, 100);
    image[AddrTGuard] = dur(300, 5);
    image[AddrTPump] = dur(2000, 9);
    image[AddrTDark] = dur(14000, 15);
    image[AddrTDetect] = dur(2500, 1);
    image[AddrTDead] = dur(1199, 12);
    image[AddrKp] = gain(18, 1 << 20);
    image[AddrKi] = gain(18, 1 << 23);
    image[AddrLockThr] = 0;
    image[AddrUnlockThr] = 32'hFFFF_FFFF;
    write_stage(image);
    commit_ok("pps");
    servo_amplitude = 60000;
    servo_drive = 1;
    start_sequencer();
    command(CmdGo);

    while (tod.wraps < seconds) begin
      @(negedge clk);
      if (syn_out_load === 1'b1) begin
        bit [47:0] word = syn_out_word;
        wait_ticks(20);
        rd(AddrYLo, lo);
        rd(AddrYHi, hi);
        if (lo !== word[31:0] || hi !== {32{word[32]}})
          report("y_read", $sformatf("Y_HI/Y_LO 0x%08h_%08h, output word 0x%012h", hi, lo, word));
      end
    end
    stop_sequencer();
    servo_drive = 0;
    $display("y took %0d values over %0d output words", y_changes + 1, y_words_seen);
    if (y_changes < 1 || y_changes < y_words_seen / 8)
      fail($sformatf(
           "y changed %0d times in %0d words, the run does not move the servo",
           y_changes,
           y_words_seen
           ));
    $display("METRIC pps_checked=%0d pps_mismatches=%0d", pps_checked, pps_mismatches);
    $display("1PPS edges by fine code: %p", pps_fine_seen);
  endtask

  // time-of-day helpers
  // tick in which the count shows goal, with y at zero
  function automatic longint tick_with_tod_ticks(longint goal);
    longint now = now_tick();
    longint distance = goal - tod.ticks;
    if (clk !== 1'b0) $fatal(1, "testbench: tick_with_tod_ticks called between edges");
    if (distance < 12) distance += tod.tps;
    return now + distance;
  endfunction

  task automatic align_tod(longint goal, longint lead);
    @(negedge clk);
    #1;
    at_tick(tick_with_tod_ticks(goal) - lead);
  endtask

  task automatic tod_read();
    /* verilator lint_off UNUSEDSIGNAL */
    // the bus monitor checks both reads against the model
    bit [31:0] data;
    /* verilator lint_on UNUSEDSIGNAL */
    rd(AddrTodTicks, data);
    rd(AddrTodSec, data);
  endtask

  // phase steps, seconds load, slew and the snapshot
  task automatic test_tod_ops();
    stage_t image = short_image();
    bit [31:0] status;
    bit [31:0] sec_before;
    bit [31:0] sec_after;
    bit [31:0] data;
    longint tps = 50000;
    longint wraps;

    watchdog_ticks = 4000000;
    apply_reset(5);
    wr(AddrTps, 32'(tps));
    wr(AddrPpsWidth, 50);
    write_stage(image);
    commit_ok("tod");
    start_sequencer();
    tod_read();

    // steps inside a second
    $display("tick %0d: %s", now_tick(), "steps inside a second");
    align_tod(10000, 0);
    wr(AddrStepTicks, 1234);
    wr(AddrStepFine, 5);
    command(CmdTodStep);
    tod_read();
    wr(AddrStepTicks, -1234);
    wr(AddrStepFine, 3);
    command(CmdTodStep);
    tod_read();

    // forward over a boundary: that second gets no 1PPS
    $display("tick %0d: %s", now_tick(), "forward over a boundary: that second gets no 1PPS");
    wr(AddrStepTicks, 1000);
    wr(AddrStepFine, 0);
    wraps = tod.wraps;
    align_tod(tps - 300, 2);
    command(CmdTodStep);
    tod_read();
    wait_ticks(800);
    if (tod.wraps != wraps) fail("testbench: the model emitted a 1PPS for a jumped boundary");

    // backward over a boundary: it recurs and emits again
    $display("tick %0d: %s", now_tick(), "backward over a boundary: it recurs and emits again");
    wr(AddrStepTicks, -1000);
    align_tod(200, 2);
    wraps = tod.wraps;
    command(CmdTodStep);
    tod_read();
    wait_ticks(1000);
    if (tod.wraps != wraps + 1) fail("testbench: the model did not repeat the boundary");

    // step in the update that wraps
    $display("tick %0d: %s", now_tick(), "step in the update that wraps");
    wr(AddrStepTicks, 100);
    align_tod(tps - 2, 2);
    command(CmdTodStep);
    $display("tick %0d: TOD_STEP in the wrapping update, no 1PPS expected", last_access_tick);
    tod_read();
    if (tod.step_wraps == 0) fail("testbench: the step did not fall in a wrapping update");

    // seconds load, alone and in the wrapping update
    $display("tick %0d: %s", now_tick(), "seconds load, alone and in the wrapping update");
    wr(AddrTodSec, 32'h1234_5678);
    tod_read();
    align_tod(tps - 1, 2);
    wr(AddrTodSec, 32'h00AB_CDEF);
    tod_read();
    expect_reg(AddrTodSec, 32'h00AB_CDEF, 32'hFFFF_FFFF, "TOD_SEC written in the wrapping update");

    // snapshot taken before the carry, read after it
    $display("tick %0d: %s", now_tick(), "snapshot taken before the carry, read after it");
    align_tod(tps - 1, 2);
    rd(AddrTodTicks, data);
    if (data != 32'(tps - 1))
      fail($sformatf("TOD_TICKS 0x%08h where the model has the last tick", data));
    rd(AddrTodSec, sec_before);
    tod_read();
    rd(AddrTodSec, sec_after);
    if (sec_after != sec_before + 1)
      fail($sformatf("snapshots across the carry: 0x%08h then 0x%08h", sec_before, sec_after));

    // slew limit
    $display("tick %0d: %s", now_tick(), "slew limit");
    wr(AddrSlewRate, 32'(SlewMax));
    wr_refused(AddrSlewRate, 32'(SlewMax + 1));
    expect_reg(AddrSlewRate, 32'(SlewMax), 32'hFFFF_FFFF, "SLEW_RATE after a refused write");
    wr(AddrSlewRate, 32'(-SlewMax));
    wr_refused(AddrSlewRate, 32'(-SlewMax - 1));
    expect_reg(AddrSlewRate, 32'(-SlewMax), 32'hFFFF_FFFF, "SLEW_RATE after a refused write");

    // slew that runs its length
    $display("tick %0d: %s", now_tick(), "slew that runs its length");
    wr(AddrSlewRate, 32'(SlewMax));
    wr(AddrSlewTicks, 1200000);
    command(CmdSlewStart);
    wait_ticks(20000);
    rd(AddrStatus, status);
    if (!status[StSlewActive] || !tod.slew_active) fail("slew not active after its load");

    // a second start while running restarts at the next load with the new rate and length
    wait_ticks(600000);
    wr(AddrSlewRate, 32'(SlewMax / 2));
    wr(AddrSlewTicks, 900000);
    command(CmdSlewStart);
    while (tod.slew_active || tod.slew_armed) @(negedge clk);
    wait_ticks(10);
    rd(AddrStatus, status);
    if (status[StSlewActive]) fail("SLEW_ACTIVE still set after the slew length");
    tod_read();

    // slew stopped by command
    $display("tick %0d: %s", now_tick(), "slew stopped by command");
    wr(AddrSlewRate, 32'(-SlewMax));
    wr(AddrSlewTicks, 2000000);
    command(CmdSlewStart);
    wait_ticks(900000);
    command(CmdSlewStop);
    wait_ticks(10);
    rd(AddrStatus, status);
    if (status[StSlewActive]) fail("SLEW_ACTIVE still set after SLEW_STOP");
    wait_ticks(2 * tps);
    tod_read();
    stop_sequencer();
    $display("METRIC pps_checked=%0d pps_mismatches=%0d", pps_checked, pps_mismatches);
  endtask

  // interrupts
  task automatic expect_irq(bit [4:0] bit_index, string name);
    bit [31:0] raw;
    bit [31:0] en;
    bit [31:0] status;
    rd(AddrIrqRaw, raw);
    rd(AddrIrqEn, en);
    rd(AddrIrqStatus, status);
    if (!raw[bit_index]) fail($sformatf("%s: IRQ_RAW bit %0d not set", name, bit_index));
    if (status !== (raw & en))
      fail($sformatf("%s: IRQ_STATUS 0x%08h, RAW 0x%08h EN 0x%08h", name, status, raw, en));
    wait_ticks(3);
    if (irq !== |(raw & en))
      fail($sformatf("%s: irq_o %0b with RAW 0x%08h EN 0x%08h", name, irq, raw, en));

    // masked, then enabled again
    wr(AddrIrqEn, en & ~(32'h1 << bit_index));
    wait_ticks(3);
    rd(AddrIrqRaw, raw);
    if (irq !== |(raw & en & ~(32'h1 << bit_index)))
      fail($sformatf("%s: irq_o %0b with the source masked", name, irq));
    wr(AddrIrqEn, en);

    wr(AddrIrqRaw, 32'h1 << bit_index);
    rd(AddrIrqRaw, raw);
    if (raw[bit_index]) fail($sformatf("%s: write-one-to-clear left the bit set", name));
    wait_ticks(3);
    if (irq !== |(raw & en)) fail($sformatf("%s: irq_o %0b after the clear", name, irq));
  endtask

  task automatic wait_mode(int mode, int patterns, string what);
    /* verilator lint_off UNUSEDSIGNAL */
    // only the mode field is of interest here
    bit [31:0] status;
    /* verilator lint_on UNUSEDSIGNAL */
    longint limit = seq.patterns + longint'(patterns);
    do begin
      wait_ticks(200);
      rd(AddrStatus, status);
    end while (status[5:3] != 3'(mode) && seq.patterns < limit);
    if (status[5:3] != 3'(mode))
      fail($sformatf("%s: mode %0d, expected %0d", what, status[5:3], mode));
  endtask

  task automatic test_irq_all();
    stage_t image = short_image();
    bit accepted;
    bit [31:0] raw;
    bit [31:0] faults;
    longint low[3];
    longint high[3];
    longint event_offset;

    watchdog_ticks = 1500000;
    apply_reset(5);
    wr(AddrIrqEn, 32'h3F);

    // CFG_ERR from a bad commit
    image[AddrTDead] = dur(10, 0);
    write_stage(image);
    commit_stopped("irq bad", accepted);
    if (accepted) fail("a commit with T_DEAD at 10 ticks was accepted");
    command(CmdCommit);
    wait_ticks(300);
    expect_irq(IrqCfgErrBit, "CFG_ERR");

    // tick in which CFG_ERR fires, from polls at three phases
    for (int parity = 0; parity < 3; parity++) begin
      longint access;
      command(CmdCommit);
      access = last_access_tick;
      if (parity > 0) wait_ticks(longint'(parity));
      poll_first(AddrIrqRaw, IrqCfgErrBit, access, 200, low[parity], high[parity]);
      wr(AddrIrqRaw, 32'h1 << IrqCfgErrBit);
      wait_ticks(200);
    end
    event_offset = narrow(narrow_low(low), narrow_high(high), 0, 1 << 30) - 1;
    $display("CFG_ERR shows %0d ticks after the commit", event_offset + 1);
    if (event_offset < 0) fail("CFG_ERR timing is not fixed, the same-tick clear cannot be placed");
    else begin
      longint access;
      // clear in the tick the source fires: the bit stays set
      command(CmdCommit);
      access = last_access_tick;
      at_tick(access + event_offset - 2);
      wr(AddrIrqRaw, 32'h1 << IrqCfgErrBit);
      if (last_access_tick != access + event_offset) $fatal(1, "testbench: clear misplaced");
      rd(AddrIrqRaw, raw);
      if (!raw[IrqCfgErrBit]) fail("CFG_ERR cleared by a write in the tick it fired");
      wr(AddrIrqRaw, 32'h1 << IrqCfgErrBit);
      wait_ticks(200);

      // one tick later the clear wins
      command(CmdCommit);
      access = last_access_tick;
      at_tick(access + event_offset - 1);
      wr(AddrIrqRaw, 32'h1 << IrqCfgErrBit);
      rd(AddrIrqRaw, raw);
      if (raw[IrqCfgErrBit]) fail("CFG_ERR not cleared by a write in the tick after it fired");
    end

    // ADC_FAULT from one dropped conversion
    image = short_image();
    image[AddrLockThr] = 0;
    image[AddrUnlockThr] = 10;
    image[AddrCounts] = counts(1, 1, 1);
    write_stage(image);
    commit_ok("irq good");
    start_sequencer();
    @(posedge adc_cnv);
    wait_ticks(2);
    adc_drop = 1'b1;
    @(posedge adc_cnv);
    wait_ticks(2);
    adc_drop = 1'b0;
    wait_ticks(400);
    rd(AddrFaults, faults);
    if (faults[15:0] != 1) fail($sformatf("FAULTS 0x%08h after one missing conversion", faults));
    expect_irq(IrqAdcFaultBit, "ADC_FAULT");

    // LOCK with a zero error
    command(CmdGo);
    wait_mode(2, 12, "LOCK");
    expect_irq(IrqLockBit, "LOCK");

    // UNLOCK with a large error
    servo_amplitude = 1000;
    servo_drive = 1;
    wait_mode(1, 12, "UNLOCK");
    expect_irq(IrqUnlockBit, "UNLOCK");
    servo_drive = 0;
    adc_code = DefaultCode;

    // HOLDOVER by command
    command(CmdHold);
    wait_mode(3, 4, "HOLDOVER");
    expect_irq(IrqHoldoverBit, "HOLDOVER");
    stop_sequencer();
    $display(
        "SEQ_FAULT not provoked: a late WORD cannot occur in a configuration that passed CHECK");
  endtask

  // reset in mid-traffic and the first access after it
  task automatic reset_with_access(bit write, bit [11:0] addr, bit [31:0] data,
                                   bit [31:0] expected);
    longint release_at;
    seq_check = 0;
    tod_check = 0;
    seq.halt();
    adc.checks_on = 1'b0;
    #300;
    rst_n = 1'b0;
    apb.idle();
    release_tick = -1;
    wait_ticks(6);
    rst_n = 1'b1;
    release_at = now_tick() + 2;
    release_tick = release_at;

    // setup in the last tick of the internal reset, access in the first tick after it
    @(posedge clk);
    apb.psel <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite <= write;
    apb.paddr <= addr;
    apb.pwdata <= data;
    apb.pstrb <= 4'hF;
    @(posedge clk);
    apb.penable <= 1'b1;
    @(negedge clk);
    if (now_tick() != release_at) $fatal(1, "testbench: access in tick %0d", now_tick());
    if (apb.pready !== 1'b1 || apb.pslverr !== 1'b0 || (!write && apb.prdata !== expected))
      fail($sformatf(
           "first access after reset: pready %0b pslverr %0b prdata 0x%08h",
           apb.pready,
           apb.pslverr,
           apb.prdata
           ));
    @(posedge clk);
    apb.idle();
  endtask

  task automatic settle_adc_model();
    // the converter model keeps a result from before the reset, so it is dropped by hand
    wait_ticks(300);
    adc.result_ready = 1'b0;
    adc.reading = 1'b0;
    adc.checks_on = 1'b1;
  endtask

  task automatic test_reset_mid();
    stage_t image = short_image();

    watchdog_ticks = 300000;
    apply_reset(5);
    write_stage(image);
    commit_ok("reset");
    start_sequencer();

    // reset during a readout with a write in its access phase
    while (!(seq.phase == PhDetect)) @(negedge clk);
    @(posedge adc_sck);
    @(posedge clk);
    apb.psel <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite <= 1'b1;
    apb.paddr <= AddrIrqEn;
    apb.pwdata <= 32'h3F;
    apb.pstrb <= 4'hF;
    @(posedge clk);
    apb.penable <= 1'b1;
    reset_with_access(1'b0, AddrId, 32'h0, 32'h4B46_4C01);
    stage   = reset_image;
    seq.cfg = decode(stage);
    check_reset_values();
    settle_adc_model();

    // again, with a write as the first access
    reset_with_access(1'b1, AddrIrqEn, 32'h15, 32'h0);
    expect_reg(AddrIrqEn, 32'h15, 32'hFFFF_FFFF, "IRQ_EN written in the first tick after reset");
    wr(AddrIrqEn, 32'h0);
    settle_adc_model();

    // normal run afterwards
    write_stage(image);
    commit_ok("after reset");
    run_cycles(2);
    tod_read();
  endtask

  // random start state, then reset
  task automatic test_rand_init();
    stage_t image = short_image();

    watchdog_ticks = 300000;
    adc.checks_on  = 1'b0;
    wait_ticks(20);
    apply_reset(5);
    stage   = reset_image;
    seq.cfg = decode(stage);
    check_reset_values();
    settle_adc_model();
    write_stage(image);
    commit_ok("rand_init");
    run_cycles(2);
    tod_read();
  endtask

  // mode commands in and next to a boundary tick
  function automatic string mode_name(int mode);
    case (mode)
      0: return "IDLE";
      1: return "ACQUIRE";
      2: return "LOCKED";
      3: return "HOLDOVER";
      4: return "SWEEP";
      default: return "undefined";
    endcase
  endfunction

  function automatic string tick_name(int offset);
    return offset == 0 ? "L" : $sformatf("L - %0d", -offset);
  endfunction

  task automatic test_mode_cmd_boundary();
    int stopped_cmd[] = '{CmdGo, CmdHold, CmdGo, CmdSweep, CmdStop};
    int stopped_mode[] = '{1, 3, 1, 4, 0};
    string stopped_name[] = '{"GO", "HOLD", "GO", "SWEEP", "STOP"};
    int offsets[] = '{-2, -1, 0};
    bit [31:0] status;

    watchdog_ticks = 4000000;
    apply_reset(5);

    // stopped: each command shows in a read two ticks after its access phase
    foreach (stopped_cmd[k]) begin
      longint access;
      write_then_read(AddrCmd, 32'h1 << stopped_cmd[k], AddrStatus, status);
      access = last_access_tick - 2;
      $display("tick %0d: stopped, %s, STATUS 0x%08h in tick %0d", access, stopped_name[k],
               status, last_access_tick);
      if (status[5:3] != 3'(stopped_mode[k]))
        fail($sformatf(
             "stopped, %s with its access phase in tick %0d: STATUS 0x%08h in tick %0d, MODE %s expected",
             stopped_name[k], access, status, last_access_tick, mode_name(stopped_mode[k])));
      wait_ticks(10);
    end

    // running at the reset timing, HOLD from LOCKED next to the pattern's last tick
    start_sequencer();
    command(CmdGo);
    wait_mode(2, 12, "lock before the boundary cases");
    foreach (offsets[k]) begin
      longint last_tick;
      longint next_last_tick;
      longint access;
      int expected;

      while (!(seq.step == 0 && seq.phase == PhPump)) @(negedge clk);
      #1;
      last_tick = seq.future_cycle_start(4) - 1;
      next_last_tick = seq.future_cycle_start(8) - 1;
      rd(AddrStatus, status);
      if (status[5:3] != 3'd2)
        fail($sformatf("STATUS 0x%08h before the case at %s, not LOCKED", status,
             tick_name(offsets[k])));

      access = last_tick + longint'(offsets[k]);
      at_tick(access - 2);
      command(CmdHold);
      if (last_access_tick != access) $fatal(1, "testbench: HOLD placed at %0d", last_access_tick);

      at_tick(last_tick + 38);
      rd(AddrStatus, status);
      expected = offsets[k] < 0 ? 3 : 2;
      $display("tick %0d: HOLD at %s (L = %0d), STATUS 0x%08h at L + 40", access,
               tick_name(offsets[k]), last_tick, status);
      if (status[5:3] != 3'(expected))
        fail($sformatf(
             "HOLD in LOCKED with its access phase in tick %0d (%s, L the pattern's last tick %0d): STATUS 0x%08h at L + 40, MODE %s expected",
             access, tick_name(offsets[k]), last_tick, status, mode_name(expected)));
      if (offsets[k] == 0) begin
        at_tick(next_last_tick + 38);
        rd(AddrStatus, status);
        if (status[5:3] != 3'd3)
          fail($sformatf(
               "HOLD in LOCKED with its access phase in the pattern's last tick %0d: STATUS 0x%08h 40 ticks after the next pattern's last tick %0d, MODE HOLDOVER expected",
               access, status, next_last_tick));
      end

      // back to LOCKED once the hold has been taken
      wait_mode(3, 3, $sformatf("HOLD at %s, taken at a later boundary", tick_name(offsets[k])));
      command(CmdGo);
      wait_mode(2, 12, "lock again after HOLDOVER");
    end
    stop_sequencer();
  endtask

  // slew rate latched at SLEW_START
  task automatic expect_slew_active(bit expected, string what);
    bit [31:0] status;
    rd(AddrStatus, status);
    if (status[StSlewActive] != expected)
      fail($sformatf("%s: STATUS 0x%08h in tick %0d, SLEW_ACTIVE %0b expected", what, status,
           last_access_tick, expected));
  endtask

  // SLEW_ACTIVE 20 ticks after the slew starts and 50 ticks after it ends
  task automatic check_slew_span(longint started, longint ended);
    at_tick(started + 20);
    tod_read();
    expect_slew_active(1, tod_stimulus);
    at_tick(ended + 50);
    tod_read();
    expect_slew_active(0, {tod_stimulus, ", after the slew length"});
    stop_sequencer();
  endtask

  task automatic test_slew_rate_latch();
    longint load_tick;
    longint boundary;
    longint cycle;

    watchdog_ticks = 1000000;

    // rate and command before the run, register left alone
    apply_reset(5);
    tod_stimulus = "SLEW_RATE -2^28 and SLEW_START before ENABLE";
    $display("tick %0d: %s", now_tick(), tod_stimulus);
    wr(AddrTps, 1000000);
    wr(AddrSlewRate, 32'(-SlewMax));
    wr(AddrSlewTicks, 3000);
    command(CmdSlewStart);
    start_sequencer();
    load_tick = seq.cycle_start + LoadOffset;
    at_tick(load_tick - 20);
    tod_read();
    check_slew_span(load_tick, load_tick + 3000);

    // rate +1 at the command, register rewritten after the first load
    apply_reset(5);
    tod_stimulus = "SLEW_RATE +1 at SLEW_START, written -2^28 after the first load";
    $display("tick %0d: %s", now_tick(), tod_stimulus);
    wr(AddrTps, 1000000);
    wr(AddrSlewRate, 1);
    wr(AddrSlewTicks, 100000);
    command(CmdSlewStart);
    start_sequencer();
    load_tick = seq.cycle_start + LoadOffset;
    cycle = seq.future_cycle_start(1) - seq.cycle_start;
    at_tick(load_tick + 3);
    wr(AddrSlewRate, 32'hF000_0000);
    check_slew_span(load_tick + cycle, load_tick + 100000);

    // rate and command between a boundary and its load, command 10 ticks ahead of the load
    apply_reset(5);
    tod_stimulus = "SLEW_RATE -2^28 and SLEW_START between boundary and load, +2^28 before";
    $display("tick %0d: %s", now_tick(), tod_stimulus);
    wr(AddrTps, 1000000);
    wr(AddrSlewRate, 32'(SlewMax));
    wr(AddrSlewTicks, 3000);
    start_sequencer();
    boundary = seq.future_cycle_start(1);
    load_tick = boundary + LoadOffset;
    at_tick(boundary + 100 - 2);
    wr(AddrSlewRate, 32'(-SlewMax));
    at_tick(load_tick - 10 - 2);
    command(CmdSlewStart);
    if (last_access_tick != load_tick - 10)
      $fatal(1, "testbench: SLEW_START placed at %0d", last_access_tick);
    check_slew_span(load_tick, load_tick + 3000);

    // command after a load starts at the next one, with the rate of the command
    apply_reset(5);
    tod_stimulus = "SLEW_RATE -2^28 and SLEW_START after a load, +2^28 after the command";
    $display("tick %0d: %s", now_tick(), tod_stimulus);
    wr(AddrTps, 1000000);
    start_sequencer();
    boundary = seq.future_cycle_start(1);
    cycle = seq.future_cycle_start(2) - boundary;
    load_tick = boundary + LoadOffset;
    at_tick(load_tick + 10 - 2);
    wr(AddrSlewRate, 32'(-SlewMax));
    wr(AddrSlewTicks, 3000);
    command(CmdSlewStart);
    wr(AddrSlewRate, 32'(SlewMax));
    load_tick += cycle;
    at_tick(load_tick - 20);
    tod_read();
    check_slew_span(load_tick, load_tick + 3000);
    tod_stimulus = "";
  endtask

  // wait for the model's next 1PPS and return in the tick after the wrapping update
  task automatic wait_wrap(longint limit, output bit seen);
    longint wraps = tod.wraps;
    longint last = now_tick() + limit;
    seen = 0;
    while (now_tick() < last) begin
      @(negedge clk);
      #1;
      if (tod.wraps != wraps) begin
        seen = 1;
        return;
      end
    end
  endtask

  // pps_fine_o when TPS is written below the count
  task automatic test_pps_fine_wrap();
    longint distances[] = '{300, 301, 450, 451, 2, 3};
    bit seen;

    watchdog_ticks = 200000;
    apply_reset(5);
    wr(AddrPpsWidth, 20);
    foreach (distances[k]) begin
      longint count;
      longint tps;
      wr(AddrTps, 100000);
      while (tod.ticks < 2000) @(negedge clk);
      #1;

      // the count shown in the access tick, two ticks from now
      count = tod.ticks + 2;
      tps = count - distances[k];
      tod_stimulus = $sformatf("TPS written %0d with the count at %0d", tps, count);
      wr(AddrTps, 32'(tps));
      wait_wrap(20, seen);
      if (!seen) begin
        fail($sformatf("%s: the model saw no wrap", tod_stimulus));
        continue;
      end
      if (tod.pps_fine != 0 || tod.ticks < 1)
        $fatal(1, "testbench: the wrap left %0d ticks, fine %0d", tod.ticks, tod.pps_fine);
      $display("tick %0d: %s, wrapped to %0d, pps_o %0b pps_fine_o %0d", now_tick(), tod_stimulus,
               tod.ticks, pps, pps_fine);
      if (pps !== 1'b1 || pps_fine !== 4'd0)
        fail($sformatf("%s: the wrap left %0d ticks, pps_o %0b pps_fine_o %0d in the rising tick, 1 and 0 expected",
             tod_stimulus, tod.ticks, pps, pps_fine));
      wait_ticks(40);
    end
    tod_stimulus = "";
  endtask

  // TOD_SEC written next to a wrapping update, lead ticks ahead of it
  typedef struct {
    longint    lead;
    bit [31:0] data;
    bit [3:0]  strb;
  } sec_case_t;

  task automatic test_tod_sec_write();
    sec_case_t cases[] = '{
        '{1, 32'h0000_9000, 4'hF},
        '{1, 32'h0000_7000, 4'h0},
        '{0, 32'h0000_6000, 4'h0},
        '{0, 32'h0000_A000, 4'hF},
        '{1, 32'h0000_5500, 4'h2}
    };
    longint tps = 3000;
    bit [31:0] data;

    watchdog_ticks = 200000;
    apply_reset(5);
    wr(AddrTps, 32'(tps));
    wr(AddrPpsWidth, 20);
    foreach (cases[k]) begin
      longint access;
      bit [31:0] sec_before;
      bit [31:0] expected;

      // access phase in w - lead, with the wrap at the end of tick w
      align_tod(tps - 1 - cases[k].lead, 2);
      access = now_tick() + 2;
      sec_before = 32'(tod.sec);
      if (cases[k].lead == 0 && cases[k].strb == 4'hF) expected = cases[k].data;
      else expected = merge_lanes(sec_before, cases[k].data, cases[k].strb) + 1;
      tod_stimulus = $sformatf("TOD_SEC written 0x%08h with PSTRB %04b in tick %0d, w - %0d",
                               cases[k].data, cases[k].strb, access, cases[k].lead);
      wr(AddrTodSec, cases[k].data, cases[k].strb);
      if (last_access_tick != access) $fatal(1, "testbench: TOD_SEC written at %0d", last_access_tick);
      wait_ticks(4);
      rd(AddrTodTicks, data);
      rd(AddrTodSec, data);
      $display("tick %0d: %s, seconds 0x%08h before, TOD_SEC 0x%08h", access, tod_stimulus,
               sec_before, data);
      if (data !== expected)
        fail($sformatf("%s, seconds 0x%08h before: TOD_SEC 0x%08h, expected 0x%08h", tod_stimulus,
             sec_before, data, expected));
    end
    tod_stimulus = "";
  endtask

  // ticks with pps_o high, from this one on
  task automatic count_pps_high(longint ticks, output longint high);
    high = pps === 1'b1 ? 1 : 0;
    for (longint n = 1; n < ticks; n++) begin
      @(negedge clk);
      #1;
      if (pps === 1'b1) high++;
    end
  endtask

  // PPS_WIDTH written 0 during a pulse
  task automatic test_pps_width_zero();
    longint tps = 500;
    longint high;
    bit seen;

    watchdog_ticks = 200000;
    apply_reset(5);
    wr(AddrTps, 32'(tps));
    wr(AddrPpsWidth, 700);
    repeat (3) wait_wrap(2 * tps, seen);
    if (pps !== 1'b1) fail("PPS_WIDTH 700 at TPS 500: pps_o is not held high");

    // a restart of width 0
    align_tod(tps / 2, 2);
    tod_stimulus = "PPS_WIDTH written 0 while pps_o is high";
    wr(AddrPpsWidth, 0);
    wait_wrap(2 * tps, seen);
    $display("tick %0d: %s, pps_o %0b in the tick after the wrap", now_tick(), tod_stimulus, pps);
    if (!seen || pps !== 1'b0)
      fail($sformatf("%s: pps_o %0b in the tick after the next wrap, 0 expected", tod_stimulus, pps));
    wait_ticks(1);
    count_pps_high(3 * tps, high);
    if (high != 0)
      fail($sformatf("%s: pps_o high in %0d ticks of the next three seconds, 0 expected",
           tod_stimulus, high));

    // width 0 from a low pps_o, then a normal pulse
    tod_stimulus = "PPS_WIDTH 50 after a width of 0";
    align_tod(tps / 2, 2);
    wr(AddrPpsWidth, 50);
    wait_wrap(2 * tps, seen);
    count_pps_high(tps, high);
    if (high != 50)
      fail($sformatf("%s: pps_o high for %0d ticks, 50 expected", tod_stimulus, high));
    align_tod(tps / 2, 2);
    tod_stimulus = "PPS_WIDTH written 0 while pps_o is low";
    wr(AddrPpsWidth, 0);
    count_pps_high(3 * tps, high);
    if (high != 0)
      fail($sformatf("%s: pps_o high in %0d ticks of the next three seconds, 0 expected",
           tod_stimulus, high));
    tod_stimulus = "";
  endtask

  // WORD_SAT when the clamp of nominal + y acts
  task automatic run_word_sat(bit high, longint delta);
    stage_t image = short_image();
    longint nominal = high ? WordMax - (64'd1 << 16) : (64'd1 << 16);
    int loads = 0;
    int inner_clamps = 0;
    int flag_errors = 0;
    string first_error;
    bit [31:0] status;

    apply_reset(5);
    stage = reset_image;
    seq.cfg = decode(stage);
    image[AddrNominalLo] = nominal[31:0];
    image[AddrNominalHi] = 32'(nominal[47:32]);
    image[AddrDelta] = 32'(delta);
    image[AddrKp] = gain(18, 1 << 20);
    image[AddrKi] = gain(18, 1 << 20);
    image[AddrLockThr] = 0;
    write_stage(image);
    commit_ok("word saturation");

    // y runs up with a high nominal and down with a low one
    servo_amplitude = high ? 1000 : -1000;
    servo_drive = 1;
    start_sequencer();
    command(CmdGo);
    while (loads < 32) begin
      longint y;
      longint x;
      int step;
      int_word_t expected;
      bit [47:0] word;

      @(negedge clk);
      #1;
      if (syn_int_load !== 1'b1) continue;
      loads++;
      word = syn_int_word;
      y = sext48(syn_out_word);
      step = seq.step;
      x = (step == 0 || step == 3) ? delta : -delta;
      expected = interrogation_word(nominal, y, x);
      if (nominal + y < 0 || nominal + y > WordMax) inner_clamps++;
      if (longint'(word) != expected.word)
        fail($sformatf("NOMINAL 0x%012h, y %0d, x %0d: syn_int_word_o 0x%012h, expected 0x%012h",
             nominal, y, x, word, expected.word));
      wait_ticks(20);
      rd(AddrStatus, status);
      if (status[14] != expected.clamped) begin
        if (flag_errors == 0)
          first_error = $sformatf(
              "NOMINAL 0x%012h, y %0d, x %0d (step %0d), word 0x%012h: STATUS 0x%08h, WORD_SAT %0b expected",
              nominal, y, x, step, word, status, expected.clamped);
        flag_errors++;
      end
    end
    stop_sequencer();
    servo_drive = 0;
    adc_code = DefaultCode;
    $display("NOMINAL 0x%012h DELTA %0d: %0d loads, nominal + y out of range in %0d", nominal,
             delta, loads, inner_clamps);
    if (flag_errors > 0)
      fail($sformatf("%s (WORD_SAT wrong after %0d of %0d loads)", first_error, flag_errors, loads));
    if (inner_clamps < 8)
      $fatal(1, "testbench: nominal + y left the word range in only %0d loads", inner_clamps);
  endtask

  task automatic test_word_sat_inner();
    watchdog_ticks = 1500000;
    run_word_sat(1, 0);
    run_word_sat(0, 0);
    run_word_sat(1, 1 << 12);
    run_word_sat(0, 1 << 12);
  endtask

  task automatic run_test(string name);
    case (name)
      "reg_reset": test_reg_reset();
      "commit_rules": test_commit_rules();
      "commit_boundary": test_commit_boundary();
      "edges_2000": test_edges_2000();
      "edges_rand": test_edges_rand();
      "pps_2000": test_pps_2000();
      "tod_ops": test_tod_ops();
      "irq_all": test_irq_all();
      "reset_mid": test_reset_mid();
      "rand_init": test_rand_init();
      "mode_cmd_boundary": test_mode_cmd_boundary();
      "slew_rate_latch": test_slew_rate_latch();
      "pps_fine_wrap": test_pps_fine_wrap();
      "tod_sec_write": test_tod_sec_write();
      "pps_width_zero": test_pps_width_zero();
      "word_sat_inner": test_word_sat_inner();
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask

  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", name)) $fatal(1, "no +TEST=<name> given");

    // a falling reset edge just after time 0 resets a random start state as power-up would
    rst_n = 1'b1;
    reset_check = 1;
    apb.idle();
    adc_code = DefaultCode;
    void'($value$plusargs("ADC_CODE=%d", adc_code));
    adc_drop = 1'b0;
    map = reg_map();
    reset_image = stage_reset();
    stage = reset_image;
    seq = new(decode(stage));
    tod = new();
    cnv_count = '{0, 0, 0, 0, 0};
    #1 rst_n = 1'b0;
    run_test(name);
    wait_ticks(8);
    if (edge_mismatches != 0 || tick_mismatches != 0)
      fail($sformatf(
           "light_o edges: %0d edge and %0d per-tick mismatches", edge_mismatches, tick_mismatches
           ));
    if (cnv_mismatches != 0 || window_mismatches != 0)
      fail($sformatf(
           "conversions: %0d start mismatches, %0d windows with a wrong count",
           cnv_mismatches,
           window_mismatches
           ));
    if (load_mismatches != 0)
      fail($sformatf("%0d synthesizer load strobe mismatches", load_mismatches));
    if (pps_mismatches != 0) fail($sformatf("%0d 1PPS mismatches", pps_mismatches));
    foreach (report_count[kind]) begin
      if (report_count[kind] > 0 && kind != "edge" && kind != "light" && kind != "cnv" &&
          kind != "window" && kind != "load" && kind != "pps")
        fail($sformatf("%0d %s check failures", report_count[kind], kind));
    end
    $display("summary: %0d edges, %0d windows, %0d 1PPS edges checked", edges_checked,
             windows_checked, pps_checked);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
