module tb_srv;
  import kfl_pkg::*;
  import srv_model_pkg::*;

  localparam int unsigned NumPorts = NumAluReq;
  localparam int unsigned SrvPort = AluPortSrv;
  localparam int MaxErrors = 40;
  localparam longint U48Max = (64'sd1 <<< 48) - 1;
  localparam longint S48Max = (64'sd1 <<< 47) - 1;
  localparam longint U32Max = 64'hFFFF_FFFF;
  localparam longint GainMax = (64'sd1 <<< GainW) - 1;

  // operands served by kfl_reg at the top
  typedef struct packed {
    logic [WordW-1:0] nominal;
    logic [GainW+ShiftW-1:0] kp;
    logic [GainW+ShiftW-1:0] ki;
    logic [GainW+ShiftW-1:0] kd;
    logic [31:0] lock_thr;
    logic [31:0] unlock_thr;
    logic [31:0] sweep_step;
    logic [31:0] sweep_min;
    logic [31:0] slew_rate;
    logic [SampW-1:0] n_det;
  } shadow_t;

  typedef struct {
    kfl_routine_e routine;
    logic [NumFlags-1:0] flags;
  } areq_t;

  logic clk;
  logic rst_n = 1'b1;

  kfl_srv_cfg_t cfg;
  logic clk_pol;
  kfl_ctrl_t ctrl;
  kfl_mode_cmd_t cmd;
  kfl_seq_evt_t evt;
  logic pat_valid;
  logic pat_ready;
  kfl_pat_rec_t pat;

  logic [NumPorts-1:0] alu_valid;
  logic [NumPorts-1:0] alu_ready;
  kfl_alu_req_t alu_req[NumPorts];
  kfl_alu_rsp_t alu_rsp[NumPorts];
  logic [NumPorts-1:0] tb_valid;
  kfl_alu_req_t tb_req[NumPorts];
  logic srv_valid;
  kfl_alu_req_t srv_req;
  kfl_rbus_req_t rbus_req;
  kfl_rbus_rsp_t rbus_rsp;
  kfl_rbus_rsp_t rbus_srv;
  kfl_rbus_rsp_t rbus_reg;
  shadow_t shadow;

  kfl_mode_e mode;
  logic clear;
  logic lock;
  logic unlock;
  logic holdover;
  logic [YW-1:0] y;
  logic [YW-1:0] fint;
  logic [AluW-1:0] drift;
  logic [LiaW-1:0] err;
  logic y_sat;
  logic i_sat;
  logic d_sat;

  kfl_alu #(
      .CFG   (KflCfgDefault),
      .NumReq(NumPorts),
      .req_t (kfl_alu_req_t),
      .rsp_t (kfl_alu_rsp_t),
      .rreq_t(kfl_rbus_req_t),
      .rrsp_t(kfl_rbus_rsp_t)
  ) u_alu (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(alu_valid),
      .req_ready_o(alu_ready),
      .req_i      (alu_req),
      .rsp_o      (alu_rsp),
      .rbus_o     (rbus_req),
      .rbus_i     (rbus_rsp)
  );

  kfl_srv #(
      .CFG   (KflCfgDefault),
      .cfg_t (kfl_srv_cfg_t),
      .evt_t (kfl_seq_evt_t),
      .pat_t (kfl_pat_rec_t),
      .req_t (kfl_alu_req_t),
      .rsp_t (kfl_alu_rsp_t),
      .rreq_t(kfl_rbus_req_t),
      .rrsp_t(kfl_rbus_rsp_t)
  ) u_srv (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cfg_i      (cfg),
      .clk_pol_i  (clk_pol),
      .ctrl_i     (ctrl),
      .cmd_i      (cmd),
      .evt_i      (evt),
      .pat_valid_i(pat_valid),
      .pat_ready_o(pat_ready),
      .pat_i      (pat),
      .req_valid_o(srv_valid),
      .req_ready_i(alu_ready[SrvPort]),
      .req_o      (srv_req),
      .rsp_i      (alu_rsp[SrvPort]),
      .rbus_i     (rbus_req),
      .rbus_o     (rbus_srv),
      .mode_o     (mode),
      .clear_o    (clear),
      .lock_o     (lock),
      .unlock_o   (unlock),
      .holdover_o (holdover),
      .y_o        (y),
      .fint_o     (fint),
      .drift_o    (drift),
      .err_o      (err),
      .y_sat_o    (y_sat),
      .i_sat_o    (i_sat),
      .d_sat_o    (d_sat)
  );

  // alu ports, the servo's own and the rest from the testbench
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      alu_valid[p] = (p == SrvPort) ? srv_valid : tb_valid[p];
      alu_req[p]   = (p == SrvPort) ? srv_req : tb_req[p];
    end
  end

  // register-bus lanes of kfl_reg
  function automatic logic [AluW-1:0] reg_lane(kfl_opnd_e a, shadow_t s);
    logic [AluW-1:0] v;
    case (a)
      OP_NOMINAL: v = s.nominal;
      OP_KP: v = AluW'(s.kp);
      OP_KI: v = AluW'(s.ki);
      OP_KD: v = AluW'(s.kd);
      OP_LOCK_THR: v = AluW'(s.lock_thr);
      OP_UNLOCK_THR: v = AluW'(s.unlock_thr);
      OP_SWEEP_STEP: v = AluW'(s.sweep_step);
      OP_SWEEP_MIN: v = {{(AluW - 32) {s.sweep_min[31]}}, s.sweep_min};
      OP_N_DET: v = AluW'(s.n_det);
      default: v = '0;
    endcase
    return v;
  endfunction

  always_comb begin
    rbus_reg.a = reg_lane(rbus_req.rd_a, shadow);
    rbus_reg.b = reg_lane(rbus_req.rd_b, shadow);
    rbus_reg.c = reg_lane(rbus_req.rd_c, shadow);
  end

  assign rbus_rsp.a = rbus_srv.a | rbus_reg.a;
  assign rbus_rsp.b = rbus_srv.b | rbus_reg.b;
  assign rbus_rsp.c = rbus_srv.c | rbus_reg.c;

  // the first edge waits until the state before reset has been read
  initial begin
    clk = 1'b0;
    #4;
    forever #1 clk = ~clk;
  end

  srv_model model;
  srv_model snapshot;
  srv_cfg_t staged;
  bit staged_new;

  string test_name;
  longint budget;
  longint tick;
  int errors;
  bit randinit;

  // monitor state
  bit srv_busy;
  int routines_left;
  bit pat_taken;
  longint settle_until;
  longint boundary_at;
  longint stopped_at;
  int cur_port;
  areq_t port_q[NumPorts][$];
  bit was_waiting;
  kfl_alu_req_t was_req;
  longint pat_wait;

  // expected WORD writes
  longint exp_int_next;
  longint exp_out_next;
  longint exp_slew_next;
  int word_writes;

  // servo writes of the routine in flight
  kfl_routine_e srv_routine;
  int srv_writes;

  // event ticks since the last boundary
  int seen_lock;
  int seen_unlock;
  int seen_holdover;
  int seen_clear;

  // results
  int n_patterns;
  int n_servo;
  int n_integ;
  int n_blocked_thr;
  int n_blocked_y;
  int n_drift;
  int n_sweep;
  int n_boundaries;
  int n_mode_changes;
  int n_d_sat_rise;
  int n_d_at_max;
  int n_d_at_min;
  int n_d_exact_limit;
  int n_i_at_limit;
  int n_y_at_limit;
  int n_lock;
  int n_loss;
  int n_sweep_ok;
  int n_sweep_fail;
  int n_word;
  int n_stopped_cmd;
  int n_alt_priority;
  int n_alt_entry;
  int n_alt_fault;
  int n_fault_cases;
  int n_priority_cases;
  int n_entry_cases;
  int n_late_cmd;
  int n_restore_sat;
  int n_resets;
  int n_srv_wait;
  longint d_peak;
  int mode_seen[5];
  bit last_d_sat;

  function automatic void fail(string message);
    errors++;
    $error("tick %0d: %s", tick, message);
    if (errors >= MaxErrors) begin
      $display("stopping after %0d errors", errors);
      $display("TEST FAILED (%0d errors)", errors);
      $finish;
    end
  endfunction

  function automatic longint sx(logic [AluW-1:0] v, int w);
    longint t;
    t = longint'({16'h0, v});
    t = t <<< (64 - w);
    return t >>> (64 - w);
  endfunction

  // shadows and controls, from the model's configuration
  function automatic logic [GainW+ShiftW-1:0] pack_gain(gain_t g);
    return {ShiftW'(g.shift), GainW'(g.mant)};
  endfunction

  function automatic void load_shadows(srv_cfg_t c);
    shadow.kp = pack_gain(c.kp);
    shadow.ki = pack_gain(c.ki);
    shadow.kd = pack_gain(c.kd);
    shadow.lock_thr = 32'(c.lock_thr);
    shadow.unlock_thr = 32'(c.unlock_thr);
    shadow.sweep_step = 32'(c.sweep_step);
    shadow.sweep_min = 32'(c.sweep_min);
    cfg.lock_cnt = CntW'(c.lock_cnt);
    cfg.unlock_cnt = CntW'(c.unlock_cnt);
    cfg.fault_cnt = CntW'(c.fault_cnt);
    cfg.sweep_span = 8'(c.span);
    cfg.sweep_dwell = 8'(c.dwell);
    clk_pol = c.clk_pol;
    ctrl.auto_hold = c.auto_hold;
    ctrl.auto_sweep = c.auto_sweep;
  endfunction

  // shadows load at the end of the apply tick, here the pattern's last
  function automatic void apply_staged();
    if (staged_new) begin
      model.c = staged;
      load_shadows(staged);
      staged_new = 1'b0;
    end
  endfunction

  // comparisons with the model

  function automatic void check_state(string where);
    longint yv;
    longint iv;
    longint dv;
    yv = sx(AluW'(y), YW);
    iv = sx(AluW'(fint), YW);
    dv = sx(drift, AluW);
    if (mode !== model.mode)
      fail($sformatf("%s: mode %s, expected %s", where, mode.name(), model.mode.name()));
    if ($isunknown(y) || yv != model.y)
      fail($sformatf("%s: y %0d (%h), expected %0d", where, yv, y, model.y));
    if ($isunknown(fint) || iv != model.i)
      fail($sformatf("%s: i %0d (%h), expected %0d", where, iv, fint, model.i));
    if ($isunknown(drift) || dv != model.d)
      fail($sformatf("%s: d %0d (%h), expected %0d", where, dv, drift, model.d));
    if (y_sat !== model.y_at_limit())
      fail($sformatf("%s: y_sat %b with y %0d", where, y_sat, model.y));
    if (i_sat !== model.i_at_limit())
      fail($sformatf("%s: i_sat %b with i %0d", where, i_sat, model.i));
    if (d_sat !== model.d_sat)
      fail($sformatf("%s: d_sat %b, expected %b (d %0d)", where, d_sat, model.d_sat, model.d));
    if (model.err_known && (err !== LiaW'(model.err)))
      fail($sformatf("%s: err %0d, expected %0d", where, sx(AluW'(err), LiaW), model.err));
  endfunction

  // offset of the event pulses from the last tick of the pattern
  longint event_tick[4];
  longint event_min[4];
  longint event_max[4];

  function automatic void check_events(string where);
    int seen[4];
    seen = '{seen_lock, seen_unlock, seen_holdover, seen_clear};
    for (int k = 0; k < 4; k++) begin
      if (seen[k] > 0 && boundary_at == tick) begin
        if (event_tick[k] - (tick - 1) < event_min[k]) event_min[k] = event_tick[k] - (tick - 1);
        if (event_tick[k] - (tick - 1) > event_max[k]) event_max[k] = event_tick[k] - (tick - 1);
      end
    end
    if (seen_lock != model.exp_lock)
      fail($sformatf("%s: lock_o high for %0d ticks, expected %0d", where, seen_lock,
                     model.exp_lock));
    if (seen_unlock != model.exp_unlock)
      fail($sformatf("%s: unlock_o high for %0d ticks, expected %0d", where, seen_unlock,
                     model.exp_unlock));
    if (seen_holdover != model.exp_holdover)
      fail($sformatf("%s: holdover_o high for %0d ticks, expected %0d", where, seen_holdover,
                     model.exp_holdover));
    if (!model.clear_free && seen_clear != model.exp_clear)
      fail($sformatf("%s: clear_o high for %0d ticks, expected %0d", where, seen_clear,
                     model.exp_clear));
    if (model.clear_free && seen_clear > 1)
      fail($sformatf("%s: clear_o high for %0d ticks", where, seen_clear));
    seen_lock = 0;
    seen_unlock = 0;
    seen_holdover = 0;
    seen_clear = 0;
  endfunction

  function automatic void count_state();
    if (model.d == DMax) n_d_at_max++;
    if (model.d == DMin) n_d_at_min++;
    if (iabs(model.d) > d_peak) d_peak = iabs(model.d);
    if (model.i_at_limit()) n_i_at_limit++;
    if (model.y_at_limit()) n_y_at_limit++;
    mode_seen[model.mode]++;
  endfunction

  // the model steps over the boundary in the tick of the change; where the outputs
  // differ from its reading, the other readings of the open points are tried
  function automatic void model_boundary();
    if (model.next_mode(model.winner(1'b1)) != model.next_mode(model.winner(1'b0)))
      n_priority_cases++;
    if (model.loss_due && model.good_alt && model.good_i != model.good_i_alt &&
        model.winner(1'b1) == CMD_NONE)
      n_entry_cases++;
    if (model.fault_due != model.fault_due_kept) n_fault_cases++;
    snapshot = new model;
    model.boundary(1'b0, 1'b0);
  endfunction

  function automatic bit agrees(srv_model m);
    return mode == m.mode && sx(AluW'(fint), YW) == m.i && sx(AluW'(y), YW) == m.y &&
        sx(drift, AluW) == m.d;
  endfunction

  function automatic void resolve_boundary(string where);
    srv_model trial;
    kfl_mode_e prior;
    prior = snapshot.mode;
    if (!agrees(model)) begin
      for (int k = 1; k < 8; k++) begin
        trial = new snapshot;
        trial.boundary(k[0], k[1], k[2]);
        if (trial.reading != "" && agrees(trial)) begin
          model = trial;
          if (k[0]) n_alt_priority++;
          if (k[1]) n_alt_entry++;
          if (k[2]) n_alt_fault++;
          $display("tick %0d: boundary follows the reading '%s'", tick, model.reading);
          break;
        end
      end
    end
    if (model.exp_lock != 0) n_lock++;
    if (prior == MODE_LOCKED && model.exp_unlock != 0) begin
      n_loss++;
      if (snapshot.d_sat) n_restore_sat++;
    end
    if (model.mode != prior) n_mode_changes++;
    check_state(where);
    check_events(where);
    count_state();
  endfunction

  // expected bus writes of the servo routine just granted
  function automatic void srv_write(kfl_opnd_e a, logic [AluW-1:0] data);
    longint want;
    bit known;
    known = 1'b1;
    case (srv_routine)
      R_SERVO: begin
        case (a)
          OP_ERR: want = model.wr_err;
          OP_PTERM: want = model.wr_p;
          OP_ITERM: want = model.wr_i;
          OP_GTERM: want = model.wr_g;
          OP_FINT: want = model.wr_fint;
          OP_DRIFT: want = model.wr_drift;
          OP_Y: want = model.wr_y;
          default: known = 1'b0;
        endcase
      end
      R_DRIFT: begin
        case (a)
          OP_FINT: want = model.wr_fint;
          OP_Y: want = model.wr_y;
          OP_RESIDUE: begin
            known = 1'b0;
            if (data[15:0] !== 16'(model.wr_residue))
              fail($sformatf("DRIFT residue %h, expected %h", data[15:0], 16'(model.wr_residue)));
          end
          default: known = 1'b0;
        endcase
      end
      R_SWEEP: begin
        if (a == OP_LEVEL) want = model.wr_level;
        else known = 1'b0;
      end
      default: known = 1'b0;
    endcase
    if (known) begin
      srv_writes++;
      if (data !== AluW'(want))
        fail($sformatf("%s wrote %s %0d, expected %0d", srv_routine.name(), a.name(),
                       sx(data, AluW), want));
    end
  endfunction

  function automatic void word_write(kfl_opnd_e a, logic [AluW-1:0] data);
    case (a)
      OP_INT_NEXT: begin
        word_writes++;
        if (data !== AluW'(exp_int_next))
          fail($sformatf("WORD INT_NEXT %h, expected %h", data, AluW'(exp_int_next)));
      end
      OP_OUT_NEXT: begin
        word_writes++;
        if (data !== AluW'(exp_out_next))
          fail($sformatf("WORD OUT_NEXT %h, expected %h", data, AluW'(exp_out_next)));
      end
      OP_SLEW_NEXT: begin
        word_writes++;
        if (data !== AluW'(exp_slew_next))
          fail($sformatf("WORD SLEW_NEXT %h, expected %h", data, AluW'(exp_slew_next)));
      end
      default: ;
    endcase
  endfunction

  // WORD reads y and the detuning or sweep offset from the servo
  function automatic void expect_word(logic [NumFlags-1:0] flags);
    longint t0;
    longint det;
    longint nominal;
    nominal = longint'({16'h0, shadow.nominal});
    det = (model.mode == MODE_SWEEP) ? model.offset : longint'({32'h0, cfg.delta});
    t0 = clamp(nominal + model.y, 0, U48Max);
    exp_int_next = clamp(t0 + (flags[FlagNeg] ? -det : det), 0, U48Max);
    exp_out_next = model.y;
    exp_slew_next = model.y;
    word_writes = 0;
  endfunction

  function automatic void srv_grant();
    step_t s;
    if (model.steps.size() == 0) begin
      fail($sformatf("servo requested %s with no routine due", srv_req.routine.name()));
      srv_routine = srv_req.routine;
      return;
    end
    s = model.steps.pop_front();
    srv_routine = s.routine;
    srv_writes = 0;
    if (srv_req.routine !== s.routine) begin
      fail($sformatf("servo requested %s, expected %s", srv_req.routine.name(), s.routine.name()));
      return;
    end
    if ((srv_req.flags & s.care) !== (s.flags & s.care))
      fail($sformatf("%s flags %b, expected %b under mask %b", s.routine.name(), srv_req.flags,
                     s.flags, s.care));
    case (s.routine)
      R_SERVO: begin
        model.servo();
        n_servo++;
        if (model.last_integ) n_integ++;
        else if (iabs(model.wr_err) > model.c.unlock_thr) n_blocked_thr++;
        else n_blocked_y++;
      end
      R_DRIFT: begin
        model.drift();
        n_drift++;
      end
      R_SWEEP: begin
        model.sweep();
        n_sweep++;
        if (model.sweep_end && model.sweep_ok) n_sweep_ok++;
        if (model.sweep_end && !model.sweep_ok) n_sweep_fail++;
      end
      default: ;
    endcase
  endfunction

  function automatic void srv_done();
    if (srv_routine == R_SERVO && srv_writes != 7)
      fail($sformatf("SERVO made %0d of its 7 checked writes", srv_writes));
    if (srv_routine == R_DRIFT && srv_writes != 2)
      fail($sformatf("DRIFT made %0d of its 2 checked writes", srv_writes));
    if (routines_left > 0) routines_left--;
    if (srv_routine == R_SERVO && model.d_sat && !last_d_sat) n_d_sat_rise++;
    if (srv_routine == R_SERVO) last_d_sat = model.d_sat;
    if (srv_routine == R_SERVO && model.last_integ && !model.d_sat &&
        (model.d == DMax || model.d == DMin))
      n_d_exact_limit++;
  endfunction

  logic [AluW-1:0] lane_data[3];
  kfl_opnd_e lane_addr[3];
  kfl_opnd_e prev_addr[3];

  function automatic bit srv_owned(kfl_opnd_e a);
    return a >= OP_ERR && a <= OP_MIN_CMP;
  endfunction

  // sampled at every rising edge, for the tick that ends there
  always @(posedge clk) begin
    if (rst_n) monitor();
  end

  function automatic void monitor();
    tick++;
    if (tick > budget) $fatal(1, "watchdog: %s ran past its budget of %0d ticks", test_name, budget);

    if ($isunknown({mode, clear, lock, unlock, holdover, pat_ready, srv_valid, y_sat, i_sat, d_sat}))
      fail("servo output unknown");
    if (lock === 1'b1) event_tick[0] = tick;
    if (unlock === 1'b1) event_tick[1] = tick;
    if (holdover === 1'b1) event_tick[2] = tick;
    if (clear === 1'b1) event_tick[3] = tick;
    if (lock === 1'b1) seen_lock++;
    if (unlock === 1'b1) seen_unlock++;
    if (holdover === 1'b1) seen_holdover++;
    if (clear === 1'b1) seen_clear++;

    // mode changes and commands with the sequencer stopped
    if (boundary_at == tick) begin
      resolve_boundary("after the pattern boundary");
      n_boundaries++;
    end
    if (stopped_at == tick) begin
      model_boundary();
      resolve_boundary("after a command with the sequencer stopped");
      stopped_at = 0;
    end

    // state between routines
    if (!srv_busy && tick >= settle_until) check_state("between routines");
    else if (mode !== model.mode && tick >= settle_until)
      fail($sformatf("mode %s changed to %s inside a pattern", model.mode.name(), mode.name()));

    // lanes of operands the servo does not own read as zero
    lane_data = '{rbus_srv.a, rbus_srv.b, rbus_srv.c};
    lane_addr = '{rbus_req.rd_a, rbus_req.rd_b, rbus_req.rd_c};
    for (int k = 0; k < 3; k++) begin
      if (!srv_owned(lane_addr[k]) && !srv_owned(prev_addr[k]) && lane_data[k] !== '0)
        fail($sformatf("servo drives %h on read lane %0d for %s", lane_data[k], k,
                       lane_addr[k].name()));
      prev_addr[k] = lane_addr[k];
    end

    // request handshake of the servo
    if (was_waiting && (!srv_valid || srv_req != was_req))
      fail("servo dropped or changed a waiting request");
    was_waiting = srv_valid && !alu_ready[SrvPort];
    if (was_waiting) n_srv_wait++;
    was_req = srv_req;

    // bus writes
    if (rbus_req.wr_valid) begin
      if (cur_port == SrvPort) srv_write(rbus_req.wr_addr, rbus_req.wr_data);
      else if (cur_port == AluPortWord) word_write(rbus_req.wr_addr, rbus_req.wr_data);
    end

    // done
    for (int p = 0; p < NumPorts; p++) begin
      if (alu_rsp[p].done) begin
        if (p != cur_port) fail($sformatf("done on port %0d, running port %0d", p, cur_port));
        if (p == SrvPort) begin
          srv_done();
          srv_busy = 1'b0;
        end
        if (p == AluPortWord && word_writes != 3)
          fail($sformatf("WORD made %0d of its 3 writes", word_writes));
        cur_port = -1;
      end
    end

    // grant
    for (int p = 0; p < NumPorts; p++) begin
      if (alu_ready[p] && alu_valid[p]) begin
        cur_port = p;
        if (p == SrvPort) begin
          srv_busy = 1'b1;
          srv_grant();
        end else begin
          if (p == AluPortWord) begin
            expect_word(tb_req[p].flags);
            n_word++;
          end
          void'(port_q[p].pop_front());
        end
      end
    end

    // pattern record
    if (pat_valid && pat_ready) begin
      model.record(pat.valid, pat.period, sx(AluW'(pat.value), LiaW));
      routines_left = model.steps.size();
      pat_taken = 1'b1;
      n_patterns++;
    end
    if (pat_valid && !pat_ready) begin
      pat_wait++;
      if (pat_wait > 400) fail("pattern record not taken within 400 ticks");
    end else begin
      pat_wait = 0;
    end

    // commands and the pattern boundary
    // a command seen in a boundary tick takes effect at the end of that tick
    if (cmd != '0) begin
      model.command(cmd.go, cmd.hold, cmd.sweep, cmd.stop);
      if (evt.pattern_last) n_late_cmd++;
      if (!evt.running) begin
        stopped_at = tick + 1;
        settle_until = tick + 1;
        n_stopped_cmd++;
      end
    end
    if (evt.pattern_last) begin
      model_boundary();
      boundary_at = tick + 1;
    end
  endfunction

  // present the head of each testbench port queue
  always @(negedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (p != SrvPort && rst_n && port_q[p].size() > 0) begin
        tb_valid[p] = 1'b1;
        tb_req[p] = '{routine: port_q[p][0].routine, flags: port_q[p][0].flags};
      end else begin
        tb_valid[p] = 1'b0;
        tb_req[p] = '{routine: R_WORD, flags: '0};
      end
    end
  end

  // stimulus

  int cyc_min;
  int cyc_max;
  int slack_max;
  bit word_on;
  int block_pct;
  bit sat_mode;
  int run_left;
  longint run_sign;
  longint pat_tick;
  cmd_e cmd_q[$];
  int cmd_pos[$];
  cmd_e last_tick_cmd;
  cmd_e first_tick_cmd;

  task automatic next_tick();
    bit after_last;
    @(negedge clk);
    after_last = evt.pattern_last;
    evt.cycle_start = 1'b0;
    evt.load = 1'b0;
    evt.dead_start = 1'b0;
    evt.pattern_last = 1'b0;
    cmd = '0;
    pat_tick++;
    if (cmd_pos.size() > 0 && cmd_pos[0] == pat_tick) begin
      void'(cmd_pos.pop_front());
      cmd = cmd_bits(cmd_q.pop_front());
    end
    if (after_last && first_tick_cmd != CMD_NONE) begin
      cmd = cmd_bits(first_tick_cmd);
      first_tick_cmd = CMD_NONE;
    end
  endtask

  function automatic kfl_mode_cmd_t cmd_bits(cmd_e c);
    kfl_mode_cmd_t v;
    v = '0;
    case (c)
      CMD_GO: v.go = 1'b1;
      CMD_SWEEP: v.sweep = 1'b1;
      CMD_HOLD: v.hold = 1'b1;
      CMD_STOP: v.stop = 1'b1;
      default: ;
    endcase
    return v;
  endfunction

  function automatic void push_cmd(cmd_e c, int pos);
    cmd_q.push_back(c);
    cmd_pos.push_back(pos);
  endfunction

  function automatic void queue_blocker();
    int p;
    areq_t e;
    case ($urandom_range(0, 3))
      0: p = AluPortClkWin;
      1: p = AluPortLasWin;
      2: p = AluPortLasSrv;
      default: p = AluPortCheck;
    endcase
    case (p)
      AluPortClkWin: e.routine = R_CLK_WIN;
      AluPortLasWin: e.routine = R_LAS_WIN;
      AluPortLasSrv: e.routine = R_LAS_SRV;
      default: e.routine = R_CHECK;
    endcase
    e.flags = 4'($urandom_range(0, 15));
    port_q[p].push_back(e);
  endfunction

  function automatic bit alu_quiet();
    for (int p = 0; p < NumPorts; p++) if (p != SrvPort && port_q[p].size() > 0) return 1'b0;
    return cur_port < 0;
  endfunction

  task automatic start_cycle(int step);
    areq_t w;
    next_tick();
    if (step == 0) apply_staged();
    evt.running = 1'b1;
    evt.phase = PH_GUARD;
    evt.step = 2'(step);
    evt.cycle_start = 1'b1;
    if (word_on) begin
      w.routine = R_WORD;
      w.flags = '0;
      w.flags[FlagNeg] = (step == 1 || step == 2) && model.mode != MODE_SWEEP;
      port_q[AluPortWord].push_back(w);
    end
    if (block_pct > 0 && $urandom_range(0, 99) < block_pct) queue_blocker();
  endtask

  // four cycles with one record in the last DEAD, then the pattern's last tick
  task automatic run_pattern(bit valid, bit period, longint value);
    int len;
    pat_tick = 0;
    for (int step = 0; step < 4; step++) begin
      len = $urandom_range(cyc_min, cyc_max);
      start_cycle(step);
      if (step < 3) begin
        repeat (len - 1) next_tick();
      end else begin
        repeat (2) next_tick();
        while (port_q[AluPortWord].size() > 0 || cur_port == AluPortWord) next_tick();
        evt.phase = PH_DEAD;
        evt.dead_start = 1'b1;
        if (block_pct > 0 && $urandom_range(0, 99) < block_pct) queue_blocker();
        pat.valid = valid;
        pat.period = period;
        pat.value = LiaW'(value);
        pat_valid = 1'b1;
        pat_taken = 1'b0;
        next_tick();
        while (!pat_taken) next_tick();
        pat_valid = 1'b0;
        pat = '0;
        while (routines_left > 0 || srv_busy) next_tick();
        repeat ($urandom_range(0, slack_max)) next_tick();
        // commands planned past the end go in before the last tick
        while (cmd_pos.size() > 0) begin
          cmd_pos[0] = pat_tick + 1;
          next_tick();
        end
        next_tick();
        evt.pattern_last = 1'b1;
        if (last_tick_cmd != CMD_NONE) begin
          cmd = cmd_bits(last_tick_cmd);
          last_tick_cmd = CMD_NONE;
        end
      end
    end
  endtask

  // a command while the sequencer is stopped
  task automatic run_stopped_command(cmd_e c);
    next_tick();
    apply_staged();
    cmd = cmd_bits(c);
    repeat (4) next_tick();
  endtask

  task automatic run_stop(int ticks);
    next_tick();
    apply_staged();
    evt = '0;
    evt.phase = PH_IDLE;
    repeat (ticks) next_tick();
  endtask

  // cycles of a pattern that the sequencer stops before its end, so no record
  task automatic run_partial(int cycles);
    pat_tick = 0;
    for (int step = 0; step < cycles; step++) begin
      start_cycle(step);
      repeat ($urandom_range(cyc_min, cyc_max) - 1) next_tick();
    end
    while (!alu_quiet()) next_tick();
    run_stop(3);
  endtask

  // staged values load at the next pattern boundary, or at once with the sequencer stopped
  function automatic void configure();
    staged_new = 1'b1;
  endfunction

  function automatic void set_gain(ref gain_t g, input longint mant, input int shift);
    g.mant = mant;
    g.shift = shift;
  endfunction

  task automatic wait_quiet();
    while (!alu_quiet() || srv_busy) next_tick();
    repeat (2) next_tick();
  endtask

  function automatic void expect_true(bit cond, string what);
    if (!cond) fail(what);
  endfunction

  // directed tests hand their steps to one process, so that Verilator expands the pattern
  // task in a few places rather than at every call; inlining every call gave one source
  // file of 8.6 MB that took many minutes to compile
  typedef enum int {
    JOB_PATTERN,
    JOB_STOPPED_CMD,
    JOB_STOP,
    JOB_PARTIAL
  } job_e;

  job_e job_kind;
  bit job_valid;
  bit job_period;
  longint job_value;
  cmd_e job_cmd;
  int job_count;
  bit job_pending;

  initial begin
    job_pending = 1'b0;
    forever begin
      wait (job_pending);
      case (job_kind)
        JOB_PATTERN: begin
          run_pattern(job_valid, job_period, job_value);
          // the model passes the boundary at the next edge
          next_tick();
        end
        JOB_STOPPED_CMD: run_stopped_command(job_cmd);
        JOB_STOP: run_stop(job_count);
        default: run_partial(job_count);
      endcase
      job_pending = 1'b0;
    end
  end

  task automatic run_job(job_e kind);
    job_kind = kind;
    job_pending = 1'b1;
    wait (!job_pending);
  endtask

  task automatic pattern(bit valid, bit period, longint value);
    job_valid = valid;
    job_period = period;
    job_value = value;
    run_job(JOB_PATTERN);
  endtask

  task automatic stopped_command(cmd_e c);
    job_cmd = c;
    run_job(JOB_STOPPED_CMD);
  endtask

  task automatic stop_sequencer(int ticks);
    job_count = ticks;
    run_job(JOB_STOP);
  endtask

  task automatic partial_pattern(int cycles);
    job_count = cycles;
    run_job(JOB_PARTIAL);
  endtask

  task automatic pattern_checked(longint value, string what);
    int prior;
    prior = errors;
    pattern(1'b1, 1'b1, value);
    if (errors != prior) $display("in the pattern: %s", what);
  endtask

  // d into both limits, reversal, one G step out, exact landing, anti-windup, threshold
  task automatic test_d_sat();
    longint e;
    longint prior;
    longint g;
    int n;
    staged.lock_thr = 0;
    staged.unlock_thr = U32Max;
    staged.lock_cnt = 255;
    set_gain(staged.kp, 0, 18);
    set_gain(staged.ki, 0, 18);
    set_gain(staged.kd, GainMax, 18);
    configure();
    stopped_command(CMD_GO);
    expect_true(model.mode == MODE_ACQUIRE, "GO with the sequencer stopped left the model idle");

    // ramp to the upper limit at the largest error that still integrates
    e = U32Max;
    g = term(e, staged.kd);
    n = 0;
    while (model.d + g <= DMax && n < 2000) begin
      pattern_checked(e, "ramp up");
      n++;
    end
    expect_true(!model.d_sat, "D_SAT set before the limit");
    pattern_checked(e, "clamp at the upper limit");
    expect_true(model.d == DMax && model.d_sat, "d did not clamp at 2^47-1");
    pattern_checked(e, "second clamp at the upper limit");
    pattern_checked(EMax, "largest error above UNLOCK_THR at the limit");
    // the write of d that is not latched is not clamped here, so D_SAT stays set
    pattern_checked(EMin, "most negative error above UNLOCK_THR at the limit");
    expect_true(model.d == DMax && model.d_sat, "D_SAT did not hold without integration");

    // reverse: out of the limit by exactly one G step
    e = -U32Max;
    prior = model.d;
    pattern_checked(e, "reversal at the upper limit");
    expect_true(model.d == DMax + term(e, staged.kd) && prior == DMax,
                "d did not leave the upper limit by one G step");

    // ramp to the lower limit
    n = 0;
    g = term(e, staged.kd);
    while (model.d + g >= DMin && n < 4000) begin
      pattern_checked(e, "ramp down");
      n++;
    end
    pattern_checked(e, "clamp at the lower limit");
    expect_true(model.d == DMin && model.d_sat, "d did not clamp at -2^47");
    pattern_checked(-U32Max + 1, "second clamp at the lower limit");
    pattern_checked(EMin, "most negative error at the lower limit");
    pattern_checked(EMax, "largest error at the lower limit");
    expect_true(model.d == DMin && model.d_sat, "D_SAT did not hold without integration");
    pattern_checked(U32Max, "reversal at the lower limit");
    expect_true(model.d == DMin + term(U32Max, staged.kd), "d did not leave the lower limit by one G step");

    // land exactly on the upper limit: no clamp, so D_SAT stays clear
    while (DMax - model.d > (longint'(1) <<< 37)) pattern_checked(U32Max, "approach");
    set_gain(staged.kd, longint'(1) <<< 23, 18);
    configure();
    e = (DMax - model.d) / 32;
    if (e > 0) pattern_checked(e, "approach by 32 e");
    set_gain(staged.kd, longint'(1) <<< 18, 18);
    configure();
    while (model.d < DMax) begin
      e = DMax - model.d;
      if (e > U32Max) e = U32Max;
      pattern_checked(e, "exact landing");
    end
    expect_true(model.d == DMax && !model.d_sat, "d did not land on the limit without a clamp");
    // the write of d that is not latched would clamp, so D_SAT stays clear
    pattern_checked(EMax, "error above UNLOCK_THR with d on the limit");
    expect_true(model.d == DMax && !model.d_sat, "D_SAT changed without integration");
    pattern_checked(1, "one code past the limit");
    expect_true(model.d_sat, "one code past the limit did not set D_SAT");
    pattern_checked(-1, "one code back");
    expect_true(model.d == DMax - 1 && !model.d_sat, "one code back did not leave the limit");

    // no integration above UNLOCK_THR, integration at it
    staged.unlock_thr = 1000;
    set_gain(staged.kd, GainMax, 18);
    configure();
    prior = model.d;
    pattern_checked(1001, "one above UNLOCK_THR");
    pattern_checked(-1001, "one below -UNLOCK_THR");
    pattern_checked(EMax, "largest error");
    pattern_checked(EMin, "most negative error");
    expect_true(model.d == prior, "d moved with the error above UNLOCK_THR");
    pattern_checked(-1000, "at -UNLOCK_THR");
    pattern_checked(1000, "at UNLOCK_THR");
    staged.unlock_thr = 0;
    configure();
    pattern_checked(1, "UNLOCK_THR 0, error 1");
    pattern_checked(0, "UNLOCK_THR 0, error 0");

    // polarity: -(-2^35) saturates to 2^35-1, above any UNLOCK_THR
    staged.clk_pol = 1'b1;
    staged.unlock_thr = U32Max;
    configure();
    pattern_checked(EMin, "inverted most negative value");
    pattern_checked(-U32Max, "inverted value");
    staged.clk_pol = 1'b0;
    configure();

    // anti-windup of d: y at the upper limit and I > 0 stops d as well as i
    set_gain(staged.ki, 1, 18);
    set_gain(staged.kd, GainMax, 30);
    configure();
    n = 0;
    while (model.y != YMax && n < 200) begin
      pattern_checked(U32Max, "drive y to its upper limit");
      n++;
    end
    expect_true(model.y == YMax, "y did not reach its upper limit");
    prior = model.d;
    pattern_checked(U32Max, "I > 0 with y at the upper limit");
    expect_true(!model.last_integ && model.d == prior, "d integrated with y at the limit and I > 0");
    pattern_checked(-U32Max, "I < 0 with y at the upper limit");
    expect_true(model.last_integ, "no integration with I < 0 at the upper limit");

    // and at the lower limit
    set_gain(staged.kd, GainMax, 18);
    configure();
    n = 0;
    while (model.y != YMin && n < 3000) begin
      pattern_checked(-U32Max, "drive y to its lower limit");
      n++;
    end
    expect_true(model.y == YMin, "y did not reach its lower limit");
    prior = model.d;
    pattern_checked(-U32Max, "I < 0 with y at the lower limit");
    expect_true(!model.last_integ, "integration with y at the lower limit and I < 0");
    pattern_checked(5, "I = 0 with y at the lower limit");
    pattern_checked(U32Max, "I > 0 with y at the lower limit");

    // the same limits in LOCKED, with I = 0 so that the limit of y does not stop d
    staged.lock_thr = U32Max;
    staged.lock_cnt = 1;
    set_gain(staged.ki, 0, 18);
    configure();
    pattern_checked(-U32Max, "lock");
    expect_true(model.mode == MODE_LOCKED, "no lock with LOCK_THR at its largest");
    n = 0;
    while (!(model.d == DMin && model.d_sat) && n < 1000) begin
      pattern_checked(-U32Max, "locked, towards the lower limit");
      n++;
    end
    pattern_checked(-U32Max, "locked at the lower limit");
    expect_true(model.d == DMin && model.d_sat, "d not clamped at the lower limit in LOCKED");

    // loss of lock restores the clamped d, and D_SAT clears
    staged.lock_thr = 100;
    staged.unlock_thr = 1000;
    staged.unlock_cnt = 1;
    configure();
    pattern_checked(-U32Max, "loss of lock at the lower limit");
    expect_true(model.mode == MODE_ACQUIRE && model.d == DMin, "no restore of d at its limit");
    staged.unlock_thr = U32Max;
    configure();
    pattern_checked(-U32Max, "clamp again after the restore");
    push_cmd(CMD_HOLD, 5);
    pattern_checked(-U32Max, "hold");
    repeat (2) pattern(1'b0, 1'b0, 0);
  endtask

  // i and y into both limits with the error reversing
  task automatic test_iy_sat();
    longint e;
    int n;
    staged.lock_thr = 0;
    staged.unlock_thr = U32Max;
    staged.lock_cnt = 255;
    set_gain(staged.kp, 0, 18);
    set_gain(staged.ki, GainMax, 18);
    set_gain(staged.kd, 0, 18);
    configure();
    stopped_command(CMD_GO);

    // i in one step to the upper limit, held there, then one I step out
    pattern_checked(U32Max, "i to the upper limit");
    expect_true(model.i == YMax && model.y == YMax, "i and y not at the upper limit");
    pattern_checked(U32Max, "held by anti-windup at the upper limit");
    e = -(longint'(1) <<< 20);
    pattern_checked(e, "reversal at the upper limit");
    expect_true(model.i == YMax + term(e, staged.ki), "i did not leave the upper limit by one I step");
    pattern_checked(-U32Max, "i to the lower limit");
    expect_true(model.i == YMin, "i not at the lower limit");
    pattern_checked(-U32Max, "held at the lower limit");
    e = longint'(1) <<< 20;
    pattern_checked(e, "reversal at the lower limit");
    expect_true(model.i == YMin + term(e, staged.ki), "i did not leave the lower limit by one I step");

    // y at the limit through P while i stays inside
    set_gain(staged.kp, GainMax, 18);
    set_gain(staged.ki, 1, 40);
    configure();
    pattern_checked(U32Max, "y through P");
    expect_true(model.y == YMax && !model.i_at_limit(), "y not clamped by P alone");
    pattern_checked(-U32Max, "P reversed");
    expect_true(model.y == YMin, "y not clamped at the lower limit by P");
    pattern_checked(0, "P zero");
    pattern_checked(1000, "small P");

    // i saturated by the drift and y by P, reversal of both
    set_gain(staged.kd, GainMax, 18);
    set_gain(staged.ki, GainMax, 20);
    configure();
    n = 0;
    while (!model.i_at_limit() && n < 100) begin
      pattern_checked(U32Max, "drift into the limit");
      n++;
    end
    repeat (3) pattern_checked(U32Max, "held at the limit");
    pattern_checked(-U32Max, "reversal of i, y and d");
    pattern_checked(-U32Max, "second step after the reversal");

    // holdover at the limit: DRIFT alone keeps i clamped
    push_cmd(CMD_HOLD, 3);
    pattern_checked(U32Max, "hold at the limit");
    repeat (4) pattern(1'b1, 1'b0, 0);
    push_cmd(CMD_GO, 3);
    pattern(1'b1, 1'b0, 0);
    repeat (3) pattern_checked(-U32Max, "acquire again");
  endtask

  // mode commands, the lock detector, loss of lock, faults and the sweep
  task automatic test_modes();
    staged.lock_thr = 100;
    staged.unlock_thr = 1000;
    staged.lock_cnt = 2;
    staged.unlock_cnt = 2;
    staged.fault_cnt = 2;
    set_gain(staged.kp, 1 << 20, 22);
    set_gain(staged.ki, 1 << 20, 24);
    set_gain(staged.kd, 1 << 20, 40);
    staged.sweep_step = 5000;
    staged.sweep_min = 10;
    staged.span = 2;
    staged.dwell = 2;
    configure();

    // commands that do not apply in IDLE
    push_cmd(CMD_HOLD, 3);
    pattern(1'b1, 1'b1, 50);
    push_cmd(CMD_SWEEP, 3);
    pattern(1'b1, 1'b1, 50);
    expect_true(model.mode == MODE_IDLE, "HOLD or SWEEP left IDLE");

    // GO, lock, loss of lock to ACQUIRE with the restore
    push_cmd(CMD_GO, 10);
    pattern(1'b1, 1'b1, 50);
    pattern(1'b1, 1'b1, 60);
    pattern(1'b1, 1'b1, -70);
    expect_true(model.mode == MODE_LOCKED, "no lock after two passing updates");
    pattern(1'b1, 1'b1, 90);
    pattern(1'b1, 1'b0, 0);
    pattern(1'b1, 1'b1, 500);
    pattern(1'b1, 1'b1, 5000);
    pattern(1'b1, 1'b1, -5000);
    expect_true(model.mode == MODE_ACQUIRE, "no loss of lock after two failing updates");

    // lock again, lose it with AUTO_HOLD, then GO
    pattern(1'b1, 1'b1, 10);
    pattern(1'b1, 1'b1, 10);
    pattern(1'b1, 1'b1, 4000);
    staged.auto_hold = 1'b1;
    configure();
    pattern(1'b1, 1'b1, 4000);
    expect_true(model.mode == MODE_HOLDOVER, "loss of lock with AUTO_HOLD did not hold");
    pattern(1'b0, 1'b0, 0);
    pattern(1'b1, 1'b1, 10);
    push_cmd(CMD_GO, 40);
    pattern(1'b1, 1'b0, 0);

    // faults with AUTO_HOLD, then an invalid pattern breaking the count
    pattern(1'b0, 1'b0, 0);
    pattern(1'b1, 1'b0, 0);
    pattern(1'b0, 1'b0, 0);
    pattern(1'b0, 1'b0, 0);
    expect_true(model.mode == MODE_HOLDOVER, "two invalid patterns with AUTO_HOLD did not hold");
    staged.auto_hold = 1'b0;
    staged.auto_sweep = 1'b1;
    configure();
    push_cmd(CMD_GO, 5);
    pattern(1'b1, 1'b0, 0);

    // loss of lock with AUTO_SWEEP, then a successful sweep
    pattern(1'b1, 1'b1, 0);
    pattern(1'b1, 1'b1, 0);
    pattern(1'b1, 1'b1, 2000);
    pattern(1'b1, 1'b1, -2000);
    expect_true(model.mode == MODE_SWEEP, "loss of lock with AUTO_SWEEP did not sweep");
    for (int c = 0; c < 5; c++) begin
      pattern(1'b1, 1'b1, 100 + 10 * c);
      if (c == 2) pattern(1'b0, 1'b0, 0);
      pattern(1'b1, 1'b1, 100 + 10 * c);
    end
    expect_true(model.mode == MODE_ACQUIRE, "sweep did not end in ACQUIRE");

    // a failing sweep restarts with UNLOCK, a SWEEP command restarts it too
    staged.sweep_min = 1000000;
    configure();
    push_cmd(CMD_SWEEP, 7);
    pattern(1'b1, 1'b1, 0);
    repeat (10) pattern(1'b1, 1'b1, 500);
    expect_true(model.mode == MODE_SWEEP, "failing sweep left SWEEP");
    pattern(1'b1, 1'b1, 500);
    push_cmd(CMD_SWEEP, 5);
    pattern(1'b1, 1'b1, 500);
    repeat (3) pattern(1'b1, 1'b1, 700);

    // command and sweep end at one boundary: the command wins
    staged.sweep_min = -100;
    configure();
    repeat (7) pattern(1'b1, 1'b1, 300);
    push_cmd(CMD_HOLD, 8);
    pattern(1'b1, 1'b1, 300);
    expect_true(model.mode == MODE_HOLDOVER, "HOLD did not win over the sweep end");

    // priorities of commands pending together
    push_cmd(CMD_GO, 3);
    push_cmd(CMD_SWEEP, 9);
    pattern(1'b1, 1'b0, 0);
    expect_true(model.mode == MODE_SWEEP, "SWEEP did not win over GO");
    push_cmd(CMD_GO, 3);
    push_cmd(CMD_SWEEP, 6);
    push_cmd(CMD_HOLD, 9);
    pattern(1'b1, 1'b1, 0);
    expect_true(model.mode == MODE_HOLDOVER, "HOLD did not win over SWEEP and GO");
    push_cmd(CMD_GO, 3);
    pattern(1'b1, 1'b0, 0);
    push_cmd(CMD_HOLD, 3);
    push_cmd(CMD_STOP, 6);
    push_cmd(CMD_SWEEP, 9);
    pattern(1'b1, 1'b1, 0);
    expect_true(model.mode == MODE_IDLE, "STOP did not win");

    // command and loss of lock at one boundary: no restore, no UNLOCK
    staged.auto_sweep = 1'b0;
    configure();
    push_cmd(CMD_GO, 3);
    pattern(1'b1, 1'b0, 0);
    pattern(1'b1, 1'b1, 5);
    pattern(1'b1, 1'b1, 5);
    pattern(1'b1, 1'b1, 3000);
    push_cmd(CMD_HOLD, 3);
    pattern(1'b1, 1'b1, 3000);
    expect_true(model.mode == MODE_HOLDOVER, "HOLD did not win over the loss of lock");

    // commands with the sequencer stopped, and a pattern cut short
    stop_sequencer(5);
    stopped_command(CMD_GO);
    stopped_command(CMD_SWEEP);
    stopped_command(CMD_HOLD);
    stopped_command(CMD_GO);
    stopped_command(CMD_STOP);
    stopped_command(CMD_HOLD);
    stopped_command(CMD_GO);
    partial_pattern(2);
    pattern(1'b1, 1'b1, 20);
    push_cmd(CMD_STOP, 4);
    pattern(1'b1, 1'b1, 20);

    // sets whose first command does not apply: HOLD and GO in HOLDOVER, SWEEP and GO in IDLE
    push_cmd(CMD_GO, 3);
    pattern(1'b1, 1'b0, 0);
    push_cmd(CMD_HOLD, 3);
    pattern(1'b1, 1'b0, 0);
    push_cmd(CMD_HOLD, 3);
    push_cmd(CMD_GO, 6);
    pattern(1'b1, 1'b0, 0);
    push_cmd(CMD_STOP, 3);
    pattern(1'b1, 1'b0, 0);
    push_cmd(CMD_SWEEP, 3);
    push_cmd(CMD_GO, 6);
    pattern(1'b1, 1'b0, 0);
    push_cmd(CMD_STOP, 3);
    pattern(1'b1, 1'b0, 0);
    push_cmd(CMD_GO, 3);
    push_cmd(CMD_STOP, 6);
    pattern(1'b1, 1'b0, 0);
    expect_true(model.mode == MODE_IDLE, "STOP and GO in IDLE left IDLE");

    // equal sums keep the earlier candidate
    staged.sweep_min = -100;
    staged.span = 1;
    staged.dwell = 1;
    staged.sweep_step = 7000;
    configure();
    push_cmd(CMD_GO, 3);
    pattern(1'b1, 1'b0, 0);
    push_cmd(CMD_SWEEP, 3);
    pattern(1'b1, 1'b0, 0);
    pattern(1'b1, 1'b1, 400);
    pattern(1'b1, 1'b1, 400);
    pattern(1'b1, 1'b1, 399);
    expect_true(model.mode == MODE_ACQUIRE && model.won_off == 0, "a tie moved the best offset");
    push_cmd(CMD_SWEEP, 3);
    pattern(1'b1, 1'b1, 0);
    pattern(1'b1, 1'b1, 100);
    pattern(1'b1, 1'b1, 300);
    pattern(1'b1, 1'b1, 300);
    expect_true(model.mode == MODE_ACQUIRE && model.won_off == 7000, "best offset not +s");
    push_cmd(CMD_SWEEP, 3);
    pattern(1'b1, 1'b1, 0);
    pattern(1'b1, 1'b1, -50);
    pattern(1'b1, 1'b1, -60);
    pattern(1'b1, 1'b1, -40);
    expect_true(model.mode == MODE_ACQUIRE && model.won_off == -7000, "best offset not -s");

    // a sum under SWEEP_MIN by one code fails, at it succeeds
    staged.sweep_min = 500;
    configure();
    push_cmd(CMD_SWEEP, 3);
    pattern(1'b1, 1'b1, 0);
    pattern(1'b1, 1'b1, 499);
    pattern(1'b1, 1'b1, 499);
    pattern(1'b1, 1'b1, 499);
    expect_true(model.mode == MODE_SWEEP, "a best sum under SWEEP_MIN ended the sweep");
    pattern(1'b1, 1'b1, 500);
    pattern(1'b1, 1'b1, 0);
    pattern(1'b1, 1'b1, 0);
    expect_true(model.mode == MODE_ACQUIRE, "a best sum at SWEEP_MIN did not end the sweep");

    // a command in the last tick of a pattern, at the unit's own ports
    last_tick_cmd = CMD_HOLD;
    pattern(1'b1, 1'b0, 0);
    pattern(1'b1, 1'b0, 0);
    last_tick_cmd = CMD_GO;
    pattern(1'b1, 1'b0, 0);
    pattern(1'b1, 1'b0, 0);
    expect_true(model.mode == MODE_ACQUIRE, "commands in the last tick were lost");

    // invalid patterns on both sides of a HOLD and GO, with FAULT_CNT 3
    staged.auto_hold = 1'b1;
    staged.fault_cnt = 3;
    configure();
    pattern(1'b1, 1'b0, 0);
    pattern(1'b0, 1'b0, 0);
    push_cmd(CMD_HOLD, 3);
    pattern(1'b0, 1'b0, 0);
    pattern(1'b0, 1'b0, 0);
    push_cmd(CMD_GO, 3);
    pattern(1'b1, 1'b0, 0);
    pattern(1'b0, 1'b0, 0);
    pattern(1'b0, 1'b0, 0);
    pattern(1'b0, 1'b0, 0);
    expect_true(model.mode == MODE_HOLDOVER, "three invalid patterns in ACQUIRE did not hold");
    staged.auto_hold = 1'b0;
    configure();
  endtask

  // commands that reach the unit in a boundary tick, in the tick before and in the tick after
  task automatic mode_is(kfl_mode_e m, string what);
    if (mode !== m) fail($sformatf("%s: mode %s, expected %s", what, mode.name(), m.name()));
  endtask

  task automatic test_cmd_boundary();
    int stopped_before;
    int late_before;
    staged.span = 2;
    staged.dwell = 2;
    configure();

    // sequencer stopped, every tick a boundary
    stopped_before = n_stopped_cmd;
    stop_sequencer(3);
    stopped_command(CMD_GO);
    mode_is(MODE_ACQUIRE, "GO with the sequencer stopped");
    stopped_command(CMD_SWEEP);
    mode_is(MODE_SWEEP, "SWEEP with the sequencer stopped");
    stopped_command(CMD_HOLD);
    mode_is(MODE_HOLDOVER, "HOLD with the sequencer stopped");
    stopped_command(CMD_GO);
    mode_is(MODE_ACQUIRE, "GO from HOLDOVER with the sequencer stopped");
    stopped_command(CMD_STOP);
    mode_is(MODE_IDLE, "STOP with the sequencer stopped");
    expect_true(n_stopped_cmd - stopped_before == 5, "stopped commands not seen by the monitor");

    // running, a command in the last tick of a pattern
    late_before = n_late_cmd;
    last_tick_cmd = CMD_GO;
    pattern(1'b1, 1'b0, 0);
    mode_is(MODE_ACQUIRE, "GO in the last tick");

    // a command in the tick after the last one waits a pattern
    first_tick_cmd = CMD_HOLD;
    pattern(1'b1, 1'b0, 0);
    mode_is(MODE_ACQUIRE, "HOLD in the tick after the last");
    pattern(1'b1, 1'b0, 0);
    mode_is(MODE_HOLDOVER, "HOLD held from the tick after the last");

    // a command in the tick before the last one
    push_cmd(CMD_GO, 1000000);
    pattern(1'b1, 1'b0, 0);
    mode_is(MODE_ACQUIRE, "GO in the tick before the last");

    last_tick_cmd = CMD_SWEEP;
    pattern(1'b1, 1'b0, 0);
    mode_is(MODE_SWEEP, "SWEEP in the last tick");
    last_tick_cmd = CMD_HOLD;
    pattern(1'b1, 1'b1, 0);
    mode_is(MODE_HOLDOVER, "HOLD in the last tick");

    // a held command and one in the last tick meet at one boundary
    push_cmd(CMD_GO, 5);
    last_tick_cmd = CMD_STOP;
    pattern(1'b1, 1'b0, 0);
    mode_is(MODE_IDLE, "STOP in the last tick over a held GO");
    push_cmd(CMD_GO, 5);
    pattern(1'b1, 1'b0, 0);
    mode_is(MODE_ACQUIRE, "GO held within the pattern");
    push_cmd(CMD_SWEEP, 5);
    last_tick_cmd = CMD_HOLD;
    pattern(1'b1, 1'b0, 0);
    mode_is(MODE_HOLDOVER, "HOLD in the last tick over a held SWEEP");
    last_tick_cmd = CMD_STOP;
    pattern(1'b1, 1'b0, 0);
    mode_is(MODE_IDLE, "STOP in the last tick");
    expect_true(n_late_cmd - late_before == 6, "commands in the last tick not seen by the monitor");
  endtask

  // reset in the middle of a routine, then the servo starts again from its reset state
  task automatic mid_reset();
    int wait_ticks;
    wait_ticks = $urandom_range(0, 90);
    while (wait_ticks > 0 && !(routines_left == 0 && !srv_busy)) begin
      next_tick();
      wait_ticks--;
    end
    rst_n = 1'b0;
    pat_valid = 1'b0;
    pat = '0;
    cmd = '0;
    evt = '0;
    foreach (port_q[p]) port_q[p].delete();
    cmd_q.delete();
    cmd_pos.delete();
    last_tick_cmd = CMD_NONE;
    first_tick_cmd = CMD_NONE;
    repeat (3) @(negedge clk);
    if (mode !== MODE_IDLE || y !== '0 || fint !== '0 || drift !== '0 || err !== '0 ||
        {clear, lock, unlock, holdover, y_sat, i_sat, d_sat, srv_valid} !== '0)
      fail("servo outputs are not at their reset values during a reset");
    srv_busy = 1'b0;
    routines_left = 0;
    cur_port = -1;
    was_waiting = 1'b0;
    boundary_at = -1;
    stopped_at = 0;
    model.reset();
    seen_lock = 0;
    seen_unlock = 0;
    seen_holdover = 0;
    seen_clear = 0;
    rst_n = 1'b1;
    n_resets++;
    next_tick();
  endtask

  // four cycles and a record, with the reset while its routines may run
  task automatic pattern_reset(longint value);
    pat_tick = 0;
    for (int step = 0; step < 4; step++) begin
      start_cycle(step);
      if (step < 3) repeat ($urandom_range(cyc_min, cyc_max) - 1) next_tick();
    end
    repeat (2) next_tick();
    while (port_q[AluPortWord].size() > 0 || cur_port == AluPortWord) next_tick();
    pat.valid = 1'b1;
    pat.period = 1'b1;
    pat.value = LiaW'(value);
    pat_valid = 1'b1;
    pat_taken = 1'b0;
    next_tick();
    while (!pat_taken) next_tick();
    pat_valid = 1'b0;
    mid_reset();
  endtask

  // random patterns, commands, configurations and stops
  function automatic longint rand_err();
    longint base;
    case ($urandom_range(0, 11))
      0: return EMax;
      1: return EMin;
      2: return longint'($urandom_range(0, 200)) - 100;
      3: return staged.lock_thr + longint'($urandom_range(0, 2)) - 1;
      4: return -staged.lock_thr + longint'($urandom_range(0, 2)) - 1;
      5: return staged.unlock_thr + longint'($urandom_range(0, 2)) - 1;
      6: return -staged.unlock_thr + longint'($urandom_range(0, 2)) - 1;
      7: return $urandom_range(0, 1) ? U32Max : -U32Max;
      8: begin
        base = {$urandom(), $urandom()};
        return base >>> $urandom_range(28, 63);
      end
      default: begin
        base = longint'($urandom_range(0, 2 * 65536)) - 65536;
        return base * longint'($urandom_range(1, 64));
      end
    endcase
  endfunction

  function automatic gain_t rand_gain();
    gain_t g;
    if (sat_mode) begin
      g.mant = $urandom_range(0, 4) == 0 ? $urandom_range(0, 32'(GainMax)) : GainMax;
      g.shift = $urandom_range(0, 4) == 0 ? $urandom_range(18, 40) : 18;
      return g;
    end
    case ($urandom_range(0, 5))
      0: g.mant = 0;
      1: g.mant = GainMax;
      default: g.mant = $urandom_range(0, 32'(GainMax));
    endcase
    case ($urandom_range(0, 5))
      0: g.shift = 18;
      1: g.shift = 63;
      default: g.shift = $urandom_range(18, 40);
    endcase
    return g;
  endfunction

  function automatic longint rand_thr();
    case ($urandom_range(0, 5))
      0: return 0;
      1: return U32Max;
      2: return $urandom_range(0, 1000);
      default: return longint'($urandom()) >> $urandom_range(0, 31);
    endcase
  endfunction

  task automatic random_config(bit counts);
    if ($urandom_range(0, 2) == 0) staged.kp = rand_gain();
    if ($urandom_range(0, 2) == 0) staged.ki = rand_gain();
    // I = 0 lets d integrate while y sits at a limit
    if (sat_mode && $urandom_range(0, 3) != 0) staged.ki.mant = 0;
    if ($urandom_range(0, 2) == 0) staged.kd = rand_gain();
    // the largest G takes d from one limit to the other in about 1,024 updates
    if (sat_mode && $urandom_range(0, 4) != 0) set_gain(staged.kd, GainMax, 18);
    if ($urandom_range(0, 3) == 0) staged.lock_thr = rand_thr();
    if ($urandom_range(0, 3) == 0) staged.unlock_thr = rand_thr();
    if (sat_mode && $urandom_range(0, 3) != 0) staged.unlock_thr = U32Max;
    // a polarity change would turn a run of one sign around
    if ($urandom_range(0, 3) == 0 && !sat_mode) staged.clk_pol = $urandom_range(0, 1);
    if ($urandom_range(0, 3) == 0) staged.sweep_step = rand_thr();
    if ($urandom_range(0, 3) == 0) staged.sweep_min = longint'($urandom_range(0, 4000)) - 1000;
    if ($urandom_range(0, 3) == 0) cfg.delta = $urandom();
    if ($urandom_range(0, 3) == 0) shadow.nominal = {$urandom(), $urandom()};
    if ($urandom_range(0, 3) == 0) shadow.slew_rate = $urandom_range(0, 1) ? 32'h1000_0000 : $urandom();
    if (counts) begin
      staged.lock_cnt = $urandom_range(1, 4);
      // long runs in ACQUIRE, without the restores of a loss of lock
      if (sat_mode && $urandom_range(0, 3) != 0) staged.lock_cnt = 255;
      staged.unlock_cnt = $urandom_range(1, 4);
      staged.fault_cnt = $urandom_range(1, 4);
      if (model.mode != MODE_SWEEP) begin
        staged.span = $urandom_range(1, 3);
        staged.dwell = $urandom_range(1, 3);
      end
      staged.auto_hold = $urandom_range(0, 3) == 0;
      staged.auto_sweep = $urandom_range(0, 1);
    end
    configure();
  endtask

  // runs of one sign at the largest errors that integrate, for the limits of y, i and d
  function automatic longint sat_err();
    if (run_left == 0) begin
      run_sign = -run_sign;
      run_left = $urandom_range(0, 3) == 0 ? $urandom_range(1, 5) : $urandom_range(700, 1500);
    end
    run_left--;
    if ($urandom_range(0, 19) == 0) return rand_err();
    return run_sign * (staged.unlock_thr - longint'($urandom_range(0, 1000)));
  endfunction

  task automatic test_random(int count);
    bit valid;
    bit period;
    longint value;
    int p_clk;
    int since_period;
    int ncmd;
    cmd_e c;
    p_clk = 1;
    since_period = 0;
    run_left = 0;
    run_sign = 1;
    random_config(1'b1);
    for (int n = 0; n < count; n++) begin
      // configuration at an apply
      if ($urandom_range(0, sat_mode ? 49 : 9) == 0) begin
        random_config(model.mode inside {MODE_IDLE, MODE_HOLDOVER});
        p_clk = ($urandom_range(0, 3) == 0 && !sat_mode) ? $urandom_range(2, 4) : 1;
      end

      // commands, weighted towards the ones that apply
      ncmd = 0;
      if ($urandom_range(0, sat_mode ? 40 : 5) == 0) ncmd = 1;
      if ($urandom_range(0, 30) == 0) ncmd = 2;
      if (sat_mode && model.mode inside {MODE_IDLE, MODE_HOLDOVER} && $urandom_range(0, 2) == 0)
        ncmd = 1;
      for (int k = 0; k < ncmd; k++) begin
        case ($urandom_range(0, 9))
          0, 1, 2: c = CMD_GO;
          3, 4: c = CMD_SWEEP;
          5, 6, 7: c = CMD_HOLD;
          default: c = CMD_STOP;
        endcase
        if (model.mode inside {MODE_IDLE, MODE_HOLDOVER} && $urandom_range(0, 1)) c = CMD_GO;
        push_cmd(c, $urandom_range(1, 3 * cyc_max + 120));
      end
      if (cmd_pos.size() == 2 && cmd_pos[1] <= cmd_pos[0]) cmd_pos[1] = cmd_pos[0] + 1;

      // record: period every p_clk valid patterns, one pattern per period in SWEEP
      valid = $urandom_range(0, sat_mode ? 39 : 9) != 0;
      period = 1'b0;
      if (valid) begin
        since_period++;
        if (since_period >= p_clk || model.mode == MODE_SWEEP) begin
          period = 1'b1;
          since_period = 0;
        end
      end
      if (model.mode == MODE_SWEEP) value = longint'($urandom_range(0, 3000)) - 500;
      else if (sat_mode) value = sat_err();
      else if ($urandom_range(0, 2) == 0) value = longint'($urandom_range(0, 80)) - 40;
      else value = rand_err();
      run_pattern(valid, period, value);

      // sequencer stops, at a boundary or within a pattern
      if ($urandom_range(0, sat_mode ? 199 : 39) == 0) begin
        run_stop($urandom_range(1, 6));
        repeat ($urandom_range(0, 3)) begin
          case ($urandom_range(0, 3))
            0: c = CMD_GO;
            1: c = CMD_SWEEP;
            2: c = CMD_HOLD;
            default: c = CMD_STOP;
          endcase
          run_stopped_command(c);
        end
        if ($urandom_range(0, 1)) run_partial($urandom_range(1, 3));
      end
    end
  endtask

  task automatic test_reset(int count);
    cmd_e c;
    random_config(1'b1);
    for (int n = 0; n < count; n++) begin
      if ($urandom_range(0, 3) == 0) random_config(1'b1);
      if (model.mode inside {MODE_IDLE, MODE_HOLDOVER}) begin
        push_cmd(CMD_GO, $urandom_range(1, 30));
      end else if ($urandom_range(0, 4) == 0) begin
        c = $urandom_range(0, 1) ? CMD_SWEEP : CMD_HOLD;
        push_cmd(c, $urandom_range(1, 30));
      end
      if ($urandom_range(0, 3) == 0) pattern_reset(rand_err());
      else run_pattern(1'b1, 1'b1, rand_err());
    end
  endtask

  // reset, and the state before it
  task automatic reset_dut();
    check_randinit();
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (mode !== MODE_IDLE || y !== '0 || fint !== '0 || drift !== '0 || err !== '0 ||
        {clear, lock, unlock, holdover, y_sat, i_sat, d_sat, srv_valid} !== '0)
      fail("servo outputs are not at their reset values during reset");
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    model.reset();
  endtask

  task automatic check_randinit();
    #1;
    if (randinit) begin
      if ($isunknown({y, fint, drift, err}) || {y, fint, drift, err} == '0)
        fail("random initial state not seen at the servo outputs before reset");
      else $display("random initial state seen before reset: y %h d %h", y, drift);
    end
  endtask

  initial begin
    int count;
    errors = 0;
    tick = 0;
    srv_busy = 1'b0;
    routines_left = 0;
    pat_taken = 1'b0;
    settle_until = 0;
    boundary_at = -1;
    stopped_at = 0;
    cur_port = -1;
    was_waiting = 1'b0;
    pat_wait = 0;
    seen_lock = 0;
    seen_unlock = 0;
    seen_holdover = 0;
    seen_clear = 0;
    last_d_sat = 1'b0;
    d_peak = 0;
    event_min = '{1000, 1000, 1000, 1000};
    event_max = '{-1000, -1000, -1000, -1000};
    prev_addr = '{OP_ZERO, OP_ZERO, OP_ZERO};
    last_tick_cmd = CMD_NONE;
    first_tick_cmd = CMD_NONE;
    foreach (mode_seen[k]) mode_seen[k] = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "srv_random";
    if (!$value$plusargs("COUNT=%d", count)) count = 500;
    if (!$value$plusargs("BUDGET=%d", budget))
      budget = (test_name == "srv_d_sat") ? 1500000 : 64'(count) * 600 + 100000;
    if (!$value$plusargs("BLOCK=%d", block_pct)) block_pct = 0;
    randinit = $test$plusargs("RANDINIT");
    if (!$value$plusargs("SAT=%d", sat_mode)) sat_mode = 1'b0;
    cyc_min = 22;
    cyc_max = 40;
    slack_max = 6;
    word_on = 1'b1;

    model = new();
    staged = model.c;
    staged_new = 1'b0;
    cfg = '0;
    cfg.delta = 32'h0001_0000;
    shadow = '0;
    shadow.nominal = 48'h4000_0000_0000;
    shadow.n_det = 5;
    ctrl = '0;
    cmd = '0;
    evt = '0;
    pat_valid = 1'b0;
    pat = '0;
    tb_valid = '0;
    load_shadows(model.c);

    reset_dut();

    case (test_name)
      "srv_d_sat": test_d_sat();
      "srv_iy_sat": test_iy_sat();
      "srv_modes": test_modes();
      "srv_cmd_boundary": test_cmd_boundary();
      "srv_random": test_random(count);
      "srv_reset": test_reset(count);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_quiet();

    $display("patterns %0d, SERVO %0d (integrated %0d, above UNLOCK_THR %0d, held at a y limit %0d), DRIFT %0d, SWEEP %0d, WORD %0d",
             n_patterns, n_servo, n_integ, n_blocked_thr, n_blocked_y, n_drift, n_sweep, n_word);
    $display("boundaries %0d with %0d mode changes, %0d locks, %0d losses of lock, sweeps %0d ended well and %0d failed, %0d stopped commands, %0d commands in a last tick",
             n_boundaries, n_mode_changes, n_lock, n_loss, n_sweep_ok, n_sweep_fail, n_stopped_cmd,
             n_late_cmd);
    $display("modes seen at boundaries: idle %0d, acquire %0d, locked %0d, holdover %0d, sweep %0d",
             mode_seen[0], mode_seen[1], mode_seen[2], mode_seen[3], mode_seen[4]);
    $display("open points met: %0d command sets with a priority question, %0d restores of an entry copy, %0d fault counts over a mode change",
             n_priority_cases, n_entry_cases, n_fault_cases);
    $display("other readings taken: %0d priority before applicability, %0d entry copy at the update, %0d fault count kept",
             n_alt_priority, n_alt_entry, n_alt_fault);
    $display("losses of lock with D_SAT set before the restore: %0d, largest |d| at a boundary %0d",
             n_restore_sat, d_peak);
    for (int k = 0; k < 4; k++) begin
      if (event_max[k] >= event_min[k])
        $display("%s pulses from %0d to %0d ticks after the last tick of their pattern",
                 k == 0 ? "lock_o" : k == 1 ? "unlock_o" : k == 2 ? "holdover_o" : "clear_o",
                 event_min[k], event_max[k]);
    end

    // an open point must be read one way throughout
    if (n_alt_priority > 0 && n_alt_priority < n_priority_cases)
      fail("the design follows both readings of the command priority");
    if (n_alt_entry > 0 && n_alt_entry < n_entry_cases)
      fail("the design follows both readings of the entry copy");
    if (n_alt_fault > 0 && n_alt_fault < n_fault_cases)
      fail("the design follows both readings of the fault count");
    $display("METRIC srv_d_sat_rises=%0d srv_d_exact_limit=%0d srv_boundaries_d_max=%0d srv_boundaries_d_min=%0d",
             n_d_sat_rise, n_d_exact_limit, n_d_at_max, n_d_at_min);
    $display("METRIC srv_boundaries_i_limit=%0d srv_boundaries_y_limit=%0d srv_resets=%0d srv_wait_ticks=%0d",
             n_i_at_limit, n_y_at_limit, n_resets, n_srv_wait);
    if (test_name == "srv_d_sat" && (n_d_sat_rise < 2 || n_d_at_max == 0 || n_d_at_min == 0))
      fail("d did not reach both limits");
    if (sat_mode && n_d_sat_rise == 0) fail("the saturation run never clamped d");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
