`timescale 1ps / 1ps

module tb_dd_ctl;
  import kfl_dd_reg_model_pkg::*;

  localparam longint Period = 2353;
  localparam longint FirstRise = 1177;
  localparam longint HighTime = 1176;
  localparam int MaxReports = 40;

  // helper and input clocks share a lattice of Unit ps, and every input edge
  // sits 3 ps off it, so no input edge ever meets a helper edge
  localparam longint Unit = 7;
  localparam longint HelperOrigin = 20_000;
  localparam longint InputSkew = 3;

  // system clock and tick numbering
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

  // helper clock, which keeps its lattice while it is stopped
  int beat;
  longint helper_period;
  longint input_period;
  logic clk_dmtd;
  logic rst_dmtd_n;
  bit helper_on;
  longint gen_edge;
  event helper_low;

  initial begin
    clk_dmtd = 1'b0;
    gen_edge = -1;
    #(HelperOrigin);
    forever begin
      gen_edge++;
      if (helper_on) clk_dmtd = 1'b1;
      #(helper_period / 2);
      clk_dmtd = 1'b0;
      ->helper_low;
      #(helper_period - helper_period / 2);
    end
  end

  // input clocks, one period of beat * Unit each, so each beats against the
  // helper with a period of beat helper cycles
  longint phase[NumCh];
  longint high_units[NumCh];
  logic raw_clk[NumCh];
  bit [NumCh-1:0] stop;
  logic [NumCh-1:0] dd_clk;

  function automatic longint floor_div(longint value, longint divisor);
    longint q;
    q = value / divisor;
    if (value % divisor != 0 && value < 0) q--;
    return q;
  endfunction

  for (genvar ch = 0; ch < NumCh; ch++) begin : g_input
    initial begin
      longint origin;
      longint next_rise;
      raw_clk[ch] = 1'b0;
      #(HelperOrigin / 2);
      forever begin
        origin = HelperOrigin + phase[ch] * Unit + InputSkew;
        next_rise = origin + (floor_div($time - origin, input_period) + 1) * input_period;
        #(next_rise - $time);
        raw_clk[ch] = 1'b1;
        #(high_units[ch] * Unit);
        raw_clk[ch] = 1'b0;
      end
    end
    assign dd_clk[ch] = raw_clk[ch] & ~stop[ch];
  end

  // design
  kfl_apb_if apb (.clk(clk));

  logic irq;
  logic [15:0] dac_h_word;
  logic dac_h_load;
  logic [15:0] dac_m_word;
  logic dac_m_load;

  function automatic string tick_offset(longint offset);
    return offset < 0 ? $sformatf("%0d", offset) : $sformatf("+%0d", offset);
  endfunction

  // the default build sets no parameter and names no RTL package, because the gate-level netlist
  // of the top has neither
`ifdef KFL_DD_FOUR_CH
  function automatic kfl_dd_pkg::kfl_dd_cfg_t dut_cfg();
    kfl_dd_pkg::kfl_dd_cfg_t cfg;
    cfg = kfl_dd_pkg::KflDdCfgDefault;
    cfg.NumCh = NumCh;
    return cfg;
  endfunction

  localparam kfl_dd_pkg::kfl_dd_cfg_t DutCfg = dut_cfg();
`endif

  kfl_dd_top
`ifdef KFL_DD_FOUR_CH
  #(
      .CFG(DutCfg)
  )
