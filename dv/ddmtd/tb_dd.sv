`timescale 1ps / 1ps

module tb_dd;

  import kfl_dd_pkg::*;
  import kfl_dd_clk_pkg::*;
  import kfl_dd_model_pkg::*;

  // KFL_DD_FOUR_CH builds the top with four channels, every other setting at its default
  function automatic kfl_dd_cfg_t build_cfg();
    kfl_dd_cfg_t cfg;
    cfg = KflDdCfgDefault;
`ifdef KFL_DD_FOUR_CH
    cfg.NumCh = 4;
`endif
    return cfg;
  endfunction

  localparam kfl_dd_cfg_t Cfg = build_cfg();
  localparam int unsigned Channels = Cfg.NumCh;

  // register map
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegCmd = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegIrqRaw = 12'h010;
  localparam logic [11:0] RegIrqEn = 12'h014;
  localparam logic [11:0] RegIrqStatus = 12'h018;
  localparam logic [11:0] RegEvents = 12'h01C;
  localparam logic [11:0] RegTagCfg = 12'h020;
  localparam logic [11:0] RegSpH = 12'h024;
  localparam logic [11:0] RegSpM = 12'h028;
  localparam logic [11:0] RegSlew = 12'h02C;
  localparam logic [11:0] RegWdTicks = 12'h030;
  localparam logic [11:0] RegAuxCfg = 12'h034;
  localparam logic [11:0] RegStamp0 = 12'h100;
  localparam logic [11:0] RegEH = 12'h110;
  localparam logic [11:0] RegFH = 12'h114;
  localparam logic [11:0] RegEM = 12'h118;
  localparam logic [11:0] RegFM = 12'h11C;
  localparam logic [11:0] RegAuxMean = 12'h120;
  localparam logic [11:0] RegAuxCount = 12'h124;
  localparam logic [11:0] RegSpMNow = 12'h128;

  // loop registers, HELPER and MAIN at their own bases
  localparam logic [11:0] LoopBase[2] = '{12'h040, 12'h080};
  localparam logic [11:0] StateBase[2] = '{12'h140, 12'h160};
  localparam logic [11:0] LoopCtrl = 12'h00;
  localparam logic [11:0] LoopBias = 12'h04;
  localparam logic [11:0] LoopKp = 12'h08;
  localparam logic [11:0] LoopKi = 12'h0C;
  localparam logic [11:0] LoopKf = 12'h10;
  localparam logic [11:0] LoopLock = 12'h14;
  localparam logic [11:0] LoopUnlock = 12'h18;
  localparam logic [11:0] LoopFreq = 12'h1C;
  localparam logic [11:0] LoopSearch = 12'h20;
  localparam logic [11:0] LoopHold = 12'h24;
  localparam logic [11:0] StateILo = 12'h00;
  localparam logic [11:0] StateIHi = 12'h04;
  localparam logic [11:0] StateAvgLo = 12'h08;
  localparam logic [11:0] StateAvgHi = 12'h0C;
  localparam logic [11:0] StateDac = 12'h10;

  localparam int unsigned CtrlTagEn = 0;
  localparam int unsigned CtrlHoldEn = 1;
  localparam int unsigned CtrlHelperExt = 2;
  localparam int unsigned StatusLos = 16;
  localparam int unsigned StatusHelperReady = 20;
  localparam int unsigned StatusHelperLost = 21;
  localparam int unsigned StatusSlewing = 22;
  localparam int unsigned StatusHsetBusy = 23;

  // system clock
  logic clk;
  logic rst_n;
  longint tick;
  int sys_period_ps;

  initial begin
    clk = 1'b0;
    sys_period_ps = 2353;
    void'($value$plusargs("SYS_PS=%d", sys_period_ps));
    #(sys_period_ps / 2 + 1);
    forever begin
      clk = 1'b1;
      #(sys_period_ps / 2);
      clk = 1'b0;
      #(sys_period_ps - sys_period_ps / 2);
    end
  end

  always @(posedge clk) tick <= tick + 1;

  // helper clock and sampled clocks
  logic clk_dmtd;
  logic rst_dmtd_n;
  logic [Channels-1:0] dd_clk;

  real f_in_hz;
  int nexp;
  int glitch;
  int los_beats;
  real jitter_ps;
  real aux_delay_ps[Channels];
  bit [Channels-1:0] blank;
  bit helper_vcxo;
  bit helper_stop;
  real t_helper;
  longint helper_edges;
  bit clocks_ready;

  kfl_dd_rng rng;
  kfl_dd_osc ref_osc;
  kfl_dd_osc fb_osc;
  kfl_dd_osc helper_osc;
  kfl_dd_osc aux_osc;
  bit aux_own_osc;
  kfl_dd_tagger tagger[Channels];
  kfl_dd_pd_model pd;

  function automatic longint beat_cycles();
    return longint'(1) << nexp;
  endfunction

  function automatic real exact_helper_period();
    real n;
    n = real'(beat_cycles());
    return 1.0e12 / f_in_hz * (n + 1.0) / n;
  endfunction

  function automatic void advance_clocks(real dt_ps);
    ref_osc.advance(dt_ps);
    fb_osc.advance(dt_ps);
    helper_osc.advance(dt_ps);
    aux_osc.advance(dt_ps);
  endfunction

  function automatic real jitter();
    return (jitter_ps > 0.0) ? jitter_ps * rng.gauss() : 0.0;
  endfunction

  function automatic logic [Channels-1:0] sample_levels();
    logic [Channels-1:0] levels;
    levels[ChRef] = ref_osc.level(jitter(), 0.0);
    levels[ChFb] = fb_osc.level(jitter(), 0.0);
    for (int ch = ChAux; ch < Channels; ch++) begin
      levels[ch] = aux_own_osc ? aux_osc.level(aux_delay_ps[ch] + jitter(), 0.0)
                               : ref_osc.level(aux_delay_ps[ch] + jitter(), 0.0);
    end
    return levels & ~blank;
  endfunction

  // beat phase of a channel at the latest helper edge, 0 at its rising beat edge
  function automatic real channel_phase(int ch);
    if (ch == ChRef) return ref_osc.beat_phase(0.0);
    if (ch == ChFb) return fb_osc.beat_phase(0.0);
    return aux_own_osc ? aux_osc.beat_phase(aux_delay_ps[ch]) : ref_osc.beat_phase(aux_delay_ps[ch]);
  endfunction

  // the levels for the next rising edge are driven at the falling edge before it
  initial begin
    real dt;
    real t_next;
    logic [Channels-1:0] levels;
    clk_dmtd = 1'b0;
    dd_clk = '0;
    wait (clocks_ready);
    forever begin
      if (helper_stop) begin
        #(100_000);
        advance_clocks(100_000.0);
        t_helper += 100_000.0;
        continue;
      end
      dt = helper_vcxo ? helper_osc.period_ps() : exact_helper_period();
      t_next = t_helper + dt;
      advance_clocks(dt);
      levels = sample_levels();
      #(longint'(t_helper + 0.5 * dt) - $time);
      clk_dmtd = 1'b0;
      dd_clk = levels;
      #(longint'(t_next) - $time);
      clk_dmtd = 1'b1;
      t_helper = t_next;
      helper_edges++;
      helper_edge(levels);
    end
  end

  // design
  kfl_apb_if apb (.clk(clk));

  logic irq;
  logic [15:0] dac_h_word;
  logic dac_h_load;
  logic [15:0] dac_m_word;
  logic dac_m_load;

  // the default build sets no parameter, because the gate-level netlist of the top has none
  kfl_dd_top
`ifdef KFL_DD_FOUR_CH
  #(
    .CFG(Cfg)
  )
