module fv_dd_tag
  import kfl_dd_pkg::*;
(
  input logic         clk_i,
  input logic         rst_ni,
  input logic         run_i,
  input kfl_dd_hset_t set_i,
  input logic         clk_in_i,
  input logic         stamp_ready_i
);

  function automatic kfl_dd_cfg_t small_cfg();
    kfl_dd_cfg_t c;
    c = KflDdCfgDefault;
    c.NExpMin = 4;
    c.NExpMax = 5;
    return c;
  endfunction

  localparam kfl_dd_cfg_t Cfg = small_cfg();
  localparam int unsigned CountW = Cfg.TagW;
  localparam logic [CountW-1:0] MixDelay = CountW'(Cfg.MixStages);

  // tag counter
  // It starts anywhere and advances every cycle, so the proof also covers its wrap.
  logic [CountW-1:0] count_q;

  always_ff @(posedge clk_i) begin
    count_q <= count_q + 1'b1;
  end

  logic          stamp_valid;
  kfl_dd_stamp_t stamp;
  logic          los;
  logic          los_toggle;

  kfl_dd_tag #(
    .CFG    (Cfg),
    .hset_t (kfl_dd_hset_t),
    .stamp_t(kfl_dd_stamp_t)
  ) dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .run_i        (run_i),
    .set_i        (set_i),
    .count_i      (count_q),
    .clk_in_i     (clk_in_i),
    .stamp_valid_o(stamp_valid),
    .stamp_ready_i(stamp_ready_i),
    .stamp_o      (stamp),
    .los_o        (los),
    .los_toggle_o (los_toggle)
  );

  // reset first, settings held while a channel runs
  // the proof starts from these initial values
  logic started = 1'b0;
  logic run_q = 1'b0;
  kfl_dd_hset_t set_q;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
    run_q   <= run_i;
    set_q   <= set_i;
  end

  always_comb begin
    if (!started) assume (!rst_ni);
    if (run_i && run_q) assume (set_i == set_q);
  end

  // design signals read by the checks
  logic               window_close;
  logic               open;
  logic [CountW-1:0]  start;
  logic [GlitchW-1:0] glitch;
  logic [CountW-1:0]  window_last;

  assign window_close = dut.window_close;
  assign open         = dut.open_q;
  assign start        = dut.start_q;
  assign glitch       = dut.glitch;
  assign window_last  = CountW'(dut.window_last);

  // history
  logic               rst_q = 1'b0;
  logic               close_q = 1'b0;
  logic [CountW-1:0]  start_q;
  logic [CountW-1:0]  count_past;
  logic [GlitchW-1:0] glitch_q;
  logic [CountW-1:0]  window_last_q;
  logic [GlitchW:0]   since_stamp = '0;
  logic               stamp_seen = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_q         <= rst_ni;
    close_q       <= window_close;
    start_q       <= start;
    count_past    <= count_q;
    glitch_q      <= glitch;
    window_last_q <= window_last;
    if (!rst_ni) begin
      since_stamp <= '0;
      stamp_seen  <= 1'b0;
    end else if (stamp_valid) begin
      since_stamp <= (GlitchW + 1)'(1);
      stamp_seen  <= 1'b1;
    end else if (since_stamp != '1) begin
      since_stamp <= since_stamp + 1'b1;
    end
  end

  logic [CountW-1:0] closing_tag;
  logic [CountW-1:0] from_stamp;

  // tag of the closing sample, and its distance from the stamp
  assign closing_tag = count_past - MixDelay;
  assign from_stamp  = closing_tag - stamp.tag;

  always_comb begin
    if (started && rst_ni && rst_q) begin
      // a_stamp_from_close
      assert (stamp_valid == close_q);
      // a_window_closes_once
      if (close_q) assert (!open);
      // a_stamp_in_window
      if (close_q) assert (CountW'(stamp.tag - start_q) <= CountW'(closing_tag - start_q));
    end
    if (started && rst_ni) begin
      // a_stamp_span
      if (stamp_valid) begin
        assert (from_stamp >= CountW'(glitch_q) - 1'b1 && from_stamp <= window_last_q);
      end
      // a_stamp_gap
      if (stamp_valid && stamp_seen) assert (since_stamp >= {glitch_q, 1'b0});
    end
  end

  // reachability
  always_comb begin
    if (started && rst_ni && stamp_valid) begin
      cover (from_stamp > CountW'(glitch_q) - 1'b1);
      cover (from_stamp == window_last_q && window_last_q == CountW'(3));
      cover (from_stamp == window_last_q && window_last_q == CountW'(7));
      cover (stamp.tag > closing_tag);
      cover (glitch_q == 3 && stamp.glitch);
      cover (stamp_seen && since_stamp == {glitch_q, 1'b0});
      cover (stamp.overrun);
    end
  end

endmodule
