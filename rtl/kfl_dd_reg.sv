module kfl_dd_reg
  import kfl_dd_pkg::*;
#(
    parameter kfl_dd_cfg_t CFG = KflDdCfgDefault,
    parameter type apb_req_t = kfl_dd_apb_req_t,
    parameter type apb_rsp_t = kfl_dd_apb_rsp_t,
    parameter type hset_t = kfl_dd_hset_t,
    parameter type pd_cfg_t = kfl_dd_pd_cfg_t,
    parameter type srv_cfg_t = kfl_dd_srv_cfg_t,
    parameter type pd_stat_t = kfl_dd_pd_stat_t,
    parameter type srv_stat_t = kfl_dd_srv_stat_t,
    parameter type srv_evt_t = kfl_dd_srv_evt_t
) (
    input  logic                    clk_i,
    // verilator lint_off SYNCASYNCNET
    // pready and the assertions read the reset as data
    input  logic                    rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // pprot is ignored
    input  apb_req_t                apb_i,
    // verilator lint_on UNUSEDSIGNAL
    output apb_rsp_t                apb_o,
    input  logic                    helper_ready_i,
    output logic                    hset_valid_o,
    input  logic                    hset_ready_i,
    output hset_t                   hset_o,
    output pd_cfg_t                 pd_cfg_o,
    output srv_cfg_t                srv_cfg_o,
    output logic      [NumLoop-1:0] bias_load_o,
    output logic                    count_clear_o,
    input  pd_stat_t                pd_stat_i,
    input  srv_stat_t               srv_stat_i,
    input  srv_evt_t                srv_evt_i,
    input  logic                    aux_done_i,
    input  logic                    tag_err_i,
    input  logic                    los_evt_i,
    output logic                    irq_o
);

  localparam int unsigned IndexW = AddrW - 2;
  localparam int unsigned HiW = IntW - DataW;
  localparam logic [DataW-1:0] BlockId = 32'h4B44_4401;
  localparam logic [MaxCh-1:0] ChMask = MaxCh'((1 << CFG.NumCh) - 1);

  // word indices of the map
  localparam logic [IndexW-1:0] IdxId = 10'h000;
  localparam logic [IndexW-1:0] IdxCmd = 10'h002;
  localparam logic [IndexW-1:0] IdxStatus = 10'h003;
  localparam logic [IndexW-1:0] IdxIrqRaw = 10'h004;
  localparam logic [IndexW-1:0] IdxIrqStatus = 10'h006;
  localparam logic [IndexW-1:0] IdxEvents = 10'h007;
  localparam logic [IndexW-1:0] IdxStampFirst = 10'h040;
  localparam logic [IndexW-1:0] IdxEh = 10'h044;
  localparam logic [IndexW-1:0] IdxFh = 10'h045;
  localparam logic [IndexW-1:0] IdxEm = 10'h046;
  localparam logic [IndexW-1:0] IdxFm = 10'h047;
  localparam logic [IndexW-1:0] IdxAuxMean = 10'h048;
  localparam logic [IndexW-1:0] IdxAuxCount = 10'h049;
  localparam logic [IndexW-1:0] IdxSpMNow = 10'h04A;
  localparam logic [IndexW-1:0] IdxStateHelper = 10'h050;
  localparam logic [IndexW-1:0] IdxStateMain = 10'h058;

  // loop state words, from each loop's base
  localparam int unsigned StILo = 0;
  localparam int unsigned StIHi = 1;
  localparam int unsigned StAvgLo = 2;
  localparam int unsigned StAvgHi = 3;
  localparam int unsigned StDac = 4;

  // settings slots
  localparam int unsigned SlCtrl = 0;
  localparam int unsigned SlIrqEn = 1;
  localparam int unsigned SlTagCfg = 2;
  localparam int unsigned SlSpH = 3;
  localparam int unsigned SlSpM = 4;
  localparam int unsigned SlSlew = 5;
  localparam int unsigned SlWdTicks = 6;
  localparam int unsigned SlAuxCfg = 7;
  localparam int unsigned SlLoopFirst = 8;
  localparam int unsigned NumLoopWord = 10;
  localparam int unsigned NumSlot = SlLoopFirst + NumLoop * NumLoopWord;

  // words of one loop
  localparam int unsigned LwCtrl = 0;
  localparam int unsigned LwBias = 1;
  localparam int unsigned LwKp = 2;
  localparam int unsigned LwKi = 3;
  localparam int unsigned LwKf = 4;
  localparam int unsigned LwLock = 5;
  localparam int unsigned LwUnlock = 6;
  localparam int unsigned LwFreq = 7;
  localparam int unsigned LwSearch = 8;
  localparam int unsigned LwHold = 9;

  localparam logic [NumLoop-1:0][IndexW-1:0] LoopBase = {10'h020, 10'h010};

  localparam logic [NumLoopWord-1:0][DataW-1:0] LoopMask = {
    32'h001F_FFFF,  // HOLD
    32'h0000_FFFF,  // SEARCH
    32'hFF0F_FFFF,  // FREQ
    32'h00FF_FFFF,  // UNLOCK
    32'h00FF_FFFF,  // LOCK
    32'h3FFF_FFFF,  // KF
    32'h3FFF_FFFF,  // KI
    32'h3FFF_FFFF,  // KP
    32'h0000_FFFF,  // BIAS
    32'h0000_0007  // CTRL
  };

  localparam logic [NumLoopWord-1:0][DataW-1:0] LoopReset = {
    32'h0008_01A9,  // HOLD
    32'h0000_0000,  // SEARCH
    32'h0800_0010,  // FREQ
    32'h0004_0400,  // UNLOCK
    32'h0010_0040,  // LOCK
    32'h0000_0000,  // KF
    32'h0000_0000,  // KI
    32'h0000_0000,  // KP
    32'h0000_8000,  // BIAS
    32'h0000_0000  // CTRL
  };

  localparam logic [SlLoopFirst-1:0][IndexW-1:0] MiscIndex = {
    10'h00D,  // AUX_CFG
    10'h00C,  // WD_TICKS
    10'h00B,  // SLEW
    10'h00A,  // SP_M
    10'h009,  // SP_H
    10'h008,  // TAG_CFG
    10'h005,  // IRQ_EN
    10'h001  // CTRL
  };

  localparam logic [SlLoopFirst-1:0][DataW-1:0] MiscMask = {
    32'h0000_030F,  // AUX_CFG
    32'h00FF_FFFF,  // WD_TICKS
    32'h0000_FFFF,  // SLEW
    32'h0000_FFFF,  // SP_M
    32'h0000_FFFF,  // SP_H
    {8'h07, 8'hFF, 8'h1F, 4'h0, ChMask},  // TAG_CFG
    32'(NumIrq'('1)),  // IRQ_EN
    32'h0000_0007  // CTRL
  };

  localparam logic [SlLoopFirst-1:0][DataW-1:0] MiscReset = {
    32'h0000_0206,  // AUX_CFG
    32'h00FF_FFFF,  // WD_TICKS
    32'h0000_0010,  // SLEW
    32'h0000_0000,  // SP_M
    32'h0000_0000,  // SP_H
    {8'h04, 8'h20, 8'h0E, 4'h0, ChMask},  // TAG_CFG
    32'h0000_0000,  // IRQ_EN
    32'h0000_0000  // CTRL
  };

  // ctrl bits
  localparam int unsigned CtrlTagEn = 0;
  localparam int unsigned CtrlHoldEn = 1;
  localparam int unsigned CtrlHelperExt = 2;

  logic [NumSlot-1:0][ DataW-1:0] slot_q;
  logic [NumSlot-1:0][IndexW-1:0] slot_index;
  logic [NumSlot-1:0][ DataW-1:0] slot_mask;
  logic [NumSlot-1:0][ DataW-1:0] slot_reset;

  always_comb begin
    for (int unsigned s = 0; s < SlLoopFirst; s++) begin
      slot_index[s] = MiscIndex[s];
      slot_mask[s]  = MiscMask[s];
      slot_reset[s] = MiscReset[s];
    end
    for (int unsigned l = 0; l < NumLoop; l++) begin
      for (int unsigned w = 0; w < NumLoopWord; w++) begin
        slot_index[SlLoopFirst+l*NumLoopWord+w] = LoopBase[l] + IndexW'(w);
        slot_mask[SlLoopFirst+l*NumLoopWord+w]  = LoopMask[w];
        slot_reset[SlLoopFirst+l*NumLoopWord+w] = LoopReset[w];
      end
    end
  end

  // apb decode
  logic [IndexW-1:0] index;
  logic aligned;
  logic access;
  logic write;
  logic [NumSlot-1:0] slot_hit;
  logic is_slot;
  logic is_stamp;
  logic [NumLoop-1:0] is_state;
  logic mapped;
  logic refused;
  logic write_ok;
  logic read_ok;
  logic [DataW-1:0] lane_mask;
  logic [DataW-1:0] write_value;
  logic [DataW-1:0] read_data;

  assign index   = apb_i.paddr[AddrW-1:2];
  assign aligned = apb_i.paddr[1:0] == 2'b00;
  assign access  = apb_i.psel && apb_i.penable && rst_ni;
  assign write   = apb_i.pwrite;

  always_comb begin
    for (int unsigned s = 0; s < NumSlot; s++) begin
      slot_hit[s] = index == slot_index[s];
    end
  end

  assign is_slot  = |slot_hit;
  assign is_stamp = index[IndexW-1:2] == IdxStampFirst[IndexW-1:2];

  always_comb begin
    is_state[LoopHelper] = index >= IdxStateHelper && index <= IdxStateHelper + IndexW'(StDac);
    is_state[LoopMain]   = index >= IdxStateMain && index <= IdxStateMain + IndexW'(StDac);
  end

  always_comb begin
    for (int unsigned b = 0; b < StrbW; b++) begin
      lane_mask[8*b+:8] = {8{apb_i.pstrb[b]}};
    end
  end

  function automatic logic [DataW-1:0] merge(input logic [DataW-1:0] old_value,
                                             input logic [DataW-1:0] new_value,
                                             input logic [DataW-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  always_comb begin
    write_value = '0;
    for (int unsigned s = 0; s < NumSlot; s++) begin
      if (slot_hit[s]) write_value = merge(slot_q[s], apb_i.pwdata, lane_mask) & slot_mask[s];
    end
  end

  always_comb begin
    case (index)
      IdxId, IdxCmd, IdxStatus, IdxIrqRaw, IdxIrqStatus, IdxEvents: mapped = 1'b1;
      IdxEh, IdxFh, IdxEm, IdxFm, IdxAuxMean, IdxAuxCount, IdxSpMNow: mapped = 1'b1;
      default: mapped = is_slot || is_stamp || (|is_state);
    endcase
  end

  // range checks on the merged value
  logic tag_en;
  logic tag_cfg_bad;
  logic aux_cfg_bad;
  logic [NumLoop-1:0] loop_bad;
  logic [NExpW-1:0] nexp_new;
  logic [AuxExpW-1:0] aux_exp_new;
  logic [1:0] aux_ch_new;

  assign tag_en = slot_q[SlCtrl][CtrlTagEn];
  assign nexp_new = write_value[8+:NExpW];
  assign aux_exp_new = write_value[AuxExpW-1:0];
  assign aux_ch_new = write_value[9:8];

  always_comb begin
    tag_cfg_bad = tag_en;
    if (nexp_new < NExpW'(CFG.NExpMin) || nexp_new > NExpW'(CFG.NExpMax)) tag_cfg_bad = 1'b1;
    if (write_value[16+:GlitchW] < GlitchW'(2)) tag_cfg_bad = 1'b1;
    if (write_value[24+:LosBeatsW] < LosBeatsW'(2)) tag_cfg_bad = 1'b1;
  end

  always_comb begin
    aux_cfg_bad = aux_exp_new > AuxExpW'(CFG.AuxExpMax);
    if (aux_ch_new != 2'(ChAux) && (aux_ch_new < 2'(ChAux) || 32'(aux_ch_new) >= CFG.NumCh)) begin
      aux_cfg_bad = 1'b1;
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NumLoop; l++) begin
      loop_bad[l] = 1'b0;
      if (slot_hit[SlLoopFirst+l*NumLoopWord+LwLock] && write_value[16+:CntW] == '0) begin
        loop_bad[l] = 1'b1;
      end
      if (slot_hit[SlLoopFirst+l*NumLoopWord+LwUnlock] && write_value[16+:CntW] == '0) begin
        loop_bad[l] = 1'b1;
      end
      if (slot_hit[SlLoopFirst+l*NumLoopWord+LwFreq] && write_value[24+:CntW] == '0) begin
        loop_bad[l] = 1'b1;
      end
      if (slot_hit[SlLoopFirst+l*NumLoopWord+LwHold] && write_value[HoldStepW-1:0] == '0) begin
        loop_bad[l] = 1'b1;
      end
    end
  end

  always_comb begin
    refused = 1'b0;
    if (!aligned || !mapped) begin
      refused = 1'b1;
    end else if (write) begin
      if (slot_hit[SlTagCfg] && tag_cfg_bad) refused = 1'b1;
      if (slot_hit[SlAuxCfg] && aux_cfg_bad) refused = 1'b1;
      if (|loop_bad) refused = 1'b1;
    end
  end

  assign write_ok = access && write && !refused;
  assign read_ok  = access && !write && !refused;

  // settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= slot_reset;
    end else if (write_ok) begin
      for (int unsigned s = 0; s < NumSlot; s++) begin
        if (slot_hit[s]) slot_q[s] <= write_value;
      end
    end
  end

  // commands, shown in the tick after the access
  logic count_clear_q;
  logic [NumLoop-1:0] bias_load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_clear_q <= 1'b0;
      bias_load_q   <= '0;
    end else begin
      count_clear_q <= write_ok && index == IdxCmd && apb_i.pstrb[0] && apb_i.pwdata[0];
      for (int unsigned l = 0; l < NumLoop; l++) begin
        bias_load_q[l] <= write_ok && slot_hit[SlLoopFirst+l*NumLoopWord+LwBias];
      end
    end
  end

  assign count_clear_o = count_clear_q;
  assign bias_load_o   = bias_load_q;

  // helper-domain settings bundle
  // The bundle is taken from the registers when it starts, so a change during a transfer is
  // carried by the next one. One is pending from reset to stop a helper domain that kept running.
  logic  hset_pending_q;
  logic  hset_valid_q;
  hset_t hset_q;
  logic  helper_ready_q;
  logic  tag_en_change;
  logic  helper_up;

  assign tag_en_change = write_ok && slot_hit[SlCtrl] && write_value[CtrlTagEn] != tag_en;
  assign helper_up = helper_ready_i && !helper_ready_q && tag_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hset_pending_q <= 1'b1;
      hset_valid_q   <= 1'b0;
      hset_q         <= '0;
      helper_ready_q <= 1'b0;
    end else begin
      helper_ready_q <= helper_ready_i;
      if (hset_valid_q && hset_ready_i) hset_valid_q <= 1'b0;
      if (hset_pending_q && !hset_valid_q) begin
        hset_valid_q <= 1'b1;
        hset_q.run <= tag_en;
        hset_q.ch_en <= slot_q[SlTagCfg][MaxCh-1:0];
        hset_q.nexp <= slot_q[SlTagCfg][8+:NExpW];
        hset_q.glitch <= slot_q[SlTagCfg][16+:GlitchW];
        hset_q.los_beats <= slot_q[SlTagCfg][24+:LosBeatsW];
      end
      if (tag_en_change || helper_up) begin
        hset_pending_q <= 1'b1;
      end else if (!hset_valid_q) begin
        hset_pending_q <= 1'b0;
      end
    end
  end

  assign hset_valid_o = hset_valid_q;
  assign hset_o = hset_q;

  // interrupts
  logic [NumIrq-1:0] irq_raw_q;
  logic [NumIrq-1:0] irq_en;
  logic [NumIrq-1:0] irq_event;
  logic [NumIrq-1:0] irq_clear;
  logic irq_q;

  assign irq_en = slot_q[SlIrqEn][NumIrq-1:0];

  always_comb begin
    irq_event = '0;
    irq_event[IrqHLock] = srv_evt_i.h_lock;
    irq_event[IrqHUnlock] = srv_evt_i.h_unlock;
    irq_event[IrqMLock] = srv_evt_i.m_lock;
    irq_event[IrqMUnlock] = srv_evt_i.m_unlock;
    irq_event[IrqLos] = los_evt_i;
    irq_event[IrqHoldover] = srv_evt_i.holdover;
    irq_event[IrqShiftDone] = srv_evt_i.shift_done;
    irq_event[IrqAuxDone] = aux_done_i;
    irq_event[IrqTagErr] = tag_err_i;
  end

  assign irq_clear = (write_ok && index == IdxIrqRaw) ? apb_i.pwdata[NumIrq-1:0]
      & lane_mask[NumIrq-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_raw_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_raw_q <= (irq_raw_q & ~irq_clear) | irq_event;
      irq_q <= |(irq_raw_q & irq_en);
    end
  end

  assign irq_o = irq_q;

  // high words of the loop state, latched by the low-word read
  logic [NumLoop-1:0][HiW-1:0] int_hi_q;
  logic [NumLoop-1:0][HiW-1:0] avg_hi_q;
  logic signed [NumLoop-1:0][IntW-1:0] loop_int;
  logic signed [NumLoop-1:0][IntW-1:0] loop_avg;
  logic [NumLoop-1:0][DacW-1:0] loop_dac;
  logic [IndexW-1:0] state_word;

  assign loop_int[LoopHelper] = srv_stat_i.helper.integ;
  assign loop_int[LoopMain] = srv_stat_i.main.integ;
  assign loop_avg[LoopHelper] = srv_stat_i.helper.avg;
  assign loop_avg[LoopMain] = srv_stat_i.main.avg;
  assign loop_dac[LoopHelper] = srv_stat_i.helper.dac;
  assign loop_dac[LoopMain] = srv_stat_i.main.dac;
  assign state_word = is_state[LoopMain] ? index - IdxStateMain : index - IdxStateHelper;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_hi_q <= '0;
      avg_hi_q <= '0;
    end else if (read_ok) begin
      for (int unsigned l = 0; l < NumLoop; l++) begin
        if (is_state[l] && state_word == IndexW'(StILo)) int_hi_q[l] <= loop_int[l][IntW-1:DataW];
        if (is_state[l] && state_word == IndexW'(StAvgLo)) avg_hi_q[l] <= loop_avg[l][IntW-1:DataW];
      end
    end
  end

  // read mux
  logic [DataW-1:0] status_word;
  logic [MaxCh-1:0] los_shown;

  assign los_shown = pd_stat_i.los & ChMask;

  always_comb begin
    status_word = '0;
    status_word[1:0] = srv_stat_i.helper.mode;
    status_word[2] = srv_stat_i.helper.locked;
    status_word[3] = srv_stat_i.helper.i_sat;
    status_word[4] = srv_stat_i.helper.out_sat;
    status_word[5] = srv_stat_i.helper.avg_sat;
    status_word[6] = srv_stat_i.helper.dac_sat;
    status_word[9:8] = srv_stat_i.main.mode;
    status_word[10] = srv_stat_i.main.locked;
    status_word[11] = srv_stat_i.main.i_sat;
    status_word[12] = srv_stat_i.main.out_sat;
    status_word[13] = srv_stat_i.main.avg_sat;
    status_word[14] = srv_stat_i.main.dac_sat;
    status_word[16+:MaxCh] = los_shown;
    status_word[20] = pd_stat_i.helper_ready;
    status_word[21] = pd_stat_i.helper_lost;
    status_word[22] = srv_stat_i.slewing;
    // an accepted bundle waits inside the crossing while the helper domain is in reset or stopped
    status_word[23] = hset_pending_q || hset_valid_q || !hset_ready_i;
  end

  logic [DataW-1:0] state_data;

  always_comb begin
    state_data = '0;
    for (int unsigned l = 0; l < NumLoop; l++) begin
      if (is_state[l]) begin
        case (state_word)
          IndexW'(StILo): state_data = loop_int[l][DataW-1:0];
          IndexW'(StIHi): state_data = {{(DataW - HiW) {int_hi_q[l][HiW-1]}}, int_hi_q[l]};
          IndexW'(StAvgLo): state_data = loop_avg[l][DataW-1:0];
          IndexW'(StAvgHi): state_data = {{(DataW - HiW) {avg_hi_q[l][HiW-1]}}, avg_hi_q[l]};
          default: state_data = DataW'(loop_dac[l]);
        endcase
      end
    end
  end

  always_comb begin
    read_data = '0;
    case (index)
      IdxId: read_data = BlockId;
      IdxStatus: read_data = status_word;
      IdxIrqRaw: read_data = DataW'(irq_raw_q);
      IdxIrqStatus: read_data = DataW'(irq_raw_q & irq_en);
      IdxEvents: read_data = {pd_stat_i.glitches, pd_stat_i.overruns};
      IdxEh: read_data = DataW'(pd_stat_i.e_h);
      IdxFh: read_data = DataW'(pd_stat_i.f_h);
      IdxEm: read_data = DataW'(pd_stat_i.e_m);
      IdxFm: read_data = DataW'(pd_stat_i.f_m);
      IdxAuxMean: read_data = DataW'(pd_stat_i.aux_mean);
      IdxAuxCount: read_data = DataW'(pd_stat_i.aux_count);
      IdxSpMNow: read_data = DataW'(srv_stat_i.sp_m);
      default: begin
        if (is_stamp) begin
          if (ChMask[index[1:0]]) read_data = DataW'(pd_stat_i.tag[index[1:0]]);
        end else if (|is_state) begin
          read_data = state_data;
        end else begin
          for (int unsigned s = 0; s < NumSlot; s++) begin
            if (slot_hit[s]) read_data = slot_q[s];
          end
        end
      end
    endcase
  end

  assign apb_o.pready  = rst_ni;
  assign apb_o.pslverr = access && refused;
  assign apb_o.prdata  = read_ok ? read_data : '0;

  // settings out
  function automatic kfl_dd_loop_cfg_t loop_cfg(input logic [NumLoopWord-1:0][DataW-1:0] words);
    kfl_dd_loop_cfg_t cfg;
    cfg = '0;
    cfg.enable = words[LwCtrl][0];
    cfg.hold = words[LwCtrl][1];
    cfg.pol = words[LwCtrl][2];
    cfg.bias = words[LwBias][DacW-1:0];
    cfg.kp = words[LwKp][GainW-1:0];
    cfg.kp_shift = words[LwKp][24+:ShiftW];
    cfg.ki = words[LwKi][GainW-1:0];
    cfg.ki_shift = words[LwKi][24+:ShiftW];
    cfg.kf = words[LwKf][GainW-1:0];
    cfg.kf_shift = words[LwKf][24+:ShiftW];
    cfg.lock_thr = words[LwLock][PhaseW-2:0];
    cfg.lock_cnt = words[LwLock][16+:CntW];
    cfg.unlock_thr = words[LwUnlock][PhaseW-2:0];
    cfg.unlock_cnt = words[LwUnlock][16+:CntW];
    cfg.freq_thr = words[LwFreq][FreqW-2:0];
    cfg.freq_cnt = words[LwFreq][24+:CntW];
    cfg.search = words[LwSearch][DacW-1:0];
    cfg.hold_step = words[LwHold][HoldStepW-1:0];
    cfg.avg_shift = words[LwHold][16+:AvgShiftW];
    return cfg;
  endfunction

  always_comb begin
    srv_cfg_o = '0;
    srv_cfg_o.helper = loop_cfg(slot_q[SlLoopFirst+:NumLoopWord]);
    srv_cfg_o.main = loop_cfg(slot_q[SlLoopFirst+NumLoopWord+:NumLoopWord]);
    srv_cfg_o.nexp = slot_q[SlTagCfg][8+:NExpW];
    srv_cfg_o.sp_m = slot_q[SlSpM][PhaseW-2:0];
    srv_cfg_o.slew = slot_q[SlSlew][PhaseW-2:0];
    srv_cfg_o.hold_en = slot_q[SlCtrl][CtrlHoldEn];
    srv_cfg_o.helper_ext = slot_q[SlCtrl][CtrlHelperExt];
  end

  always_comb begin
    pd_cfg_o = '0;
    pd_cfg_o.ch_en = tag_en ? slot_q[SlTagCfg][MaxCh-1:0] : '0;
    pd_cfg_o.nexp = slot_q[SlTagCfg][8+:NExpW];
    pd_cfg_o.sp_h = slot_q[SlSpH][PhaseW-2:0];
    pd_cfg_o.wd_ticks = slot_q[SlWdTicks][WdW-1:0];
    pd_cfg_o.aux_exp = slot_q[SlAuxCfg][AuxExpW-1:0];
    pd_cfg_o.aux_ch = slot_q[SlAuxCfg][9:8];
  end

`ifndef SYNTHESIS
  // verilog_format: off
  a_hset_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hset_valid_o && !hset_ready_i |=> hset_valid_o && $stable(hset_o));

  a_tag_cfg_frozen_while_tagging :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tag_en && $past(tag_en) |-> $stable(slot_q[SlTagCfg]));

  a_error_only_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_o.pslverr |-> apb_i.psel && apb_i.penable);

  a_read_data_only_on_good_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_o.prdata != '0 |-> read_ok);

  a_irq_follows_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    irq_o == $past(|(irq_raw_q & irq_en)));

  a_pulses_one_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_clear_o || bias_load_o != '0 |-> $past(write_ok));

  a_settings_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_q[SlTagCfg][8+:NExpW] >= NExpW'(CFG.NExpMin)
    && slot_q[SlTagCfg][8+:NExpW] <= NExpW'(CFG.NExpMax)
    && slot_q[SlAuxCfg][AuxExpW-1:0] <= AuxExpW'(CFG.AuxExpMax));

  // settings owed to the helper domain
  // A bundle is owed from reset, from each change of TAG_EN and from each rise of
  // HELPER_READY while TAG_EN is 1, until a bundle loaded after that event is taken.
  logic sva_owed_q;
  logic sva_fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_owed_q  <= 1'b1;
      sva_fresh_q <= 1'b0;
    end else if (tag_en_change || helper_up) begin
      sva_owed_q  <= 1'b1;
      sva_fresh_q <= 1'b0;
    end else begin
      if (hset_pending_q && !hset_valid_q) sva_fresh_q <= 1'b1;
      if (hset_valid_q && hset_ready_i && sva_fresh_q) sva_owed_q <= 1'b0;
    end
  end

  a_hset_owed_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sva_owed_q |-> hset_pending_q || hset_valid_q);

  // the synchronized reset rises at a clock edge, so the antecedent samples it too
  a_hset_presented :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && hset_pending_q && !hset_valid_q |=> hset_valid_o);

  a_hset_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hset_valid_o && hset_ready_i && sva_fresh_q |-> hset_o.run == tag_en
    && (!tag_en || (hset_o.ch_en == slot_q[SlTagCfg][MaxCh-1:0]
    && hset_o.nexp == slot_q[SlTagCfg][8+:NExpW] && hset_o.glitch == slot_q[SlTagCfg][16+:GlitchW]
    && hset_o.los_beats == slot_q[SlTagCfg][24+:LosBeatsW])));
  // verilog_format: on
`endif

endmodule
