module kfl_acq
  import kfl_pkg::*;
#(
    parameter kfl_cfg_t CFG = KflCfgDefault,
    parameter type cfg_t = kfl_acq_cfg_t,
    parameter type evt_t = kfl_seq_evt_t,
    parameter type rec_t = kfl_win_rec_t
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  cfg_t cfg_i,
    // the unit takes only its own events and the phase from the sequencer
    /* verilator lint_off UNUSEDSIGNAL */
    input  evt_t evt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic rec_valid_o,
    input  logic rec_ready_i,
    output rec_t rec_o,
    output logic fault_o,
    output logic las_toggle_o,
    output logic adc_cnv_o,
    output logic adc_sck_o,
    output logic adc_sdi_o,
    input  logic adc_sdo_i
);

  localparam int unsigned CodeW = CFG.AdcW;
  localparam int unsigned AccW = CFG.LasSumW;
  localparam int unsigned DetSumW = CFG.WinW;
  localparam int unsigned IntervalW = CFG.CiW;
  localparam int unsigned CountW = CFG.SampW;
  localparam int unsigned CnvHigh = CFG.CnvHigh;
  localparam int unsigned CnvW = $clog2(CnvHigh + 1);
  localparam int unsigned BitW = $clog2(CodeW + 1);
  localparam int unsigned ModW = $bits(cfg_i.mod_half);
  localparam int unsigned HalfW = $bits(cfg_i.sck_half);
  localparam int unsigned CaptureW = $bits(cfg_i.capture_delay);
  localparam int unsigned LineW = 2 ** CaptureW;

  typedef enum logic [1:0] {
    KindDark,
    KindLas,
    KindDet
  } kind_e;

  typedef enum logic [1:0] {
    WinNone,
    WinLas,
    WinDet
  } win_e;

  typedef struct packed {
    kind_e kind;
    logic  zero;
    logic  neg;
    logic  last;
  } tag_t;

  logic sdo_sync;

  win_e win_q;
  win_e win_d;
  win_e win_cur;
  logic [IntervalW-1:0] until_q;
  logic [IntervalW-1:0] until_d;
  logic [IntervalW-1:0] until_cur;
  logic [CountW-1:0] left_q;
  logic [CountW-1:0] left_d;
  logic [CountW-1:0] left_cur;
  logic slot_live;
  logic slot_tick;
  logic slot_fire;

  logic [ModW-1:0] toggle_q;
  logic [ModW-1:0] toggle_d;
  logic [ModW-1:0] toggle_cur;

  logic [ModW-1:0] lag_q;
  logic [ModW-1:0] lag_d;
  logic [ModW-1:0] lag_cur;
  logic [ModW-1:0] pos_q;
  logic [ModW-1:0] pos_d;
  logic [ModW-1:0] pos_cur;
  logic [ModW-1:0] blank_q;
  logic [ModW-1:0] blank_d;
  logic [ModW-1:0] blank_cur;
  logic odd_q;
  logic odd_d;
  logic odd_cur;
  logic pair_start_q;
  logic pair_start_d;
  logic pair_start_cur;
  logic pair_ok_q;
  logic pair_ok_d;
  logic pair_ok_cur;
  logic [ModW-1:0] half_last;
  logic [ModW:0] pair_len;

  logic fire;
  tag_t fire_tag;

  logic cnv_q;
  logic [CnvW-1:0] cnv_left_q;
  logic cnv_ending;

  logic pend_q;
  tag_t pend_tag_q;
  logic [IntervalW-1:0] pend_age_q;
  logic listen;
  logic eoc;
  logic expire;
  logic supersede;
  logic missing;

  logic sdi_q;
  logic sdi_prev_q;
  logic sdi_d;

  logic rd_q;
  tag_t rd_tag_q;
  logic sck_q;
  logic [HalfW-1:0] half_left_q;
  logic [BitW-1:0] falls_left_q;
  logic [BitW-1:0] caps_left_q;
  logic fall_now;
  logic [LineW-1:0] fall_line_q;
  logic capture;
  logic rd_last;
  logic [CodeW-1:0] shift_q;

  logic done_q;
  logic done_missing_q;
  tag_t done_tag_q;
  logic discard_q;
  logic [CodeW-1:0] dark_q;
  logic add;
  logic [AccW-1:0] addend;
  logic [AccW-1:0] acc_q;
  logic close_q;
  logic close_las_q;
  logic fault_q;

  logic [AccW-1:0] sum_d;
  rec_t rec_d;
  rec_t rec_q;
  logic rec_valid_q;

  // sdo is the only asynchronous input
  kfl_sync #(
      .Width     (1),
      .ResetValue(1'b1)
  ) u_sdo_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (adc_sdo_i),
      .q_o   (sdo_sync)
  );

  // conversion slots
  // the slot state is taken straight from the configuration in the first tick
  // of the phase, so that a delay of one tick can still start the converter
  always_comb begin
    win_cur   = win_q;
    until_cur = until_q;
    left_cur  = left_q;
    if (evt_i.pump_start) begin
      win_cur   = WinLas;
      until_cur = cfg_i.las_delay;
      left_cur  = cfg_i.n_las;
    end else if (evt_i.detect_start) begin
      win_cur   = WinDet;
      until_cur = cfg_i.det_delay;
      left_cur  = cfg_i.n_det;
    end
  end

  assign slot_live = (win_cur == WinLas && evt_i.phase == PH_PUMP) ||
                     (win_cur == WinDet && left_cur != '0);
  assign slot_tick = slot_live && until_cur == '0;
  assign slot_fire = slot_live && until_cur == IntervalW'(1) && left_cur != '0;

  always_comb begin
    win_d   = win_cur;
    until_d = until_cur;
    left_d  = left_cur;
    if (!slot_live) begin
      win_d = WinNone;
    end else if (slot_tick) begin
      until_d = cfg_i.conv_interval - IntervalW'(1);
    end else begin
      until_d = until_cur - IntervalW'(1);
    end
    if (slot_fire) begin
      left_d = left_cur - CountW'(1);
    end
  end

  // laser dither toggles, one per mod_half pump slots
  assign toggle_cur   = evt_i.pump_start ? half_last : toggle_q;
  assign las_toggle_o = slot_tick && win_cur == WinLas && toggle_cur == '0;

  always_comb begin
    toggle_d = toggle_cur;
    if (slot_tick && win_cur == WinLas) begin
      toggle_d = (toggle_cur == '0) ? half_last : toggle_cur - ModW'(1);
    end
  end

  // demodulation weights
  assign half_last = cfg_i.mod_half - ModW'(1);
  assign pair_len  = {cfg_i.mod_half, 1'b0};

  always_comb begin
    lag_cur        = lag_q;
    pos_cur        = pos_q;
    blank_cur      = blank_q;
    odd_cur        = odd_q;
    pair_start_cur = pair_start_q;
    if (evt_i.pump_start) begin
      lag_cur        = cfg_i.mod_lag;
      pos_cur        = half_last;
      blank_cur      = cfg_i.mod_blank;
      odd_cur        = 1'b0;
      pair_start_cur = 1'b1;
    end
  end

  // a group pair is weighted only when every sample of it will be taken
  assign pair_ok_cur = pair_start_cur ? ({1'b0, left_cur} >= (CountW + 1)'(pair_len)) : pair_ok_q;

  always_comb begin
    lag_d        = lag_cur;
    pos_d        = pos_cur;
    blank_d      = blank_cur;
    odd_d        = odd_cur;
    pair_start_d = pair_start_cur;
    pair_ok_d    = pair_ok_q;
    if (slot_fire && win_cur == WinLas) begin
      if (lag_cur != '0) begin
        lag_d = lag_cur - ModW'(1);
      end else begin
        pair_ok_d = pair_ok_cur;
        if (pos_cur == '0) begin
          pos_d        = half_last;
          blank_d      = cfg_i.mod_blank;
          odd_d        = !odd_cur;
          pair_start_d = odd_cur;
        end else begin
          pos_d        = pos_cur - ModW'(1);
          blank_d      = (blank_cur == '0) ? '0 : blank_cur - ModW'(1);
          pair_start_d = 1'b0;
        end
      end
    end
  end

  // conversion start
  assign fire = evt_i.dark_cnv || slot_fire;

  always_comb begin
    fire_tag = '{kind: KindDark, zero: 1'b0, neg: 1'b0, last: 1'b0};
    if (!evt_i.dark_cnv) begin
      fire_tag.last = left_cur == CountW'(1);
      if (win_cur == WinLas) begin
        fire_tag.kind = KindLas;
        fire_tag.zero = lag_cur != '0 || blank_cur != '0 || !pair_ok_cur;
        fire_tag.neg  = odd_cur;
      end else begin
        fire_tag.kind = KindDet;
      end
    end
  end

  assign cnv_ending = !cnv_q || cnv_left_q == '0;

  // end of conversion and timeout
  // an end seen in the tick conv_timeout after the sample instant still counts
  assign listen = pend_q && !sdi_q && !rd_q;
  assign eoc = listen && !sdo_sync;
  assign expire = pend_q && !eoc && pend_age_q == '0;
  assign supersede = fire && pend_q && !eoc && !expire;
  assign missing = expire || supersede;

  // select line
  // the line stays released for at least two ticks and until the synchronizer
  // has seen the pulled-up level, because the converter lets go of sdo some
  // time after sdi rises and a trailing data bit of 0 must never be taken for
  // the next end of conversion
  always_comb begin
    sdi_d = sdi_q;
    if (capture && rd_last) begin
      sdi_d = 1'b1;
    end else if (missing && listen) begin
      sdi_d = 1'b1;
    end else if (pend_q && !rd_q && cnv_ending && sdi_q && sdi_prev_q && sdo_sync && !missing) begin
      sdi_d = 1'b0;
    end
  end

  // serial clock and capture
  assign fall_now = rd_q && falls_left_q != '0 && half_left_q == '0 && sck_q;
  assign capture  = rd_q && fall_line_q[cfg_i.capture_delay];
  assign rd_last  = caps_left_q == BitW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q        <= WinNone;
      until_q      <= '0;
      left_q       <= '0;
      toggle_q     <= '0;
      lag_q        <= '0;
      pos_q        <= '0;
      blank_q      <= '0;
      odd_q        <= 1'b0;
      pair_start_q <= 1'b0;
      pair_ok_q    <= 1'b0;
    end else begin
      win_q        <= win_d;
      until_q      <= until_d;
      left_q       <= left_d;
      toggle_q     <= toggle_d;
      lag_q        <= lag_d;
      pos_q        <= pos_d;
      blank_q      <= blank_d;
      odd_q        <= odd_d;
      pair_start_q <= pair_start_d;
      pair_ok_q    <= pair_ok_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnv_q      <= 1'b0;
      cnv_left_q <= '0;
    end else if (fire) begin
      cnv_q      <= 1'b1;
      cnv_left_q <= CnvW'(CnvHigh - 1);
    end else if (cnv_q) begin
      cnv_q      <= cnv_left_q != '0;
      cnv_left_q <= cnv_left_q - CnvW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q     <= 1'b0;
      pend_tag_q <= '0;
      pend_age_q <= '0;
    end else if (fire) begin
      pend_q     <= 1'b1;
      pend_tag_q <= fire_tag;
      pend_age_q <= cfg_i.conv_timeout;
    end else if (eoc || expire) begin
      pend_q <= 1'b0;
    end else if (pend_q) begin
      pend_age_q <= pend_age_q - IntervalW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sdi_q      <= 1'b1;
      sdi_prev_q <= 1'b1;
    end else begin
      sdi_q      <= sdi_d;
      sdi_prev_q <= sdi_q;
    end
  end

  // readout
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q         <= 1'b0;
      rd_tag_q     <= '0;
      sck_q        <= 1'b0;
      half_left_q  <= '0;
      falls_left_q <= '0;
      caps_left_q  <= '0;
    end else if (eoc) begin
      rd_q         <= 1'b1;
      rd_tag_q     <= pend_tag_q;
      sck_q        <= 1'b1;
      half_left_q  <= cfg_i.sck_half - HalfW'(1);
      falls_left_q <= BitW'(CodeW);
      caps_left_q  <= BitW'(CodeW);
    end else if (rd_q) begin
      if (falls_left_q != '0) begin
        if (half_left_q == '0) begin
          half_left_q <= cfg_i.sck_half - HalfW'(1);
          sck_q       <= !sck_q;
          if (sck_q) begin
            falls_left_q <= falls_left_q - BitW'(1);
          end
        end else begin
          half_left_q <= half_left_q - HalfW'(1);
        end
      end
      if (capture) begin
        caps_left_q <= caps_left_q - BitW'(1);
        if (rd_last) begin
          rd_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fall_line_q <= '0;
      shift_q     <= '0;
    end else begin
      fall_line_q <= {fall_line_q[LineW-2:0], fall_now};
      if (capture) begin
        shift_q <= {shift_q[CodeW-2:0], sdo_sync};
      end
    end
  end

  // results
  assign add = done_q && !done_missing_q && !discard_q && done_tag_q.kind != KindDark &&
               !done_tag_q.zero;
  assign addend = {{(AccW - CodeW) {1'b0}}, shift_q} ^ {AccW{done_tag_q.neg}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q         <= 1'b0;
      done_missing_q <= 1'b0;
      done_tag_q     <= '0;
    end else begin
      done_q         <= (capture && rd_last) || missing;
      done_missing_q <= !(capture && rd_last);
      done_tag_q     <= (capture && rd_last) ? rd_tag_q : pend_tag_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q <= 1'b0;
    end else if (missing) begin
      discard_q <= 1'b1;
    end else if (evt_i.cycle_start) begin
      discard_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dark_q <= '0;
    end else if (done_q && !done_missing_q && done_tag_q.kind == KindDark) begin
      dark_q <= shift_q;
    end
  end

  // window accumulator
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else if (close_q) begin
      acc_q <= '0;
    end else if (add) begin
      acc_q <= acc_q + addend + AccW'(done_tag_q.neg);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_q     <= 1'b0;
      close_las_q <= 1'b0;
      fault_q     <= 1'b0;
    end else begin
      close_q     <= done_q && done_tag_q.last && done_tag_q.kind != KindDark;
      close_las_q <= done_tag_q.kind == KindLas;
      fault_q     <= missing;
    end
  end

  // window record
  assign sum_d = close_las_q ? acc_q : AccW'(acc_q[DetSumW-1:0]);
  assign rec_d = '{las: close_las_q, ok: !discard_q, step: evt_i.step, sum: sum_d, dark: dark_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      rec_q       <= '0;
    end else if (close_q) begin
      rec_valid_q <= 1'b1;
      rec_q       <= rec_d;
    end else if (rec_ready_i) begin
      rec_valid_q <= 1'b0;
    end
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_o = rec_q;
  assign fault_o = fault_q;
  assign adc_cnv_o = cnv_q;
  assign adc_sck_o = sck_q;
  assign adc_sdi_o = sdi_q;

`ifndef SYNTHESIS
  // the reset only disables the checks here, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  logic [CountW:0] win_samples_q;
  logic phase_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_samples_q <= '0;
    end else if (close_q) begin
      win_samples_q <= '0;
    end else if (done_q && !done_missing_q && done_tag_q.kind != KindDark) begin
      win_samples_q <= win_samples_q + (CountW + 1)'(1);
    end
  end

  // conversion ages, serial clock falls and window ends by kind
  localparam int unsigned ReadoutW = IntervalW + 4;

  logic [IntervalW:0] await_ticks_q;
  logic [ReadoutW-1:0] read_ticks_q;
  logic [ReadoutW-1:0] readout_limit;
  logic [BitW:0] read_falls_q;
  logic sck_prev_q;
  logic [CountW:0] las_ends_q;
  logic [CountW:0] las_missed_q;
  logic [CountW:0] det_ends_q;
  logic [CountW:0] det_missed_q;
  logic readout_end;
  logic [IntervalW:0] since_fire_q;

  assign readout_end = capture && rd_last;
  assign readout_limit = ReadoutW'(2 * CodeW) * ReadoutW'(cfg_i.sck_half) +
      ReadoutW'(cfg_i.capture_delay) + ReadoutW'(4);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      await_ticks_q <= '0;
      read_ticks_q  <= '0;
      read_falls_q  <= '0;
      sck_prev_q    <= 1'b0;
      since_fire_q  <= '1;
    end else begin
      sck_prev_q <= sck_q;
      if (fire) begin
        since_fire_q <= (IntervalW + 1)'(1);
      end else if (since_fire_q != '1) begin
        since_fire_q <= since_fire_q + (IntervalW + 1)'(1);
      end
      if (fire) begin
        await_ticks_q <= '0;
      end else if (pend_q) begin
        await_ticks_q <= await_ticks_q + (IntervalW + 1)'(1);
      end
      if (eoc) begin
        read_ticks_q <= '0;
        read_falls_q <= '0;
      end else if (rd_q) begin
        read_ticks_q <= read_ticks_q + ReadoutW'(1);
        read_falls_q <= read_falls_q + (BitW + 1)'(sck_prev_q && !sck_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      las_ends_q   <= '0;
      las_missed_q <= '0;
      det_ends_q   <= '0;
      det_missed_q <= '0;
    end else begin
      if (close_q && close_las_q) begin
        las_ends_q   <= '0;
        las_missed_q <= '0;
      end else if (done_q && done_tag_q.kind == KindLas) begin
        las_ends_q   <= las_ends_q + (CountW + 1)'(1);
        las_missed_q <= las_missed_q + (CountW + 1)'(done_missing_q);
      end
      if (close_q && !close_las_q) begin
        det_ends_q   <= '0;
        det_missed_q <= '0;
      end else if (done_q && done_tag_q.kind == KindDet) begin
        det_ends_q   <= det_ends_q + (CountW + 1)'(1);
        det_missed_q <= det_missed_q + (CountW + 1)'(done_missing_q);
      end
    end
  end

  always_comb begin
    case (pend_tag_q.kind)
      KindDark: phase_ok = evt_i.phase == PH_GUARD;
      KindLas:  phase_ok = evt_i.phase == PH_PUMP;
      KindDet:  phase_ok = evt_i.phase == PH_DETECT;
      default:  phase_ok = 1'b0;
    endcase
  end

  cnv_not_while_awaiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire |-> !pend_q || eoc || expire);

  sample_in_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(adc_cnv_o) |-> phase_ok);

  one_start_a_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(evt_i.dark_cnv && slot_fire));

  zero_delay_unsampled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_tick && (evt_i.pump_start || evt_i.detect_start) |-> win_cur == WinLas && left_cur == '0);

  cnv_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      adc_cnv_o
  ) |-> adc_cnv_o [* CnvHigh] ##1 !adc_cnv_o);

  sck_in_readout :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adc_sck_o |-> rd_q && !adc_sdi_o);

  sdi_high_two_ticks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(adc_sdi_o) |-> $past(adc_sdi_o, 2));

  sdi_low_after_cnv :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !adc_sdi_o |-> !adc_cnv_o || rd_q);

  one_result_a_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(capture && rd_last && missing));

  record_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      rec_o
  ));

  record_not_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_q |-> !rec_valid_q || rec_ready_i);

  record_sample_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    close_q && !discard_q |-> win_samples_q == (CountW + 1)'(close_las_q ? cfg_i.n_las : cfg_i.n_det));

  // the formal proof assumes this spacing, which the commit rules give
  cnv_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire |-> since_fire_q >= (IntervalW + 1)'(cfg_i.conv_interval));

  // every conversion start ends in one result or one missing conversion
  eoc_while_awaiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eoc |-> pend_q && !rd_q);

  missing_while_awaiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) missing |-> pend_q);

  await_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pend_q |-> await_ticks_q <= (IntervalW + 1)'(cfg_i.conv_timeout));

  readout_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_q |-> read_ticks_q <= readout_limit);

  readout_pulses :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    readout_end |-> read_falls_q == (BitW + 1)'(CodeW));

  cnv_low_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire |-> !adc_cnv_o);

  cnv_rise_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(adc_cnv_o) == $past(fire));

  fault_marks_missing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_o == $past(missing));

  // sample count of every closed window, by kind
  record_sample_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    close_q |-> (close_las_q ? las_ends_q : det_ends_q) ==
        (CountW + 1)'(close_las_q ? cfg_i.n_las : cfg_i.n_det));

  record_missing_discards :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    close_q && (close_las_q ? las_missed_q : det_missed_q) != '0 |-> discard_q);

  window_empty_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!evt_i.pump_start || las_ends_q == '0) && (!evt_i.detect_start || det_ends_q == '0));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
