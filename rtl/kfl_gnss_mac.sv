module kfl_gnss_mac
  import kfl_gnss_pkg::*;
#(
    parameter int unsigned NumReq = NumMacReq,
    parameter type req_t = kfl_gnss_mac_req_t,
    parameter type rsp_t = kfl_gnss_mac_rsp_t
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
  localparam int unsigned WideW = PredW;
  localparam int unsigned ExactW = WideW + 1;
  localparam int unsigned HiW = WideW - MacW;
  localparam int unsigned PortW = (NumReq > 1) ? $clog2(NumReq) : 1;
  localparam int unsigned AmountW = 7;
  localparam int unsigned NumOpnd = 32;

  // latency from grant to response, fixed per routine
  localparam int unsigned LatLoad = 4;
  localparam int unsigned LatMeas = 28;
  localparam int unsigned LatAcq = 45;
  localparam int unsigned LatTrack = 37;
  localparam int unsigned LatAdvance = 8;
  localparam int unsigned LatLearn = 12;
  localparam int unsigned LatWindow = 33;
  localparam int unsigned LatHold = 13;

  typedef enum logic [4:0] {
    OpdZero,
    OpdOne,
    OpdTe,
    OpdDelay,
    OpdCorr,
    OpdTec,
    OpdPrev,
    OpdE,
    OpdDc,
    OpdTemp,
    OpdInteg,
    OpdY,
    OpdSum,
    OpdAvg,
    OpdAvgNew,
    OpdAvgNewFrac,
    OpdDrift,
    OpdPred,
    OpdLockThr,
    OpdUnlockThr,
    OpdFreqThr,
    OpdJamThr,
    OpdSlewRate
  } opnd_e;

  typedef enum logic [4:0] {
    DstNone,
    DstCorr,
    DstTemp,
    DstSlope,
    DstTec,
    DstE,
    DstDc,
    DstJam,
    DstInteg,
    DstY,
    DstYFlags,
    DstSlew,
    DstSum,
    DstAvgNew,
    DstDrift,
    DstPred,
    DstLockCmp,
    DstUnlockCmp,
    DstJamCmp,
    DstFreqCmp
  } dst_e;

  // multiplier operands
  localparam logic [1:0] MulQerr = 2'd0;
  localparam logic [1:0] MulKp = 2'd1;
  localparam logic [1:0] MulKi = 2'd2;
  localparam logic [1:0] MulKf = 2'd3;

  // shift of the aligned term, positive amounts right and negative ones left
  localparam logic [3:0] ShNone = 4'd0;
  localparam logic [3:0] ShConst = 4'd1;
  localparam logic [3:0] ShKp = 4'd2;
  localparam logic [3:0] ShKi = 4'd3;
  localparam logic [3:0] ShKf = 4'd4;
  localparam logic [3:0] ShWin = 4'd5;
  localparam logic [3:0] ShSlope = 4'd6;
  localparam logic [3:0] ShHalfWin = 4'd7;
  localparam logic [3:0] ShDShift = 4'd8;

  // sign of the aligned term
  localparam logic [1:0] SignPlus = 2'd0;
  localparam logic [1:0] SignMinus = 2'd1;
  localparam logic [1:0] SignSaw = 2'd2;
  localparam logic [1:0] SignNegAbs = 2'd3;

  // write conditions
  localparam logic [1:0] CondAlways = 2'd0;
  localparam logic [1:0] CondStep = 2'd1;
  localparam logic [1:0] CondInteg = 2'd2;
  localparam logic [1:0] CondChain = 2'd3;

  // result ranges
  localparam logic [2:0] RangeNone = 3'd0;
  localparam logic [2:0] RangeS24 = 3'd1;
  localparam logic [2:0] RangeS40 = 3'd2;
  localparam logic [2:0] RangeS48 = 3'd3;
  localparam logic [2:0] RangeS64 = 3'd4;
  localparam logic [2:0] RangeY = 3'd5;
  localparam logic [2:0] RangeYFlags = 3'd6;
  localparam logic [2:0] RangeJam = 3'd7;

  typedef struct packed {
    dst_e dst;
    opnd_e x;
    opnd_e c;
    logic mul;
    logic [1:0] mul_sel;
    logic [3:0] shift;
    logic [4:0] amount;
    logic sat;
    logic [1:0] sign;
    logic x_digital;
    logic wide;
    logic halve;
    logic [1:0] cond;
    logic [2:0] range;
    logic last;
  } uop_t;

  // microcode
  localparam int unsigned NumUops = 49;
  localparam int unsigned PcW = $clog2(NumUops);

  localparam logic [PcW-1:0] PcMeas = PcW'(0);
  localparam logic [PcW-1:0] PcAcq = PcW'(8);
  localparam logic [PcW-1:0] PcTrack = PcW'(21);
  localparam logic [PcW-1:0] PcLoad = PcW'(31);
  localparam logic [PcW-1:0] PcAdvance = PcW'(32);
  localparam logic [PcW-1:0] PcLearn = PcW'(34);
  localparam logic [PcW-1:0] PcWindow = PcW'(37);
  localparam logic [PcW-1:0] PcHold = PcW'(45);
  localparam logic [PcW-1:0] PcIdle = PcW'(48);

  // verilog_format: off
  localparam uop_t Ucode[NumUops] = '{
    // MEAS
    '{dst: DstCorr, x: OpdZero, c: OpdOne, mul: 1'b1, mul_sel: MulQerr, shift: ShConst,
      amount: 5'd23, halve: 1'b1, range: RangeS48, default: '0},
    '{dst: DstTemp, x: OpdDelay, c: OpdTe, sign: SignMinus, default: '0},
    '{dst: DstTec, x: OpdCorr, c: OpdTemp, sign: SignSaw, range: RangeS40, default: '0},
    '{dst: DstE, x: OpdTec, c: OpdZero, range: RangeS24, default: '0},
    '{dst: DstJamCmp, x: OpdTec, c: OpdJamThr, sign: SignNegAbs, default: '0},
    '{dst: DstTemp, x: OpdTec, c: OpdOne, shift: ShConst, amount: 5'd3, halve: 1'b1,
      default: '0},
    '{dst: DstJam, x: OpdTemp, c: OpdZero, sign: SignMinus, range: RangeJam, default: '0},
    '{dst: DstSlew, x: OpdY, c: OpdSlewRate, x_digital: 1'b1, range: RangeS48, last: 1'b1,
      default: '0},

    // ACQ
    '{dst: DstCorr, x: OpdZero, c: OpdOne, mul: 1'b1, mul_sel: MulQerr, shift: ShConst,
      amount: 5'd23, halve: 1'b1, range: RangeS48, default: '0},
    '{dst: DstTemp, x: OpdDelay, c: OpdTe, sign: SignMinus, default: '0},
    '{dst: DstTec, x: OpdCorr, c: OpdTemp, sign: SignSaw, range: RangeS40, default: '0},
    '{dst: DstE, x: OpdTec, c: OpdZero, range: RangeS24, default: '0},
    '{dst: DstJamCmp, x: OpdTec, c: OpdJamThr, sign: SignNegAbs, default: '0},
    '{dst: DstTemp, x: OpdTec, c: OpdOne, shift: ShConst, amount: 5'd3, halve: 1'b1,
      default: '0},
    '{dst: DstJam, x: OpdTemp, c: OpdZero, sign: SignMinus, range: RangeJam, default: '0},
    '{dst: DstTemp, x: OpdPrev, c: OpdTec, sign: SignMinus, default: '0},
    '{dst: DstDc, x: OpdTemp, c: OpdZero, range: RangeS24, default: '0},
    '{dst: DstFreqCmp, x: OpdTemp, c: OpdFreqThr, sign: SignNegAbs, default: '0},
    '{dst: DstInteg, x: OpdZero, c: OpdInteg, mul: 1'b1, mul_sel: MulKf, shift: ShKf, sat: 1'b1,
      sign: SignMinus, cond: CondStep, range: RangeY, default: '0},
    '{dst: DstY, x: OpdInteg, c: OpdZero, range: RangeYFlags, default: '0},
    '{dst: DstSlew, x: OpdY, c: OpdSlewRate, x_digital: 1'b1, range: RangeS48, last: 1'b1,
      default: '0},

    // TRACK
    '{dst: DstCorr, x: OpdZero, c: OpdOne, mul: 1'b1, mul_sel: MulQerr, shift: ShConst,
      amount: 5'd23, halve: 1'b1, range: RangeS48, default: '0},
    '{dst: DstTemp, x: OpdDelay, c: OpdTe, sign: SignMinus, default: '0},
    '{dst: DstTec, x: OpdCorr, c: OpdTemp, sign: SignSaw, range: RangeS40, default: '0},
    '{dst: DstE, x: OpdTec, c: OpdZero, range: RangeS24, default: '0},
    '{dst: DstLockCmp, x: OpdTec, c: OpdLockThr, sign: SignNegAbs, default: '0},
    '{dst: DstUnlockCmp, x: OpdTec, c: OpdUnlockThr, sign: SignNegAbs, default: '0},
    '{dst: DstYFlags, x: OpdY, c: OpdZero, range: RangeYFlags, default: '0},
    '{dst: DstInteg, x: OpdZero, c: OpdInteg, mul: 1'b1, mul_sel: MulKi, shift: ShKi, sat: 1'b1,
      sign: SignMinus, cond: CondInteg, range: RangeY, default: '0},
    '{dst: DstY, x: OpdZero, c: OpdInteg, mul: 1'b1, mul_sel: MulKp, shift: ShKp, sat: 1'b1,
      sign: SignMinus, range: RangeY, default: '0},
    '{dst: DstSlew, x: OpdY, c: OpdSlewRate, x_digital: 1'b1, range: RangeS48, last: 1'b1,
      default: '0},

    // LOAD
    '{dst: DstSlew, x: OpdY, c: OpdSlewRate, x_digital: 1'b1, range: RangeS48, last: 1'b1,
      default: '0},

    // ADVANCE
    '{dst: DstPred, x: OpdDrift, c: OpdPred, wide: 1'b1, range: RangeS64, default: '0},
    '{dst: DstSlew, x: OpdY, c: OpdSlewRate, x_digital: 1'b1, range: RangeS48, last: 1'b1,
      default: '0},

    // LEARN
    '{dst: DstSum, x: OpdInteg, c: OpdSum, wide: 1'b1, default: '0},
    '{dst: DstPred, x: OpdDrift, c: OpdPred, wide: 1'b1, range: RangeS64, default: '0},
    '{dst: DstSlew, x: OpdY, c: OpdSlewRate, x_digital: 1'b1, range: RangeS48, last: 1'b1,
      default: '0},

    // WINDOW
    '{dst: DstSum, x: OpdInteg, c: OpdSum, wide: 1'b1, default: '0},
    '{dst: DstAvgNew, x: OpdSum, c: OpdZero, shift: ShWin, wide: 1'b1, range: RangeS48,
      default: '0},
    '{dst: DstTemp, x: OpdAvg, c: OpdAvgNew, sign: SignMinus, default: '0},
    '{dst: DstSlope, x: OpdTemp, c: OpdZero, shift: ShSlope, sat: 1'b1, range: RangeS48,
      default: '0},
    '{dst: DstTemp, x: OpdDrift, c: OpdTemp, sign: SignMinus, default: '0},
    '{dst: DstDrift, x: OpdTemp, c: OpdDrift, shift: ShDShift, wide: 1'b1, cond: CondChain,
      range: RangeS48, default: '0},
    '{dst: DstPred, x: OpdDrift, c: OpdAvgNewFrac, shift: ShHalfWin, wide: 1'b1,
      range: RangeS64, default: '0},
    '{dst: DstSlew, x: OpdY, c: OpdSlewRate, x_digital: 1'b1, range: RangeS48, last: 1'b1,
      default: '0},

    // HOLD
    '{dst: DstPred, x: OpdDrift, c: OpdPred, wide: 1'b1, range: RangeS64, default: '0},
    '{dst: DstY, x: OpdPred, c: OpdOne, shift: ShConst, amount: 5'd15, wide: 1'b1,
      halve: 1'b1, range: RangeY, default: '0},
    '{dst: DstSlew, x: OpdY, c: OpdSlewRate, x_digital: 1'b1, range: RangeS48, last: 1'b1,
      default: '0},

    // idle
    '{dst: DstNone, x: OpdZero, c: OpdZero, default: '0}
  };
  // verilog_format: on

  typedef enum logic [2:0] {
    StIdle,
    StRead,
    StMul,
    StAlign,
    StAdd,
    StAddHi,
    StClamp
  } state_e;

  function automatic logic [PcW-1:0] start_pc(kfl_gnss_mop_e op);
    unique case (op)
      MOP_LOAD:    start_pc = PcLoad;
      MOP_MEAS:    start_pc = PcMeas;
      MOP_ACQ:     start_pc = PcAcq;
      MOP_TRACK:   start_pc = PcTrack;
      MOP_ADVANCE: start_pc = PcAdvance;
      MOP_LEARN:   start_pc = PcLearn;
      MOP_WINDOW:  start_pc = PcWindow;
      MOP_HOLD:    start_pc = PcHold;
      default:     start_pc = PcIdle;
    endcase
  endfunction

  // the table is not a power of two long, so a stray address reads the idle entry
  function automatic uop_t uop_at(logic [PcW-1:0] pc);
    return (pc < PcW'(NumUops)) ? Ucode[pc] : Ucode[PcIdle];
  endfunction

  function automatic logic fits(logic signed [ExactW-1:0] number, int unsigned width);
    logic signed [ExactW-1:0] upper;
    upper = number >>> (width - 1);
    return (upper == '0) || (upper == '1);
  endfunction

  function automatic logic [WideW-1:0] limit(logic signed [ExactW-1:0] number,
                                             int unsigned width);
    logic [WideW-1:0] top;
    top = {1'b0, {(WideW - 1) {1'b1}}} >> (WideW - width);
    if (fits(number, width)) begin
      return number[WideW-1:0];
    end
    return number[ExactW-1] ? ~top : top;
  endfunction

  state_e state_q;
  uop_t uop_q;
  logic [PcW-1:0] pc_q;
  logic [PortW-1:0] port_q;
  logic [NumReq-1:0] rsp_valid_q;

  // operands taken at grant
  logic saw_sign_q;
  logic step_en_q;
  logic digital_q;
  logic chain_q;
  logic signed [TeW-1:0] te_q;
  logic signed [QerrW-1:0] qerr_q;
  logic [RecipW-1:0] recip_q;
  logic signed [DelayW-1:0] delay_q;
  logic signed [TeW-1:0] prev_q;
  kfl_gnss_gain_t kp_q;
  kfl_gnss_gain_t ki_q;
  kfl_gnss_gain_t kf_q;
  logic [ThrW-1:0] lock_thr_q;
  logic [ThrW-1:0] unlock_thr_q;
  logic [ThrW-1:0] freq_thr_q;
  logic [JamThrW-1:0] jam_thr_q;
  logic [TickW-1:0] tps_q;
  logic [YMaxW-1:0] y_max_q;
  logic signed [SlewW-1:0] slew_rate_q;
  logic [WExpW-1:0] w_exp_q;
  logic [DShiftW-1:0] d_shift_q;
  logic signed [YW-1:0] a_q;

  // working registers
  logic signed [MacW-1:0] corr_q;
  logic signed [WideW-1:0] temp_q;
  logic signed [TeW-1:0] tec_q;
  logic signed [ClampW-1:0] e_q;
  logic signed [ClampW-1:0] dc_q;
  logic signed [JamW-1:0] jam_q;
  logic signed [YW-1:0] integ_q;
  logic signed [YW-1:0] y_q;
  logic signed [YW-1:0] slew_q;
  logic signed [SumW-1:0] sum_q;
  logic signed [YW-1:0] a_new_q;
  logic signed [DriftW-1:0] d_q;
  logic signed [PredW-1:0] p_q;
  logic clamp_q;
  logic lock_ok_q;
  logic unlock_hit_q;
  logic jam_hit_q;
  logic freq_hit_q;
  logic y_hi_q;
  logic y_lo_q;
  logic i_sat_q;
  logic y_sat_q;
  logic d_sat_q;
  logic p_sat_q;
  logic slope_sat_q;

  // pipeline registers
  logic signed [WideW-1:0] opa_q;
  logic signed [WideW-1:0] opc_q;
  logic signed [AmountW-1:0] amount_q;
  logic [MulAW-1:0] mul_a_q;
  logic [MulBW-1:0] mul_b_q;
  logic mul_a_signed_q;
  logic mul_b_signed_q;
  logic signed [ProdW-1:0] product;
  logic signed [WideW-1:0] term_q;
  logic term_sat_q;
  logic term_neg_q;
  logic term_zero_q;
  logic [MacW-1:0] sum_lo_q;
  logic carry_q;
  logic signed [ExactW-1:0] exact_q;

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

  assign align_used = uop_q.mul || (uop_q.shift != ShNone);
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
        StAdd:   state_q <= uop_q.wide ? StAddHi : StClamp;
        StAddHi: state_q <= StClamp;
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
  logic signed [WideW-1:0] operands[NumOpnd];
  logic signed [AmountW-1:0] amount;
  logic signed [AmountW-1:0] w_amount;

  assign w_amount = AmountW'(w_exp_q);

  always_comb begin
    for (int i = 0; i < NumOpnd; i++) begin
      operands[i] = '0;
    end
    operands[OpdOne]        = WideW'(1);
    operands[OpdTe]         = WideW'(te_q);
    operands[OpdDelay]      = WideW'(delay_q);
    operands[OpdCorr]       = WideW'(corr_q);
    operands[OpdTec]        = WideW'(tec_q);
    operands[OpdPrev]       = WideW'(prev_q);
    operands[OpdE]          = WideW'(e_q);
    operands[OpdDc]         = WideW'(dc_q);
    operands[OpdTemp]       = temp_q;
    operands[OpdInteg]      = WideW'(integ_q);
    operands[OpdY]          = WideW'(y_q);
    operands[OpdSum]        = sum_q;
    operands[OpdAvg]        = WideW'(a_q);
    operands[OpdAvgNew]     = WideW'(a_new_q);
    operands[OpdAvgNewFrac] = {a_new_q, {LearnFracW{1'b0}}};
    operands[OpdDrift]      = WideW'(d_q);
    operands[OpdPred]       = p_q;
    operands[OpdLockThr]    = WideW'(lock_thr_q);
    operands[OpdUnlockThr]  = WideW'(unlock_thr_q);
    operands[OpdFreqThr]    = WideW'(freq_thr_q);
    operands[OpdJamThr]     = WideW'(jam_thr_q);
    operands[OpdSlewRate]   = WideW'(slew_rate_q);
  end

  always_comb begin
    unique case (uop_q.shift)
      ShConst:   amount = AmountW'(uop_q.amount);
      ShKp:      amount = AmountW'(kp_q.shift);
      ShKi:      amount = AmountW'(ki_q.shift);
      ShKf:      amount = AmountW'(kf_q.shift);
      ShWin:     amount = w_amount;
      ShSlope:   amount = w_amount - AmountW'(LearnFracW);
      ShHalfWin: amount = AmountW'(1) - w_amount;
      ShDShift:  amount = AmountW'(d_shift_q);
      default:   amount = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StRead) begin
      opa_q    <= (uop_q.x_digital && !digital_q) ? '0 : operands[uop_q.x];
      opc_q    <= operands[uop_q.c];
      amount_q <= amount;
      unique case (uop_q.mul_sel)
        MulQerr: begin
          mul_a_q        <= qerr_q;
          mul_b_q        <= recip_q;
          mul_a_signed_q <= 1'b1;
          mul_b_signed_q <= 1'b0;
        end
        MulKf: begin
          mul_a_q        <= kf_q.mant;
          mul_b_q        <= dc_q;
          mul_a_signed_q <= 1'b0;
          mul_b_signed_q <= 1'b1;
        end
        MulKi: begin
          mul_a_q        <= ki_q.mant;
          mul_b_q        <= e_q;
          mul_a_signed_q <= 1'b0;
          mul_b_signed_q <= 1'b1;
        end
        default: begin
          mul_a_q        <= kp_q.mant;
          mul_b_q        <= e_q;
          mul_a_signed_q <= 1'b0;
          mul_b_signed_q <= 1'b1;
        end
      endcase
    end
  end

  // multiply stage
  kfl_mul #(
      .AWidth   (MulAW),
      .BWidth   (MulBW),
      .ProdWidth(ProdW)
  ) u_mul (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (state_q == StMul),
      .a_i       (mul_a_q),
      .b_i       (mul_b_q),
      .a_signed_i(mul_a_signed_q),
      .b_signed_i(mul_b_signed_q),
      .p_o       (product)
  );

  // align stage
  // A left shift saturates when the value does not fit in 48 minus the shift bits, which
  // the mask tests beside the shifter instead of behind it.
  logic signed [WideW-1:0] x_value;
  logic signed [WideW-1:0] shifted;
  logic [AmountW-1:0] left_amount;
  logic [WideW-1:0] keep_mask;
  logic left_fits;
  logic align_fits;
  logic signed [WideW-1:0] term;

  assign x_value = uop_q.mul ? WideW'(product) : opa_q;
  assign left_amount = AmountW'(0) - amount_q;
  assign keep_mask = {WideW{1'b1}} << (AmountW'(MacW - 1) - left_amount);
  assign left_fits = ((x_value ^ {WideW{x_value[WideW-1]}}) & keep_mask) == '0;

  always_comb begin
    if (amount_q[AmountW-1]) begin
      shifted    = x_value <<< left_amount;
      align_fits = left_fits;
    end else begin
      shifted    = x_value >>> amount_q;
      align_fits = fits(ExactW'(shifted), MacW);
    end
    term = shifted;
    if (uop_q.sat && !align_fits) begin
      term = x_value[WideW-1] ? ~(WideW'({1'b0, {(MacW - 1) {1'b1}}}))
                              : WideW'({1'b0, {(MacW - 1) {1'b1}}});
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StAlign) begin
      term_q     <= term;
      term_sat_q <= uop_q.sat && !align_fits;
    end
  end

  // add stage, one 48-bit adder with two passes for a wide value
  logic signed [WideW-1:0] x_term;
  logic negate;
  logic [WideW-1:0] addend;
  logic high_pass;
  logic [MacW-1:0] add_a;
  logic [MacW-1:0] add_b;
  logic add_carry_in;
  logic [MacW:0] add_sum;

  assign x_term = align_used ? term_q : opa_q;
  assign high_pass = state_q == StAddHi;

  always_comb begin
    unique case (uop_q.sign)
      SignMinus:  negate = 1'b1;
      SignSaw:    negate = !saw_sign_q;
      SignNegAbs: negate = !x_term[WideW-1];
      SignPlus:   negate = 1'b0;
      default:    negate = 1'b0;
    endcase
  end

  assign addend = negate ? ~x_term : x_term;
  assign add_a = high_pass ? MacW'($signed(opc_q[WideW-1:MacW])) : opc_q[MacW-1:0];
  assign add_b = high_pass ? MacW'($signed(addend[WideW-1:MacW])) : addend[MacW-1:0];
  assign add_carry_in = high_pass ? carry_q : negate;
  assign add_sum = {1'b0, add_a} + {1'b0, add_b} + {{MacW{1'b0}}, add_carry_in};

  always_ff @(posedge clk_i) begin
    if (state_q == StAdd) begin
      term_neg_q  <= term_q[WideW-1];
      term_zero_q <= term_q == '0;
      sum_lo_q    <= add_sum[MacW-1:0];
      carry_q     <= add_sum[MacW];
      exact_q     <= ExactW'($signed({opc_q[MacW-1] ^ addend[MacW-1] ^ add_sum[MacW],
                                      add_sum[MacW-1:0]}));
    end else if (state_q == StAddHi) begin
      exact_q <= {add_sum[HiW:0], sum_lo_q};
    end
  end

  // clamp stage
  // The limit compares run on 51 bits. A value beyond 50 bits is out of range by its sign,
  // which a parallel test of the upper bits finds, so no compare spans the 65-bit sum.
  localparam int unsigned CmpW = MacW + 3;

  logic signed [ExactW-1:0] value;
  logic [JamW-2:0] jam_max_q;
  logic signed [CmpW-1:0] limit_wide;
  logic signed [CmpW-1:0] value_short;
  logic signed [CmpW-1:0] above;
  logic signed [CmpW-1:0] below;
  logic value_neg;
  logic value_big;
  logic limit_at_max;
  logic limit_at_min;
  logic limit_in_range;
  logic in_range;
  logic at_max;
  logic at_min;
  logic [WideW-1:0] clamped;
  logic cond_pass;

  // |J| < TPS * 8, taken from the settled TPS a tick after grant
  always_ff @(posedge clk_i) begin
    jam_max_q <= {tps_q - 1'b1, {(FineW - 1) {1'b1}}};
  end

  assign value = uop_q.halve ? exact_q >>> 1 : exact_q;
  assign value_neg = value[ExactW-1];
  assign value_big = !fits(value, CmpW - 1);
  assign value_short = value[CmpW-1:0];
  assign limit_wide = (uop_q.range == RangeJam) ? CmpW'(jam_max_q) : CmpW'(y_max_q);
  assign above = value_short - limit_wide;
  assign below = value_short + limit_wide;
  assign limit_at_max = value_big ? !value_neg : !above[CmpW-1];
  assign limit_at_min = value_big ? value_neg : below[CmpW-1] || below == '0;
  assign limit_in_range = !value_big && (above[CmpW-1] || above == '0) && !below[CmpW-1];

  always_comb begin
    at_max = 1'b0;
    at_min = 1'b0;
    unique case (uop_q.range)
      RangeS24: begin
        in_range = fits(value, ClampW);
        clamped  = WideW'(value_neg ? ClampLo : ClampHi);
        if (in_range) begin
          clamped = value[WideW-1:0];
        end
      end
      RangeS40: begin
        in_range = fits(value, TeW);
        clamped  = limit(value, TeW);
      end
      RangeS48: begin
        in_range = fits(value, MacW);
        clamped  = limit(value, MacW);
      end
      RangeS64: begin
        in_range = fits(value, WideW);
        clamped  = limit(value, WideW);
      end
      RangeY, RangeYFlags, RangeJam: begin
        at_max   = limit_at_max;
        at_min   = limit_at_min;
        in_range = limit_in_range;
        clamped  = value[WideW-1:0];
        if (uop_q.range != RangeYFlags && !in_range) begin
          clamped = value_neg ? WideW'(-limit_wide) : WideW'(limit_wide);
        end
      end
      RangeNone: begin
        in_range = 1'b1;
        clamped  = value[WideW-1:0];
      end
      default: begin
        in_range = 1'b1;
        clamped  = value[WideW-1:0];
      end
    endcase
  end

  always_comb begin
    unique case (uop_q.cond)
      CondStep:  cond_pass = step_en_q && freq_hit_q;
      CondInteg: cond_pass = !clamp_q && !(y_hi_q && term_neg_q)
                             && !(y_lo_q && !term_neg_q && !term_zero_q);
      CondChain:  cond_pass = chain_q;
      CondAlways: cond_pass = 1'b1;
      default:    cond_pass = 1'b1;
    endcase
  end

  // working registers take the request at grant and the results at clamp
  always_ff @(posedge clk_i) begin
    if (grant) begin
      saw_sign_q   <= granted_req.saw_sign;
      step_en_q    <= granted_req.step_en;
      digital_q    <= granted_req.digital;
      chain_q      <= granted_req.chain;
      te_q         <= granted_req.te;
      qerr_q       <= granted_req.qerr;
      recip_q      <= granted_req.tick_recip;
      delay_q      <= granted_req.delay;
      prev_q       <= granted_req.te_c_prev;
      kp_q         <= granted_req.kp;
      ki_q         <= granted_req.ki;
      kf_q         <= granted_req.kf;
      lock_thr_q   <= granted_req.lock_thr;
      unlock_thr_q <= granted_req.unlock_thr;
      freq_thr_q   <= granted_req.freq_thr;
      jam_thr_q    <= granted_req.jam_thr;
      tps_q        <= granted_req.tps;
      y_max_q      <= granted_req.y_max;
      slew_rate_q  <= granted_req.slew_rate;
      w_exp_q      <= granted_req.w_exp;
      d_shift_q    <= granted_req.d_shift;
      a_q          <= granted_req.a;
      a_new_q      <= granted_req.a;
      integ_q      <= granted_req.integ;
      y_q          <= granted_req.y;
      sum_q        <= granted_req.sum;
      d_q          <= granted_req.d;
      p_q          <= granted_req.p;
      corr_q       <= '0;
      temp_q       <= '0;
      tec_q        <= '0;
      e_q          <= '0;
      dc_q         <= '0;
      jam_q        <= '0;
      slew_q       <= '0;
      clamp_q      <= 1'b0;
      lock_ok_q    <= 1'b0;
      unlock_hit_q <= 1'b0;
      jam_hit_q    <= 1'b0;
      freq_hit_q   <= 1'b0;
      y_hi_q       <= 1'b0;
      y_lo_q       <= 1'b0;
      i_sat_q      <= granted_req.i_sat;
      y_sat_q      <= granted_req.y_sat;
      d_sat_q      <= granted_req.d_sat;
      p_sat_q      <= granted_req.p_sat;
      slope_sat_q  <= 1'b0;
    end else if (state_q == StClamp && cond_pass) begin
      unique case (uop_q.dst)
        DstCorr: corr_q <= clamped[MacW-1:0];
        DstTemp: temp_q <= clamped;
        DstSlope: begin
          temp_q      <= clamped;
          slope_sat_q <= term_sat_q || !in_range;
        end
        DstTec:  tec_q <= clamped[TeW-1:0];
        DstE: begin
          e_q     <= clamped[ClampW-1:0];
          clamp_q <= !in_range;
        end
        DstDc:  dc_q <= clamped[ClampW-1:0];
        DstJam: jam_q <= clamped[JamW-1:0];
        DstInteg: begin
          integ_q <= clamped[YW-1:0];
          i_sat_q <= !in_range;
        end
        DstY: begin
          y_q     <= clamped[YW-1:0];
          y_sat_q <= !in_range && uop_q.range == RangeY;
          y_hi_q  <= at_max;
          y_lo_q  <= at_min;
        end
        DstYFlags: begin
          y_hi_q <= at_max;
          y_lo_q <= at_min;
        end
        DstSlew: slew_q <= clamped[YW-1:0];
        DstSum: sum_q <= clamped;
        DstAvgNew: a_new_q <= clamped[YW-1:0];
        DstDrift: begin
          d_q     <= clamped[DriftW-1:0];
          d_sat_q <= !in_range || slope_sat_q;
        end
        DstPred: begin
          p_q     <= clamped;
          p_sat_q <= !in_range;
        end
        DstLockCmp:   lock_ok_q <= !value_neg;
        DstUnlockCmp: unlock_hit_q <= value_neg;
        DstJamCmp:    jam_hit_q <= value_neg;
        DstFreqCmp:   freq_hit_q <= value_neg;
        default: ;
      endcase
    end
  end

  // response
  assign rsp_valid_o = rsp_valid_q;

  always_comb begin
    rsp_o            = '0;
    rsp_o.te_c       = tec_q;
    rsp_o.clamp      = clamp_q;
    rsp_o.lock_ok    = lock_ok_q;
    rsp_o.unlock_hit = unlock_hit_q;
    rsp_o.jam_hit    = jam_hit_q;
    rsp_o.freq_hit   = freq_hit_q;
    rsp_o.jam        = jam_q;
    rsp_o.integ      = integ_q;
    rsp_o.i_sat      = i_sat_q;
    rsp_o.y          = y_q;
    rsp_o.y_sat      = y_sat_q;
    rsp_o.sum        = sum_q;
    rsp_o.a          = a_new_q;
    rsp_o.d          = d_q;
    rsp_o.d_sat      = d_sat_q;
    rsp_o.p          = p_q;
    rsp_o.p_sat      = p_sat_q;
    rsp_o.slew       = slew_q;
  end

`ifndef SYNTHESIS
  logic reset_active;
  kfl_gnss_mop_e op_q;
  int unsigned elapsed_q;
  int unsigned expected_latency;

  assign reset_active = !rst_ni;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q      <= MOP_LOAD;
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
      MOP_LOAD:    expected_latency = LatLoad;
      MOP_MEAS:    expected_latency = LatMeas;
      MOP_ACQ:     expected_latency = LatAcq;
      MOP_TRACK:   expected_latency = LatTrack;
      MOP_ADVANCE: expected_latency = LatAdvance;
      MOP_LEARN:   expected_latency = LatLearn;
      MOP_WINDOW:  expected_latency = LatWindow;
      default:     expected_latency = LatHold;
    endcase
  end

  grant_only_when_idle :
  assert property (@(posedge clk_i) disable iff (reset_active)
      (req_ready_o != '0) |-> state_q == StIdle);

  one_routine_at_a_time :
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

  // a narrow add is exact only on operands of 48 bits
  narrow_add_exact :
  assert property (@(posedge clk_i) disable iff (reset_active)
      state_q == StAdd && !uop_q.wide |-> fits(ExactW'(opc_q), MacW)
      && fits(ExactW'(x_term), MacW));

  // written values stay inside their range, so saturation never wraps
  y_inside_limit :
  assert property (@(posedge clk_i) disable iff (reset_active)
      state_q == StClamp && cond_pass && uop_q.range == RangeY |->
      (CmpW'($signed(clamped[YW-1:0])) <= limit_wide)
      && (CmpW'($signed(clamped[YW-1:0])) >= -limit_wide));

  saturation_keeps_sign :
  assert property (@(posedge clk_i) disable iff (reset_active)
      state_q == StClamp && !in_range && uop_q.range inside {RangeS24, RangeS40, RangeS48,
      RangeS64, RangeY, RangeJam} |-> clamped[WideW-1] == value_neg || clamped == '0);

  jam_inside_limit :
  assert property (@(posedge clk_i) disable iff (reset_active)
      state_q == StClamp && uop_q.dst == DstJam |->
      (CmpW'($signed(clamped[JamW-1:0])) <= limit_wide)
      && (CmpW'($signed(clamped[JamW-1:0])) >= -limit_wide));

  // the window sum adds at most 2^16 values below 2^47, so it cannot leave 64 bits
  window_sum_inside :
  assert property (@(posedge clk_i) disable iff (reset_active)
      state_q == StClamp && uop_q.dst == DstSum |-> fits(value, WideW));

  wide_sum_exact :
  assert property (@(posedge clk_i) disable iff (reset_active)
      state_q == StAlign && !uop_q.sat && amount_q[AmountW-1] |->
      ((x_value ^ {WideW{x_value[WideW-1]}}) >> (AmountW'(WideW - 1) - left_amount)) == '0);
`endif

endmodule