`endif
  u_dut (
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

  bit verbose;

  // MAIN loads with their ticks
  typedef struct {
    longint tick;
    int word;
  } load_s;

  load_s main_loads[$];
  longint helper_load_edges[$];

  // dac monitors
  int dac_h_loads;
  int dac_m_loads;
  logic [15:0] dac_h_prev;
  logic [15:0] dac_m_prev;
  bit dac_started;
  int reset_edges;

  always @(posedge clk) begin
    if (dac_started && rst_n === 1'b1) begin
      if (dac_h_word !== dac_h_prev && dac_h_load !== 1'b1) begin
        fail($sformatf("HELPER DAC word moved 0x%04h to 0x%04h without a strobe", dac_h_prev, dac_h_word));
      end
      if (dac_m_word !== dac_m_prev && dac_m_load !== 1'b1) begin
        fail($sformatf("MAIN DAC word moved 0x%04h to 0x%04h without a strobe", dac_m_prev, dac_m_word));
      end
    end
    // a flop of a random initial state whose reset net starts low sees no
    // reset edge and clears at its first clock edge, so the first edge of a
    // reset is not checked
    if (rst_n === 1'b0) reset_edges++;
    else reset_edges = 0;
    if (reset_edges > 1 && (dac_h_load !== 1'b0 || dac_m_load !== 1'b0)) fail("DAC strobe during the system reset");
    if (dac_h_load === 1'b1) begin
      dac_h_loads++;
      helper_load_edges.push_back(helper_edges);
      if (verbose) $display("HELPER DAC load 0x%04h at tick %0d", dac_h_word, tick);
      if (helper_vcxo) helper_osc.load(dac_h_word);
      dac_load(0, dac_h_word);
    end
    if (dac_m_load === 1'b1) begin
      dac_m_loads++;
      if (verbose) $display("MAIN DAC load 0x%04h at tick %0d", dac_m_word, tick);
      fb_osc.load(dac_m_word);
      dac_load(1, dac_m_word);
      main_loads.push_back('{tick, int'(dac_m_word)});
    end
    dac_h_prev <= dac_h_word;
    dac_m_prev <= dac_m_word;
  end

  // test settings
  string test_name;
  longint cycle_budget;
  int error_count;
  int report_count;

  task automatic fail(input string message);
    error_count++;
    report_count++;
    if (report_count <= 40) $error("%s", message);
    else if (report_count == 41) $error("further reports suppressed");
  endtask

  // apb helpers
  semaphore bus;

  task automatic bus_access(input bit write_access, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    bus.get(1);
    apb.transfer(write_access, addr, data, strb, rdata, err);
    bus.put(1);
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic err;
    bus_access(1'b1, addr, data, 4'hF, rdata, err);
    if (err) fail($sformatf("write of 0x%08h to 0x%03h refused", data, addr));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    logic err;
    bus_access(1'b0, addr, '0, '0, data, err);
    if (err) fail($sformatf("read of 0x%03h refused", addr));
  endtask

  task automatic write_expect(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                              input bit refused, input string what);
    logic [31:0] rdata;
    logic err;
    bus_access(1'b1, addr, data, strb, rdata, err);
    if (err !== refused) begin
      fail($sformatf("%s: write of 0x%08h to 0x%03h strobes %b gave PSLVERR %b, expected %b", what, data, addr,
                     strb, err, refused));
    end
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected, input logic [31:0] mask,
                             input string what);
    logic [31:0] value;
    reg_read(addr, value);
    if ((value & mask) !== (expected & mask)) begin
      fail($sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h", what, addr, value, expected,
                     mask));
    end
  endtask

  // mirror of the settings that the model needs
  logic [31:0] ctrl_value;
  logic [31:0] tag_cfg_value;
  longint sp_m_target;

  task automatic set_tag_cfg(input logic [3:0] ch_en, input int exponent, input int glitch_value,
                             input int los_value);
    tag_cfg_value = {5'd0, 3'(los_value), 8'(glitch_value), 3'd0, 5'(exponent), 4'd0, ch_en};
    reg_write(RegTagCfg, tag_cfg_value);
  endtask

  // model of the helper domain and the pairing
  bit helper_in_reset;
  bit model_tagging;
  bit [3:0] model_ch_en;
  bit [3:0] model_los;
  longint last_close[Channels];
  longint tagging_start;
  longint stamps_seen[Channels];
  longint offset_latency;
  bit offset_known;
  bit latency_known;
  longint release_edge;
  int aux_blocks;
  real aux_means[$];
  real aux_ideal[$];

  function automatic void model_restart_tagging();
    foreach (tagger[ch]) begin
      tagger[ch].reset();
      tagger[ch].glitch = glitch;
      tagger[ch].n = beat_cycles();
      tagger[ch].los_beats = los_beats;
      last_close[ch] = helper_edges;
      model_los[ch] = 1'b0;
    end
    tagging_start = helper_edges;
    pd.set_nexp(nexp);
    pd.restart();
  endfunction

  function automatic void helper_edge(logic [Channels-1:0] levels);
    longint stamp;
    if (helper_in_reset || !model_tagging) return;
    for (int ch = 0; ch < Channels; ch++) begin
      if (!model_ch_en[ch]) continue;
      if (tagger[ch].sample(helper_edges, levels[ch], stamp)) begin
        if (verbose) $display("model stamp ch %0d tag %0d closed %0d", ch, stamp, helper_edges);
        pd.stamp(ch, stamp, tagger[ch].gap_next);
        tagger[ch].gap_next = 1'b0;
        last_close[ch] = helper_edges;
        model_los[ch] = 1'b0;
        stamp_taken(ch, stamp);
        if (pd.aux_done) begin
          aux_blocks++;
          aux_means.push_back(real'(pd.aux_sum_mod) / real'(longint'(1) << pd.aux.exponent));
        end
      end else if (!model_los[ch] && helper_edges - last_close[ch] >= longint'(los_beats) * beat_cycles()) begin
        model_los[ch] = 1'b1;
        pd.los_rose(ch);
      end
    end
  endfunction

  // wait for a helper edge at which every enabled channel is at least
  // settle cycles past its last stamp and margin cycles before its next
  task automatic wait_quiet(input int settle, input int margin);
    int polls;
    bit quiet;
    polls = 0;
    do begin
      @(posedge clk_dmtd);
      quiet = 1'b1;
      for (int ch = 0; ch < Channels; ch++) begin
        real position;
        if (!model_ch_en[ch] || blank[ch]) continue;
        position = channel_phase(ch) * real'(beat_cycles());
        if (position < real'(glitch + settle) + 6.0 * jitter_ps * f_in_hz * 1.0e-12 * real'(beat_cycles())) quiet = 1'b0;
        if (position > real'(beat_cycles() - margin)) quiet = 1'b0;
        if (helper_edges - last_close[ch] < settle) quiet = 1'b0;
      end
      polls++;
    end while (!quiet && polls < 4 * beat_cycles());
    if (!quiet) fail("no quiet helper edge for the read-back");
    @(posedge clk);
  endtask

  // tag offset of the design's counter, learned once and then predicted
  // from the helper reset release
  task automatic learn_offset();
    logic [31:0] value;
    longint offset;
    if (!model_ch_en[ChRef] || stamps_seen[ChRef] == 0) return;
    reg_read(RegStamp0, value);
    offset = mod_pos(longint'(value[19:0]) - mod_pos(tagger[ChRef].last_stamp_tag, TagMod), TagMod);
    if (!latency_known) begin
      offset_latency = mod_pos(offset + release_edge, TagMod);
      latency_known = 1'b1;
      if (verbose) $display("tag offset %0d, latency from the reset release %0d", offset, offset_latency);
    end else if (!offset_known && offset != mod_pos(offset_latency - release_edge, TagMod)) begin
      fail($sformatf("tag counter offset %0d after the helper reset, %0d expected from the first epoch",
                     offset, mod_pos(offset_latency - release_edge, TagMod)));
    end
    pd.offset = offset;
    offset_known = 1'b1;
  endtask

  // stamps, errors and periods read back against the model
  task automatic check_readback(input string where);
    logic [31:0] value;
    longint expected;
    if (!offset_known) learn_offset();
    if (!offset_known) return;
    for (int ch = 0; ch < Channels; ch++) begin
      if (!model_ch_en[ch] || stamps_seen[ch] == 0) continue;
      reg_read(RegStamp0 + 12'(4 * ch), value);
      if (verbose) $display("%s: STAMP%0d %0d", where, ch, value);
      expected = mod_pos(tagger[ch].last_stamp_tag + pd.offset, TagMod);
      if (longint'(value) != expected) begin
        fail($sformatf("%s: STAMP%0d reads %0d, model %0d (helper edge %0d)", where, ch, value, expected,
                       helper_edges));
      end
    end
    if (pd.updates_h > 0) begin
      reg_read(RegEH, value);
      if (longint'(signed'(value)) != pd.e_h) fail($sformatf("%s: E_H %0d, model %0d", where,
                                                                  signed'(value), pd.e_h));
      reg_read(RegFH, value);
      if (longint'(signed'(value)) != pd.f_h) fail($sformatf("%s: F_H %0d, model %0d", where,
                                                                  signed'(value), pd.f_h));
    end
    // e_m is taken against the setpoint in use, so it is checked only once
    // sp_m has reached its target, whose slew is not modelled per update
    if (pd.updates_m > 0) begin
      reg_read(RegSpMNow, value);
      if (value[15:0] == sp_m_target[15:0]) begin
        pd.sp_m = sp_m_target;
        expected = wrap_mod(pd.raw_m - pd.sp_m, beat_cycles());
        reg_read(RegEM, value);
        if (longint'(signed'(value)) != expected) fail($sformatf("%s: E_M %0d, model %0d", where, signed'(value),
                                                                 expected));
      end
      reg_read(RegFM, value);
      if (longint'(signed'(value)) != pd.f_m) fail($sformatf("%s: F_M %0d, model %0d", where,
                                                             signed'(value), pd.f_m));
    end
  endtask

  task automatic wait_helper_edges(input longint count);
    longint target;
    target = helper_edges + count;
    while (helper_edges < target) @(posedge clk_dmtd);
  endtask

  task automatic wait_status(input int bit_index, input bit value, input longint max_ticks, input string what);
    logic [31:0] status;
    longint start;
    start = tick;
    do begin
      reg_read(RegStatus, status);
    end while (status[bit_index] !== value && tick - start < max_ticks);
    if (status[bit_index] !== value) fail($sformatf("%s: STATUS[%0d] not %0d after %0d ticks", what, bit_index,
                                                    value, max_ticks));
  endtask

  // start tagging at a moment when no channel is near a beat edge, so that the
  // model and the design open their first windows on the same edge
  task automatic start_tagging();
    wait_quiet(64, 128);
    ctrl_value[CtrlTagEn] = 1'b1;
    reg_write(RegCtrl, ctrl_value);
    model_ch_en = tag_cfg_value[3:0];
    model_restart_tagging();
    model_tagging = 1'b1;
    wait_status(StatusHsetBusy, 1'b0, 2000, "bundle after TAG_EN");
    if (model_ch_en[ChRef]) begin
      while (stamps_seen[ChRef] == 0) @(posedge clk_dmtd);
      wait_quiet(100, 60);
      learn_offset();
    end
  endtask

  task automatic stop_tagging();
    ctrl_value[CtrlTagEn] = 1'b0;
    reg_write(RegCtrl, ctrl_value);
    model_tagging = 1'b0;
    pd.restart();
  endtask

  // resets
  task automatic system_reset(input int ticks);
    rst_n <= 1'b0;
    repeat (ticks) @(posedge clk);
    rst_n <= 1'b1;
    ctrl_value = '0;
    tag_cfg_value = 32'h0420_0E07;
    model_tagging = 1'b0;
    pd.restart();
    pd.sp_h = 0;
    pd.sp_m = 0;
    sp_m_target = 0;
  endtask

  // the release falls where no channel is near a rising beat edge, and the
  // model resumes tagging at once, as the design must within that margin
  task automatic helper_reset(input int cycles);
    @(negedge clk_dmtd);
    rst_dmtd_n = 1'b0;
    helper_in_reset = 1'b1;
    offset_known = 1'b0;
    pd.restart();
    repeat (cycles) @(negedge clk_dmtd);
    wait_quiet(0, 250);
    @(negedge clk_dmtd);
    rst_dmtd_n = 1'b1;
    @(posedge clk_dmtd);
    release_edge = helper_edges;
    helper_in_reset = 1'b0;
    if (model_tagging) model_restart_tagging();
  endtask

  // watchdog
  initial begin
    wait (cycle_budget > 0 && tick > cycle_budget);
    $fatal(1, "watchdog: %s ran past its budget of %0d cycles", test_name, cycle_budget);
  end

  // tests
  // register reset values, with the helper domain held in reset
  task automatic test_reg_reset();
    logic [31:0] los_all;
    los_all = 32'((1 << Channels) - 1) << StatusLos;
    read_expect(RegId, 32'h4B44_4401, '1, "ID");
    read_expect(RegCtrl, 32'h0, '1, "CTRL");
    read_expect(RegCmd, 32'h0, '1, "CMD");
    // HSET_BUSY is left out, see the test plan
    read_expect(RegStatus, los_all, ~(32'd1 << StatusHsetBusy), "STATUS");
    read_expect(RegIrqRaw, 32'h0, '1, "IRQ_RAW");
    read_expect(RegIrqEn, 32'h0, '1, "IRQ_EN");
    read_expect(RegIrqStatus, 32'h0, '1, "IRQ_STATUS");
    read_expect(RegEvents, 32'h0, '1, "EVENTS");
    read_expect(RegTagCfg, 32'h0420_0E00 | 32'((1 << Channels) - 1), '1, "TAG_CFG");
    read_expect(RegSpH, 32'h0, '1, "SP_H");
    read_expect(RegSpM, 32'h0, '1, "SP_M");
    read_expect(RegSlew, 32'h10, '1, "SLEW");
    read_expect(RegWdTicks, 32'hFF_FFFF, '1, "WD_TICKS");
    read_expect(RegAuxCfg, 32'h206, '1, "AUX_CFG");
    for (int loop = 0; loop < 2; loop++) begin
      string name;
      name = loop ? "M_" : "H_";
      read_expect(LoopBase[loop] + LoopCtrl, 32'h0, '1, {name, "CTRL"});
      read_expect(LoopBase[loop] + LoopBias, 32'h8000, '1, {name, "BIAS"});
      read_expect(LoopBase[loop] + LoopKp, 32'h0, '1, {name, "KP"});
      read_expect(LoopBase[loop] + LoopKi, 32'h0, '1, {name, "KI"});
      read_expect(LoopBase[loop] + LoopKf, 32'h0, '1, {name, "KF"});
      read_expect(LoopBase[loop] + LoopLock, 32'h0010_0040, '1, {name, "LOCK"});
      read_expect(LoopBase[loop] + LoopUnlock, 32'h0004_0400, '1, {name, "UNLOCK"});
      read_expect(LoopBase[loop] + LoopFreq, 32'h0800_0010, '1, {name, "FREQ"});
      read_expect(LoopBase[loop] + LoopSearch, 32'h0, '1, {name, "SEARCH"});
      read_expect(LoopBase[loop] + LoopHold, 32'h0008_01A9, '1, {name, "HOLD"});
      read_expect(StateBase[loop] + StateILo, 32'h0, '1, {name, "I_LO"});
      read_expect(StateBase[loop] + StateIHi, 32'h0, '1, {name, "I_HI"});
      read_expect(StateBase[loop] + StateAvgLo, 32'h0, '1, {name, "AVG_LO"});
      read_expect(StateBase[loop] + StateAvgHi, 32'h0, '1, {name, "AVG_HI"});
      read_expect(StateBase[loop] + StateDac, 32'h8000, '1, {name, "DAC"});
    end
    for (int ch = 0; ch < 4; ch++) read_expect(RegStamp0 + 12'(4 * ch), 32'h0, '1, $sformatf("STAMP%0d", ch));
    read_expect(RegEH, 32'h0, '1, "E_H");
    read_expect(RegFH, 32'h0, '1, "F_H");
    read_expect(RegEM, 32'h0, '1, "E_M");
    read_expect(RegFM, 32'h0, '1, "F_M");
    read_expect(RegAuxMean, 32'h0, '1, "AUX_MEAN");
    read_expect(RegAuxCount, 32'h0, '1, "AUX_COUNT");
    read_expect(RegSpMNow, 32'h0, '1, "SP_M_NOW");
    if (dac_h_word !== 16'h8000 || dac_m_word !== 16'h8000) begin
      fail($sformatf("DAC words 0x%04h 0x%04h after reset, registers give 0x8000", dac_h_word, dac_m_word));
    end

    // the helper domain comes out of reset and the TAG_EN 0 bundle settles
    @(negedge clk_dmtd);
    rst_dmtd_n = 1'b1;
    helper_in_reset = 1'b0;
    wait_status(StatusHelperReady, 1'b1, 400, "HELPER_READY after the helper reset");
    wait_status(StatusHsetBusy, 1'b0, 400, "HSET_BUSY after the helper reset");
    read_expect(RegStatus, los_all | (32'd1 << StatusHelperReady), '1, "STATUS with the helper running");
    if (dac_h_load !== 1'b0 || dac_m_load !== 1'b0) fail("DAC strobe without a load");
  endtask

  // refused transfers, strobes, read-only and reserved bits
  task automatic test_reg_access();
    logic [31:0] value;
    logic err;
    int loads;
    logic [11:0] unmapped[$] = '{12'h038, 12'h03C, 12'h068, 12'h07C, 12'h0A8, 12'h0FC, 12'h12C, 12'h13C,
                                 12'h154, 12'h15C, 12'h174, 12'h200, 12'h800, 12'hFFC};
    foreach (unmapped[k]) begin
      bus_access(1'b0, unmapped[k], '0, '0, value, err);
      if (err !== 1'b1 || value !== 32'h0) fail($sformatf("read of unmapped 0x%03h gave PSLVERR %b data 0x%08h",
                                                          unmapped[k], err, value));
      write_expect(unmapped[k], 32'hFFFF_FFFF, 4'hF, 1'b1, "unmapped");
    end
    for (int k = 1; k < 4; k++) begin
      bus_access(1'b0, RegSpH + 12'(k), '0, '0, value, err);
      if (err !== 1'b1 || value !== 32'h0) fail($sformatf("misaligned read at 0x%03h not refused", RegSpH + k));
      write_expect(RegSpH + 12'(k), 32'h1234, 4'hF, 1'b1, "misaligned");
    end
    read_expect(RegSpH, 32'h0, '1, "SP_H after refused writes");

    // field ranges, checked after the strobes
    write_expect(RegTagCfg, 32'h0420_0907, 4'hF, 1'b1, "NEXP 9");
    write_expect(RegTagCfg, 32'h0420_1107, 4'hF, 1'b1, "NEXP 17");
    write_expect(RegTagCfg, 32'h0401_0E07, 4'hF, 1'b1, "GLITCH 1");
    write_expect(RegTagCfg, 32'h0400_0E07, 4'hF, 1'b1, "GLITCH 0");
    write_expect(RegTagCfg, 32'h0120_0E07, 4'hF, 1'b1, "LOS_BEATS 1");
    write_expect(RegTagCfg, 32'h0020_0E07, 4'hF, 1'b1, "LOS_BEATS 0");
    write_expect(RegTagCfg, 32'h0000_0900, 4'b0010, 1'b1, "NEXP 9 by one lane");
    read_expect(RegTagCfg, 32'h0420_0E07, '1, "TAG_CFG after refused writes");
    write_expect(RegTagCfg, 32'h0702_1005, 4'hF, 1'b0, "TAG_CFG at its upper and lower limits");
    read_expect(RegTagCfg, 32'h0702_1005, '1, "TAG_CFG at its limits");
    write_expect(RegTagCfg, 32'h0000_0B00, 4'b0010, 1'b0, "NEXP 11 by one lane");
    read_expect(RegTagCfg, 32'h0702_0B05, '1, "TAG_CFG after a one-lane write");
    write_expect(RegTagCfg, 32'hF8FF_E0F0, 4'hF, 1'b1, "TAG_CFG with NEXP 0");
    write_expect(RegTagCfg, 32'hFCFF_F0FF, 4'hF, 1'b0, "TAG_CFG with every reserved bit set");
    read_expect(RegTagCfg, 32'h04FF_1000 | 32'((1 << Channels) - 1), '1, "TAG_CFG reserved and CH_EN bits");
    write_expect(RegTagCfg, 32'h0420_0E07, 4'hF, 1'b0, "TAG_CFG back to its reset value");

    write_expect(RegAuxCfg, 32'h0000_020B, 4'hF, 1'b1, "AUX_EXP 11");
    write_expect(RegAuxCfg, 32'h0000_000A, 4'hF, 1'b1, "AUX_CH 0");
    write_expect(RegAuxCfg, 32'h0000_010A, 4'hF, 1'b1, "AUX_CH 1");
    if (Channels < 4) write_expect(RegAuxCfg, 32'h0000_030A, 4'hF, 1'b1, "AUX_CH beyond NumCh");
    write_expect(RegAuxCfg, 32'h0000_020A, 4'hF, 1'b0, "AUX_EXP 10");
    read_expect(RegAuxCfg, 32'h20A, '1, "AUX_CFG");

    for (int loop = 0; loop < 2; loop++) begin
      logic [11:0] base;
      base = LoopBase[loop];
      write_expect(base + LoopLock, 32'h0000_0040, 4'hF, 1'b1, "LOCK_CNT 0");
      write_expect(base + LoopUnlock, 32'h0000_0400, 4'hF, 1'b1, "UNLOCK_CNT 0");
      write_expect(base + LoopFreq, 32'h0000_0010, 4'hF, 1'b1, "FREQ_CNT 0");
      write_expect(base + LoopHold, 32'h0008_0000, 4'hF, 1'b1, "HOLD_STEP 0");
      write_expect(base + LoopHold, 32'h0000_0000, 4'b0011, 1'b1, "HOLD_STEP 0 by two lanes");
      read_expect(base + LoopHold, 32'h0008_01A9, '1, "HOLD after refused writes");
      write_expect(base + LoopLock, 32'hFFFF_FFFF, 4'hF, 1'b0, "LOCK all ones");
      read_expect(base + LoopLock, 32'h00FF_FFFF, '1, "LOCK reserved bits");
      write_expect(base + LoopFreq, 32'hFFFF_FFFF, 4'hF, 1'b0, "FREQ all ones");
      read_expect(base + LoopFreq, 32'hFF0F_FFFF, '1, "FREQ reserved bits");
      write_expect(base + LoopKp, 32'hFFFF_FFFF, 4'hF, 1'b0, "KP all ones");
      read_expect(base + LoopKp, 32'h3FFF_FFFF, '1, "KP reserved bits");
      write_expect(base + LoopCtrl, 32'hFFFF_FFF8, 4'hF, 1'b0, "CTRL reserved bits");
      read_expect(base + LoopCtrl, 32'h0, '1, "loop CTRL reserved bits");
      write_expect(base + LoopSearch, 32'h0001_8001, 4'hF, 1'b0, "SEARCH");
      value = 32'hFFFF_8001;
      read_expect(base + LoopSearch, value, 32'h0000_FFFF, "SEARCH low half");
      write_expect(base + LoopHold, 32'h0000_0001, 4'hF, 1'b0, "HOLD_STEP 1");
      write_expect(base + LoopHold, 32'hFFFF_FFFF, 4'hF, 1'b0, "HOLD all ones");
      read_expect(base + LoopHold, 32'h001F_FFFF, '1, "HOLD reserved bits");
    end

    // read-only registers ignore writes, write-only ones read 0
    write_expect(RegId, 32'h0, 4'hF, 1'b0, "ID");
    read_expect(RegId, 32'h4B44_4401, '1, "ID after a write");
    write_expect(RegStatus, 32'hFFFF_FFFF, 4'hF, 1'b0, "STATUS");
    write_expect(RegStamp0, 32'hFFFF_FFFF, 4'hF, 1'b0, "STAMP0");
    read_expect(RegStamp0, 32'h0, '1, "STAMP0 after a write");
    write_expect(RegEvents, 32'hFFFF_FFFF, 4'hF, 1'b0, "EVENTS");
    read_expect(RegEvents, 32'h0, '1, "EVENTS after a write");
    write_expect(StateBase[0] + StateDac, 32'h1234, 4'hF, 1'b0, "H_DAC");
    read_expect(StateBase[0] + StateDac, 32'h8000, '1, "H_DAC after a write");
    write_expect(RegCmd, 32'h1, 4'hF, 1'b0, "COUNT_CLEAR");
    read_expect(RegCmd, 32'h0, '1, "CMD reads 0");
    write_expect(RegCtrl, 32'hFFFF_FFF8, 4'hF, 1'b0, "CTRL reserved");
    read_expect(RegCtrl, 32'h0, '1, "CTRL reserved bits");
    write_expect(RegSpH, 32'hABCD_1234, 4'b0001, 1'b0, "SP_H low lane");
    read_expect(RegSpH, 32'h0000_0034, '1, "SP_H after a low-lane write");
    write_expect(RegSpH, 32'hABCD_5678, 4'b1110, 1'b0, "SP_H upper lanes");
    read_expect(RegSpH, 32'h0000_5634, '1, "SP_H after an upper-lane write");
    write_expect(RegWdTicks, 32'hFFFF_FFFF, 4'hF, 1'b0, "WD_TICKS");
    read_expect(RegWdTicks, 32'h00FF_FFFF, '1, "WD_TICKS reserved");

    // the bias write loads the DAC word of a loop that is off
    loads = dac_m_loads;
    write_expect(LoopBase[1] + LoopBias, 32'h0000_1234, 4'hF, 1'b0, "M_BIAS");
    repeat (4) @(posedge clk);
    if (dac_m_word !== 16'h1234) fail($sformatf("MAIN DAC word 0x%04h after BIAS 0x1234 with the loop off",
                                                dac_m_word));
    if (dac_m_loads != loads + 1) fail($sformatf("%0d MAIN DAC loads for one BIAS write", dac_m_loads - loads));
    read_expect(StateBase[1] + StateDac, 32'h1234, '1, "M_DAC after the BIAS write");

    // TAG_CFG is refused while tagging
    ctrl_value = 32'h1;
    reg_write(RegCtrl, ctrl_value);
    write_expect(RegTagCfg, 32'h0420_0C07, 4'hF, 1'b1, "TAG_CFG while TAG_EN");
    write_expect(RegTagCfg, 32'h0420_0E07, 4'hF, 1'b1, "TAG_CFG unchanged while TAG_EN");
    read_expect(RegTagCfg, 32'h0420_0E07, '1, "TAG_CFG after the refused writes");
    write_expect(RegCtrl, 32'h0, 4'b0010, 1'b0, "CTRL without the TAG_EN lane");
    read_expect(RegCtrl, 32'h1, '1, "CTRL after an unstrobed write");
    ctrl_value = 32'h0;
    reg_write(RegCtrl, ctrl_value);
    write_expect(RegTagCfg, 32'h0420_0C07, 4'hF, 1'b0, "TAG_CFG after TAG_EN cleared");

    // wide values latch their high word
    read_expect(StateBase[0] + StateILo, 32'h0, '1, "H_I_LO");
    read_expect(StateBase[0] + StateIHi, 32'h0, '1, "H_I_HI");
  endtask

  // stamps, errors, periods and AUX blocks read back against the model
  task automatic test_stamps(input int beats);
    logic [31:0] value;
    int blocks_checked;
    ref_osc.set_offset(2.0e-6);
    fb_osc.set_offset(-3.0e-6);
    fb_osc.add_cycles(0.3);
    aux_delay_ps[ChAux] = 0.71 / f_in_hz * 1.0e12;
    set_tag_cfg(4'((1 << Channels) - 1), nexp, glitch, los_beats);
    pd.sp_h = 37;
    reg_write(RegSpH, 32'(pd.sp_h));
    pd.aux.exponent = 2;
    reg_write(RegAuxCfg, 32'h0000_0202);
    start_tagging();

    blocks_checked = 0;
    for (int beat = 0; beat < beats; beat++) begin
      wait_helper_edges(beat_cycles() - 100);
      wait_quiet(100, 60);
      check_readback($sformatf("beat %0d", beat));
      if (aux_blocks > 0) begin
        reg_read(RegAuxCount, value);
        if (value != 4) fail($sformatf("AUX_COUNT %0d, expected 4", value));
        reg_read(RegAuxMean, value);
        if (longint'(signed'(value[27:0])) != pd.aux_sum_mod) begin
          fail($sformatf("beat %0d: AUX_MEAN %0d, model %0d", beat, signed'(value[27:0]), pd.aux_sum_mod));
        end
        blocks_checked++;
      end
    end
    if (pd.updates_h < beats - 4 || pd.updates_m < beats - 4) begin
      fail($sformatf("only %0d HELPER and %0d MAIN updates in the model over %0d beats", pd.updates_h,
                     pd.updates_m, beats));
    end
    reg_read(RegIrqRaw, value);
    if (!value[IrqAuxDone]) fail("AUX_DONE not raised");
    reg_read(RegEvents, value);
    if (value != 0) fail($sformatf("EVENTS 0x%08h with clean clocks", value));
    $display("METRIC stamps_beats=%0d aux_blocks=%0d h_updates=%0d m_updates=%0d", beats, blocks_checked,
             pd.updates_h, pd.updates_m);
  endtask

  // AUX stepped over one input period, one 2^A block per step
  task automatic test_aux_sweep(input int steps, input int first_step, input int step_count);
    logic [31:0] value;
    real worst_model;
    real worst_ideal;
    real worst_jump;
    real previous;
    bit have_previous;
    real period_ps;
    int exponent;
    exponent = 6;
    period_ps = 1.0e12 / f_in_hz;
    set_tag_cfg(4'((1 << Channels) - 1) & 4'b1101, nexp, glitch, los_beats);
    pd.aux.exponent = exponent;
    reg_write(RegAuxCfg, 32'h0000_0200 | 32'(exponent));
    aux_delay_ps[ChAux] = period_ps * real'(first_step) / real'(steps);
    start_tagging();

    // each step starts right after the model closes a block, so that the
    // next block holds that step alone
    while (aux_blocks == 0) @(posedge clk_dmtd);

    worst_model = 0.0;
    worst_ideal = 0.0;
    worst_jump = 0.0;
    have_previous = 1'b0;
    for (int k = 0; k < step_count; k++) begin
      int step;
      int blocks;
      real ideal;
      real seen;
      real error;
      step = (first_step + k) % steps;
      aux_delay_ps[ChAux] = period_ps * real'(step) / real'(steps);
      blocks = aux_blocks;
      while (aux_blocks == blocks) @(posedge clk_dmtd);
      wait_helper_edges(200);
      reg_read(RegAuxMean, value);
      seen = real'(signed'(value[27:0])) / real'(1 << exponent);
      ideal = real'(step) / real'(steps) * real'(beat_cycles());
      error = real'(wrap_mod(longint'($floor((seen - ideal) * 1024.0 + 0.5)), beat_cycles() * 1024)) / 1024.0;
      if (abs_real(error) > worst_ideal) worst_ideal = abs_real(error);
      if (abs_real(seen - aux_means[$]) > worst_model) worst_model = abs_real(seen - aux_means[$]);
      if (abs_real(error) > 2.0) fail($sformatf("step %0d: AUX_MEAN %0.3f, ideal %0.3f", step, seen, ideal));
      if (seen != aux_means[$]) fail($sformatf("step %0d: AUX_MEAN %0.3f, model block mean %0.3f", step, seen,
                                               aux_means[$]));
      if (have_previous) begin
        real jump;
        jump = real'(wrap_mod(longint'($floor((seen - previous) * 1024.0 + 0.5)), beat_cycles() * 1024)) / 1024.0;
        jump = jump - real'(beat_cycles()) / real'(steps);
        if (abs_real(jump) > worst_jump) worst_jump = abs_real(jump);
        if (abs_real(jump) > 4.0) fail($sformatf("step %0d: mean moved %0.3f from the previous step", step, jump));
      end
      previous = seen;
      have_previous = 1'b1;
      if (verbose) $display("step %0d mean %0.3f ideal %0.3f", step, seen, ideal);
    end
    $display("METRIC aux_sweep_steps=%0d max_error_ideal=%0.3f max_error_model=%0.3f max_step_error=%0.3f",
             step_count, worst_ideal, worst_model, worst_jump);
  endtask

  // loop updates seen by the model, with the tick of the stamp
  typedef struct {
    longint tick;
    longint cycle;
    longint phase;
    longint freq;
  } update_s;

  update_s updates_h[$];
  update_s updates_m[$];
  int dac_max_step[2];
  bit dac_step_watch[2];
  logic [15:0] dac_last[2];
  longint last_ref_edge;
  longint last_fb_edge;
  longint last_tick[Channels];

  function automatic void stamp_taken(int ch, longint cycle);
    stamps_seen[ch]++;
    last_tick[ch] = tick;
    if (ch == ChRef) last_ref_edge = helper_edges;
    if (ch == ChFb) last_fb_edge = helper_edges;
    if (ch == ChRef && pd.h_valid) updates_h.push_back('{tick, helper_edges, pd.e_h, pd.f_h});
    if (ch == ChFb && pd.m_valid) updates_m.push_back('{tick, helper_edges, pd.raw_m, pd.f_m});
  endfunction

  function automatic void dac_load(int loop, logic [15:0] word);
    int step;
    step = int'(word) - int'(dac_last[loop]);
    if (step < 0) step = -step;
    if (dac_step_watch[loop] && step > dac_max_step[loop]) dac_max_step[loop] = step;
    dac_last[loop] = word;
  endfunction

  // loop settings, gains relative to the plant gain G in tag units per DAC LSB per beat
  typedef struct {
    real plant_gain;
    real kp;
    real ki;
    real kf;
    int lock_thr;
    int lock_cnt;
    int unlock_thr;
    int unlock_cnt;
    int freq_thr;
    int freq_cnt;
    int search;
    int hold_step;
    int avg_shift;
    int bias;
  } loop_cfg_s;

  loop_cfg_s loop_cfg[2];

  function automatic logic [31:0] gain_word(input real value);
    int shift;
    real mantissa;
    shift = 0;
    mantissa = value * real'(1 << 24);
    while (mantissa < real'(1 << 23) && shift < 40 && mantissa > 0.0) begin
      mantissa = mantissa * 2.0;
      shift++;
    end
    if (mantissa >= real'(1 << 24)) mantissa = real'((1 << 24) - 1);
    return {2'b00, 6'(shift), 24'(longint'(mantissa))};
  endfunction

  function automatic real gain_value(input logic [31:0] word);
    return real'(word[23:0]) / real'(1 << 24) / (2.0 ** real'(word[29:24]));
  endfunction

  function automatic void default_loop(int loop, real plant_gain);
    loop_cfg[loop].plant_gain = plant_gain;
    loop_cfg[loop].kp = 0.25 / plant_gain;
    loop_cfg[loop].ki = 0.02 / plant_gain;
    loop_cfg[loop].kf = 0.5 / plant_gain;
    loop_cfg[loop].lock_thr = 16;
    loop_cfg[loop].lock_cnt = 16;
    loop_cfg[loop].unlock_thr = 200;
    loop_cfg[loop].unlock_cnt = 4;
    loop_cfg[loop].freq_thr = 2;
    loop_cfg[loop].freq_cnt = 4;
    loop_cfg[loop].search = 0;
    loop_cfg[loop].hold_step = 100;
    loop_cfg[loop].avg_shift = 6;
    loop_cfg[loop].bias = 32768;
  endfunction

  // the helper oscillator tunes down with its word, so that both loops run
  // with the default polarity
  task automatic set_plant(input real helper_gain, input real main_gain);
    real n;
    n = real'(beat_cycles());
    helper_osc.tune_per_lsb = -helper_gain / (n * (n + 1.0));
    fb_osc.tune_per_lsb = main_gain / (n * (n + 1.0));
    helper_osc.tau_ps = 100_000.0;
    fb_osc.tau_ps = 100_000.0;
    helper_osc.load(dac_h_word);
    fb_osc.load(dac_m_word);
  endtask

  task automatic program_loop(input int loop, input bit enable);
    logic [11:0] base;
    base = LoopBase[loop];
    reg_write(base + LoopBias, 32'(loop_cfg[loop].bias));
    reg_write(base + LoopKp, gain_word(loop_cfg[loop].kp));
    reg_write(base + LoopKi, gain_word(loop_cfg[loop].ki));
    reg_write(base + LoopKf, gain_word(loop_cfg[loop].kf));
    reg_write(base + LoopLock, {8'd0, 8'(loop_cfg[loop].lock_cnt), 16'(loop_cfg[loop].lock_thr)});
    reg_write(base + LoopUnlock, {8'd0, 8'(loop_cfg[loop].unlock_cnt), 16'(loop_cfg[loop].unlock_thr)});
    reg_write(base + LoopFreq, {8'(loop_cfg[loop].freq_cnt), 4'd0, 20'(loop_cfg[loop].freq_thr)});
    reg_write(base + LoopSearch, 32'(16'(loop_cfg[loop].search)));
    reg_write(base + LoopHold, {11'd0, 5'(loop_cfg[loop].avg_shift), 16'(loop_cfg[loop].hold_step)});
    if (enable) reg_write(base + LoopCtrl, 32'h1);
  endtask

  function automatic int loop_mode(input logic [31:0] status, input int loop);
    return loop ? int'(status[9:8]) : int'(status[1:0]);
  endfunction

  function automatic bit loop_locked(input logic [31:0] status, input int loop);
    return loop ? status[10] : status[2];
  endfunction

  // polls STATUS once per half beat, returns the beats waited or -1
  task automatic wait_locked(input int loop, input int max_beats, output int beats);
    logic [31:0] status;
    longint start;
    start = helper_edges;
    beats = -1;
    do begin
      wait_helper_edges(beat_cycles() / 2);
      reg_read(RegStatus, status);
      if (loop_locked(status, loop)) beats = int'((helper_edges - start) / beat_cycles());
    end while (beats < 0 && helper_edges - start < longint'(max_beats) * beat_cycles());
  endtask

  // mean of the model's MAIN phase against a setpoint over a number of updates
  task automatic mean_main_error(input int count, input longint setpoint, output real mean, output real rms,
                                 output bit stayed_locked);
    real sum;
    real squares;
    int taken;
    logic [31:0] status;
    updates_m.delete();
    sum = 0.0;
    squares = 0.0;
    taken = 0;
    stayed_locked = 1'b1;
    while (taken < count) begin
      wait (updates_m.size() > 0);
      begin
        update_s u;
        real e;
        u = updates_m.pop_front();
        e = real'(wrap_mod(u.phase - setpoint, beat_cycles()));
        sum += e;
        squares += e * e;
        taken++;
      end
      if (taken % 50 == 0) begin
        reg_read(RegStatus, status);
        if (!status[10]) stayed_locked = 1'b0;
      end
    end
    mean = sum / real'(count);
    rms = $sqrt(squares / real'(count));
  endtask

  // MAIN from a frequency offset with the helper exact
  task automatic start_main(input real offset, input longint setpoint, input real gain);
    default_loop(1, gain);
    set_plant(0.5, gain);
    fb_osc.set_offset(offset);
    set_tag_cfg(4'b0011, nexp, glitch, los_beats);
    ctrl_value[CtrlHelperExt] = 1'b1;
    reg_write(RegCtrl, ctrl_value);
    reg_write(RegSpM, 32'(setpoint));
    sp_m_target = setpoint;
    reg_write(RegIrqEn, 32'h1FF);
    program_loop(1, 1'b0);
    start_tagging();
    reg_write(LoopBase[1] + LoopCtrl, 32'h1);
  endtask

  task automatic test_main_lock(input int beats);
    int lock_beats;
    real mean;
    real rms;
    bit stayed;
    logic [31:0] value;
    longint setpoint;
    setpoint = beat_cycles() / 4 + 44;
    start_main(5.0e-6, setpoint, 0.5);
    wait_locked(1, 600, lock_beats);
    if (lock_beats < 0) begin
      fail("MAIN did not declare lock within 600 beats");
      return;
    end
    reg_read(RegIrqRaw, value);
    if (!value[IrqMLock]) fail("M_LOCK not raised with the lock");
    reg_write(RegIrqRaw, value);
    mean_main_error(beats, setpoint, mean, rms, stayed);
    if (!stayed) fail("MAIN left lock during the measurement");
    if (abs_real(mean) > 1.0) fail($sformatf("mean MAIN phase error %0.3f tag units over %0d beats", mean, beats));
    reg_read(RegIrqRaw, value);
    if (value[IrqMUnlock]) fail("M_UNLOCK raised after lock");
    reg_read(RegSpMNow, value);
    if (value != setpoint) fail($sformatf("SP_M_NOW %0d, target %0d", value, setpoint));
    $display("METRIC main_lock_beats=%0d mean_error_tag=%0.3f rms_error_tag=%0.3f over %0d beats nexp=%0d",
             lock_beats, mean, rms, beats, nexp);
  endtask


  // HELPER from a helper frequency offset, REF alone
  task automatic start_helper(input real offset, input real gain, input int search);
    default_loop(0, gain);
    loop_cfg[0].search = search;
    helper_vcxo = 1'b1;
    set_plant(gain, 0.5);
    helper_osc.set_offset(offset);
    set_tag_cfg(4'b0001, nexp, glitch, los_beats);
    reg_write(RegIrqEn, 32'h1FF);
    program_loop(0, 1'b0);
    start_tagging();
    reg_write(LoopBase[0] + LoopCtrl, 32'h1);
  endtask

  // pull-in from an offset given in units of the capture range 1/(4N)
  task automatic test_pull_in(input real range_share, input int search);
    int lock_beats;
    real n;
    real gain;
    real mean;
    int taken;
    n = real'(beat_cycles());
    gain = (nexp >= 16) ? 2.0 : 0.5;
    start_helper(range_share / (4.0 * n), gain, search);
    wait_locked(0, 400, lock_beats);
    if (lock_beats < 0) begin
      fail($sformatf("HELPER did not lock within 400 beats from %0.2f of the capture range", range_share));
      return;
    end
    updates_h.delete();
    mean = 0.0;
    taken = 0;
    while (taken < 64) begin
      update_s u;
      wait (updates_h.size() > 0);
      u = updates_h.pop_front();
      mean += real'(u.phase);
      taken++;
    end
    mean = mean / 64.0;
    if (abs_real(mean) > 2.0) fail($sformatf("HELPER mean phase error %0.2f after lock", mean));
    $display("METRIC pull_in_nexp=%0d offset_share=%0.2f lock_beats=%0d mean_error_tag=%0.3f", nexp,
             range_share, lock_beats, mean);
  endtask

  // phase-step response against the expected closed-loop response
  real tf_error[$];

  task automatic read_tf_file(input string path);
    int fd;
    int count;
    int index;
    real e;
    real u;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s, written by dd_loop_tf.py", path));
      return;
    end
    tf_error.delete();
    while ($fgets(line, fd)) begin
      if (line.len() == 0 || line.getc(0) == "#") continue;
      if ($sscanf(line, "count %d", count) == 1) continue;
      if ($sscanf(line, "%d %f %f", index, e, u) == 3) tf_error.push_back(e);
    end
    $fclose(fd);
    if (tf_error.size() == 0) fail($sformatf("no response in %s", path));
  endtask

  task automatic test_step(input int loop, input string path);
    int lock_beats;
    real step_tag;
    real base;
    real worst;
    real tolerance;
    longint t0;
    longint ref_close;
    longint setpoint;
    int count;
    read_tf_file(path);
    if (tf_error.size() == 0) return;
    step_tag = tf_error[0];
    setpoint = beat_cycles() / 4 + 44;
    if (loop == 0) start_helper(0.0, 0.5, 0);
    else start_main(2.0e-6, setpoint, 0.5);
    wait_locked(loop, 400, lock_beats);
    if (lock_beats < 0) begin
      fail("no lock before the phase step");
      return;
    end
    wait_helper_edges(100 * beat_cycles());

    // steady-state phase before the step
    base = 0.0;
    if (loop == 0) updates_h.delete();
    else updates_m.delete();
    wait_helper_edges(32 * beat_cycles());
    count = (loop == 0) ? updates_h.size() : updates_m.size();
    for (int k = 0; k < count; k++) begin
      base += (loop == 0) ? real'(updates_h[k].phase) : real'(wrap_mod(updates_m[k].phase - setpoint,
                                                                            beat_cycles()));
    end
    base = base / real'(count);

    // REF moves by the step, later for HELPER and earlier seen from FB
    wait_quiet(16, 64);
    t0 = helper_edges;
    if (loop == 0) updates_h.delete();
    else updates_m.delete();
    ref_osc.add_cycles(((loop == 0) ? -1.0 : 1.0) * step_tag / real'(beat_cycles()));
    wait (last_ref_edge > t0);
    ref_close = last_ref_edge;
    if (loop == 0) while (updates_h.size() > 0 && updates_h[0].cycle < ref_close) void'(updates_h.pop_front());
    else while (updates_m.size() > 0 && updates_m[0].cycle < ref_close) void'(updates_m.pop_front());

    worst = 0.0;
    tolerance = 3.0 + 0.05 * abs_real(step_tag);
    for (int k = 0; k < tf_error.size(); k++) begin
      update_s u;
      real seen;
      if (loop == 0) begin
        wait (updates_h.size() > 0);
        u = updates_h.pop_front();
        seen = real'(u.phase) - base;
      end else begin
        wait (updates_m.size() > 0);
        u = updates_m.pop_front();
        seen = real'(wrap_mod(u.phase - setpoint, beat_cycles())) - base;
      end
      if (abs_real(seen - tf_error[k]) > worst) worst = abs_real(seen - tf_error[k]);
      if (abs_real(seen - tf_error[k]) > tolerance) begin
        fail($sformatf("update %0d after the step: error %0.2f, expected %0.2f", k, seen, tf_error[k]));
      end
      if (verbose) $display("step update %0d seen %0.2f expected %0.2f", k, seen, tf_error[k]);
    end
    $display("METRIC step_%s_max_deviation_tag=%0.2f tolerance_tag=%0.2f step_tag=%0.1f",
             loop ? "main" : "helper", worst, tolerance, step_tag);
  endtask

  // setpoint move of half a period while locked
  task automatic test_slew();
    int lock_beats;
    int slew;
    longint setpoint;
    longint target;
    longint now_sp;
    longint previous;
    longint largest;
    int polls;
    logic [31:0] value;
    logic [31:0] status;
    bit done;
    real mean;
    real rms;
    bit stayed;
    slew = 8;
    setpoint = beat_cycles() / 4 + 44;
    start_main(2.0e-6, setpoint, 0.5);
    reg_write(RegSlew, 32'(slew));
    wait_locked(1, 400, lock_beats);
    if (lock_beats < 0) begin
      fail("MAIN did not lock before the setpoint move");
      return;
    end
    wait_helper_edges(50 * beat_cycles());
    reg_write(RegIrqRaw, 32'h1FF);

    target = (setpoint + beat_cycles() / 2) % beat_cycles();
    reg_write(RegSpM, 32'(target));
    sp_m_target = target;
    previous = setpoint;
    largest = 0;
    polls = 0;
    done = 1'b0;
    while (!done && polls < 4 * beat_cycles() / slew) begin
      wait_helper_edges(beat_cycles() / 2);
      reg_read(RegSpMNow, value);
      reg_read(RegStatus, status);
      now_sp = longint'(value[15:0]);
      if (abs64(wrap_mod(now_sp - previous, beat_cycles())) > largest) begin
        largest = abs64(wrap_mod(now_sp - previous, beat_cycles()));
      end
      if (!status[10]) fail($sformatf("MAIN not locked during the setpoint move at sp_m %0d", now_sp));
      previous = now_sp;
      polls++;
      done = (now_sp == target);
    end
    if (!done) fail($sformatf("sp_m at %0d, not at the target %0d", previous, target));
    if (largest > slew) fail($sformatf("sp_m moved %0d in half a beat, SLEW is %0d", largest, slew));
    wait_helper_edges(4 * beat_cycles());
    reg_read(RegIrqRaw, value);
    if (!value[IrqShiftDone]) fail("SHIFT_DONE not raised after the move");
    if (value[IrqMUnlock]) fail("M_UNLOCK raised during the move");
    wait_helper_edges(60 * beat_cycles());
    mean_main_error(200, target, mean, rms, stayed);
    if (!stayed) fail("MAIN left lock after the move");
    if (abs_real(mean) > 1.0) fail($sformatf("mean error %0.3f against the new setpoint", mean));
    $display("METRIC slew_largest_step=%0d slew=%0d polls=%0d mean_after_tag=%0.3f", largest, slew, polls, mean);
  endtask


  function automatic int largest_step_after(input longint from_tick);
    int largest;
    largest = 0;
    for (int k = 1; k < main_loads.size(); k++) begin
      int step;
      if (main_loads[k].tick <= from_tick) continue;
      step = main_loads[k].word - main_loads[k-1].word;
      if (step < 0) step = -step;
      if (step > largest) largest = step;
    end
    return largest;
  endfunction

  // blank a channel over exactly one beat, starting in its low half
  task automatic drop_beat(input int ch);
    while (!(channel_phase(ch) > 0.55 && channel_phase(ch) < 0.6)) @(posedge clk_dmtd);
    blank[ch] = 1'b1;
    wait_helper_edges(beat_cycles());
    blank[ch] = 1'b0;
  endtask

  // MAIN locked with HOLD_EN and a large P gain, up to the REF stamp after which REF goes quiet
  task automatic lock_main_before_ref_loss(input int hold_step, output bit locked,
                                           output longint lost_edge);
    int lock_beats;
    longint setpoint;
    locked = 1'b0;
    lost_edge = -1;
    setpoint = beat_cycles() / 4 + 44;
    default_loop(1, 0.5);
    loop_cfg[1].kp = 0.9 / 0.5;
    loop_cfg[1].avg_shift = 12;
    loop_cfg[1].hold_step = hold_step;
    set_plant(0.5, 0.5);
    fb_osc.set_offset(5.0e-6);
    set_tag_cfg(4'b0011, nexp, glitch, los_beats);
    ctrl_value[CtrlHelperExt] = 1'b1;
    ctrl_value[CtrlHoldEn] = 1'b1;
    reg_write(RegCtrl, ctrl_value);
    reg_write(RegSpM, 32'(setpoint));
    sp_m_target = setpoint;
    program_loop(1, 1'b0);
    start_tagging();
    reg_write(LoopBase[1] + LoopCtrl, 32'h1);
    wait_locked(1, 600, lock_beats);
    locked = lock_beats >= 0;
    if (!locked) begin
      fail("MAIN did not lock before the REF loss");
      return;
    end
    reg_write(RegIrqRaw, 32'h1FF);

    // REF goes quiet right after one of its stamps
    main_loads.delete();
    wait (last_ref_edge > helper_edges - 2);
    lost_edge = last_ref_edge;
  endtask

  // REF lost soon after lock with a large P term, then restored
  task automatic test_ref_loss();
    int lock_beats;
    bit locked;
    longint lost_edge;
    longint hold_edge;
    longint previous_poll;
    logic [31:0] status;
    logic [31:0] value;
    int largest;
    int polls;
    lock_main_before_ref_loss(50, locked, lost_edge);
    if (!locked) return;
    blank[ChRef] = 1'b1;
    previous_poll = tick;
    hold_edge = -1;
    polls = 0;
    while (hold_edge < 0 && polls < 4000) begin
      repeat (8) @(posedge clk);
      reg_read(RegStatus, status);
      if (status[9:8] == 2'(LOOP_HOLD)) hold_edge = helper_edges;
      else previous_poll = tick;
      polls++;
    end
    if (hold_edge < 0) begin
      fail("MAIN did not enter HOLD after the REF loss");
      blank[ChRef] = 1'b0;
      return;
    end
    if (hold_edge - lost_edge > longint'(los_beats) * beat_cycles() + 40) begin
      fail($sformatf("HOLD %0d helper cycles after the last REF stamp, LOS time is %0d", hold_edge - lost_edge,
                     longint'(los_beats) * beat_cycles()));
    end
    reg_read(RegIrqRaw, value);
    if (!value[IrqHoldover]) fail("HOLDOVER not raised");
    if (!value[IrqLos]) fail("LOS not raised for the REF loss");

    // the word walks to the average one LSB at a time
    wait_helper_edges(8 * beat_cycles());
    largest = largest_step_after(previous_poll);
    if (largest > 1) fail($sformatf("MAIN DAC stepped %0d LSB on or after the HOLD entry", largest));
    begin
      real needed;
      needed = 32768.0 - 5.0e-6 / fb_osc.tune_per_lsb;
      if (abs_real(real'(dac_m_word) - needed) > 8.0) begin
        fail($sformatf("HOLD word %0d, the oscillator needs %0.1f", dac_m_word, needed));
      end
    end

    // REF returns and MAIN relocks
    blank[ChRef] = 1'b0;
    wait_locked(1, 600, lock_beats);
    if (lock_beats < 0) fail("MAIN did not relock after REF returned");
    $display("METRIC ref_loss_hold_cycles=%0d los_cycles=%0d largest_hold_step=%0d relock_beats=%0d",
             hold_edge - lost_edge, longint'(los_beats) * beat_cycles(), largest, lock_beats);
  endtask

  // one REF beat dropped while MAIN is locked
  task automatic test_drop_beat();
    int lock_beats;
    longint setpoint;
    longint t0;
    logic [31:0] status;
    logic [31:0] value;
    int steady;
    int after;
    bit bad_status;
    setpoint = beat_cycles() / 4 + 44;
    start_main(2.0e-6, setpoint, 0.5);
    reg_write(RegCtrl, ctrl_value | 32'h2);
    ctrl_value[CtrlHoldEn] = 1'b1;
    wait_locked(1, 400, lock_beats);
    if (lock_beats < 0) begin
      fail("MAIN did not lock before the dropped beat");
      return;
    end
    wait_helper_edges(20 * beat_cycles());
    main_loads.delete();
    wait_helper_edges(40 * beat_cycles());
    steady = largest_step_after(0);
    reg_write(RegIrqRaw, 32'h1FF);
    main_loads.delete();

    t0 = tick;
    bad_status = 1'b0;
    fork
      drop_beat(ChRef);
      begin
        repeat (24) begin
          wait_helper_edges(beat_cycles() / 8);
          reg_read(RegStatus, status);
          if (status[StatusLos] || status[9:8] != 2'(LOOP_PHASE) || !status[10]) bad_status = 1'b1;
        end
      end
    join
    wait_helper_edges(6 * beat_cycles());
    reg_read(RegStatus, status);
    if (status[StatusLos] || status[9:8] != 2'(LOOP_PHASE) || !status[10]) bad_status = 1'b1;
    if (bad_status) fail("REF LOS, a mode change or a loss of lock after one dropped beat");
    reg_read(RegIrqRaw, value);
    if (value[IrqLos] || value[IrqHoldover] || value[IrqMUnlock]) begin
      fail($sformatf("IRQ_RAW 0x%03h after one dropped beat", value));
    end
    after = largest_step_after(t0);
    if (after > steady + 1) fail($sformatf("MAIN DAC step %0d after the dropped beat, %0d before", after, steady));
    $display("METRIC drop_beat_largest_step=%0d before=%0d", after, steady);
  endtask

  // helper clock stopped, the watchdog takes over
  task automatic test_helper_stop();
    int lock_beats;
    longint setpoint;
    longint wd_ticks;
    longint last_stamp_tick;
    longint lost_tick;
    logic [31:0] status;
    logic [31:0] value;
    setpoint = beat_cycles() / 4 + 44;
    wd_ticks = longint'(6.0 * real'(beat_cycles()) * exact_helper_period() / real'(sys_period_ps));
    start_main(2.0e-6, setpoint, 0.5);
    ctrl_value[CtrlHoldEn] = 1'b1;
    reg_write(RegCtrl, ctrl_value);
    reg_write(RegWdTicks, 32'(wd_ticks));
    wait_locked(1, 400, lock_beats);
    if (lock_beats < 0) begin
      fail("MAIN did not lock before the helper stopped");
      return;
    end
    reg_write(RegIrqRaw, 32'h1FF);

    wait_quiet(64, 128);
    helper_stop = 1'b1;
    last_stamp_tick = (last_tick[ChRef] < last_tick[ChFb]) ? last_tick[ChRef] : last_tick[ChFb];
    lost_tick = -1;
    while (lost_tick < 0 && tick - last_stamp_tick < 2 * wd_ticks) begin
      repeat (8) @(posedge clk);
      reg_read(RegStatus, status);
      if (status[StatusHelperLost]) lost_tick = tick;
    end
    if (lost_tick < 0) begin
      fail("HELPER_LOST not set after twice WD_TICKS");
    end else begin
      if (lost_tick - last_stamp_tick > wd_ticks + 60) begin
        fail($sformatf("HELPER_LOST %0d ticks after the last stamp, WD_TICKS %0d", lost_tick - last_stamp_tick,
                       wd_ticks));
      end
      if (lost_tick - last_stamp_tick < wd_ticks - 60) begin
        fail($sformatf("HELPER_LOST early, %0d ticks after the last stamp", lost_tick - last_stamp_tick));
      end
    end
    repeat (20) @(posedge clk);
    reg_read(RegStatus, status);
    if (status[9:8] != 2'(LOOP_HOLD)) fail($sformatf("M_MODE %0d after HELPER_LOST, HOLD expected", status[9:8]));
    if (status[StatusLos+2:StatusLos] != 3'b111) fail("not every channel LOS after HELPER_LOST");
    reg_read(RegIrqRaw, value);
    if (!value[IrqLos] || !value[IrqHoldover]) fail($sformatf("IRQ_RAW 0x%03h after HELPER_LOST", value));

    helper_stop = 1'b0;
    wait_locked(1, 600, lock_beats);
    if (lock_beats < 0) fail("MAIN did not relock after the helper restarted");
    reg_read(RegStatus, status);
    if (status[StatusHelperLost]) fail("HELPER_LOST still set after stamps returned");
    $display("METRIC helper_stop_lost_after_ticks=%0d wd_ticks=%0d relock_beats=%0d", lost_tick - last_stamp_tick,
             wd_ticks, lock_beats);
  endtask


  // both loops programmed on the helper oscillator and the FB oscillator,
  // tagging with both loops off
  task automatic setup_both(input longint setpoint, input real helper_offset, input real fb_offset);
    default_loop(0, 0.5);
    default_loop(1, 0.5);
    helper_vcxo = 1'b1;
    set_plant(0.5, 0.5);
    helper_osc.set_offset(helper_offset);
    fb_osc.set_offset(fb_offset);
    fb_osc.add_cycles(0.4);
    aux_delay_ps[ChAux] = 0.3 / f_in_hz * 1.0e12;
    ctrl_value[CtrlHoldEn] = 1'b1;
    reg_write(RegCtrl, ctrl_value);
    set_tag_cfg(4'((1 << Channels) - 1), nexp, glitch, los_beats);
    reg_write(RegSpM, 32'(setpoint));
    sp_m_target = setpoint;
    reg_write(RegIrqEn, 32'h1FF);
    program_loop(0, 1'b0);
    program_loop(1, 1'b0);
    start_tagging();
  endtask

  task automatic start_both(input longint setpoint);
    setup_both(setpoint, 30.0e-6, -20.0e-6);
    reg_write(LoopBase[0] + LoopCtrl, 32'h1);
    reg_write(LoopBase[1] + LoopCtrl, 32'h1);
  endtask

  task automatic wait_both_locked(input int max_beats, input string where, output int beats);
    int helper_beats;
    int main_beats;
    wait_locked(0, max_beats, helper_beats);
    wait_locked(1, max_beats, main_beats);
    if (helper_beats < 0 || main_beats < 0) begin
      fail($sformatf("%s: HELPER locked after %0d beats, MAIN after %0d (-1 is never)", where, helper_beats,
                     main_beats));
    end
    beats = helper_beats + main_beats;
  endtask

  // MAIN enabled from 5 ppm once HELPER has locked from its own offset, so
  // both the MAIN lock and the measured beats run on a locked helper
  task automatic test_main_lock_helper(input int beats);
    int helper_beats;
    int main_beats;
    real helper_offset;
    real mean;
    real rms;
    bit stayed;
    bit helper_stayed;
    bit measuring;
    string result;
    logic [31:0] status;
    logic [31:0] value;
    longint setpoint;
    setpoint = beat_cycles() / 4 + 44;
    helper_offset = 0.65 / (4.0 * real'(beat_cycles()));
    setup_both(setpoint, helper_offset, 5.0e-6);
    reg_write(LoopBase[0] + LoopCtrl, 32'h1);
    wait_locked(0, 600, helper_beats);
    if (helper_beats < 0) begin
      fail("HELPER did not declare lock within 600 beats");
      return;
    end

    reg_write(LoopBase[1] + LoopCtrl, 32'h1);
    wait_locked(1, 600, main_beats);
    if (main_beats < 0) begin
      fail("MAIN did not declare lock within 600 beats of its enable with HELPER locked");
      return;
    end
    reg_read(RegIrqRaw, value);
    if (!value[IrqHLock]) fail("H_LOCK not raised with the HELPER lock");
    if (!value[IrqMLock]) fail("M_LOCK not raised with the MAIN lock");
    if (value[IrqHUnlock]) fail("H_UNLOCK raised before the MAIN lock");
    reg_write(RegIrqRaw, value);

    // stamps and errors exact with both loops locked
    for (int k = 0; k < 4; k++) begin
      wait_helper_edges(beat_cycles());
      wait_quiet(100, 60);
      check_readback($sformatf("both locked, beat %0d", k));
    end

    // HELPER polled while the model's MAIN errors are averaged
    measuring = 1'b1;
    helper_stayed = 1'b1;
    fork
      begin
        mean_main_error(beats, setpoint, mean, rms, stayed);
        measuring = 1'b0;
      end
      while (measuring) begin
        wait_helper_edges(8 * beat_cycles());
        reg_read(RegStatus, status);
        if (!loop_locked(status, 0)) helper_stayed = 1'b0;
      end
    join
    if (!stayed) fail("MAIN left lock during the measurement");
    if (!helper_stayed) fail("HELPER left lock during the measurement");
    if (abs_real(mean) > 1.0) fail($sformatf("mean MAIN phase error %0.3f tag units over %0d beats", mean, beats));
    reg_read(RegStatus, status);
    for (int loop = 0; loop < 2; loop++) begin
      if (loop_mode(status, loop) != LOOP_PHASE || !loop_locked(status, loop)) begin
        fail($sformatf("%s not locked in PHASE after the measurement, STATUS 0x%08h",
                       (loop == 1) ? "MAIN" : "HELPER", status));
      end
    end
    reg_read(RegIrqRaw, value);
    if (value[IrqHUnlock]) fail("H_UNLOCK raised after lock");
    if (value[IrqMUnlock]) fail("M_UNLOCK raised after lock");
    if (value[IrqLos] || value[IrqHoldover]) fail($sformatf("IRQ_RAW 0x%03h, LOS or HOLDOVER after lock", value));
    reg_read(RegSpMNow, value);
    if (value != setpoint) fail($sformatf("SP_M_NOW %0d, target %0d", value, setpoint));
    result = $sformatf("helper_lock_beats=%0d main_lock_beats=%0d mean_error_tag=%0.3f rms_error_tag=%0.3f",
                       helper_beats, main_beats, mean, rms);
    $display("METRIC %s over %0d beats nexp=%0d helper_offset_ppm=%0.2f", result, beats, nexp, helper_offset * 1.0e6);
  endtask

  // helper-domain reset alone, mid-traffic, with settings other than the defaults
  task automatic test_helper_reset();
    int beats;
    logic [31:0] status;
    logic [31:0] value;
    longint setpoint;
    bit fell;
    nexp = 11;
    glitch = 6;
    los_beats = 3;
    setpoint = beat_cycles() / 3;
    set_tag_cfg(4'((1 << Channels) - 1), nexp, glitch, los_beats);
    start_both(setpoint);
    wait_both_locked(800, "before the helper reset", beats);
    for (int k = 0; k < 4; k++) begin
      wait_helper_edges(beat_cycles());
      wait_quiet(100, 60);
      check_readback($sformatf("before the helper reset, beat %0d", k));
    end
    reg_write(RegIrqRaw, 32'h1FF);

    fork
      helper_reset(40);
      begin
        fell = 1'b0;
        repeat (20) begin
          reg_read(RegStatus, status);
          if (!status[StatusHelperReady] && status[StatusLos+2:StatusLos] == 3'b111) fell = 1'b1;
        end
      end
    join
    if (!fell) fail("HELPER_READY did not fall with every channel LOS during the helper reset");
    reg_read(RegIrqRaw, value);
    if (!value[IrqLos]) fail("LOS not raised by the helper reset");
    read_expect(RegTagCfg, tag_cfg_value, '1, "TAG_CFG after the helper reset");

    // the programmed settings return: periods of 2^11 and the deglitcher's G
    for (int k = 0; k < 12; k++) begin
      wait_helper_edges(beat_cycles());
      wait_quiet(100, 60);
      check_readback($sformatf("after the helper reset, beat %0d", k));
    end
    wait_both_locked(800, "after the helper reset", beats);
    $display("METRIC helper_reset_relock_beats=%0d nexp=%0d glitch=%0d los_beats=%0d", beats, nexp, glitch,
             los_beats);
  endtask

  // system reset alone, mid-traffic, then HELPER straight into FREQ
  task automatic test_system_reset();
    int beats;
    logic [31:0] status;
    int largest;
    int start_word;
    longint count;
    start_both(beat_cycles() / 3);
    wait_both_locked(800, "before the system reset", beats);
    helper_osc.set_offset(0.0);
    wait_helper_edges(100 * beat_cycles());

    wait_quiet(64, 200);
    system_reset(20);
    read_expect(RegCtrl, 32'h0, '1, "CTRL after the system reset");
    read_expect(RegTagCfg, 32'h0420_0E00 | 32'((1 << Channels) - 1), '1, "TAG_CFG after the system reset");
    read_expect(LoopBase[0] + LoopCtrl, 32'h0, '1, "H_CTRL after the system reset");
    read_expect(StateBase[1] + StateDac, 32'h8000, '1, "M_DAC after the system reset");
    read_expect(RegStamp0, 32'h0, '1, "STAMP0 after the system reset");
    if (dac_h_word !== 16'h8000 || dac_m_word !== 16'h8000) fail("DAC words not at reset after the system reset");
    reg_read(RegStatus, status);
    if (!status[StatusHelperReady]) fail("helper domain not ready after the system reset alone");
    if (status[StatusLos+2:StatusLos] != 3'b111) fail("channels not LOS with TAG_EN 0 after the system reset");

    // HELPER in FREQ right away, at the bias where the oscillator is on frequency
    set_tag_cfg(4'((1 << Channels) - 1), nexp, glitch, los_beats);
    default_loop(0, 0.5);
    program_loop(0, 1'b1);
    start_word = int'(dac_h_word);
    updates_h.delete();
    largest = 0;
    count = dac_h_loads;
    ctrl_value[CtrlTagEn] = 1'b1;
    reg_write(RegCtrl, ctrl_value);
    model_ch_en = tag_cfg_value[3:0];
    model_restart_tagging();
    model_tagging = 1'b1;
    repeat (30) begin
      int step;
      wait_helper_edges(beat_cycles());
      step = int'(dac_h_word) - start_word;
      if (step < 0) step = -step;
      if (step > largest) largest = step;
    end
    if (largest > 8) fail($sformatf("HELPER word moved %0d LSB in FREQ after the system reset", largest));
    if (dac_h_loads - count < 20) fail($sformatf("only %0d HELPER loads in 30 beats", dac_h_loads - count));
    for (int k = 0; k < 4; k++) begin
      wait_quiet(100, 60);
      check_readback($sformatf("after the system reset, beat %0d", k));
      wait_helper_edges(beat_cycles());
    end
    wait_locked(0, 400, beats);
    if (beats < 0) fail("HELPER did not lock after the system reset");
    $display("METRIC system_reset_freq_largest_move=%0d helper_lock_beats=%0d", largest, beats);
  endtask

  // an access whose access phase is the first tick after the system reset
  task automatic test_apb_first_tick();
    logic [31:0] value;
    start_main(2.0e-6, beat_cycles() / 4, 0.5);
    wait_helper_edges(20 * beat_cycles());

    // no transfer completes during the reset
    @(posedge clk);
    rst_n <= 1'b0;
    apb.psel <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite <= 1'b1;
    apb.paddr <= RegSpH;
    apb.pwdata <= 32'h0000_0123;
    apb.pstrb <= 4'hF;
    @(posedge clk);
    apb.penable <= 1'b1;
    repeat (6) begin
      @(negedge clk);
      if (apb.pready !== 1'b0) fail("PREADY high during the system reset");
    end
    apb.idle();

    // setup in the release tick, access in the first tick after it
    @(negedge clk);
    rst_n = 1'b1;
    apb.psel <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite <= 1'b1;
    apb.paddr <= RegSpH;
    apb.pwdata <= 32'h0000_0321;
    apb.pstrb <= 4'hF;
    @(posedge clk);
    #1;
    apb.penable <= 1'b1;
    begin
      int waits;
      waits = 0;
      forever begin
        @(negedge clk);
        if (apb.pready === 1'b1) break;
        waits++;
        if (waits > 8) break;
      end
      if (apb.pready !== 1'b1) fail("first access after the system reset never completed");
      else if (apb.pslverr !== 1'b0) fail("first access after the system reset refused");
      if (waits > 0) $display("first access after the system reset waited %0d ticks", waits);
      @(posedge clk);
      apb.idle();
      $display("METRIC apb_first_tick_waits=%0d", waits);
    end
    ctrl_value = '0;
    tag_cfg_value = 32'h0420_0E07;
    model_tagging = 1'b0;
    read_expect(RegSpH, 32'h321, '1, "SP_H written in the first tick after the reset");
    read_expect(RegCtrl, 32'h0, '1, "CTRL after the reset");
  endtask

  task automatic read_integrator(input int loop, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(StateBase[loop] + StateILo, low);
    reg_read(StateBase[loop] + StateIHi, high);
    value = longint'({high, low});
  endtask

  // integrators driven into their limits, then the error reverses
  task automatic test_saturation(input int loop);
    logic [31:0] status;
    longint limit_value;
    longint after_value;
    int sat_bit;
    int word_at_limit;
    int moved;
    int ch;
    real offset;
    int polls;
    ch = loop ? ChFb : ChRef;
    default_loop(loop, 0.5);
    loop_cfg[loop].kf = 0.99 / 0.5;
    loop_cfg[loop].freq_thr = 0;
    loop_cfg[loop].freq_cnt = 255;
    offset = 80.0e-6;
    if (loop == 0) begin
      helper_vcxo = 1'b1;
      set_plant(0.002, 0.5);
      helper_osc.set_offset(offset);
      set_tag_cfg(4'b0001, nexp, glitch, los_beats);
    end else begin
      set_plant(0.5, 0.002);
      fb_osc.set_offset(-offset);
      set_tag_cfg(4'b0011, nexp, glitch, los_beats);
      ctrl_value[CtrlHelperExt] = 1'b1;
      reg_write(RegCtrl, ctrl_value);
    end
    program_loop(loop, 1'b0);
    start_tagging();
    reg_write(LoopBase[loop] + LoopCtrl, 32'h1);

    sat_bit = loop ? 11 : 3;
    polls = 0;
    do begin
      wait_helper_edges(4 * beat_cycles());
      reg_read(RegStatus, status);
      polls++;
    end while (!status[sat_bit] && polls < 200);
    if (!status[sat_bit]) begin
      fail($sformatf("%s integrator not saturated after %0d beats", loop ? "MAIN" : "HELPER", 4 * polls));
      return;
    end
    wait_helper_edges(20 * beat_cycles());
    read_integrator(loop, limit_value);
    if (limit_value != (longint'(1) <<< 39) - 1) fail($sformatf("integrator %0d at its limit, 2^39 - 1 expected",
                                                                limit_value));
    word_at_limit = loop ? int'(dac_m_word) : int'(dac_h_word);
    if (word_at_limit != 65535) fail($sformatf("DAC word %0d at the upper limit", word_at_limit));

    // the error reverses and the word must leave the limit at once
    if (loop == 0) helper_osc.set_offset(-offset);
    else fb_osc.set_offset(offset);
    wait_helper_edges(4 * beat_cycles());
    moved = word_at_limit - (loop ? int'(dac_m_word) : int'(dac_h_word));
    if (moved < 100) fail($sformatf("DAC word moved %0d LSB off the limit in 4 beats after the reversal", moved));
    reg_read(RegStatus, status);
    if (status[sat_bit]) fail("integrator still saturated after the reversal");
    read_integrator(loop, after_value);
    if (after_value >= limit_value) fail("integrator did not move off its limit after the reversal");
    $display("METRIC sat_%s_beats_to_limit=%0d moved_after_reverse=%0d", loop ? "main" : "helper", 4 * polls,
             moved);
  endtask

  // access tick of the latest APB transfer, in the numbering of tick
  longint access_tick;

  always @(negedge clk) begin
    if (apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pready === 1'b1) access_tick = tick;
  end

  // a read whose access phase falls in tick target
  task automatic read_at(input longint target, input logic [11:0] addr, output logic [31:0] data);
    @(negedge clk);
    if (tick > target - 2) begin
      fail($sformatf("testbench: access in tick %0d planned at tick %0d", target, tick));
      reg_read(addr, data);
      return;
    end
    while (tick < target - 2) @(negedge clk);
    reg_read(addr, data);
    if (access_tick != target) fail($sformatf("testbench: read in tick %0d, planned %0d", access_tick, target));
  endtask

  function automatic longint dac_target(input longint avg, input int bias);
    longint word;
    word = longint'(bias) + (avg >>> 24);
    if (word < 0) word = 0;
    if (word > 65535) word = 65535;
    return word;
  endfunction

  // REF comes back while the holdover ramp still has far to go: MAIN keeps
  // HOLD until the word reaches the target, one LSB per HOLD_STEP ticks
  task automatic test_ref_back_mid_ramp();
    localparam real PhaseJump = 0.125;
    localparam longint HoldStep = 250;
    int lock_beats;
    bit locked;
    longint lost_edge;
    longint los_edge;
    longint next_fb;
    longint hold_tick;
    longint back_tick;
    longint exit_tick;
    longint avg;
    longint target;
    longint low;
    longint high;
    logic [31:0] status;
    logic [31:0] value;
    longint start_word;
    longint distance;
    longint direction;
    int first_load;
    int last_load;
    longint largest;
    int mode_faults;
    int updates_at_back;
    int dropped;
    bit reached;
    lock_main_before_ref_loss(int'(HoldStep), locked, lost_edge);
    if (!locked) return;
    los_edge = lost_edge + longint'(los_beats) * beat_cycles();
    blank[ChRef] = 1'b1;

    // FB jumps in phase, in the middle of its high half, before its last
    // stamp ahead of the REF loss, so the last PHASE update carries a large
    // P term and the word ends far from the average
    do begin
      @(posedge clk_dmtd);
      next_fb = helper_edges + longint'((1.0 - channel_phase(ChFb) - PhaseJump) * real'(beat_cycles()));
    end while (!(channel_phase(ChFb) > 0.2 && channel_phase(ChFb) < 0.3 && next_fb + beat_cycles() >= los_edge - 100));
    if (next_fb >= los_edge - 100) fail("testbench: no FB stamp between the phase jump and the REF loss");
    fb_osc.add_cycles(PhaseJump);

    // HOLD entry
    hold_tick = -1;
    while (hold_tick < 0 && helper_edges < los_edge + 4 * beat_cycles()) begin
      repeat (8) @(posedge clk);
      reg_read(RegStatus, status);
      if (status[9:8] == 2'(LOOP_HOLD)) hold_tick = tick;
    end
    if (hold_tick < 0) begin
      fail("MAIN did not enter HOLD after the REF loss");
      blank[ChRef] = 1'b0;
      return;
    end
    reg_read(RegIrqRaw, value);
    if (!value[IrqHoldover]) fail("HOLDOVER not raised");
    reg_read(StateBase[1] + StateAvgLo, value);
    low = longint'(value);
    reg_read(StateBase[1] + StateAvgHi, value);
    high = longint'(signed'(value));
    avg = (high <<< 32) | low;
    target = dac_target(avg, loop_cfg[1].bias);
    first_load = -1;
    for (int k = 0; k < main_loads.size(); k++) begin
      if (main_loads[k].tick <= hold_tick) first_load = k;
    end
    if (first_load < 0) begin
      fail("testbench: no MAIN load before the HOLD entry");
      blank[ChRef] = 1'b0;
      return;
    end
    start_word = longint'(main_loads[first_load].word);
    distance = abs64(start_word - target);
    direction = (target > start_word) ? 1 : -1;
    if (distance < 30) begin
      fail($sformatf("testbench: ramp of %0d LSB from 0x%04h to 0x%04h, too short for the test", distance, start_word,
                     target));
      blank[ChRef] = 1'b0;
      return;
    end

    // REF returns a third of the way down the ramp, and its LOS clears
    mode_faults = 0;
    while (abs64(longint'(dac_m_word) - target) > distance - distance / 3
           && tick - hold_tick < (distance + 8) * HoldStep) begin
      repeat (50) @(posedge clk);
      reg_read(RegStatus, status);
      if (status[9:8] != 2'(LOOP_HOLD)) mode_faults++;
    end
    blank[ChRef] = 1'b0;
    back_tick = -1;
    while (back_tick < 0 && abs64(longint'(dac_m_word) - target) > 2
           && tick - hold_tick < (distance + 8) * HoldStep) begin
      repeat (20) @(posedge clk);
      reg_read(RegStatus, status);
      if (status[9:8] != 2'(LOOP_HOLD)) mode_faults++;
      if (!status[StatusLos]) back_tick = tick;
    end
    updates_at_back = pd.updates_m;
    if (back_tick < 0) begin
      fail("testbench: REF LOS did not clear before the end of the ramp");
      return;
    end

    // HOLD until the word is one LSB off the target
    while (abs64(longint'(dac_m_word) - target) > 1 && tick - hold_tick < (distance + 8) * HoldStep) begin
      repeat (50) @(posedge clk);
      reg_read(RegStatus, status);
      if (status[9:8] != 2'(LOOP_HOLD) && abs64(longint'(dac_m_word) - target) > 0) mode_faults++;
    end
    if (mode_faults > 0) begin
      fail($sformatf("M_MODE left HOLD in %0d polls before the word reached the target", mode_faults));
    end
    @(posedge clk);
    @(negedge clk);
    if (abs64(longint'(dac_m_word) - target) != 1) begin
      fail($sformatf("MAIN word 0x%04h, not one LSB from the hold target 0x%04h after the ramp time", dac_m_word,
                     target));
      return;
    end

    // the last step comes HOLD_STEP ticks after the one before it, and the
    // mode reads FREQ from the tick after its strobe
    exit_tick = main_loads[main_loads.size() - 1].tick + HoldStep;
    read_at(exit_tick - 2, RegStatus, status);
    if (status[9:8] != 2'(LOOP_HOLD)) fail($sformatf("M_MODE %0d in the tick before the last ramp load", status[9:8]));
    read_at(exit_tick + 1, RegStatus, status);
    if (status[9:8] != 2'(LOOP_FREQ)) fail($sformatf("M_MODE %0d in the tick after the last ramp load, FREQ expected",
                                                    status[9:8]));
    dropped = pd.updates_m - updates_at_back;
    if (dropped == 0) fail("testbench: no FB update arrived between the return of REF and the end of the ramp");
    repeat (4) @(posedge clk);

    // every load from the last PHASE update to the target
    largest = 0;
    reached = 1'b0;
    last_load = first_load;
    for (int k = first_load + 1; k < main_loads.size() && !reached; k++) begin
      longint step;
      step = longint'(main_loads[k].word) - longint'(main_loads[k-1].word);
      if (abs64(step) > largest) largest = abs64(step);
      if (step != direction) begin
        fail($sformatf("MAIN load of 0x%04h in tick %0d moved %0d LSB, the ramp moves %0d", main_loads[k].word,
                       main_loads[k].tick, step, direction));
      end
      if (k > first_load + 1 && main_loads[k].tick - main_loads[k-1].tick != HoldStep) begin
        fail($sformatf("MAIN ramp loads in ticks %0d and %0d, HOLD_STEP is %0d", main_loads[k-1].tick,
                       main_loads[k].tick, HoldStep));
      end
      reached = (longint'(main_loads[k].word) == target);
      last_load = k;
    end
    if (!reached) fail($sformatf("no MAIN load reached the hold target 0x%04h", target));
    else if (main_loads[last_load].tick != exit_tick) begin
      fail($sformatf("last ramp load in tick %0d, %0d expected", main_loads[last_load].tick, exit_tick));
    end

    // FREQ from the average, then lock again
    wait_locked(1, 600, lock_beats);
    if (lock_beats < 0) fail("MAIN did not relock after the ramp");
    $display("METRIC ref_back_mid_ramp_distance=%0d hold_step=%0d ref_back_after_ticks=%0d updates_in_hold=%0d",
             distance, HoldStep, back_tick - hold_tick, dropped);
    $display("METRIC ref_back_mid_ramp_largest_step=%0d relock_beats=%0d", largest, lock_beats);
  endtask

  // HELPER in FREQ with REF stopped takes one search step per LOS time, counted
  // from the last stamp and from each run restart after a helper-domain reset.
  // Each reset comes after the third expiry, with REF in LOS and its toggle at 1.
  task automatic check_search_steps(input int round, input longint from_edge, input longint start_edge,
                                    input longint margin, inout longint latest);
    longint steps[$];
    longint los_cycles;
    longint due;
    los_cycles = longint'(los_beats) * beat_cycles();
    foreach (helper_load_edges[k]) begin
      if (helper_load_edges[k] >= from_edge) steps.push_back(helper_load_edges[k]);
    end
    helper_load_edges.delete();
    if (steps.size() != 3) begin
      fail($sformatf("round %0d: %0d search steps from helper edge %0d to %0d, 3 expected", round, steps.size(),
                     from_edge, helper_edges));
    end
    for (int k = 0; k < steps.size() && k < 3; k++) begin
      due = start_edge + longint'(k + 1) * los_cycles;
      if (steps[k] < due || steps[k] > due + margin) begin
        fail($sformatf("round %0d: search step %0d at helper edge %0d, due from %0d to %0d", round, k + 1,
                       steps[k], due, due + margin));
      end
      if (steps[k] - due > latest) latest = steps[k] - due;
    end
  endtask

  task automatic test_search_steps(input int rounds);
    localparam longint StampMargin = 64;
    localparam longint ReleaseMargin = 256;
    longint los_cycles;
    longint start_edge;
    longint from_edge;
    longint margin;
    longint latest;
    logic [31:0] status;
    int jitter_on;
    los_beats = 2;
    los_cycles = longint'(los_beats) * beat_cycles();
    default_loop(0, 0.5);
    loop_cfg[0].search = 100;
    set_tag_cfg(4'b0001, nexp, glitch, los_beats);
    program_loop(0, 1'b0);
    start_tagging();

    // REF stops in the low half of a beat, and HELPER starts in FREQ without an update
    while (!(channel_phase(ChRef) > 0.55 && channel_phase(ChRef) < 0.6)) @(posedge clk_dmtd);
    blank[ChRef] = 1'b1;
    start_edge = last_close[ChRef];
    wait_helper_edges(beat_cycles() / 4);
    reg_write(LoopBase[0] + LoopCtrl, 32'h1);
    from_edge = helper_edges;
    margin = StampMargin;
    latest = 0;
    helper_load_edges.delete();

    for (int round = 0; round <= rounds; round++) begin
      wait_helper_edges(start_edge + 3 * los_cycles + los_cycles / 2 - helper_edges);
      check_search_steps(round, from_edge, start_edge, margin, latest);
      reg_read(RegStatus, status);
      if (loop_mode(status, 0) != int'(LOOP_FREQ) || !status[StatusLos]) begin
        fail($sformatf("round %0d: STATUS 0x%08h, HELPER in FREQ with REF in LOS expected", round, status));
      end
      if (round == rounds) break;
      from_edge = helper_edges;
      helper_reset(40);
      start_edge = release_edge;
      margin = ReleaseMargin;
    end
    jitter_on = 0;
`ifdef KFL_SYNC_JITTER
    jitter_on = 1;
