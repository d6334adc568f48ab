module fv_gnss_srv
  import kfl_gnss_pkg::*;
(
  input logic                 clk_i,
  input logic                 rst_ni,
  input kfl_gnss_srv_cfg_t    cfg_i,
  input logic                 pulse_valid_i,
  input kfl_gnss_pulse_t      pulse_i,
  input logic                 close_valid_i,
  input kfl_gnss_close_t      close_i,
  input logic                 outlier_i,
  input logic                 los_i,
  input kfl_gnss_learn_wr_t   learn_wr_i,
  input logic                 rsp_early_i,
  input kfl_gnss_mac_rsp_t    mac_rsp_i
);

  // A slot lasts at least TPS/2 ticks, and the formal TPS is 256. The covers use a TPS of 16,
  // so that the modes past ACQUIRE fall within their depth. The front end gives pulses at
  // least two ticks apart.
`ifdef GNSS_REACH
  localparam int unsigned CloseGap = 8;
`else
  localparam int unsigned CloseGap = 128;
`endif
  localparam int unsigned PulseGap = 2;
  localparam int unsigned SinceW = 8;
  localparam int unsigned LeftW = 6;
  localparam int unsigned CountW = $clog2(MaxChanges + 1);

  // routine states of the unit
  localparam logic [1:0] JobIdle = 2'd0;
  localparam logic [1:0] JobRun = 2'd1;
  localparam logic [1:0] JobApply = 2'd2;

  // longest routines, grant to response, and of a pulse routine with the close after it
  localparam int unsigned PulseMax = 45;
  localparam int unsigned CloseMax = 33;
  localparam int unsigned UnlockedCloseMax = 8;
  localparam int unsigned PairMax = 37 + 2 + 33;
  localparam int unsigned UnlockedPairMax = 45 + 2 + 8;

  // ticks from a pulse's event to its grant while only a LOAD and changes hold it
  localparam int unsigned LoadHold = 4 + 2 + MaxChanges;
  localparam int unsigned ChangeHold = 1 + MaxChanges;

  // latency of each mac routine, grant to response, from the mac's table
  function automatic logic [LeftW-1:0] latency(kfl_gnss_mop_e op);
    case (op)
      MOP_LOAD:    return LeftW'(4);
      MOP_MEAS:    return LeftW'(28);
      MOP_ACQ:     return LeftW'(45);
      MOP_TRACK:   return LeftW'(37);
      MOP_ADVANCE: return LeftW'(8);
      MOP_LEARN:   return LeftW'(12);
      MOP_WINDOW:  return LeftW'(33);
      default:     return LeftW'(13);
    endcase
  endfunction

  function automatic logic [SinceW-1:0] since_up(logic [SinceW-1:0] since);
    return (since == '1) ? since : since + 1'b1;
  endfunction

  logic                 win_en;
  logic                 jam_valid;
  kfl_gnss_jam_t        jam;
  logic [YW-1:0]        freq_word;
  logic                 freq_load;
  logic                 inc_load;
  logic [YW-1:0]        inc_word;
  logic                 slew_load;
  logic [YW-1:0]        slew_word;
  logic [NumMacReq-1:0] mac_req_valid;
  logic [NumMacReq-1:0] mac_req_ready;
  kfl_gnss_mac_req_t    mac_req[NumMacReq];
  logic [NumMacReq-1:0] mac_rsp_valid;
  kfl_gnss_srv_evt_t    evt;
  kfl_gnss_srv_stat_t   stat;

  kfl_gnss_srv #(
    .CFG       (KflGnssCfgDefault),
    .cfg_t     (kfl_gnss_srv_cfg_t),
    .pulse_t   (kfl_gnss_pulse_t),
    .close_t   (kfl_gnss_close_t),
    .jam_t     (kfl_gnss_jam_t),
    .learn_wr_t(kfl_gnss_learn_wr_t),
    .evt_t     (kfl_gnss_srv_evt_t),
    .stat_t    (kfl_gnss_srv_stat_t),
    .mac_req_t (kfl_gnss_mac_req_t),
    .mac_rsp_t (kfl_gnss_mac_rsp_t)
  ) dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg_i          (cfg_i),
    .pulse_valid_i  (pulse_valid_i),
    .pulse_i        (pulse_i),
    .close_valid_i  (close_valid_i),
    .close_i        (close_i),
    .outlier_i      (outlier_i),
    .los_i          (los_i),
    .learn_wr_i     (learn_wr_i),
    .win_en_o       (win_en),
    .jam_valid_o    (jam_valid),
    .jam_o          (jam),
    .freq_word_o    (freq_word),
    .freq_load_o    (freq_load),
    .inc_load_o     (inc_load),
    .inc_word_o     (inc_word),
    .slew_load_o    (slew_load),
    .slew_word_o    (slew_word),
    .mac_req_valid_o(mac_req_valid),
    .mac_req_ready_i(mac_req_ready),
    .mac_req_o      (mac_req),
    .mac_rsp_valid_i(mac_rsp_valid),
    .mac_rsp_i      (mac_rsp_i),
    .evt_o          (evt),
    .stat_o         (stat)
  );

  // mac handshake
  // The lowest valid port is granted while the model is idle, as kfl_arb does. The response
  // comes in any tick after the grant up to the routine's latency, and the model is idle again
  // in the response tick. Response fields are free.
  // the proof starts from these initial values
  logic started = 1'b0;
  logic busy_q = 1'b0;
  logic [LeftW-1:0] left_q;
  logic port_q;
  kfl_gnss_mop_e op_q;
  logic mac_idle;
  logic respond;
  logic grant;
  logic grant_port;

  assign respond = busy_q && (left_q == '0 || rsp_early_i);
  assign mac_idle = !busy_q || respond;
  assign grant = mac_idle && mac_req_valid != '0;
  assign grant_port = !mac_req_valid[MacPortClose];

  always_comb begin
    mac_req_ready = '0;
    if (grant) mac_req_ready[grant_port] = 1'b1;
    mac_rsp_valid = '0;
    if (respond) mac_rsp_valid[port_q] = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (grant) begin
      busy_q <= 1'b1;
      port_q <= grant_port;
      op_q   <= mac_req[grant_port].op;
      left_q <= latency(mac_req[grant_port].op) - 1'b1;
    end else if (respond) begin
      busy_q <= 1'b0;
    end else if (busy_q) begin
      left_q <= left_q - 1'b1;
    end
  end

  // events as the pulse front end gives them
  // Closes are at least CloseGap ticks apart and pulses at least PulseGap. Each slot has at
  // most one pulse or outlier, which comes after the close of the slot before (in the same tick
  // at the earliest), so a close always falls between the pulses of two neighbouring slots.
  // LOS rises only at the close of an empty slot and falls only with a pulse. Settings and
  // learned-value writes are free in every tick.
  logic [TickW-1:0] last_close_q;
  logic [SinceW-1:0] since_close_q = '1;
  logic [SinceW-1:0] since_pulse_q = '1;
  logic pulse_in_slot_q = 1'b0;
  logic checked_in_slot_q = 1'b0;
  logic los_q;

  always_ff @(posedge clk_i) begin
    los_q <= los_i;
    since_close_q <= since_up(since_close_q);
    since_pulse_q <= since_up(since_pulse_q);
    if (close_valid_i) begin
      last_close_q  <= close_i.slot;
      since_close_q <= SinceW'(1);
    end
    if (pulse_valid_i) since_pulse_q <= SinceW'(1);
    pulse_in_slot_q <= (pulse_in_slot_q && !close_valid_i) || pulse_valid_i;
    checked_in_slot_q <= (checked_in_slot_q && !close_valid_i) || pulse_valid_i || outlier_i;
  end

  always_comb begin
    if (!started) assume (!rst_ni);
    if (started) assume (rst_ni);
    if (close_valid_i) begin
      assume (close_i.filled == pulse_in_slot_q);
      assume (since_close_q >= SinceW'(CloseGap));
      assume (close_i.slot == last_close_q + 1'b1);
    end
    if (pulse_valid_i) begin
      assume (since_pulse_q >= SinceW'(PulseGap));
      assume (pulse_i.slot == (close_valid_i ? close_i.slot : last_close_q) + 1'b1);
    end
    if (pulse_valid_i || outlier_i) begin
      assume (close_valid_i || !checked_in_slot_q);
      assume (!(pulse_valid_i && outlier_i));
    end
    if (started && los_i && !los_q) assume (close_valid_i && !close_i.filled);
    if (started && !los_i && los_q) assume (pulse_valid_i);
  end

  // routine account at the ports
  // The pulse queue holds the head and the tail in event order. A close marks the pulses that
  // wait after the grant of its tick as first, and a pulse of its tick comes after it.
  logic grant_pulse;
  logic grant_close;
  logic grant_load;
  logic head_owed_q = 1'b0;
  logic tail_owed_q = 1'b0;
  logic head_first_q = 1'b0;
  logic tail_first_q = 1'b0;
  logic [TickW-1:0] head_slot_q;
  logic [TickW-1:0] tail_slot_q;
  logic signed [TeW-1:0] head_te_q;
  logic signed [TeW-1:0] tail_te_q;
  logic [SinceW-1:0] head_age_q;
  logic [SinceW-1:0] tail_age_q;
  logic close_owed_q = 1'b0;
  logic [TickW-1:0] close_slot_q;
  logic pulse_since_update_q = 1'b0;
  logic loop_update;
  logic job_load_q;
  logic [SinceW-1:0] job_age_q;
  logic [TickW-1:0] job_slot_q;

  assign grant_pulse = mac_req_ready[MacPortPulse];
  assign grant_close = mac_req_ready[MacPortClose];
  assign grant_load = grant_close && !close_owed_q;
  assign loop_update = grant_pulse && mac_req[MacPortPulse].op inside {MOP_ACQ, MOP_TRACK};

  always_ff @(posedge clk_i) begin
    job_age_q <= since_up(job_age_q);
    if (grant_pulse) job_age_q <= since_up(head_age_q);
    if (grant_close) job_age_q <= since_up(since_close_q);
    if (grant) job_load_q <= grant_load;
    if (grant_pulse) job_slot_q <= head_slot_q;
  end

  always_ff @(posedge clk_i) begin
    logic head_owed;
    logic tail_owed;
    logic head_first;
    logic tail_first;
    logic [TickW-1:0] head_slot;
    logic signed [TeW-1:0] head_te;
    logic [SinceW-1:0] head_age;

    // grant
    head_owed  = grant_pulse ? tail_owed_q : head_owed_q;
    head_first = grant_pulse ? tail_first_q : head_first_q;
    head_slot  = grant_pulse ? tail_slot_q : head_slot_q;
    head_te    = grant_pulse ? tail_te_q : head_te_q;
    head_age   = grant_pulse ? tail_age_q : head_age_q;
    tail_owed  = tail_owed_q && !grant_pulse;
    tail_first = tail_first_q;

    // close
    if (close_valid_i) begin
      head_first = head_first || head_owed;
      tail_first = tail_first || tail_owed;
    end

    // pulse, dropped when both entries are full
    head_age_q <= since_up(head_age);
    tail_age_q <= since_up(tail_age_q);
    head_slot_q <= head_slot;
    head_te_q <= head_te;
    if (pulse_valid_i && !head_owed) begin
      head_owed    = 1'b1;
      head_first   = 1'b0;
      head_slot_q <= pulse_i.slot;
      head_te_q   <= pulse_i.te;
      head_age_q  <= SinceW'(1);
    end else if (pulse_valid_i && !tail_owed) begin
      tail_owed    = 1'b1;
      tail_first   = 1'b0;
      tail_slot_q <= pulse_i.slot;
      tail_te_q   <= pulse_i.te;
      tail_age_q  <= SinceW'(1);
    end

    if (!rst_ni) begin
      head_owed_q  <= 1'b0;
      tail_owed_q  <= 1'b0;
      head_first_q <= 1'b0;
      tail_first_q <= 1'b0;
      close_owed_q <= 1'b0;
      pulse_since_update_q <= 1'b0;
    end else begin
      head_owed_q  <= head_owed;
      tail_owed_q  <= tail_owed;
      head_first_q <= head_first && head_owed;
      tail_first_q <= tail_first && tail_owed;
      if (close_valid_i) begin
        close_owed_q <= 1'b1;
        close_slot_q <= close_i.slot;
      end else if (grant_close) begin
        close_owed_q <= 1'b0;
      end
      if (pulse_valid_i) begin
        pulse_since_update_q <= 1'b1;
      end else if (loop_update) begin
        pulse_since_update_q <= tail_owed_q;
      end
    end
  end

  // routine boundaries: the response and the tick after it end a routine
  logic in_routine;
  logic rsp_q = 1'b0;
  logic rsp_qq = 1'b0;
  logic between_q = 1'b0;
  logic apply_q = 1'b0;
  kfl_gnss_mode_e mode_q;
  logic hold_rule_q = 1'b0;

  assign in_routine = busy_q || grant;

  always_ff @(posedge clk_i) begin
    rsp_q       <= mac_rsp_valid != '0;
    rsp_qq      <= rsp_q;
    between_q   <= !in_routine && !rsp_q;
    apply_q     <= rsp_q;
    mode_q      <= stat.mode;
    hold_rule_q <= stat.mode == GM_TRACK && stat.locked && cfg_i.hold_en
        && (los_i || !cfg_i.gnss_ok);
  end

  always_comb begin
    if (started && rst_ni) begin
      // routine_per_event
      if (grant_pulse) assert (head_owed_q);
      if (grant_load) assert (mac_req[MacPortClose].op == MOP_LOAD);
      // pulse_queue_in_order, seen as the te of the oldest waiting pulse in its routine
      if (grant_pulse) assert (mac_req[MacPortPulse].te == head_te_q);
      // no_load_ahead_of_event
      if (grant_load) assert (!head_owed_q);
      // one_update_per_slot
      if (loop_update) assert (pulse_since_update_q);
      // pulse_queue_no_overrun
      if (pulse_valid_i) assert (!tail_owed_q || grant_pulse);
      // close_queue_no_overrun
      if (close_valid_i) assert (!close_owed_q || grant_close);
      // pulse_before_close
      if (grant_close && close_owed_q && head_owed_q) begin
        assert ($signed(head_slot_q - close_slot_q) > 0);
      end
      // close_before_later_pulse, and a pulse that came first goes first
      if (grant_pulse) assert (!close_owed_q || head_first_q);
      if (grant_close && close_owed_q) assert (!head_first_q);
      // pulse_first_same_slot
      if (grant_pulse && close_owed_q) assert (head_slot_q == close_slot_q);
      // pulse_granted_in_time
      if (head_owed_q && head_age_q >= SinceW'(GrantBound)) assert (grant_pulse);
      // close_granted_in_time
      if (close_owed_q && since_close_q >= SinceW'(GrantBound)) assert (grant_close);
      // event_loaded_in_time
      if (freq_load && !job_load_q) assert (job_age_q <= SinceW'(LoadBound));
      // loads_at_routine_end
      assert (freq_load == rsp_qq);
      // loads_together
      if (jam_valid) assert (freq_load);
      // mode_between_routines
      if (stat.mode != mode_q) assert (between_q || apply_q);
      // holdover_entry
      if (stat.mode == GM_HOLDOVER && mode_q != GM_HOLDOVER) begin
        assert (mode_q == GM_TRACK && hold_rule_q && between_q);
      end
    end
  end

  // lemmas for the induction
  // Each waiting event has a bound on the ticks left to its grant: the rest of the running
  // routine, the changes that may still be made while events wait, and the routines of the
  // events ahead of it. A close routine can only be a WINDOW while the loop is locked or a TRACK
  // routine can lock it first, and a pulse routine can only be an ACQ in ACQUIRE, which no
  // WINDOW follows. A routine of an earlier slot ends within its grant bound and latency, so it
  // has ended when the next close comes. A pulse of the open slot waits for a LOAD and changes
  // only, or ends before the next close, so the next slot's pulse finds it close to its grant.
  logic job_on;
  logic pair_small;
  int unsigned to_idle;
  int unsigned close_ahead_max;
  int unsigned head_left;
  int unsigned tail_left;
  int unsigned close_left;
  logic [CountW-1:0] changes;

  assign job_on  = busy_q || rsp_q;
  assign changes = dut.change_count_q;
  assign pair_small = stat.mode inside {GM_OFF, GM_ACQUIRE} && (!job_on || job_load_q);

  always_comb begin
    to_idle = busy_q ? int'(left_q) + 2 : (rsp_q ? 1 : 0);
    close_ahead_max = (dut.locked_q || (job_on && op_q == MOP_TRACK)) ? CloseMax : UnlockedCloseMax;
    head_left = to_idle + MaxChanges - int'(changes);
    if (close_owed_q && !head_first_q) head_left += close_ahead_max + 2;
    tail_left = to_idle + MaxChanges - int'(changes) + (pair_small ? UnlockedPairMax : PairMax) + 2;
    close_left = to_idle + MaxChanges - int'(changes);
    if (head_first_q) close_left += PulseMax + 2;
  end

  always_comb begin
    if (started && rst_ni) begin
      // routine state and the mac model
      assert (dut.job_q inside {JobIdle, JobRun, JobApply});
      assert (busy_q == (dut.job_q == JobRun));
      assert (rsp_q == (dut.job_q == JobApply));
      if (busy_q) assert (left_q < latency(op_q));
      if (job_on) begin
        assert (port_q == dut.job_pulse_q && op_q == dut.job_op_q);
        if (job_load_q) assert (!port_q && op_q == MOP_LOAD);
        if (job_load_q) assert (stat.mode inside {GM_OFF, GM_ACQUIRE});
        if (port_q) assert (op_q inside {MOP_MEAS, MOP_ACQ, MOP_TRACK});
        else assert (!(op_q inside {MOP_MEAS, MOP_ACQ, MOP_TRACK}));
        if (op_q == MOP_ACQ) assert (stat.mode == GM_ACQUIRE);
        if (op_q inside {MOP_TRACK, MOP_LEARN, MOP_WINDOW}) assert (stat.mode == GM_TRACK);
        if (op_q == MOP_HOLD) assert (stat.mode == GM_HOLDOVER);
      end
      if (stat.mode == GM_HOLDOVER) assert (dut.locked_q);
      if (dut.load_pend_q) assert (stat.mode inside {GM_OFF, GM_ACQUIRE} && !job_on);
      if (dut.locked_q) assert (stat.mode inside {GM_TRACK, GM_HOLDOVER});

      // queues and slots
      assert (head_owed_q == dut.pulse_pend_q);
      assert (tail_owed_q == dut.pulse_tail_pend_q);
      assert (close_owed_q == dut.close_pend_q);
      assert (head_first_q == dut.pulse_older_q);
      assert (tail_first_q == dut.pulse_tail_older_q);
      if (head_owed_q) assert (head_te_q == dut.pulse_q.te && pulse_since_update_q);
      if (tail_owed_q) assert (tail_te_q == dut.pulse_tail_q.te);
      if (close_owed_q) assert (close_slot_q == last_close_q);
      if (head_first_q) begin
        assert (head_owed_q && close_owed_q && head_slot_q == last_close_q);
        assert (head_age_q > since_close_q);
      end
      if (head_owed_q && !head_first_q) begin
        assert (head_slot_q == last_close_q + 1'b1 && head_age_q <= since_close_q);
        assert (checked_in_slot_q && pulse_in_slot_q);
      end
      if (tail_owed_q) begin
        assert (head_first_q && !tail_first_q && tail_slot_q == last_close_q + 1'b1);
        assert (tail_age_q <= since_close_q && head_age_q >= tail_age_q + SinceW'(PulseGap));
        assert (checked_in_slot_q && pulse_in_slot_q);
      end

      // changes_ahead_capped
      assert (changes <= CountW'(MaxChanges));

      // routines of earlier events
      if (job_on && !job_load_q) begin
        assert (int'(job_age_q) + to_idle <= GrantBound + int'(latency(op_q)) + 2);
        if (!port_q) assert (job_age_q == since_close_q);
        if (port_q) begin
          assert (job_slot_q == last_close_q || job_slot_q == last_close_q + 1'b1);
          if (job_slot_q == last_close_q) begin
            assert (close_owed_q && job_age_q >= since_close_q);
          end else begin
            assert (checked_in_slot_q && pulse_in_slot_q);
            assert (!head_owed_q || head_first_q);
          end
        end
      end
      if (job_on && job_load_q && head_owed_q) begin
        assert (int'(head_age_q) + to_idle <= int'(latency(MOP_LOAD)) + 2);
      end

      // ticks left to each grant
      if (head_owed_q) assert (int'(head_age_q) + head_left <= GrantBound);
      if (tail_owed_q) assert (int'(tail_age_q) + tail_left <= GrantBound);
      if (close_owed_q) assert (int'(since_close_q) + close_left <= GrantBound);
      if (head_owed_q) begin
        assert (int'(head_age_q) + head_left <= ChangeHold
            || (pair_small && int'(head_age_q) + head_left <= LoadHold)
            || (!head_first_q && int'(since_close_q) + head_left < CloseGap));
      end
    end
  end

  // reachability
  always_comb begin
    if (started && rst_ni) begin
      cover (grant_close && close_owed_q && head_owed_q);
      cover (grant_pulse && close_owed_q);
      cover (pulse_valid_i && head_owed_q && !grant_pulse);
      cover (grant_pulse && tail_owed_q && close_owed_q);
      cover (grant_load);
      cover (grant_pulse && dut.load_pend_q);
      cover (grant && dut.changes_capped
          && (dut.go_off || dut.go_on || dut.go_learn_wr || dut.go_jump || dut.go_hold));
      cover (grant_pulse && mac_req[MacPortPulse].op == MOP_ACQ);
      cover (stat.mode == GM_TRACK && mode_q == GM_ACQUIRE);
      cover (jam_valid);
      cover (stat.mode == GM_HOLDOVER && mode_q == GM_TRACK);
      cover (stat.mode == GM_TRACK && mode_q == GM_HOLDOVER);
      cover (stat.mode == GM_ACQUIRE && mode_q == GM_TRACK);
      cover (grant_close && mac_req[MacPortClose].op == MOP_HOLD);
    end
  end

endmodule
