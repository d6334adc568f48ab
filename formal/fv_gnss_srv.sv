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

  // The covers space events closely, so that the modes past ACQUIRE fall within their depth.
`ifdef GNSS_REACH
  localparam int unsigned Gap = 8;
`else
  localparam int unsigned Gap = 128;
`endif
  localparam int unsigned GapW = 8;
  localparam int unsigned LeftW = 6;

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
      left_q <= latency(mac_req[grant_port].op) - 1'b1;
    end else if (respond) begin
      busy_q <= 1'b0;
    end else if (busy_q) begin
      left_q <= left_q - 1'b1;
    end
  end

  // events spaced as the pulse front end gives them
  // Closes are at least Gap ticks apart, and so are pulses. Each slot has at most one pulse or
  // outlier, which comes after the close of the slot before (in the same tick at the earliest).
  // LOS rises only at the close of an empty slot and falls only with a pulse. The settings that
  // start a change between routines (EN, HOLD_EN, GNSS_OK) and the learned-value writes come
  // at most every second tick, as APB writes do, and EN changes at most once in Gap ticks.
  // Slot numbers are only read by the order check, so only that task numbers them.
  logic [TickW-1:0] last_close_q;
  logic [GapW-1:0] since_close_q = '1;
  logic [GapW-1:0] since_pulse_q = '1;
  logic [GapW-1:0] since_en_q = '1;
  logic pulse_in_slot_q = 1'b0;
  logic checked_in_slot_q = 1'b0;
  logic los_q;
  logic [2:0] ctrl;
  logic [2:0] ctrl_q;
  logic write_q = 1'b0;
  logic write;

  assign ctrl  = {cfg_i.en, cfg_i.hold_en, cfg_i.gnss_ok};
  assign write = (started && ctrl != ctrl_q) || learn_wr_i.a_load || learn_wr_i.d_load;

  always_ff @(posedge clk_i) begin
    ctrl_q  <= ctrl;
    write_q <= write;
    los_q   <= los_i;
    if (since_close_q != '1) since_close_q <= since_close_q + 1'b1;
    if (since_pulse_q != '1) since_pulse_q <= since_pulse_q + 1'b1;
    if (close_valid_i) begin
      last_close_q  <= close_i.slot;
      since_close_q <= '0;
    end
    if (pulse_valid_i) since_pulse_q <= '0;
    if (since_en_q != '1) since_en_q <= since_en_q + 1'b1;
    if (started && cfg_i.en != ctrl_q[2]) since_en_q <= '0;
    pulse_in_slot_q <= (pulse_in_slot_q && !close_valid_i) || pulse_valid_i;
    checked_in_slot_q <= (checked_in_slot_q && !close_valid_i) || pulse_valid_i || outlier_i;
  end

  always_comb begin
    if (!started) assume (!rst_ni);
    if (started) assume (rst_ni);
    if (close_valid_i) begin
      assume (close_i.filled == pulse_in_slot_q);
      assume (since_close_q >= GapW'(Gap - 1));
    end
    if (pulse_valid_i) assume (since_pulse_q >= GapW'(Gap - 1));
`ifdef GNSS_ORDER
    if (close_valid_i) assume (close_i.slot == last_close_q + 1'b1);
    if (pulse_valid_i) begin
      assume (pulse_i.slot == (close_valid_i ? close_i.slot : last_close_q) + 1'b1);
    end
`endif
    if (pulse_valid_i || outlier_i) begin
      assume (close_valid_i || !checked_in_slot_q);
      assume (!(pulse_valid_i && outlier_i));
    end
    if (started && los_i && !los_q) assume (close_valid_i && !close_i.filled);
    if (started && !los_i && los_q) assume (pulse_valid_i);
    if (write_q) assume (!write);
    if (started && cfg_i.en != ctrl_q[2]) assume (since_en_q >= GapW'(Gap - 1));
  end

  // routine account at the ports
  logic grant_pulse;
  logic grant_close;
  logic pulse_owed_q = 1'b0;
  logic [TickW-1:0] pulse_slot_q;
  logic close_owed_q = 1'b0;
  logic [TickW-1:0] close_slot_q;
  logic pulse_since_update_q = 1'b0;
  logic pulse_first_q = 1'b0;
  logic loop_update;

  assign grant_pulse = mac_req_ready[MacPortPulse];
  assign grant_close = mac_req_ready[MacPortClose];
  assign loop_update = grant_pulse && mac_req[MacPortPulse].op inside {MOP_ACQ, MOP_TRACK};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pulse_owed_q  <= 1'b0;
      close_owed_q  <= 1'b0;
      pulse_since_update_q <= 1'b0;
      pulse_first_q <= 1'b0;
    end else begin
      // a close that finds a pulse waiting comes after it
      if (grant_pulse) begin
        pulse_first_q <= 1'b0;
      end else if (close_valid_i && pulse_owed_q) begin
        pulse_first_q <= 1'b1;
      end
      if (pulse_valid_i) begin
        pulse_owed_q <= 1'b1;
        pulse_slot_q <= pulse_i.slot;
      end else if (grant_pulse) begin
        pulse_owed_q <= 1'b0;
      end
      if (close_valid_i) begin
        close_owed_q <= 1'b1;
        close_slot_q <= close_i.slot;
      end else if (grant_close) begin
        close_owed_q <= 1'b0;
      end
      if (pulse_valid_i) begin
        pulse_since_update_q <= 1'b1;
      end else if (loop_update) begin
        pulse_since_update_q <= 1'b0;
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
      if (grant_pulse) assert (pulse_owed_q);
      if (grant_close && !close_owed_q) assert (mac_req[MacPortClose].op == MOP_LOAD);
      // one_update_per_slot
      if (loop_update) assert (pulse_since_update_q);
`ifdef GNSS_QUEUE
      // pulse_queue_no_overrun
      if (pulse_valid_i) assert (!pulse_owed_q || grant_pulse);
`endif
`ifdef GNSS_QUEUE
      // close_queue_no_overrun
      if (close_valid_i) assert (!close_owed_q || grant_close);
`endif
`ifdef GNSS_ORDER
      // pulse_before_close
      if (grant_close && close_owed_q && pulse_owed_q) begin
        assert ($signed(pulse_slot_q - close_slot_q) > 0);
      end
`endif
`ifdef GNSS_ORDER
      // close_before_later_pulse, and a pulse that came first goes first
      if (grant_pulse) assert (!close_owed_q || pulse_first_q);
      if (grant_close && close_owed_q) assert (!pulse_first_q);
`endif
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

  // reachability
  always_comb begin
    if (started && rst_ni) begin
      cover (grant_close && close_owed_q && pulse_owed_q);
      cover (grant_close && !close_owed_q);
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
