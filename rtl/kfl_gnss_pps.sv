module kfl_gnss_pps
  import kfl_tod_pkg::*;
  import kfl_gnss_pkg::*;
#(
    parameter kfl_gnss_cfg_t CFG = KflGnssCfgDefault,
    parameter type cfg_t = kfl_gnss_pps_cfg_t,
    parameter type qerr_t = kfl_gnss_qerr_t,
    parameter type pulse_t = kfl_gnss_pulse_t,
    parameter type close_t = kfl_gnss_close_t,
    parameter type jam_t = kfl_gnss_jam_t,
    parameter type evt_t = kfl_gnss_pps_evt_t,
    parameter type stat_t = kfl_gnss_pps_stat_t,
    parameter type tod_stat_t = kfl_tod_stat_t
) (
    input  logic      clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset in their disable clause
    input  logic      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic      gnss_pps_i,
    input  cfg_t      cfg_i,
    // verilator lint_off UNUSEDSIGNAL
    // the slew state is not used here
    input  tod_stat_t tod_stat_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      qerr_wr_i,
    input  qerr_t     qerr_i,
    input  logic      win_en_i,
    input  logic      jam_valid_i,
    input  jam_t      jam_i,
    output logic      pulse_valid_o,
    output pulse_t    pulse_o,
    output logic      close_valid_o,
    output close_t    close_o,
    output evt_t      evt_o,
    output stat_t     stat_o
);

  localparam int unsigned PosW = TickW + PhFracW;
  localparam int unsigned StampW = PosW + 1;
  localparam int unsigned RefW = TeW + 2;
  localparam int unsigned SyncTicks = CFG.SyncStages - 1;
  localparam logic [StampW-1:0] StampOffset = (StampW'(SyncTicks) << PhFracW)
      | (StampW'(1) << (PhFracW - 1));

  typedef logic [TickW-1:0] tick_t;
  typedef logic signed [RefW-1:0] ref_t;

  // settings, registered
  tick_t tps_q;
  tick_t half_q;
  tick_t quarter_q;
  tick_t late_q;
  logic [StampW-1:0] te_wrap_q;
  logic [WinW-1:0] win_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tps_q <= TpsReset;
      half_q <= TpsReset >> 1;
      quarter_q <= TpsReset >> 2;
      late_q <= TpsReset - (TpsReset >> 2);
      te_wrap_q <= StampW'({TpsReset, (PhFracW - 1)'(0)}) + StampOffset;
      win_q <= WinReset;
    end else begin
      tps_q <= cfg_i.tps;
      half_q <= cfg_i.tps >> 1;
      quarter_q <= cfg_i.tps >> 2;
      late_q <= cfg_i.tps - (cfg_i.tps >> 2);
      te_wrap_q <= StampW'({cfg_i.tps, (PhFracW - 1)'(0)}) + StampOffset;
      win_q <= cfg_i.win;
    end
  end

  // synchronizer and edges
  // Both levels take the present polarity, and a change of POL drops an armed pulse and finds no
  // edge in its tick, so a POL write makes neither a pulse nor a glitch.
  logic pps_sync;
  logic pps_sync_q;
  logic pol_q;
  logic pol_change;
  logic level;
  logic level_prev;
  logic rise;
  logic fall;

  kfl_sync #(
      .Stages(CFG.SyncStages)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (gnss_pps_i),
      .q_o   (pps_sync)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pps_sync_q <= 1'b0;
      pol_q <= 1'b0;
    end else begin
      pps_sync_q <= pps_sync;
      pol_q <= cfg_i.pol;
    end
  end

  assign level = pps_sync ^ cfg_i.pol;
  assign level_prev = pps_sync_q ^ cfg_i.pol;
  assign pol_change = cfg_i.pol != pol_q;
  assign rise = level && !level_prev && !pol_change;
  assign fall = !level && level_prev;

  // minimum width
  // The count includes the present tick, so a MIN_HIGH of zero qualifies like one.
  logic armed_q;
  logic [MinHighW-1:0] high_count_q;
  logic armed;
  logic qualify;
  logic glitch;

  assign armed   = rise || (armed_q && !pol_change);
  assign qualify = level && armed && high_count_q >= cfg_i.min_high;
  assign glitch  = fall && armed_q && !pol_change;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      high_count_q <= MinHighW'(1);
    end else begin
      armed_q <= level && armed && !qualify;
      high_count_q <= level && armed && !qualify ? high_count_q + 1'b1 : MinHighW'(1);
    end
  end

  // stamp and te
  // The wrap compare and the offset subtract run side by side on the raw position, and the
  // second's length comes off in the next tick, so te is ready two ticks after detection.
  logic [StampW-1:0] raw;
  logic rise_q;
  logic [StampW-1:0] stamp_q;
  logic stamp_wrap_q;
  logic signed [TeW-1:0] stamp_te_q;

  assign raw = {1'b0, tod_stat_i.ticks, tod_stat_i.frac};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rise_q <= 1'b0;
      stamp_q <= '0;
      stamp_wrap_q <= 1'b0;
      stamp_te_q <= '0;
    end else begin
      rise_q <= rise;
      if (rise) begin
        stamp_q <= raw - StampOffset;
        stamp_wrap_q <= raw >= te_wrap_q;
      end
      if (rise_q) begin
        stamp_te_q <= TeW'(stamp_q - (stamp_wrap_q ? {1'b0, tps_q, PhFracW'(0)} : '0));
      end
    end
  end

  // frame delay
  // Decisions fall two ticks after the tick they belong to, when te is ready even for a
  // MIN_HIGH of one. Every input that changes the pulse state is delayed to match, so the
  // checks see the state of the qualification tick.
  typedef struct packed {
    logic  qualify;
    logic  glitch;
    logic  gnss_ok;
    logic  saw_req;
    logic  win_en;
    logic  jam;
    logic  qerr_wr;
    qerr_t qerr;
  } frame_t;

  frame_t frame_now;
  frame_t frame_a_q;
  frame_t frame_b_q;
  logic signed [JamW-1:0] jam_step_q;

  always_comb begin
    frame_now.qualify = qualify;
    frame_now.glitch = glitch;
    frame_now.gnss_ok = cfg_i.gnss_ok;
    frame_now.saw_req = cfg_i.saw_req;
    frame_now.win_en = win_en_i;
    frame_now.jam = jam_valid_i;
    frame_now.qerr_wr = qerr_wr_i;
    frame_now.qerr = qerr_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_a_q  <= '0;
      frame_b_q  <= '0;
      jam_step_q <= '0;
    end else begin
      frame_a_q <= frame_now;
      frame_b_q <= frame_a_q;
      if (jam_valid_i) jam_step_q <= jam_i.step;
    end
  end

  // slot position
  // A change of seconds that no wrap explains is a seconds load. Steps stay under half a
  // second, so a forward wrap lowers the count, a backward wrap goes from the lower half to the
  // upper, and only a wrap goes from the last quarter to the first, which gives away a load of
  // the present second in a wrap tick. The previous count is judged against the present quarter
  // bound, the one of the TPS that made the present count, so that a change of TPS is never
  // taken for a load.
  tick_t ticks_a_q;
  tick_t sec_a_q;
  tick_t sec_up_a_q;
  tick_t sec_down_a_q;
  logic  upper_a_q;
  logic  steady_a_q;
  logic  upper;
  logic  late_before;
  logic  early;
  logic  steady;

  assign upper = tod_stat_i.ticks >= half_q;
  assign late_before = ticks_a_q >= late_q;
  assign early = tod_stat_i.ticks < quarter_q;
  assign steady = tod_stat_i.ticks < tps_q
      && ((tod_stat_i.sec == sec_a_q && !(late_before && early))
          || (tod_stat_i.sec == sec_up_a_q && tod_stat_i.ticks < ticks_a_q)
          || (tod_stat_i.sec == sec_down_a_q && !upper_a_q && upper));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ticks_a_q <= '0;
      sec_a_q <= '0;
      sec_up_a_q <= tick_t'(1);
      sec_down_a_q <= '1;
      upper_a_q <= 1'b0;
      steady_a_q <= 1'b1;
    end else begin
      ticks_a_q <= tod_stat_i.ticks;
      sec_a_q <= tod_stat_i.sec;
      sec_up_a_q <= tod_stat_i.sec + 1'b1;
      sec_down_a_q <= tod_stat_i.sec - 1'b1;
      upper_a_q <= upper;
      steady_a_q <= steady;
    end
  end

  // slot close
  // The slot that ends at this position closes when it is later than the last closed one.
  // A seconds load or a position past TPS re-bases the count without a close.
  tick_t closed_q;
  tick_t open_q;
  logic  close_q;
  tick_t reach;
  tick_t reach_next;
  tick_t reach_ahead;
  logic  close_now;

  assign reach = upper_a_q ? sec_a_q : sec_down_a_q;
  assign reach_next = upper_a_q ? sec_up_a_q : sec_a_q;
  assign reach_ahead = reach - closed_q;
  assign close_now = steady_a_q && !reach_ahead[TickW-1] && reach_ahead != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q <= '1;
      open_q   <= '0;
      close_q  <= 1'b0;
    end else begin
      close_q <= close_now;
      if (close_now || !steady_a_q) begin
        closed_q <= reach;
        open_q   <= reach_next;
      end
    end
  end

  // pulse state, in frame order: the close, the pulse checks, the QERR write, the jam
  logic seen_q;
  logic filled_q;
  logic prev_filled_q;
  logic [LosW-1:0] empty_run_q;
  logic los_q;
  logic ref_valid_q;
  ref_t ref_q;
  ref_t low_q;
  ref_t high_q;
  logic jam_pend_q;
  qerr_t qerr_q;
  logic fresh_q;

  logic [LosW-1:0] los_slots;
  logic [LosW-1:0] empty_run_inc;
  logic empty_close;
  logic los_rise;
  logic seen;
  logic prev_filled;
  logic ref_valid;
  logic checked;
  logic double_pulse;
  logic outlier;
  logic tag_match;
  logic saw_miss;
  logic accept;
  logic fresh_left;
  logic overwrite;
  logic jam_move;
  ref_t jam_shift;
  ref_t win;

  assign los_slots = cfg_i.los_slots == '0 ? LosW'(1) : cfg_i.los_slots;
  assign empty_run_inc = empty_run_q == '1 ? empty_run_q : empty_run_q + 1'b1;

  // close first
  assign empty_close = close_q && !filled_q;
  assign los_rise = empty_close && !los_q && empty_run_inc >= los_slots;
  assign seen = seen_q && !close_q;
  assign prev_filled = close_q ? filled_q : prev_filled_q;
  assign ref_valid = ref_valid_q && !los_rise;

  // checks
  assign checked = frame_b_q.qualify && frame_b_q.gnss_ok;
  assign double_pulse = checked && seen;
  assign outlier = checked && !seen && frame_b_q.win_en && ref_valid
      && (ref_t'(stamp_te_q) < low_q || ref_t'(stamp_te_q) > high_q);
  assign tag_match = fresh_q && qerr_q.tag == open_q[QTagW-1:0];
  assign saw_miss = checked && !seen && !outlier && !tag_match;
  assign accept = checked && !seen && !outlier && (tag_match || !frame_b_q.saw_req);

  // qerr
  assign fresh_left = fresh_q && !(accept && tag_match);
  assign overwrite = frame_b_q.qerr_wr && fresh_left;

  // reference and window bounds
  // The bounds follow the reference a tick late. No pulse is checked in the tick after an
  // accept, and a jam that meets an accept is applied in the next tick, so the bounds are
  // always current when a check reads them.
  assign jam_move = frame_b_q.jam || jam_pend_q;
  assign jam_shift = jam_move ? ref_t'($signed({jam_step_q, FineW'(0)})) : '0;
  assign win = ref_t'(win_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
      filled_q <= 1'b0;
      prev_filled_q <= 1'b0;
      empty_run_q <= '0;
      los_q <= 1'b0;
      ref_valid_q <= 1'b0;
      ref_q <= '0;
      low_q <= '0;
      high_q <= '0;
      jam_pend_q <= 1'b0;
      qerr_q <= '0;
      fresh_q <= 1'b0;
    end else begin
      seen_q <= seen || checked;
      filled_q <= (filled_q && !close_q) || accept;
      prev_filled_q <= prev_filled;

      if (accept) begin
        empty_run_q <= '0;
      end else if (empty_close) begin
        empty_run_q <= empty_run_inc;
      end
      los_q <= (los_q || los_rise) && !accept;

      if (accept) begin
        ref_valid_q <= 1'b1;
        ref_q <= ref_t'(stamp_te_q);
        jam_pend_q <= frame_b_q.jam;
      end else begin
        ref_valid_q <= ref_valid;
        if (jam_move) ref_q <= ref_q + jam_shift;
        jam_pend_q <= 1'b0;
      end
      low_q   <= ref_q + jam_shift - win;
      high_q  <= ref_q + jam_shift + win;

      fresh_q <= frame_b_q.qerr_wr || fresh_left;
      if (frame_b_q.qerr_wr) qerr_q <= frame_b_q.qerr;
    end
  end

  // outputs
  logic pulse_valid_q;
  logic close_valid_q;
  close_t close_out_q;
  logic signed [TeW-1:0] te_q;
  tick_t slot_q;
  logic follows_q;
  logic qerr_use_q;
  logic signed [QerrW-1:0] pulse_qerr_q;
  evt_t evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_valid_q <= 1'b0;
      close_valid_q <= 1'b0;
      close_out_q <= '0;
      te_q <= '0;
      slot_q <= '0;
      follows_q <= 1'b0;
      qerr_use_q <= 1'b0;
      pulse_qerr_q <= '0;
      evt_q <= '0;
    end else begin
      pulse_valid_q <= accept;
      close_valid_q <= close_q;
      if (close_q) begin
        close_out_q.slot   <= closed_q;
        close_out_q.filled <= filled_q;
      end
      if (checked) begin
        te_q   <= stamp_te_q;
        slot_q <= open_q;
      end
      if (accept) begin
        follows_q <= prev_filled;
        qerr_use_q <= tag_match;
        pulse_qerr_q <= tag_match ? qerr_q.err : '0;
      end
      evt_q.glitch <= frame_b_q.glitch;
      evt_q.double_pulse <= double_pulse;
      evt_q.outlier <= outlier;
      evt_q.qerr_overwrite <= overwrite;
      evt_q.saw_miss <= saw_miss;
      evt_q.accepted <= accept;
      evt_q.empty <= empty_close;
      evt_q.los_rise <= los_rise;
    end
  end

  assign pulse_valid_o = pulse_valid_q;
  assign close_valid_o = close_valid_q;
  assign close_o = close_out_q;
  assign evt_o = evt_q;

  always_comb begin
    pulse_o = '0;
    pulse_o.te = te_q;
    pulse_o.slot = slot_q;
    pulse_o.follows = follows_q;
    pulse_o.qerr_use = qerr_use_q;
    pulse_o.qerr = pulse_qerr_q;
  end

  // status
  // QERR reads back the newest write at once, ahead of the frame delay.
  always_comb begin
    stat_o = '0;
    stat_o.te = te_q;
    stat_o.slot = slot_q;
    stat_o.qerr = frame_a_q.qerr_wr ? frame_a_q.qerr : frame_b_q.qerr_wr ? frame_b_q.qerr : qerr_q;
    stat_o.qerr_fresh = fresh_q || frame_a_q.qerr_wr || frame_b_q.qerr_wr;
    stat_o.ref_valid = ref_valid_q;
    stat_o.los = los_q;
  end

