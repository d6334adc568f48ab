module fv_dd_cdc
  import kfl_dd_pkg::*;
(
  input logic         gclk,
  input logic         src_tick_i,
  input logic         dst_tick_i,
  input logic         src_rst_ni,
  input logic         dst_rst_ni,
  input logic         src_valid_i,
  input kfl_dd_hset_t src_data_i
);

  // clocks
  // The script turns the flops that gclk clocks into flops of the global formal clock, which
  // move at every step. Each design clock toggles in a step whose tick input is 1, so a
  // rising edge ends each step in which the clock is low and its tick is 1, and samples the
  // values of that step.
  logic src_clk = 1'b0;
  logic dst_clk = 1'b0;
  logic src_edge;
  logic dst_edge;

  always @(posedge gclk) begin
    src_clk <= src_clk ^ src_tick_i;
    dst_clk <= dst_clk ^ dst_tick_i;
  end

  assign src_edge = !src_clk && src_tick_i;
  assign dst_edge = !dst_clk && dst_tick_i;

  // resets
  logic src_rst_n;
  logic dst_rst_n;

  kfl_rst_sync u_src_rst (
    .clk_i (src_clk),
    .rst_ni(src_rst_ni),
    .rst_no(src_rst_n)
  );

  kfl_rst_sync u_dst_rst (
    .clk_i (dst_clk),
    .rst_ni(dst_rst_ni),
    .rst_no(dst_rst_n)
  );

  // the settings crossing, with the helper-domain control as its destination
  localparam int unsigned NumCh = KflDdCfgDefault.NumCh;

  logic             src_ready;
  logic             dst_valid;
  kfl_dd_hset_t     dst_data;
  kfl_dd_hset_t     set;
  logic [NumCh-1:0] run;
  logic [TagW-1:0]  count;
  logic             up;

  kfl_dd_cdc #(
    .data_t(kfl_dd_hset_t)
  ) dut (
    .src_clk_i  (src_clk),
    .src_rst_ni (src_rst_n),
    .src_valid_i(src_valid_i),
    .src_ready_o(src_ready),
    .src_data_i (src_data_i),
    .dst_clk_i  (dst_clk),
    .dst_rst_ni (dst_rst_n),
    .dst_valid_o(dst_valid),
    .dst_data_o (dst_data)
  );

  kfl_dd_hctl #(
    .CFG   (KflDdCfgDefault),
    .hset_t(kfl_dd_hset_t)
  ) u_hctl (
    .clk_i      (dst_clk),
    .rst_ni     (dst_rst_n),
    .set_valid_i(dst_valid),
    .set_i      (dst_data),
    .set_o      (set),
    .run_o      (run),
    .count_o    (count),
    .up_o       (up)
  );

  // reset inputs
  // Both are low at the start, and each stays low for three edges of the other clock.
  logic started = 1'b0;
  logic src_pin_q = 1'b0;
  logic dst_pin_q = 1'b0;
  logic [1:0] src_low_edges = '0;
  logic [1:0] dst_low_edges = '0;

  always @(posedge gclk) begin
    started   <= 1'b1;
    src_pin_q <= src_rst_ni;
    dst_pin_q <= dst_rst_ni;
    if (src_rst_ni) src_low_edges <= '0;
    else if (dst_edge && src_low_edges != 2'd3) src_low_edges <= src_low_edges + 1'b1;
    if (dst_rst_ni) dst_low_edges <= '0;
    else if (src_edge && dst_low_edges != 2'd3) dst_low_edges <= dst_low_edges + 1'b1;
  end

  always_comb begin
    if (!started) assume (!src_rst_ni && !dst_rst_ni);
    if (!src_pin_q && src_low_edges != 2'd3) assume (!src_rst_ni);
    if (!dst_pin_q && dst_low_edges != 2'd3) assume (!dst_rst_ni);
  end

  // design signals read by the checks
  logic         src_req;
  logic         src_ack;
  logic         src_accept;
  logic         dst_req;
  logic         dst_ack;
  logic         dst_capture;
  kfl_dd_hset_t src_held;
  logic         received;

  assign src_req     = dut.src_req_q;
  assign src_ack     = dut.src_ack;
  assign src_accept  = dut.src_accept;
  assign dst_req     = dut.dst_req;
  assign dst_ack     = dut.dst_ack_q;
  assign dst_capture = dut.dst_capture;
  assign src_held    = dut.src_data_q;
  assign received    = u_hctl.received_q;

  // sampled history
  // Each count is the number of consecutive sampling edges, up to the length of its
  // repetition, at which the antecedent held, and is cleared by the disable condition.
  kfl_dd_hset_t held_1;
  kfl_dd_hset_t held_2;
  kfl_dd_hset_t set_1;
  kfl_dd_hset_t delivered_1;
  logic         valid_1 = 1'b0;
  logic         loaded_1 = 1'b0;
  logic [1:0]   served_run = '0;
  logic [1:0]   released_run = '0;
  logic [1:0]   ack_high_run = '0;
  logic [1:0]   ack_low_run = '0;
  logic         ack_seen_run = 1'b0;

  function automatic logic [1:0] run_step(logic [1:0] run, logic hit, logic [1:0] length);
    return !hit ? 2'd0 : (run == length) ? run : run + 1'b1;
  endfunction

  always @(posedge gclk) begin
    if (dst_edge) begin
      held_1      <= src_held;
      held_2      <= held_1;
      set_1       <= set;
      valid_1     <= dst_valid;
      delivered_1 <= dst_data;
    end

    if (!dst_rst_n) loaded_1 <= 1'b0;
    else if (dst_edge) loaded_1 <= dst_valid;

    if (!dst_rst_n || !src_rst_n) served_run <= '0;
    else if (dst_edge) served_run <= run_step(served_run, src_req && !dst_ack, 2'd3);

    if (!dst_rst_n) released_run <= '0;
    else if (dst_edge) released_run <= run_step(released_run, !src_req, 2'd3);

    if (!src_rst_n) begin
      ack_high_run <= '0;
      ack_low_run  <= '0;
      ack_seen_run <= 1'b0;
    end else if (src_edge) begin
      ack_high_run <= run_step(ack_high_run, dst_ack, 2'd2);
      ack_low_run  <= run_step(ack_low_run, !dst_ack, 2'd2);
      ack_seen_run <= src_ack;
    end
  end

  // transfer numbers, kept as in the design's own order check
  logic [1:0] sent = '0;
  logic       open = 1'b0;
  logic       cut = 1'b0;
  logic       after_cut = 1'b0;
  logic [1:0] got = '0;
  logic       got_any = 1'b0;
  logic       dst_reset = 1'b0;

  always @(posedge gclk) begin
    if (!src_rst_n) begin
      cut <= cut || open;
    end else if (src_edge) begin
      open <= src_accept || (open && !(src_req && src_ack));
      if (src_accept) begin
        sent      <= sent + 1'b1;
        after_cut <= cut;
        cut       <= 1'b0;
      end
    end

    if (!dst_rst_n) begin
      dst_reset <= 1'b1;
    end else if (dst_edge && dst_capture) begin
      got       <= sent;
      got_any   <= 1'b1;
      dst_reset <= 1'b0;
    end
  end

  // properties, each checked at the sampling edge of its clock
  always_comb begin
    if (src_edge && src_rst_n) begin
      // a_accept_dst_idle
      if (src_accept) assert (!dst_req && !dst_ack);
      // a_ack_high_seen
      if (ack_high_run == 2'd2) assert (src_ack);
      // a_ack_low_seen
      if (ack_low_run == 2'd2) assert (!src_ack);
      // a_req_released
      if (ack_seen_run) assert (!src_req);
    end

    if (dst_edge && dst_rst_n) begin
      // a_capture_stable
      if (dst_capture) assert (src_held == held_1 && src_held == held_2);
      // a_request_served
      if (src_rst_n && served_run == 2'd3) assert (dst_valid);
      // a_ack_released
      if (released_run == 2'd3) assert (!dst_req && !dst_ack);
      // a_capture_in_order
      if (dst_capture && got_any && !after_cut) begin
        assert (sent == got + 1'b1 || (dst_reset && sent == got));
      end
      // a_set_loaded
      if (loaded_1) assert (set == delivered_1 && received);
      // a_set_only_on_valid
      if (!valid_1) assert (set == set_1);
      // a_run_after_bundle
      if (run != '0) assert (received && set.run);
    end
  end

  // reachability
  logic src_reset_seen = 1'b0;
  logic dst_reset_seen = 1'b0;

  always @(posedge gclk) begin
    if (started && !src_rst_n && open) src_reset_seen <= 1'b1;
    if (started && got_any && !dst_rst_n) dst_reset_seen <= 1'b1;
  end

  always_comb begin
    if (dst_edge && dst_rst_n && dst_capture && got_any) begin
      cover (sent == got + 1'b1 && !dst_reset && !after_cut);
      cover (sent == got && dst_reset);
      cover (sent == got + 1'b1 && dst_reset);
      cover (after_cut && sent == got + 2'd2);
      cover (after_cut && sent == got + 1'b1);
    end
    if (dst_edge && dst_rst_n && src_rst_n) cover (served_run == 2'd3);
    if (src_edge && src_rst_n) cover (src_accept && src_reset_seen);
    if (src_edge && src_rst_n) cover (src_accept && dst_reset_seen);
    if (dst_edge && dst_rst_n) cover (run != '0 && dst_reset_seen);
  end

endmodule
