module kfl_srv
  import kfl_pkg::*;
#(
    parameter kfl_cfg_t CFG = KflCfgDefault,
    parameter type cfg_t = kfl_srv_cfg_t,
    parameter type evt_t = kfl_seq_evt_t,
    parameter type pat_t = kfl_pat_rec_t,
    parameter type req_t = kfl_alu_req_t,
    parameter type rsp_t = kfl_alu_rsp_t,
    parameter type rreq_t = kfl_rbus_req_t,
    parameter type rrsp_t = kfl_rbus_rsp_t
) (
    input  logic                         clk_i,
    // the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // the nominal word and the thresholds are read by the alu from kfl_reg
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                         cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         clk_pol_i,
    // enable acts through the sequencer only
    /* verilator lint_off UNUSEDSIGNAL */
    input  kfl_ctrl_t                    ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kfl_mode_cmd_t                cmd_i,
    // only running and pattern_last are needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  evt_t                         evt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         pat_valid_i,
    output logic                         pat_ready_o,
    input  pat_t                         pat_i,
    output logic                         req_valid_o,
    input  logic                         req_ready_i,
    output req_t                         req_o,
    input  rsp_t                         rsp_i,
    input  rreq_t                        rbus_i,
    output rrsp_t                        rbus_o,
    output kfl_mode_e                    mode_o,
    output logic                         clear_o,
    output logic                         lock_o,
    output logic                         unlock_o,
    output logic                         holdover_o,
    output logic          [  CFG.YW-1:0] y_o,
    output logic          [  CFG.YW-1:0] fint_o,
    output logic          [    AluW-1:0] drift_o,
    output logic          [CFG.LiaW-1:0] err_o,
    output logic                         y_sat_o,
    output logic                         i_sat_o,
    output logic                         d_sat_o
);

  localparam int unsigned StateW = CFG.YW;
  localparam int unsigned ErrW = CFG.LiaW;
  localparam int unsigned CountW = CFG.CntW;
  localparam int unsigned ResW = 16;
  localparam int unsigned SpanW = $bits(cfg_i.sweep_span);
  localparam int unsigned DwellW = $bits(cfg_i.sweep_dwell);
  localparam int unsigned CandW = SpanW + 1;
  localparam int unsigned HalfW = MulAW;

  localparam logic [StateW-1:0] StateMax = {1'b0, {(StateW - 1) {1'b1}}};
  localparam logic [StateW-1:0] StateMin = {1'b1, {(StateW - 1) {1'b0}}};

  typedef enum logic [1:0] {
    JobIdle,
    JobReq,
    JobRun
  } job_e;

  // mode and commands
  kfl_mode_e mode_q;
  kfl_mode_e mode_d;
  kfl_mode_cmd_t pending_q;
  kfl_mode_cmd_t cmd_due;
  logic boundary;
  logic cmd_hold;
  logic cmd_sweep;
  logic cmd_go;
  logic loss;
  logic restart;
  logic change;
  logic enter_hold;
  logic enter_sweep;
  logic enter_acquire;

  // servo state
  logic [ErrW-1:0] err_q;
  logic [AluW-1:0] pterm_q;
  logic [AluW-1:0] iterm_q;
  logic [AluW-1:0] gterm_q;
  logic [StateW-1:0] fint_q;
  logic [AluW-1:0] drift_q;
  logic [ResW-1:0] residue_q;
  logic [StateW-1:0] y_q;
  logic [StateW-1:0] good_fint_q;
  logic [AluW-1:0] good_drift_q;
  logic y_clamp_q;
  logic i_clamp_q;
  logic d_clamp_q;
  logic lock_fail_q;
  logic unlock_fail_q;
  logic integrate;

  // sweep state
  logic [ErrW-1:0] level_q;
  logic [ErrW-1:0] best_q;
  logic [StateW-1:0] offset_q;
  logic [StateW-1:0] mag_q;
  logic [StateW-1:0] best_off_q;
  logic best_gt_q;
  logic min_neg_q;
  logic [CandW-1:0] cand_q;
  logic [DwellW-1:0] dwell_q;
  logic sweep_close;
  logic sweep_last;
  logic sweep_close_q;
  logic sweep_last_q;
  logic sweep_end_q;
  logic sweep_restart_q;

  // lock detector
  logic [CountW-1:0] lock_count_q;
  logic [CountW-1:0] unlock_count_q;
  logic [CountW-1:0] fault_count_q;
  logic lock_hit_q;
  logic unlock_hit_q;
  logic fault_hit_q;

  // record and routine sequencing
  job_e job_q;
  kfl_routine_e routine_q;
  logic [NumFlags-1:0] flags_q;
  logic then_drift_q;
  logic stale_q;
  logic drop_q;
  logic accept;
  logic use_servo;
  logic use_sweep;
  logic use_drift;
  logic done;
  logic servo_done;
  logic sweep_done;
  logic wr_ok;
  logic servo_wr;
  logic drift_wr;
  logic sweep_wr;
  logic fint_wr;

  logic lock_q;
  logic unlock_q;
  logic holdover_q;

  // operand read port
  logic [AluW-1:0] detune;
  kfl_opnd_e rd_addr[3];
  logic [AluW-1:0] rd_data[3];

  assign detune = mode_q == MODE_SWEEP ? {{(AluW - StateW) {offset_q[StateW-1]}}, offset_q}
                                       : AluW'(cfg_i.delta);

  function automatic logic [AluW-1:0] pick(input logic sel, input logic [AluW-1:0] value);
    return {AluW{sel}} & value;
  endfunction

  assign rd_addr[0] = rbus_i.rd_a;
  assign rd_addr[1] = rbus_i.rd_b;
  assign rd_addr[2] = rbus_i.rd_c;

  for (genvar lane = 0; lane < 3; lane++) begin : g_lane
    always_comb begin
      rd_data[lane] = '0;
      rd_data[lane] |= pick(rd_addr[lane] == OP_ERR, {{(AluW - ErrW) {err_q[ErrW-1]}}, err_q});
      rd_data[lane] |= pick(rd_addr[lane] == OP_ERR_LO, AluW'(err_q[HalfW-1:0]));
      rd_data[lane] |= pick(
          rd_addr[lane] == OP_ERR_HI, {{(AluW - ErrW + HalfW) {err_q[ErrW-1]}}, err_q[ErrW-1:HalfW]}
      );
      rd_data[lane] |= pick(rd_addr[lane] == OP_PTERM, pterm_q);
      rd_data[lane] |= pick(rd_addr[lane] == OP_ITERM, iterm_q);
      rd_data[lane] |= pick(rd_addr[lane] == OP_GTERM, gterm_q);
      rd_data[lane] |= pick(
          rd_addr[lane] == OP_FINT, {{(AluW - StateW) {fint_q[StateW-1]}}, fint_q}
      );
      rd_data[lane] |= pick(rd_addr[lane] == OP_DRIFT, drift_q);
      rd_data[lane] |= pick(rd_addr[lane] == OP_DRIFT_LO16, AluW'(drift_q[ResW-1:0]));
      rd_data[lane] |= pick(rd_addr[lane] == OP_RESIDUE, AluW'(residue_q));
      rd_data[lane] |= pick(rd_addr[lane] == OP_Y, {{(AluW - StateW) {y_q[StateW-1]}}, y_q});
      rd_data[lane] |= pick(
          rd_addr[lane] == OP_LEVEL, {{(AluW - ErrW) {level_q[ErrW-1]}}, level_q}
      );
      rd_data[lane] |= pick(rd_addr[lane] == OP_BEST, {{(AluW - ErrW) {best_q[ErrW-1]}}, best_q});
      rd_data[lane] |= pick(
          rd_addr[lane] == OP_OFFSET, {{(AluW - StateW) {offset_q[StateW-1]}}, offset_q}
      );
      rd_data[lane] |= pick(rd_addr[lane] == OP_MAG, {{(AluW - StateW) {mag_q[StateW-1]}}, mag_q});
      rd_data[lane] |= pick(
          rd_addr[lane] == OP_BEST_OFF, {{(AluW - StateW) {best_off_q[StateW-1]}}, best_off_q}
      );
      rd_data[lane] |= pick(rd_addr[lane] == OP_DETUNE, detune);
    end
  end

  assign rbus_o.a = rd_data[0];
  assign rbus_o.b = rd_data[1];
  assign rbus_o.c = rd_data[2];

  // mode change at the boundary
  // commands arrive one tick after their write, so one that arrives in the
  // boundary tick is decided there together with the held ones
  assign boundary = evt_i.pattern_last || !evt_i.running;
  assign cmd_due = pending_q | cmd_i;
  assign cmd_hold = cmd_due.hold && (mode_q inside {MODE_ACQUIRE, MODE_LOCKED, MODE_SWEEP});
  assign cmd_sweep = cmd_due.sweep && mode_q != MODE_IDLE;
  assign cmd_go = cmd_due.go && (mode_q inside {MODE_IDLE, MODE_HOLDOVER});

  always_comb begin
    mode_d  = mode_q;
    loss    = 1'b0;
    restart = 1'b0;
    if (boundary) begin
      if (cmd_due.stop) begin
        mode_d = MODE_IDLE;
      end else if (cmd_hold) begin
        mode_d = MODE_HOLDOVER;
      end else if (cmd_sweep) begin
        mode_d = MODE_SWEEP;
      end else if (cmd_go) begin
        mode_d = MODE_ACQUIRE;
      end else if (mode_q == MODE_LOCKED && unlock_hit_q) begin
        loss = 1'b1;
        if (ctrl_i.auto_hold) mode_d = MODE_HOLDOVER;
        else if (ctrl_i.auto_sweep) mode_d = MODE_SWEEP;
        else mode_d = MODE_ACQUIRE;
      end else if ((mode_q inside {MODE_ACQUIRE, MODE_LOCKED}) && fault_hit_q && ctrl_i.auto_hold) begin
        mode_d = MODE_HOLDOVER;
      end else if (mode_q == MODE_ACQUIRE && lock_hit_q) begin
        mode_d = MODE_LOCKED;
      end else if (mode_q == MODE_SWEEP && sweep_end_q) begin
        mode_d = MODE_ACQUIRE;
      end else if (mode_q == MODE_SWEEP && sweep_restart_q) begin
        restart = 1'b1;
      end
    end
  end

  // a sweep command in sweep starts the search again from candidate 0
  assign change = boundary && (mode_d != mode_q || (cmd_sweep && !cmd_due.stop && !cmd_hold));
  assign enter_hold = change && mode_d == MODE_HOLDOVER;
  assign enter_sweep = change && mode_d == MODE_SWEEP;
  assign enter_acquire = change && mode_d == MODE_ACQUIRE;
  assign clear_o = enter_sweep || enter_acquire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q     <= MODE_IDLE;
      pending_q  <= '0;
      lock_q     <= 1'b0;
      unlock_q   <= 1'b0;
      holdover_q <= 1'b0;
    end else begin
      mode_q <= mode_d;
      if (boundary) pending_q <= '0;
      else pending_q <= cmd_due;
      lock_q     <= change && mode_d == MODE_LOCKED;
      unlock_q   <= loss || restart;
      holdover_q <= enter_hold;
    end
  end

  // record acceptance
  // a record still offered when the mode changes belongs to the old mode's
  // pattern, so it is taken after the change and dropped.
  assign pat_ready_o = job_q == JobIdle && !change;
  assign accept = pat_valid_i && pat_ready_o;
  assign use_servo = (mode_q inside {MODE_ACQUIRE, MODE_LOCKED}) && pat_i.valid && pat_i.period;
  assign use_sweep = mode_q == MODE_SWEEP && pat_i.valid;
  assign use_drift = mode_q != MODE_IDLE && !drop_q;

  assign sweep_close = 32'(dwell_q) + 32'd1 >= 32'(cfg_i.sweep_dwell);
  assign sweep_last = 32'(cand_q) >= 32'({cfg_i.sweep_span, 1'b0});

  assign req_valid_o = job_q == JobReq;
  always_comb begin
    req_o = '0;
    req_o.routine = routine_q;
    req_o.flags = flags_q;
  end

  assign done = job_q == JobRun && rsp_i.done;
  assign servo_done = done && routine_q == R_SERVO && !stale_q && !change;
  assign sweep_done = done && routine_q == R_SWEEP && !stale_q && !change;

  // writes of a routine that outlives a mode change are dropped, because the
  // request cannot be withdrawn once raised.
  assign wr_ok = rbus_i.wr_valid && job_q == JobRun && !stale_q && !change;
  assign servo_wr = wr_ok && routine_q == R_SERVO;
  assign drift_wr = wr_ok && routine_q == R_DRIFT;
  assign sweep_wr = wr_ok && routine_q == R_SWEEP;
  assign fint_wr = rbus_i.wr_addr == OP_FINT &&
      ((servo_wr && integrate) || drift_wr || (sweep_wr && sweep_close_q && sweep_last_q && !min_neg_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q        <= JobIdle;
      routine_q    <= R_DRIFT;
      flags_q      <= '0;
      then_drift_q <= 1'b0;
      stale_q      <= 1'b0;
      drop_q       <= 1'b0;
    end else begin
      if (change) begin
        stale_q <= job_q != JobIdle;
        drop_q  <= pat_valid_i;
      end

      unique case (job_q)
        JobIdle: begin
          if (accept) begin
            drop_q       <= 1'b0;
            then_drift_q <= 1'b0;
            flags_q      <= '0;
            if (drop_q || mode_q == MODE_IDLE) begin
              job_q <= JobIdle;
            end else if (use_servo) begin
              job_q            <= JobReq;
              routine_q        <= R_SERVO;
              flags_q[FlagNeg] <= clk_pol_i;
              then_drift_q     <= 1'b1;
            end else if (use_sweep) begin
              job_q              <= JobReq;
              routine_q          <= R_SWEEP;
              flags_q[FlagFirst] <= dwell_q == '0;
              flags_q[FlagClose] <= sweep_close;
              flags_q[FlagAux]   <= sweep_close && !sweep_last && !cand_q[0];
              flags_q[FlagNeg]   <= sweep_close && !sweep_last && cand_q[0];
              then_drift_q       <= 1'b1;
            end else if (use_drift) begin
              job_q     <= JobReq;
              routine_q <= R_DRIFT;
            end
          end
        end
        JobReq: begin
          if (req_ready_i) job_q <= JobRun;
        end
        JobRun: begin
          if (rsp_i.done) begin
            if (then_drift_q && !stale_q && !change) begin
              job_q        <= JobReq;
              routine_q    <= R_DRIFT;
              flags_q      <= '0;
              then_drift_q <= 1'b0;
            end else begin
              job_q   <= JobIdle;
              stale_q <= 1'b0;
            end
          end
        end
      endcase
    end
  end

  // lock detector and fault count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_count_q   <= '0;
      unlock_count_q <= '0;
      fault_count_q  <= '0;
      lock_hit_q     <= 1'b0;
      unlock_hit_q   <= 1'b0;
      fault_hit_q    <= 1'b0;
      good_fint_q    <= '0;
      good_drift_q   <= '0;
    end else if (change) begin
      lock_count_q   <= '0;
      unlock_count_q <= '0;
      fault_count_q  <= '0;
      lock_hit_q     <= 1'b0;
      unlock_hit_q   <= 1'b0;
      fault_hit_q    <= 1'b0;

      // prime the restore point, so an early loss of lock never falls back
      // to an older lock or to the reset value
      if (mode_d == MODE_LOCKED) begin
        good_fint_q  <= y_q;
        good_drift_q <= drift_q;
      end
    end else begin
      if (accept && !drop_q && (mode_q inside {MODE_ACQUIRE, MODE_LOCKED})) begin
        if (pat_i.valid) begin
          fault_count_q <= '0;
          fault_hit_q   <= 1'b0;
        end else begin
          if (fault_count_q != '1) fault_count_q <= fault_count_q + 1'b1;
          if (fault_count_q + 1'b1 >= cfg_i.fault_cnt) fault_hit_q <= 1'b1;
        end
      end

      if (servo_done && mode_q == MODE_ACQUIRE) begin
        if (lock_fail_q) begin
          lock_count_q <= '0;
          lock_hit_q   <= 1'b0;
        end else begin
          if (lock_count_q != '1) lock_count_q <= lock_count_q + 1'b1;
          if (lock_count_q + 1'b1 >= cfg_i.lock_cnt) lock_hit_q <= 1'b1;
        end
      end

      if (servo_done && mode_q == MODE_LOCKED) begin
        if (unlock_fail_q) begin
          if (unlock_count_q != '1) unlock_count_q <= unlock_count_q + 1'b1;
          if (unlock_count_q + 1'b1 >= cfg_i.unlock_cnt) unlock_hit_q <= 1'b1;
        end else begin
          unlock_count_q <= '0;
          unlock_hit_q   <= 1'b0;
        end
        if (!lock_fail_q) begin
          good_fint_q  <= fint_q;
          good_drift_q <= drift_q;
        end
      end
    end
  end

  // integrate decision, y taken before this update
  assign integrate = !unlock_fail_q &&
      !(y_q == StateMax && !iterm_q[AluW-1] && iterm_q != '0) &&
      !(y_q == StateMin && iterm_q[AluW-1]);

  // servo registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q         <= '0;
      pterm_q       <= '0;
      iterm_q       <= '0;
      gterm_q       <= '0;
      fint_q        <= '0;
      drift_q       <= '0;
      residue_q     <= '0;
      y_q           <= '0;
      y_clamp_q     <= 1'b0;
      i_clamp_q     <= 1'b0;
      d_clamp_q     <= 1'b0;
      lock_fail_q   <= 1'b0;
      unlock_fail_q <= 1'b0;
    end else if (change) begin
      if (loss) begin
        fint_q    <= good_fint_q;
        drift_q   <= good_drift_q;
        y_q       <= good_fint_q;
        pterm_q   <= '0;
        i_clamp_q <= 1'b0;
        d_clamp_q <= 1'b0;
        y_clamp_q <= 1'b0;
      end else if (enter_acquire && mode_q == MODE_SWEEP) begin
        y_q       <= fint_q;
        pterm_q   <= '0;
        y_clamp_q <= 1'b0;
      end else begin
        fint_q    <= y_q;
        pterm_q   <= '0;
        i_clamp_q <= 1'b0;
      end
    end else begin
      if (accept && (use_servo || use_sweep) && !drop_q) err_q <= pat_i.value;

      if (servo_wr && rbus_i.wr_addr == OP_ERR) err_q <= rbus_i.wr_data[ErrW-1:0];
      if (servo_wr && rbus_i.wr_addr == OP_PTERM) pterm_q <= rbus_i.wr_data;
      if (servo_wr && rbus_i.wr_addr == OP_ITERM) iterm_q <= rbus_i.wr_data;
      if (servo_wr && rbus_i.wr_addr == OP_GTERM) gterm_q <= rbus_i.wr_data;
      if (servo_wr && rbus_i.wr_addr == OP_LOCK_CMP) lock_fail_q <= rbus_i.wr_flags.neg;
      if (servo_wr && rbus_i.wr_addr == OP_UNLOCK_CMP) unlock_fail_q <= rbus_i.wr_flags.neg;

      if (servo_wr && rbus_i.wr_addr == OP_DRIFT && integrate) begin
        drift_q   <= rbus_i.wr_data;
        d_clamp_q <= rbus_i.wr_flags.sat;
      end

      if (drift_wr && rbus_i.wr_addr == OP_RESIDUE) residue_q <= rbus_i.wr_data[ResW-1:0];

      if (fint_wr) begin
        fint_q    <= rbus_i.wr_data[StateW-1:0];
        i_clamp_q <= rbus_i.wr_flags.sat;
      end

      if ((servo_wr || drift_wr) && rbus_i.wr_addr == OP_Y) begin
        y_q       <= rbus_i.wr_data[StateW-1:0];
        y_clamp_q <= rbus_i.wr_flags.sat;
      end
    end
  end
  // sweep registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q         <= '0;
      best_q          <= '0;
      offset_q        <= '0;
      mag_q           <= '0;
      best_off_q      <= '0;
      best_gt_q       <= 1'b0;
      min_neg_q       <= 1'b0;
      cand_q          <= '0;
      dwell_q         <= '0;
      sweep_close_q   <= 1'b0;
      sweep_last_q    <= 1'b0;
      sweep_end_q     <= 1'b0;
      sweep_restart_q <= 1'b0;
    end else if (change) begin
      offset_q        <= '0;
      mag_q           <= '0;
      cand_q          <= '0;
      dwell_q         <= '0;
      sweep_end_q     <= 1'b0;
      sweep_restart_q <= 1'b0;
    end else begin
      if (boundary) sweep_restart_q <= 1'b0;

      if (accept && use_sweep && !drop_q) begin
        sweep_close_q <= sweep_close;
        sweep_last_q  <= sweep_last;
      end

      if (sweep_wr && rbus_i.wr_addr == OP_LEVEL) level_q <= rbus_i.wr_data[ErrW-1:0];
      if (sweep_wr && rbus_i.wr_addr == OP_MIN_CMP) min_neg_q <= rbus_i.wr_flags.neg;

      if (sweep_wr && rbus_i.wr_addr == OP_BEST_CMP) begin
        best_gt_q <= !rbus_i.wr_flags.neg && !rbus_i.wr_flags.zero;
      end

      if (sweep_wr && rbus_i.wr_addr == OP_BEST && sweep_close_q && (cand_q == '0 || best_gt_q)) begin
        best_q     <= rbus_i.wr_data[ErrW-1:0];
        best_off_q <= offset_q;
      end

      if (sweep_wr && rbus_i.wr_addr == OP_MAG && sweep_close_q && !sweep_last_q) begin
        mag_q <= rbus_i.wr_data[StateW-1:0];
      end

      if (sweep_wr && rbus_i.wr_addr == OP_OFFSET && sweep_close_q && !sweep_last_q) begin
        offset_q <= rbus_i.wr_data[StateW-1:0];
      end

      // the last candidate returns the offset to 0 here rather than at the
      // boundary, so that a restarted sweep's first WORD already uses 0.
      if (sweep_done) begin
        if (!sweep_close_q) begin
          dwell_q <= dwell_q + 1'b1;
        end else if (!sweep_last_q) begin
          dwell_q <= '0;
          cand_q  <= cand_q + 1'b1;
        end else begin
          dwell_q         <= '0;
          cand_q          <= '0;
          mag_q           <= '0;
          offset_q        <= '0;
          sweep_end_q     <= !min_neg_q;
          sweep_restart_q <= min_neg_q;
        end
      end
    end
  end

  // outputs
  assign mode_o = mode_q;
  assign lock_o = lock_q;
  assign unlock_o = unlock_q;
  assign holdover_o = holdover_q;
  assign y_o = y_q;
  assign fint_o = fint_q;
  assign drift_o = drift_q;
  assign err_o = err_q;
  assign y_sat_o = y_clamp_q || y_q == StateMax || y_q == StateMin;
  assign i_sat_o = i_clamp_q || fint_q == StateMax || fint_q == StateMin;
  assign d_sat_o = d_clamp_q;

`ifndef SYNTHESIS
  localparam logic [AluW-1:0] DriftMax = {1'b0, {(AluW - 1) {1'b1}}};
  localparam logic [AluW-1:0] DriftMin = {1'b1, {(AluW - 1) {1'b0}}};

  logic owned_wr;
  logic state_wr;
  logic drift_latch;

  assign owned_wr = rbus_i.wr_valid && rbus_i.wr_addr >= OP_ERR && rbus_i.wr_addr <= OP_MIN_CMP;
  assign state_wr = (servo_wr || drift_wr || sweep_wr) && (rbus_i.wr_addr inside {OP_FINT, OP_Y});
  assign drift_latch = servo_wr && rbus_i.wr_addr == OP_DRIFT && integrate;

  a_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ));

  a_write_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owned_wr |-> job_q == JobRun);

  a_state_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_wr |-> rbus_i.wr_data[AluW-1:StateW-1] == '0 || rbus_i.wr_data[AluW-1:StateW-1] == '1);

  a_drift_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drift_latch && !rbus_i.wr_flags.sat |-> rbus_i.wr_data == drift_q + gterm_q);

  a_drift_clamp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drift_latch && rbus_i.wr_flags.sat |-> rbus_i.wr_data == DriftMax || rbus_i.wr_data == DriftMin);

  a_mode_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !boundary |=> $stable(mode_q));

  a_stop_in_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    boundary && cmd_i.stop |=> mode_q == MODE_IDLE && pending_q == '0);

  a_hold_no_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mode_q == MODE_HOLDOVER |-> pterm_q == '0);

  a_no_lock_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mode_q == MODE_SWEEP |-> !lock_o);

  a_lock_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_o |-> mode_q == MODE_LOCKED);

  a_holdover_no_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    change && !loss && (mode_q == MODE_HOLDOVER || mode_d == MODE_HOLDOVER) |=> $stable(
      y_q
  ));

  a_clear_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_o |-> boundary);
`endif

endmodule
