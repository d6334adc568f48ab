module kfl_dd_srv
  import kfl_dd_pkg::*;
#(
    parameter kfl_dd_cfg_t CFG = KflDdCfgDefault,
    parameter type cfg_t = kfl_dd_srv_cfg_t,
    parameter type upd_t = kfl_dd_upd_t,
    parameter type loss_t = kfl_dd_loss_t,
    parameter type req_t = kfl_dd_mac_req_t,
    parameter type rsp_t = kfl_dd_mac_rsp_t,
    parameter type stat_t = kfl_dd_srv_stat_t,
    parameter type evt_t = kfl_dd_srv_evt_t
) (
    input  logic                 clk_i,
    // the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  cfg_t                 cfg_i,
    input  logic [  NumLoop-1:0] bias_load_i,
    input  logic                 h_upd_valid_i,
    output logic                 h_upd_ready_o,
    input  upd_t                 h_upd_i,
    input  logic                 m_upd_valid_i,
    output logic                 m_upd_ready_o,
    input  upd_t                 m_upd_i,
    // fb_lost needs no action here, since MAIN gets no updates without FB stamps
    /* verilator lint_off UNUSEDSIGNAL */
    input  loss_t                loss_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [  NumLoop-1:0] mac_req_valid_o,
    input  logic [  NumLoop-1:0] mac_req_ready_i,
    output req_t                 mac_req_o       [NumLoop],
    input  logic [  NumLoop-1:0] mac_rsp_valid_i,
    // u and the error clamp and hold flags are not kept by the loops
    /* verilator lint_off UNUSEDSIGNAL */
    input  rsp_t                 mac_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ PhaseW-2:0]   sp_m_o,
    output stat_t                stat_o,
    output evt_t                 evt_o,
    output logic [CFG.DacW-1:0]  dac_h_word_o,
    output logic                 dac_h_load_o,
    output logic [CFG.DacW-1:0]  dac_m_word_o,
    output logic                 dac_m_load_o
);

  localparam int unsigned SpW = PhaseW - 1;
  localparam logic [DacW-1:0] DacReset = DacW'(1) << (DacW - 1);

  typedef enum logic [1:0] {
    JobIdle,
    JobReq,
    JobRun
  } job_e;

  function automatic logic count_reached(logic [CntW-1:0] count, logic [CntW-1:0] limit);
    return ({1'b0, count} + 1'b1) >= {1'b0, limit};
  endfunction

  function automatic logic [CntW-1:0] count_up(logic [CntW-1:0] count);
    return (count == '1) ? count : count + 1'b1;
  endfunction

  // per-loop views of the ports
  kfl_dd_loop_cfg_t loop_cfg[NumLoop];
  logic [NumLoop-1:0] upd_valid;
  logic [NumLoop-1:0] upd_ready;
  upd_t upd_in[NumLoop];
  logic [NumLoop-1:0] search_in;

  assign loop_cfg[LoopHelper] = cfg_i.helper;
  assign loop_cfg[LoopMain] = cfg_i.main;
  assign upd_valid = {m_upd_valid_i, h_upd_valid_i};
  assign upd_in[LoopHelper] = h_upd_i;
  assign upd_in[LoopMain] = m_upd_i;
  assign h_upd_ready_o = upd_ready[LoopHelper];
  assign m_upd_ready_o = upd_ready[LoopMain];
  assign search_in = {loss_i.fb_search, loss_i.ref_search};

  // loop state
  kfl_dd_mode_e mode_q[NumLoop];
  kfl_dd_mode_e mode_next[NumLoop];
  logic [NumLoop-1:0] locked_q;
  logic [NumLoop-1:0] enter_ramp;
  logic [NumLoop-1:0] change;
  logic [NumLoop-1:0] done;
  logic [NumLoop-1:0] grant;

  logic [NumLoop-1:0] slot_valid_q;
  upd_t slot_q[NumLoop];
  job_e job_q[NumLoop];
  kfl_dd_mop_e op_q[NumLoop];
  logic [FreqW-1:0] err_q[NumLoop];

  logic [IntW-1:0] integ_q[NumLoop];
  logic [IntW-1:0] avg_q[NumLoop];
  logic [DacW-1:0] word_q[NumLoop];
  logic [NumLoop-1:0] load_q;
  logic [NumLoop-1:0] stop_hi_q;
  logic [NumLoop-1:0] stop_lo_q;
  logic [NumLoop-1:0] i_sat_q;
  logic [NumLoop-1:0] out_sat_q;
  logic [NumLoop-1:0] avg_sat_q;
  logic [NumLoop-1:0] dac_sat_q;

  logic [CntW-1:0] freq_count_q[NumLoop];
  logic [CntW-1:0] lock_count_q[NumLoop];
  logic [CntW-1:0] unlock_count_q[NumLoop];
  logic [NumLoop-1:0] search_seen_q;
  logic [NumLoop-1:0] search_pend_q;

  logic [NumLoop-1:0] ramp_q;
  logic [NumLoop-1:0] target_valid_q;
  logic [DacW-1:0] target_q[NumLoop];
  logic [HoldStepW-1:0] hold_timer_q[NumLoop];
  logic [NumLoop-1:0] init_q;

  logic [NumLoop-1:0] lock_evt_q;
  logic [NumLoop-1:0] unlock_evt_q;
  logic holdover_evt_q;

  logic helper_ok;

  // MAIN may enter PHASE behind a locked HELPER or an exact helper clock
  assign helper_ok = locked_q[LoopHelper] ||
      (cfg_i.helper_ext && mode_q[LoopHelper] == LOOP_OFF);

  for (genvar l = 0; l < NumLoop; l++) begin : g_loop
    kfl_dd_loop_cfg_t lcfg;
    logic idle;
    logic phase_allowed;
    logic start_hold;
    logic take_slot;
    logic start_upd;
    logic start_search;
    logic search_rise;
    logic ramp_tick;
    logic hold_settled;
    logic [HoldStepW-1:0] timer_next;

    assign lcfg = loop_cfg[l];
    assign idle = job_q[l] == JobIdle;
    assign phase_allowed = (l == LoopHelper) || helper_ok;

    // A ramped HOLD is left only once the word shows the target, which is dac(avg), so the
    // restart from i = avg does not step the word by the rest of the ramp.
    assign hold_settled = target_valid_q[l] && word_q[l] == target_q[l];

    // mode changes, taken only between updates
    always_comb begin
      mode_next[l]  = mode_q[l];
      enter_ramp[l] = 1'b0;
      if (!lcfg.enable) begin
        mode_next[l] = LOOP_OFF;
      end else begin
        unique case (mode_q[l])
          LOOP_OFF: mode_next[l] = LOOP_FREQ;
          LOOP_FREQ, LOOP_PHASE: begin
            if (lcfg.hold) begin
              mode_next[l]  = LOOP_HOLD;
              enter_ramp[l] = 1'b1;
            end else if (mode_q[l] == LOOP_PHASE && loss_i.ref_lost) begin
              if (l == LoopHelper) begin
                mode_next[l] = LOOP_HOLD;
              end else if (locked_q[l] && cfg_i.hold_en) begin
                mode_next[l]  = LOOP_HOLD;
                enter_ramp[l] = 1'b1;
              end
            end
          end
          LOOP_HOLD: begin
            if (!lcfg.hold && !loss_i.ref_lost && hold_settled) begin
              mode_next[l] = LOOP_FREQ;
            end
          end
          default: mode_next[l] = LOOP_OFF;
        endcase
      end
    end

    assign change[l] = idle && mode_next[l] != mode_q[l];

    // work selection
    assign start_hold = idle && !change[l] && mode_q[l] == LOOP_HOLD && ramp_q[l] &&
        !target_valid_q[l];
    assign take_slot = idle && !change[l] && !start_hold && slot_valid_q[l];
    assign start_upd = take_slot &&
        ((mode_q[l] == LOOP_FREQ && slot_q[l].freq_ok) ||
         (mode_q[l] == LOOP_PHASE && slot_q[l].phase_ok));
    assign start_search = idle && !change[l] && !start_hold && !slot_valid_q[l] &&
        search_pend_q[l] && mode_q[l] == LOOP_FREQ;
    assign search_rise = search_in[l] && !search_seen_q[l];

    assign upd_ready[l] = !slot_valid_q[l];
    assign grant[l] = job_q[l] == JobReq && mac_req_ready_i[l];
    assign done[l] = job_q[l] == JobRun && mac_rsp_valid_i[l];

    // hold ramp
    assign timer_next = hold_timer_q[l] + 1'b1;
    assign ramp_tick = mode_q[l] == LOOP_HOLD && target_valid_q[l] && !change[l] &&
        (timer_next >= lcfg.hold_step);

    // mac request, settings read at grant
    always_comb begin
      mac_req_o[l]            = '0;
      mac_req_o[l].op         = op_q[l];
      mac_req_o[l].neg        = lcfg.pol;
      mac_req_o[l].err        = err_q[l];
      mac_req_o[l].acc        = integ_q[l];
      mac_req_o[l].avg        = avg_q[l];
      mac_req_o[l].gain_p     = lcfg.kp;
      mac_req_o[l].shift_p    = lcfg.kp_shift;
      mac_req_o[l].gain_i     = (op_q[l] == MOP_FREQ) ? lcfg.kf : lcfg.ki;
      mac_req_o[l].shift_i    = (op_q[l] == MOP_FREQ) ? lcfg.kf_shift : lcfg.ki_shift;
      mac_req_o[l].lock_thr   = (op_q[l] == MOP_FREQ) ? lcfg.freq_thr : (FreqW - 1)'(lcfg.lock_thr);
      mac_req_o[l].unlock_thr = lcfg.unlock_thr;
      mac_req_o[l].search     = lcfg.search;
      mac_req_o[l].avg_shift  = lcfg.avg_shift;
      mac_req_o[l].bias       = lcfg.bias;
      mac_req_o[l].stop_hi    = stop_hi_q[l];
      mac_req_o[l].stop_lo    = stop_lo_q[l];
      mac_req_o[l].upd_avg    = locked_q[l];
    end

    assign mac_req_valid_o[l] = job_q[l] == JobReq;

    // queue and job
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_valid_q[l]  <= 1'b0;
        slot_q[l]        <= '0;
        job_q[l]         <= JobIdle;
        op_q[l]          <= MOP_FREQ;
        err_q[l]         <= '0;
        search_seen_q[l] <= 1'b0;
        search_pend_q[l] <= 1'b0;
      end else begin
        if (upd_valid[l] && upd_ready[l]) begin
          slot_valid_q[l] <= 1'b1;
          slot_q[l]       <= upd_in[l];
        end else if (take_slot) begin
          slot_valid_q[l] <= 1'b0;
        end

        search_seen_q[l] <= search_in[l];
        if (change[l] || mode_q[l] != LOOP_FREQ) begin
          search_pend_q[l] <= 1'b0;
        end else if (search_rise) begin
          search_pend_q[l] <= 1'b1;
        end else if (start_search) begin
          search_pend_q[l] <= 1'b0;
        end

        unique case (job_q[l])
          JobIdle: begin
            if (start_hold) begin
              job_q[l] <= JobReq;
              op_q[l]  <= MOP_HOLD;
            end else if (start_upd) begin
              job_q[l] <= JobReq;
              if (mode_q[l] == LOOP_FREQ) begin
                op_q[l]  <= MOP_FREQ;
                err_q[l] <= slot_q[l].freq;
              end else begin
                op_q[l]  <= MOP_PHASE;
                err_q[l] <= {{(FreqW - PhaseW){slot_q[l].phase[PhaseW-1]}}, slot_q[l].phase};
              end
            end else if (start_search) begin
              job_q[l] <= JobReq;
              op_q[l]  <= MOP_SEARCH;
            end
          end
          JobReq: begin
            if (mac_req_ready_i[l]) begin
              job_q[l] <= JobRun;
            end
          end
          JobRun: begin
            if (mac_rsp_valid_i[l]) begin
              job_q[l] <= JobIdle;
            end
          end
          default: job_q[l] <= JobIdle;
        endcase
      end
    end

    // modes, lock detector and loop state
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mode_q[l]         <= LOOP_OFF;
        locked_q[l]       <= 1'b0;
        integ_q[l]        <= '0;
        avg_q[l]          <= '0;
        stop_hi_q[l]      <= 1'b0;
        stop_lo_q[l]      <= 1'b0;
        i_sat_q[l]        <= 1'b0;
        out_sat_q[l]      <= 1'b0;
        avg_sat_q[l]      <= 1'b0;
        dac_sat_q[l]      <= 1'b0;
        freq_count_q[l]   <= '0;
        lock_count_q[l]   <= '0;
        unlock_count_q[l] <= '0;
        ramp_q[l]         <= 1'b0;
        target_valid_q[l] <= 1'b0;
        target_q[l]       <= DacReset;
        hold_timer_q[l]   <= '0;
        lock_evt_q[l]     <= 1'b0;
        unlock_evt_q[l]   <= 1'b0;
      end else begin
        lock_evt_q[l]   <= 1'b0;
        unlock_evt_q[l] <= 1'b0;

        if (change[l]) begin
          mode_q[l]         <= mode_next[l];
          freq_count_q[l]   <= '0;
          lock_count_q[l]   <= '0;
          unlock_count_q[l] <= '0;
          target_valid_q[l] <= 1'b0;
          ramp_q[l]         <= 1'b0;
          unique case (mode_next[l])
            LOOP_OFF: begin
              locked_q[l]  <= 1'b0;
              integ_q[l]   <= '0;
              avg_q[l]     <= '0;
              stop_hi_q[l] <= 1'b0;
              stop_lo_q[l] <= 1'b0;
              i_sat_q[l]   <= 1'b0;
              out_sat_q[l] <= 1'b0;
              avg_sat_q[l] <= 1'b0;
              dac_sat_q[l] <= 1'b0;
            end
            LOOP_HOLD: begin
              locked_q[l]       <= 1'b0;
              ramp_q[l]         <= enter_ramp[l];
              target_valid_q[l] <= !enter_ramp[l];
              target_q[l]       <= word_q[l];
              hold_timer_q[l]   <= '0;
            end
            default: begin
              if (mode_q[l] == LOOP_HOLD && ramp_q[l]) begin
                integ_q[l] <= avg_q[l];
              end
            end
          endcase
        end else if (done[l]) begin
          unique case (op_q[l])
            MOP_HOLD: begin
              target_q[l]       <= mac_rsp_i.dac;
              target_valid_q[l] <= 1'b1;
              hold_timer_q[l]   <= '0;
            end
            default: begin
              integ_q[l]   <= mac_rsp_i.acc;
              stop_hi_q[l] <= mac_rsp_i.out_hi;
              stop_lo_q[l] <= mac_rsp_i.out_lo;
              i_sat_q[l]   <= mac_rsp_i.acc_sat;
              out_sat_q[l] <= mac_rsp_i.out_sat;
              dac_sat_q[l] <= mac_rsp_i.dac_sat;
            end
          endcase

          // frequency hand-over
          if (op_q[l] == MOP_FREQ) begin
            if (!mac_rsp_i.lock_ok) begin
              freq_count_q[l] <= '0;
            end else if (count_reached(freq_count_q[l], lcfg.freq_cnt) && phase_allowed) begin
              mode_q[l]       <= LOOP_PHASE;
              freq_count_q[l] <= '0;
            end else begin
              freq_count_q[l] <= count_up(freq_count_q[l]);
            end
          end

          // lock detector and average
          if (op_q[l] == MOP_PHASE && !locked_q[l]) begin
            if (!mac_rsp_i.lock_ok) begin
              lock_count_q[l] <= '0;
            end else if (count_reached(lock_count_q[l], lcfg.lock_cnt)) begin
              locked_q[l]     <= 1'b1;
              lock_count_q[l] <= '0;
              lock_evt_q[l]   <= 1'b1;
              avg_q[l]        <= mac_rsp_i.acc;
              avg_sat_q[l]    <= 1'b0;
            end else begin
              lock_count_q[l] <= count_up(lock_count_q[l]);
            end
          end

          if (op_q[l] == MOP_PHASE && locked_q[l]) begin
            avg_q[l]     <= mac_rsp_i.avg;
            avg_sat_q[l] <= mac_rsp_i.avg_sat;
            if (!mac_rsp_i.unlock_hit) begin
              unlock_count_q[l] <= '0;
            end else if (count_reached(unlock_count_q[l], lcfg.unlock_cnt)) begin
              mode_q[l]         <= LOOP_FREQ;
              locked_q[l]       <= 1'b0;
              unlock_count_q[l] <= '0;
              unlock_evt_q[l]   <= 1'b1;
            end else begin
              unlock_count_q[l] <= count_up(unlock_count_q[l]);
            end
          end
        end else if (mode_q[l] == LOOP_HOLD && target_valid_q[l]) begin
          hold_timer_q[l] <= ramp_tick ? '0 : timer_next;
        end
      end
    end

    // dac word
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        word_q[l] <= DacReset;
        load_q[l] <= 1'b0;
        init_q[l] <= 1'b1;
      end else begin
        load_q[l] <= 1'b0;
        init_q[l] <= 1'b0;

        if (change[l] && mode_next[l] == LOOP_OFF) begin
          word_q[l] <= lcfg.bias;
          load_q[l] <= 1'b1;
        end else if (done[l] && op_q[l] != MOP_HOLD) begin
          word_q[l] <= mac_rsp_i.dac;
          load_q[l] <= 1'b1;
        end else if (ramp_tick && word_q[l] != target_q[l]) begin
          word_q[l] <= (target_q[l] > word_q[l]) ? word_q[l] + 1'b1 : word_q[l] - 1'b1;
          load_q[l] <= 1'b1;
        end else if ((bias_load_i[l] || init_q[l]) && mode_q[l] == LOOP_OFF && !change[l]) begin
          word_q[l] <= lcfg.bias;
          load_q[l] <= 1'b1;
        end
      end
    end
  end

  // setpoint slew, stepped by each MAIN update
  logic [SpW-1:0] sp_mask;
  logic [SpW-1:0] sp_target;
  logic [SpW-1:0] sp_m_q;
  logic [SpW-1:0] slew_target_q;
  logic [SpW-1:0] slew_limit_q;
  logic [SpW-1:0] slew_mask_q;
  logic [SpW-1:0] slew_diff_q;
  logic [SpW-1:0] slew_next_q;
  logic slewing_q;
  logic shift_done_q;
  logic slew_back;
  logic [SpW-1:0] slew_dist;
  logic [SpW-1:0] slew_next;
  logic main_step;

  assign sp_mask = SpW'((32'd1 << cfg_i.nexp) - 32'd1);
  assign sp_target = cfg_i.sp_m & sp_mask;
  assign main_step = op_q[LoopMain] == MOP_FREQ || op_q[LoopMain] == MOP_PHASE;

  // the upper half of the ring is the way back, and N/2 itself goes back
  assign slew_back = |(slew_diff_q & (slew_mask_q ^ (slew_mask_q >> 1)));
  assign slew_dist = slew_back ? (SpW'(0) - slew_diff_q) & slew_mask_q : slew_diff_q;

  always_comb begin
    if (slew_limit_q == '0 || slew_dist <= slew_limit_q) begin
      slew_next = slew_target_q;
    end else if (slew_back) begin
      slew_next = (sp_m_q - slew_limit_q) & slew_mask_q;
    end else begin
      slew_next = (sp_m_q + slew_limit_q) & slew_mask_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sp_m_q        <= '0;
      slew_target_q <= '0;
      slew_limit_q  <= '0;
      slew_mask_q   <= '0;
      slew_diff_q   <= '0;
      slew_next_q   <= '0;
      slewing_q     <= 1'b0;
      shift_done_q  <= 1'b0;
    end else begin
      shift_done_q <= 1'b0;
      slewing_q    <= mode_q[LoopMain] != LOOP_OFF && sp_m_q != sp_target;
      slew_diff_q  <= (slew_target_q - sp_m_q) & slew_mask_q;
      slew_next_q  <= slew_next;

      if (grant[LoopMain] && main_step) begin
        slew_target_q <= sp_target;
        slew_limit_q  <= cfg_i.slew;
        slew_mask_q   <= sp_mask;
      end

      if (mode_q[LoopMain] == LOOP_OFF) begin
        sp_m_q <= sp_target;
      end else if (done[LoopMain] && main_step) begin
        sp_m_q       <= slew_next_q;
        shift_done_q <= slew_next_q == slew_target_q && sp_m_q != slew_target_q;
      end
    end
  end

  assign sp_m_o = sp_m_q;

  // holdover event on every MAIN entry to HOLD
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holdover_evt_q <= 1'b0;
    end else begin
      holdover_evt_q <= change[LoopMain] && mode_next[LoopMain] == LOOP_HOLD;
    end
  end

  // status and events
  kfl_dd_loop_stat_t loop_stat[NumLoop];

  for (genvar l = 0; l < NumLoop; l++) begin : g_stat
    always_comb begin
      loop_stat[l]         = '0;
      loop_stat[l].mode    = mode_q[l];
      loop_stat[l].locked  = locked_q[l];
      loop_stat[l].integ   = integ_q[l];
      loop_stat[l].avg     = avg_q[l];
      loop_stat[l].dac     = word_q[l];
      loop_stat[l].i_sat   = i_sat_q[l];
      loop_stat[l].out_sat = out_sat_q[l];
      loop_stat[l].avg_sat = avg_sat_q[l];
      loop_stat[l].dac_sat = dac_sat_q[l];
    end
  end

  always_comb begin
    stat_o         = '0;
    stat_o.helper  = loop_stat[LoopHelper];
    stat_o.main    = loop_stat[LoopMain];
    stat_o.sp_m    = sp_m_q;
    stat_o.slewing = slewing_q;

    evt_o            = '0;
    evt_o.h_lock     = lock_evt_q[LoopHelper];
    evt_o.h_unlock   = unlock_evt_q[LoopHelper];
    evt_o.m_lock     = lock_evt_q[LoopMain];
    evt_o.m_unlock   = unlock_evt_q[LoopMain];
    evt_o.holdover   = holdover_evt_q;
    evt_o.shift_done = shift_done_q;
  end

  assign dac_h_word_o = word_q[LoopHelper];
  assign dac_h_load_o = load_q[LoopHelper];
  assign dac_m_word_o = word_q[LoopMain];
  assign dac_m_load_o = load_q[LoopMain];

`ifndef SYNTHESIS
  initial begin
    assert (CFG.DacW == DacW && CFG.IntW == IntW && CFG.CntW == CntW)
    else $error("kfl_dd_srv: configuration widths differ from the package widths");
  end

  logic reset_active;
  logic [HoldStepW:0] since_load_q[NumLoop];
  logic [HoldStepW-1:0] step_prev_q[NumLoop];

  assign reset_active = !rst_ni;

  for (genvar l = 0; l < NumLoop; l++) begin : g_check
    kfl_dd_mop_e op_now;
    logic [FreqW-1:0] err_now;
    logic [IntW-1:0] integ_now;
    logic [IntW-1:0] avg_now;
    logic [DacW-1:0] word_now;
    kfl_dd_mode_e mode_now;

    assign op_now = op_q[l];
    assign err_now = err_q[l];
    assign integ_now = integ_q[l];
    assign avg_now = avg_q[l];
    assign word_now = word_q[l];
    assign mode_now = mode_q[l];

    // update boundaries and the allowed HOLD entries
    logic idle_now;
    logic update_done;
    logic hold_allowed;

    assign idle_now = job_q[l] == JobIdle;
    assign update_done = done[l] && op_q[l] != MOP_HOLD;
    assign hold_allowed = idle_now && loop_cfg[l].enable && ((loop_cfg[l].hold
        && mode_q[l] inside {LOOP_FREQ, LOOP_PHASE}) || (mode_q[l] == LOOP_PHASE
        && loss_i.ref_lost && (l == LoopHelper || (locked_q[l] && cfg_i.hold_en))));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        since_load_q[l] <= '0;
        step_prev_q[l]  <= '0;
      end else begin
        step_prev_q[l] <= loop_cfg[l].hold_step;
        if (load_q[l]) begin
          since_load_q[l] <= '0;
        end else if (since_load_q[l] != '1) begin
          since_load_q[l] <= since_load_q[l] + 1'b1;
        end
      end
    end

    // The history of each property is kept in registers of its own, and the
    // properties read the arrays directly, because Verilator 5.052 samples
    // the local nets of the second generate instance at the wrong time.
    kfl_dd_mop_e past_op_q;
    logic [FreqW-1:0] past_err_q;
    logic [IntW-1:0] past_integ_q;
    logic [IntW-1:0] past_avg_q;
    kfl_dd_mode_e past_mode_q;
    logic [DacW-1:0] past_word_q;
    logic past_idle_q;
    logic past_update_done_q;
    logic [DacW-1:0] past_rsp_dac_q;
    logic past_hold_allowed_q;
    logic past_hold_settled_q;

    always_ff @(posedge clk_i) begin
      past_op_q <= op_now;
      past_err_q <= err_now;
      past_integ_q <= integ_now;
      past_avg_q <= avg_now;
      past_mode_q <= mode_now;
      past_word_q <= word_now;
      past_idle_q <= idle_now;
      past_update_done_q <= update_done;
      past_rsp_dac_q <= mac_rsp_i.dac;
      past_hold_allowed_q <= hold_allowed;
      past_hold_settled_q <= g_loop[l].hold_settled;
    end

    request_held :
    assert property (@(posedge clk_i) disable iff (reset_active)
        mac_req_valid_o[l] && !mac_req_ready_i[l] |=> mac_req_valid_o[l] && (op_q[l] == past_op_q)
        && (err_q[l] == past_err_q) && (integ_q[l] == past_integ_q) && (avg_q[l] == past_avg_q));

    one_request_per_loop :
    assert property (@(posedge clk_i) disable iff (reset_active)
        job_q[l] == JobRun |-> !mac_req_valid_o[l]);

    response_expected :
    assert property (@(posedge clk_i) disable iff (reset_active)
        mac_rsp_valid_i[l] |-> job_q[l] == JobRun);

    mode_between_updates :
    assert property (@(posedge clk_i) disable iff (reset_active)
        job_q[l] != JobIdle && !done[l] |=> (mode_q[l] == past_mode_q));

    locked_in_phase :
    assert property (@(posedge clk_i) disable iff (reset_active)
        locked_q[l] |-> mode_q[l] == LOOP_PHASE);

    hold_one_lsb :
    assert property (@(posedge clk_i) disable iff (reset_active)
        load_q[l] && mode_q[l] == LOOP_HOLD |->
        (word_q[l] == past_word_q + 1'b1) || (word_q[l] == past_word_q - 1'b1));

    hold_step_spacing :
    assert property (@(posedge clk_i) disable iff (reset_active)
        load_q[l] && mode_q[l] == LOOP_HOLD |-> since_load_q[l] + 1'b1 >= {1'b0, step_prev_q[l]});

    hold_towards_target :
    assert property (@(posedge clk_i) disable iff (reset_active)
        load_q[l] && mode_q[l] == LOOP_HOLD |-> target_valid_q[l] &&
        ((word_q[l] > past_word_q) == (target_q[l] > past_word_q)));

    load_single_tick :
    assert property (@(posedge clk_i) disable iff (reset_active)
        load_q[l] && mode_q[l] inside {LOOP_FREQ, LOOP_PHASE} |=>
        !load_q[l] || mode_q[l] == LOOP_OFF);

    lock_event_one_tick :
    assert property (@(posedge clk_i) disable iff (reset_active)
        lock_evt_q[l] || unlock_evt_q[l] |=> !lock_evt_q[l] && !unlock_evt_q[l]);

    queue_one_deep :
    assert property (@(posedge clk_i) disable iff (reset_active)
        slot_valid_q[l] |-> !upd_ready[l]);

    // only FREQ and PHASE swap at a response, every other change comes between updates
    change_at_response :
    assert property (@(posedge clk_i) disable iff (reset_active)
        done[l] |=> (mode_q[l] == past_mode_q) || (past_mode_q == LOOP_FREQ && mode_q[l] == LOOP_PHASE)
        || (past_mode_q == LOOP_PHASE && mode_q[l] == LOOP_FREQ));

    load_at_boundary :
    assert property (@(posedge clk_i) disable iff (reset_active)
        load_q[l] |-> past_idle_q || past_update_done_q);

    word_with_load :
    assert property (@(posedge clk_i) disable iff (reset_active)
        (word_q[l] != past_word_q) |-> load_q[l]);

    load_after_update :
    assert property (@(posedge clk_i) disable iff (reset_active)
        (done[l] && op_q[l] != MOP_HOLD) |=> load_q[l] && word_q[l] == past_rsp_dac_q);

    hold_entry :
    assert property (@(posedge clk_i) disable iff (reset_active)
        mode_q[l] == LOOP_HOLD && past_mode_q != LOOP_HOLD |-> past_hold_allowed_q);

    hold_request_after_ramp_entry :
    assert property (@(posedge clk_i) disable iff (reset_active)
        mac_req_valid_o[l] && op_q[l] == MOP_HOLD |-> mode_q[l] == LOOP_HOLD && ramp_q[l]);

    hold_left_at_target :
    assert property (@(posedge clk_i) disable iff (reset_active)
        mode_q[l] == LOOP_FREQ && past_mode_q == LOOP_HOLD |-> past_hold_settled_q);
  end

  kfl_dd_mode_e main_mode;

  assign main_mode = mode_q[LoopMain];

  main_phase_behind_helper :
  assert property (@(posedge clk_i) disable iff (reset_active)
      main_mode != LOOP_PHASE ##1 main_mode == LOOP_PHASE |-> $past(helper_ok));

  slew_within_limit :
  assert property (@(posedge clk_i) disable iff (reset_active)
      main_mode != LOOP_OFF && $past(main_mode != LOOP_OFF) && sp_m_q != $past(sp_m_q)
      |-> slew_limit_q == '0 || ((sp_m_q - $past(sp_m_q)) & slew_mask_q) <= slew_limit_q
      || (($past(sp_m_q) - sp_m_q) & slew_mask_q) <= slew_limit_q);

  holdover_one_tick :
  assert property (@(posedge clk_i) disable iff (reset_active)
      holdover_evt_q |=> !holdover_evt_q);

  dac_words_known :
  assert property (@(posedge clk_i) disable iff (reset_active)
      !$isunknown({dac_h_load_o, dac_m_load_o, dac_h_word_o, dac_m_word_o}));
`endif

endmodule
