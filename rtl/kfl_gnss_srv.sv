module kfl_gnss_srv
  import kfl_gnss_pkg::*;
#(
    parameter kfl_gnss_cfg_t CFG = KflGnssCfgDefault,
    parameter type cfg_t = kfl_gnss_srv_cfg_t,
    parameter type pulse_t = kfl_gnss_pulse_t,
    parameter type close_t = kfl_gnss_close_t,
    parameter type jam_t = kfl_gnss_jam_t,
    parameter type learn_wr_t = kfl_gnss_learn_wr_t,
    parameter type evt_t = kfl_gnss_srv_evt_t,
    parameter type stat_t = kfl_gnss_srv_stat_t,
    parameter type mac_req_t = kfl_gnss_mac_req_t,
    parameter type mac_rsp_t = kfl_gnss_mac_rsp_t
) (
    input  logic                 clk_i,
    // the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  cfg_t                 cfg_i,
    input  logic                 pulse_valid_i,
    input  pulse_t               pulse_i,
    input  logic                 close_valid_i,
    input  close_t               close_i,
    input  logic                 outlier_i,
    input  logic                 los_i,
    input  learn_wr_t            learn_wr_i,
    output logic                 win_en_o,
    output logic                 jam_valid_o,
    output jam_t                 jam_o,
    output logic [YW-1:0]        freq_word_o,
    output logic                 freq_load_o,
    output logic                 inc_load_o,
    output logic [YW-1:0]        inc_word_o,
    output logic                 slew_load_o,
    output logic [YW-1:0]        slew_word_o,
    output logic [NumMacReq-1:0] mac_req_valid_o,
    input  logic [NumMacReq-1:0] mac_req_ready_i,
    output mac_req_t             mac_req_o        [NumMacReq],
    input  logic [NumMacReq-1:0] mac_rsp_valid_i,
    input  mac_rsp_t             mac_rsp_i,
    output evt_t                 evt_o,
    output stat_t                stat_o
);

  localparam int unsigned CountW = WExpW + 13;
  localparam logic [WExpW-1:0] WExpMin = WExpW'(2);
  localparam logic [WExpW-1:0] WExpMax = WExpW'(16);
  localparam int unsigned ChangeCountW = $clog2(MaxChanges + 1);

  typedef enum logic [1:0] {
    JobIdle,
    JobRun,
    JobApply
  } job_e;

  function automatic logic count_reached(logic [CntW-1:0] count, logic [CntW-1:0] limit);
    return ({1'b0, count} + 1'b1) >= {1'b0, limit};
  endfunction

  function automatic logic [CntW-1:0] count_up(logic [CntW-1:0] count);
    return (count == '1) ? count : count + 1'b1;
  endfunction

  // mode and loop state
  kfl_gnss_mode_e mode_q;
  logic locked_q;
  logic after_jam_q;
  logic prev_valid_q;
  logic signed [TeW-1:0] prev_q;
  logic signed [TeW-1:0] te_c_q;
  logic signed [YW-1:0] integ_q;
  logic signed [YW-1:0] y_q;
  logic clamp_q;
  logic i_sat_q;
  logic y_sat_q;
  logic [CntW-1:0] freq_count_q;
  logic [CntW-1:0] lock_count_q;
  logic [CntW-1:0] unlock_count_q;
  logic [CntW-1:0] outlier_count_q;
  logic [CntW-1:0] reacq_count_q;
  logic jump_q;

  // learning state
  logic signed [SumW-1:0] sum_q;
  logic [CountW-1:0] slots_q;
  logic signed [YW-1:0] avg_q;
  logic signed [DriftW-1:0] drift_q;
  logic signed [PredW-1:0] pred_q;
  logic [WinCntW-1:0] win_count_q;
  logic chain_q;
  logic have_window_q;
  logic learned_q;
  logic learn_ok_q;
  logic d_sat_q;
  logic p_sat_q;
  logic avg_wr_q;
  logic drift_wr_q;
  logic signed [YW-1:0] avg_wr_value_q;
  logic signed [DriftW-1:0] drift_wr_value_q;

  // event queues, pulses two deep and closes one deep
  logic pulse_pend_q;
  pulse_t pulse_q;
  logic pulse_tail_pend_q;
  pulse_t pulse_tail_q;
  logic close_pend_q;
  close_t close_q;
  logic pulse_older_q;
  logic pulse_tail_older_q;
  logic load_pend_q;
  logic [ChangeCountW-1:0] change_count_q;

  // routine in flight
  job_e job_q;
  logic job_pulse_q;
  kfl_gnss_mop_e job_op_q;
  logic job_step_q;
  logic job_filled_q;
  logic job_chain_q;
  logic steer_q;
  logic jam_en_q;
  logic [CntW-1:0] freq_cnt_q;
  logic [CntW-1:0] lock_cnt_q;
  logic [CntW-1:0] unlock_cnt_q;
  logic [CntW-1:0] reacq_cnt_q;

  // loads and events
  logic signed [JamW-1:0] jam_q;
  logic jam_valid_q;
  logic freq_load_q;
  logic slew_load_q;
  logic [YW-1:0] freq_word_q;
  logic [YW-1:0] inc_word_q;
  logic [YW-1:0] slew_word_q;
  evt_t evt_q;

  logic idle;
  logic learning;
  logic go_off;
  logic go_on;
  logic go_learn_wr;
  logic go_jump;
  logic go_hold;
  logic boundary;
  logic event_waits;
  logic changes_capped;
  logic pulse_to_head;
  logic pulse_to_tail;
  logic grant_close;
  logic grant_pulse;
  logic grant;
  logic rsp_seen;

  assign idle = job_q == JobIdle;
  assign learning = mode_q == GM_TRACK && locked_q && cfg_i.learn_en && !los_i && cfg_i.gnss_ok;

  // changes between routines, one per tick in this order
  assign go_off = mode_q != GM_OFF && !cfg_i.en;
  assign go_on = mode_q == GM_OFF && cfg_i.en;
  assign go_learn_wr = avg_wr_q || drift_wr_q;
  assign go_jump = jump_q && mode_q == GM_TRACK;
  assign go_hold = mode_q == GM_TRACK && locked_q && cfg_i.hold_en && (los_i || !cfg_i.gnss_ok);

  // at most MaxChanges changes while events wait
  assign event_waits = pulse_pend_q || close_pend_q;
  assign changes_capped = event_waits && change_count_q >= ChangeCountW'(MaxChanges);
  assign boundary = idle && !changes_capped &&
      (go_off || go_on || go_learn_wr || go_jump || go_hold);

  // requests
  logic [WExpW-1:0] w_exp;
  logic window_end;
  kfl_gnss_mop_e close_op;
  kfl_gnss_mop_e pulse_op;
  mac_req_t req_common;

  always_comb begin
    w_exp = cfg_i.w_exp;
    if (w_exp < WExpMin) begin
      w_exp = WExpMin;
    end else if (w_exp > WExpMax) begin
      w_exp = WExpMax;
    end
  end

  assign window_end = (slots_q + 1'b1) >= (CountW'(1) << w_exp);

  always_comb begin
    if (!close_pend_q) begin
      close_op = MOP_LOAD;
    end else begin
      unique case (mode_q)
        GM_OFF:      close_op = MOP_LOAD;
        GM_HOLDOVER: close_op = MOP_HOLD;
        default: begin
          if (learning) begin
            close_op = window_end ? MOP_WINDOW : MOP_LEARN;
          end else begin
            close_op = MOP_ADVANCE;
          end
        end
      endcase
    end
  end

  always_comb begin
    unique case (mode_q)
      GM_ACQUIRE: pulse_op = after_jam_q ? MOP_MEAS : MOP_ACQ;
      GM_TRACK:   pulse_op = after_jam_q ? MOP_MEAS : MOP_TRACK;
      default:    pulse_op = MOP_MEAS;
    endcase
  end

  always_comb begin
    req_common            = '0;
    req_common.saw_sign   = cfg_i.saw_sign;
    req_common.step_en    = pulse_q.follows && prev_valid_q;
    req_common.digital    = !cfg_i.steer;
    req_common.chain      = chain_q;
    req_common.te         = pulse_q.te;
    req_common.qerr       = pulse_q.qerr_use ? pulse_q.qerr : '0;
    req_common.tick_recip = cfg_i.tick_recip;
    req_common.delay      = cfg_i.delay;
    req_common.te_c_prev  = prev_q;
    req_common.kp         = cfg_i.kp;
    req_common.ki         = cfg_i.ki;
    req_common.kf         = cfg_i.kf;
    req_common.lock_thr   = cfg_i.lock_thr;
    req_common.unlock_thr = cfg_i.unlock_thr;
    req_common.freq_thr   = cfg_i.freq_thr;
    req_common.jam_thr    = cfg_i.jam_thr;
    req_common.tps        = cfg_i.tps;
    req_common.y_max      = cfg_i.y_max;
    req_common.slew_rate  = cfg_i.slew_rate;
    req_common.w_exp      = w_exp;
    req_common.d_shift    = learned_q ? cfg_i.d_shift : '0;
    req_common.integ      = integ_q;
    req_common.y          = (mode_q == GM_OFF) ? cfg_i.y_bias : y_q;
    req_common.sum        = sum_q;
    req_common.a          = avg_q;
    req_common.d          = drift_q;
    req_common.p          = pred_q;
    req_common.i_sat      = i_sat_q;
    req_common.y_sat      = y_sat_q;
    req_common.d_sat      = d_sat_q;
    req_common.p_sat      = p_sat_q;

    mac_req_o[MacPortClose]    = req_common;
    mac_req_o[MacPortClose].op = close_op;
    mac_req_o[MacPortPulse]    = req_common;
    mac_req_o[MacPortPulse].op = pulse_op;
  end

  always_comb begin
    mac_req_valid_o = '0;
    // The close port wins the arbiter, so it steps aside while the head pulse came before it, as a
    // change between routines can leave one a tick ahead of its slot's close. The queued load waits
    // for both queues to empty, because the routine of a waiting pulse makes the load.
    if (idle && !boundary) begin
      mac_req_valid_o[MacPortClose] = (close_pend_q || (load_pend_q && !pulse_pend_q)) &&
          !pulse_older_q;
      mac_req_valid_o[MacPortPulse] = pulse_pend_q;
    end
  end

  assign grant_close = mac_req_valid_o[MacPortClose] && mac_req_ready_i[MacPortClose];
  assign grant_pulse = mac_req_valid_o[MacPortPulse] && mac_req_ready_i[MacPortPulse];
  assign grant = grant_close || grant_pulse;
  assign rsp_seen = job_q == JobRun &&
      mac_rsp_valid_i[job_pulse_q ? MacPortPulse : MacPortClose];

  // queues and routine sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_pend_q <= 1'b0;
      close_q      <= '0;
      job_q        <= JobIdle;
      job_pulse_q  <= 1'b0;
      job_op_q     <= MOP_LOAD;
      job_step_q   <= 1'b0;
      job_filled_q <= 1'b0;
      job_chain_q  <= 1'b0;
      steer_q      <= 1'b0;
      jam_en_q     <= 1'b0;
      freq_cnt_q   <= '0;
      lock_cnt_q   <= '0;
      unlock_cnt_q <= '0;
      reacq_cnt_q  <= '0;
    end else begin
      if (close_valid_i) begin
        close_pend_q <= 1'b1;
        close_q      <= close_i;
      end else if (grant_close && close_pend_q) begin
        close_pend_q <= 1'b0;
      end

      unique case (job_q)
        JobIdle: begin
          if (grant) begin
            job_q        <= JobRun;
            job_pulse_q  <= grant_pulse;
            job_op_q     <= grant_pulse ? pulse_op : close_op;
            job_step_q   <= req_common.step_en;
            job_filled_q <= !close_pend_q || close_q.filled;
            job_chain_q  <= chain_q;
            steer_q      <= cfg_i.steer;
            jam_en_q     <= cfg_i.jam_en;
            freq_cnt_q   <= cfg_i.freq_cnt;
            lock_cnt_q   <= cfg_i.lock_cnt;
            unlock_cnt_q <= cfg_i.unlock_cnt;
            reacq_cnt_q  <= cfg_i.reacq_cnt;
          end
        end
        JobRun: begin
          if (rsp_seen) begin
            job_q <= JobApply;
          end
        end
        JobApply: job_q <= JobIdle;
        default:  job_q <= JobIdle;
      endcase
    end
  end

  // The step operands must settle a tick ahead of the step pulse, so the jam is taken with
  // the response and the loads follow two ticks later. The slew word is loaded in both of
  // those ticks, because the time scale starts a slew from the word it already holds.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jam_q       <= '0;
      slew_word_q <= '0;
      slew_load_q <= 1'b0;
    end else begin
      slew_load_q <= 1'b0;
      if (rsp_seen) begin
        slew_word_q <= mac_rsp_i.slew;
        slew_load_q <= 1'b1;
        if (job_pulse_q) begin
          jam_q <= mac_rsp_i.jam;
        end
      end else if (job_q == JobApply) begin
        slew_load_q <= 1'b1;
      end
    end
  end

  // results, mode changes and counts
  logic apply;
  logic apply_pulse;
  logic apply_close;
  logic acq_done;
  logic hold_done;
  logic jam_now;
  logic [WinCntW-1:0] win_count_next;

  assign apply = job_q == JobApply;
  assign apply_pulse = apply && job_pulse_q;
  assign apply_close = apply && !job_pulse_q;

  assign acq_done = mode_q == GM_ACQUIRE && job_op_q == MOP_ACQ && job_step_q &&
      !mac_rsp_i.freq_hit && count_reached(freq_count_q, freq_cnt_q);
  assign hold_done = mode_q == GM_HOLDOVER && count_reached(reacq_count_q, reacq_cnt_q);
  assign jam_now = apply_pulse && (acq_done || hold_done) && jam_en_q && mac_rsp_i.jam_hit;
  assign win_count_next = (win_count_q == '1) ? win_count_q : win_count_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q           <= GM_OFF;
      locked_q         <= 1'b0;
      after_jam_q      <= 1'b0;
      prev_valid_q     <= 1'b0;
      prev_q           <= '0;
      te_c_q           <= '0;
      integ_q          <= '0;
      y_q              <= '0;
      clamp_q          <= 1'b0;
      i_sat_q          <= 1'b0;
      y_sat_q          <= 1'b0;
      freq_count_q     <= '0;
      lock_count_q     <= '0;
      unlock_count_q   <= '0;
      outlier_count_q  <= '0;
      reacq_count_q    <= '0;
      jump_q           <= 1'b0;
      avg_q            <= '0;
      drift_q          <= '0;
      pred_q           <= '0;
      win_count_q      <= '0;
      have_window_q    <= 1'b0;
      learned_q        <= 1'b0;
      d_sat_q          <= 1'b0;
      p_sat_q          <= 1'b0;
      load_pend_q      <= 1'b0;
      avg_wr_q         <= 1'b0;
      drift_wr_q       <= 1'b0;
      avg_wr_value_q   <= '0;
      drift_wr_value_q <= '0;
      freq_load_q      <= 1'b0;
      jam_valid_q      <= 1'b0;
      freq_word_q      <= '0;
      inc_word_q       <= '0;
      evt_q            <= '0;
    end else begin
      freq_load_q <= 1'b0;
      jam_valid_q <= 1'b0;
      evt_q       <= '0;

      // outliers, counted as they come
      if (pulse_valid_i) begin
        outlier_count_q <= '0;
      end else if (outlier_i && mode_q == GM_TRACK) begin
        outlier_count_q <= count_up(outlier_count_q);
        if (count_reached(outlier_count_q, cfg_i.outlier_cnt)) begin
          jump_q <= 1'b1;
        end
      end

      if (grant) begin
        load_pend_q <= 1'b0;
      end

      if (boundary) begin
        if (go_off) begin
          mode_q          <= GM_OFF;
          locked_q        <= 1'b0;
          after_jam_q     <= 1'b0;
          prev_valid_q    <= 1'b0;
          freq_count_q    <= '0;
          lock_count_q    <= '0;
          unlock_count_q  <= '0;
          outlier_count_q <= '0;
          reacq_count_q   <= '0;
          jump_q          <= 1'b0;
          load_pend_q     <= 1'b1;
        end else if (go_on) begin
          mode_q       <= GM_ACQUIRE;
          integ_q      <= cfg_i.y_bias;
          y_q          <= cfg_i.y_bias;
          i_sat_q      <= 1'b0;
          y_sat_q      <= 1'b0;
          prev_valid_q <= 1'b0;
          freq_count_q <= '0;
          after_jam_q  <= 1'b0;
        end else if (go_learn_wr) begin
          avg_wr_q   <= 1'b0;
          drift_wr_q <= 1'b0;
          if (avg_wr_q) begin
            avg_q         <= avg_wr_value_q;
            pred_q        <= {avg_wr_value_q, {LearnFracW{1'b0}}};
            p_sat_q       <= 1'b0;
            win_count_q   <= win_count_next;
            have_window_q <= 1'b1;
          end
          if (drift_wr_q) begin
            drift_q   <= drift_wr_value_q;
            d_sat_q   <= 1'b0;
            learned_q <= 1'b1;
          end
        end else if (go_jump) begin
          mode_q           <= GM_ACQUIRE;
          locked_q         <= 1'b0;
          evt_q.unlock     <= locked_q;
          evt_q.phase_jump <= 1'b1;
          prev_valid_q     <= 1'b0;
          freq_count_q     <= '0;
          outlier_count_q  <= '0;
          jump_q           <= 1'b0;
        end else begin
          mode_q          <= GM_HOLDOVER;
          evt_q.holdover  <= 1'b1;
          reacq_count_q   <= '0;
          outlier_count_q <= '0;
          jump_q          <= 1'b0;
          if (!have_window_q) begin
            pred_q  <= {integ_q, {LearnFracW{1'b0}}};
            p_sat_q <= 1'b0;
          end
        end
      end

      // routine end, the results stay on the response until the next grant
      if (apply) begin
        freq_load_q <= 1'b1;
        y_q         <= mac_rsp_i.y;
        freq_word_q <= mac_rsp_i.y;
        inc_word_q  <= steer_q ? '0 : mac_rsp_i.y;
        integ_q     <= mac_rsp_i.integ;
        i_sat_q     <= mac_rsp_i.i_sat;
        y_sat_q     <= mac_rsp_i.y_sat;
        pred_q      <= mac_rsp_i.p;
        p_sat_q     <= mac_rsp_i.p_sat;
        drift_q     <= mac_rsp_i.d;
        d_sat_q     <= mac_rsp_i.d_sat;
        avg_q       <= mac_rsp_i.a;
      end

      if (apply_pulse) begin
        evt_q.pulse_done <= 1'b1;
        te_c_q           <= mac_rsp_i.te_c;
        clamp_q          <= mac_rsp_i.clamp;
        after_jam_q      <= jam_now;
        jam_valid_q      <= jam_now;
        evt_q.jam        <= jam_now;

        unique case (mode_q)
          GM_ACQUIRE: begin
            prev_q       <= mac_rsp_i.te_c;
            prev_valid_q <= 1'b1;
            if (job_op_q == MOP_ACQ && job_step_q) begin
              if (mac_rsp_i.freq_hit) begin
                freq_count_q <= '0;
              end else if (acq_done) begin
                mode_q          <= GM_TRACK;
                freq_count_q    <= '0;
                lock_count_q    <= '0;
                unlock_count_q  <= '0;
                outlier_count_q <= '0;
                jump_q          <= 1'b0;
              end else begin
                freq_count_q <= count_up(freq_count_q);
              end
            end
          end
          GM_TRACK: begin
            if (job_op_q == MOP_TRACK && !locked_q) begin
              if (!mac_rsp_i.lock_ok) begin
                lock_count_q <= '0;
              end else if (count_reached(lock_count_q, lock_cnt_q)) begin
                locked_q       <= 1'b1;
                lock_count_q   <= '0;
                unlock_count_q <= '0;
                evt_q.lock     <= 1'b1;
              end else begin
                lock_count_q <= count_up(lock_count_q);
              end
            end
            if (job_op_q == MOP_TRACK && locked_q) begin
              if (!mac_rsp_i.unlock_hit) begin
                unlock_count_q <= '0;
              end else if (count_reached(unlock_count_q, unlock_cnt_q)) begin
                locked_q       <= 1'b0;
                unlock_count_q <= '0;
                lock_count_q   <= '0;
                evt_q.unlock   <= 1'b1;
              end else begin
                unlock_count_q <= count_up(unlock_count_q);
              end
            end
          end
          GM_HOLDOVER: begin
            if (hold_done) begin
              mode_q          <= GM_TRACK;
              integ_q         <= mac_rsp_i.y;
              evt_q.recover   <= 1'b1;
              reacq_count_q   <= '0;
              lock_count_q    <= '0;
              unlock_count_q  <= '0;
              outlier_count_q <= '0;
              jump_q          <= 1'b0;
            end else begin
              reacq_count_q <= count_up(reacq_count_q);
            end
          end
          default: ;
        endcase
      end

      if (apply_close) begin
        if (mode_q == GM_HOLDOVER) begin
          integ_q <= mac_rsp_i.y;
          if (!job_filled_q) begin
            reacq_count_q <= '0;
          end
        end
        if (job_op_q == MOP_WINDOW) begin
          win_count_q   <= win_count_next;
          have_window_q <= 1'b1;
          if (job_chain_q && !learned_q) begin
            learned_q     <= 1'b1;
            evt_q.learned <= 1'b1;
          end
        end
      end

      // software writes of a and d wait for the next boundary, and one that meets the
      // boundary of an earlier write stays pending
      if (learn_wr_i.a_load) begin
        avg_wr_q       <= 1'b1;
        avg_wr_value_q <= learn_wr_i.value;
      end
      if (learn_wr_i.d_load) begin
        drift_wr_q       <= 1'b1;
        drift_wr_value_q <= learn_wr_i.value;
      end

      // an outlier after the routine's own count update still restarts reacquisition
      if (outlier_i && mode_q == GM_HOLDOVER) begin
        reacq_count_q <= '0;
      end
    end
  end

  // A pulse takes the head when the queue is empty or the head leaves with no tail behind it.
  // One that finds both entries full is dropped, so the order of the waiting ones is kept.
  assign pulse_to_head = pulse_valid_i && (!pulse_pend_q || (grant_pulse && !pulse_tail_pend_q));
  assign pulse_to_tail = pulse_valid_i && pulse_pend_q && (grant_pulse == pulse_tail_pend_q);

  // pulse queue, each entry marked when it came before the waiting close
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_pend_q       <= 1'b0;
      pulse_q            <= '0;
      pulse_older_q      <= 1'b0;
      pulse_tail_pend_q  <= 1'b0;
      pulse_tail_q       <= '0;
      pulse_tail_older_q <= 1'b0;
    end else begin
      if (pulse_to_head) begin
        pulse_pend_q <= 1'b1;
        pulse_q      <= pulse_i;
      end else if (grant_pulse) begin
        pulse_pend_q <= pulse_tail_pend_q;
        pulse_q      <= pulse_tail_q;
      end

      if (pulse_to_tail) begin
        pulse_tail_pend_q <= 1'b1;
        pulse_tail_q      <= pulse_i;
      end else if (grant_pulse) begin
        pulse_tail_pend_q <= 1'b0;
      end

      if (pulse_to_head) begin
        pulse_older_q <= 1'b0;
      end else if (grant_pulse) begin
        pulse_older_q <= pulse_tail_pend_q && (pulse_tail_older_q || close_valid_i);
      end else if (close_valid_i && pulse_pend_q) begin
        pulse_older_q <= 1'b1;
      end

      if (grant_pulse || pulse_to_tail) begin
        pulse_tail_older_q <= 1'b0;
      end else if (close_valid_i && pulse_tail_pend_q) begin
        pulse_tail_older_q <= 1'b1;
      end
    end
  end

  // changes made while events wait, counted until both queues are empty
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      change_count_q <= '0;
    end else if (!event_waits) begin
      change_count_q <= '0;
    end else if (boundary) begin
      change_count_q <= change_count_q + 1'b1;
    end
  end

  // window sum and slope chain, cut whenever learning stops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q      <= '0;
      slots_q    <= '0;
      chain_q    <= 1'b0;
      learn_ok_q <= 1'b0;
    end else begin
      if (grant) begin
        learn_ok_q <= 1'b1;
      end

      if (apply_close && learn_ok_q) begin
        if (job_op_q == MOP_LEARN) begin
          sum_q   <= mac_rsp_i.sum;
          slots_q <= slots_q + 1'b1;
        end else if (job_op_q == MOP_WINDOW) begin
          sum_q   <= '0;
          slots_q <= '0;
          chain_q <= 1'b1;
        end
      end

      if (!learning) begin
        sum_q      <= '0;
        slots_q    <= '0;
        chain_q    <= 1'b0;
        learn_ok_q <= 1'b0;
      end
    end
  end

  // outputs
  assign win_en_o = mode_q == GM_TRACK || mode_q == GM_HOLDOVER;

  always_comb begin
    jam_o      = '0;
    jam_o.step = jam_q;
  end

  assign jam_valid_o = jam_valid_q;
  assign freq_word_o = freq_word_q;
  assign freq_load_o = freq_load_q;
  assign inc_load_o = freq_load_q;
  assign inc_word_o = inc_word_q;
  assign slew_load_o = slew_load_q;
  assign slew_word_o = slew_word_q;
  assign evt_o = evt_q;

  always_comb begin
    stat_o           = '0;
    stat_o.mode      = mode_q;
    stat_o.locked    = locked_q;
    stat_o.clamp     = clamp_q;
    stat_o.i_sat     = i_sat_q;
    stat_o.y_sat     = y_sat_q;
    stat_o.p_sat     = p_sat_q;
    stat_o.d_sat     = d_sat_q;
    stat_o.learned   = learned_q;
    stat_o.learning  = learning;
    stat_o.busy      = !idle || pulse_pend_q || close_pend_q || load_pend_q;
    stat_o.te_c      = te_c_q;
    stat_o.y         = y_q;
    stat_o.integ     = integ_q;
    stat_o.a         = avg_q;
    stat_o.d         = drift_q;
    stat_o.win_count = win_count_q;
  end

`ifndef SYNTHESIS
  initial begin
    assert (CFG.MinTps > 4 * 256)
    else $error("kfl_gnss_srv: half a second must hold two routines of 256 ticks");
  end

  logic reset_active;
  logic past_apply_q;
  logic past_run_q;
  logic past_hold_allowed_q;
  logic past_boundary_or_apply_q;
  kfl_gnss_mode_e past_mode_q;
  logic signed [JamW-1:0] past_jam_q;
  logic [YW-1:0] past_freq_word_q;
  logic [YW-1:0] past_inc_word_q;
  logic [JamW-1:0] jam_magnitude;
  logic [JamW-1:0] jam_bound;
  logic [TickW-1:0] tps_q;

  assign reset_active = !rst_ni;
  assign jam_magnitude = jam_q[JamW-1] ? -jam_q : jam_q;
  assign jam_bound = JamW'({tps_q, {(FineW - 1) {1'b0}}});

  always_ff @(posedge clk_i) begin
    if (grant) begin
      tps_q <= cfg_i.tps;
    end
  end

  always_ff @(posedge clk_i) begin
    past_apply_q             <= apply;
    past_run_q               <= job_q == JobRun;
    past_mode_q              <= mode_q;
    past_jam_q               <= jam_q;
    past_freq_word_q         <= freq_word_o;
    past_inc_word_q          <= inc_word_o;
    past_boundary_or_apply_q <= boundary || apply;
    past_hold_allowed_q      <= mode_q == GM_TRACK && locked_q && cfg_i.hold_en
        && (los_i || !cfg_i.gnss_ok);
  end

  grant_only_when_idle :
  assert property (@(posedge clk_i) disable iff (reset_active)
      (mac_req_ready_i & mac_req_valid_o) != '0 |-> idle && !boundary);

  one_routine_at_a_time :
  assert property (@(posedge clk_i) disable iff (reset_active)
      $onehot0(mac_req_ready_i & mac_req_valid_o) && (idle || mac_req_valid_o == '0));

  response_expected :
  assert property (@(posedge clk_i) disable iff (reset_active)
      mac_rsp_valid_i != '0 |-> job_q == JobRun);

  pulse_queue_no_overrun :
  assert property (@(posedge clk_i) disable iff (reset_active)
      pulse_valid_i |-> !pulse_tail_pend_q || grant_pulse);

  close_queue_no_overrun :
  assert property (@(posedge clk_i) disable iff (reset_active)
      close_valid_i |-> !close_pend_q || (grant_close && close_pend_q));

  pulse_before_close :
  assert property (@(posedge clk_i) disable iff (reset_active)
      grant_close && close_pend_q && pulse_pend_q |->
      $signed(pulse_q.slot - close_q.slot) > 0);

  close_before_later_pulse :
  assert property (@(posedge clk_i) disable iff (reset_active)
      grant_pulse |-> !close_pend_q || pulse_older_q);

  pulse_first_same_slot :
  assert property (@(posedge clk_i) disable iff (reset_active)
      grant_pulse && close_pend_q |-> pulse_q.slot == close_q.slot);

  pulse_queue_in_order :
  assert property (@(posedge clk_i) disable iff (reset_active)
      pulse_tail_pend_q |-> pulse_pend_q && $signed(pulse_tail_q.slot - pulse_q.slot) > 0 &&
      (pulse_older_q || !pulse_tail_older_q));

  // a loop update needs a pulse that came after the last one
  logic loop_update;
  logic pulse_since_update_q;

  assign loop_update = grant_pulse && pulse_op inside {MOP_ACQ, MOP_TRACK};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_since_update_q <= 1'b0;
    end else if (pulse_valid_i) begin
      pulse_since_update_q <= 1'b1;
    end else if (loop_update) begin
      pulse_since_update_q <= pulse_tail_pend_q;
    end
  end

  routine_per_event :
  assert property (@(posedge clk_i) disable iff (reset_active)
      (!grant_pulse || pulse_pend_q) && (!grant_close || close_pend_q || close_op == MOP_LOAD));

  one_update_per_slot :
  assert property (@(posedge clk_i) disable iff (reset_active)
      loop_update |-> pulse_since_update_q);

  loads_at_routine_end :
  assert property (@(posedge clk_i) disable iff (reset_active)
      freq_load_o || jam_valid_o |-> past_apply_q);

  loads_together :
  assert property (@(posedge clk_i) disable iff (reset_active)
      inc_load_o == freq_load_o && (!jam_valid_o || freq_load_o) && (!freq_load_o || slew_load_o));

  slew_word_ahead :
  assert property (@(posedge clk_i) disable iff (reset_active)
      slew_load_o |-> freq_load_o || past_run_q);

  words_held_between_loads :
  assert property (@(posedge clk_i) disable iff (reset_active)
      !freq_load_o |-> freq_word_o == past_freq_word_q && inc_word_o == past_inc_word_q);

  jam_settled :
  assert property (@(posedge clk_i) disable iff (reset_active)
      jam_valid_o |-> jam_q == past_jam_q);

  jam_inside_limit :
  assert property (@(posedge clk_i) disable iff (reset_active)
      jam_valid_o |-> jam_magnitude < jam_bound);

  mode_between_routines :
  assert property (@(posedge clk_i) disable iff (reset_active)
      mode_q != past_mode_q |-> past_boundary_or_apply_q);

  holdover_entry :
  assert property (@(posedge clk_i) disable iff (reset_active)
      mode_q == GM_HOLDOVER && past_mode_q != GM_HOLDOVER |->
      past_mode_q == GM_TRACK && past_hold_allowed_q);

  locked_in_loop :
  assert property (@(posedge clk_i) disable iff (reset_active)
      locked_q |-> mode_q == GM_TRACK || mode_q == GM_HOLDOVER);

  window_cut :
  assert property (@(posedge clk_i) disable iff (reset_active)
      !learning |=> slots_q == '0 && sum_q == '0 && !chain_q);

  known_outputs :
  assert property (@(posedge clk_i) disable iff (reset_active)
      !$isunknown({freq_load_o, inc_load_o, slew_load_o, jam_valid_o, mac_req_valid_o, win_en_o}));

  // ticks since each queued event, and since the event of the running routine
  localparam int unsigned AgeW = $clog2(LoadBound + 2);

  logic [AgeW-1:0] pulse_age_q;
  logic [AgeW-1:0] pulse_tail_age_q;
  logic [AgeW-1:0] close_age_q;
  logic [AgeW-1:0] job_age_q;
  logic [AgeW-1:0] event_age;

  function automatic logic [AgeW-1:0] age_up(logic [AgeW-1:0] age);
    return (age == '1) ? age : age + 1'b1;
  endfunction

  always_comb begin
    event_age = '0;
    if (grant_pulse) begin
      event_age = pulse_age_q;
    end else if (grant_close && close_pend_q) begin
      event_age = close_age_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_age_q      <= '0;
      pulse_tail_age_q <= '0;
      close_age_q      <= '0;
      job_age_q        <= '0;
    end else begin
      if (pulse_to_head) begin
        pulse_age_q <= AgeW'(1);
      end else if (grant_pulse) begin
        pulse_age_q <= age_up(pulse_tail_age_q);
      end else begin
        pulse_age_q <= age_up(pulse_age_q);
      end
      pulse_tail_age_q <= pulse_to_tail ? AgeW'(1) : age_up(pulse_tail_age_q);
      close_age_q      <= close_valid_i ? AgeW'(1) : age_up(close_age_q);
      job_age_q        <= grant ? age_up(event_age) : age_up(job_age_q);
    end
  end

  pulse_granted_in_time :
  assert property (@(posedge clk_i) disable iff (reset_active)
      pulse_pend_q && pulse_age_q >= AgeW'(GrantBound) |-> grant_pulse);

  close_granted_in_time :
  assert property (@(posedge clk_i) disable iff (reset_active)
      close_pend_q && close_age_q >= AgeW'(GrantBound) |-> grant_close);

  event_loaded_in_time :
  assert property (@(posedge clk_i) disable iff (reset_active)
      freq_load_o |-> job_age_q <= AgeW'(LoadBound));

  changes_ahead_capped :
  assert property (@(posedge clk_i) disable iff (reset_active)
      event_waits |-> change_count_q <= ChangeCountW'(MaxChanges));

  no_load_ahead_of_event :
  assert property (@(posedge clk_i) disable iff (reset_active)
      grant_close && !close_pend_q |-> !pulse_pend_q);
`endif

endmodule
