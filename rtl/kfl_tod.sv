module kfl_tod
  import kfl_tod_pkg::*;
#(
    parameter type ctrl_t = kfl_tod_ctrl_t,
    parameter type stat_t = kfl_tod_stat_t
) (
    input  logic                  clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the reset in their disable clause
    input  logic                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  ctrl_t                 ctrl_i,
    input  logic                  load_i,
    input  logic  [TodWordW-1:0]  word_i,
    input  logic                  slew_load_i,
    input  logic  [TodWordW-1:0]  slew_word_i,
    output stat_t                 stat_o,
    output logic                  pps_o,
    output logic  [TodFineW-1:0]  pps_fine_o
);

  localparam int unsigned TodW = TodTickW;
  localparam int unsigned FracW = TodFracW;
  localparam int unsigned FineW = TodFineW;
  localparam int unsigned WordW = TodWordW;
  localparam int unsigned SumW = FracW + 2;
  localparam int unsigned PosW = TodW + 2;
  localparam int unsigned FineLsb = FracW - FineW;
  localparam logic [TodW-1:0] LastTick = 1;
  localparam logic [TodW-1:0] MinTps = 2;
  localparam int unsigned ExtraW = 3;
  localparam int unsigned HalfW = TodW / 2;

  // Each arm adds its offset and the advance as three operands, written out in gates, so that
  // synthesis keeps one sum per arm ahead of the wrap select. With plain adders it shared one
  // adder behind the select, and its carry came after the late decision.
  function automatic logic [PosW-1:0] add_three(input logic [PosW-1:0] a, input logic [PosW-1:0] b,
                                                input logic [ExtraW-1:0] extra);
    logic [PosW-1:0] c;
    logic [PosW-1:0] half;
    logic [PosW-1:0] twice;
    logic [PosW-1:0] g;
    logic [PosW-1:0] p;
    c = {{(PosW - ExtraW) {1'b0}}, extra};
    half = a ^ b ^ c;
    twice = {
      (a[PosW-2:0] & b[PosW-2:0]) | (a[PosW-2:0] & c[PosW-2:0]) | (b[PosW-2:0] & c[PosW-2:0]), 1'b0
    };
    g = half & twice;
    p = half ^ twice;
    for (int span = 1; span < PosW; span = span * 2) begin
      for (int i = PosW - 1; i >= span; i--) begin
        g[i] = g[i] | (p[i] & g[i-span]);
        p[i] = p[i] & p[i-span];
      end
    end
    return half ^ twice ^ {g[PosW-2:0], 1'b0};
  endfunction

  // Tick counts are decremented in halves, the upper half borrowing when the lower one is zero.
  // Synthesis otherwise builds one 32-bit ripple borrow that alone fills the period.
  function automatic logic [TodW-1:0] count_down(input logic [TodW-1:0] count);
    logic borrow;
    borrow = count[HalfW-1:0] == '0;
    return {count[TodW-1:HalfW] - (TodW - HalfW)'(borrow), count[HalfW-1:0] - 1'b1};
  endfunction

  // increment and slew
  logic [WordW-1:0] inc_q, inc_d;
  logic [WordW-1:0] last_y_q;
  logic [WordW-1:0] slew_next_q;
  logic slew_armed_q, slew_armed_d;
  logic slew_active_q, slew_active_d;
  logic [TodW-1:0] slew_left_q, slew_left_d;
  logic slew_last_q;
  logic [TodW-1:0] slew_length_q;
  logic slew_empty_q;
  logic slew_single_q;
  logic slew_last_d;
  logic slew_end;

  always_comb begin
    inc_d = inc_q;
    slew_armed_d = slew_armed_q || ctrl_i.slew_start;
    slew_active_d = slew_active_q;
    slew_left_d = slew_left_q;
    slew_end = 1'b0;

    if (ctrl_i.slew_stop) begin
      slew_armed_d = 1'b0;
      slew_active_d = 1'b0;
      slew_end = slew_active_q;
      inc_d = load_i ? word_i : last_y_q;
    end else if (load_i && slew_armed_q) begin
      slew_armed_d = ctrl_i.slew_start;
      slew_active_d = !slew_empty_q;
      slew_left_d = slew_length_q;
      inc_d = slew_active_d ? slew_next_q : word_i;
    end else if (slew_active_q && slew_last_q) begin
      slew_active_d = 1'b0;
      slew_end = 1'b1;
      inc_d = load_i ? word_i : last_y_q;
    end else if (slew_active_q) begin
      slew_left_d = count_down(slew_left_q);
      if (load_i) inc_d = slew_next_q;
    end else if (load_i) begin
      inc_d = word_i;
    end
  end

  // last slew tick, compared on the count before its decrement
  always_comb begin
    slew_last_d = 1'b0;
    if (ctrl_i.slew_stop) begin
      slew_last_d = 1'b0;
    end else if (load_i && slew_armed_q) begin
      slew_last_d = slew_single_q;
    end else if (slew_active_q && !slew_last_q) begin
      slew_last_d = slew_left_q == LastTick + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q <= '0;
      last_y_q <= '0;
      slew_next_q <= '0;
      slew_armed_q <= 1'b0;
      slew_active_q <= 1'b0;
      slew_left_q <= '0;
      slew_last_q <= 1'b0;
      slew_length_q <= '0;
      slew_empty_q <= 1'b1;
      slew_single_q <= 1'b0;
    end else begin
      inc_q <= inc_d;
      if (load_i) last_y_q <= word_i;
      if (slew_load_i) begin
        slew_next_q <= slew_word_i;
      end
      slew_armed_q  <= slew_armed_d;
      slew_active_q <= slew_active_d;
      slew_left_q   <= slew_left_d;
      slew_last_q   <= slew_last_d;
      // the length is taken at the start command, so no compare sits in front of the fraction add
      if (ctrl_i.slew_start) begin
        slew_length_q <= ctrl_i.slew_ticks;
        slew_empty_q  <= ctrl_i.slew_ticks == '0;
        slew_single_q <= ctrl_i.slew_ticks == LastTick;
      end
    end
  end

  // fraction, one update ahead
  // frac_q holds the fraction after this tick's update, so the 52-bit add
  // has a whole tick and its carry reaches the tick counter from a flop.
  logic [FracW-1:0] frac_q;
  logic [1:0] carry_q;
  logic [FineW-1:0] step_fine;
  logic [FineW:0] frac_top;
  logic [FracW-1:0] frac_now;
  logic [SumW-1:0] frac_sum;

  assign step_fine = ctrl_i.step ? ctrl_i.step_fine : '0;
  assign frac_top  = {1'b0, frac_q[FracW-1-:FineW]} + {1'b0, step_fine};
  assign frac_now  = {frac_top[FineW-1:0], frac_q[FineLsb-1:0]};
  assign frac_sum  = {2'b00, frac_now} + {{(SumW - WordW) {inc_d[WordW-1]}}, inc_d};

  // frac_now is the fraction that belongs with the tick count of the next tick
  logic [TodPhaseW-1:0] frac_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frac_q     <= '0;
      carry_q    <= '0;
      frac_pos_q <= '0;
    end else begin
      frac_q     <= frac_sum[FracW-1:0];
      carry_q    <= frac_sum[SumW-1:FracW];
      frac_pos_q <= frac_now[FracW-1-:TodPhaseW];
    end
  end

  // step offsets, a tick ahead of the step pulse
  // Positions are PosW-bit two's complement, so the top bit is the sign.
  logic [PosW-1:0] step_q;
  logic [PosW-1:0] step_minus_q;
  logic [PosW-1:0] step_plus_q;
  logic [PosW-1:0] step_ticks;
  logic [PosW-1:0] tps;

  assign step_ticks = {{(PosW - TodW) {ctrl_i.step_ticks[TodW-1]}}, ctrl_i.step_ticks};
  assign tps = {{(PosW - TodW) {1'b0}}, ctrl_i.tps};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      step_minus_q <= '0;
      step_plus_q <= '0;
    end else begin
      step_q <= step_ticks;
      step_minus_q <= step_ticks - tps;
      step_plus_q <= step_ticks + tps;
    end
  end

  // tick count and seconds
  logic [TodW-1:0] ticks_q;
  logic [TodW-1:0] sec_q;
  logic [2:0] advance;
  logic [2:0] ahead_extra;
  logic [PosW-1:0] base;
  // verilator lint_off UNUSEDSIGNAL
  // the selected count is always inside the second, so its top bits are zero
  logic [PosW-1:0] stay;
  logic [PosW-1:0] ahead;
  logic [PosW-1:0] behind;
  // verilator lint_on UNUSEDSIGNAL
  logic wrap_ahead;
  logic wrap_behind;
  logic fire;

  // 1 + carry + fine carry, never above 2 on a valid state
  assign advance = 3'b001 + {carry_q[1], carry_q} + {2'b00, frac_top[FineW]};

  // without a step the ahead offset is ~tps + 1, so the + 1 rides with the advance
  assign ahead_extra = advance + {2'b00, !ctrl_i.step};

  assign base = {{(PosW - TodW) {1'b0}}, ticks_q};
  assign stay = add_three(base, ctrl_i.step ? step_q : '0, advance);
  assign ahead = add_three(base, ctrl_i.step ? step_minus_q : ~tps, ahead_extra);
  assign behind = add_three(base, step_plus_q, advance);

  // seconds either side
  // Written as gates so that synthesis keeps both ahead of the wrap select rather than one
  // shared adder behind it.
  logic [TodW-1:0] sec_up;
  logic [TodW-1:0] sec_down;

  always_comb begin
    logic all_ones;
    logic all_zeros;
    all_ones  = 1'b1;
    all_zeros = 1'b1;
    for (int i = 0; i < TodW; i++) begin
      sec_up[i]   = sec_q[i] ^ all_ones;
      sec_down[i] = sec_q[i] ^ all_zeros;
      all_ones    = all_ones & sec_q[i];
      all_zeros   = all_zeros & !sec_q[i];
    end
  end

  // bits of a seconds load, the others follow the update
  logic [TodW-1:0] sec_write;

  assign sec_write = ctrl_i.sec_load ? ~ctrl_i.sec_keep : '0;

  assign wrap_ahead = !ahead[PosW-1];
  assign wrap_behind = ctrl_i.step && stay[PosW-1];
  assign fire = wrap_ahead && !ctrl_i.step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ticks_q <= '0;
      sec_q   <= '0;
    end else begin
      if (wrap_ahead) begin
        ticks_q <= ahead[TodW-1:0];
      end else if (wrap_behind) begin
        ticks_q <= behind[TodW-1:0];
      end else begin
        ticks_q <= stay[TodW-1:0];
      end

      for (int i = 0; i < TodW; i++) begin
        if (sec_write[i]) begin
          sec_q[i] <= ctrl_i.sec_value[i];
        end else if (wrap_ahead) begin
          sec_q[i] <= sec_up[i];
        end else if (wrap_behind) begin
          sec_q[i] <= sec_down[i];
        end
      end
    end
  end

  // 1pps
  logic pps_q;
  logic [TodW-1:0] pps_left_q;
  logic [FineW-1:0] pps_fine_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pps_q <= 1'b0;
      pps_left_q <= '0;
      pps_fine_q <= '0;
    end else if (fire) begin
      pps_q <= ctrl_i.pps_width != '0;
      pps_left_q <= ctrl_i.pps_width;
      pps_fine_q <= ahead[TodW-1:0] == '0 ? ~frac_now[FracW-1-:FineW] : '0;
    end else if (pps_left_q != '0) begin
      pps_q <= pps_left_q != LastTick;
      pps_left_q <= count_down(pps_left_q);
    end
  end

  assign pps_o = pps_q;
  assign pps_fine_o = pps_fine_q;

  always_comb begin
    stat_o = '0;
    stat_o.sec = sec_q;
    stat_o.ticks = ticks_q;
    stat_o.frac = frac_pos_q;
    stat_o.slew_active = slew_armed_q || slew_active_q;
  end

`ifndef SYNTHESIS
  // ticks since the last wrap, counted independently of pps_left_q
  // The count saturates at the largest width, which the pulse never outlasts.
  logic fired_q;
  logic [TodW-1:0] since_fire_q;
  logic [TodW-1:0] width_at_fire_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fired_q <= 1'b0;
      since_fire_q <= '0;
      width_at_fire_q <= '0;
    end else if (fire) begin
      fired_q <= 1'b1;
      since_fire_q <= '0;
      width_at_fire_q <= ctrl_i.pps_width;
    end else if (since_fire_q != '1) begin
      since_fire_q <= since_fire_q + 1'b1;
    end
  end

  // a step of half a second or more is outside the specified range
  logic signed [PosW-1:0] half_tps;
  logic step_too_large;

  assign half_tps = $signed(tps >> 1);
  assign step_too_large = ctrl_i.step && ($signed(step_ticks) >= half_tps
                                          || $signed(step_ticks) <= -half_tps);

  // verilog_format: off
  a_ticks_below_tps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $stable(ctrl_i.tps) && ctrl_i.tps >= MinTps && !$past(step_too_large)
        && $past(ticks_q < ctrl_i.tps) |-> ticks_q < ctrl_i.tps);

  // the step offsets are taken a tick early
  a_step_inputs_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_i.step |-> $stable(ctrl_i.step_ticks) && $stable(ctrl_i.tps));

  a_pps_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pps_o == (fired_q && since_fire_q < width_at_fire_q));

  a_pps_after_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(pps_o) |-> $past(fire));

  a_inc_changes_at_load_or_slew_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$stable(inc_q) |-> $past(load_i || slew_end));

  a_idle_inc_is_last_y :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !slew_active_q |-> inc_q == last_y_q);
  // verilog_format: on
`endif

endmodule
