`timescale 1ps / 1ps

package kfl_dd_reg_model_pkg;

`ifdef KFL_DD_FOUR_CH
  localparam int NumCh = 4;
`else
  localparam int NumCh = 3;
`endif
  localparam longint TagMod = 64'd1 << 20;

  // register offsets
  localparam bit [11:0] RegId = 12'h000;
  localparam bit [11:0] RegCtrl = 12'h004;
  localparam bit [11:0] RegCmd = 12'h008;
  localparam bit [11:0] RegStatus = 12'h00C;
  localparam bit [11:0] RegIrqRaw = 12'h010;
  localparam bit [11:0] RegIrqEn = 12'h014;
  localparam bit [11:0] RegIrqStatus = 12'h018;
  localparam bit [11:0] RegEvents = 12'h01C;
  localparam bit [11:0] RegTagCfg = 12'h020;
  localparam bit [11:0] RegSpH = 12'h024;
  localparam bit [11:0] RegSpM = 12'h028;
  localparam bit [11:0] RegSlew = 12'h02C;
  localparam bit [11:0] RegWdTicks = 12'h030;
  localparam bit [11:0] RegAuxCfg = 12'h034;
  localparam bit [11:0] RegHBase = 12'h040;
  localparam bit [11:0] RegMBase = 12'h080;
  localparam bit [11:0] RegStamp0 = 12'h100;
  localparam bit [11:0] RegEH = 12'h110;
  localparam bit [11:0] RegFH = 12'h114;
  localparam bit [11:0] RegEM = 12'h118;
  localparam bit [11:0] RegFM = 12'h11C;
  localparam bit [11:0] RegAuxMean = 12'h120;
  localparam bit [11:0] RegAuxCount = 12'h124;
  localparam bit [11:0] RegSpMNow = 12'h128;
  localparam bit [11:0] RegHState = 12'h140;
  localparam bit [11:0] RegMState = 12'h160;

  // loop register offsets from the loop base
  localparam bit [11:0] LoopCtrl = 12'h00;
  localparam bit [11:0] LoopBias = 12'h04;
  localparam bit [11:0] LoopKp = 12'h08;
  localparam bit [11:0] LoopKi = 12'h0C;
  localparam bit [11:0] LoopKf = 12'h10;
  localparam bit [11:0] LoopLock = 12'h14;
  localparam bit [11:0] LoopUnlock = 12'h18;
  localparam bit [11:0] LoopFreq = 12'h1C;
  localparam bit [11:0] LoopSearch = 12'h20;
  localparam bit [11:0] LoopHold = 12'h24;
  localparam bit [11:0] StateILo = 12'h00;
  localparam bit [11:0] StateIHi = 12'h04;
  localparam bit [11:0] StateAvgLo = 12'h08;
  localparam bit [11:0] StateAvgHi = 12'h0C;
  localparam bit [11:0] StateDac = 12'h10;

  // fields
  localparam int CtrlTagEn = 0;
  localparam int CtrlHoldEn = 1;
  localparam int CtrlHelperExt = 2;
  localparam int StatusLos = 16;
  localparam int StatusHelperReady = 20;
  localparam int StatusHelperLost = 21;
  localparam int StatusSlewing = 22;
  localparam int StatusHsetBusy = 23;

  localparam int IrqHLock = 0;
  localparam int IrqHUnlock = 1;
  localparam int IrqMLock = 2;
  localparam int IrqMUnlock = 3;
  localparam int IrqLos = 4;
  localparam int IrqHoldover = 5;
  localparam int IrqShiftDone = 6;
  localparam int IrqAuxDone = 7;
  localparam int IrqTagErr = 8;
  localparam bit [31:0] IrqMask = 32'h1FF;

  localparam bit [31:0] IdValue = 32'h4B44_4401;
  localparam bit [31:0] TagCfgReset = 32'h0420_0E00 | ((1 << NumCh) - 1);
  localparam bit [31:0] LosAll = ((1 << NumCh) - 1) << StatusLos;

  typedef enum {
    AccUnmapped,
    AccRw,
    AccRo,
    AccWo,
    AccW1c
  } access_e;

  typedef struct {
    bit [11:0] addr;
    string name;
    access_e access;
    bit [31:0] mask;
    bit [31:0] reset;
  } reg_entry_t;

  function automatic longint mod_pos(longint value, longint n);
    longint r;
    r = value % n;
    if (r < 0) r += n;
    return r;
  endfunction

  // value modulo n, taken into [-n/2, n/2)
  function automatic longint wrap_n(longint value, longint n);
    longint r;
    r = mod_pos(value, n);
    if (r >= n / 2) r -= n;
    return r;
  endfunction

  function automatic bit [31:0] lane_mask(bit [3:0] strb);
    bit [31:0] mask;
    for (int lane = 0; lane < 4; lane++) mask[8*lane+:8] = {8{strb[lane]}};
    return mask;
  endfunction

  function automatic bit [31:0] merge_lanes(bit [31:0] old_value, bit [31:0] data, bit [3:0] strb);
    bit [31:0] lanes;
    lanes = lane_mask(strb);
    return (old_value & ~lanes) | (data & lanes);
  endfunction

  function automatic string loop_name(int loop);
    return loop == 0 ? "H" : "M";
  endfunction

  // register map of the interface specification for NumCh channels
  function automatic void build_map(ref reg_entry_t map[$]);
    string loop_regs[10] = '{"CTRL", "BIAS", "KP", "KI", "KF", "LOCK", "UNLOCK", "FREQ", "SEARCH", "HOLD"};
    bit [31:0] loop_masks[10] = '{
        32'h7,
        32'hFFFF,
        32'h3FFF_FFFF,
        32'h3FFF_FFFF,
        32'h3FFF_FFFF,
        32'h00FF_FFFF,
        32'h00FF_FFFF,
        32'hFF0F_FFFF,
        32'hFFFF,
        32'h001F_FFFF
    };
    bit [31:0] loop_resets[10] = '{
        32'h0,
        32'h8000,
        32'h0,
        32'h0,
        32'h0,
        32'h0010_0040,
        32'h0004_0400,
        32'h0800_0010,
        32'h0,
        32'h0008_01A9
    };
    string state_regs[5] = '{"I_LO", "I_HI", "AVG_LO", "AVG_HI", "DAC"};
    map.delete();
    map.push_back('{RegId, "ID", AccRo, '0, IdValue});
    map.push_back('{RegCtrl, "CTRL", AccRw, 32'h7, 32'h0});
    map.push_back('{RegCmd, "CMD", AccWo, 32'h1, 32'h0});
    map.push_back('{RegStatus, "STATUS", AccRo, '0, 32'h0080_0000 | LosAll});
    map.push_back('{RegIrqRaw, "IRQ_RAW", AccW1c, IrqMask, 32'h0});
    map.push_back('{RegIrqEn, "IRQ_EN", AccRw, IrqMask, 32'h0});
    map.push_back('{RegIrqStatus, "IRQ_STATUS", AccRo, '0, 32'h0});
    map.push_back('{RegEvents, "EVENTS", AccRo, '0, 32'h0});
    map.push_back('{RegTagCfg, "TAG_CFG", AccRw, 32'h07FF_1F00 | ((1 << NumCh) - 1), TagCfgReset});
    map.push_back('{RegSpH, "SP_H", AccRw, 32'hFFFF, 32'h0});
    map.push_back('{RegSpM, "SP_M", AccRw, 32'hFFFF, 32'h0});
    map.push_back('{RegSlew, "SLEW", AccRw, 32'hFFFF, 32'h10});
    map.push_back('{RegWdTicks, "WD_TICKS", AccRw, 32'hFF_FFFF, 32'hFF_FFFF});
    map.push_back('{RegAuxCfg, "AUX_CFG", AccRw, 32'h30F, 32'h206});
    for (int loop = 0; loop < 2; loop++) begin
      for (int slot = 0; slot < 10; slot++) begin
        map.push_back('{(loop == 0 ? RegHBase : RegMBase) + 12'(4 * slot), {loop_name(loop), "_", loop_regs[slot]},
                      AccRw, loop_masks[slot], loop_resets[slot]});
      end
    end
    for (int ch = 0; ch < 4; ch++) begin
      map.push_back('{RegStamp0 + 12'(4 * ch), $sformatf("STAMP%0d", ch), AccRo, '0, 32'h0});
    end
    map.push_back('{RegEH, "E_H", AccRo, '0, 32'h0});
    map.push_back('{RegFH, "F_H", AccRo, '0, 32'h0});
    map.push_back('{RegEM, "E_M", AccRo, '0, 32'h0});
    map.push_back('{RegFM, "F_M", AccRo, '0, 32'h0});
    map.push_back('{RegAuxMean, "AUX_MEAN", AccRo, '0, 32'h0});
    map.push_back('{RegAuxCount, "AUX_COUNT", AccRo, '0, 32'h0});
    map.push_back('{RegSpMNow, "SP_M_NOW", AccRo, '0, 32'h0});
    for (int loop = 0; loop < 2; loop++) begin
      for (int slot = 0; slot < 5; slot++) begin
        map.push_back('{(loop == 0 ? RegHState : RegMState) + 12'(4 * slot), {loop_name(loop), "_", state_regs[slot]},
                      AccRo, '0, slot == 4 ? 32'h8000 : 32'h0});
      end
    end
  endfunction

  // read-write registers and the write rules of the APB4 section
  class dd_regs;
    reg_entry_t map[$];
    int index[bit [11:0]];
    bit [31:0] rw[bit [11:0]];

    function new();
      build_map(map);
      foreach (map[i]) index[map[i].addr] = i;
      reset();
    endfunction

    function void reset();
      foreach (map[i]) if (map[i].access == AccRw) rw[map[i].addr] = map[i].reset;
    endfunction

    function access_e access (bit [11:0] addr);
      if (addr[1:0] != 2'b00 || !index.exists(addr)) return AccUnmapped;
      return map[index[addr]].access;
    endfunction

    function string name(bit [11:0] addr);
      if (!index.exists(addr)) return $sformatf("0x%03h", addr);
      return map[index[addr]].name;
    endfunction

    function bit [31:0] mask(bit [11:0] addr);
      return map[index[addr]].mask;
    endfunction

    function bit [31:0] reset_value(bit [11:0] addr);
      return map[index[addr]].reset;
    endfunction

    function bit tag_en();
      return rw[RegCtrl][CtrlTagEn];
    endfunction

    function int nexp();
      return int'(rw[RegTagCfg][12:8]);
    endfunction

    function bit [3:0] ch_en();
      return rw[RegTagCfg][3:0];
    endfunction

    function bit channel_enabled(int ch);
      return rw[RegTagCfg][ch];
    endfunction

    // field ranges of the register map, on the merged word
    function bit out_of_range(bit [11:0] addr, bit [31:0] value);
      bit [11:0] slot;
      if (addr == RegTagCfg) begin
        if (value[12:8] < 10 || value[12:8] > 16) return 1;
        if (value[23:16] < 2) return 1;
        if (value[26:24] < 2) return 1;
        return 0;
      end
      if (addr == RegAuxCfg) return value[3:0] > 10 || value[9:8] < 2 || value[9:8] > NumCh - 1;
      if ((addr >= RegHBase && addr < RegHBase + 12'h28) || (addr >= RegMBase && addr < RegMBase + 12'h28)) begin
        slot = addr - (addr >= RegMBase ? RegMBase : RegHBase);
        if (slot == LoopLock || slot == LoopUnlock) return value[23:16] == 0;
        if (slot == LoopFreq) return value[31:24] == 0;
        if (slot == LoopHold) return value[15:0] == 0;
      end
      return 0;
    endfunction

    // the outcome of one write: refused, and the new word of a read-write register
    function bit refused_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      access_e kind;
      bit [31:0] merged;
      kind = access (addr);
      if (kind == AccUnmapped) return 1;
      if (kind != AccRw) return 0;
      if (addr == RegTagCfg && tag_en()) return 1;
      merged = merge_lanes(rw[addr], data, strb) & mask(addr);
      return out_of_range(addr, merged);
    endfunction

    function void write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      if (refused_write(addr, data, strb) || access (addr) != AccRw) return;
      rw[addr] = merge_lanes(rw[addr], data, strb) & mask(addr);
    endfunction
  endclass

  typedef struct {
    int channel;
    longint tag;
    bit gap;
    bit glitch;
    bit overrun;
  } stamp_t;

  // deglitcher, flags and LOS timer of one channel, on the mixer samples
  class dd_tagger;
    int glitch_len;
    longint n;
    int los_beats;
    int zero_run;
    bit window;
    longint first_tag;
    longint zeros;
    int ones_run;
    longint index;
    bit gap;
    bit glitch;
    bit overrun;
    longint los_timer;
    bit los;
    bit los_toggle;
    int abandoned;
    int expiries;

    function new();
      helper_reset();
    endfunction

    function void helper_reset();
      glitch_len = 32;
      n = 1 << 14;
      los_beats = 4;
      zero_run = 0;
      window = 0;
      gap = 1;
      glitch = 0;
      overrun = 0;
      los_timer = 0;
      los = 0;
      los_toggle = 0;
    endfunction

    function void settings(int nexp_value, int glitch_value, int los_value);
      n = longint'(1) << (nexp_value < 10 ? 10 : nexp_value > 16 ? 16 : nexp_value);
      glitch_len = glitch_value < 2 ? 2 : glitch_value;
      los_beats = los_value < 2 ? 2 : los_value;
    endfunction

    // an edge with run low
    function void idle();
      window = 0;
      zero_run = 0;
      los_timer = 0;
      los = 0;
      gap = 1;
    endfunction

    // one sample with its tag; returns 1 with the stamp when a window closes
    function bit sample (bit level, longint tag, output longint stamp);
      bit closed;
      closed = 0;
      if (!window) begin
        if (level) begin
          if (zero_run >= glitch_len) begin
            window = 1;
            first_tag = tag;
            zeros = 0;
            ones_run = 1;
            index = 0;
          end else begin
            zero_run = 0;
          end
        end else if (zero_run < 255) begin
          zero_run++;
        end
      end else begin
        index++;
        if (level) begin
          ones_run++;
        end else begin
          zeros++;
          ones_run = 0;
        end
        if (ones_run >= glitch_len) begin
          stamp = mod_pos(first_tag + zeros, TagMod);
          closed = 1;
          window = 0;
          zero_run = 0;
        end else if (index == n / 4 - 1) begin
          window = 0;
          zero_run = 0;
          gap = 1;
          glitch = 1;
          abandoned++;
        end
      end

      // loss timer, counted from the cycle of the last stamp
      if (closed) begin
        los_timer = 0;
        los = 0;
      end else begin
        los_timer++;
        if (los_timer == los_beats * n) begin
          los_timer = 0;
          los = 1;
          los_toggle = !los_toggle;
          gap = 1;
          expiries++;
        end
      end
      return closed;
    endfunction

    // flags of a closing stamp, and what its acceptance or drop leaves behind
    function void take_flags(output bit stamp_gap, output bit stamp_glitch, output bit stamp_overrun);
      stamp_gap = gap;
      stamp_glitch = glitch;
      stamp_overrun = overrun;
      gap = 0;
      glitch = 0;
      overrun = 0;
    endfunction

    function void drop();
      gap = 1;
      overrun = 1;
    endfunction
  endclass

  // system-side phase detector: pairing, errors, periods, AUX blocks and counters
  class dd_detector;
    int nexp;
    longint sp_h;
    longint sp_m;
    longint sp_m_next;
    bit sp_m_pending;
    int aux_exp;
    int aux_ch;

    longint prev[NumCh];
    bit history[NumCh];
    longint stamp_reg[NumCh];
    bit ref_valid;
    longint ref_period;

    longint e_h;
    longint f_h;
    longint e_m;
    longint f_m;
    int h_updates;
    int m_updates;
    longint f_m_log[$];

    int aux_samples;
    longint aux_x0;
    longint aux_sum;
    longint aux_mean;
    longint aux_count;
    int aux_blocks;

    // the latest block end, and what it replaced, for a restart that finds it in flight
    longint tick;
    longint aux_end_tick;
    longint aux_prev_mean;
    longint aux_prev_count;
    bit aux_prev_done;

    longint overruns;
    longint glitches;
    bit [31:0] raw_events;

    function new();
      system_reset();
    endfunction

    function longint n();
      return longint'(1) << nexp;
    endfunction

    function void system_reset();
      nexp = 14;
      sp_h = 0;
      sp_m = 0;
      sp_m_pending = 0;
      aux_exp = 6;
      aux_ch = 2;
      foreach (prev[ch]) begin
        prev[ch] = 0;
        history[ch] = 0;
        stamp_reg[ch] = 0;
      end
      ref_valid = 0;
      ref_period = 0;
      e_h = 0;
      f_h = 0;
      e_m = 0;
      f_m = 0;
      h_updates = 0;
      m_updates = 0;
      aux_restart();
      aux_mean   = 0;
      aux_count  = 0;
      aux_blocks = 0;
      tick = 0;
      aux_end_tick = -1000;
      overruns   = 0;
      glitches   = 0;
      raw_events = 0;
    endfunction

    function void aux_restart();
      aux_samples = 0;
      aux_sum = 0;
    endfunction

    // the latest block end never reached AUX_MEAN
    function void aux_discard_end();
      aux_mean = aux_prev_mean;
      aux_count = aux_prev_count;
      raw_events[IrqAuxDone] = aux_prev_done;
      aux_blocks--;
      aux_end_tick = -1000;
    endfunction

    // rise of a channel's loss
    function void lost(int ch);
      history[ch] = 0;
      if (ch == 0) ref_valid = 0;
      if (ch == 0 || ch == aux_ch) aux_restart();
    endfunction

    function void aux_sample(longint x);
      longint block;
      if (aux_samples == 0) begin
        aux_x0  = x;
        aux_sum = x;
      end else begin
        aux_sum += aux_x0 + wrap_n(x - aux_x0, n());
      end
      aux_samples++;
      block = longint'(1) << aux_exp;
      if (aux_samples == block) begin
        aux_prev_mean = aux_mean;
        aux_prev_count = aux_count;
        aux_prev_done = raw_events[IrqAuxDone];
        aux_end_tick = tick;
        aux_mean  = wrap_n(aux_sum, n() * block);
        aux_count = block;
        aux_blocks++;
        raw_events[IrqAuxDone] = 1;
        aux_restart();
      end
    endfunction

    // a stamp taken while its channel is enabled and the helper domain ready
    function void take(stamp_t stamp);
      int ch;
      bit prev_only;
      ch = stamp.channel;
      stamp_reg[ch] = stamp.tag;
      if (stamp.overrun) begin
        if (overruns < 16'hFFFF) overruns++;
        raw_events[IrqTagErr] = 1;
      end
      if (stamp.glitch && glitches < 16'hFFFF) glitches++;
      prev_only = !history[ch] || stamp.gap;
      if (ch == 0) begin
        if (!prev_only) begin
          ref_period = mod_pos(stamp.tag - prev[0], TagMod);
          e_h = wrap_n(stamp.tag - sp_h, n());
          f_h = ref_period - n();
          h_updates++;
        end
        ref_valid = !prev_only;
      end else if (ch == 1) begin
        if (!prev_only && ref_valid) begin
          e_m = wrap_n(stamp.tag - prev[0] - sp_m, n());
          f_m = mod_pos(stamp.tag - prev[1], TagMod) - ref_period;
          f_m_log.push_back(f_m);
          m_updates++;

          // a running MAIN moves sp_m with the response of its update, here with SLEW 0
          if (sp_m_pending) begin
            sp_m = sp_m_next;
            sp_m_pending = 0;
          end
        end
      end else if (ch == aux_ch) begin
        if (!prev_only && ref_valid) aux_sample(wrap_n(stamp.tag - prev[0], n()));
      end
      prev[ch] = stamp.tag;
      history[ch] = 1;
    endfunction
  endclass

endpackage