`endif
  dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .clk_dmtd_i  (clk_dmtd),
      .rst_dmtd_ni (rst_dmtd_n),
      .psel_i      (apb.psel),
      .penable_i   (apb.penable),
      .pwrite_i    (apb.pwrite),
      .paddr_i     (apb.paddr),
      .pwdata_i    (apb.pwdata),
      .pstrb_i     (apb.pstrb),
      .pprot_i     (apb.pprot),
      .prdata_o    (apb.prdata),
      .pready_o    (apb.pready),
      .pslverr_o   (apb.pslverr),
      .irq_o       (irq),
      .dd_clk_i    (dd_clk),
      .dac_h_word_o(dac_h_word),
      .dac_h_load_o(dac_h_load),
      .dac_m_word_o(dac_m_word),
      .dac_m_load_o(dac_m_load)
  );

  // checks and the cycle watchdog
  int errors = 0;
  int report_total = 0;
  longint watchdog_ticks = 200_000;
  string test_name;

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

  // models
  dd_regs regs;
  dd_detector pd;
  dd_detector pd_before_ref;
  dd_tagger tagger[NumCh];

  // system reset as the block sees it: ready from the second edge after the release
  int release_edges;
  bit sys_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_edges <= 0;
      sys_ready <= 1'b0;
    end else if (release_edges < 2) begin
      release_edges <= release_edges + 1;
      if (release_edges == 1) sys_ready <= 1'b1;
    end
  end

  // helper domain: settings as the helper domain holds them, and the tag count
  bit hset_run;
  bit [3:0] hset_ch_en;
  longint helper_count;
  bit helper_up;
  bit helper_lost;
  bit sys_reset_held[NumCh];
  longint last_close_time[NumCh];
  longint last_close_edge[NumCh];
  longint stamps_closed[NumCh];
  longint stamps_taken[NumCh];
  longint los_rise_count[NumCh];
  bit verbose;

  function automatic bit channel_watched(int ch);
    return sys_ready && regs.tag_en() && regs.channel_enabled(ch) && helper_up && !helper_lost;
  endfunction

  function automatic bit model_los(int ch);
    return !channel_watched(ch) || tagger[ch].los;
  endfunction

  bit model_raw_los;

  // exact detector timing: each stamp is taken in its own tick, against the
  // settings in force in that tick
  typedef struct {
    stamp_t stamp;
    longint arrival;
  } flight_t;

  typedef struct {
    int channel;
    longint tick;
    bit disabled;
  } loss_t;

  bit exact_takes;
  flight_t in_flight[$];
  flight_t waiting[$];
  loss_t loss_pending[$];
  longint last_take_tick[NumCh];
  longint loss_tick[NumCh];

  function automatic longint tick_at(longint time_ps);
    if ((time_ps - FirstRise) % Period == 0) $fatal(1, "testbench: helper edge at %0d meets a system edge", time_ps);
    return time_ps < FirstRise ? 0 : (time_ps - FirstRise) / Period + 1;
  endfunction

  // the crossing accepts a stamp at the fourth helper edge after the edge of
  // its closing sample, and delivers it in the tick after the third system edge
  function automatic longint arrival_tick(longint close_time);
    return tick_at(close_time + 4 * helper_period) + 3;
  endfunction

  // los_o rises three helper edges after the model's expiry and passes two flops
  function automatic longint loss_rise_tick(longint expiry_time);
    return tick_at(expiry_time + 3 * helper_period) + 2;
  endfunction

  // a restart at the end of tick restart_at. A block end taken in the five
  // ticks before it or in that tick is still in flight, because its response
  // needs the take, wrap and AUX stages and the 4 ticks of the mac, so it is
  // discarded. Further back the specification gives no bound, so the tests keep
  // block ends out of ticks restart_at - 11 to restart_at - 6.
  function automatic void aux_restart_at(longint restart_at, bit ends_in_flight);
    if (ends_in_flight && pd.aux_end_tick >= restart_at - 5) pd.aux_discard_end();
    else if (pd.aux_end_tick >= restart_at - 11)
      $fatal(1, "testbench: AUX block end in tick %0d, too close to a restart in tick %0d", pd.aux_end_tick,
             restart_at);
    pd.aux_restart();
  endfunction

  function automatic void drop_waiting(int ch);
    flight_t kept[$];
    foreach (waiting[i]) if (waiting[i].stamp.channel != ch) kept.push_back(waiting[i]);
    waiting = kept;
  endfunction

  function automatic void detector_tick(longint tick);
    int pick;
    int ch;
    loss_t later[$];

    // the oldest waiting stamp is taken, arrivals join the wait, and a loss
    // rise drops the waiting stamps of its channel but not the one just taken
    pick = -1;
    foreach (waiting[i]) begin
      if (waiting[i].arrival >= tick) continue;
      if (pick < 0 || waiting[i].arrival < waiting[pick].arrival ||
          (waiting[i].arrival == waiting[pick].arrival && waiting[i].stamp.channel < waiting[pick].stamp.channel))
        pick = i;
    end
    if (pick >= 0) begin
      ch = waiting[pick].stamp.channel;
      pd.tick = tick;
      pd.take(waiting[pick].stamp);
      stamps_taken[ch]++;
      last_take_tick[ch] = tick;
      if (verbose) $display("tick %0d: model take ch %0d tag %0d", tick, ch, waiting[pick].stamp.tag);
      waiting.delete(pick);
    end

    for (int i = 0; i < in_flight.size();) begin
      if (in_flight[i].arrival < tick) $fatal(1, "testbench: stamp of tick %0d not delivered", in_flight[i].arrival);
      if (in_flight[i].arrival == tick) begin
        if (channel_watched(in_flight[i].stamp.channel)) waiting.push_back(in_flight[i]);
        in_flight.delete(i);
      end else begin
        i++;
      end
    end

    foreach (loss_pending[i]) begin
      if (loss_pending[i].tick != tick) begin
        later.push_back(loss_pending[i]);
        continue;
      end
      ch = loss_pending[i].channel;
      if (!loss_pending[i].disabled && !channel_watched(ch)) continue;
      loss_tick[ch] = tick;
      drop_waiting(ch);
      if (ch == 0 || ch == pd.aux_ch) aux_restart_at(tick, 1'b0);
      pd.lost(ch);
    end
    loss_pending = later;
  endfunction

  always @(negedge clk) if (exact_takes) detector_tick(now_tick());

  function automatic void helper_sample(logic [NumCh-1:0] levels, longint tag);
    stamp_t stamp;
    longint value;
    bit was_lost;
    bit tagger_los;
    bit closed;
    for (int ch = 0; ch < NumCh; ch++) begin
      if (!(hset_run && hset_ch_en[ch])) begin
        tagger[ch].idle();
        continue;
      end
      was_lost = model_los(ch);
      tagger_los = tagger[ch].los;
      closed = tagger[ch].sample(levels[ch], tag, value);
      if (!tagger_los && tagger[ch].los) los_rise_count[ch] = helper_count;
      if (closed) begin
        stamps_closed[ch]++;
        last_close_time[ch] = $time;
        last_close_edge[ch] = helper_count;
        stamp.channel = ch;
        stamp.tag = value;
        if (!sys_ready) begin
          if (sys_reset_held[ch]) begin
            tagger[ch].drop();
            continue;
          end
          sys_reset_held[ch] = 1'b1;
        end
        tagger[ch].take_flags(stamp.gap, stamp.glitch, stamp.overrun);
        if (verbose)
          $display(
              "tick %0d: model stamp ch %0d tag %0d gap %0b glitch %0b overrun %0b",
              now_tick(),
              ch,
              stamp.tag,
              stamp.gap,
              stamp.glitch,
              stamp.overrun
          );
        if (!sys_ready) continue;

        // the next REF or FB stamp clears HELPER_LOST and is a previous stamp only
        if (helper_lost && ch <= 1 && regs.tag_en() && regs.channel_enabled(ch) && helper_up) helper_lost = 1'b0;
        if (exact_takes) begin
          in_flight.push_back('{stamp, arrival_tick($time)});
          continue;
        end
        if (!channel_watched(ch)) continue;
        if (ch == 0) pd_before_ref = new pd;
        pd.take(stamp);
        stamps_taken[ch]++;
      end else if (!was_lost && model_los(ch)) begin
        if (exact_takes && !tagger_los && tagger[ch].los) loss_pending.push_back('{ch, loss_rise_tick($time), 1'b0});
        else pd.lost(ch);
        model_raw_los = 1'b1;
      end
    end
  endfunction

  always @(posedge clk_dmtd) begin
    logic [NumCh-1:0] levels;
    levels = dd_clk;
    if (!rst_dmtd_n) begin
      helper_count = 0;
    end else begin
      helper_count++;
      if (helper_count >= 3) helper_sample(levels, mod_pos(helper_count - 3, TagMod));
    end
  end

  // apb access monitor
  typedef struct {
    longint tick;
    bit write;
    bit [11:0] addr;
    bit [31:0] wdata;
    bit [3:0] strb;
    bit [31:0] rdata;
    bit err;
  } access_t;

  access_t last_access;
  longint irq_status_tick = -1;
  bit irq_status_value;

  always @(negedge clk) begin
    if (apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pready === 1'b1) begin
      last_access.tick  = now_tick();
      last_access.write = apb.pwrite;
      last_access.addr  = apb.paddr;
      last_access.wdata = apb.pwdata;
      last_access.strb  = apb.pstrb;
      last_access.rdata = apb.prdata;
      last_access.err   = apb.pslverr;
      if ((apb.pwrite || apb.pslverr) && apb.prdata !== 32'h0)
        fail($sformatf(
             "prdata 0x%08h in the access phase of a %s to 0x%03h",
             apb.prdata,
             apb.pslverr ? "refused transfer" : "write",
             apb.paddr
             ));
      if (!apb.pwrite && !apb.pslverr && apb.paddr == RegIrqStatus) begin
        irq_status_tick  = now_tick();
        irq_status_value = |apb.prdata;
      end
    end
    if (sys_ready && !(apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pwrite === 1'b0) && apb.prdata !== 32'h0)
      fail($sformatf("prdata 0x%08h outside the access phase of a read", apb.prdata));
  end

  // pready, DAC and irq monitors
  longint irq_en_tick = 0;
  typedef struct {
    longint tick;
    bit [15:0] word;
  } load_t;

  // DAC checks: none, every load carries BIAS, or every load and word exactly as modelled
  localparam int DacOff = 0;
  localparam int DacBias = 1;
  localparam int DacStrict = 2;
  int dac_mode;
  load_t dac_expected[2][$];
  bit [15:0] dac_model[2];
  longint dac_loads[2];
  bit [15:0] loose_word[2];

  always @(negedge clk) begin
    logic load[2];
    logic [15:0] word[2];
    load[0] = dac_h_load;
    load[1] = dac_m_load;
    word[0] = dac_h_word;
    word[1] = dac_m_word;
    if (now_tick() > 2) begin
      if (apb.pready !== sys_ready)
        fail($sformatf("pready_o %b while the system reset model gives %b", apb.pready, sys_ready));
      for (int loop = 0; loop < 2; loop++) begin
        if (load[loop] === 1'b1) dac_loads[loop]++;
        if (!sys_ready) begin
          if (load[loop] !== 1'b0 || word[loop] !== 16'h8000)
            fail($sformatf("%s DAC load %b word 0x%04h during the system reset", loop_name(loop), load[loop], word[loop]
                 ));
          dac_model[loop] = 16'h8000;
          continue;
        end
        if (load[loop] === 1'bx || ^word[loop] === 1'bx) fail($sformatf("%s DAC port unknown", loop_name(loop)));
        if (dac_mode == DacStrict) begin
          while (dac_expected[loop].size() > 0 && dac_expected[loop][0].tick < now_tick()) begin
            fail($sformatf(
                 "%s DAC load of 0x%04h expected in tick %0d did not come",
                 loop_name(
                     loop
                 ),
                 dac_expected[loop][0].word,
                 dac_expected[loop][0].tick
                 ));
            void'(dac_expected[loop].pop_front());
          end
          if (dac_expected[loop].size() > 0 && dac_expected[loop][0].tick == now_tick()) begin
            if (load[loop] !== 1'b1)
              fail($sformatf("%s DAC load expected with 0x%04h", loop_name(loop), dac_expected[loop][0].word));
            dac_model[loop] = dac_expected[loop][0].word;
            void'(dac_expected[loop].pop_front());
          end else if (load[loop] === 1'b1) begin
            fail($sformatf("%s DAC load of 0x%04h not expected", loop_name(loop), word[loop]));
            dac_model[loop] = word[loop];
          end
          if (word[loop] !== dac_model[loop])
            fail($sformatf("%s DAC word 0x%04h, model 0x%04h", loop_name(loop), word[loop], dac_model[loop]));
        end else if (dac_mode == DacBias && load[loop] === 1'b1 && word[loop] !== loose_word[loop]) begin
          fail($sformatf("%s DAC load of 0x%04h, BIAS is 0x%04h", loop_name(loop), word[loop], loose_word[loop]));
        end
      end
      if (sys_ready && irq === 1'bx) fail("irq_o unknown");
      if (irq_status_tick == now_tick() - 1 && irq !== irq_status_value)
        fail($sformatf("irq_o %b in the tick after IRQ_STATUS read %0b", irq, irq_status_value));
      if (regs.rw[RegIrqEn] == 0 && now_tick() > irq_en_tick + 2 && irq !== 1'b0) fail("irq_o set with IRQ_EN 0");
    end
  end

  // the latest tick in which IRQ_EN changed, by a write or a reset
  always @(negedge clk) begin
    if (!sys_ready) irq_en_tick = now_tick();
    else if (apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pwrite === 1'b1 && apb.paddr == RegIrqEn)
      irq_en_tick = now_tick();
  end

  function automatic void expect_load(int loop, longint tick, bit [15:0] word);
    dac_expected[loop].push_back('{tick, word});
  endfunction

  // the system reset loads BIAS into both words in the tick after the first tick out of reset
  always @(posedge clk) begin
    if (rst_n && release_edges == 1 && dac_mode == DacStrict) begin
      expect_load(0, now_tick() + 1, 16'h8000);
      expect_load(1, now_tick() + 1, 16'h8000);
    end
  end

  // irq_o edges
  longint irq_rise_tick = -1;
  longint irq_fall_tick = -1;
  logic   irq_prev = 1'b0;

  always @(negedge clk) begin
    if (irq === 1'b1 && irq_prev !== 1'b1) irq_rise_tick = now_tick();
    if (irq === 1'b0 && irq_prev === 1'b1) irq_fall_tick = now_tick();
    irq_prev = irq;
  end

  // bus tasks
  task automatic transfer_at(longint access_tick, bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                             output bit [31:0] rdata, output bit err);
    logic [31:0] value;
    logic error;
    at_tick(access_tick - 2);
    apb.transfer(write, addr, data, strb, value, error);
    if (last_access.tick != access_tick)
      fail($sformatf("access completed in tick %0d, planned %0d", last_access.tick, access_tick));
    rdata = value;
    err   = error;
  endtask

  task automatic bus(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb, output bit [31:0] rdata,
                     output bit err);
    logic [31:0] value;
    logic error;
    apb.transfer(write, addr, data, strb, value, error);
    rdata = value;
    err   = error;
  endtask

  // model side effects of a write that the block took
  task automatic write_effects(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, bit [31:0] old_word, longint tick);
    bit [31:0] new_word;
    bit [31:0] lanes;
    new_word = regs.rw.exists(addr) ? regs.rw[addr] : 32'h0;
    lanes = lane_mask(strb);
    case (addr)
      RegCtrl: begin
        if (old_word[CtrlTagEn] != new_word[CtrlTagEn]) begin
          if (new_word[CtrlTagEn]) begin
            foreach (tagger[ch]) tagger[ch].settings(regs.nexp(), regs.rw[RegTagCfg][23:16], regs.rw[RegTagCfg][26:24]);
            hset_ch_en = regs.ch_en();
            hset_run   = 1'b1;
          end else begin
            hset_run = 1'b0;
            for (int ch = 0; ch < NumCh; ch++) begin
              if (!before_watched_ch(ch, old_word)) continue;
              if (exact_takes) loss_pending.push_back('{ch, tick + 1, 1'b1});
              else pd.lost(ch);
            end
            helper_lost = 1'b0;
          end
        end
      end
      RegTagCfg: begin
        if (old_word[12:8] != new_word[12:8]) begin
          pd.nexp = regs.nexp();
          if (exact_takes) aux_restart_at(tick, 1'b1);
          pd.aux_restart();
          pd.sp_m = mod_pos(longint'(regs.rw[RegSpM]), pd.n());
        end
      end
      RegSpH: pd.sp_h = longint'(new_word[15:0]);
      RegSpM: begin
        if (regs.rw[RegMBase+LoopCtrl][0]) pd.sp_m_next = mod_pos(longint'(new_word[15:0]), pd.n());
        else pd.sp_m = mod_pos(longint'(new_word[15:0]), pd.n());
        pd.sp_m_pending = regs.rw[RegMBase+LoopCtrl][0];
      end
      RegAuxCfg: begin
        if (old_word != new_word && exact_takes) aux_restart_at(tick, 1'b1);
        if (old_word != new_word) pd.aux_restart();
        pd.aux_exp = int'(new_word[3:0]);
        pd.aux_ch  = int'(new_word[9:8]);
      end
      RegIrqRaw: begin
        pd.raw_events &= ~(data & lanes);
        if ((data & lanes) & (32'h1 << IrqLos)) model_raw_los = 1'b0;
      end
      RegCmd: begin
        if (strb[0] && data[0]) begin
          pd.overruns = 0;
          pd.glitches = 0;
        end
      end
      RegHBase + LoopBias, RegMBase + LoopBias: begin
        int loop;
        loop = addr == RegHBase + LoopBias ? 0 : 1;
        loose_word[loop] = new_word[15:0];
        if (dac_mode == DacStrict && !regs.rw[addr-LoopBias+LoopCtrl][0]) expect_load(loop, tick + 2, new_word[15:0]);
      end

      // in these tests a loop gets no update, so clearing ENABLE loads BIAS in the second tick
      RegHBase + LoopCtrl, RegMBase + LoopCtrl: begin
        if (dac_mode == DacStrict && old_word[0] && !new_word[0])
          expect_load(addr == RegHBase ? 0 : 1, tick + 2, regs.rw[addr-LoopCtrl+LoopBias][15:0]);

        // sp_m follows its target again once MAIN is off
        if (addr == RegMBase && !new_word[0]) begin
          pd.sp_m = mod_pos(longint'(regs.rw[RegSpM][15:0]), pd.n());
          pd.sp_m_pending = 1'b0;
        end
      end
      default: ;
    endcase
  endtask

  function automatic bit before_watched_ch(int ch, bit [31:0] ctrl_before);
    return sys_ready && ctrl_before[CtrlTagEn] && regs.channel_enabled(ch) && helper_up && !helper_lost;
  endfunction

  // a write whose PSLVERR is checked against the model
  task automatic write_check(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF, string what = "",
                             longint access_tick = -1);
    bit [31:0] rdata;
    bit err;
    bit expected_err;
    bit [31:0] old_word;
    expected_err = regs.refused_write(addr, data, strb);
    old_word = regs.rw.exists(addr) ? regs.rw[addr] : 32'h0;
    if (access_tick >= 0) transfer_at(access_tick, 1'b1, addr, data, strb, rdata, err);
    else bus(1'b1, addr, data, strb, rdata, err);
    if (err !== expected_err)
      fail($sformatf(
           "%swrite 0x%08h strobes %b to %s: pslverr %b, expected %b",
           what == "" ? "" : {what, ": "},
           data,
           strb,
           regs.name(
               addr
           ),
           err,
           expected_err
           ));
    if (!err) begin
      regs.write(addr, data, strb);
      write_effects(addr, data, strb, old_word, last_access.tick);
    end
  endtask

  task automatic wr(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    write_check(addr, data, strb);
  endtask

  task automatic rd(bit [11:0] addr, output bit [31:0] data, input bit expect_err = 0);
    bit err;
    bus(1'b0, addr, 32'h0, 4'h0, data, err);
    if (err !== expect_err) fail($sformatf("read of %s: pslverr %b, expected %b", regs.name(addr), err, expect_err));
  endtask

  task automatic expect_reg(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask = 32'hFFFF_FFFF, string what = "");
    bit [31:0] data;
    rd(addr, data);
    if ((data & mask) !== (expected & mask))
      fail($sformatf(
           "%s%s reads 0x%08h, expected 0x%08h under mask 0x%08h",
           what == "" ? "" : {what, ": "},
           regs.name(
               addr
           ),
           data,
           expected,
           mask
           ));
  endtask

  // expected value of a register while no stamp is in flight
  function automatic bit [31:0] model_status();
    bit [31:0] value;
    value = 32'h0;
    for (int ch = 0; ch < NumCh; ch++) value[StatusLos+ch] = model_los(ch);
    value[StatusHelperReady] = helper_up;
    value[StatusHelperLost]  = helper_lost;
    return value;
  endfunction

  function automatic bit [31:0] model_raw();
    bit [31:0] value;
    value = pd.raw_events;
    value[IrqLos] = value[IrqLos] | model_raw_los;
    return value;
  endfunction

  function automatic bit [31:0] model_value(bit [11:0] addr);
    if (regs.access(addr) == AccRw) return regs.rw[addr];
    case (addr)
      RegId: return IdValue;
      RegStatus: return model_status();
      RegIrqRaw: return model_raw();
      RegIrqStatus: return model_raw() & regs.rw[RegIrqEn];
      RegEvents: return {16'(pd.glitches), 16'(pd.overruns)};
      RegStamp0, RegStamp0 + 4, RegStamp0 + 8, RegStamp0 + 12:
      return (addr - RegStamp0) / 4 < NumCh ? 32'(pd.stamp_reg[(addr-RegStamp0)/4]) : 32'h0;
      RegEH: return 32'(pd.e_h);
      RegFH: return 32'(pd.f_h);
      RegEM: return 32'(pd.e_m);
      RegFM: return 32'(pd.f_m);
      RegAuxMean: return 32'(pd.aux_mean);
      RegAuxCount: return 32'(pd.aux_count);
      RegSpMNow: return 32'(pd.sp_m);
      RegHState + StateDac: return regs.rw[RegHBase+LoopBias];
      RegMState + StateDac: return regs.rw[RegMBase+LoopBias];
      default: return 32'h0;
    endcase
  endfunction

  // STATUS and IRQ_RAW bits of the loops, which the model leaves to the loop tests
  bit [31:0] status_free = 32'h0;
  bit [31:0] raw_free = 32'h0;

  task automatic check_model_reg(bit [11:0] addr, string what, bit [31:0] mask = 32'hFFFF_FFFF);
    if (addr == RegStatus) mask &= ~status_free;
    if (addr == RegIrqRaw || addr == RegIrqStatus) mask &= ~raw_free;
    expect_reg(addr, model_value(addr), mask, what);
  endtask

  // every mapped register against the model, with the loops off
  task automatic check_all(string what, bit [31:0] status_mask = 32'hFFFF_FFFF);
    foreach (regs.map[i]) begin
      if (regs.map[i].access == AccWo) begin
        expect_reg(regs.map[i].addr, 32'h0, 32'hFFFF_FFFF, what);
      end else if (regs.map[i].addr == RegStatus) begin
        check_model_reg(RegStatus, what, status_mask);
      end else begin
        check_model_reg(regs.map[i].addr, what);
      end
    end
  endtask

  // read-back of the phase detector while no stamp is in flight
  task automatic check_readback(string what);
    for (int ch = 0; ch < 4; ch++) check_model_reg(RegStamp0 + 12'(4 * ch), what);
    check_model_reg(RegEH, what);
    check_model_reg(RegFH, what);
    check_model_reg(RegEM, what);
    check_model_reg(RegFM, what);
    check_model_reg(RegAuxMean, what);
    check_model_reg(RegAuxCount, what);
    check_model_reg(RegSpMNow, what);
    check_model_reg(RegEvents, what);
    check_model_reg(RegStatus, what);
    check_model_reg(RegIrqRaw, what);
  endtask

  // beat positions of the generator: channel ch rises at gen_edge = phase + 1 modulo beat
  function automatic longint since_rise(int ch, longint edge_index);
    return mod_pos(edge_index - phase[ch] - 1, beat);
  endfunction

  function automatic bit quiet_at(longint edge_index, longint settle, longint margin);
    for (int ch = 0; ch < NumCh; ch++) begin
      if (stop[ch]) continue;
      if (since_rise(ch, edge_index) < settle || since_rise(ch, edge_index) > beat - margin) return 0;
    end
    return 1;
  endfunction

  // wait for a helper slot at which every running input is settle cycles past
  // its rising beat edge and margin cycles before the next one
  task automatic wait_quiet(longint settle = 300, longint margin = 100);
    int polls;
    polls = 0;
    @(helper_low);
    while (!quiet_at(
        gen_edge, settle, margin
    )) begin
      @(helper_low);
      polls++;
      if (polls > 2 * beat) $fatal(1, "testbench: no quiet slot for settle %0d margin %0d", settle, margin);
    end
    @(negedge clk);
    #1;
  endtask

  // the next quiet slot after a beat edge of some running input
  task automatic wait_next_quiet(longint settle = 300, longint margin = 100);
    int polls;
    polls = 0;
    @(helper_low);
    while (quiet_at(
        gen_edge, settle, margin
    ) && polls < beat) begin
      @(helper_low);
      polls++;
    end
    wait_quiet(settle, margin);
  endtask

  task automatic wait_beats(int count);
    repeat (count * beat) @(helper_low);
  endtask

  task automatic wait_status(int bit_index, bit value, longint max_ticks, string what);
    bit [31:0] status;
    longint start;
    start = now_tick();
    do rd(RegStatus, status); while (status[bit_index] !== value && now_tick() - start < max_ticks);
    if (status[bit_index] !== value)
      fail($sformatf("%s: STATUS[%0d] not %0b after %0d ticks", what, bit_index, value, max_ticks));
  endtask

  task automatic wait_raw(int bit_index, longint max_ticks, string what);
    bit [31:0] raw;
    longint start;
    start = now_tick();
    do rd(RegIrqRaw, raw); while (!raw[bit_index] && now_tick() - start < max_ticks);
    if (!raw[bit_index]) fail($sformatf("%s: IRQ_RAW[%0d] not raised within %0d ticks", what, bit_index, max_ticks));
  endtask

  // resets
  task automatic helper_reset_assert();
    @(helper_low);
    rst_dmtd_n = 1'b0;
    helper_down();
  endtask

  function automatic void helper_down();
    for (int ch = 0; ch < NumCh; ch++) begin
      // a channel that already reads LOS sees no rise, so it raises no LOS interrupt
      if (!model_los(ch)) begin
        pd.lost(ch);
        model_raw_los = 1'b1;
      end
      tagger[ch].helper_reset();
    end
    helper_up = 1'b0;
    hset_run  = 1'b0;
  endfunction

  // the release falls in a helper slot, a setup time before edge 1
  task automatic helper_reset_release();
    @(helper_low);
    rst_dmtd_n = 1'b1;
    helper_up  = 1'b1;
    if (regs.tag_en()) begin
      foreach (tagger[ch]) tagger[ch].settings(regs.nexp(), regs.rw[RegTagCfg][23:16], regs.rw[RegTagCfg][26:24]);
      hset_ch_en = regs.ch_en();
      hset_run   = 1'b1;
    end
  endtask

  task automatic set_stop(int ch, bit value);
    @(helper_low);
    stop[ch] = value;
  endtask

  // tagging
  task automatic program_tagging(bit [3:0] ch_en, int nexp, int glitch, int los_beats);
    wr(RegTagCfg, {5'd0, 3'(los_beats), 8'(glitch), 3'd0, 5'(nexp), 4'd0, ch_en});
  endtask

  bit hset_checks = 1'b0;

  // HSET_BUSY from the change of TAG_EN until the helper domain has the bundle,
  // which takes longer than the two ticks to the read
  task automatic change_tag_en(bit value, string what);
    bit [31:0] status;
    longint access_tick;
    access_tick = now_tick() + 3;
    write_then_read(access_tick, RegCtrl, (regs.rw[RegCtrl] & ~32'h1) | 32'(value), 4'hF, RegStatus, status);
    if (hset_checks && !status[StatusHsetBusy])
      fail($sformatf("%s: STATUS 0x%08h in the second tick after the change, HSET_BUSY expected", what, status));

    // the helper domain cannot take the bundle within three helper cycles of the change
    if (hset_checks) begin
      rd(RegStatus, status);
      if (!status[StatusHsetBusy])
        fail($sformatf(
             "%s: STATUS 0x%08h %0d ticks after the change, HSET_BUSY expected",
             what,
             status,
             last_access.tick - access_tick
             ));
    end
    wait_status(StatusHsetBusy, 1'b0, 400, what);
  endtask

  task automatic start_tagging();
    wait_quiet(int'(regs.rw[RegTagCfg][23:16]) + 60, int'(regs.rw[RegTagCfg][23:16]) + 60);
    change_tag_en(1'b1, "bundle after TAG_EN set");
  endtask

  task automatic stop_tagging();
    change_tag_en(1'b0, "bundle after TAG_EN cleared");
  endtask

  // one beat: wait until every stamp of the beat has arrived, then read back
  task automatic check_beat(string what);
    wait_next_quiet(int'(regs.rw[RegTagCfg][23:16]) + 60, 100);
    check_readback(what);
  endtask

  task automatic default_inputs();
    foreach (phase[ch]) phase[ch] = 100 + 60 * ch;
    high_units = '{default: longint'(beat / 2)};
    stop = '0;
  endtask

  // tests
  // raw bus phases, for accesses that the interface tasks cannot time
  task automatic raw_setup(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb, bit [2:0] prot = 3'b000);
    apb.psel <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite <= write;
    apb.paddr <= addr;
    apb.pwdata <= write ? data : 32'h0;
    apb.pstrb <= write ? strb : 4'h0;
    apb.pprot <= prot;
  endtask

  // a transfer with pprot set, otherwise as the interface drives it
  task automatic prot_transfer(bit write, bit [11:0] addr, bit [31:0] data, bit [2:0] prot, output bit [31:0] rdata,
                               output bit err);
    @(posedge clk);
    raw_setup(write, addr, data, 4'hF, prot);
    @(posedge clk);
    apb.penable <= 1'b1;
    @(negedge clk);
    rdata = apb.prdata;
    err   = apb.pslverr;
    @(posedge clk);
    apb.idle();
  endtask

  // a write with its access phase in tick access_tick and a read right behind it,
  // whose access phase is the second tick after the write's
  task automatic write_then_read(longint access_tick, bit [11:0] write_addr, bit [31:0] data, bit [3:0] strb,
                                 bit [11:0] read_addr, output bit [31:0] rdata);
    bit [31:0] old_word;
    bit write_err;
    old_word = regs.rw.exists(write_addr) ? regs.rw[write_addr] : 32'h0;
    at_tick(access_tick - 2);
    @(posedge clk);
    raw_setup(1'b1, write_addr, data, strb);
    @(posedge clk);
    apb.penable <= 1'b1;
    @(negedge clk);
    write_err = apb.pslverr;
    @(posedge clk);
    raw_setup(1'b0, read_addr, 32'h0, 4'h0);
    @(posedge clk);
    apb.penable <= 1'b1;
    @(negedge clk);
    rdata = apb.prdata;
    if (apb.pslverr !== 1'b0) fail($sformatf("read of %s refused", regs.name(read_addr)));
    @(posedge clk);
    apb.idle();
    if (write_err !== regs.refused_write(write_addr, data, strb))
      fail($sformatf("write of %s: pslverr %b", regs.name(write_addr), write_err));
    if (!write_err) begin
      regs.write(write_addr, data, strb);
      write_effects(write_addr, data, strb, old_word, access_tick);
    end
  endtask

  // a system reset, with an access in the first tick after it: AccessNone, a
  // setup in the last tick of the reset, or an access phase held through it
  localparam int AccessNone = 0;
  localparam int AccessAfter = 1;
  localparam int AccessHeld = 2;

  task automatic system_reset_access(longint low_ticks, int mode, bit write, bit [11:0] addr, bit [31:0] data,
                                     output bit [31:0] rdata, output bit err, input bit release_quiet = 0,
                                     input int dac_after = -1);
    longint release_at;
    if (mode == AccessHeld) begin
      @(posedge clk);
      raw_setup(write, addr, data, 4'hF);
      @(posedge clk);
      apb.penable <= 1'b1;
      #(Period / 4);
    end else begin
      @(negedge clk);
      #1;
    end

    // the reset falls inside the access phase of a held access
    rst_n = 1'b0;
    if (dac_after >= 0) begin
      dac_mode  = dac_after;
      dac_model = '{16'h8000, 16'h8000};
    end
    pd.system_reset();
    regs.reset();
    model_raw_los = 1'b0;
    helper_lost = 1'b0;
    loose_word = '{16'h8000, 16'h8000};
    foreach (dac_expected[loop]) dac_expected[loop].delete();
    wait_ticks(low_ticks);
    if (release_quiet) wait_quiet(tagger[0].glitch_len + 60, 60);
    @(negedge clk);
    #1;
    rst_n = 1'b1;
    release_at = now_tick() + 2;
    @(posedge clk);
    if (mode == AccessAfter) raw_setup(write, addr, data, 4'hF);
    @(posedge clk);
    if (mode == AccessAfter) apb.penable <= 1'b1;
    foreach (sys_reset_held[ch]) sys_reset_held[ch] = 1'b0;
    hset_run = 1'b0;
    @(negedge clk);
    if (now_tick() != release_at || !sys_ready) $fatal(1, "testbench: reset release at tick %0d", now_tick());
    rdata = 32'h0;
    err   = 1'b0;
    if (mode != AccessNone) begin
      if (apb.pready !== 1'b1) fail("access in the first tick after the system reset did not complete");
      rdata = apb.prdata;
      err   = apb.pslverr;
      if (write && err === 1'b0) begin
        regs.write(addr, data, 4'hF);
        write_effects(addr, data, 4'hF, 32'h0, now_tick());
      end
      @(posedge clk);
      apb.idle();
    end
    @(negedge clk);
    #1;
  endtask

  task automatic system_reset(longint low_ticks, bit release_quiet = 0, int dac_after = -1);
    bit [31:0] unused_data;
    bit unused_err;
    system_reset_access(low_ticks, AccessNone, 1'b0, 12'h0, 32'h0, unused_data, unused_err, release_quiet, dac_after);
  endtask

  task automatic power_up(bit release_helper = 1);
    wait_ticks(25);
    if (release_helper) helper_reset_release();
    @(negedge clk);
    #1;
    rst_n = 1'b1;
    wait (sys_ready);
    @(negedge clk);
    #1;
    if (release_helper) wait_status(StatusHsetBusy, 1'b0, 400, "bundle after power-up");
  endtask

  // register reset values, with the helper domain in reset and after it; HSET_BUSY has a test of its own
  task automatic check_reset_values(string what, bit [31:0] status);
    foreach (regs.map[i]) begin
      if (regs.map[i].addr == RegStatus) expect_reg(RegStatus, status, ~(32'h1 << StatusHsetBusy), what);
      else expect_reg(regs.map[i].addr, regs.map[i].reset, 32'hFFFF_FFFF, what);
    end
  endtask

  task automatic test_reg_reset();
    watchdog_ticks = 20_000;
    wait_ticks(25);
    @(negedge clk);
    #1;
    rst_n = 1'b1;
    wait (sys_ready);
    check_reset_values("helper domain in reset", 32'h0080_0000 | LosAll);
    if (irq !== 1'b0) fail("irq_o set after reset");
    if (dac_h_word !== 16'h8000 || dac_m_word !== 16'h8000) fail("DAC words not 0x8000 after reset");
    helper_reset_release();
    wait_status(StatusHsetBusy, 1'b0, 400, "bundle after the helper reset");
    check_reset_values("helper domain running", 32'h0010_0000 | LosAll);
  endtask

  // HSET_BUSY: the reset value, a bundle waiting for the helper domain, and every change of TAG_EN
  task automatic test_hset_busy();
    bit [31:0] data;
    bit err;
    watchdog_ticks = 60_000;
    hset_checks = 1'b1;
    wait_ticks(25);
    @(negedge clk);
    #1;
    rst_n = 1'b1;
    wait (sys_ready);
    expect_reg(RegStatus, 32'h0080_0000 | LosAll, 32'hFFFF_FFFF, "reset value, helper domain in reset");
    wait_ticks(200);
    expect_reg(RegStatus, 32'h0080_0000 | LosAll, 32'hFFFF_FFFF, "bundle waiting for the helper domain");
    helper_reset_release();
    wait_status(StatusHsetBusy, 1'b0, 400, "bundle after the helper reset");
    program_tagging(4'h7, 10, 16, 4);
    start_tagging();
    repeat (2) check_beat("tagging");
    wait_quiet(100, 300);
    stop_tagging();

    // a change while the helper domain is in reset waits for it
    start_tagging();
    wait_quiet(100, 300);
    helper_reset_assert();
    wait_ticks(10);
    write_check(RegCtrl, 32'h0);
    wait_ticks(100);
    expect_reg(RegStatus, 32'h1 << StatusHsetBusy, 32'h1 << StatusHsetBusy, "bundle waiting for the helper domain");
    wait_quiet(100, 300);
    helper_reset_release();
    wait_status(StatusHsetBusy, 1'b0, 400, "bundle after the helper reset");

    // the bundle that the system reset sends
    system_reset_access(10, AccessAfter, 1'b0, RegStatus, 32'h0, data, err);
    if (!data[StatusHsetBusy]) fail($sformatf("STATUS 0x%08h in the first tick after the system reset", data));
    wait_status(StatusHsetBusy, 1'b0, 400, "bundle after the system reset");
  endtask

  // read-write masks, byte lanes, read-only, write-only and W1C registers
  task automatic test_reg_access();
    bit [31:0] data;
    bit [31:0] old_word;
    bit [31:0] value;
    bit [3:0] strb;
    bit [11:0] addr;
    bit err;
    bit [11:0] rw_addrs[$];
    watchdog_ticks = 150_000;
    stop = '1;
    power_up();
    foreach (regs.map[i]) if (regs.map[i].access == AccRw) rw_addrs.push_back(regs.map[i].addr);

    // all ones, all zeros and single bit flips from the reset value
    dac_mode = DacOff;
    foreach (rw_addrs[i]) begin
      addr = rw_addrs[i];
      write_check(addr, 32'hFFFF_FFFF, 4'hF, "all ones");
      check_model_reg(addr, "all ones");
      write_check(addr, 32'h0, 4'hF, "all zeros");
      check_model_reg(addr, "all zeros");
      for (int b = 0; b < 32; b++) begin
        write_check(addr, regs.reset_value(addr) ^ (32'h1 << b), 4'hF, "bit flip");
        check_model_reg(addr, "bit flip");
      end
      write_check(addr, regs.reset_value(addr), 4'hF, "reset value");
    end

    // each byte lane alone
    foreach (rw_addrs[i]) begin
      addr = rw_addrs[i];
      for (int lane = 0; lane < 4; lane++) begin
        write_check(addr, ~regs.reset_value(addr), 4'(1 << lane), "one lane");
        check_model_reg(addr, "one lane");
        write_check(addr, 32'h0, 4'(1 << lane), "one lane");
        check_model_reg(addr, "one lane");
        write_check(addr, regs.reset_value(addr), 4'hF, "reset value");
      end
    end

    // random words and strobes
    repeat (800) begin
      addr = rw_addrs[$urandom_range(rw_addrs.size()-1)];
      strb = 4'($urandom);
      case ($urandom_range(
          2
      ))
        0: data = $urandom;
        1: data = regs.rw[addr] ^ (32'h1 << $urandom_range(31));
        default: data = regs.reset_value(addr) ^ ($urandom & $urandom & $urandom);
      endcase

      // a TAG_CFG write with no lane strobed while tagging is left out, as its outcome is open
      if (addr == RegTagCfg && strb == 4'h0) strb = 4'h1;
      write_check(addr, data, strb, "random");
      if ($urandom_range(2) == 0) check_model_reg(addr, "random");
    end
    foreach (rw_addrs[i]) check_model_reg(rw_addrs[i], "after the random writes");

    // read-only registers ignore writes without error
    system_reset(12, 1'b0, DacStrict);
    wait_status(StatusHsetBusy, 1'b0, 400, "bundle after the system reset");
    foreach (regs.map[i]) begin
      addr = regs.map[i].addr;
      if (regs.map[i].access != AccRo) continue;
      rd(addr, old_word);
      write_check(addr, $urandom, 4'hF, "read-only");
      expect_reg(addr, old_word, 32'hFFFF_FFFF, "after a write to a read-only register");
      check_model_reg(addr, "after a write to a read-only register");
    end

    // write-only and write-one-to-clear registers with nothing to clear
    expect_reg(RegCmd, 32'h0);
    write_check(RegCmd, 32'hFFFF_FFFF, 4'hF, "CMD");
    expect_reg(RegCmd, 32'h0, 32'hFFFF_FFFF, "CMD after a write");
    write_check(RegIrqRaw, 32'hFFFF_FFFF, 4'hF, "IRQ_RAW");
    expect_reg(RegIrqRaw, 32'h0, 32'hFFFF_FFFF, "IRQ_RAW after writing ones");

    // a BIAS write loads the DAC word of a loop that is off, in the second tick after it
    wr(RegHBase + LoopBias, 32'h0000_1234);
    wr(RegMBase + LoopBias, 32'hFFFF_ABCD);
    wr(RegHBase + LoopBias, 32'hFFFF_FF5A, 4'h1);
    wr(RegMBase + LoopBias, 32'h0000_3300, 4'h2);
    write_check(RegHBase + LoopBias + 12'h2, 32'h0000_7777, 4'hF, "misaligned BIAS");
    wait_ticks(4);
    check_model_reg(RegHState + StateDac, "H_DAC after BIAS writes");
    check_model_reg(RegMState + StateDac, "M_DAC after BIAS writes");
    if (dac_h_word !== 16'h125A || dac_m_word !== 16'h33CD)
      fail($sformatf("DAC words 0x%04h 0x%04h after BIAS writes, expected 0x125a 0x33cd", dac_h_word, dac_m_word));

    // sp_m follows SP_M modulo N while MAIN is off
    wr(RegSpM, 32'hFFFF);
    wait_ticks(2);
    check_model_reg(RegSpMNow, "SP_M_NOW at N = 2^14");
    program_tagging(4'h7, 10, 16, 4);
    wait_ticks(2);
    check_model_reg(RegSpMNow, "SP_M_NOW at N = 2^10");

    // loops enabled without updates: no load on entry to FREQ or on a BIAS write,
    // BIAS loaded when ENABLE clears, and sp_m held while MAIN runs
    wr(RegHBase + LoopCtrl, 32'h1);
    wr(RegMBase + LoopCtrl, 32'h1);
    wr(RegHBase + LoopBias, 32'h2222);
    wr(RegMBase + LoopBias, 32'hDDDD);
    wait_ticks(4);
    expect_reg(RegStatus, 32'h0000_0101, 32'h0040_0303, "both loops in FREQ");
    wr(RegSpM, 32'h0123);
    wait_ticks(2);
    expect_reg(RegSpMNow, 32'h3FF, 32'hFFFF_FFFF, "SP_M_NOW held while MAIN runs without updates");
    expect_reg(RegStatus, 32'h0040_0000, 32'h0040_0000, "SLEWING with sp_m away from its target");
    wr(RegHBase + LoopCtrl, 32'h0);
    wr(RegMBase + LoopCtrl, 32'h0);
    wait_ticks(4);
    expect_reg(RegStatus, 32'h0, 32'h0040_0303, "both loops off again");
    check_model_reg(RegSpMNow, "SP_M_NOW after MAIN went off");
    check_model_reg(RegHState + StateDac, "H_DAC after HELPER went off");
    check_model_reg(RegMState + StateDac, "M_DAC after MAIN went off");

    // pprot is ignored
    for (int prot = 0; prot < 8; prot++) begin
      prot_transfer(1'b1, RegIrqEn, prot * 37, 3'(prot), value, err);
      if (err) fail($sformatf("write with pprot %0d refused", prot));
      regs.write(RegIrqEn, prot * 37, 4'hF);
      prot_transfer(1'b0, RegIrqEn, 32'h0, 3'(prot), value, err);
      if (err || value !== regs.rw[RegIrqEn])
        fail($sformatf("read with pprot %0d: 0x%08h pslverr %b", prot, value, err));
    end
    wr(RegIrqEn, 32'h0);
  endtask

  // refused transfers: unmapped and misaligned addresses, ranges, TAG_CFG while tagging
  task automatic range_case(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, string what);
    write_check(addr, data, strb, what);
    check_model_reg(addr, what);
  endtask

  task automatic test_reg_errors();
    bit [31:0] data;
    bit [31:0] tag_cfg;
    bit [11:0] addr;
    int refused;
    watchdog_ticks = 120_000;
    stop = '1;
    power_up();

    // reads of every byte address
    for (int a = 0; a < 4096; a++) begin
      addr = 12'(a);
      rd(addr, data, regs.access(addr) == AccUnmapped);
      if (regs.access(addr) != AccUnmapped && regs.access(addr) != AccWo && data !== model_value(addr))
        fail($sformatf("%s reads 0x%08h, model 0x%08h", regs.name(addr), data, model_value(addr)));
    end

    // writes of ones to every unmapped or misaligned byte address change nothing
    refused = 0;
    for (int a = 0; a < 4096; a++) begin
      addr = 12'(a);
      if (regs.access(addr) != AccUnmapped) continue;
      write_check(addr, 32'hFFFF_FFFF, 4'hF, "unmapped");
      refused++;
    end
    check_all("after the refused writes");
    $display("METRIC refused_writes=%0d", refused);

    // field ranges, each just outside and at its limits
    tag_cfg = TagCfgReset;
    range_case(RegTagCfg, {tag_cfg[31:13], 5'd9, tag_cfg[7:0]}, 4'hF, "NEXP 9");
    range_case(RegTagCfg, {tag_cfg[31:13], 5'd17, tag_cfg[7:0]}, 4'hF, "NEXP 17");
    range_case(RegTagCfg, {tag_cfg[31:13], 5'd31, tag_cfg[7:0]}, 4'hF, "NEXP 31");
    range_case(RegTagCfg, {tag_cfg[31:13], 5'd0, tag_cfg[7:0]}, 4'hF, "NEXP 0");
    range_case(RegTagCfg, {tag_cfg[31:13], 5'd10, tag_cfg[7:0]}, 4'hF, "NEXP 10");
    range_case(RegTagCfg, {tag_cfg[31:13], 5'd16, tag_cfg[7:0]}, 4'hF, "NEXP 16");
    range_case(RegTagCfg, {tag_cfg[31:24], 8'd0, tag_cfg[15:0]}, 4'hF, "GLITCH 0");
    range_case(RegTagCfg, {tag_cfg[31:24], 8'd1, tag_cfg[15:0]}, 4'hF, "GLITCH 1");
    range_case(RegTagCfg, {tag_cfg[31:24], 8'd2, tag_cfg[15:0]}, 4'hF, "GLITCH 2");
    range_case(RegTagCfg, {tag_cfg[31:24], 8'd255, tag_cfg[15:0]}, 4'hF, "GLITCH 255");
    range_case(RegTagCfg, {5'd0, 3'd0, tag_cfg[23:0]}, 4'hF, "LOS_BEATS 0");
    range_case(RegTagCfg, {5'd0, 3'd1, tag_cfg[23:0]}, 4'hF, "LOS_BEATS 1");
    range_case(RegTagCfg, {5'd0, 3'd2, tag_cfg[23:0]}, 4'hF, "LOS_BEATS 2");
    range_case(RegTagCfg, {5'd0, 3'd7, tag_cfg[23:0]}, 4'hF, "LOS_BEATS 7");
    range_case(RegTagCfg, 32'h0000_0005, 4'h1, "TAG_CFG lane 0 alone");
    range_case(RegTagCfg, 32'h0000_0005, 4'h2, "TAG_CFG NEXP lane of 0");
    range_case(RegTagCfg, TagCfgReset, 4'hF, "TAG_CFG reset value");
    range_case(RegAuxCfg, 32'h0000_020B, 4'hF, "AUX_EXP 11");
    range_case(RegAuxCfg, 32'h0000_020F, 4'hF, "AUX_EXP 15");
    range_case(RegAuxCfg, 32'h0000_020A, 4'hF, "AUX_EXP 10");
    range_case(RegAuxCfg, 32'h0000_0200, 4'hF, "AUX_EXP 0");
    range_case(RegAuxCfg, 32'h0000_0000, 4'hF, "AUX_CH 0");
    range_case(RegAuxCfg, 32'h0000_0100, 4'hF, "AUX_CH 1");
    range_case(RegAuxCfg, 32'h0000_0300, 4'hF, "AUX_CH 3");
    range_case(RegAuxCfg, 32'h0000_0300, 4'h1, "AUX_CH lane not strobed");
    range_case(RegAuxCfg, 32'h0000_0206, 4'hF, "AUX_CFG reset value");
    for (int loop = 0; loop < 2; loop++) begin
      bit [11:0] base;
      base = loop == 0 ? RegHBase : RegMBase;
      range_case(base + LoopLock, 32'h0000_0040, 4'hF, "LOCK_CNT 0");
      range_case(base + LoopLock, 32'h0001_0040, 4'hF, "LOCK_CNT 1");
      range_case(base + LoopLock, 32'h0000_1234, 4'h3, "LOCK_THR with its count lane not strobed");
      range_case(base + LoopUnlock, 32'h0000_0400, 4'hF, "UNLOCK_CNT 0");
      range_case(base + LoopUnlock, 32'h00FF_0400, 4'hF, "UNLOCK_CNT 255");
      range_case(base + LoopFreq, 32'h0000_0010, 4'hF, "FREQ_CNT 0");
      range_case(base + LoopFreq, 32'h0100_0010, 4'hF, "FREQ_CNT 1");
      range_case(base + LoopFreq, 32'h00FF_FFFF, 4'h7, "FREQ_THR with its count lane not strobed");
      range_case(base + LoopHold, 32'h0008_0000, 4'hF, "HOLD_STEP 0");
      range_case(base + LoopHold, 32'h0008_0001, 4'hF, "HOLD_STEP 1");
      range_case(base + LoopHold, 32'h0000_0100, 4'hF, "HOLD_STEP 256");
      range_case(base + LoopHold, 32'h0000_0000, 4'h1, "HOLD_STEP low lane 0 with 256");
      range_case(base + LoopHold, 32'h0000_0001, 4'hF, "HOLD_STEP 1");
      range_case(base + LoopHold, 32'h0000_0000, 4'h1, "HOLD_STEP low lane 0 with 1");
      range_case(base + LoopHold, 32'h001F_0000, 4'h4, "AVG_SHIFT alone");
    end

    // TAG_CFG is refused while tagging, and the helper domain keeps its settings
    program_tagging(4'h7, 10, 16, 4);
    @(helper_low);
    stop = '0;
    start_tagging();
    range_case(RegTagCfg, {5'd0, 3'd4, 8'd16, 3'd0, 5'd12, 4'd0, 4'h7}, 4'hF, "TAG_CFG NEXP 12 while tagging");
    range_case(RegTagCfg, regs.rw[RegTagCfg], 4'hF, "TAG_CFG unchanged while tagging");
    range_case(RegTagCfg, 32'h0, 4'h1, "TAG_CFG lane 0 while tagging");
    repeat (4) check_beat("tagging after refused TAG_CFG writes");
    stop_tagging();
    range_case(RegTagCfg, {5'd0, 3'd4, 8'd16, 3'd0, 5'd12, 4'd0, 4'h7}, 4'hF, "TAG_CFG NEXP 12 after tagging");
  endtask

  task automatic dac_strict_from_now();
    @(negedge clk);
    dac_model = '{dac_h_word, dac_m_word};
    foreach (dac_expected[loop]) dac_expected[loop].delete();
    dac_mode = DacStrict;
  endtask

  // pready_o during the system reset and an access in the first tick after it
  task automatic test_apb_reset();
    bit [31:0] data;
    bit err;
    watchdog_ticks = 60_000;
    power_up();
    program_tagging(4'h7, 10, 16, 4);
    wr(RegIrqEn, 32'h1FF);
    wr(RegHBase + LoopBias, 32'h4321);
    wr(RegSpH, 32'h77);
    start_tagging();
    repeat (2) check_beat("before the system reset");

    // a read held in its access phase through the reset completes in the first tick after it
    system_reset_access(20, AccessHeld, 1'b0, RegId, 32'h0, data, err);
    if (err !== 1'b0 || data !== IdValue) fail($sformatf("held ID read: 0x%08h pslverr %b", data, err));
    wait_status(StatusHsetBusy, 1'b0, 400, "bundle after the system reset");
    check_all("after a system reset with a held read");

    // a write whose setup is the last tick of the reset
    system_reset_access(10, AccessAfter, 1'b1, RegIrqEn, 32'h155, data, err);
    if (err !== 1'b0) fail("IRQ_EN write in the first tick after the reset refused");
    check_model_reg(RegIrqEn, "IRQ_EN written in the first tick after the reset");

    // a write held through the reset
    system_reset_access(10, AccessHeld, 1'b1, RegSpH, 32'h1234, data, err);
    if (err !== 1'b0) fail("held SP_H write refused");
    check_model_reg(RegSpH, "SP_H written through the reset");
    check_model_reg(RegIrqEn, "IRQ_EN back to reset");

    // a refused read and a read of STATUS in the first tick
    system_reset_access(10, AccessAfter, 1'b0, 12'h03C, 32'h0, data, err);
    if (err !== 1'b1 || data !== 32'h0) fail($sformatf("unmapped read after reset: 0x%08h pslverr %b", data, err));
    system_reset_access(10, AccessAfter, 1'b0, RegStatus, 32'h0, data, err);
    if (err !== 1'b0 || (data & ~(32'h1 << StatusHelperReady)) !== (32'h0080_0000 | LosAll))
      fail($sformatf("STATUS in the first tick after reset 0x%08h pslverr %b", data, err));
    wait_status(StatusHsetBusy, 1'b0, 400, "bundle after the system reset");
    check_all("after the resets");

    // tagging again after the resets
    program_tagging(4'h7, 10, 16, 4);
    start_tagging();
    repeat (3) check_beat("after the resets");
  endtask

  // system reset alone mid-traffic: DAC ports, the helper domain running on, no stale stamp
  task automatic test_sys_reset();
    bit [31:0] data;
    bit err;
    longint low_ticks;
    longint access_tick;
    watchdog_ticks = 150_000;
    power_up();
    wr(RegHBase + LoopBias, 32'h1234);
    wr(RegMBase + LoopBias, 32'hABCD);
    program_tagging(4'h7, 11, 40, 3);
    wr(RegSpH, 32'h123);
    wr(RegSpM, 32'h40);
    wr(RegAuxCfg, 32'h201);
    start_tagging();
    repeat (3) check_beat("before the system reset");

    // held past two stamps of every channel, released where no stamp is near
    wait_quiet(100, 100);
    low_ticks = (2 * beat + 100) * helper_period / Period;
    system_reset_access(low_ticks, AccessAfter, 1'b0, RegStatus, 32'h0, data, err, 1'b1);
    if (err !== 1'b0 || (data & ~(32'h1 << StatusHelperReady)) !== (32'h0080_0000 | LosAll))
      fail($sformatf("STATUS in the first tick after reset 0x%08h pslverr %b", data, err));
    expect_reg(RegStatus, 32'h1 << StatusHelperReady, 32'h1 << StatusHelperReady,
               "helper domain ready right after the system reset");
    wait_status(StatusHsetBusy, 1'b0, 400, "bundle after the system reset");
    check_all("after the system reset");
    wait_beats(2);
    check_all("two beats after the system reset");

    // the same settings again: tags continue the count, and the first stamps carry the overrun
    program_tagging(4'h7, 11, 40, 3);
    wr(RegSpH, 32'h123);
    wr(RegSpM, 32'h40);
    wr(RegAuxCfg, 32'h201);
    wr(RegIrqEn, 32'h1 << IrqTagErr);
    start_tagging();
    check_beat("first beat after the system reset");
    if (pd.overruns == 0) fail("testbench: no stamp was dropped during the system reset");
    repeat (4) check_beat("after the system reset");
    if (irq !== 1'b1) fail("irq_o low with TAG_ERR raised and enabled");

    // W1C of TAG_ERR through its own byte lane
    wait_quiet(100, 100);
    access_tick = now_tick() + 3;
    write_check(RegIrqRaw, 32'h0000_01FF, 4'h1, "W1C on lane 0", access_tick);
    check_model_reg(RegIrqRaw, "TAG_ERR kept by a lane 0 write");
    access_tick = now_tick() + 3;
    write_check(RegIrqRaw, 32'hFFFF_FFFF, 4'h2, "W1C on lane 1", access_tick);
    wait_ticks(3);
    if (irq_fall_tick != access_tick + 2)
      fail($sformatf("irq_o fell in tick %0d after the W1C in tick %0d", irq_fall_tick, access_tick));
    check_model_reg(RegIrqRaw, "TAG_ERR cleared");
    $display("METRIC overruns=%0d", pd.overruns);
  endtask

  // helper-domain reset alone mid-traffic with settings other than the defaults
  task automatic test_helper_reset();
    bit [31:0] status;
    longint release_time;
    longint edge3;
    longint ready_start;
    longint ready_tick;
    bit err;
    longint start;
    longint ready_ticks;
    watchdog_ticks = 200_000;

    // AUX has 25 ones per beat, so it gives stamps only with GLITCH at most 25
    high_units[2]  = 25;
    power_up();
    program_tagging(4'h7, 11, 20, 3);
    wr(RegSpH, 32'h155);
    wr(RegSpM, 32'h2AA);
    wr(RegAuxCfg, 32'h201);
    wr(RegIrqEn, 32'h1 << IrqLos);
    start_tagging();
    repeat (3) check_beat("before the helper reset");

    // reset mid-beat, with register traffic during it
    wait_quiet(100, 300);
    helper_reset_assert();
    wait_ticks(6);
    check_model_reg(RegStatus, "helper domain in reset");
    check_model_reg(RegIrqRaw, "helper domain in reset");
    if (irq !== 1'b1) fail("irq_o low after the LOS of the helper reset");
    range_case(RegTagCfg, TagCfgReset, 4'hF, "TAG_CFG during the helper reset");
    wr(RegSpH, 32'h0AB);
    wr(RegIrqRaw, 32'h1 << IrqLos);
    wait_ticks(200);
    check_readback("during the helper reset");

    // release where no channel is near an edge, then time HELPER_READY
    wait_quiet(100, 300);
    helper_reset_release();
    release_time = $time;
    start = now_tick();
    do rd(RegStatus, status); while (!status[StatusHelperReady] && now_tick() - start < 200);
    ready_ticks = now_tick() - start;
    // edge 3 after the release, then two system edges, or three with metastability
    edge3 = release_time + (helper_period - helper_period / 2) + 2 * helper_period;
    ready_start = FirstRise + (last_access.tick - 1) * Period;
    if (ready_start <= edge3 + Period || ready_start > edge3 + 6 * Period)
      fail($sformatf("HELPER_READY first read 1 in a tick starting %0d ps after helper edge 3", ready_start - edge3));
    $display("METRIC helper_ready_ticks=%0d", ready_ticks);
    repeat (4) check_beat("after the helper reset");
    check_model_reg(RegIrqRaw, "after the helper reset");

    // LOS_BEATS and NEXP as programmed: FB stopped loses its signal 3 * 2048 cycles after its last stamp
    wait_quiet(100, 300);
    set_stop(1, 1'b1);
    wait_los(1, 8 * 2048, "FB stopped after the helper reset");
    if (helper_count - last_close_edge[1] < 3 * 2048) fail("testbench: FB LOS earlier than 3 * 2048 cycles");
    check_model_reg(RegIrqRaw, "FB LOS");
    set_stop(1, 1'b0);
    repeat (3) check_beat("FB back");

    // the first tick in which HELPER_READY reads 1 is the one after the second
    // system edge after helper edge 3: a read in the tick before it and, after a
    // second reset, a TAG_EN write in that very tick
    for (int round = 0; round < 2; round++) begin
      wait_quiet(100, 300);
      helper_reset_assert();
      wait_ticks(10);
      if (round == 0) wr(RegCtrl, 32'h0);
      wait_quiet(100, 300);
      helper_reset_release();
      edge3 = $time + (helper_period - helper_period / 2) + 2 * helper_period;
      ready_tick = (edge3 - FirstRise) / Period + 1 + 2;
      if ((edge3 - FirstRise) % Period < 20 || (edge3 - FirstRise) % Period > Period - 20)
        $display("note: helper edge 3 within 20 ps of a system edge, HELPER_READY tick not checked");
      else if (round == 0) begin
        transfer_at(ready_tick - 1, 1'b0, RegStatus, 32'h0, 4'h0, status, err);
        if (status[StatusHelperReady]) fail("HELPER_READY read 1 in the tick before the second system edge");
        transfer_at(ready_tick + 2, 1'b0, RegStatus, 32'h0, 4'h0, status, err);
        if (!status[StatusHelperReady]) fail("HELPER_READY read 0 after the second system edge");
      end else begin
        write_then_read(ready_tick, RegCtrl, 32'h1, 4'hF, RegStatus, status);
        if (!status[StatusHelperReady])
          fail($sformatf("STATUS 0x%08h two ticks after the first tick of HELPER_READY", status));
      end
    end
    if (!regs.tag_en()) begin
      fail("testbench: TAG_EN not written in the first tick of HELPER_READY");
      wr(RegCtrl, 32'h1);
    end
    wait_status(StatusHsetBusy, 1'b0, 400, "bundle after the helper reset");
    repeat (4) check_beat("tagging enabled right after the helper reset");
  endtask

  // measured against the model's LOS expiry, in helper cycles
  task automatic wait_los(int ch, longint max_edges, string what);
    bit [31:0] status;
    longint start;
    longint late;
    start = helper_count;
    do rd(RegStatus, status); while (!status[StatusLos+ch] && helper_count - start < max_edges);
    if (!status[StatusLos+ch]) begin
      fail($sformatf("%s: LOS[%0d] not reported", what, ch));
      return;
    end
    late = helper_count - los_rise_count[ch];
    $display("METRIC los_%0d_late_edges=%0d", ch, late);
    if (!tagger[ch].los || late < -2 || late > 8)
      fail($sformatf("%s: LOS[%0d] read %0d helper cycles after the model's expiry", what, ch, late));
  endtask

  // irq_o after an enable in tick access_tick, with its raw bit already set
  task automatic enable_irq(int bit_index, string what);
    longint access_tick;
    wait_ticks(2);
    access_tick = now_tick() + 3;
    write_check(RegIrqEn, regs.rw[RegIrqEn] | (32'h1 << bit_index), 4'hF, what, access_tick);
    wait_ticks(3);
    if (irq_rise_tick != access_tick + 2)
      fail($sformatf("%s: irq_o rose in tick %0d after the enable in tick %0d", what, irq_rise_tick, access_tick));
  endtask

  // W1C of one raw bit, with irq_o falling when no other enabled bit is set
  task automatic clear_irq(int bit_index, string what);
    longint access_tick;
    bit others;
    others = |(model_raw() & regs.rw[RegIrqEn] & ~(32'h1 << bit_index));
    wait_ticks(2);
    access_tick = now_tick() + 3;
    write_check(RegIrqRaw, 32'h1 << bit_index, 4'hF, what, access_tick);
    if (bit_index == IrqLos) model_raw_los = 1'b0;
    wait_ticks(3);
    if (!others && regs.rw[RegIrqEn][bit_index] && irq_fall_tick != access_tick + 2)
      fail($sformatf("%s: irq_o fell in tick %0d after the W1C in tick %0d", what, irq_fall_tick, access_tick));
    check_model_reg(RegIrqRaw, what);
    check_model_reg(RegIrqStatus, what);
  endtask

  // raw bit seen, enable and irq_o, IRQ_STATUS, W1C
  task automatic irq_cycle(int bit_index, string what);
    bit [31:0] raw;
    rd(RegIrqRaw, raw);
    if (!raw[bit_index]) fail($sformatf("%s: IRQ_RAW[%0d] not set", what, bit_index));
    if ((regs.rw[RegIrqEn] & raw) == 0 && irq !== 1'b0) fail($sformatf("%s: irq_o set with nothing enabled", what));
    enable_irq(bit_index, what);
    expect_reg(RegIrqStatus, raw & regs.rw[RegIrqEn], 32'hFFFF_FFFF, what);
    clear_irq(bit_index, what);
    write_check(RegIrqEn, 32'h0, 4'hF, what);
  endtask

  // helper resets in the low half of helper cycles 2 to 9 after the edge of the
  // sample that closed a REF window, so the stamp is still in the tagger or in its
  // crossing: it is either used before HELPER_READY falls or not at all
  task automatic test_helper_reset_stamp();
    bit [31:0] value;
    int delivered;
    int discarded;
    watchdog_ticks = 150_000;
    power_up();
    program_tagging(4'h7, 11, 20, 3);
    wr(RegSpH, 32'h155);
    wr(RegAuxCfg, 32'h201);
    start_tagging();
    repeat (3) check_beat("before the helper resets");
    delivered = 0;
    discarded = 0;
    for (int delay = 2; delay <= 9; delay++) begin
      longint closed;
      closed = stamps_closed[0];
      wait (stamps_closed[0] > closed);
      #(last_close_time[0] + delay * helper_period + helper_period / 2 - $time);
      rst_dmtd_n = 1'b0;
      helper_down();
      for (int ch = 0; ch < NumCh; ch++) pd_before_ref.lost(ch);
      wait_ticks(20);
      rd(RegStamp0, value);
      if (value == pd.stamp_reg[0]) begin
        delivered++;
      end else if (value == pd_before_ref.stamp_reg[0]) begin
        pd = pd_before_ref;
        discarded++;
      end else begin
        fail($sformatf("STAMP0 0x%05h after a helper reset %0d cycles after a REF stamp", value, delay));
      end
      check_readback($sformatf("helper reset %0d cycles after a REF stamp", delay));
      wait_ticks(30);
      wait_quiet(100, 300);
      helper_reset_release();
      repeat (2) check_beat($sformatf("after the helper reset %0d cycles after a REF stamp", delay));
    end
    $display("METRIC stamps_delivered=%0d stamps_discarded=%0d", delivered, discarded);
  endtask

  // bundles that meet: TAG_EN set, cleared, TAG_CFG changed and TAG_EN set again
  // while the first bundle is in flight, and a helper reset during a transfer.
  // The helper domain's N and LOS_BEATS show in the LOS time of a stopped input.
  task automatic stop_aux_for_los(string what);
    wait_quiet(100, 300);
    set_stop(2, 1'b1);
    wait_los(2, 10 * 4096, what);
    set_stop(2, 1'b0);
    repeat (2) check_beat(what);
  endtask

  task automatic test_bundle_collisions();
    longint first;
    watchdog_ticks = 200_000;
    power_up();
    program_tagging(4'h7, 10, 16, 4);
    wait_quiet(100, 300);
    first = now_tick() + 3;
    write_check(RegCtrl, 32'h1, 4'hF, "TAG_EN set", first);
    write_check(RegCtrl, 32'h0, 4'hF, "TAG_EN cleared in flight", first + 3);
    write_check(RegTagCfg, {5'd0, 3'd2, 8'd16, 3'd0, 5'd12, 4'd0, 4'h7}, 4'hF, "TAG_CFG in flight", first + 6);
    write_check(RegCtrl, 32'h1, 4'hF, "TAG_EN set again in flight", first + 9);
    wait_status(StatusHsetBusy, 1'b0, 400, "bundles in flight");
    repeat (3) check_beat("after the bundles in flight");
    stop_aux_for_los("N = 2^12 and LOS_BEATS 2 from the second bundle");

    // a helper reset just after a bundle left
    wait_quiet(100, 300);
    stop_tagging();
    program_tagging(4'h7, 11, 16, 3);
    wait_quiet(100, 300);
    first = now_tick() + 3;
    write_check(RegCtrl, 32'h1, 4'hF, "TAG_EN set before a helper reset", first);
    at_tick(first + 2);
    rst_dmtd_n = 1'b0;
    helper_down();
    wait_ticks(40);
    wait_quiet(100, 300);
    helper_reset_release();
    wait_status(StatusHsetBusy, 1'b0, 400, "bundle after the helper reset");
    repeat (3) check_beat("bundle sent again after the helper reset");
    stop_aux_for_los("N = 2^11 and LOS_BEATS 3 after the helper reset");
  endtask

  // LOS from a stopped input, with the enable, W1C and lanes
  task automatic test_irq_los();
    bit [31:0] raw;
    watchdog_ticks = 150_000;
    power_up();
    program_tagging(4'h7, 10, 16, 2);

    // AUX has no input when tagging starts, so its LOS rises 2N cycles later
    stop[2] = 1'b1;
    start_tagging();
    wait_los(2, 3 * 2048, "AUX without input");
    check_model_reg(RegIrqRaw, "AUX without input");
    if (irq !== 1'b0) fail("irq_o set with LOS disabled");
    enable_irq(IrqLos, "LOS enable");
    write_check(RegIrqRaw, 32'hFFFF_FFFF, 4'hE, "W1C on lanes 1 to 3");
    check_model_reg(RegIrqRaw, "LOS kept by a W1C without its lane");
    clear_irq(IrqLos, "LOS");

    // AUX back, then REF stopped mid-traffic
    set_stop(2, 1'b0);
    repeat (3) check_beat("AUX back");
    wait_quiet(100, 300);
    set_stop(0, 1'b1);
    wait_los(0, 3 * 2048, "REF stopped");
    check_readback("REF stopped");
    if (irq !== 1'b1) fail("irq_o low after the LOS of REF");
    clear_irq(IrqLos, "LOS of REF");
    set_stop(0, 1'b0);
    repeat (4) check_beat("REF back");

    // clearing TAG_EN sets every LOS bit without an interrupt
    wait_quiet(100, 300);
    stop_tagging();
    wait_ticks(20);
    check_model_reg(RegStatus, "tagging off");
    check_model_reg(RegIrqRaw, "tagging off");

    // a channel disabled in CH_EN reads LOS and raises nothing
    program_tagging(4'h3, 10, 16, 2);
    start_tagging();
    repeat (3) check_beat("AUX disabled");
    write_check(RegIrqEn, 32'h0);
  endtask

  // TAG_ERR and the counters: glitches from a short high time, overruns from a long system reset
  task automatic test_counters();
    bit [31:0] data;
    longint access_tick;
    watchdog_ticks = 200_000;
    power_up();

    // with GLITCH 200 the AUX windows of 100 ones are abandoned, and the
    // stamp after the input returns carries the glitch flag
    program_tagging(4'h7, 10, 200, 2);
    start_tagging();
    repeat (2) check_beat("before the glitches");
    for (int episode = 0; episode < 3; episode++) begin
      wait_quiet(300, 100);
      high_units[2] = 100;
      wait_beats(3);
      check_beat("AUX windows abandoned");
      wait_quiet(300, 100);
      high_units[2] = beat / 2;
      repeat (2) check_beat("AUX edges back");
    end
    $display("METRIC glitches=%0d abandoned=%0d", pd.glitches, tagger[2].abandoned);
    if (pd.glitches != 3) fail($sformatf("testbench: %0d glitch stamps, 3 planned", pd.glitches));

    // overruns from stamps dropped during a long system reset
    wait_quiet(300, 100);
    system_reset((2 * beat + 100) * helper_period / Period, 1'b1);
    wait_status(StatusHsetBusy, 1'b0, 400, "bundle after the system reset");
    program_tagging(4'h7, 10, 200, 2);
    start_tagging();
    repeat (2) check_beat("after the overruns");
    irq_cycle(IrqTagErr, "TAG_ERR");

    // more glitches, then COUNT_CLEAR without and with its lane
    wait_quiet(300, 100);
    high_units[2] = 100;
    wait_beats(3);
    wait_quiet(300, 100);
    high_units[2] = beat / 2;
    repeat (2) check_beat("glitch after the reset");
    write_check(RegCmd, 32'hFFFF_FFFF, 4'hE, "COUNT_CLEAR without its lane");
    check_model_reg(RegEvents, "COUNT_CLEAR without its lane");
    wait_quiet(300, 100);
    access_tick = now_tick() + 3;
    write_then_read(access_tick, RegCmd, 32'h1, 4'h1, RegEvents, data);
    if (data !== 32'h0) fail($sformatf("EVENTS 0x%08h in the second tick after COUNT_CLEAR", data));
    check_model_reg(RegEvents, "after COUNT_CLEAR");
    repeat (2) check_beat("after COUNT_CLEAR");
  endtask

  // COUNT_CLEAR against a counted stamp. One AUX window is abandoned, and the
  // next AUX stamp carries the glitch flag. Its count tick is found by reading
  // EVENTS at ticks after its delivery tick, then clears are placed around it.
  task automatic glitch_stamp(output longint delivery_tick);
    longint abandoned;
    longint taken;
    wait_quiet(300, 100);
    abandoned = tagger[2].abandoned;
    high_units[2] = 100;

    // polled at helper edges, because Verilator evaluates a wait on a class member
    // from time 0, before the model object exists
    while (tagger[2].abandoned <= abandoned) @(negedge clk_dmtd);
    wait_quiet(300, 100);
    high_units[2] = beat / 2;
    taken = stamps_taken[2];
    wait (stamps_taken[2] > taken);
    delivery_tick = (last_close_time[2] + 4 * helper_period - FirstRise) / Period + 1 + 3;
  endtask

  task automatic test_count_clear();
    longint delivery;
    longint first_seen;
    longint count_tick;
    longint offsets[3] = '{-1, 0, 1};
    bit [31:0] data;
    bit err;
    watchdog_ticks = 200_000;
    power_up();
    program_tagging(4'h7, 10, 200, 4);
    start_tagging();
    repeat (2) check_beat("before the glitches");

    // the first tick in which EVENTS shows the count, the count tick one before it
    first_seen = -1;
    for (int offset = 0; offset <= 8 && first_seen < 0; offset++) begin
      glitch_stamp(delivery);
      transfer_at(delivery + offset, 1'b0, RegEvents, 32'h0, 4'h0, data, err);
      if (data[31:16] == 16'(pd.glitches)) first_seen = offset;
      else if (data[31:16] != 16'(pd.glitches - 1)) fail($sformatf("EVENTS 0x%08h while a glitch was counted", data));
    end
    if (first_seen < 0) begin
      fail("glitch count not seen within 8 ticks of the stamp delivery");
      return;
    end
    $display("METRIC glitch_count_seen_after_delivery_ticks=%0d", first_seen);
    count_tick = first_seen - 1;

    // a second stamp must show it at the same offset
    glitch_stamp(delivery);
    transfer_at(delivery + count_tick, 1'b0, RegEvents, 32'h0, 4'h0, data, err);
    if (data[31:16] != 16'(pd.glitches - 1)) fail("glitch count seen earlier than on the stamp before");
    check_model_reg(RegEvents, "glitch count");

    // the tick between the clear's access phase and its effect falls before, on
    // and after the count tick: the count survives the first two
    foreach (offsets[i]) begin
      glitch_stamp(delivery);
      write_check(RegCmd, 32'h1, 4'h1, "COUNT_CLEAR", delivery + count_tick + offsets[i] - 1);
      pd.glitches = offsets[i] <= 0 ? 1 : 0;
      wait_ticks(3);
      check_model_reg(RegEvents, $sformatf("COUNT_CLEAR with its tick between %0d from the count", offsets[i]));
    end
  endtask

  // AUX blocks and AUX_DONE, and a block restarted by a new AUX_EXP
  task automatic test_irq_aux();
    watchdog_ticks = 200_000;
    power_up();
    program_tagging(4'h7, 10, 16, 4);
    wr(RegAuxCfg, 32'h202);
    start_tagging();
    while (pd.aux_blocks == 0) check_beat("first AUX block");
    check_readback("first AUX block");
    irq_cycle(IrqAuxDone, "AUX_DONE");

    // two samples into a block, a new AUX_EXP restarts it, and the same value does not
    while (pd.aux_samples != 2) check_beat("AUX samples");
    wr(RegAuxCfg, 32'h203);
    check_readback("AUX_EXP 3");
    while (pd.aux_samples != 3) check_beat("AUX samples");
    wr(RegAuxCfg, 32'h203);
    while (pd.aux_blocks < 3) check_beat("AUX blocks at AUX_EXP 3");
    check_readback("AUX blocks at AUX_EXP 3");
    irq_cycle(IrqAuxDone, "AUX_DONE at AUX_EXP 3");

    // an AUX phase that straddles the wrap
    wait_quiet(300, 100);
    phase[2] = phase[0] + 512;
    wr(RegAuxCfg, 32'h202);
    repeat (10) check_beat("AUX at half a beat");
    $display("METRIC aux_blocks=%0d aux_mean=%0d", pd.aux_blocks, pd.aux_mean);
  endtask

  // HELPER_LOST from a stopped helper clock
  task automatic stop_helper(int beats);
    @(helper_low);
    helper_on = 1'b0;
    repeat (beats * beat) @(helper_low);
    helper_on = 1'b1;
  endtask

  task automatic test_helper_lost();
    longint last_ref;
    longint expected;
    longint late;
    bit [31:0] status;
    watchdog_ticks = 400_000;
    power_up();
    program_tagging(4'h7, 10, 16, 2);
    wr(RegWdTicks, 32'd12_000);
    wr(RegIrqEn, 32'h1 << IrqLos);
    start_tagging();
    repeat (3) check_beat("before the helper stops");

    // the REF count expires first, WD_TICKS after its last stamp reached the system domain
    wait_quiet(300, 100);
    last_ref = (last_close_time[0] + 4 * helper_period - FirstRise) / Period + 1 + 3;
    fork
      stop_helper(6);
      begin
        wait (irq === 1'b1);
        @(negedge clk);
        #1;
        late = irq_rise_tick - (last_ref + 12_000 + 3);
        $display("METRIC helper_lost_irq_late_ticks=%0d", late);
        if (late < -4 || late > 8)
          fail($sformatf(
               "irq_o for HELPER_LOST in tick %0d, %0d ticks off WD_TICKS after the last REF stamp", irq_rise_tick, late
               ));
        helper_lost   = 1'b1;
        model_raw_los = 1'b1;
        for (int ch = 0; ch < NumCh; ch++) pd.lost(ch);
        check_model_reg(RegStatus, "helper clock stopped");
        check_model_reg(RegIrqRaw, "helper clock stopped");
        clear_irq(IrqLos, "HELPER_LOST");
      end
    join
    repeat (4) check_beat("helper clock back");

    // WD_TICKS 0 disables the watchdog
    wr(RegWdTicks, 32'd0);
    wait_quiet(300, 100);
    stop_helper(6);
    check_model_reg(RegStatus, "helper stopped without the watchdog");
    check_model_reg(RegIrqRaw, "helper stopped without the watchdog");
    repeat (3) check_beat("helper clock back without the watchdog");

    // REF losing its signal is not watched, so FB alone keeps the watchdog quiet
    wr(RegWdTicks, 32'd12_000);
    wait_quiet(300, 100);
    set_stop(0, 1'b1);
    wait_beats(6);
    check_model_reg(RegStatus, "REF stopped with the watchdog on");
    if (helper_lost) fail("testbench: HELPER_LOST modelled with REF stopped");
    clear_irq(IrqLos, "LOS of REF with the watchdog on");
    set_stop(0, 1'b0);
    repeat (3) check_beat("REF back with the watchdog on");

    // a helper reset while the helper clock is stopped clears HELPER_LOST
    wait_quiet(300, 100);
    fork
      begin
        @(helper_low);
        helper_on = 1'b0;
      end
      begin
        wait (irq === 1'b1);
        @(negedge clk);
        #1;
        helper_lost   = 1'b1;
        model_raw_los = 1'b1;
        for (int ch = 0; ch < NumCh; ch++) pd.lost(ch);
        check_model_reg(RegStatus, "helper clock stopped before a helper reset");
        rst_dmtd_n = 1'b0;
        helper_down();
        helper_lost = 1'b0;
        wait_ticks(4);
        check_model_reg(RegStatus, "helper reset with the helper clock stopped");
        clear_irq(IrqLos, "HELPER_LOST before a helper reset");
      end
    join
    repeat (6 * beat) @(helper_low);
    helper_on = 1'b1;
    wait_ticks(40);
    wait_quiet(300, 100);
    helper_reset_release();
    repeat (3) check_beat("after the helper reset with the helper clock stopped");

    // clearing TAG_EN clears HELPER_LOST
    wait_quiet(300, 100);
    fork
      stop_helper(6);
      begin
        wait (irq === 1'b1);
        @(negedge clk);
        #1;
        helper_lost   = 1'b1;
        model_raw_los = 1'b1;
        for (int ch = 0; ch < NumCh; ch++) pd.lost(ch);
        check_model_reg(RegStatus, "helper clock stopped again");
        wr(RegCtrl, 32'h0);
        wait_ticks(2);
        check_model_reg(RegStatus, "TAG_EN cleared with the helper clock stopped", ~(32'h1 << StatusHsetBusy));
      end
    join
    start_tagging();
    repeat (3) check_beat("tagging after HELPER_LOST was cleared");
  endtask

  // the loop sources with zero gains, so every DAC load carries BIAS
  task automatic wait_raw_beats(int bit_index, int beats, string what);
    bit [31:0] raw;
    int count;
    count = 0;
    do begin
      check_beat(what);
      rd(RegIrqRaw, raw);
      count++;
    end while (!raw[bit_index] && count < beats);
    if (!raw[bit_index]) fail($sformatf("%s: IRQ_RAW[%0d] not raised in %0d beats", what, bit_index, beats));
  endtask

  task automatic test_irq_loops();
    bit [31:0] status;
    watchdog_ticks = 250_000;
    power_up();
    dac_mode = DacBias;
    status_free = 32'h0040_7F7F;
    raw_free = 32'h6F;
    program_tagging(4'h7, 10, 16, 4);
    wr(RegSpH, 32'h10);
    start_tagging();

    // HELPER: FREQ hands over after one passing update and locks after one more
    wr(RegHBase + LoopFreq, 32'h010F_FFFF);
    wr(RegHBase + LoopLock, 32'h0001_FFFF);
    wr(RegHBase + LoopUnlock, 32'h0001_FFFF);
    wr(RegHBase + LoopCtrl, 32'h1);
    wait_raw_beats(IrqHLock, 6, "H_LOCK");
    rd(RegStatus, status);
    if (status[1:0] != 2'd2 || !status[2]) fail($sformatf("STATUS 0x%08h after H_LOCK", status));
    irq_cycle(IrqHLock, "H_LOCK");
    wr(RegHBase + LoopUnlock, 32'h0001_0000);
    wait_raw_beats(IrqHUnlock, 6, "H_UNLOCK");
    irq_cycle(IrqHUnlock, "H_UNLOCK");
    wr(RegHBase + LoopCtrl, 32'h0);
    wait_ticks(200);
    rd(RegStatus, status);
    if (status[6:0] != 0) fail($sformatf("STATUS 0x%08h after HELPER was disabled", status));

    // MAIN beside a HELPER that is off, as HELPER_EXT allows
    wr(RegCtrl, 32'h5);
    wr(RegSlew, 32'h0);
    wr(RegMBase + LoopFreq, 32'h010F_FFFF);
    wr(RegMBase + LoopLock, 32'h0001_FFFF);
    wr(RegMBase + LoopUnlock, 32'h0001_FFFF);
    wr(RegMBase + LoopCtrl, 32'h1);
    wait_raw_beats(IrqMLock, 6, "M_LOCK");
    irq_cycle(IrqMLock, "M_LOCK");

    // a new target with SLEW 0 is reached at the next update
    wr(RegSpM, 32'h5);
    wait_raw_beats(IrqShiftDone, 4, "SHIFT_DONE");
    check_model_reg(RegSpMNow, "SP_M_NOW after SHIFT_DONE");
    irq_cycle(IrqShiftDone, "SHIFT_DONE");

    // FB sits 60 cycles behind REF, so e_m is 55 and fails an unlock threshold of 0
    wr(RegMBase + LoopUnlock, 32'h0001_0000);
    wait_raw_beats(IrqMUnlock, 6, "M_UNLOCK");
    irq_cycle(IrqMUnlock, "M_UNLOCK");
    wr(RegMBase + LoopUnlock, 32'h0001_FFFF);
    wait_raw_beats(IrqMLock, 6, "M_LOCK again");

    // the HOLD bit takes MAIN into HOLD with HOLDOVER
    wr(RegMBase + LoopCtrl, 32'h3);
    wait_raw_beats(IrqHoldover, 3, "HOLDOVER");
    rd(RegStatus, status);
    if (status[9:8] != 2'd3) fail($sformatf("STATUS 0x%08h, MAIN not in HOLD", status));
    irq_cycle(IrqHoldover, "HOLDOVER");
    write_check(RegIrqRaw, 32'h1FF);
    pd.raw_events = 0;
    wr(RegMBase + LoopCtrl, 32'h0);
    wait_ticks(200);
  endtask

  // wide values: HELPER in FREQ with a large Kf integrates F_H = 1000 - 4096 on
  // every REF update, so bits 39:32 of i change from one update to the next
  task automatic test_wide_values();
    longint integ;
    longint shifted;
    longint step;
    longint limit;
    longint updates;
    bit [31:0] latched;
    bit [31:0] value;
    bit [15:0] word;
    bit i_sat;
    watchdog_ticks = 150_000;
    power_up();
    dac_mode = DacOff;
    status_free = 32'h0040_7F7F;
    program_tagging(4'h7, 12, 16, 4);
    wr(RegHBase + LoopKf, 32'h00FF_FFFF);
    start_tagging();
    repeat (2) check_beat("before HELPER is enabled");
    wait_quiet(100, 300);
    wr(RegHBase + LoopCtrl, 32'h1);
    updates = pd.h_updates;
    integ   = 0;
    latched = 0;
    i_sat   = 0;
    limit   = longint'(1) <<< 39;
    for (int b = 0; b < 14; b++) begin
      check_beat("HELPER in FREQ");

      // one FREQ update per REF update since the enable
      while (updates < pd.h_updates) begin
        step = pd.f_h * longint'(32'h00FF_FFFF);
        integ += step;
        i_sat = integ >= limit || integ < -limit;
        if (integ >= limit) integ = limit - 1;
        if (integ < -limit) integ = -limit;
        updates++;
      end
      shifted = integ >>> 24;
      word = 16'(32768 + shifted);
      // a refused read of H_I_LO and a write to it latch nothing
      rd(RegHState + StateILo + 12'h1, value, 1'b1);
      write_check(RegHState + StateILo, 32'hFFFF_FFFF, 4'hF, "H_I_LO");
      expect_reg(RegHState + StateIHi, latched, 32'hFFFF_FFFF, "H_I_HI as latched by the previous H_I_LO read");
      expect_reg(RegHState + StateILo, integ[31:0], 32'hFFFF_FFFF, "H_I_LO");
      latched = {{24{integ[39]}}, integ[39:32]};
      expect_reg(RegHState + StateIHi, latched, 32'hFFFF_FFFF, "H_I_HI after H_I_LO");
      expect_reg(RegHState + StateDac, 32'(word), 32'hFFFF_FFFF, "H_DAC");
      if (dac_h_word !== word) fail($sformatf("HELPER DAC word 0x%04h, expected 0x%04h", dac_h_word, word));
      rd(RegStatus, value);
      if (value[6:0] != {3'b000, i_sat, 1'b0, 2'd1})
        fail($sformatf("STATUS 0x%08h with HELPER in FREQ, I_SAT %0b expected", value, i_sat));
      expect_reg(RegMState + StateILo, 32'h0, 32'hFFFF_FFFF, "M_I_LO");
      expect_reg(RegMState + StateIHi, 32'h0, 32'hFFFF_FFFF, "M_I_HI");
    end
    if (!i_sat) fail("testbench: the integrator did not reach its limit");

    // MAIN in FREQ takes one f_m of 300 from a step of FB, and its reads leave H_I_HI alone
    wr(RegMBase + LoopKf, 32'h00FF_FFFF);
    wait_quiet(100, 300);
    wr(RegMBase + LoopCtrl, 32'h1);
    pd.f_m_log.delete();
    repeat (2) check_beat("MAIN in FREQ");
    wait_quiet(300, 100);
    phase[1] = phase[1] + 300;
    repeat (3) check_beat("MAIN after a step of FB");
    integ = 0;
    foreach (pd.f_m_log[u]) integ += pd.f_m_log[u] * longint'(32'h00FF_FFFF);
    if (integ == 0) fail("testbench: no MAIN update with a frequency error");
    shifted = integ >>> 24;
    word = 16'(32768 + shifted);
    expect_reg(RegMState + StateILo, integ[31:0], 32'hFFFF_FFFF, "M_I_LO");
    expect_reg(RegMState + StateIHi, {{24{integ[39]}}, integ[39:32]}, 32'hFFFF_FFFF, "M_I_HI after M_I_LO");
    expect_reg(RegMState + StateDac, 32'(word), 32'hFFFF_FFFF, "M_DAC");
    if (dac_m_word !== word) fail($sformatf("MAIN DAC word 0x%04h, expected 0x%04h", dac_m_word, word));
    expect_reg(RegHState + StateIHi, latched, 32'hFFFF_FFFF, "H_I_HI after MAIN reads");
    wr(RegMBase + LoopCtrl, 32'h0);

    // back to OFF: i cleared and BIAS loaded
    wr(RegHBase + LoopCtrl, 32'h0);
    wait_ticks(100);
    expect_reg(RegHState + StateILo, 32'h0, 32'hFFFF_FFFF, "H_I_LO after OFF");
    expect_reg(RegHState + StateIHi, 32'h0, 32'hFFFF_FFFF, "H_I_HI after OFF");
    expect_reg(RegHState + StateDac, 32'h8000, 32'hFFFF_FFFF, "H_DAC after OFF");
    rd(RegStatus, value);
    if (value[6:0] != 0) fail($sformatf("STATUS 0x%08h with HELPER off", value));
  endtask

  // W1C in the tick in which LOS is raised by a helper reset: the bit stays 1
  task automatic helper_reset_aligned(output longint fall_tick);
    @(posedge clk);
    #(Period / 3);
    rst_dmtd_n = 1'b0;
    fall_tick  = now_tick();
    helper_down();
  endtask

  task automatic recover_helper();
    wait_ticks(30);
    wait_quiet(100, 300);
    helper_reset_release();
    repeat (2) check_beat("after the helper reset");
  endtask

  task automatic test_w1c_collision();
    longint fall_tick;
    longint set_offset;
    longint access_tick;
    bit [31:0] data;
    bit err;
    watchdog_ticks = 150_000;
    power_up();
    program_tagging(4'h7, 10, 16, 4);
    wr(RegIrqEn, 32'h1 << IrqLos);
    start_tagging();
    repeat (2) check_beat("before the helper resets");

    // the tick from which IRQ_RAW.LOS reads 1, one before irq_o rises
    wait_quiet(100, 300);
    helper_reset_aligned(fall_tick);
    wait (irq === 1'b1);
    @(negedge clk);
    #1;
    set_offset = irq_rise_tick - 1 - fall_tick;
    $display("METRIC los_raw_after_fall_ticks=%0d", set_offset);
    if (set_offset < 2 || set_offset > 6)
      fail($sformatf("IRQ_RAW.LOS set %0d ticks after the helper reset fell", set_offset));
    clear_irq(IrqLos, "LOS of the first helper reset");
    recover_helper();

    // the raw bit reads 0 in the tick before and 1 in its first tick
    wait_quiet(100, 300);
    helper_reset_aligned(fall_tick);
    transfer_at(fall_tick + set_offset - 1, 1'b0, RegIrqRaw, 32'h0, 4'h0, data, err);
    if (data[IrqLos] !== 1'b0) fail("IRQ_RAW.LOS read 1 in the tick before the one irq_o gives");
    transfer_at(fall_tick + set_offset + 2, 1'b0, RegIrqRaw, 32'h0, 4'h0, data, err);
    if (data[IrqLos] !== 1'b1) fail("IRQ_RAW.LOS read 0 after it was set");
    clear_irq(IrqLos, "LOS of the second helper reset");
    recover_helper();

    // W1C in the event tick: the set wins
    wait_quiet(100, 300);
    helper_reset_aligned(fall_tick);
    access_tick = fall_tick + set_offset - 1;
    write_check(RegIrqRaw, 32'h1 << IrqLos, 4'hF, "W1C in the event tick", access_tick);
    model_raw_los = 1'b1;
    wait_ticks(4);
    check_model_reg(RegIrqRaw, "W1C in the tick LOS fires");
    if (irq !== 1'b1) fail("irq_o low after a W1C that met the LOS event");
    clear_irq(IrqLos, "LOS after the collision");
    recover_helper();

    // W1C in the first tick the bit reads 1 clears it
    wait_quiet(100, 300);
    helper_reset_aligned(fall_tick);
    access_tick = fall_tick + set_offset;
    write_check(RegIrqRaw, 32'h1 << IrqLos, 4'hF, "W1C one tick after the event", access_tick);
    model_raw_los = 1'b0;
    wait_ticks(4);
    check_model_reg(RegIrqRaw, "W1C one tick after the event");
    recover_helper();

    // HELPER_READY still reads 1 in the tick after the reset falls, and 0 from the second system edge
    for (int late = 1; late <= 2; late++) begin
      wait_quiet(100, 300);
      fall_tick = now_tick() + 4;
      fork
        begin
          at_tick(fall_tick - 1);
          @(posedge clk);
          #(Period / 3);
          rst_dmtd_n = 1'b0;
          helper_down();
        end
        transfer_at(fall_tick + late, 1'b0, RegStatus, 32'h0, 4'h0, data, err);
      join
      if (data[StatusHelperReady] !== (late == 1))
        fail($sformatf("HELPER_READY %0b in the tick %0d after the helper reset fell", data[StatusHelperReady], late));
      clear_irq(IrqLos, "LOS of a helper reset");
      recover_helper();
    end

  endtask

  // stamps of several channels in one tick pair REF first
  task automatic test_same_tick();
    watchdog_ticks = 150_000;
    phase = '{default: 100};
    power_up();
    program_tagging(4'h7, 10, 16, 4);
    wr(RegSpM, 32'h5);
    wr(RegAuxCfg, 32'h200);
    start_tagging();
    repeat (6) check_beat("REF, FB and AUX in one tick");
    if (pd.e_m != -5 || pd.aux_mean != 0) fail("testbench: same-tick pairing not as planned");

    // FB and AUX ahead of REF pair with the REF stamp of the previous beat
    wait_quiet(100, 300);
    phase[1] = 70;
    phase[2] = 40;
    repeat (6) check_beat("FB and AUX before REF");
    $display("METRIC e_m=%0d aux_mean=%0d", pd.e_m, pd.aux_mean);
  endtask

  // tagging over a number of beats at the NEXP of the plusarg
  task automatic test_tagging();
    int nexp;
    int beats;
    nexp  = 10;
    beats = 20;
    void'($value$plusargs("NEXP=%d", nexp));
    void'($value$plusargs("BEATS=%d", beats));
    watchdog_ticks = (beats + 12) * beat * helper_period / Period + 20_000;
    power_up();
    program_tagging(4'h7, nexp, 24, 4);
    wr(RegSpH, $urandom);
    wr(RegSpM, $urandom);
    wr(RegAuxCfg, 32'h201);
    start_tagging();
    for (int b = 0; b < beats; b++) begin
      check_beat($sformatf("beat %0d", b));
      if (b % 5 == 4) begin
        wr(RegSpH, $urandom);
        wr(RegSpM, $urandom);
      end
    end

    // off and on again: the first stamps are previous stamps only
    wait_quiet(100, 300);
    stop_tagging();
    check_readback("tagging off");
    start_tagging();
    repeat (4) check_beat("tagging on again");
    $display("METRIC h_updates=%0d m_updates=%0d aux_blocks=%0d", pd.h_updates, pd.m_updates, pd.aux_blocks);
  endtask

  // random initial state, then both resets
  task automatic test_rand_init();
    watchdog_ticks = 80_000;
    power_up();
    check_reset_values("after a random start", 32'h0010_0000 | LosAll);
    program_tagging(4'h7, 10, 16, 4);
    wr(RegAuxCfg, 32'h201);
    start_tagging();
    repeat (5) check_beat("after a random start");
  endtask

  // HELPER_LOST set by the watchdog, as the model sees it
  function automatic void watchdog_fired();
    for (int ch = 0; ch < NumCh; ch++) if (channel_watched(ch)) pd.lost(ch);
    helper_lost   = 1'b1;
    model_raw_los = 1'b1;
  endfunction

  task automatic stop_helper_clock();
    @(helper_low);
    helper_on = 1'b0;
  endtask

  // HELPER_LOST cleared by the stamps that follow the restart
  task automatic restart_helper_clock(string what);
    wr(RegWdTicks, 32'd0);
    @(helper_low);
    helper_on = 1'b1;
    repeat (3) check_beat({what, ": helper clock back"});
  endtask

  // STATUS.HELPER_LOST or IRQ_RAW.LOS read in a planned tick after a write of WD_TICKS
  task automatic lost_read(longint write_tick, longint offset, bit [11:0] addr, bit expected, string what);
    bit [31:0] data;
    bit err;
    bit seen;
    transfer_at(write_tick + offset, 1'b0, addr, 32'h0, 4'h0, data, err);
    seen = (addr == RegStatus) ? data[StatusHelperLost] : data[IrqLos];
    if (seen !== expected)
      fail($sformatf("%s: %s read %0b %0d ticks after the write of WD_TICKS, %0b expected", what,
                     addr == RegStatus ? "HELPER_LOST" : "IRQ_RAW.LOS", seen, offset, expected));
  endtask

  // the watchdog switched on while the helper clock has been stopped for longer
  // than the limit: it counts from the write, so HELPER_LOST reads 1 from
  // WD_TICKS + 2 ticks after the access phase and IRQ_RAW.LOS two ticks later
  task automatic test_wd_enable();
    localparam longint Limit = 700;
    longint access_tick;
    string what;
    watchdog_ticks = 200_000;
    power_up();
    program_tagging(4'h7, 10, 16, 4);
    wr(RegWdTicks, 32'd0);
    wr(RegIrqEn, 32'h1 << IrqLos);
    start_tagging();
    repeat (3) check_beat("before the helper clock stops");

    // planned reads are at least three ticks apart, so each round reads other ticks
    for (int round = 0; round < 3; round++) begin
      what = $sformatf("watchdog enabled, round %0d", round);
      wait_quiet(300, 100);
      stop_helper_clock();
      wait_ticks(3 * Limit);
      check_model_reg(RegStatus, {what, ": helper clock stopped, watchdog off"});
      access_tick = now_tick() + 3;
      write_check(RegWdTicks, 32'(Limit), 4'hF, what, access_tick);
      lost_read(access_tick, 3, RegStatus, 1'b0, what);
      case (round)
        0: begin
          lost_read(access_tick, Limit + 1, RegStatus, 1'b0, what);
          lost_read(access_tick, Limit + 4, RegIrqRaw, 1'b1, what);
        end
        1: lost_read(access_tick, Limit + 2, RegStatus, 1'b1, what);
        default: begin
          lost_read(access_tick, Limit + 3, RegIrqRaw, 1'b0, what);
          lost_read(access_tick, Limit + 6, RegStatus, 1'b1, what);
        end
      endcase
      wait_ticks(4);
      if (irq_rise_tick != access_tick + Limit + 5)
        fail($sformatf("%s: irq_o rose in tick %0d, %0d expected", what, irq_rise_tick, access_tick + Limit + 5));
      watchdog_fired();
      check_model_reg(RegStatus, {what, ": HELPER_LOST"});
      check_model_reg(RegIrqRaw, {what, ": HELPER_LOST"});
      clear_irq(IrqLos, what);
      restart_helper_clock(what);
    end
  endtask

  // a write that lowers WD_TICKS to a running count or below it, with the count
  // started by the last stamp or by the write that enabled the watchdog
  task automatic wd_lower_round(bit from_stamp, longint delta, string what);
    localparam longint Running = 1000;
    longint enable_tick;
    longint lower_tick;
    longint lost_tick;
    longint limit;
    bit [31:0] status;
    if (from_stamp) wr(RegWdTicks, 32'd20_000);
    wait_quiet(300, 100);
    stop_helper_clock();
    if (from_stamp) begin
      wait_ticks(1500);
      check_model_reg(RegStatus, {what, ": before the write"});
      limit = 500;
      lower_tick = now_tick() + 3;
      lost_tick = lower_tick + 2;
    end else begin
      wait_ticks(200);
      enable_tick = now_tick() + 3;
      write_check(RegWdTicks, 32'd50_000, 4'hF, what, enable_tick);
      check_model_reg(RegStatus, {what, ": before the write"});

      // the count is t - enable_tick - 1 in tick t
      lower_tick = enable_tick + 1 + Running;
      limit = Running + delta;
      lost_tick = enable_tick + limit + 2;
      if (lost_tick < lower_tick + 2) lost_tick = lower_tick + 2;
    end
    write_then_read(lower_tick, RegWdTicks, 32'(limit), 4'hF, RegStatus, status);
    if (status[StatusHelperLost] !== (lost_tick == lower_tick + 2))
      fail($sformatf("%s: HELPER_LOST read %0b in the second tick after the write of WD_TICKS %0d", what,
                     status[StatusHelperLost], limit));
    lost_read(lower_tick, 5, RegStatus, 1'b1, what);
    wait_ticks(4);
    if (irq_rise_tick != lost_tick + 3)
      fail($sformatf("%s: irq_o rose in tick %0d, %0d expected", what, irq_rise_tick, lost_tick + 3));
    watchdog_fired();
    check_model_reg(RegStatus, {what, ": HELPER_LOST"});
    check_model_reg(RegIrqRaw, {what, ": HELPER_LOST"});
    clear_irq(IrqLos, what);
    restart_helper_clock(what);
  endtask

  task automatic test_wd_lower();
    watchdog_ticks = 250_000;
    power_up();
    program_tagging(4'h7, 10, 16, 4);
    wr(RegWdTicks, 32'd0);
    wr(RegIrqEn, 32'h1 << IrqLos);
    start_tagging();
    repeat (3) check_beat("before the helper clock stops");
    wd_lower_round(1'b1, 0, "below the count since the last stamp");
    wd_lower_round(1'b0, -1, "one below the running count");
    wd_lower_round(1'b0, 0, "equal to the running count");
    wd_lower_round(1'b0, 1, "one above the running count");
    wd_lower_round(1'b0, 2, "two above the running count");
  endtask

  // a helper-domain reset while every enabled channel reads LOS raises no LOS
  // interrupt, and a disabled channel with a running input does not count
  task automatic test_helper_reset_in_los();
    bit [31:0] raw;
    watchdog_ticks = 150_000;
    power_up();
    program_tagging(4'h3, 10, 16, 2);
    wr(RegIrqEn, 32'h1 << IrqLos);
    start_tagging();
    repeat (3) check_beat("before the inputs stop");

    // REF and FB lose their signals
    wait_quiet(300, 100);
    @(helper_low);
    stop[0] = 1'b1;
    stop[1] = 1'b1;
    wait_los(0, 4 * 1024, "REF stopped");
    wait_los(1, 4 * 1024, "FB stopped");
    wait_ticks(10);
    check_model_reg(RegStatus, "REF and FB in LOS");
    clear_irq(IrqLos, "LOS of REF and FB");

    helper_reset_assert();
    wait_ticks(20);
    check_model_reg(RegStatus, "helper domain in reset");
    rd(RegIrqRaw, raw);
    if (raw[IrqLos]) fail("IRQ_RAW.LOS set by a helper reset while every enabled channel read LOS");
    if (irq !== 1'b0) fail("irq_o set by a helper reset while every enabled channel read LOS");
    check_model_reg(RegIrqRaw, "helper domain in reset");

    // inputs back during the reset, then tagging resumes without a LOS rise
    @(helper_low);
    stop[0] = 1'b0;
    stop[1] = 1'b0;
    wait_ticks(40);
    wait_quiet(100, 300);
    helper_reset_release();
    wait_status(StatusHsetBusy, 1'b0, 400, "bundle after the helper reset");
    repeat (4) check_beat("after the helper reset");
    check_model_reg(RegIrqRaw, "after the helper reset");
  endtask

  // loop corners: ENABLE cleared in PHASE, a ramped HOLD of HELPER, both loops
  // at the mac in one beat, a MAIN search step, and the output and DAC clamps
  task automatic wait_mode(int loop, bit [1:0] mode, int beats, string what);
    bit [31:0] status;
    int count;
    count = 0;
    do begin
      check_beat(what);
      rd(RegStatus, status);
      count++;
    end while (status[8*loop+:2] != mode && count < beats);
    if (status[8*loop+:2] != mode) fail($sformatf("%s: %s mode %0d, expected %0d", what, loop_name(loop), status[8*loop+:2], mode));
  endtask

  task automatic wait_status_bit(int index, int beats, string what);
    bit [31:0] status;
    int count;
    count = 0;
    do begin
      check_beat(what);
      rd(RegStatus, status);
      count++;
    end while (!status[index] && count < beats);
    if (!status[index]) fail($sformatf("%s: STATUS[%0d] not set in %0d beats", what, index, beats));
  endtask

  task automatic loop_off(int loop, string what);
    bit [31:0] status;
    wr((loop == 0 ? RegHBase : RegMBase) + LoopCtrl, 32'h0);
    wait_ticks(200);
    rd(RegStatus, status);
    if (status[8*loop+:7] != 0) fail($sformatf("%s: STATUS 0x%08h with %s off", what, status, loop_name(loop)));
  endtask

  task automatic test_loop_corners();
    bit [31:0] status;
    watchdog_ticks = 900_000;
    power_up();
    dac_mode = DacOff;
    status_free = 32'h0040_7F7F;
    raw_free = 32'h6F;
    program_tagging(4'h7, 10, 16, 4);
    wr(RegSpH, 32'h10);
    start_tagging();

    // HELPER locks with a P term alone, and HOLD ramps its word back to BIAS
    wr(RegHBase + LoopFreq, 32'h010F_FFFF);
    wr(RegHBase + LoopLock, 32'h0001_FFFF);
    wr(RegHBase + LoopUnlock, 32'h0001_FFFF);
    wr(RegHBase + LoopKp, 32'h00FF_FFFF);
    wr(RegHBase + LoopHold, 32'h0008_0002);
    wr(RegHBase + LoopCtrl, 32'h1);
    wait_raw_beats(IrqHLock, 6, "H_LOCK");
    wr(RegHBase + LoopCtrl, 32'h3);
    wait_ticks(2000);
    rd(RegStatus, status);
    if (status[1:0] != 2'd3) fail($sformatf("STATUS 0x%08h, HELPER not in HOLD", status));
    expect_reg(RegHState + StateDac, 32'h8000, 32'hFFFF_FFFF, "H_DAC at the end of the ramp");

    // out of HOLD, locked again, then ENABLE cleared in PHASE
    wr(RegHBase + LoopCtrl, 32'h1);
    wait_mode(0, 2'd2, 8, "HELPER back in PHASE");
    loop_off(0, "HELPER disabled in PHASE");

    // both loops in FREQ, with FB on the edge of REF and then just ahead of it
    wr(RegCtrl, 32'h5);
    wr(RegSlew, 32'h0);
    wr(RegHBase + LoopKp, 32'h0);
    wr(RegHBase + LoopFreq, 32'hFF0F_FFFF);
    wr(RegMBase + LoopFreq, 32'hFF0F_FFFF);
    wr(RegHBase + LoopCtrl, 32'h1);
    wr(RegMBase + LoopCtrl, 32'h1);
    wait_quiet(100, 300);
    phase[1] = phase[0];
    repeat (3) check_beat("REF and FB in one tick");
    wait_quiet(100, 300);
    phase[1] = phase[0] - 3;
    repeat (3) check_beat("FB just ahead of REF");
    wait_quiet(100, 300);
    phase[1] = 160;
    repeat (2) check_beat("FB back");
    loop_off(0, "HELPER disabled in FREQ");

    // MAIN searches while FB is stopped
    wr(RegMBase + LoopSearch, 32'h0000_0010);
    wait_quiet(300, 100);
    set_stop(1, 1'b1);
    wait_los(1, 4 * 1024, "FB stopped");
    repeat (10) check_beat("MAIN searching");
    wait_quiet(100, 300);
    set_stop(1, 1'b0);
    repeat (3) check_beat("FB back after the search");
    loop_off(1, "MAIN disabled in FREQ");
    wr(RegMBase + LoopSearch, 32'h0);

    // at N = 2^16 a REF beat of 1,000 cycles gives f = -64536, so one FREQ update
    // takes i to -2^39, and a BIAS of 0x7FFF puts the word sum at -1
    stop_tagging();
    program_tagging(4'h7, 16, 16, 4);
    wr(RegHBase + LoopBias, 32'h7FFF);
    wr(RegHBase + LoopKf, 32'h00FF_FFFF);
    wr(RegHBase + LoopKp, 32'h00FF_FFFF);
    wr(RegHBase + LoopFreq, 32'h020F_FFFF);
    wr(RegCtrl, 32'h1);
    start_tagging();
    wr(RegHBase + LoopCtrl, 32'h1);
    wait_status_bit(3, 6, "H_I_SAT from one FREQ update");
    rd(RegStatus, status);
    if (!status[6]) fail($sformatf("STATUS 0x%08h, H_DAC_SAT clear with the word sum at -1", status));
    expect_reg(RegHState + StateDac, 32'h0, 32'hFFFF_FFFF, "H_DAC at the low clamp");

    // in PHASE e_h moves by 1,000 a beat, and with Ki at 0 i stays at -2^39, so u
    // clamps on the first update whose P is negative
    wait_status_bit(4, 70, "H_OUT_SAT");
    loop_off(0, "HELPER disabled after the clamps");

    // MAIN with e_m = -30000 clamps u and the word on its first PHASE update
    wr(RegCtrl, 32'h5);
    wr(RegSpM, 32'(160 - 100 + 30000));
    wr(RegMBase + LoopBias, 32'h7FFF);
    wr(RegMBase + LoopKi, 32'h00FF_FFFF);
    wr(RegMBase + LoopKp, 32'h00FF_FFFF);
    wr(RegMBase + LoopFreq, 32'h010F_FFFF);
    wr(RegMBase + LoopLock, 32'h0001_FFFF);
    wr(RegMBase + LoopUnlock, 32'h0001_FFFF);
    wr(RegMBase + LoopCtrl, 32'h1);
    wait_status_bit(12, 8, "M_OUT_SAT");
    rd(RegStatus, status);
    if (!status[14]) fail($sformatf("STATUS 0x%08h, M_DAC_SAT clear at the low clamp", status));
    if (status[9:8] != 2'd2) fail($sformatf("STATUS 0x%08h, MAIN not in PHASE", status));
    loop_off(1, "MAIN disabled in PHASE");
  endtask

  // AUX_EXP rewritten at tick offsets around the delivery of an AUX stamp, so that
  // some restarts find its micro-op in flight. Every block restarts before it
  // closes, so AUX_MEAN and AUX_COUNT hold until the last write, which comes
  // between stamps.
  task automatic test_aux_restart();
    longint taken;
    longint delivery_tick;
    watchdog_ticks = 400_000;
    power_up();
    program_tagging(4'h7, 10, 16, 4);
    wr(RegAuxCfg, 32'h202);
    start_tagging();
    while (pd.aux_blocks < 2) check_beat("first AUX blocks");
    for (int offset = -4; offset <= 16; offset++) begin
      taken = stamps_taken[2];
      wait (stamps_taken[2] > taken);
      delivery_tick = (last_close_time[2] + 4 * helper_period - FirstRise) / Period + 1 + 3;
      write_check(RegAuxCfg, offset % 2 == 0 ? 32'h204 : 32'h203, 4'hF, "AUX_EXP around an AUX sample",
                  delivery_tick + offset);
    end
    wait_quiet(300, 100);
    check_readback("after the restarts");
    wr(RegAuxCfg, 32'h202);
    repeat (10) check_beat("blocks after the restarts");
    if (pd.aux_blocks < 4) fail($sformatf("only %0d AUX blocks", pd.aux_blocks));
  endtask

  // AUX_CH changes around the stamps of the old and the new channel, at four
  // channels. Every stamp is taken in the tick that the crossing and the
  // detector's queue give, and the setting in force in that tick decides
  // whether it is a sample.
  function automatic bit [31:0] aux_cfg_word(int channel, int aux_exp);
    return {22'd0, 2'(channel), 4'd0, 4'(aux_exp)};
  endfunction

  // take ticks of the next stamps of channels 2 and 3, beats after their latest
  // closes; of one arrival tick the lower channel is taken first
  function automatic void next_aux_takes(int beats, output longint take[2]);
    longint arrival[2];
    for (int i = 0; i < 2; i++) arrival[i] = arrival_tick(last_close_time[2+i] + beats * beat * helper_period);
    take[0] = arrival[0] + 1;
    take[1] = arrival[1] + 1;
    if (arrival[0] == arrival[1]) take[1]++;
  endfunction

  task automatic clear_aux_done(string what);
    if (model_raw()[IrqAuxDone]) write_check(RegIrqRaw, 32'h1 << IrqAuxDone, 4'hF, what);
  endtask

  // beats until the first block after the change has completed, and one more.
  // A beat holds two quiet stretches when the AUX edges lie apart from REF and FB.
  task automatic aux_blocks_after(int blocks_at_change, int aux_exp, string what);
    int beats;
    beats = 0;
    while (pd.aux_blocks <= blocks_at_change && beats < 2 * (1 << aux_exp) + 8) begin
      check_beat(what);
      beats++;
    end
    if (pd.aux_blocks <= blocks_at_change) $fatal(1, "testbench: %s: no AUX block in the model", what);
    check_beat(what);
  endtask

  int aux_cases;

  // a fresh block of the old channel, completed in the model before any read, so
  // that a case starts from the same block in the design whatever the last case left
  task automatic aux_align(int old_ch, int aux_exp, string what);
    int blocks;
    int beats;
    if (regs.rw[RegAuxCfg] == aux_cfg_word(old_ch, aux_exp)) wr(RegAuxCfg, aux_cfg_word(old_ch, aux_exp == 0));
    wr(RegAuxCfg, aux_cfg_word(old_ch, aux_exp));
    blocks = pd.aux_blocks;
    beats  = 0;
    while (pd.aux_blocks == blocks && beats < 2 * (1 << aux_exp) + 8) begin
      wait_next_quiet(int'(regs.rw[RegTagCfg][23:16]) + 60, 100);
      beats++;
    end
    if (pd.aux_blocks == blocks) $fatal(1, "testbench: %s: no AUX block in the model", what);
    check_beat(what);
  endtask

  task automatic aux_ch_case(int aux_exp, int old_ch, int offset, string what);
    int new_ch;
    longint take[2];
    longint access_tick;
    int blocks_at_change;
    int errors_before;
    new_ch = 5 - old_ch;
    aux_align(old_ch, aux_exp, {what, ", before the change"});
    clear_aux_done(what);
    next_aux_takes(1, take);
    access_tick = take[old_ch-2] - 1 + offset;
    errors_before = errors;
    write_check(RegAuxCfg, aux_cfg_word(new_ch, aux_exp), 4'hF, what, access_tick);
    blocks_at_change = pd.aux_blocks;
    aux_blocks_after(blocks_at_change, aux_exp, what);
    if (errors > errors_before)
      $display("MISMATCH %s: write in tick a = %0d, old stamp taken in a%s, new stamp in a%s", what, access_tick,
               tick_offset(take[old_ch-2] - access_tick), tick_offset(take[new_ch-2] - access_tick));
    if (last_take_tick[2] < take[0] || last_take_tick[3] < take[1])
      $fatal(1, "testbench: %s: stamps taken in ticks %0d and %0d, planned %0d and %0d", what, last_take_tick[2],
             last_take_tick[3], take[0], take[1]);
    aux_cases++;
  endtask

  task automatic aux_ch_setup(bit [3:0] ch_en, int nexp, int aux_word, longint phase3);
    exact_takes = 1'b1;
    phase[2] = 420;
    phase[3] = phase3;
    power_up();
    wr(RegWdTicks, 32'h0);
    program_tagging(ch_en, nexp, 16, 2);
    wr(RegAuxCfg, aux_word);
    start_tagging();
    repeat (4) check_beat("channel 2 blocks");
  endtask

  task automatic test_aux_ch_change();
    int exps[3] = '{0, 1, 3};
    int deltas[4] = '{0, 1, -1, 340};
    watchdog_ticks = 6_000_000;
    aux_ch_setup(4'hF, 10, 32'h201, 420);
    foreach (exps[e]) begin
      foreach (deltas[d]) begin
        wait_quiet(76, 100);
        phase[3] = phase[2] + deltas[d];
        repeat (2) check_beat("AUX phase set");
        for (int old_ch = 2; old_ch <= 3; old_ch++) begin
          for (int offset = -4; offset <= 4; offset++)
            aux_ch_case(exps[e], old_ch, offset, $sformatf(
                        "AUX_EXP %0d, AUX_CH %0d to %0d, channel 3 %0d cycles after 2, write %0d ticks from the old stamp",
                        exps[e],
                        old_ch,
                        5 - old_ch,
                        deltas[d],
                        offset - 1
                        ));
        end
      end
    end
    $display("METRIC aux_ch_cases=%0d aux_blocks=%0d", aux_cases, pd.aux_blocks);
  endtask

  // AUX_CH changed around the rise of the LOS bit of the stopped new or old
  // channel, with a stamp of the other channel near the rise. Returns done once
  // the write would fall past both events.
  task automatic aux_los_case(int aux_exp, int old_ch, bit stop_new, int offset, string what, output bit done);
    int new_ch;
    int stopped;
    int running;
    longint expiry;
    longint rise;
    longint take;
    longint best;
    longint access_tick;
    int blocks_at_change;
    int errors_before;
    new_ch = 5 - old_ch;
    stopped = stop_new ? new_ch : old_ch;
    running = 5 - stopped;
    done = 1'b0;
    aux_align(old_ch, aux_exp, {what, ", before the change"});
    clear_aux_done(what);
    if (model_raw()[IrqLos]) write_check(RegIrqRaw, 32'h1 << IrqLos, 4'hF, what);
    write_check(RegIrqEn, 32'h1 << IrqLos, 4'hF, what);
    wait_quiet(76, 100);

    // the stopped input's last stamp is its latest close
    expiry = last_close_time[stopped] + longint'(regs.rw[RegTagCfg][26:24]) * pd.n() * helper_period;
    rise = loss_rise_tick(expiry);
    take = 0;
    for (int beats = 1; beats <= 4; beats++) begin
      best = arrival_tick(last_close_time[running] + beats * beat * helper_period) + 1;
      if (beats == 1 || (best > rise ? best - rise : rise - best) < (take > rise ? take - rise : rise - take))
        take = best;
    end
    access_tick = (rise < take ? rise : take) - 2 + offset;
    if (access_tick + 1 > (rise > take ? rise : take) + 1) begin
      done = 1'b1;
      write_check(RegIrqEn, 32'h0, 4'hF, what);
      return;
    end
    errors_before = errors;
    set_stop(stopped, 1'b1);
    write_check(RegAuxCfg, aux_cfg_word(new_ch, aux_exp), 4'hF, $sformatf(
                "%s, LOS in tick %0d, stamp in tick %0d", what, rise, take), access_tick);
    blocks_at_change = pd.aux_blocks;
    at_tick(rise + 4);
    if (loss_tick[stopped] != rise) $fatal(1, "testbench: %s: model LOS in tick %0d", what, loss_tick[stopped]);
    if (irq_rise_tick != rise + 3)
      fail($sformatf("%s: irq_o rose in tick %0d for a LOS bit rising in tick %0d", what, irq_rise_tick, rise));
    check_beat(what);
    if (last_take_tick[running] != take)
      $fatal(1, "testbench: %s: stamp taken in tick %0d, planned %0d", what, last_take_tick[running], take);
    clear_irq(IrqLos, what);
    write_check(RegIrqEn, 32'h0, 4'hF, what);
    wait_quiet(76, 100);
    set_stop(stopped, 1'b0);
    aux_blocks_after(blocks_at_change, aux_exp, what);
    if (errors > errors_before)
      $display("MISMATCH %s: write in tick a = %0d, LOS rises in a%s, stamp of channel %0d taken in a%s", what,
               access_tick, tick_offset(rise - access_tick), running, tick_offset(take - access_tick));
    aux_cases++;
  endtask

  task automatic test_aux_ch_los();
    int exps[2] = '{0, 1};
    bit done;
    watchdog_ticks = 6_000_000;
    aux_ch_setup(4'hF, 10, 32'h201, 420);
    foreach (exps[e]) begin
      for (int stop_new = 0; stop_new <= 1; stop_new++) begin
        for (int old_ch = 2; old_ch <= 3; old_ch++) begin
          for (int shift = -1; shift <= 1; shift++) begin
            int stopped;
            stopped = stop_new ? 5 - old_ch : old_ch;

            // the running channel's stamp two beats on falls near the LOS rise
            wait_quiet(76, 100);
            phase[stopped] = 420;
            phase[5-stopped] = 466 + shift;
            repeat (2) check_beat("AUX phases set");
            done = 1'b0;
            for (int offset = 0; !done; offset++)
              aux_los_case(exps[e], old_ch, stop_new, offset, $sformatf(
                           "AUX_EXP %0d, AUX_CH %0d to %0d, %s channel stopped, write at %0d",
                           exps[e],
                           old_ch,
                           5 - old_ch,
                           stop_new ? "new" : "old",
                           offset
                           ), done);
          end
        end
      end
    end
    $display("METRIC aux_los_cases=%0d aux_blocks=%0d", aux_cases, pd.aux_blocks);
  endtask

  // two writes with access phases in access_tick and two ticks later, each
  // taking effect in the model at the end of its own access phase
  task automatic write_pair(longint access_tick, bit [11:0] first_addr, bit [31:0] first_data,
                            bit [11:0] second_addr, bit [31:0] second_data, string what);
    bit [11:0] addr[2];
    bit [31:0] data[2];
    bit [31:0] old_word;
    bit err;
    addr = '{first_addr, second_addr};
    data = '{first_data, second_data};
    at_tick(access_tick - 2);
    @(posedge clk);
    for (int i = 0; i < 2; i++) begin
      raw_setup(1'b1, addr[i], data[i], 4'hF);
      @(posedge clk);
      apb.penable <= 1'b1;
      @(negedge clk);
      err = apb.pslverr;
      @(posedge clk);
      if (i == 1) apb.idle();
      if (err !== regs.refused_write(addr[i], data[i], 4'hF))
        fail($sformatf("%s: write of %s: pslverr %b", what, regs.name(addr[i]), err));
      if (!err) begin
        old_word = regs.rw[addr[i]];
        regs.write(addr[i], data[i], 4'hF);
        write_effects(addr[i], data[i], 4'hF, old_word, access_tick + 2 * i);
      end
    end
  endtask

  // TAG_EN cleared around a REF or AUX stamp, NEXP changed two ticks later
  // while stamps still arrive from the crossing, then tagging at the new N
  task automatic test_aux_nexp_change();
    int nexp;
    int aux_exp;
    longint take;
    longint access_tick;
    int errors_before;
    watchdog_ticks = 2_000_000;
    aux_ch_setup(4'hF, 10, 32'h301, 800);
    nexp = 10;
    aux_exp = 1;
    for (int target = 0; target <= 3; target += 3) begin
      for (int offset = -5; offset <= 3; offset++) begin
        string what;
        what = $sformatf("TAG_EN cleared %0d ticks from a stamp of channel %0d, NEXP %0d to %0d", offset - 1, target,
                         nexp, nexp == 10 ? 11 : 10);

        // each case starts a block, so the stamp near the writes is no block end
        check_beat(what);
        aux_exp = aux_exp == 1 ? 2 : 1;
        wr(RegAuxCfg, aux_cfg_word(3, aux_exp));
        take = arrival_tick(last_close_time[target] + beat * helper_period) + 1;
        access_tick = take - 1 + offset;
        nexp = nexp == 10 ? 11 : 10;
        errors_before = errors;
        write_pair(access_tick, RegCtrl, regs.rw[RegCtrl] & ~32'h1, RegTagCfg, {5'd0, 3'd2, 8'd16, 3'd0, 5'(nexp),
                                                                                   4'd0, 4'hF}, what);
        wait_ticks(40);
        check_readback({what, ", tagging off"});
        wait_status(StatusHsetBusy, 1'b0, 400, what);
        start_tagging();
        repeat (4) check_beat({what, ", tagging on"});
        aux_blocks_after(pd.aux_blocks, aux_exp, {what, ", tagging on"});
        if (errors > errors_before) $display("MISMATCH %s: TAG_EN 0 in tick %0d, stamp taken in %0d", what, access_tick, take);
        aux_cases++;
      end
    end
    $display("METRIC nexp_cases=%0d h_updates=%0d aux_blocks=%0d", aux_cases, pd.h_updates, pd.aux_blocks);
  endtask

  task automatic run_test(string name);
    case (name)
      "reg_reset": test_reg_reset();
      "reg_access": test_reg_access();
      "hset_busy": test_hset_busy();
      "reg_errors": test_reg_errors();
      "apb_reset": test_apb_reset();
      "sys_reset": test_sys_reset();
      "helper_reset": test_helper_reset();
      "helper_reset_stamp": test_helper_reset_stamp();
      "irq_los": test_irq_los();
      "counters": test_counters();
      "irq_aux": test_irq_aux();
      "helper_lost": test_helper_lost();
      "irq_loops": test_irq_loops();
      "count_clear": test_count_clear();
      "bundle_collisions": test_bundle_collisions();
      "wide_values": test_wide_values();
      "w1c_collision": test_w1c_collision();
      "same_tick": test_same_tick();
      "tagging": test_tagging();
      "rand_init": test_rand_init();
      "wd_enable": test_wd_enable();
      "wd_lower": test_wd_lower();
      "helper_reset_in_los": test_helper_reset_in_los();
      "loop_corners": test_loop_corners();
      "aux_restart": test_aux_restart();
      "aux_ch_change": test_aux_ch_change();
      "aux_ch_los": test_aux_ch_los();
      "aux_nexp_change": test_aux_nexp_change();
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    if (test_name == "") $fatal(1, "no +TEST=<name> given");
    beat = 1000;
    void'($value$plusargs("BEAT=%d", beat));
    verbose = $test$plusargs("VERBOSE");
    helper_period = (beat + 1) * Unit;
    input_period = beat * Unit;
    default_inputs();
    helper_on = 1'b1;
    regs = new();
    pd = new();
    foreach (tagger[ch]) tagger[ch] = new();
    hset_run = 1'b0;
    hset_ch_en = '0;
    helper_up = 1'b0;
    helper_lost = 1'b0;
    dac_mode = DacStrict;
    loose_word = '{16'h8000, 16'h8000};
    dac_model = '{16'h8000, 16'h8000};
    apb.idle();

    // both resets fall just after time 0, so a random start state is reset as at power-up
    rst_n = 1'b1;
    rst_dmtd_n = 1'b1;
    #1;
    rst_n = 1'b0;
    rst_dmtd_n = 1'b0;
    run_test(test_name);
    wait_ticks(8);
    foreach (dac_expected[loop]) begin
      if (dac_expected[loop].size() > 0) fail($sformatf("%s DAC loads still expected", loop_name(loop)));
    end
    $display("summary: %0d REF, %0d FB, %0d AUX stamps taken, %0d HELPER and %0d MAIN updates, %0d AUX blocks",
             stamps_taken[0], stamps_taken[1], stamps_taken[2], pd.h_updates, pd.m_updates, pd.aux_blocks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
