module fv_gnss_pps
  import kfl_tod_pkg::*;
  import kfl_gnss_pkg::*;
(
  input logic                    clk_i,
  input logic                    rst_ni,
  input logic                    gnss_pps_i,
  input kfl_gnss_pps_cfg_t       cfg_i,
  input logic [TodPhaseW-1:0]    frac_i,
  input logic [1:0]              advance_i,
  input logic                    step_i,
  input logic signed [7:0]       step_ticks_i,
  input logic                    qerr_wr_i,
  input kfl_gnss_qerr_t          qerr_i,
  input logic                    win_en_i,
  input logic                    jam_valid_i,
  input kfl_gnss_jam_t           jam_i
);

  localparam int unsigned TpsMin = 8;
  localparam int unsigned TpsMax = 64;
  localparam int unsigned PosW = 9;
  localparam int unsigned Frame = 3;

  typedef logic signed [PosW-1:0] pos_t;

  // reset first, TPS small
  // the proof starts from these initial values
  logic started = 1'b0;
  kfl_gnss_pps_cfg_t cfg_q;
  kfl_gnss_pps_cfg_t cfg_qq;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
    cfg_q   <= cfg_i;
    cfg_qq  <= cfg_q;
  end

  pos_t tps;
  pos_t half;
  pos_t tps_made;
  pos_t half_made;
  pos_t half_made_past;

  assign tps  = pos_t'(cfg_i.tps[PosW-2:0]);
  assign half = pos_t'(cfg_i.tps[PosW-2:1]);

  // a count is judged against the TPS that made it, the one of the tick before
  assign tps_made = pos_t'(cfg_q.tps[PosW-2:0]);
  assign half_made = pos_t'(cfg_q.tps[PosW-2:1]);
  assign half_made_past = pos_t'(cfg_qq.tps[PosW-2:1]);

  // TPS changes at any tick but one with a step, as kfl_tod requires
  always_comb begin
    if (!started) assume (!rst_ni);
    if (started) assume (rst_ni);
    assume (cfg_i.tps >= TpsMin && cfg_i.tps <= TpsMax);
    if (started && step_i) assume (cfg_i.tps == cfg_q.tps);
  end

  // time scale position
  // Each tick advances by 0 to 2 ticks, and a step tick adds a step of -TPS/2 to TPS/2 - 1
  // ticks on top, as kfl_tod moves. Seconds are never loaded here.
  logic [TickW-1:0] sec_q = '0;
  pos_t ticks_q = '0;
  pos_t move;
  pos_t next;

  assign move = pos_t'(advance_i) + (step_i ? pos_t'(step_ticks_i) : '0);
  assign next = ticks_q + move;

  // TPS stays above the count, because a TPS below it re-bases the last closed slot, as a
  // seconds load does
  always_comb begin
    assume (advance_i <= 2'd2);
    assume (tps > ticks_q);
    if (step_i) assume (pos_t'(step_ticks_i) >= -half && pos_t'(step_ticks_i) < half);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sec_q   <= '0;
      ticks_q <= '0;
    end else if (next >= tps) begin
      sec_q   <= sec_q + 1'b1;
      ticks_q <= next - tps;
    end else if (next < 0) begin
      sec_q   <= sec_q - 1'b1;
      ticks_q <= next + tps;
    end else begin
      ticks_q <= next;
    end
  end

  kfl_tod_stat_t tod_stat;

  always_comb begin
    tod_stat       = '0;
    tod_stat.sec   = sec_q;
    tod_stat.ticks = TickW'(ticks_q);
    tod_stat.frac  = frac_i;
  end

  // jams at least four ticks apart, as the servo gives them
  logic [1:0] since_jam = '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) since_jam <= '0;
    else if (jam_valid_i) since_jam <= 2'd3;
    else if (since_jam != '0) since_jam <= since_jam - 1'b1;
  end

  always_comb begin
    if (since_jam != '0) assume (!jam_valid_i);
  end

  logic            pulse_valid;
  kfl_gnss_pulse_t pulse;
  logic            close_valid;
  kfl_gnss_close_t close;
  kfl_gnss_pps_evt_t evt;
  kfl_gnss_pps_stat_t stat;

  kfl_gnss_pps #(
    .CFG       (KflGnssCfgDefault),
    .cfg_t     (kfl_gnss_pps_cfg_t),
    .qerr_t    (kfl_gnss_qerr_t),
    .pulse_t   (kfl_gnss_pulse_t),
    .close_t   (kfl_gnss_close_t),
    .jam_t     (kfl_gnss_jam_t),
    .evt_t     (kfl_gnss_pps_evt_t),
    .stat_t    (kfl_gnss_pps_stat_t),
    .tod_stat_t(kfl_tod_stat_t)
  ) dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .gnss_pps_i   (gnss_pps_i),
    .cfg_i        (cfg_i),
    .tod_stat_i   (tod_stat),
    .qerr_wr_i    (qerr_wr_i),
    .qerr_i       (qerr_i),
    .win_en_i     (win_en_i),
    .jam_valid_i  (jam_valid_i),
    .jam_i        (jam_i),
    .pulse_valid_o(pulse_valid),
    .pulse_o      (pulse),
    .close_valid_o(close_valid),
    .close_o      (close),
    .evt_o        (evt),
    .stat_o       (stat)
  );

  // slots of the model
  // Slot S ends where the position reaches TPS/2 in second S, so the last slot whose end has
  // been reached is the second itself in the upper half and the one before in the lower half.
  logic [TickW-1:0] last_q = '1;
  logic [TickW-1:0] reach;
  logic [TickW-1:0] reach_ahead;
  logic             close_due;
  logic [TickW-1:0] open_slot;

  assign reach       = ticks_q >= half_made ? sec_q : sec_q - 1'b1;
  assign reach_ahead = reach - last_q;
  assign close_due   = rst_ni && !reach_ahead[TickW-1] && reach_ahead != '0;
  assign open_slot   = (close_due ? reach : last_q) + 1'b1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) last_q <= '1;
    else if (close_due) last_q <= reach;
  end

  // Steps back are bounded to two seconds behind the last close. Without a bound, enough steps
  // back would wrap the 32-bit slot difference, which no time scale of this block can reach.
  always_comb begin
    if (started) assume ($signed(reach - last_q) >= -2);
  end

  // the unit answers three ticks after the position it acts on
  logic [Frame-1:0] due_q = '0;
  logic [TickW-1:0] due_slot_q[Frame];
  logic [TickW-1:0] open_q[Frame];

  always_ff @(posedge clk_i) begin
    due_q         <= {due_q[Frame-2:0], close_due};
    due_slot_q[0] <= reach;
    open_q[0]     <= open_slot;
    for (int k = 1; k < Frame; k++) begin
      due_slot_q[k] <= due_slot_q[k-1];
      open_q[k]     <= open_q[k-1];
    end
  end

  // pulses and closes seen at the outputs
  logic             closed_once = 1'b0;
  logic [TickW-1:0] close_last;
  logic             pulse_in_slot = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      closed_once   <= 1'b0;
      pulse_in_slot <= 1'b0;
    end else begin
      if (close_valid) begin
        closed_once <= 1'b1;
        close_last  <= close.slot;
      end
      pulse_in_slot <= (pulse_in_slot && !close_valid) || pulse_valid;
    end
  end

  // QERR account
  // A write reaches the checks two ticks late and a pulse leaves a tick after its check, so
  // writes are delayed by three ticks here. A pulse uses the writes before its own check.
  logic [Frame-1:0] wr_q = '0;
  kfl_gnss_qerr_t   wr_value_q[Frame];
  logic             avail_q = 1'b0;
  kfl_gnss_qerr_t   held_q;
  logic             consume;
  logic             fresh_past = 1'b0;

  assign consume = pulse_valid && pulse.qerr_use;

  always_ff @(posedge clk_i) begin
    wr_q          <= {wr_q[Frame-2:0], qerr_wr_i && rst_ni};
    wr_value_q[0] <= qerr_i;
    for (int k = 1; k < Frame; k++) wr_value_q[k] <= wr_value_q[k-1];
    fresh_past <= dut.fresh_q;
    if (!rst_ni) begin
      avail_q <= 1'b0;
    end else begin
      avail_q <= wr_q[Frame-1] || (avail_q && !consume);
      if (wr_q[Frame-1]) held_q <= wr_value_q[Frame-1];
    end
  end

  always_comb begin
    if (started && rst_ni) begin
      // a_close_at_slot_end
      assert (close_valid == due_q[Frame-1]);
      if (close_valid) assert (close.slot == due_slot_q[Frame-1]);
      // a_close_next
      if (close_valid && closed_once) assert (close.slot == close_last + 1'b1);
      // a_pulse_in_open_slot
      if (pulse_valid) assert (pulse.slot == open_q[Frame-1]);
      // a_one_pulse_per_slot
      if (pulse_valid) assert (!pulse_in_slot || close_valid);
      // a_qerr_use_matches
      if (consume) begin
        assert (avail_q && pulse.qerr == held_q.err && pulse.slot[QTagW-1:0] == held_q.tag);
      end
      // a_qerr_taken_by_match
      assert (avail_q == fresh_past);
    end
  end

  // lemmas for the induction, tying the model to the unit's state
  logic             settled = 1'b0;
  pos_t             ticks_past = '0;
  logic             step_past = 1'b0;
  logic [TickW-1:0] sec_past;
  logic [TickW-1:0] last_past[Frame];
  logic             filled_past = 1'b0;
  kfl_gnss_qerr_t   qerr_past;

  always_ff @(posedge clk_i) begin
    settled     <= started && rst_ni;
    ticks_past  <= ticks_q;
    step_past   <= step_i;
    sec_past    <= sec_q;
    last_past[0] <= last_q;
    for (int k = 1; k < Frame; k++) last_past[k] <= last_past[k-1];
    filled_past <= dut.filled_q;
    qerr_past   <= dut.qerr_q;
  end

  always_comb begin
    if (started && rst_ni) begin
      assert (ticks_q >= 0 && ticks_q < tps_made);
      assert ($signed(reach - last_q) <= 1);
      assert (dut.ticks_a_q == TickW'(ticks_past));
      assert (dut.sec_a_q == sec_past);
      assert (dut.sec_up_a_q == sec_past + 1'b1);
      assert (dut.sec_down_a_q == sec_past - 1'b1);
      assert (dut.close_q == due_q[1]);
      assert (wr_q[0] == dut.frame_a_q.qerr_wr && wr_q[1] == dut.frame_b_q.qerr_wr);
      if (wr_q[0]) assert (wr_value_q[0] == dut.frame_a_q.qerr);
      if (wr_q[1]) assert (wr_value_q[1] == dut.frame_b_q.qerr);
      if (dut.filled_q) assert (dut.seen_q);
      if (closed_once) assert (close_last == last_past[Frame-1]);
      if (closed_once && !close_valid) assert (close.slot == close_last);
    end
    if (settled && rst_ni) begin
      assert (dut.tps_q == cfg_q.tps && dut.half_q == cfg_q.tps >> 1);
      assert (dut.quarter_q == cfg_q.tps >> 2 && dut.late_q == cfg_q.tps - (cfg_q.tps >> 2));
      assert (dut.upper_a_q == (ticks_past >= half_made_past));
      assert (dut.steady_a_q);
      assert (dut.closed_q == last_past[0] && dut.open_q == last_past[0] + 1'b1);
      assert (pulse_in_slot == filled_past);
      if (avail_q) assert (held_q == qerr_past);
      // a_tps_change_no_rebase
      if (cfg_q.tps != cfg_qq.tps && sec_q == sec_past && ticks_q >= ticks_past) assert (dut.steady);
    end
  end

  // reachability
  logic model_closed_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (close_due) model_closed_q <= 1'b1;
  end

  always_comb begin
    if (started && rst_ni) begin
      cover (close_due && model_closed_q && step_past && ticks_past < half && ticks_q >= half);
      cover (close_due && model_closed_q && step_past && ticks_q < half);
      cover (model_closed_q && step_past && ticks_past >= half && ticks_q < half
          && reach == last_q - 1'b1);
      cover (model_closed_q && step_past && sec_q == sec_past - 1'b1);
      cover (close_valid && closed_once && pulse_valid);
      cover (consume && closed_once);
      cover (pulse_valid && !pulse.qerr_use && avail_q);
      cover (evt.double_pulse);
      cover (evt.qerr_overwrite);
      cover (model_closed_q && cfg_q.tps > cfg_qq.tps && ticks_q < half_made
          && TickW'(ticks_past) >= cfg_qq.tps - (cfg_qq.tps >> 2));
      cover (close_due && cfg_q.tps < cfg_qq.tps && ticks_past < half_made_past);
    end
  end

endmodule
