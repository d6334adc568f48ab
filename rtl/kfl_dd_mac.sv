module kfl_dd_mac
  import kfl_dd_pkg::*;
#(
    parameter kfl_dd_cfg_t CFG = KflDdCfgDefault,
    parameter int unsigned NumReq = NumMacReq,
    parameter type req_t = kfl_dd_mac_req_t,
    parameter type rsp_t = kfl_dd_mac_rsp_t
) (
    input  logic              clk_i,
    // the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [NumReq-1:0] req_valid_i,
    output logic [NumReq-1:0] req_ready_o,
    input  req_t              req_i       [NumReq],
    output logic [NumReq-1:0] rsp_valid_o,
    output rsp_t              rsp_o
);

  localparam int unsigned ProdW = MulAW + MulBW + 1;
  localparam int unsigned TempW = MulAW + MulBW;
  localparam int unsigned PortW = (NumReq > 1) ? $clog2(NumReq) : 1;
  localparam int unsigned NumOpnd = 16;

  // latency from grant to response, fixed per operation
  localparam int unsigned LatPhase = 41;
  localparam int unsigned LatFreq = 24;
  localparam int unsigned LatSearch = 12;
  localparam int unsigned LatHold = 5;
  localparam int unsigned LatAux = 4;

  typedef enum logic [3:0] {
    OpdZero,
    OpdErr,
    OpdErr18,
    OpdAcc,
    OpdOut,
    OpdAvg,
    OpdTemp,
    OpdDac,
    OpdBias,
    OpdSearch,
    OpdLockThr,
    OpdUnlockThr,
    OpdLockCmp,
    OpdUnlockCmp
  } opnd_e;

  // shift of the aligned term
  localparam logic [2:0] ShiftNone = 3'd0;
  localparam logic [2:0] ShiftP = 3'd1;
  localparam logic [2:0] ShiftI = 3'd2;
  localparam logic [2:0] ShiftAvg = 3'd3;
  localparam logic [2:0] ShiftFrac = 3'd4;

  // sign of the aligned term
  localparam logic [1:0] SignPlus = 2'd0;
  localparam logic [1:0] SignMinus = 2'd1;
  localparam logic [1:0] SignPol = 2'd2;
  localparam logic [1:0] SignNegAbs = 2'd3;

  // term gates
  localparam logic [1:0] GateAlways = 2'd0;
  localparam logic [1:0] GateInteg = 2'd1;
  localparam logic [1:0] GateAvg = 2'd2;

  // result ranges
  localparam logic [1:0] RangeS48 = 2'd0;
  localparam logic [1:0] RangeS40 = 2'd1;
  localparam logic [1:0] RangeS18 = 2'd2;
  localparam logic [1:0] RangeU16 = 2'd3;

  typedef struct packed {
    opnd_e dst;
    opnd_e x;
    opnd_e c;
    logic mul;
    logic gain_p;
    logic [2:0] shift;
    logic [1:0] sign;
    logic [1:0] gate;
    logic [1:0] range;
    logic last;
  } uop_t;

  // microcode
  localparam int unsigned NumUops = 23;
  localparam int unsigned PcW = $clog2(NumUops);

  localparam logic [PcW-1:0] PcPhase = PcW'(0);
  localparam logic [PcW-1:0] PcFreq = PcW'(10);
  localparam logic [PcW-1:0] PcSearch = PcW'(16);
  localparam logic [PcW-1:0] PcHold = PcW'(19);
  localparam logic [PcW-1:0] PcAuxFirst = PcW'(20);
  localparam logic [PcW-1:0] PcAuxAdd = PcW'(21);
  localparam logic [PcW-1:0] PcIdle = PcW'(22);

  // verilog_format: off
  localparam uop_t Ucode[NumUops] = '{
    // PHASE
    '{dst: OpdErr18, x: OpdErr, c: OpdZero, sign: SignPol, range: RangeS18, default: '0},
    '{dst: OpdLockCmp, x: OpdErr, c: OpdLockThr, sign: SignNegAbs, default: '0},
    '{dst: OpdUnlockCmp, x: OpdErr, c: OpdUnlockThr, sign: SignNegAbs, default: '0},
    '{dst: OpdTemp, x: OpdErr18, c: OpdZero, mul: 1'b1, shift: ShiftI, default: '0},
    '{dst: OpdAcc, x: OpdTemp, c: OpdAcc, gate: GateInteg, range: RangeS40, default: '0},
    '{dst: OpdTemp, x: OpdErr18, c: OpdZero, mul: 1'b1, gain_p: 1'b1, shift: ShiftP,
      default: '0},
    '{dst: OpdOut, x: OpdTemp, c: OpdAcc, range: RangeS40, default: '0},
    '{dst: OpdDac, x: OpdOut, c: OpdBias, shift: ShiftFrac, range: RangeU16, default: '0},
    '{dst: OpdTemp, x: OpdAvg, c: OpdAcc, sign: SignMinus, default: '0},
    '{dst: OpdAvg, x: OpdTemp, c: OpdAvg, shift: ShiftAvg, gate: GateAvg, range: RangeS40,
      last: 1'b1, default: '0},

    // FREQ
    '{dst: OpdErr18, x: OpdErr, c: OpdZero, sign: SignPol, range: RangeS18, default: '0},
    '{dst: OpdLockCmp, x: OpdErr, c: OpdLockThr, sign: SignNegAbs, default: '0},
    '{dst: OpdTemp, x: OpdErr18, c: OpdZero, mul: 1'b1, shift: ShiftI, default: '0},
    '{dst: OpdAcc, x: OpdTemp, c: OpdAcc, range: RangeS40, default: '0},
    '{dst: OpdOut, x: OpdAcc, c: OpdZero, range: RangeS40, default: '0},
    '{dst: OpdDac, x: OpdOut, c: OpdBias, shift: ShiftFrac, range: RangeU16, last: 1'b1,
      default: '0},

    // SEARCH
    '{dst: OpdAcc, x: OpdSearch, c: OpdAcc, sign: SignPol, range: RangeS40, default: '0},
    '{dst: OpdOut, x: OpdAcc, c: OpdZero, range: RangeS40, default: '0},
    '{dst: OpdDac, x: OpdOut, c: OpdBias, shift: ShiftFrac, range: RangeU16, last: 1'b1,
      default: '0},

    // HOLD
    '{dst: OpdDac, x: OpdAvg, c: OpdBias, shift: ShiftFrac, range: RangeU16, last: 1'b1,
      default: '0},

    // AUX_FIRST, AUX_ADD
    '{dst: OpdAcc, x: OpdErr, c: OpdZero, range: RangeS40, last: 1'b1, default: '0},
    '{dst: OpdAcc, x: OpdErr, c: OpdAcc, range: RangeS40, last: 1'b1, default: '0},

    // idle
    '{dst: OpdZero, x: OpdZero, c: OpdZero, default: '0}
  };
  // verilog_format: on

  typedef enum logic [2:0] {
    StIdle,
    StRead,
    StMul,
    StAlign,
    StAdd,
    StClamp
  } state_e;

  function automatic logic [PcW-1:0] start_pc(kfl_dd_mop_e op);
    unique case (op)
      MOP_PHASE: start_pc = PcPhase;
      MOP_FREQ: start_pc = PcFreq;
      MOP_SEARCH: start_pc = PcSearch;
      MOP_HOLD: start_pc = PcHold;
      MOP_AUX_FIRST: start_pc = PcAuxFirst;
      MOP_AUX_ADD: start_pc = PcAuxAdd;
      default: start_pc = PcIdle;
    endcase
  endfunction

  // the table is not a power of two long, so a stray address reads the idle entry
  function automatic uop_t uop_at(logic [PcW-1:0] pc);
    return (pc < PcW'(NumUops)) ? Ucode[pc] : Ucode[PcIdle];
  endfunction

  function automatic logic [MacW-1:0] sext(logic [MacW-1:0] value, int unsigned width);
    logic [MacW-1:0] sign_fill;
    sign_fill = value[width-1] ? ~(MacW'('1) >> (MacW - width)) : '0;
    return (value & (MacW'('1) >> (MacW - width))) | sign_fill;
  endfunction

  function automatic logic signed_fits(logic [MacW-1:0] value, int unsigned width);
    logic [MacW-1:0] upper;
    upper = value >> (width - 1);
    return (upper == '0) || (upper == (MacW'('1) >> (width - 1)));
  endfunction

  state_e state_q;
  uop_t uop_q;
  logic [PcW-1:0] pc_q;
  logic [PortW-1:0] port_q;
  logic [NumReq-1:0] rsp_valid_q;

  // operands captured at grant
  logic neg_q;
  logic [FreqW-1:0] err_q;
  logic [GainW-1:0] gain_p_q;
  logic [ShiftW-1:0] shift_p_q;
  logic [GainW-1:0] gain_i_q;
  logic [ShiftW-1:0] shift_i_q;
  logic [FreqW-2:0] lock_thr_q;
  logic [PhaseW-2:0] unlock_thr_q;
  logic [DacW-1:0] search_q;
  logic [AvgShiftW-1:0] avg_shift_q;
  logic [DacW-1:0] bias_q;
  logic stop_hi_q;
  logic stop_lo_q;
  logic upd_avg_q;

  // working registers
  logic [MulAW-1:0] err18_q;
  logic [IntW-1:0] acc_q;
  logic [IntW-1:0] out_q;
  logic [IntW-1:0] avg_q;
  logic [TempW-1:0] temp_q;
  logic temp_pos_q;
  logic temp_neg_q;
  logic [DacW-1:0] dac_q;
  logic err_sat_q;
  logic acc_sat_q;
  logic acc_held_q;
  logic out_sat_q;
  logic out_hi_q;
  logic out_lo_q;
  logic dac_sat_q;
  logic dac_hi_q;
  logic dac_lo_q;
  logic avg_sat_q;
  logic lock_ok_q;
  logic unlock_hit_q;

  // pipeline registers
  logic [MacW-1:0] opa_q;
  logic [MulBW-1:0] opb_q;
  logic [MacW-1:0] opc_q;
  logic [ShiftW-1:0] shift_q;
  logic signed [ProdW-1:0] product;
  logic [MacW-1:0] term_q;
  logic [MacW-1:0] sum_q;
  logic held_q;

  // arbiter
  logic grant;
  logic [PortW-1:0] grant_port;
  req_t granted_req;

  kfl_arb #(
      .NumReq   (NumReq),
      .PortWidth(PortW),
      .req_t    (req_t)
  ) u_arb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .en_i        (state_q == StIdle),
      .req_valid_i (req_valid_i),
      .req_ready_o (req_ready_o),
      .req_i       (req_i),
      .grant_o     (grant),
      .grant_port_o(grant_port),
      .grant_req_o (granted_req)
  );

  // sequencing
  logic align_used;
  logic [PcW-1:0] next_pc;

  assign align_used = uop_q.mul || (uop_q.shift != ShiftNone) || (uop_q.sign != SignPlus);
  assign next_pc = pc_q + PcW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      uop_q       <= Ucode[PcIdle];
      pc_q        <= PcIdle;
      port_q      <= '0;
      rsp_valid_q <= '0;
    end else begin
      rsp_valid_q <= '0;
      unique case (state_q)
        StIdle: begin
          if (grant) begin
            state_q <= StRead;
            uop_q   <= uop_at(start_pc(granted_req.op));
            pc_q    <= start_pc(granted_req.op);
            port_q  <= grant_port;
          end
        end
        StRead: begin
          if (uop_q.mul) begin
            state_q <= StMul;
          end else if (align_used) begin
            state_q <= StAlign;
          end else begin
            state_q <= StAdd;
          end
        end
        StMul:   state_q <= StAlign;
        StAlign: state_q <= StAdd;
        StAdd:   state_q <= StClamp;
        StClamp: begin
          if (uop_q.last) begin
            state_q             <= StIdle;
            uop_q               <= Ucode[PcIdle];
            pc_q                <= PcIdle;
            rsp_valid_q[port_q] <= 1'b1;
          end else begin
            state_q <= StRead;
            uop_q   <= uop_at(next_pc);
            pc_q    <= next_pc;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // read stage
  logic [MacW-1:0] operands[NumOpnd];
  logic [ShiftW-1:0] shift_amount;

  always_comb begin
    for (int i = 0; i < NumOpnd; i++) begin
      operands[i] = '0;
    end
    operands[OpdErr]       = sext(MacW'(err_q), FreqW);
    operands[OpdErr18]     = sext(MacW'(err18_q), MulAW);
    operands[OpdAcc]       = sext(MacW'(acc_q), IntW);
    operands[OpdOut]       = sext(MacW'(out_q), IntW);
    operands[OpdAvg]       = sext(MacW'(avg_q), IntW);
    operands[OpdTemp]      = sext(MacW'(temp_q), TempW);
    operands[OpdDac]       = MacW'(dac_q);
    operands[OpdBias]      = MacW'(bias_q);
    operands[OpdSearch]    = sext(MacW'({search_q, {FracW{1'b0}}}), DacW + FracW);
    operands[OpdLockThr]   = MacW'(lock_thr_q);
    operands[OpdUnlockThr] = MacW'(unlock_thr_q);
  end

  always_comb begin
    unique case (uop_q.shift)
      ShiftP:    shift_amount = shift_p_q;
      ShiftI:    shift_amount = shift_i_q;
      ShiftAvg:  shift_amount = ShiftW'(avg_shift_q);
      ShiftFrac: shift_amount = ShiftW'(FracW);
      default:   shift_amount = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StRead) begin
      opa_q   <= operands[uop_q.x];
      opb_q   <= uop_q.gain_p ? gain_p_q : gain_i_q;
      opc_q   <= operands[uop_q.c];
      shift_q <= shift_amount;
    end
  end

  // multiply stage, error signed and gain unsigned
  kfl_mul #(
      .AWidth   (MulAW),
      .BWidth   (MulBW),
      .ProdWidth(ProdW)
  ) u_mul (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (state_q == StMul),
      .a_i       (opa_q[MulAW-1:0]),
      .b_i       (opb_q),
      .a_signed_i(1'b1),
      .b_signed_i(1'b0),
      .p_o       (product)
  );

  // align stage
  logic signed [MacW-1:0] x_value;
  logic signed [MacW-1:0] shifted;
  logic negate;

  assign x_value = uop_q.mul ? MacW'(product) : $signed(opa_q);
  assign shifted = x_value >>> shift_q;

  always_comb begin
    unique case (uop_q.sign)
      SignMinus:  negate = 1'b1;
      SignPol:    negate = neg_q;
      SignNegAbs: negate = !shifted[MacW-1];
      default:    negate = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StAlign) begin
      term_q <= negate ? -shifted : shifted;
    end
  end

  // add stage
  logic gate_pass;
  logic [MacW-1:0] x_term;

  always_comb begin
    unique case (uop_q.gate)
      GateInteg:  gate_pass = !(stop_hi_q && temp_pos_q) && !(stop_lo_q && temp_neg_q);
      GateAvg:    gate_pass = upd_avg_q;
      GateAlways: gate_pass = 1'b1;
      default:    gate_pass = 1'b1;
    endcase
    x_term = '0;
    if (gate_pass) begin
      x_term = align_used ? term_q : opa_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StAdd) begin
      sum_q  <= opc_q + x_term;
      held_q <= !gate_pass;
    end
  end

  // clamp stage
  localparam logic [MacW-1:0] S40Max = MacW'({1'b0, {(IntW - 1) {1'b1}}});
  localparam logic [MacW-1:0] S40Min = ~S40Max;
  localparam logic [MacW-1:0] S18Max = MacW'({1'b0, {(MulAW - 1) {1'b1}}});
  localparam logic [MacW-1:0] S18Min = ~S18Max;
  localparam logic [MacW-1:0] U16Max = MacW'({DacW{1'b1}});

  logic sum_neg;
  logic in_range;
  logic at_max;
  logic at_min;
  // no destination is wider than the product
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MacW-1:0] clamped;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sum_neg = sum_q[MacW-1];

  always_comb begin
    unique case (uop_q.range)
      RangeS40: begin
        in_range = signed_fits(sum_q, IntW);
        at_max   = !sum_neg && (!in_range || sum_q == S40Max);
        at_min   = sum_neg && (!in_range || sum_q == S40Min);
        clamped  = in_range ? sum_q : (sum_neg ? S40Min : S40Max);
      end
      RangeS18: begin
        in_range = signed_fits(sum_q, MulAW);
        at_max   = !sum_neg && (!in_range || sum_q == S18Max);
        at_min   = sum_neg && (!in_range || sum_q == S18Min);
        clamped  = in_range ? sum_q : (sum_neg ? S18Min : S18Max);
      end
      RangeU16: begin
        in_range = !sum_neg && (sum_q >> DacW) == '0;
        at_max   = !sum_neg && (!in_range || sum_q == U16Max);
        at_min   = sum_neg || sum_q == '0;
        clamped  = in_range ? sum_q : (sum_neg ? '0 : U16Max);
      end
      RangeS48: begin
        in_range = 1'b1;
        at_max   = 1'b0;
        at_min   = 1'b0;
        clamped  = sum_q;
      end
      default: begin
        in_range = 1'b1;
        at_max   = 1'b0;
        at_min   = 1'b0;
        clamped  = sum_q;
      end
    endcase
  end

  // working registers take the request at grant and the results at clamp
  always_ff @(posedge clk_i) begin
    if (grant) begin
      neg_q        <= granted_req.neg;
      err_q        <= granted_req.err;
      gain_p_q     <= granted_req.gain_p;
      shift_p_q    <= granted_req.shift_p;
      gain_i_q     <= granted_req.gain_i;
      shift_i_q    <= granted_req.shift_i;
      lock_thr_q   <= granted_req.lock_thr;
      unlock_thr_q <= granted_req.unlock_thr;
      search_q     <= granted_req.search;
      avg_shift_q  <= granted_req.avg_shift;
      bias_q       <= granted_req.bias;
      stop_hi_q    <= granted_req.stop_hi;
      stop_lo_q    <= granted_req.stop_lo;
      upd_avg_q    <= granted_req.upd_avg;
      acc_q        <= granted_req.acc;
      avg_q        <= granted_req.avg;
      out_q        <= '0;
      dac_q        <= '0;
      err18_q      <= '0;
      temp_q       <= '0;
      temp_pos_q   <= 1'b0;
      temp_neg_q   <= 1'b0;
      err_sat_q    <= 1'b0;
      acc_sat_q    <= 1'b0;
      acc_held_q   <= 1'b0;
      out_sat_q    <= 1'b0;
      out_hi_q     <= 1'b0;
      out_lo_q     <= 1'b0;
      dac_sat_q    <= 1'b0;
      dac_hi_q     <= 1'b0;
      dac_lo_q     <= 1'b0;
      avg_sat_q    <= 1'b0;
      lock_ok_q    <= 1'b0;
      unlock_hit_q <= 1'b0;
    end else if (state_q == StClamp) begin
      unique case (uop_q.dst)
        OpdErr18: begin
          err18_q   <= clamped[MulAW-1:0];
          err_sat_q <= !in_range;
        end
        OpdLockCmp:   lock_ok_q <= !sum_neg;
        OpdUnlockCmp: unlock_hit_q <= sum_neg;
        OpdTemp: begin
          temp_q     <= clamped[TempW-1:0];
          temp_pos_q <= !sum_neg && sum_q != '0;
          temp_neg_q <= sum_neg;
        end
        OpdAcc: begin
          acc_q      <= clamped[IntW-1:0];
          acc_sat_q  <= !in_range;
          acc_held_q <= held_q;
        end
        OpdOut: begin
          out_q     <= clamped[IntW-1:0];
          out_sat_q <= !in_range;
          out_hi_q  <= at_max;
          out_lo_q  <= at_min;
        end
        OpdDac: begin
          dac_q     <= clamped[DacW-1:0];
          dac_sat_q <= !in_range;
          dac_hi_q  <= at_max;
          dac_lo_q  <= at_min;
        end
        OpdAvg: begin
          avg_q     <= clamped[IntW-1:0];
          avg_sat_q <= !in_range;
        end
        default: ;
      endcase
    end
  end

  // response
  assign rsp_valid_o = rsp_valid_q;

  always_comb begin
    rsp_o            = '0;
    rsp_o.acc        = acc_q;
    rsp_o.out        = out_q;
    rsp_o.avg        = avg_q;
    rsp_o.dac        = dac_q;
    rsp_o.err_sat    = err_sat_q;
    rsp_o.acc_sat    = acc_sat_q;
    rsp_o.acc_held   = acc_held_q;
    rsp_o.out_sat    = out_sat_q;
    rsp_o.out_hi     = out_hi_q || dac_hi_q;
    rsp_o.out_lo     = out_lo_q || dac_lo_q;
    rsp_o.avg_sat    = avg_sat_q;
    rsp_o.dac_sat    = dac_sat_q;
    rsp_o.lock_ok    = lock_ok_q;
    rsp_o.unlock_hit = unlock_hit_q;
  end

`ifndef SYNTHESIS
  initial begin
    assert (CFG.IntW == IntW && CFG.FracW == FracW && CFG.DacW == DacW && CFG.GainW == MulBW)
    else $error("kfl_dd_mac: configuration widths differ from the package widths");
  end

  logic reset_active;
  kfl_dd_mop_e op_q;
  int unsigned elapsed_q;
  int unsigned expected_latency;

  assign reset_active = !rst_ni;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q      <= MOP_AUX_FIRST;
      elapsed_q <= 0;
    end else if (grant) begin
      op_q      <= granted_req.op;
      elapsed_q <= 1;
    end else if (state_q != StIdle) begin
      elapsed_q <= elapsed_q + 1;
    end
  end

  always_comb begin
    unique case (op_q)
      MOP_PHASE:  expected_latency = LatPhase;
      MOP_FREQ:   expected_latency = LatFreq;
      MOP_SEARCH: expected_latency = LatSearch;
      MOP_HOLD:   expected_latency = LatHold;
      default:    expected_latency = LatAux;
    endcase
  end

  grant_only_when_idle :
  assert property (@(posedge clk_i) disable iff (reset_active)
      (req_ready_o != '0) |-> state_q == StIdle);

  one_request_in_flight :
  assert property (@(posedge clk_i) disable iff (reset_active)
      (state_q != StIdle) |-> req_ready_o == '0);

  grant_op_known :
  assert property (@(posedge clk_i) disable iff (reset_active)
      grant |-> !$isunknown(granted_req.op) && start_pc(granted_req.op) != PcIdle);

  rsp_at_latency :
  assert property (@(posedge clk_i) disable iff (reset_active)
      (rsp_valid_o != '0) |-> $onehot(rsp_valid_o) && rsp_valid_o[port_q]
      && elapsed_q == expected_latency);

  rsp_one_tick :
  assert property (@(posedge clk_i) disable iff (reset_active)
      (rsp_valid_o != '0) |=> rsp_valid_o == '0);

  rsp_not_late :
  assert property (@(posedge clk_i) disable iff (reset_active)
      (state_q != StIdle) |-> elapsed_q < expected_latency);

  temp_exact :
  assert property (@(posedge clk_i) disable iff (reset_active)
      state_q == StClamp && uop_q.dst == OpdTemp |-> signed_fits(sum_q, TempW));

  adder_exact :
  assert property (@(posedge clk_i) disable iff (reset_active)
      state_q == StAdd |-> signed_fits(opc_q, MacW - 2) && signed_fits(x_term, MacW - 2));
`endif

endmodule
