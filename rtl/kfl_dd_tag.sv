module kfl_dd_tag
  import kfl_dd_pkg::*;
#(
    parameter kfl_dd_cfg_t CFG = KflDdCfgDefault,
    parameter type hset_t = kfl_dd_hset_t,
    parameter type stamp_t = kfl_dd_stamp_t
) (
    input  logic                  clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset in their disable clause
    input  logic                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                  run_i,
    // verilator lint_off UNUSEDSIGNAL
    // run and the channel enables reach the tagger through run_i
    input  hset_t                 set_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic   [CFG.TagW-1:0] count_i,
    input  logic                  clk_in_i,
    output logic                  stamp_valid_o,
    input  logic                  stamp_ready_i,
    output stamp_t                stamp_o,
    output logic                  los_o,
    output logic                  los_toggle_o
);

  localparam int unsigned CountW = CFG.TagW;
  localparam int unsigned WinW = CFG.NExpMax - 2;
  localparam int unsigned LosW = CFG.NExpMax + LosBeatsW;
  localparam logic [NExpW-1:0] NExpLow = NExpW'(CFG.NExpMin);
  localparam logic [NExpW-1:0] NExpHigh = NExpW'(CFG.NExpMax);
  localparam logic [GlitchW-1:0] GlitchLow = GlitchW'(2);
  localparam logic [LosBeatsW-1:0] LosBeatsLow = LosBeatsW'(2);
  localparam logic [CountW-1:0] MixDelay = CountW'(CFG.MixStages);

  // settings in range
  logic [NExpW-1:0] nexp;
  logic [GlitchW-1:0] glitch;
  logic [LosBeatsW-1:0] los_beats;
  logic [WinW-1:0] window_last;
  logic [LosW-1:0] los_last;

  always_comb begin
    nexp = set_i.nexp;
    if (set_i.nexp < NExpLow) nexp = NExpLow;
    if (set_i.nexp > NExpHigh) nexp = NExpHigh;
    glitch = set_i.glitch < GlitchLow ? GlitchLow : set_i.glitch;
    los_beats = set_i.los_beats < LosBeatsLow ? LosBeatsLow : set_i.los_beats;
  end

  assign window_last = WinW'((LosW'(1) << (nexp - NExpW'(2))) - 1'b1);
  assign los_last = (LosW'(los_beats) << nexp) - 1'b1;

  // mixer
  logic sample;

  kfl_sync #(
      .Stages(CFG.MixStages)
  ) u_mix (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (clk_in_i),
      .q_o   (sample)
  );

  // deglitcher
  logic open_q;
  logic [GlitchW-1:0] zero_run_q;
  logic [GlitchW-1:0] one_run_q;
  logic [WinW-1:0] age_q;
  logic [WinW-1:0] zeros_q;
  logic [CountW-1:0] start_q;
  logic window_open;
  logic window_close;
  logic window_drop;

  assign window_open  = run_i && !open_q && sample && zero_run_q >= glitch;
  assign window_close = run_i && open_q && sample && one_run_q >= glitch - 1'b1;
  assign window_drop  = run_i && open_q && !window_close && age_q >= window_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      zero_run_q <= '0;
      one_run_q <= '0;
      age_q <= '0;
      zeros_q <= '0;
      start_q <= '0;
    end else if (!run_i || window_close || window_drop) begin
      open_q <= 1'b0;
      zero_run_q <= '0;
    end else if (window_open) begin
      open_q <= 1'b1;
      one_run_q <= GlitchW'(1);
      age_q <= WinW'(1);
      zeros_q <= '0;
      start_q <= count_i - MixDelay;
    end else if (open_q) begin
      age_q <= age_q + 1'b1;
      if (sample) begin
        one_run_q <= one_run_q + 1'b1;
      end else begin
        one_run_q <= '0;
        zeros_q   <= zeros_q + 1'b1;
      end
    end else if (sample) begin
      zero_run_q <= '0;
    end else if (zero_run_q != '1) begin
      zero_run_q <= zero_run_q + 1'b1;
    end
  end

  // loss of signal
  logic [LosW-1:0] los_age_q;
  logic los_q;
  logic los_toggle_q;
  logic los_expire;

  assign los_expire = run_i && !window_close && los_age_q >= los_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      los_age_q <= '0;
      los_q <= 1'b0;
      los_toggle_q <= 1'b0;
    end else if (!run_i || window_close) begin
      los_age_q <= '0;
      los_q <= 1'b0;
    end else if (los_expire) begin
      los_age_q <= '0;
      los_q <= 1'b1;
      los_toggle_q <= !los_toggle_q;
    end else begin
      los_age_q <= los_age_q + 1'b1;
    end
  end

  assign los_o = los_q;
  assign los_toggle_o = los_toggle_q;

  // stamp and its flags
  // Flags collect every event since the last stamp that the crossing took, and clear only
  // when a stamp is taken, so a dropped stamp passes its flags on to the next one.
  logic   stamp_valid_q;
  stamp_t stamp_q;
  logic   gap_q;
  logic   glitch_q;
  logic   overrun_q;
  logic   stamp_taken;
  logic   stamp_dropped;

  assign stamp_taken   = stamp_valid_q && stamp_ready_i;
  assign stamp_dropped = stamp_valid_q && !stamp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_valid_q <= 1'b0;
      stamp_q <= '0;
    end else begin
      stamp_valid_q <= window_close;
      if (window_close) begin
        stamp_q.tag <= start_q + CountW'(zeros_q);
        stamp_q.gap <= gap_q;
        stamp_q.glitch <= glitch_q;
        stamp_q.overrun <= overrun_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= 1'b1;
      glitch_q <= 1'b0;
      overrun_q <= 1'b0;
    end else begin
      gap_q <= (gap_q && !stamp_taken) || !run_i || los_expire || window_drop || stamp_dropped;
      glitch_q <= (glitch_q && !stamp_taken) || window_drop;
      overrun_q <= (overrun_q && !stamp_taken) || stamp_dropped;
    end
  end

  assign stamp_valid_o = stamp_valid_q;
  assign stamp_o = stamp_q;

`ifndef SYNTHESIS
  // verilog_format: off
  if (CFG.TagW != TagW) begin : g_tag_width
    $error("kfl_dd_tag: CFG.TagW must equal the stamp tag width");
  end

  if (CFG.NExpMin < 4 || CFG.NExpMin > CFG.NExpMax || CFG.NExpMax >= 2 ** NExpW) begin : g_nexp
    $error("kfl_dd_tag: CFG.NExpMin or CFG.NExpMax out of range");
  end

  if (CFG.MixStages < 2) begin : g_mix
    $error("kfl_dd_tag: CFG.MixStages below two");
  end

  a_stamp_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stamp_valid_o |=> !stamp_valid_o);

  a_stamp_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stamp_valid_o |=> !stamp_valid_o [* 3]);

  a_stamp_while_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stamp_valid_o |-> $past(run_i));

  a_window_zeros :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q |-> zeros_q < age_q);

  a_window_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_q && $stable(set_i) |-> age_q <= window_last);

  a_los_clears_on_stamp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $fell(los_o) |-> stamp_valid_o || $past(!run_i));

  a_los_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(!run_i) |-> !los_o);

  a_toggle_with_los :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $changed(los_toggle_o) |-> los_o && $past(run_i));

  a_gap_after_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stamp_dropped |=> gap_q && overrun_q);

  a_taken_flags_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stamp_taken && run_i && !window_drop |=> !gap_q && !glitch_q && !overrun_q);

  // one stamp per window, between its first and its closing sample
  a_stamp_from_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stamp_valid_o == $past(window_close));

  a_window_closes_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_close |=> !open_q);

  a_stamp_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    window_close |=> stamp_o.tag - $past(start_q) <= $past(count_i) - MixDelay - $past(start_q));

  // the closing run of G ones follows the stamp, and the window holds at most N/4 samples
  a_stamp_span :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stamp_valid_o |-> $past(count_i) - MixDelay - stamp_o.tag >= CountW'($past(glitch)) - 1'b1
    && $past(count_i) - MixDelay - stamp_o.tag <= CountW'($past(window_last)));

  // successive stamps at least 2G cycles apart
  logic [GlitchW:0] sva_since_stamp_q;
  logic             sva_stamp_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_since_stamp_q <= '0;
      sva_stamp_seen_q  <= 1'b0;
    end else if (stamp_valid_o) begin
      sva_since_stamp_q <= (GlitchW + 1)'(1);
      sva_stamp_seen_q  <= 1'b1;
    end else if (sva_since_stamp_q != '1) begin
      sva_since_stamp_q <= sva_since_stamp_q + 1'b1;
    end
  end

  a_stamp_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stamp_valid_o && sva_stamp_seen_q |-> sva_since_stamp_q >= {$past(glitch), 1'b0});
  // verilog_format: on
`endif

endmodule
