module kfl_alu
  import kfl_pkg::*;
#(
    parameter kfl_cfg_t CFG = KflCfgDefault,
    parameter int unsigned NumReq = NumAluReq,
    parameter type req_t = kfl_alu_req_t,
    parameter type rsp_t = kfl_alu_rsp_t,
    parameter type rreq_t = kfl_rbus_req_t,
    parameter type rrsp_t = kfl_rbus_rsp_t
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic  [NumReq-1:0] req_valid_i,
    output logic  [NumReq-1:0] req_ready_o,
    input  req_t               req_i      [NumReq],
    output rsp_t               rsp_o      [NumReq],
    output rreq_t              rbus_o,
    input  rrsp_t              rbus_i
);

  // the exact sum is the 48-bit adder with two extension bits above it
  localparam int unsigned ExactW = AluW + 2;
  localparam int unsigned ProdW = MulAW + MulBW + 1;
  localparam int unsigned PortW = (NumReq > 1) ? $clog2(NumReq) : 1;
  localparam int unsigned GainShiftLsb = GainW;
  localparam int unsigned GainShiftBias = 18;

  // sign of the aligned term
  localparam logic [2:0] SignPlus = 3'd0;
  localparam logic [2:0] SignMinus = 3'd1;
  localparam logic [2:0] SignNot = 3'd2;
  localparam logic [2:0] SignFlag = 3'd3;
  localparam logic [2:0] SignAbs = 3'd4;

  // term gates
  localparam logic [2:0] GateAlways = 3'd0;
  localparam logic [2:0] GateNotFirst = 3'd1;
  localparam logic [2:0] GateClose = 3'd2;
  localparam logic [2:0] GateAux = 3'd3;
  localparam logic [2:0] GateNotAux = 3'd4;

  // carry in
  localparam logic [1:0] CinZero = 2'd0;
  localparam logic [1:0] CinOne = 2'd1;
  localparam logic [1:0] CinCarry = 2'd2;

  // result ranges
  localparam logic [2:0] RangeS48 = 3'd0;
  localparam logic [2:0] RangeS24 = 3'd1;
  localparam logic [2:0] RangeS33 = 3'd2;
  localparam logic [2:0] RangeS36 = 3'd3;
  localparam logic [2:0] RangeU16 = 3'd4;
  localparam logic [2:0] RangeU48 = 3'd5;

  typedef struct packed {
    kfl_opnd_e dst;
    kfl_opnd_e a;
    kfl_opnd_e b;
    kfl_opnd_e c;
    logic mul;
    logic a_signed;
    logic shift_gain;
    logic [ShiftW-1:0] shift;
    logic [2:0] sign;
    logic [2:0] x_gate;
    logic [2:0] c_gate;
    logic c_unsigned;
    logic [1:0] cin;
    logic save_carry;
    logic [2:0] range;
    logic [ImmW-1:0] imm;
    logic last;
  } uop_t;

  // microcode
  localparam int unsigned NumUops = 67;
  localparam int unsigned PcW = $clog2(NumUops);

  localparam logic [PcW-1:0] PcWord = PcW'(0);
  localparam logic [PcW-1:0] PcClkWin = PcW'(4);
  localparam logic [PcW-1:0] PcLasWin = PcW'(7);
  localparam logic [PcW-1:0] PcLasSrv = PcW'(9);
  localparam logic [PcW-1:0] PcServo = PcW'(15);
  localparam logic [PcW-1:0] PcDrift = PcW'(30);
  localparam logic [PcW-1:0] PcSweep = PcW'(33);
  localparam logic [PcW-1:0] PcCheck = PcW'(40);
  localparam logic [PcW-1:0] PcIdle = PcW'(66);

  localparam logic [ImmW-1:0] ImmLoadOffset = ImmW'(0 - CFG.LoadOffset);
  localparam logic [ImmW-1:0] ImmAluChain = ImmW'(0 - CFG.AluChain);

  // verilog_format: off
  localparam uop_t Ucode[NumUops] = '{
    // WORD
    '{dst: OP_T0, a: OP_Y, b: OP_ZERO, c: OP_NOMINAL, c_unsigned: 1'b1, range: RangeU48,
      default: '0},
    '{dst: OP_INT_NEXT, a: OP_DETUNE, b: OP_ZERO, c: OP_T0, c_unsigned: 1'b1, sign: SignFlag,
      range: RangeU48, default: '0},
    '{dst: OP_OUT_NEXT, a: OP_Y, b: OP_ZERO, c: OP_ZERO, default: '0},
    '{dst: OP_SLEW_NEXT, a: OP_Y, b: OP_ZERO, c: OP_ZERO, last: 1'b1, default: '0},

    // CLK_WIN
    '{dst: OP_T0, a: OP_WIN_DARK, b: OP_N_DET, c: OP_WIN_SUM, mul: 1'b1, sign: SignMinus,
      x_gate: GateAux, default: '0},
    '{dst: OP_RC, a: OP_T0, b: OP_ZERO, c: OP_RC, c_gate: GateNotFirst, sign: SignFlag,
      range: RangeS36, default: '0},
    '{dst: OP_AC, a: OP_RC, b: OP_ZERO, c: OP_AC, x_gate: GateClose, range: RangeS36,
      last: 1'b1, default: '0},

    // LAS_WIN
    '{dst: OP_RL, a: OP_WIN_SUM, b: OP_ZERO, c: OP_RL, c_gate: GateNotFirst, range: RangeS36,
      default: '0},
    '{dst: OP_AL, a: OP_RL, b: OP_ZERO, c: OP_AL, x_gate: GateClose, range: RangeS36,
      last: 1'b1, default: '0},

    // LAS_SRV
    '{dst: OP_T0, a: OP_AL_LO, b: OP_LAS_GAIN, c: OP_ZERO, mul: 1'b1, shift: ShiftW'(18),
      default: '0},
    '{dst: OP_T0, a: OP_AL_HI, b: OP_LAS_GAIN, c: OP_T0, mul: 1'b1, a_signed: 1'b1,
      default: '0},
    '{dst: OP_LZ, a: OP_T0, b: OP_LAS_GAIN, c: OP_LZ, shift_gain: 1'b1, sign: SignFlag,
      range: RangeS24, default: '0},
    '{dst: OP_LDAC_MID, a: OP_LZ, b: OP_ZERO, c: OP_LAS_BIAS, shift: ShiftW'(8),
      range: RangeU16, default: '0},
    '{dst: OP_LDAC_HI, a: OP_LAS_DEPTH, b: OP_ZERO, c: OP_LDAC_MID, range: RangeU16,
      default: '0},
    '{dst: OP_LDAC_LO, a: OP_LAS_DEPTH, b: OP_ZERO, c: OP_LDAC_MID, sign: SignMinus,
      range: RangeU16, last: 1'b1, default: '0},

    // SERVO
    '{dst: OP_ERR, a: OP_ERR, b: OP_ZERO, c: OP_ZERO, sign: SignFlag, range: RangeS36,
      default: '0},
    '{dst: OP_T0, a: OP_ERR_LO, b: OP_KP, c: OP_ZERO, mul: 1'b1, shift: ShiftW'(18),
      default: '0},
    '{dst: OP_T0, a: OP_ERR_HI, b: OP_KP, c: OP_T0, mul: 1'b1, a_signed: 1'b1, default: '0},
    '{dst: OP_PTERM, a: OP_T0, b: OP_KP, c: OP_ZERO, shift_gain: 1'b1, default: '0},
    '{dst: OP_T0, a: OP_ERR_LO, b: OP_KI, c: OP_ZERO, mul: 1'b1, shift: ShiftW'(18),
      default: '0},
    '{dst: OP_T0, a: OP_ERR_HI, b: OP_KI, c: OP_T0, mul: 1'b1, a_signed: 1'b1, default: '0},
    '{dst: OP_ITERM, a: OP_T0, b: OP_KI, c: OP_ZERO, shift_gain: 1'b1, default: '0},
    '{dst: OP_T0, a: OP_ERR_LO, b: OP_KD, c: OP_ZERO, mul: 1'b1, shift: ShiftW'(18),
      default: '0},
    '{dst: OP_T0, a: OP_ERR_HI, b: OP_KD, c: OP_T0, mul: 1'b1, a_signed: 1'b1, default: '0},
    '{dst: OP_GTERM, a: OP_T0, b: OP_KD, c: OP_ZERO, shift_gain: 1'b1, default: '0},
    '{dst: OP_LOCK_CMP, a: OP_ERR, b: OP_ZERO, c: OP_LOCK_THR, sign: SignAbs, default: '0},
    '{dst: OP_UNLOCK_CMP, a: OP_ERR, b: OP_ZERO, c: OP_UNLOCK_THR, sign: SignAbs,
      default: '0},
    '{dst: OP_FINT, a: OP_ITERM, b: OP_ZERO, c: OP_FINT, range: RangeS33, default: '0},
    '{dst: OP_DRIFT, a: OP_GTERM, b: OP_ZERO, c: OP_DRIFT, default: '0},
    '{dst: OP_Y, a: OP_PTERM, b: OP_ZERO, c: OP_FINT, range: RangeS33, last: 1'b1,
      default: '0},

    // DRIFT
    '{dst: OP_RESIDUE, a: OP_DRIFT_LO16, b: OP_ZERO, c: OP_RESIDUE, save_carry: 1'b1,
      default: '0},
    '{dst: OP_FINT, a: OP_DRIFT, b: OP_ZERO, c: OP_FINT, shift: ShiftW'(16), cin: CinCarry,
      range: RangeS33, default: '0},
    '{dst: OP_Y, a: OP_PTERM, b: OP_ZERO, c: OP_FINT, range: RangeS33, last: 1'b1,
      default: '0},

    // SWEEP
    '{dst: OP_LEVEL, a: OP_ERR, b: OP_ZERO, c: OP_LEVEL, c_gate: GateNotFirst, range: RangeS36,
      default: '0},
    '{dst: OP_BEST_CMP, a: OP_BEST, b: OP_ZERO, c: OP_LEVEL, sign: SignMinus, default: '0},
    '{dst: OP_BEST, a: OP_LEVEL, b: OP_ZERO, c: OP_ZERO, range: RangeS36, default: '0},
    '{dst: OP_MAG, a: OP_SWEEP_STEP, b: OP_ZERO, c: OP_MAG, x_gate: GateAux, range: RangeS33,
      default: '0},
    '{dst: OP_OFFSET, a: OP_MAG, b: OP_ZERO, c: OP_ZERO, sign: SignFlag, range: RangeS33,
      default: '0},
    '{dst: OP_MIN_CMP, a: OP_SWEEP_MIN, b: OP_ZERO, c: OP_BEST, sign: SignMinus, default: '0},
    '{dst: OP_FINT, a: OP_BEST_OFF, b: OP_ZERO, c: OP_FINT, range: RangeS33, last: 1'b1,
      default: '0},

    // CHECK C1, G - LOAD_OFFSET - SETTLE
    '{dst: OP_T0, a: OP_IMM, b: OP_ZERO, c: OP_STG_GUARD, imm: ImmLoadOffset, default: '0},
    '{dst: OP_CHK, a: OP_STG_SETTLE, b: OP_ZERO, c: OP_T0, sign: SignMinus, default: '0},

    // C2, G - 2 - DARK_LEAD
    '{dst: OP_T0, a: OP_IMM, b: OP_ZERO, c: OP_STG_GUARD, imm: ImmW'(0 - 2), default: '0},
    '{dst: OP_CHK, a: OP_STG_DARK_LEAD, b: OP_ZERO, c: OP_T0, sign: SignMinus, default: '0},

    // C3, X - ALU_CHAIN - 2 CI
    '{dst: OP_T0, a: OP_IMM, b: OP_ZERO, c: OP_STG_DEAD, imm: ImmAluChain, default: '0},
    '{dst: OP_CHK, a: OP_STG_CI, b: OP_IMM, c: OP_T0, mul: 1'b1, sign: SignMinus,
      imm: ImmW'(2), default: '0},

    // C4, E + CI - N_DET CI - DET_DELAY - 1
    '{dst: OP_T0, a: OP_STG_CI, b: OP_ZERO, c: OP_STG_DETECT, default: '0},
    '{dst: OP_T0, a: OP_STG_N_DET, b: OP_STG_CI, c: OP_T0, mul: 1'b1, sign: SignMinus,
      default: '0},
    '{dst: OP_CHK, a: OP_STG_DET_DELAY, b: OP_ZERO, c: OP_T0, sign: SignNot, default: '0},

    // C5, P + CI - N_LAS CI - LAS_DELAY - 1, or P alone without laser samples
    '{dst: OP_T0, a: OP_STG_CI, b: OP_ZERO, c: OP_STG_PUMP, x_gate: GateAux, default: '0},
    '{dst: OP_T0, a: OP_STG_N_LAS, b: OP_STG_CI, c: OP_T0, mul: 1'b1, sign: SignMinus,
      x_gate: GateAux, default: '0},
    '{dst: OP_CHK, a: OP_STG_LAS_DELAY, b: OP_ZERO, c: OP_T0, sign: SignNot, x_gate: GateAux,
      default: '0},

    // C6, DARK_LEAD + LAS_DELAY - CI, or DARK_LEAD alone without laser samples
    '{dst: OP_T0, a: OP_STG_LAS_DELAY, b: OP_ZERO, c: OP_STG_DARK_LEAD, x_gate: GateAux,
      default: '0},
    '{dst: OP_CHK, a: OP_STG_CI, b: OP_ZERO, c: OP_T0, sign: SignMinus, x_gate: GateAux,
      default: '0},

    // C7, P + K + DET_DELAY, then the form chosen by N_LAS
    '{dst: OP_T0, a: OP_STG_DARK, b: OP_ZERO, c: OP_STG_PUMP, default: '0},
    '{dst: OP_T0, a: OP_STG_DET_DELAY, b: OP_ZERO, c: OP_T0, default: '0},
    '{dst: OP_T0, a: OP_STG_LAS_DELAY, b: OP_ZERO, c: OP_T0, sign: SignMinus, x_gate: GateAux,
      default: '0},
    '{dst: OP_T0, a: OP_STG_DARK_LEAD, b: OP_ZERO, c: OP_T0, x_gate: GateNotAux, default: '0},
    '{dst: OP_T0, a: OP_STG_N_LAS, b: OP_STG_CI, c: OP_T0, mul: 1'b1, sign: SignMinus,
      x_gate: GateAux, default: '0},
    '{dst: OP_CHK, a: OP_STG_CI, b: OP_ZERO, c: OP_T0, sign: SignMinus, x_gate: GateNotAux,
      default: '0},

    // C8, CI - CONV_TIMEOUT - 1
    '{dst: OP_CHK, a: OP_STG_TIMEOUT, b: OP_ZERO, c: OP_STG_CI, sign: SignNot, default: '0},

    // C9, CI - 36 SCK_HALF - CAPTURE_DELAY - 7
    '{dst: OP_T0, a: OP_STG_SCK_HALF, b: OP_IMM, c: OP_STG_CAPTURE, mul: 1'b1,
      imm: ImmW'(36), default: '0},
    '{dst: OP_T0, a: OP_IMM, b: OP_ZERO, c: OP_T0, imm: ImmW'(6), default: '0},
    '{dst: OP_CHK, a: OP_T0, b: OP_ZERO, c: OP_STG_CI, sign: SignNot, default: '0},

    // C9, 2 SCK_HALF + 1 - CAPTURE_DELAY
    '{dst: OP_T0, a: OP_STG_SCK_HALF, b: OP_IMM, c: OP_ZERO, mul: 1'b1, cin: CinOne,
      imm: ImmW'(2), default: '0},
    '{dst: OP_CHK, a: OP_STG_CAPTURE, b: OP_ZERO, c: OP_T0, sign: SignMinus, last: 1'b1,
      default: '0},

    // idle
    '{dst: OP_ZERO, a: OP_ZERO, b: OP_ZERO, c: OP_ZERO, default: '0}
  };
  // verilog_format: on

  // latency from grant to done, fixed per routine
  localparam int unsigned LatWord = 17;
  localparam int unsigned LatClkWin = 15;
  localparam int unsigned LatLasWin = 8;
  localparam int unsigned LatServo = 75;
  localparam int unsigned LatDrift = 13;
  localparam int unsigned LatSweep = 31;
  localparam int unsigned LatLasSrv = 30;
  localparam int unsigned LatCheck = 124;

  typedef enum logic [2:0] {
    StIdle,
    StRead,
    StMul,
    StAlign,
    StAdd,
    StClamp,
    StWrite
  } state_e;

  function automatic logic [PcW-1:0] start_pc(kfl_routine_e routine);
    unique case (routine)
      R_WORD: start_pc = PcWord;
      R_CLK_WIN: start_pc = PcClkWin;
      R_LAS_WIN: start_pc = PcLasWin;
      R_SERVO: start_pc = PcServo;
      R_DRIFT: start_pc = PcDrift;
      R_SWEEP: start_pc = PcSweep;
      R_LAS_SRV: start_pc = PcLasSrv;
      R_CHECK: start_pc = PcCheck;
      default: start_pc = PcIdle;
    endcase
  endfunction

  // the table is not a power of two long, so a stray address reads the idle entry
  function automatic uop_t uop_at(logic [PcW-1:0] pc);
    return (pc < PcW'(NumUops)) ? Ucode[pc] : Ucode[PcIdle];
  endfunction

  function automatic logic gate_pass(logic [2:0] gate, logic [NumFlags-1:0] flags);
    unique case (gate)
      GateNotFirst: gate_pass = !flags[FlagFirst];
      GateClose: gate_pass = flags[FlagClose];
      GateAux: gate_pass = flags[FlagAux];
      GateNotAux: gate_pass = !flags[FlagAux];
      GateAlways: gate_pass = 1'b1;
      default: gate_pass = 1'b1;
    endcase
  endfunction

  // the alu serves its own operands on every lane and the owners leave them at zero
  function automatic logic [AluW-1:0] own_operand(kfl_opnd_e addr, logic [ImmW-1:0] imm,
                                                  logic [AluW-1:0] t0, logic [AluW-1:0] t1);
    unique case (addr)
      OP_IMM:  own_operand = AluW'($signed(imm));
      OP_T0:   own_operand = t0;
      OP_T1:   own_operand = t1;
      default: own_operand = '0;
    endcase
  endfunction

  state_e state_q;
  uop_t uop_q;
  logic [PcW-1:0] pc_q;
  logic [PortW-1:0] port_q;
  logic [NumFlags-1:0] flags_q;
  logic carry16_q;
  logic [AluW-1:0] t0_q;
  logic [AluW-1:0] t1_q;

  logic [AluW-1:0] opa_q;
  logic [GainW+ShiftW-1:0] opb_q;
  logic [AluW-1:0] opc_q;
  logic signed [ProdW-1:0] product;
  logic [ExactW-1:0] term_q;
  logic [AluW-1:0] sum_q;
  logic adder_carry_q;
  logic [1:0] c_ext_q;
  logic [1:0] x_ext_q;

  logic wr_valid_q;
  kfl_opnd_e wr_addr_q;
  logic [AluW-1:0] wr_data_q;
  kfl_alu_flags_t wr_flags_q;
  logic [NumReq-1:0] done_q;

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
  logic last_write;
  logic [PcW-1:0] next_pc;

  assign align_used = uop_q.shift_gain || (uop_q.shift != '0) || (uop_q.sign != SignPlus);
  assign last_write = |done_q;
  assign next_pc = grant ? start_pc(granted_req.routine) : pc_q + PcW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      uop_q   <= Ucode[PcIdle];
      pc_q    <= PcIdle;
      port_q  <= '0;
      flags_q <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (grant) begin
            state_q <= StRead;
            uop_q   <= uop_at(next_pc);
            pc_q    <= next_pc;
            port_q  <= grant_port;
            flags_q <= granted_req.flags;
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
        StMul:   state_q <= align_used ? StAlign : StAdd;
        StAlign: state_q <= StAdd;
        StAdd:   state_q <= StClamp;
        StClamp: begin
          state_q <= StWrite;
          if (!uop_q.last) begin
            uop_q <= uop_at(next_pc);
            pc_q  <= next_pc;
          end
        end
        // the next read waits out the write tick, because owners latch a result only at its end
        StWrite: state_q <= last_write ? StIdle : StRead;
        default: state_q <= StIdle;
      endcase
    end
  end

  // read stage
  // lane b carries a multiplier operand or a gain, both within the low 30 bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AluW-1:0] operand_b;
  /* verilator lint_on UNUSEDSIGNAL */

  assign operand_b = rbus_i.b | own_operand(uop_q.b, uop_q.imm, t0_q, t1_q);

  always_ff @(posedge clk_i) begin
    if (state_q == StRead) begin
      opa_q <= rbus_i.a | own_operand(uop_q.a, uop_q.imm, t0_q, t1_q);
      opb_q <= operand_b[GainW+ShiftW-1:0];
      opc_q <= rbus_i.c | own_operand(uop_q.c, uop_q.imm, t0_q, t1_q);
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
      .a_i       (opa_q[MulAW-1:0]),
      .b_i       (opb_q[MulBW-1:0]),
      .a_signed_i(uop_q.a_signed),
      .b_signed_i(1'b0),
      .p_o       (product)
  );

  // align stage
  logic signed [ExactW-1:0] x_value;
  logic [ShiftW-1:0] shift_amount;
  logic signed [ExactW-1:0] shifted;
  logic negate;

  assign x_value = uop_q.mul ? ExactW'(product) : ExactW'($signed(opa_q));
  assign shift_amount = uop_q.shift_gain ?
      opb_q[GainShiftLsb+:ShiftW] - ShiftW'(GainShiftBias) : uop_q.shift;
  assign shifted = x_value >>> shift_amount;

  always_comb begin
    unique case (uop_q.sign)
      SignMinus: negate = 1'b1;
      SignFlag:  negate = flags_q[FlagNeg];
      SignAbs:   negate = !shifted[ExactW-1];
      default:   negate = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StAlign) begin
      if (negate) begin
        term_q <= -shifted;
      end else if (uop_q.sign == SignNot) begin
        term_q <= ~shifted;
      end else begin
        term_q <= shifted;
      end
    end
  end

  // add stage
  logic [ExactW-1:0] c_term;
  logic [ExactW-1:0] x_term;
  logic carry_in;

  always_comb begin
    c_term = '0;
    if (gate_pass(uop_q.c_gate, flags_q)) begin
      c_term = uop_q.c_unsigned ? ExactW'(opc_q) : ExactW'($signed(opc_q));
    end
    x_term = '0;
    if (gate_pass(uop_q.x_gate, flags_q)) begin
      x_term = align_used ? term_q : x_value;
    end
    unique case (uop_q.cin)
      CinOne:   carry_in = 1'b1;
      CinCarry: carry_in = carry16_q;
      CinZero:  carry_in = 1'b0;
      default:  carry_in = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StAdd) begin
      {adder_carry_q, sum_q} <= {1'b0, c_term[AluW-1:0]} + {1'b0, x_term[AluW-1:0]} +
          (AluW + 1)'(carry_in);
      c_ext_q <= c_term[ExactW-1-:2];
      x_ext_q <= x_term[ExactW-1-:2];
    end
  end

  // clamp and write stage
  logic [ExactW-1:0] exact;
  logic [1:0] exact_top;
  logic in_range;
  logic [AluW-1:0] clamped;

  assign exact_top = c_ext_q + x_ext_q + 2'(adder_carry_q);
  assign exact = {exact_top, sum_q};

  function automatic logic signed_fits(logic [ExactW-1:0] value, int unsigned width);
    logic [ExactW-1:0] upper;
    upper = value >> (width - 1);
    return (upper == '0) || (upper == ({ExactW{1'b1}} >> (width - 1)));
  endfunction

  always_comb begin
    unique case (uop_q.range)
      RangeS24: in_range = signed_fits(exact, 24);
      RangeS33: in_range = signed_fits(exact, 33);
      RangeS36: in_range = signed_fits(exact, 36);
      RangeU16: in_range = (exact >> 16) == '0;
      RangeU48: in_range = (exact >> AluW) == '0;
      RangeS48: in_range = signed_fits(exact, AluW);
      default:  in_range = signed_fits(exact, AluW);
    endcase
    clamped = exact[AluW-1:0];
    if (!in_range) begin
      unique case (uop_q.range)
        RangeS24: clamped = exact[ExactW-1] ? AluW'(-(64'sd1 <<< 23)) : AluW'((64'sd1 <<< 23) - 1);
        RangeS33: clamped = exact[ExactW-1] ? AluW'(-(64'sd1 <<< 32)) : AluW'((64'sd1 <<< 32) - 1);
        RangeS36: clamped = exact[ExactW-1] ? AluW'(-(64'sd1 <<< 35)) : AluW'((64'sd1 <<< 35) - 1);
        RangeU16: clamped = exact[ExactW-1] ? '0 : AluW'(16'hffff);
        RangeU48: clamped = exact[ExactW-1] ? '0 : '1;
        default:
        clamped = exact[ExactW-1] ? {1'b1, {(AluW - 1) {1'b0}}} : {1'b0, {(AluW - 1) {1'b1}}};
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
      wr_addr_q  <= OP_ZERO;
      wr_data_q  <= '0;
      wr_flags_q <= '0;
      done_q     <= '0;
      carry16_q  <= 1'b0;
    end else begin
      wr_valid_q <= state_q == StClamp;
      done_q     <= '0;
      if (state_q == StClamp) begin
        wr_addr_q        <= uop_q.dst;
        wr_data_q        <= clamped;
        wr_flags_q.neg   <= exact[ExactW-1];
        wr_flags_q.zero  <= exact == '0;
        wr_flags_q.sat   <= !in_range;
        wr_flags_q.carry <= adder_carry_q;
        if (uop_q.save_carry) begin
          carry16_q <= exact[16];
        end
        if (uop_q.last) begin
          done_q[port_q] <= 1'b1;
        end
      end
    end
  end

  // scratch registers
  always_ff @(posedge clk_i) begin
    if (state_q == StClamp && uop_q.dst == OP_T0) begin
      t0_q <= clamped;
    end
    if (state_q == StClamp && uop_q.dst == OP_T1) begin
      t1_q <= clamped;
    end
  end

  // bus and responses
  always_comb begin
    rbus_o = '0;
    rbus_o.rd_a = uop_q.a;
    rbus_o.rd_b = uop_q.b;
    rbus_o.rd_c = uop_q.c;
    rbus_o.wr_valid = wr_valid_q;
    rbus_o.wr_addr = wr_addr_q;
    rbus_o.wr_data = wr_data_q;
    rbus_o.wr_flags = wr_flags_q;
  end

  for (genvar i = 0; i < NumReq; i++) begin : g_rsp
    always_comb begin
      rsp_o[i] = '0;
      rsp_o[i].done = done_q[i];
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (CFG.LoadOffset < (1 << (ImmW - 1)) && CFG.AluChain < (1 << (ImmW - 1)))
    else $error("kfl_alu: LoadOffset and AluChain must fit the signed immediate");
  end

  logic reset_active;
  kfl_routine_e routine_q;
  int unsigned elapsed_q;
  int unsigned expected_latency;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      routine_q <= R_WORD;
      elapsed_q <= 0;
    end else if (grant) begin
      routine_q <= granted_req.routine;
      elapsed_q <= 1;
    end else if (state_q != StIdle) begin
      elapsed_q <= elapsed_q + 1;
    end
  end

  assign reset_active = !rst_ni;

  always_comb begin
    unique case (routine_q)
      R_WORD: expected_latency = LatWord;
      R_CLK_WIN: expected_latency = LatClkWin;
      R_LAS_WIN: expected_latency = LatLasWin;
      R_SERVO: expected_latency = LatServo;
      R_DRIFT: expected_latency = LatDrift;
      R_SWEEP: expected_latency = LatSweep;
      R_LAS_SRV: expected_latency = LatLasSrv;
      default: expected_latency = LatCheck;
    endcase
  end

  grant_only_when_idle :
  assert property (@(posedge clk_i) disable iff (reset_active) (req_ready_o != '0) |-> state_q == StIdle);

  one_routine_in_flight :
  assert property (@(posedge clk_i) disable iff (reset_active) (state_q != StIdle) |-> req_ready_o == '0);

  done_at_latency :
  assert property (@(posedge clk_i) disable iff (reset_active) (done_q != '0) |-> $onehot(
      done_q
  ) && done_q[port_q] && elapsed_q == expected_latency);

  done_not_missed :
  assert property (@(posedge clk_i) disable iff (reset_active)
      (state_q != StIdle && elapsed_q == expected_latency) |-> done_q[port_q]);

  done_once :
  assert property (@(posedge clk_i) disable iff (reset_active) (done_q != '0) |=> state_q == StIdle);

  no_write_when_idle :
  assert property (@(posedge clk_i) disable iff (reset_active) wr_valid_q |-> state_q == StWrite);

  grant_routine_known :
  assert property (@(posedge clk_i) disable iff (reset_active) grant |-> !$isunknown(granted_req));

  // the formal proof assumes that every requester sends a defined routine
  grant_routine_defined :
  assert property (@(posedge clk_i) disable iff (reset_active)
      grant |-> granted_req.routine <= R_CHECK);

  grant_when_idle :
  assert property (@(posedge clk_i) disable iff (reset_active)
      (state_q == StIdle && req_valid_i != '0) |-> req_ready_o != '0);
`endif

endmodule