`endif
    $display("METRIC search_rounds=%0d los_cycles=%0d latest_step_after_expiry=%0d sync_jitter=%0d", rounds + 1,
             los_cycles, latest, jitter_on);
  endtask

  // AUX_CH changed around the arrival of a stamp of the old channel
  string aux_change_failures[$];
  int aux_changes;
  int aux_open_arrivals;
  logic [31:0] aux_mean_read;
  logic [31:0] aux_count_read;

  // the crossing accepts a stamp at the fourth helper edge after the sample
  // that closed its window, and the detector sees it in the tick after the
  // third system edge that follows. A system edge at the same instant as the
  // accepting edge leaves the count open, so exact is 0 then.
  function automatic void predict_arrival(output longint arrival, output bit exact);
    real edge_time;
    longint accept_ps;
    longint since_first;
    longint next_edge;
    edge_time = t_helper;
    repeat (4) edge_time = edge_time + exact_helper_period();
    accept_ps = longint'(edge_time);

    // system edge m, counted from 0, starts tick m + 1
    since_first = accept_ps - longint'(sys_period_ps / 2 + 1);
    exact = (since_first % sys_period_ps) != 0;
    next_edge = since_first / sys_period_ps + 1;
    arrival = next_edge + 2 + 1;
  endfunction

  // one write whose access phase is the given tick
  task automatic write_at(input longint access_tick, input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic err;
    longint edge_index;
    bus.get(1);
    @(negedge clk);
    if (tick > access_tick - 2) fail($sformatf("write for tick %0d placed at tick %0d", access_tick, tick));
    while (tick < access_tick - 2) @(negedge clk);
    apb.access(1'b1, addr, data, 4'hF, rdata, err);
    edge_index = ($time - longint'(sys_period_ps / 2 + 1)) / sys_period_ps + 1;
    if (tick != access_tick || edge_index != tick) begin
      fail($sformatf("access phase in tick %0d (%0d by the clock), %0d wanted", tick, edge_index, access_tick));
    end
    @(posedge clk);
    apb.idle();
    bus.put(1);
    if (err) fail($sformatf("write of 0x%08h to 0x%03h refused", data, addr));
  endtask

  task automatic check_aux_blocks(input int blocks, input string what);
    int first;
    longint mean;
    longint count;
    first = aux_blocks;
    for (int block = 1; block <= blocks; block++) begin
      while (aux_blocks < first + block) @(posedge clk_dmtd);
      mean = pd.aux_sum_mod;
      count = pd.aux_count;
      wait_helper_edges(200);
      reg_read(RegAuxCount, aux_count_read);
      if (longint'(aux_count_read) != count) begin
        fail($sformatf("%s, block %0d: AUX_COUNT %0d, model %0d", what, block, aux_count_read, count));
      end
      reg_read(RegAuxMean, aux_mean_read);
      if (longint'(signed'(aux_mean_read)) != mean) begin
        fail($sformatf("%s, block %0d: AUX_MEAN 0x%08h, model 0x%08h", what, block, aux_mean_read, 32'(mean)));
      end
      if (verbose) $display("%s, block %0d: AUX_MEAN 0x%08h AUX_COUNT %0d", what, block, aux_mean_read, count);
    end
  endtask

  // The access phase is placed offset ticks from the predicted arrival of the
  // old channel's next stamp. Up to the arrival the stamp is no sample and the
  // registers keep the last block, and a later write may find it summed or
  // discarded in flight. After a failed change the design's blocks can end on
  // other samples than the model's, so only the first case is checked then,
  // against the values last read.
  task automatic aux_change(input int new_ch, input int exponent, input int offset, input int blocks,
                            inout bit aligned);
    int old_ch;
    int errors;
    longint stamps;
    longint arrival;
    bit exact;
    longint mean_before;
    longint count_before;
    longint mean_after;
    longint count_after;
    logic [31:0] word;
    logic [31:0] mean;
    logic [31:0] count;
    bit kept;
    bit summed;
    string what;
    old_ch = pd.aux_ch;
    word = (32'(new_ch) << 8) | 32'(exponent);
    what = $sformatf("AUX_CFG 0x%03h at arrival %s%0d of a channel %0d stamp", word, (offset < 0) ? "" : "+",
                     offset, old_ch);
    errors = error_count;

    mean_before = aligned ? pd.aux_sum_mod : longint'(signed'(aux_mean_read));
    count_before = aligned ? pd.aux_count : longint'(aux_count_read);
    stamps = stamps_seen[old_ch];
    while (stamps_seen[old_ch] == stamps) @(posedge clk_dmtd);
    predict_arrival(arrival, exact);
    if (!exact) aux_open_arrivals++;
    mean_after = pd.aux_sum_mod;
    count_after = pd.aux_count;
    write_at(arrival + offset, RegAuxCfg, word);
    pd.set_aux(new_ch, exponent);

    // old stamp
    while (tick < arrival + 60) @(posedge clk);
    reg_read(RegAuxCount, count);
    reg_read(RegAuxMean, mean);
    kept = longint'(count) == count_before && longint'(signed'(mean)) == mean_before;
    summed = longint'(count) == count_after && longint'(signed'(mean)) == mean_after;
    if (offset <= 0 && exact && !kept) begin
      fail($sformatf("%s: AUX_MEAN 0x%08h AUX_COUNT %0d after the old stamp, model 0x%08h and %0d (0x%08h and %0d %s)",
                     what, mean, count, 32'(mean_before), count_before, 32'(mean_after), count_after,
                     "with the old stamp as a sample"));
    end else if (aligned && !kept && !summed) begin
      fail($sformatf("%s: AUX_MEAN 0x%08h AUX_COUNT %0d after the old stamp, model 0x%08h and %0d or 0x%08h and %0d",
                     what, mean, count, 32'(mean_before), count_before, 32'(mean_after), count_after));
    end

    // blocks of the new channel
    check_aux_blocks(blocks, what);
    aux_changes++;
    aligned = error_count == errors;
    if (!aligned) aux_change_failures.push_back(what);
  endtask

  task automatic test_aux_ch_change(input int first_offset, input int last_offset, input int blocks);
    real period_ps;
    logic [31:0] value;
    bit aligned;
    if (Channels != 4) begin
      fail($sformatf("aux_ch_change needs NumCh 4, this build has %0d", Channels));
      return;
    end
    if (nexp != 10) fail($sformatf("aux_ch_change runs at NEXP 10, not %0d", nexp));

    // AUX channels a few ppm from REF and a third of a cycle apart
    period_ps = 1.0e12 / f_in_hz;
    aux_own_osc = 1'b1;
    aux_osc.set_offset(2.0e-6);
    aux_delay_ps[ChAux] = 0.2 * period_ps;
    aux_delay_ps[ChAux + 1] = aux_delay_ps[ChAux] + period_ps / 3.0;
    fb_osc.add_cycles(0.5);

    glitch = 16;
    los_beats = 2;
    tag_cfg_value = 32'h0210_0A0F;
    reg_write(RegTagCfg, tag_cfg_value);
    reg_write(RegWdTicks, 32'h0);
    reg_write(RegAuxCfg, 32'h201);
    pd.set_aux(2, 1);
    start_tagging();
    check_aux_blocks(3, "AUX_CFG 0x201");
    aligned = 1'b1;

    // AUX_EXP 1, then 0
    for (int exponent = 1; exponent >= 0; exponent--) begin
      if (exponent == 0) begin
        wait_quiet(40, 40);
        reg_write(RegAuxCfg, 32'h200);
        pd.set_aux(2, 0);
        check_aux_blocks(2, "AUX_CFG 0x200");
        aligned = 1'b1;
      end
      for (int offset = first_offset; offset <= last_offset; offset++) begin
        aux_change(3, exponent, offset, blocks, aligned);
        aux_change(2, exponent, offset, blocks, aligned);
      end
    end

    reg_read(RegEvents, value);
    if (value != 0) fail($sformatf("EVENTS 0x%08h with clean clocks", value));
    foreach (aux_change_failures[k]) $display("failed: %s", aux_change_failures[k]);
    $display("METRIC aux_ch_changes=%0d failed_changes=%0d offsets=%0d..%0d blocks=%0d open_arrivals=%0d",
             aux_changes, aux_change_failures.size(), first_offset, last_offset, blocks, aux_open_arrivals);
  endtask

  task automatic run_test();
    int beats;
    int steps;
    int first_step;
    int step_count;
    case (test_name)
      "reg_reset": begin
        cycle_budget = 50_000;
        test_reg_reset();
      end
      "reg_access": begin
        cycle_budget = 50_000;
        test_reg_access();
      end
      "stamps": begin
        beats = 40;
        void'($value$plusargs("BEATS=%d", beats));
        cycle_budget = longint'(beats + 10) * beat_cycles() * 4;
        test_stamps(beats);
      end
      "aux_sweep": begin
        steps = 64;
        first_step = 0;
        step_count = 64;
        void'($value$plusargs("STEPS=%d", step_count));
        void'($value$plusargs("FIRST_STEP=%d", first_step));
        cycle_budget = longint'(step_count + 3) * 64 * beat_cycles() * 4 + 100_000;
        test_aux_sweep(steps, first_step, step_count);
      end
      "main_lock": begin
        beats = 1000;
        void'($value$plusargs("BEATS=%d", beats));
        cycle_budget = longint'(beats + 800) * beat_cycles() * 4;
        test_main_lock(beats);
      end
      "main_lock_helper": begin
        beats = 1000;
        void'($value$plusargs("BEATS=%d", beats));
        cycle_budget = longint'(beats + 1300) * beat_cycles() * 4;
        test_main_lock_helper(beats);
      end
      "pull_in": begin
        real share;
        int search;
        share = 0.95;
        search = 0;
        void'($value$plusargs("SHARE=%f", share));
        void'($value$plusargs("SEARCH=%d", search));
        cycle_budget = 600 * beat_cycles() * 4;
        test_pull_in(share, search);
      end
      "step_helper", "step_main": begin
        string path;
        if (!$value$plusargs("TF_FILE=%s", path)) path = "";
        cycle_budget = 800 * beat_cycles() * 4;
        test_step((test_name == "step_main") ? 1 : 0, path);
      end
      "slew": begin
        cycle_budget = 1200 * beat_cycles() * 4;
        test_slew();
      end
      "ref_loss": begin
        cycle_budget = 1600 * beat_cycles() * 4;
        test_ref_loss();
      end
      "drop_beat": begin
        cycle_budget = 800 * beat_cycles() * 4;
        test_drop_beat();
      end
      "helper_stop": begin
        cycle_budget = 1200 * beat_cycles() * 4;
        test_helper_stop();
      end
      "helper_reset": begin
        cycle_budget = 3000 * beat_cycles() * 8;
        test_helper_reset();
      end
      "system_reset": begin
        cycle_budget = 3000 * beat_cycles() * 4;
        test_system_reset();
      end
      "apb_first_tick": begin
        cycle_budget = 200 * beat_cycles() * 4;
        test_apb_first_tick();
      end
      "sat_helper", "sat_main": begin
        cycle_budget = 1200 * beat_cycles() * 4;
        test_saturation((test_name == "sat_main") ? 1 : 0);
      end
      "ref_back_mid_ramp": begin
        cycle_budget = 1600 * beat_cycles() * 4;
        test_ref_back_mid_ramp();
      end
      "search_steps": begin
        int rounds;
        rounds = 8;
        void'($value$plusargs("ROUNDS=%d", rounds));
        cycle_budget = longint'(rounds + 2) * 16 * beat_cycles() * 4;
        test_search_steps(rounds);
      end
      "aux_ch_change": begin
        int first_offset;
        int last_offset;
        int blocks;
        first_offset = -10;
        last_offset = 24;
        blocks = 3;
        void'($value$plusargs("FIRST_OFFSET=%d", first_offset));
        void'($value$plusargs("LAST_OFFSET=%d", last_offset));
        void'($value$plusargs("BLOCKS=%d", blocks));
        cycle_budget = longint'(last_offset - first_offset + 1) * 4 * (2 * blocks + 3) * beat_cycles() * 4
                       + 100 * beat_cycles() * 4;
        test_aux_ch_change(first_offset, last_offset, blocks);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
  endtask

  initial begin
    longint unsigned seed;
    error_count = 0;
    report_count = 0;
    cycle_budget = 0;
    tick = 0;
    helper_edges = 0;
    t_helper = 0.0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "stamps";
    verbose = $test$plusargs("VERBOSE");
    seed = longint'($urandom());
    bus = new(1);

    f_in_hz = 125.0e6;
    nexp = 10;
    glitch = 8;
    los_beats = 4;
    jitter_ps = 0.0;
    void'($value$plusargs("NEXP=%d", nexp));
    void'($value$plusargs("GLITCH=%d", glitch));
    void'($value$plusargs("JITTER_PS=%f", jitter_ps));
    rng = new(seed + 64'd7);
    ref_osc = new(f_in_hz);
    fb_osc = new(f_in_hz);
    helper_osc = new(f_in_hz * real'(beat_cycles()) / real'(beat_cycles() + 1));
    aux_osc = new(f_in_hz);
    aux_own_osc = 1'b0;
    foreach (aux_delay_ps[ch]) aux_delay_ps[ch] = 0.0;
    foreach (tagger[ch]) tagger[ch] = new();
    pd = new(Channels);
    blank = '0;
    helper_in_reset = 1'b1;
    model_tagging = 1'b0;
    model_ch_en = '0;
    foreach (stamps_seen[ch]) stamps_seen[ch] = 0;
    offset_known = 1'b0;
    latency_known = 1'b0;
    aux_blocks = 0;
    ctrl_value = '0;
    tag_cfg_value = 32'h0420_0E07;
    sp_m_target = 0;
    dac_h_loads = 0;
    dac_m_loads = 0;
    dac_started = 1'b0;
    clocks_ready = 1'b1;

    // both resets fall after time 0, so that the random initial state of the
    // design sees an asserting edge of each asynchronous reset
    apb.idle();
    rst_n = 1'b1;
    rst_dmtd_n = 1'b1;
    #100;
    rst_n = 1'b0;
    rst_dmtd_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    if (test_name != "reg_reset") begin
      @(negedge clk_dmtd);
      rst_dmtd_n = 1'b1;
      @(posedge clk_dmtd);
      release_edge = helper_edges;
      helper_in_reset = 1'b0;
    end
    repeat (3) @(posedge clk);
    dac_started = 1'b1;

    run_test();

    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
