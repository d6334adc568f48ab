module kfl_lia
  import kfl_pkg::*;
#(
    parameter kfl_cfg_t CFG = KflCfgDefault,
    parameter type cfg_t = kfl_lia_cfg_t,
    parameter type evt_t = kfl_seq_evt_t,
    parameter type rec_t = kfl_win_rec_t,
    parameter type pat_t = kfl_pat_rec_t,
    parameter type req_t = kfl_alu_req_t,
    parameter type rsp_t = kfl_alu_rsp_t,
    parameter type rreq_t = kfl_rbus_req_t,
    parameter type rrsp_t = kfl_rbus_rsp_t
) (
    input  logic                        clk_i,
    // the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // the polarity of the clock channel is applied by the servo
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                        cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [  CFG.SampW-1:0] n_las_i,
    // only the step, the dac events and apply are used here
    // verilator lint_off UNUSEDSIGNAL
    input  evt_t                        evt_i,
    // verilator lint_on UNUSEDSIGNAL
    input  kfl_mode_e                   mode_i,
    input  logic                        clear_i,
    input  logic                        discard_i,
    input  logic                        las_toggle_i,
    // window records
    input  logic                        rec_valid_i,
    output logic                        rec_ready_o,
    input  rec_t                        rec_i,
    // pattern records
    output logic                        pat_valid_o,
    input  logic                        pat_ready_i,
    output pat_t                        pat_o,
    // alu ports
    output logic                        clk_req_valid_o,
    input  logic                        clk_req_ready_i,
    output req_t                        clk_req_o,
    input  rsp_t                        clk_rsp_i,
    output logic                        las_req_valid_o,
    input  logic                        las_req_ready_i,
    output req_t                        las_req_o,
    input  rsp_t                        las_rsp_i,
    output logic                        lsrv_req_valid_o,
    input  logic                        lsrv_req_ready_i,
    output req_t                        lsrv_req_o,
    input  rsp_t                        lsrv_rsp_i,
    // register bus, write data above the widest owned operand is not kept
    // verilator lint_off UNUSEDSIGNAL
    input  rreq_t                       rbus_i,
    // verilator lint_on UNUSEDSIGNAL
    output rrsp_t                       rbus_o,
    // laser dac
    output logic      [   CFG.DacW-1:0] laser_dac_word_o,
    output logic                        laser_dac_load_o,
    // status
    output logic      [CFG.LasIntW-1:0] lz_o,
    output logic      [   CFG.DacW-1:0] las_word_o,
    output logic                        ac_sat_o,
    output logic                        al_sat_o,
    output logic                        lz_sat_o
);

  localparam int unsigned AccW = CFG.LiaW;
  localparam int unsigned DetSumW = CFG.WinW;
  localparam int unsigned SumW = CFG.LasSumW;
  localparam int unsigned DarkW = CFG.AdcW;
  localparam int unsigned LzW = CFG.LasIntW;
  localparam int unsigned DacWordW = CFG.DacW;
  localparam int unsigned PatCountW = CFG.PatW;
  localparam int unsigned HalfW = AccW / 2;
  localparam int unsigned NumLanes = 3;
  localparam int unsigned NumSteps = 4;
  localparam logic [PatCountW-1:0] CountOne = 1;

  // staging reset values of LAS_DAC (bias 0x8000, depth 0x0100)
  localparam logic [DacWordW-1:0] BiasReset = 16'h8000;
  localparam logic [DacWordW-1:0] DepthReset = 16'h0100;
  localparam logic [DacWordW-1:0] MidReset = BiasReset;
  localparam logic [DacWordW-1:0] HiReset = BiasReset + DepthReset;
  localparam logic [DacWordW-1:0] LoReset = BiasReset - DepthReset;

  typedef enum logic [3:0] {
    LIA_IDLE,
    LIA_EVAL,
    LIA_CLK_REQ,
    LIA_CLK_WAIT,
    LIA_LAS_REQ,
    LIA_LAS_WAIT,
    LIA_CLOSE_REQ,
    LIA_CLOSE_WAIT,
    LIA_PATTERN
  } lia_state_e;

  lia_state_e state_q, state_d;
  rec_t rec_q;
  logic [NumFlags-1:0] flags_q;

  // pattern tracking
  logic pattern_ok_q;
  logic cycle_las_q;
  logic [1:0] cycle_step_q;
  logic [1:0] expect_step_q;
  logic [NumSteps-1:0] discard_q;
  logic pattern_valid_q;
  logic period_q;
  logic [PatCountW-1:0] clk_count_q;
  logic [PatCountW-1:0] las_count_q;

  // lock-in state
  logic [AccW-1:0] rc_q;
  logic [AccW-1:0] ac_q;
  logic [AccW-1:0] rl_q;
  logic [AccW-1:0] al_q;
  logic [LzW-1:0] lz_q;
  logic ac_sat_q;
  logic al_sat_q;
  logic lz_sat_q;

  // laser servo port
  logic lsrv_pending_q;
  logic lsrv_busy_q;

  // dac words
  logic [DacWordW-1:0] next_mid_q;
  logic [DacWordW-1:0] next_hi_q;
  logic [DacWordW-1:0] next_lo_q;
  logic [DacWordW-1:0] active_mid_q;
  logic [DacWordW-1:0] active_hi_q;
  logic [DacWordW-1:0] active_lo_q;
  logic [DacWordW-1:0] dac_word_q;
  logic dac_load_q;
  logic pump_q;
  logic show_hi_q;

  logic accept;
  logic flush;
  logic lsrv_grant;
  logic clk_done;
  logic close_done;
  logic lsrv_done;
  logic pattern_fire;
  logic close_only;

  logic [1:0] step;
  logic same_cycle;
  logic discard_hit;
  logic chain_ok;
  logic record_ok;
  logic [PatCountW-1:0] clk_period;
  logic [PatCountW-1:0] clk_count_inc;
  logic [PatCountW-1:0] las_count_inc;
  logic weight_neg;
  logic [NumFlags-1:0] window_flags;
  logic [NumFlags-1:0] close_flags;

  logic wr_rc;
  logic wr_ac;
  logic wr_rl;
  logic wr_al;
  logic wr_lz;
  logic wr_mid;
  logic wr_hi;
  logic wr_lo;

  logic dac_take;
  logic [DacWordW-1:0] dac_value;

  logic [SumW-1:0] rec_sum;
  logic [AluW-1:0] win_sum_value;
  logic [AluW-1:0] dark_value;
  logic [AluW-1:0] rc_value;
  logic [AluW-1:0] ac_value;
  logic [AluW-1:0] rl_value;
  logic [AluW-1:0] al_value;
  logic [AluW-1:0] al_lo_value;
  logic [AluW-1:0] al_hi_value;
  logic [AluW-1:0] lz_value;
  logic [AluW-1:0] mid_value;
  logic [AluW-1:0] hi_value;
  logic [AluW-1:0] lo_value;
  logic [AluW-1:0] lane_value[NumLanes];
  kfl_opnd_e lane_addr[NumLanes];

  assign accept = rec_ready_o && rec_valid_i;
  assign flush = clear_i || evt_i.apply;
  assign lsrv_grant = lsrv_req_valid_o && lsrv_req_ready_i;
  assign clk_done = (state_q == LIA_CLK_WAIT) && clk_rsp_i.done;
  assign close_done = (state_q == LIA_CLOSE_WAIT) && las_rsp_i.done;
  assign lsrv_done = lsrv_busy_q && lsrv_rsp_i.done;
  assign pattern_fire = pat_valid_o && pat_ready_i;
  assign close_only = (state_q == LIA_CLOSE_REQ) || (state_q == LIA_CLOSE_WAIT);

  // record validity
  assign step = rec_q.step;
  assign same_cycle = cycle_las_q && (cycle_step_q == step);
  assign discard_hit = discard_q[step] || (discard_i && (evt_i.step == step));

  always_comb begin
    chain_ok = (step == 2'd0) || (pattern_ok_q && (step == expect_step_q) && !cycle_las_q);
    if (rec_q.las) begin
      record_ok = chain_ok && rec_q.ok;
    end else if (same_cycle) begin
      record_ok = pattern_ok_q && rec_q.ok && !discard_hit;
    end else begin
      record_ok = chain_ok && rec_q.ok && !discard_hit && (n_las_i == '0);
    end
  end

  // lock-in period length
  assign clk_period = (mode_i == MODE_SWEEP) ? CountOne : cfg_i.p_clk;
  assign clk_count_inc = clk_count_q + CountOne;
  assign las_count_inc = las_count_q + CountOne;

  // request flags
  assign weight_neg = (step == 2'd1) || (step == 2'd2);

  always_comb begin
    window_flags = '0;
    window_flags[FlagFirst] = (step == 2'd0);
    if (!rec_q.las) begin
      window_flags[FlagNeg]   = weight_neg && (mode_i != MODE_SWEEP);
      window_flags[FlagClose] = (step == 2'd3) && record_ok;
      window_flags[FlagAux]   = (mode_i == MODE_SWEEP);
    end
  end

  always_comb begin
    close_flags = '0;
    close_flags[FlagClose] = 1'b1;
  end

  // record sequencing
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      LIA_IDLE: begin
        if (rec_valid_i) begin
          state_d = LIA_EVAL;
        end
      end
      LIA_EVAL: begin
        if (rec_q.las) begin
          state_d = rec_q.ok ? LIA_LAS_REQ : LIA_IDLE;
        end else if (rec_q.ok) begin
          state_d = LIA_CLK_REQ;
        end else begin
          state_d = (step == 2'd3) ? LIA_PATTERN : LIA_IDLE;
        end
      end
      LIA_CLK_REQ: begin
        if (clk_req_ready_i) begin
          state_d = LIA_CLK_WAIT;
        end
      end
      LIA_CLK_WAIT: begin
        if (clk_rsp_i.done) begin
          if (step != 2'd3) begin
            state_d = LIA_IDLE;
          end else if (pattern_valid_q && (n_las_i != '0)) begin
            state_d = LIA_CLOSE_REQ;
          end else begin
            state_d = LIA_PATTERN;
          end
        end
      end
      LIA_LAS_REQ: begin
        if (las_req_ready_i) begin
          state_d = LIA_LAS_WAIT;
        end
      end
      LIA_LAS_WAIT: begin
        if (las_rsp_i.done) begin
          state_d = LIA_IDLE;
        end
      end
      LIA_CLOSE_REQ: begin
        if (las_req_ready_i) begin
          state_d = LIA_CLOSE_WAIT;
        end
      end
      LIA_CLOSE_WAIT: begin
        if (las_rsp_i.done) begin
          state_d = LIA_PATTERN;
        end
      end
      LIA_PATTERN: begin
        if (pat_ready_i) begin
          state_d = LIA_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LIA_IDLE;
      rec_q <= '0;
      flags_q <= '0;
      pattern_valid_q <= 1'b0;
      period_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (accept) begin
        rec_q <= rec_i;
      end
      if (state_q == LIA_EVAL) begin
        flags_q <= window_flags;
        pattern_valid_q <= record_ok;
        period_q <= record_ok && (clk_count_inc >= clk_period);
      end else if (clk_done) begin
        flags_q <= close_flags;
      end
    end
  end

  // pattern tracking
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pattern_ok_q <= 1'b0;
      cycle_las_q <= 1'b0;
      cycle_step_q <= '0;
      expect_step_q <= '0;
      discard_q <= '0;
    end else begin
      if (state_q == LIA_EVAL) begin
        pattern_ok_q <= record_ok;
        if (rec_q.las) begin
          cycle_las_q  <= 1'b1;
          cycle_step_q <= step;
        end else begin
          cycle_las_q <= 1'b0;
          expect_step_q <= step + 2'd1;
          discard_q[step] <= 1'b0;
        end
      end

      // a late word marks the cycle that is starting
      if (discard_i) begin
        discard_q[evt_i.step] <= 1'b1;
      end
    end
  end

  // valid-pattern counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clk_count_q <= '0;
      las_count_q <= '0;
    end else if (flush) begin
      clk_count_q <= '0;
      las_count_q <= '0;
    end else begin
      if (pattern_fire && pattern_valid_q) begin
        clk_count_q <= period_q ? '0 : clk_count_inc;
      end
      if (lsrv_done) begin
        las_count_q <= '0;
      end else if (close_done) begin
        las_count_q <= las_count_inc;
      end
    end
  end

  // laser servo requests
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lsrv_pending_q <= 1'b0;
      lsrv_busy_q <= 1'b0;
    end else begin
      if (evt_i.apply || (close_done && (las_count_inc >= cfg_i.p_las))) begin
        lsrv_pending_q <= 1'b1;
      end else if (lsrv_grant) begin
        lsrv_pending_q <= 1'b0;
      end
      if (lsrv_grant) begin
        lsrv_busy_q <= 1'b1;
      end else if (lsrv_done) begin
        lsrv_busy_q <= 1'b0;
      end
    end
  end

  // register-bus writes
  assign wr_rc = rbus_i.wr_valid && (rbus_i.wr_addr == OP_RC);
  assign wr_rl = rbus_i.wr_valid && (rbus_i.wr_addr == OP_RL);
  assign wr_lz = rbus_i.wr_valid && (rbus_i.wr_addr == OP_LZ);
  assign wr_mid = rbus_i.wr_valid && (rbus_i.wr_addr == OP_LDAC_MID);
  assign wr_hi = rbus_i.wr_valid && (rbus_i.wr_addr == OP_LDAC_HI);
  assign wr_lo = rbus_i.wr_valid && (rbus_i.wr_addr == OP_LDAC_LO);

  // a window without Close writes its sum back unchanged, and that write is dropped
  // so that the saturation bit keeps the outcome of the last close
  assign wr_ac = rbus_i.wr_valid && (rbus_i.wr_addr == OP_AC) && (state_q == LIA_CLK_WAIT) && flags_q[FlagClose];
  assign wr_al = rbus_i.wr_valid && (rbus_i.wr_addr == OP_AL) && (state_q == LIA_CLOSE_WAIT);

  // lock-in registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rc_q <= '0;
      ac_q <= '0;
      rl_q <= '0;
      al_q <= '0;
      ac_sat_q <= 1'b0;
      al_sat_q <= 1'b0;
    end else begin
      if (flush) begin
        rc_q <= '0;
        rl_q <= '0;
      end else begin
        if (wr_rc) begin
          rc_q <= rbus_i.wr_data[AccW-1:0];
        end
        if (wr_rl) begin
          rl_q <= rbus_i.wr_data[AccW-1:0];
        end
      end

      if (flush || (pattern_fire && pattern_valid_q && period_q)) begin
        ac_q <= '0;
      end else if (wr_ac) begin
        ac_q <= rbus_i.wr_data[AccW-1:0];
      end
      if (wr_ac) begin
        ac_sat_q <= rbus_i.wr_flags.sat;
      end

      if (flush || lsrv_done) begin
        al_q <= '0;
      end else if (wr_al) begin
        al_q <= rbus_i.wr_data[AccW-1:0];
      end
      if (wr_al) begin
        al_sat_q <= rbus_i.wr_flags.sat;
      end
    end
  end

  // laser integrator and next words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lz_q <= '0;
      lz_sat_q <= 1'b0;
      next_mid_q <= MidReset;
      next_hi_q <= HiReset;
      next_lo_q <= LoReset;
    end else begin
      if (wr_lz) begin
        lz_q <= rbus_i.wr_data[LzW-1:0];
        lz_sat_q <= rbus_i.wr_flags.sat;
      end
      if (wr_mid) begin
        next_mid_q <= rbus_i.wr_data[DacWordW-1:0];
      end
      if (wr_hi) begin
        next_hi_q <= rbus_i.wr_data[DacWordW-1:0];
      end
      if (wr_lo) begin
        next_lo_q <= rbus_i.wr_data[DacWordW-1:0];
      end
    end
  end

  // dac word
  // a toggle in the first pump tick is dropped, so every pump opens on HI
  always_comb begin
    dac_take  = 1'b1;
    dac_value = active_mid_q;
    if (evt_i.dark_start) begin
      dac_value = active_mid_q;
    end else if (evt_i.pump_start) begin
      dac_value = active_hi_q;
    end else if (las_toggle_i && pump_q) begin
      dac_value = show_hi_q ? active_lo_q : active_hi_q;
    end else if (evt_i.load) begin
      dac_value = next_mid_q;
    end else begin
      dac_take = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_mid_q <= MidReset;
      active_hi_q <= HiReset;
      active_lo_q <= LoReset;
      dac_word_q <= '0;
      dac_load_q <= 1'b0;
      pump_q <= 1'b0;
      show_hi_q <= 1'b0;
    end else begin
      if (evt_i.load) begin
        active_mid_q <= next_mid_q;
        active_hi_q  <= next_hi_q;
        active_lo_q  <= next_lo_q;
      end

      dac_load_q <= dac_take;
      if (dac_take) begin
        dac_word_q <= dac_value;
      end

      if (evt_i.dark_start) begin
        pump_q <= 1'b0;
      end else if (evt_i.pump_start) begin
        pump_q <= 1'b1;
      end

      if (evt_i.pump_start) begin
        show_hi_q <= 1'b1;
      end else if (las_toggle_i && pump_q) begin
        show_hi_q <= !show_hi_q;
      end
    end
  end

  // register-bus reads
  assign rec_sum = rec_q.sum;

  always_comb begin
    if (close_only) begin
      win_sum_value = '0;
    end else if (rec_q.las) begin
      win_sum_value = {{(AluW - SumW) {rec_sum[SumW-1]}}, rec_sum};
    end else begin
      win_sum_value = {{(AluW - DetSumW) {1'b0}}, rec_sum[DetSumW-1:0]};
    end
  end

  assign lane_addr[0] = rbus_i.rd_a;
  assign lane_addr[1] = rbus_i.rd_b;
  assign lane_addr[2] = rbus_i.rd_c;

  assign dark_value = {{(AluW - DarkW) {1'b0}}, rec_q.dark};
  assign rc_value = {{(AluW - AccW) {rc_q[AccW-1]}}, rc_q};
  assign ac_value = {{(AluW - AccW) {ac_q[AccW-1]}}, ac_q};
  assign rl_value = {{(AluW - AccW) {rl_q[AccW-1]}}, rl_q};
  assign al_value = {{(AluW - AccW) {al_q[AccW-1]}}, al_q};
  assign al_lo_value = {{(AluW - HalfW) {1'b0}}, al_q[HalfW-1:0]};
  assign al_hi_value = {{(AluW - HalfW) {al_q[AccW-1]}}, al_q[AccW-1:HalfW]};
  assign lz_value = {{(AluW - LzW) {lz_q[LzW-1]}}, lz_q};
  assign mid_value = {{(AluW - DacWordW) {1'b0}}, next_mid_q};
  assign hi_value = {{(AluW - DacWordW) {1'b0}}, next_hi_q};
  assign lo_value = {{(AluW - DacWordW) {1'b0}}, next_lo_q};

  // the addresses are exclusive, so the order of the tests is free
  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      lane_value[lane] = '0;
      if (lane_addr[lane] == OP_WIN_SUM) begin
        lane_value[lane] = win_sum_value;
      end
      if (lane_addr[lane] == OP_WIN_DARK) begin
        lane_value[lane] = dark_value;
      end
      if (lane_addr[lane] == OP_RC) begin
        lane_value[lane] = rc_value;
      end
      if (lane_addr[lane] == OP_AC) begin
        lane_value[lane] = ac_value;
      end
      if (lane_addr[lane] == OP_RL) begin
        lane_value[lane] = rl_value;
      end
      if (lane_addr[lane] == OP_AL) begin
        lane_value[lane] = al_value;
      end
      if (lane_addr[lane] == OP_AL_LO) begin
        lane_value[lane] = al_lo_value;
      end
      if (lane_addr[lane] == OP_AL_HI) begin
        lane_value[lane] = al_hi_value;
      end
      if (lane_addr[lane] == OP_LZ) begin
        lane_value[lane] = lz_value;
      end
      if (lane_addr[lane] == OP_LDAC_MID) begin
        lane_value[lane] = mid_value;
      end
      if (lane_addr[lane] == OP_LDAC_HI) begin
        lane_value[lane] = hi_value;
      end
      if (lane_addr[lane] == OP_LDAC_LO) begin
        lane_value[lane] = lo_value;
      end
    end
  end

  always_comb begin
    rbus_o   = '0;
    rbus_o.a = lane_value[0];
    rbus_o.b = lane_value[1];
    rbus_o.c = lane_value[2];
  end

  // handshakes
  assign rec_ready_o = (state_q == LIA_IDLE);
  assign pat_valid_o = (state_q == LIA_PATTERN);
  assign clk_req_valid_o = (state_q == LIA_CLK_REQ);
  assign las_req_valid_o = (state_q == LIA_LAS_REQ) || (state_q == LIA_CLOSE_REQ);
  assign lsrv_req_valid_o = lsrv_pending_q && !lsrv_busy_q;

  always_comb begin
    pat_o = '0;
    pat_o.valid = pattern_valid_q;
    pat_o.period = period_q;
    pat_o.value = ac_q;
  end

  always_comb begin
    clk_req_o = '0;
    clk_req_o.routine = R_CLK_WIN;
    clk_req_o.flags = flags_q;
    las_req_o = '0;
    las_req_o.routine = R_LAS_WIN;
    las_req_o.flags = flags_q;
    las_req_o.flags[FlagNeg] = 1'b0;
    las_req_o.flags[FlagAux] = 1'b0;
    lsrv_req_o = '0;
    lsrv_req_o.routine = R_LAS_SRV;
    lsrv_req_o.flags[FlagNeg] = cfg_i.las_pol;
  end

  // outputs
  assign laser_dac_word_o = dac_word_q;
  assign laser_dac_load_o = dac_load_q;
  assign lz_o = lz_q;
  assign las_word_o = active_mid_q;
  assign ac_sat_o = ac_sat_q;
  assign al_sat_o = al_sat_q;
  assign lz_sat_o = lz_sat_q;

`ifndef SYNTHESIS
  logic [1:0] pattern_owed_q;
  logic dac_partial_q;
  logic clk_open_q;
  logic las_open_q;
  logic lsrv_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pattern_owed_q <= '0;
      dac_partial_q <= 1'b0;
      clk_open_q <= 1'b0;
      las_open_q <= 1'b0;
      lsrv_open_q <= 1'b0;
    end else begin
      clk_open_q <= (clk_open_q && !clk_rsp_i.done) || (clk_req_valid_o && clk_req_ready_i);
      las_open_q <= (las_open_q && !las_rsp_i.done) || (las_req_valid_o && las_req_ready_i);
      lsrv_open_q <= (lsrv_open_q && !lsrv_rsp_i.done) || lsrv_grant;

      pattern_owed_q <= pattern_owed_q + 2'(accept && !rec_i.las && (rec_i.step == 2'd3))
          - 2'(pattern_fire);
      if (lsrv_done) begin
        dac_partial_q <= 1'b0;
      end else if (wr_mid && lsrv_busy_q) begin
        dac_partial_q <= 1'b1;
      end
    end
  end

  // requests held until granted
  ClkReqHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clk_req_valid_o && !clk_req_ready_i |=> clk_req_valid_o);
  ClkReqStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clk_req_valid_o && !clk_req_ready_i |=> $stable(
      clk_req_o
  ));
  LasReqHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    las_req_valid_o && !las_req_ready_i |=> las_req_valid_o);
  LasReqStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    las_req_valid_o && !las_req_ready_i |=> $stable(
      las_req_o
  ));
  LsrvReqHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsrv_req_valid_o && !lsrv_req_ready_i |=> lsrv_req_valid_o);
  PatHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pat_valid_o && !pat_ready_i |=> pat_valid_o);
  PatStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pat_valid_o && !pat_ready_i |=> $stable(
      pat_o
  ));

  // one routine per port from grant to done
  ClkOneOpen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clk_req_valid_o |-> !clk_open_q);
  LasOneOpen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) las_req_valid_o |-> !las_open_q);
  LsrvOneOpen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lsrv_req_valid_o |-> !lsrv_open_q);
  ClkDoneOpen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clk_rsp_i.done |-> clk_open_q);
  LasDoneOpen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) las_rsp_i.done |-> las_open_q);
  LsrvDoneOpen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lsrv_rsp_i.done |-> lsrv_open_q);

  // each operand written only by its own routine
  WriteAcOwner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rbus_i.wr_valid && (rbus_i.wr_addr inside {OP_RC, OP_AC}) |-> state_q == LIA_CLK_WAIT);
  WriteAlOwner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rbus_i.wr_valid && (rbus_i.wr_addr inside {OP_RL, OP_AL})
        |-> state_q inside {LIA_LAS_WAIT, LIA_CLOSE_WAIT});
  WriteLzOwner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rbus_i.wr_valid && (rbus_i.wr_addr inside {OP_LZ, OP_LDAC_MID, OP_LDAC_HI, OP_LDAC_LO})
        |-> lsrv_busy_q);

  // one pattern record for every step-3 detection record
  PatternOwedAtStep3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && !rec_i.las && (rec_i.step == 2'd3) |-> pattern_owed_q == 2'd0);
  PatternOnlyWhenOwed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pattern_fire |-> pattern_owed_q == 2'd1);
  PatternNotOwedWhenReady :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_ready_o |-> pattern_owed_q == 2'd0);

  // the dac word changes only with its strobe
  DacStrobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !laser_dac_load_o |-> $stable(
      laser_dac_word_o
  ));
  DacStrobeCause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) laser_dac_load_o |-> $past(
      evt_i.load || evt_i.pump_start || evt_i.dark_start || (las_toggle_i && pump_q)
  ));

  // a load between the first and last word of LAS_SRV would mix old and new words
  DacSetWhole :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_i.load |-> !dac_partial_q);

  // neighbours
  RecHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid_i && !rec_ready_o |=> rec_valid_i && $stable(
      rec_i
  ));
  DetSumWidth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && !rec_i.las |-> (rec_i.sum >> DetSumW) == '0);
  ToggleInPump :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    las_toggle_i |-> pump_q || evt_i.pump_start);
`endif

endmodule
