module kfl_dd_pd
  import kfl_dd_pkg::*;
#(
    parameter kfl_dd_cfg_t CFG = KflDdCfgDefault,
    parameter type cfg_t = kfl_dd_pd_cfg_t,
    parameter type stamp_t = kfl_dd_stamp_t,
    parameter type upd_t = kfl_dd_upd_t,
    parameter type loss_t = kfl_dd_loss_t,
    parameter type req_t = kfl_dd_mac_req_t,
    parameter type rsp_t = kfl_dd_mac_rsp_t,
    parameter type stat_t = kfl_dd_pd_stat_t
) (
    input  logic                   clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset
    input  logic                   rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // enables above NumCh are not used
    input  cfg_t                   cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic   [   PhaseW-2:0] sp_m_i,
    input  logic                   count_clear_i,
    input  logic   [CFG.NumCh-1:0] stamp_valid_i,
    input  stamp_t                 stamp_i        [CFG.NumCh],
    input  logic   [CFG.NumCh-1:0] los_i,
    // verilator lint_off UNUSEDSIGNAL
    // only REF and FB search
    input  logic   [CFG.NumCh-1:0] los_toggle_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                   helper_ready_i,
    output logic                   h_upd_valid_o,
    input  logic                   h_upd_ready_i,
    output upd_t                   h_upd_o,
    output logic                   m_upd_valid_o,
    input  logic                   m_upd_ready_i,
    output upd_t                   m_upd_o,
    output loss_t                  loss_o,
    output logic                   aux_req_valid_o,
    input  logic                   aux_req_ready_i,
    output req_t                   aux_req_o,
    input  logic                   aux_rsp_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // the sum is the only result of an aux micro-op
    input  rsp_t                   aux_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output stat_t                  stat_o,
    output logic                   aux_done_o,
    output logic                   tag_err_o,
    output logic                   los_evt_o
);

  localparam int unsigned NumCh = CFG.NumCh;
  localparam int unsigned ChW = $clog2(MaxCh);
  localparam int unsigned UnwrapW = PhaseW + 1;

  typedef logic [TagW-1:0] tag_t;
  typedef logic signed [PhaseW-1:0] phase_t;
  typedef logic signed [FreqW-1:0] freq_t;

  // modulus from the settings, registered
  logic [NExpW-1:0] nexp_q;
  logic [AuxExpW-1:0] aux_exp_q;
  logic [ChW-1:0] aux_ch_q;
  tag_t n_mask_q;
  tag_t n_half_q;
  logic [AuxW-1:0] mean_mask_q;
  logic [AuxW-1:0] mean_half_q;
  logic [AuxCntW-1:0] block_last_q;
  logic [AuxCntW-1:0] block_len_q;
  logic aux_cfg_change;

  assign aux_cfg_change = cfg_i.aux_exp != aux_exp_q || cfg_i.aux_ch != aux_ch_q
      || cfg_i.nexp != nexp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nexp_q <= NExpW'(CFG.NExpMin);
      aux_exp_q <= '0;
      aux_ch_q <= ChW'(ChAux);
      n_mask_q <= '1;
      n_half_q <= '0;
      mean_mask_q <= '1;
      mean_half_q <= '0;
      block_last_q <= '0;
      block_len_q <= AuxCntW'(1);
    end else begin
      nexp_q <= cfg_i.nexp;
      aux_exp_q <= cfg_i.aux_exp;
      aux_ch_q <= cfg_i.aux_ch;
      n_mask_q <= (tag_t'(1) << cfg_i.nexp) - tag_t'(1);
      n_half_q <= tag_t'(1) << (cfg_i.nexp - NExpW'(1));
      mean_mask_q <= (AuxW'(1) << (AuxW'(nexp_q) + AuxW'(aux_exp_q))) - AuxW'(1);
      mean_half_q <= AuxW'(1) << (AuxW'(nexp_q) + AuxW'(aux_exp_q) - AuxW'(1));
      block_len_q <= AuxCntW'(1) << aux_exp_q;
      block_last_q <= (AuxCntW'(1) << aux_exp_q) - AuxCntW'(1);
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // the modulus never exceeds 2^16, so the top bits of x and mask are never needed
  function automatic phase_t wrap(input tag_t x, input tag_t mask, input tag_t half);
    logic [PhaseW-1:0] low;
    logic [PhaseW-1:0] low_mask;
    low = x[PhaseW-1:0];
    low_mask = mask[PhaseW-1:0];
    return (x & half) != '0 ? (low | ~low_mask) : (low & low_mask);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // loss of signal per channel
  logic [NumCh-1:0] ch_en;
  logic [NumCh-1:0] ch_en_q;
  logic [NumCh-1:0] lost;
  logic [NumCh-1:0] lost_q;
  logic [NumCh-1:0] lost_rise;
  logic helper_lost_q;
  logic helper_ready_q;

  assign ch_en = cfg_i.ch_en[NumCh-1:0];

  always_comb begin
    for (int unsigned ch = 0; ch < NumCh; ch++) begin
      lost[ch] = !ch_en[ch] || los_i[ch] || !helper_ready_i || helper_lost_q;
    end
  end

  assign lost_rise = lost & ~lost_q;

  // stamps wait here, oldest first and then in channel order
  localparam int unsigned AgeW = 2;

  logic [NumCh-1:0] accept;
  logic [NumCh-1:0] pend_q;
  logic [NumCh-1:0][AgeW-1:0] age_q;
  stamp_t pend_stamp_q[NumCh];
  logic [NumCh-1:0] select;
  logic take;
  logic [ChW-1:0] take_ch;
  logic [AgeW-1:0] take_age;
  stamp_t take_stamp;

  assign accept = stamp_valid_i & ch_en & {NumCh{helper_ready_i}};

  always_comb begin
    select   = '0;
    take_ch  = '0;
    take_age = '0;
    for (int unsigned ch = 0; ch < NumCh; ch++) begin
      if (pend_q[ch] && (select == '0 || age_q[ch] > take_age)) begin
        select = '0;
        select[ch] = 1'b1;
        take_ch = ChW'(ch);
        take_age = age_q[ch];
      end
    end
  end

  assign take = |pend_q;

  always_comb begin
    take_stamp = '0;
    for (int unsigned ch = 0; ch < NumCh; ch++) begin
      if (select[ch]) take_stamp = pend_stamp_q[ch];
    end
  end

  // A stamp still waiting when its channel is lost came before the loss and is dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
      age_q  <= '0;
      for (int unsigned ch = 0; ch < NumCh; ch++) pend_stamp_q[ch] <= '0;
    end else begin
      pend_q <= (pend_q & ~select | accept) & ~lost_rise;
      for (int unsigned ch = 0; ch < NumCh; ch++) begin
        if (accept[ch]) begin
          pend_stamp_q[ch] <= stamp_i[ch];
          age_q[ch] <= '0;
        end else if (pend_q[ch] && age_q[ch] != '1) begin
          age_q[ch] <= age_q[ch] + AgeW'(1);
        end
      end
    end
  end

  // channel history
  tag_t prev_q[NumCh];
  logic [NumCh-1:0] hist_q;
  logic ref_ok_q;
  tag_t ref_period_q;
  tag_t take_prev;
  tag_t take_period;
  logic take_usable;
  logic take_ref;
  logic take_fb;
  logic take_aux;

  always_comb begin
    take_prev = '0;
    for (int unsigned ch = 0; ch < NumCh; ch++) begin
      if (select[ch]) take_prev = prev_q[ch];
    end
  end

  assign take_period = take_stamp.tag - take_prev;
  assign take_usable = take && (|(select & hist_q)) && !take_stamp.gap;
  assign take_ref = select[ChRef];
  assign take_fb = select[ChFb];
  assign take_aux = take && take_ch == cfg_i.aux_ch && take_ch >= ChW'(ChAux);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned ch = 0; ch < NumCh; ch++) prev_q[ch] <= '0;
      hist_q <= '0;
      ref_ok_q <= 1'b0;
      ref_period_q <= '0;
    end else begin
      for (int unsigned ch = 0; ch < NumCh; ch++) begin
        if (select[ch]) prev_q[ch] <= take_stamp.tag;
      end
      hist_q <= (hist_q | select) & ~lost_rise;
      if (take_ref) begin
        ref_ok_q <= take_usable;
        ref_period_q <= take_period;
      end
      if (lost_rise[ChRef]) ref_ok_q <= 1'b0;
    end
  end

  // differences, first stage
  logic  calc_h_q;
  logic  calc_m_q;
  logic  calc_aux_q;
  tag_t  calc_phase_q;
  freq_t calc_freq_q;
  tag_t  calc_phase;
  freq_t calc_freq;

  always_comb begin
    calc_phase = take_stamp.tag - prev_q[ChRef];
    calc_freq  = freq_t'({1'b0, take_period}) - freq_t'({1'b0, ref_period_q});
    if (take_ref) begin
      calc_phase = take_stamp.tag - tag_t'(cfg_i.sp_h);
      calc_freq  = freq_t'({1'b0, take_period}) - (freq_t'(1) <<< cfg_i.nexp);
    end else if (take_fb) begin
      calc_phase = take_stamp.tag - prev_q[ChRef] - tag_t'(sp_m_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calc_h_q <= 1'b0;
      calc_m_q <= 1'b0;
      calc_aux_q <= 1'b0;
      calc_phase_q <= '0;
      calc_freq_q <= '0;
    end else begin
      calc_h_q <= take_ref && take_usable;
      calc_m_q <= take_fb && take_usable && ref_ok_q;
      calc_aux_q <= take_aux && take_usable && ref_ok_q;
      calc_phase_q <= calc_phase;
      calc_freq_q <= calc_freq;
    end
  end

  // wrapped results, second stage
  phase_t calc_wrapped;
  upd_t   calc_upd;

  assign calc_wrapped = wrap(calc_phase_q, n_mask_q, n_half_q);

  always_comb begin
    calc_upd = '0;
    calc_upd.phase_ok = 1'b1;
    calc_upd.phase = calc_wrapped;
    calc_upd.freq_ok = 1'b1;
    calc_upd.freq = calc_freq_q;
  end

  // one-deep update queues
  logic   h_valid_q;
  logic   m_valid_q;
  upd_t   h_upd_q;
  upd_t   m_upd_q;
  phase_t e_h_q;
  phase_t e_m_q;
  freq_t  f_h_q;
  freq_t  f_m_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_valid_q <= 1'b0;
      m_valid_q <= 1'b0;
      h_upd_q <= '0;
      m_upd_q <= '0;
      e_h_q <= '0;
      e_m_q <= '0;
      f_h_q <= '0;
      f_m_q <= '0;
    end else begin
      if (h_upd_ready_i) h_valid_q <= 1'b0;
      if (m_upd_ready_i) m_valid_q <= 1'b0;
      if (calc_h_q) begin
        e_h_q <= calc_wrapped;
        f_h_q <= calc_freq_q;
        if (!h_valid_q || h_upd_ready_i) begin
          h_valid_q <= 1'b1;
          h_upd_q   <= calc_upd;
        end
      end
      if (calc_m_q) begin
        e_m_q <= calc_wrapped;
        f_m_q <= calc_freq_q;
        if (!m_valid_q || m_upd_ready_i) begin
          m_valid_q <= 1'b1;
          m_upd_q   <= calc_upd;
        end
      end
    end
  end

  assign h_upd_valid_o = h_valid_q;
  assign h_upd_o = h_upd_q;
  assign m_upd_valid_o = m_valid_q;
  assign m_upd_o = m_upd_q;

  // aux block average
  // A restart while a micro-op is out marks its result stale, because the request must be held
  // until the mac takes it.
  logic aux_restart;
  logic sample_valid_q;
  phase_t sample_q;
  logic aux_req_valid_q;
  logic aux_busy_q;
  logic aux_stale_q;
  logic block_open_q;
  phase_t block_first_q;
  logic [AuxW-1:0] aux_sum_q;
  logic [AuxCntW-1:0] aux_fill_q;
  logic [AuxW-1:0] aux_mean_q;
  logic [AuxCntW-1:0] aux_count_q;
  logic aux_done_q;
  logic aux_issue;
  logic aux_finish;
  logic signed [UnwrapW-1:0] aux_unwrapped;
  phase_t aux_offset;
  kfl_dd_mop_e aux_op;
  logic [AuxW-1:0] aux_result;
  logic [MaxCh-1:0] lost_rise_any;

  assign lost_rise_any = MaxCh'(lost_rise);
  assign aux_restart = aux_cfg_change || lost_rise[ChRef] || lost_rise_any[cfg_i.aux_ch];
  assign aux_issue = sample_valid_q && !aux_busy_q;
  assign aux_offset = wrap(tag_t'(sample_q) - tag_t'(block_first_q), n_mask_q, n_half_q);
  assign aux_finish = aux_rsp_valid_i && !aux_stale_q && aux_fill_q == block_last_q;
  assign aux_result = aux_rsp_i.acc[AuxW-1:0];

  always_comb begin
    if (block_open_q) begin
      aux_op = MOP_AUX_ADD;
      aux_unwrapped = UnwrapW'(block_first_q) + UnwrapW'(aux_offset);
    end else begin
      aux_op = MOP_AUX_FIRST;
      aux_unwrapped = UnwrapW'(sample_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_valid_q <= 1'b0;
      sample_q <= '0;
      aux_req_valid_q <= 1'b0;
      aux_req_o <= '0;
      aux_busy_q <= 1'b0;
      aux_stale_q <= 1'b0;
      block_open_q <= 1'b0;
      block_first_q <= '0;
      aux_sum_q <= '0;
      aux_fill_q <= '0;
      aux_mean_q <= '0;
      aux_count_q <= '0;
      aux_done_q <= 1'b0;
    end else begin
      aux_done_q <= 1'b0;

      if (aux_issue) sample_valid_q <= 1'b0;
      if (calc_aux_q && (!sample_valid_q || aux_issue)) begin
        sample_valid_q <= 1'b1;
        sample_q <= calc_wrapped;
      end

      if (aux_req_valid_q && aux_req_ready_i) aux_req_valid_q <= 1'b0;

      if (aux_issue) begin
        aux_busy_q <= 1'b1;
        aux_req_valid_q <= 1'b1;
        aux_req_o <= '0;
        aux_req_o.op <= aux_op;
        aux_req_o.err <= FreqW'(aux_unwrapped);
        aux_req_o.acc <= IntW'($signed(aux_sum_q));
        block_open_q <= 1'b1;
        if (!block_open_q) block_first_q <= sample_q;
      end

      if (aux_rsp_valid_i) begin
        aux_busy_q  <= 1'b0;
        aux_stale_q <= 1'b0;
        if (!aux_stale_q) begin
          aux_sum_q  <= aux_result;
          aux_fill_q <= aux_fill_q + AuxCntW'(1);
        end
      end

      if (aux_finish) begin
        aux_fill_q <= '0;
        block_open_q <= 1'b0;
        aux_done_q <= 1'b1;
        aux_count_q <= block_len_q;
        aux_mean_q <= (aux_result & mean_half_q) != '0 ? (aux_result | ~mean_mask_q)
            : (aux_result & mean_mask_q);
      end

      if (aux_restart) begin
        sample_valid_q <= 1'b0;
        block_open_q <= 1'b0;
        aux_fill_q <= '0;
        if ((aux_busy_q && !aux_rsp_valid_i) || aux_issue) aux_stale_q <= 1'b1;
      end
    end
  end

  assign aux_req_valid_o = aux_req_valid_q;
  assign aux_done_o = aux_done_q;

  // watchdog on REF and FB
  // The counts are held at 0 while the watchdog is off, so that one enabled later starts from 0
  // rather than from a count that may have wrapped.
  localparam int unsigned NumWatch = 2;

  logic [NumWatch-1:0][WdW-1:0] wd_count_q;
  logic [NumWatch-1:0] watch;
  logic [NumWatch-1:0] expire;
  logic helper_lost_clear;

  always_comb begin
    for (int unsigned ch = 0; ch < NumWatch; ch++) begin
      watch[ch] = ch_en[ch] && helper_ready_i && !los_i[ch] && !helper_lost_q
          && cfg_i.wd_ticks != '0;
      expire[ch] = watch[ch] && wd_count_q[ch] >= cfg_i.wd_ticks;
    end
  end

  assign helper_lost_clear = accept[ChRef] || accept[ChFb] || !helper_ready_i || ch_en == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wd_count_q <= '0;
      helper_lost_q <= 1'b0;
    end else begin
      for (int unsigned ch = 0; ch < NumWatch; ch++) begin
        if (!watch[ch] || accept[ch]) begin
          wd_count_q[ch] <= '0;
        end else begin
          wd_count_q[ch] <= wd_count_q[ch] + WdW'(1);
        end
      end
      if (|expire) begin
        helper_lost_q <= 1'b1;
      end else if (helper_lost_clear) begin
        helper_lost_q <= 1'b0;
      end
    end
  end

  // loss outputs and events
  // The toggle and the LOS level cross through separate synchronizer bits that can land a tick
  // apart. A toggle edge is therefore judged in the tick after it, when a LOS rise or a
  // helper-domain reset launched with it has arrived.
  logic [NumCh-1:0] toggle_q;
  logic [NumWatch-1:0] toggle_edge_q;
  logic [NumWatch-1:0] search;
  logic helper_lost_prev_q;
  loss_t loss_q;
  logic los_evt_q;

  always_comb begin
    for (int unsigned ch = 0; ch < NumWatch; ch++) begin
      search[ch] = toggle_edge_q[ch] && los_i[ch] && ch_en[ch] && helper_ready_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '1;
      ch_en_q <= '0;
      toggle_q <= '0;
      toggle_edge_q <= '0;
      helper_ready_q <= 1'b0;
      helper_lost_prev_q <= 1'b0;
      loss_q <= '0;
      loss_q.ref_lost <= 1'b1;
      loss_q.fb_lost <= 1'b1;
      los_evt_q <= 1'b0;
    end else begin
      lost_q <= lost;
      ch_en_q <= ch_en;
      toggle_q <= los_toggle_i;
      for (int unsigned ch = 0; ch < NumWatch; ch++) begin
        toggle_edge_q[ch] <= los_toggle_i[ch] != toggle_q[ch] && helper_ready_i && helper_ready_q;
      end
      helper_ready_q <= helper_ready_i;
      helper_lost_prev_q <= helper_lost_q;
      loss_q.ref_lost <= lost[ChRef];
      loss_q.fb_lost <= lost[ChFb];
      loss_q.ref_search <= search[ChRef];
      loss_q.fb_search <= search[ChFb];
      los_evt_q <= |(lost_rise & ch_en & ch_en_q) || (helper_lost_q && !helper_lost_prev_q);
    end
  end

  assign loss_o = loss_q;
  assign los_evt_o = los_evt_q;

  // event counters
  logic [EvtCntW-1:0] overruns_q;
  logic [EvtCntW-1:0] glitches_q;
  logic tag_err_q;
  logic count_overrun;
  logic count_glitch;

  assign count_overrun = take && take_stamp.overrun;
  assign count_glitch  = take && take_stamp.glitch;

  function automatic logic [EvtCntW-1:0] bump(input logic [EvtCntW-1:0] count, input logic clear,
                                              input logic event_seen);
    logic [EvtCntW-1:0] next;
    next = clear ? '0 : count;
    if (event_seen && next != '1) next = next + EvtCntW'(1);
    return next;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overruns_q <= '0;
      glitches_q <= '0;
      tag_err_q  <= 1'b0;
    end else begin
      overruns_q <= bump(overruns_q, count_clear_i, count_overrun);
      glitches_q <= bump(glitches_q, count_clear_i, count_glitch);
      tag_err_q  <= count_overrun;
    end
  end

  assign tag_err_o = tag_err_q;

  // status
  always_comb begin
    stat_o = '0;
    for (int unsigned ch = 0; ch < NumCh; ch++) begin
      stat_o.tag[ch] = prev_q[ch];
      stat_o.los[ch] = lost[ch];
    end
    stat_o.helper_ready = helper_ready_i;
    stat_o.helper_lost = helper_lost_q;
    stat_o.e_h = e_h_q;
    stat_o.f_h = f_h_q;
    stat_o.e_m = e_m_q;
    stat_o.f_m = f_m_q;
    stat_o.aux_mean = aux_mean_q;
    stat_o.aux_count = aux_count_q;
    stat_o.overruns = overruns_q;
    stat_o.glitches = glitches_q;
  end

`ifndef SYNTHESIS
  // verilog_format: off
  a_h_upd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    h_upd_valid_o && !h_upd_ready_i |=> h_upd_valid_o && $stable(h_upd_o));

  a_m_upd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_upd_valid_o && !m_upd_ready_i |=> m_upd_valid_o && $stable(m_upd_o));

  a_aux_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aux_req_valid_o && !aux_req_ready_i |=> aux_req_valid_o && $stable(aux_req_o));

  a_aux_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aux_rsp_valid_i |-> aux_busy_q && !aux_req_valid_q);

  a_one_aux_op_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aux_req_valid_q |-> aux_busy_q);

  a_no_stamp_overwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (accept & pend_q & ~select) == '0);

  a_wrapped_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    calc_h_q || calc_m_q |-> (tag_t'(calc_wrapped) & ~n_mask_q) == '0
                             || (tag_t'(calc_wrapped) & ~n_mask_q) == ~n_mask_q);

  a_fill_below_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aux_fill_q <= block_last_q || $past(aux_cfg_change) || aux_cfg_change);

  a_lost_holds_loss :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(lost[ChRef]) |-> loss_o.ref_lost);
  // verilog_format: on

  // settings and restart count of each take
  // A take counts the restart of its own tick, because it meets the settings of that tick.
  int unsigned sva_restarts_q;
  logic [NExpW-1:0] sva_calc_nexp_q;
  logic [ChW-1:0] sva_calc_ch_q;
  logic [ChW-1:0] sva_calc_aux_ch_q;
  int unsigned sva_calc_restarts_q;
  logic [ChW-1:0] sva_sample_ch_q;
  logic [ChW-1:0] sva_sample_aux_ch_q;
  int unsigned sva_sample_restarts_q;
  int unsigned sva_op_restarts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_restarts_q <= 0;
      sva_calc_nexp_q <= '0;
      sva_calc_ch_q <= '0;
      sva_calc_aux_ch_q <= '0;
      sva_calc_restarts_q <= 0;
      sva_sample_ch_q <= '0;
      sva_sample_aux_ch_q <= '0;
      sva_sample_restarts_q <= 0;
      sva_op_restarts_q <= 0;
    end else begin
      if (aux_restart) sva_restarts_q <= sva_restarts_q + 1;
      sva_calc_nexp_q <= cfg_i.nexp;
      sva_calc_ch_q <= take_ch;
      sva_calc_aux_ch_q <= cfg_i.aux_ch;
      sva_calc_restarts_q <= aux_restart ? sva_restarts_q + 1 : sva_restarts_q;
      if (calc_aux_q && (!sample_valid_q || aux_issue)) begin
        sva_sample_ch_q <= sva_calc_ch_q;
        sva_sample_aux_ch_q <= sva_calc_aux_ch_q;
        sva_sample_restarts_q <= sva_calc_restarts_q;
      end
      if (aux_issue) sva_op_restarts_q <= sva_sample_restarts_q;
    end
  end

  // verilog_format: off
  a_wrap_take_nexp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    calc_h_q || calc_m_q || calc_aux_q |->
    n_mask_q == (tag_t'(1) << sva_calc_nexp_q) - tag_t'(1));

  a_aux_sample_channel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aux_issue |-> sva_sample_ch_q == sva_sample_aux_ch_q);

  a_aux_sample_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aux_issue |-> sva_sample_restarts_q == sva_restarts_q);

  a_aux_result_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aux_rsp_valid_i && !aux_stale_q |-> sva_op_restarts_q == sva_restarts_q);
  // verilog_format: on
`endif

endmodule
