module fv_dd_srv
  import kfl_dd_pkg::*;
(
  input logic               clk_i,
  input logic               rst_ni,
  input kfl_dd_srv_cfg_t    cfg_i,
  input logic [NumLoop-1:0] bias_load_i,
  input logic               h_upd_valid_i,
  input kfl_dd_upd_t        h_upd_i,
  input logic               m_upd_valid_i,
  input kfl_dd_upd_t        m_upd_i,
  input kfl_dd_loss_t       loss_i,
  input logic [NumLoop-1:0] mac_req_ready_i,
  input logic [NumLoop-1:0] mac_rsp_valid_i,
  input kfl_dd_mac_rsp_t    mac_rsp_i
);

  logic               h_upd_ready;
  logic               m_upd_ready;
  logic [NumLoop-1:0] mac_req_valid;
  kfl_dd_mac_req_t    mac_req[NumLoop];
  logic [PhaseW-2:0]  sp_m;
  kfl_dd_srv_stat_t   stat;
  kfl_dd_srv_evt_t    evt;
  logic [DacW-1:0]    dac_h_word;
  logic               dac_h_load;
  logic [DacW-1:0]    dac_m_word;
  logic               dac_m_load;

  kfl_dd_srv #(
    .CFG   (KflDdCfgDefault),
    .cfg_t (kfl_dd_srv_cfg_t),
    .upd_t (kfl_dd_upd_t),
    .loss_t(kfl_dd_loss_t),
    .req_t (kfl_dd_mac_req_t),
    .rsp_t (kfl_dd_mac_rsp_t),
    .stat_t(kfl_dd_srv_stat_t),
    .evt_t (kfl_dd_srv_evt_t)
  ) dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg_i          (cfg_i),
    .bias_load_i    (bias_load_i),
    .h_upd_valid_i  (h_upd_valid_i),
    .h_upd_ready_o  (h_upd_ready),
    .h_upd_i        (h_upd_i),
    .m_upd_valid_i  (m_upd_valid_i),
    .m_upd_ready_o  (m_upd_ready),
    .m_upd_i        (m_upd_i),
    .loss_i         (loss_i),
    .mac_req_valid_o(mac_req_valid),
    .mac_req_ready_i(mac_req_ready_i),
    .mac_req_o      (mac_req),
    .mac_rsp_valid_i(mac_rsp_valid_i),
    .mac_rsp_i      (mac_rsp_i),
    .sp_m_o         (sp_m),
    .stat_o         (stat),
    .evt_o          (evt),
    .dac_h_word_o   (dac_h_word),
    .dac_h_load_o   (dac_h_load),
    .dac_m_word_o   (dac_m_word),
    .dac_m_load_o   (dac_m_load)
  );

  // mac protocol
  // The mac runs one request at a time, grants a valid request, possibly in the response
  // tick of the one before, and answers each grant once, at least one tick later.
  // the proof starts from these initial values
  logic started = 1'b0;
  logic [NumLoop-1:0] in_flight = '0;
  kfl_dd_mop_e op_flight[NumLoop];
  logic [NumLoop-1:0] grant;

  assign grant = mac_req_valid & mac_req_ready_i;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
    for (int l = 0; l < NumLoop; l++) begin
      if (!rst_ni || mac_rsp_valid_i[l]) in_flight[l] <= 1'b0;
      if (rst_ni && grant[l]) begin
        in_flight[l] <= 1'b1;
        op_flight[l] <= mac_req[l].op;
      end
    end
  end

  always_comb begin
    if (!started) assume (!rst_ni);
    assume ((mac_req_ready_i & ~mac_req_valid) == '0);
    assume (!(mac_req_ready_i[0] && mac_req_ready_i[1]));
    assume ((mac_rsp_valid_i & ~in_flight) == '0);
    if (mac_req_ready_i != '0) assume ((in_flight & ~mac_rsp_valid_i) == '0);
  end

  // per-loop views
  kfl_dd_mode_e mode[NumLoop];
  logic [NumLoop-1:0] locked;
  logic [NumLoop-1:0] load;
  logic [DacW-1:0] word[NumLoop];
  kfl_dd_loop_cfg_t loop_cfg[NumLoop];
  logic [NumLoop-1:0] between;

  assign mode[LoopHelper]     = stat.helper.mode;
  assign mode[LoopMain]       = stat.main.mode;
  assign locked               = {stat.main.locked, stat.helper.locked};
  assign load                 = {dac_m_load, dac_h_load};
  assign word[LoopHelper]     = dac_h_word;
  assign word[LoopMain]       = dac_m_word;
  assign loop_cfg[LoopHelper] = cfg_i.helper;
  assign loop_cfg[LoopMain]   = cfg_i.main;
  assign between              = ~mac_req_valid & ~in_flight;

  // history
  logic rst_q = 1'b0;
  kfl_dd_mode_e mode_q[NumLoop];
  logic [NumLoop-1:0] locked_q;
  logic [DacW-1:0] word_q[NumLoop];
  logic [NumLoop-1:0] between_q;
  logic [NumLoop-1:0] response_q;
  kfl_dd_mop_e op_q[NumLoop];
  logic [NumLoop-1:0] enable_q;
  logic [NumLoop-1:0] hold_q;
  logic ref_lost_q;
  logic [DacW-1:0] dac_q;
  logic hold_en_q;
  logic [NumLoop-1:0] ramp_entry = '0;
  logic [NumLoop-1:0] target_known = '0;
  logic [DacW-1:0] target[NumLoop];

  always_ff @(posedge clk_i) begin
    rst_q      <= rst_ni;
    locked_q   <= locked;
    between_q  <= between;
    response_q <= mac_rsp_valid_i & in_flight;
    ref_lost_q <= loss_i.ref_lost;
    dac_q      <= mac_rsp_i.dac;
    hold_en_q  <= cfg_i.hold_en;
    for (int l = 0; l < NumLoop; l++) begin
      mode_q[l]   <= mode[l];
      word_q[l]   <= word[l];
      op_q[l]     <= op_flight[l];
      enable_q[l] <= loop_cfg[l].enable;
      hold_q[l]   <= loop_cfg[l].hold;
    end
  end

  // entry to HOLD with a ramp, from the hold bit or from MAIN's loss of REF
  // The target of a ramp is the response to the HOLD request, and a frozen HOLD takes the
  // word of its entry. Both are seen here one tick after the design has them.
  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NumLoop; l++) begin
      if (mode[l] == LOOP_HOLD && mode_q[l] != LOOP_HOLD) begin
        ramp_entry[l]   <= hold_q[l] || l == LoopMain;
        target_known[l] <= !(hold_q[l] || l == LoopMain);
        target[l]       <= word_q[l];
      end else if (mode[l] == LOOP_HOLD && response_q[l] && op_q[l] == MOP_HOLD) begin
        target_known[l] <= 1'b1;
        target[l]       <= dac_q;
      end
    end
  end

  logic [NumLoop-1:0] hold_entered;
  logic [NumLoop-1:0] hold_rule;

  always_comb begin
    for (int l = 0; l < NumLoop; l++) begin
      hold_entered[l] = mode[l] == LOOP_HOLD && mode_q[l] != LOOP_HOLD;
      hold_rule[l] = between_q[l] && enable_q[l]
          && ((hold_q[l] && mode_q[l] inside {LOOP_FREQ, LOOP_PHASE})
          || (mode_q[l] == LOOP_PHASE && ref_lost_q
          && (l == LoopHelper || (locked_q[l] && hold_en_q))));
    end
  end

  always_comb begin
    for (int l = 0; l < NumLoop; l++) begin
      if (started && rst_ni && rst_q) begin
        // mode_between_updates
        if (!between_q[l] && !response_q[l]) assert (mode[l] == mode_q[l]);
        // change_at_response
        if (response_q[l]) begin
          assert (mode[l] == mode_q[l] || (mode_q[l] == LOOP_FREQ && mode[l] == LOOP_PHASE)
              || (mode_q[l] == LOOP_PHASE && mode[l] == LOOP_FREQ));
        end
        // load_at_boundary
        if (load[l]) assert (between_q[l] || (response_q[l] && op_q[l] != MOP_HOLD));
        // word_with_load
        if (word[l] != word_q[l]) assert (load[l]);
        // load_after_update
        if (response_q[l] && op_q[l] != MOP_HOLD) assert (load[l] && word[l] == dac_q);
        // hold_entry
        if (hold_entered[l]) assert (hold_rule[l]);
        // hold_left_at_target
        if (mode_q[l] == LOOP_HOLD && mode[l] == LOOP_FREQ) begin
          assert (target_known[l] && word_q[l] == target[l]);
        end
      end
      if (started && rst_ni) begin
        // hold_request_after_ramp_entry
        if (mac_req_valid[l] && mac_req[l].op == MOP_HOLD) begin
          assert (mode[l] == LOOP_HOLD && ramp_entry[l]);
        end
      end
    end
  end

  // reachability
  always_comb begin
    for (int l = 0; l < NumLoop; l++) begin
      if (started && rst_ni && rst_q) begin
        cover (hold_entered[l] && mode_q[l] == LOOP_FREQ);
        cover (hold_entered[l] && mode_q[l] == LOOP_PHASE && hold_q[l]);
        cover (hold_entered[l] && mode_q[l] == LOOP_PHASE && !hold_q[l]);
        cover (mode_q[l] == LOOP_HOLD && mode[l] == LOOP_FREQ && ramp_entry[l]);
        cover (response_q[l] && mode_q[l] == LOOP_FREQ && mode[l] == LOOP_PHASE);
        cover (response_q[l] && mode_q[l] == LOOP_PHASE && mode[l] == LOOP_FREQ);
        cover (load[l] && mode[l] == LOOP_HOLD);
        cover (load[l] && response_q[l] && op_q[l] == MOP_SEARCH);
        cover (load[l] && mode[l] == LOOP_OFF && mode_q[l] != LOOP_OFF);
      end
    end
    if (started && rst_ni && rst_q) begin
      cover (mode_q[LoopHelper] == LOOP_HOLD && mode[LoopHelper] == LOOP_FREQ
          && !ramp_entry[LoopHelper]);
    end
  end

endmodule