`ifndef SYNTHESIS
  localparam evt_t OverwriteOnly = '{qerr_overwrite: 1'b1, default: 1'b0};

  // history for the checks below, with re-bases delayed to the output frame
  tick_t last_close_q;
  logic closed_once_q;
  logic [1:0] rebase_q;
  logic rebased_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_close_q <= '0;
      closed_once_q <= 1'b0;
      rebase_q <= '0;
      rebased_q <= 1'b0;
    end else begin
      rebase_q <= {rebase_q[0], !steady_a_q};
      if (close_valid_o) begin
        last_close_q  <= close_o.slot;
        closed_once_q <= 1'b1;
      end
      if (rebase_q[1]) begin
        rebased_q <= 1'b1;
      end else if (close_valid_o) begin
        rebased_q <= 1'b0;
      end
    end
  end

  // slot reached by the position, in the output frame, and pulses since the last close
  tick_t reached_q[3];
  logic pulse_in_slot_q;
  logic tracked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reached_q <= '{default: '1};
      pulse_in_slot_q <= 1'b0;
    end else begin
      reached_q <= '{upper ? tod_stat_i.sec : tod_stat_i.sec - 1'b1, reached_q[0], reached_q[1]};
      pulse_in_slot_q <= (pulse_in_slot_q && !close_valid_o) || pulse_valid_o;
    end
  end

  assign tracked = closed_once_q && !rebased_q && !rebase_q[1];

  // verilog_format: off
  if (CFG.SyncStages < 2) begin : g_sync
    $error("kfl_gnss_pps: CFG.SyncStages below two");
  end

  a_close_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    close_valid_o && closed_once_q && !rebased_q |-> $signed(close_o.slot - last_close_q) > 0);

  // a TPS change re-bases nothing, so it never closes a slot a second time
  a_tps_change_no_rebase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$stable(tps_q) && tod_stat_i.sec == sec_a_q && tod_stat_i.ticks < tps_q
    && tod_stat_i.ticks >= ticks_a_q |-> steady);

  a_pulse_before_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pulse_valid_o && closed_once_q && !rebased_q |-> $signed(pulse_o.slot - last_close_q) > 0);

  a_pulse_after_close_same_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pulse_valid_o && close_valid_o |-> pulse_o.slot == close_o.slot + 1'b1);

  a_close_at_slot_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tracked |-> (close_valid_o ? close_o.slot == reached_q[2]
                               : $signed(reached_q[2] - last_close_q) <= 0));

  a_close_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tracked && close_valid_o |-> close_o.slot == last_close_q + 1'b1);

  a_pulse_in_open_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tracked && pulse_valid_o |->
    pulse_o.slot == (close_valid_o ? close_o.slot : last_close_q) + 1'b1);

  a_one_pulse_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pulse_valid_o |-> !pulse_in_slot_q || close_valid_o);

  a_qerr_use_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pulse_valid_o && pulse_o.qerr_use |-> $past(fresh_q) && $past(qerr_q.err) == pulse_o.qerr
    && $past(qerr_q.tag) == pulse_o.slot[QTagW-1:0]);

  a_ref_moves_on_accept_or_jam :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$stable(ref_q) || $rose(ref_valid_q) |-> $past(accept || jam_move));

  a_qerr_taken_by_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $fell(fresh_q) |-> $past(accept && tag_match));

  a_no_pulse_without_gnss_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pulse_valid_o |-> $past(cfg_i.gnss_ok, 3));

  a_one_verdict :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0({evt_o.double_pulse, evt_o.outlier, evt_o.accepted && !evt_o.saw_miss,
              evt_o.saw_miss && !evt_o.accepted}));

  a_accept_is_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_o.accepted == pulse_valid_o);

  a_los_rises_on_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(los_q) |-> $past(empty_close));

  a_los_falls_on_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $fell(los_q) |-> $past(accept));

  // the window bounds rely on this
  a_qualify_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qualify |=> !qualify);

  a_one_tick_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pulse_valid_o |=> !pulse_valid_o);

  a_one_tick_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    close_valid_o |=> !close_valid_o);

  // two QERR writes may come in neighbouring ticks
  a_one_tick_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (evt_o & $past(evt_o) & ~OverwriteOnly) == '0);

  // the jam value is held in one register until its move is done
  a_jams_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    jam_valid_i |=> !jam_valid_i [* 3]);

  a_known_outputs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({pulse_valid_o, close_valid_o, evt_o, stat_o.los, stat_o.ref_valid}));
  // verilog_format: on
`endif

endmodule
