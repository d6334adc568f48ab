module tb_alu;
  import kfl_pkg::*;

  localparam int unsigned NumPorts = NumAluReq;
  localparam longint U48Max = (64'sd1 <<< 48) - 1;
  localparam longint S48Max = (64'sd1 <<< 47) - 1;
  localparam longint S36Max = (64'sd1 <<< 35) - 1;
  localparam longint S33Max = (64'sd1 <<< 32) - 1;
  localparam longint S24Max = (64'sd1 <<< 23) - 1;
  localparam longint U16Max = 65535;

  typedef enum int {
    K_VALUE,
    K_FLAGS,
    K_RESIDUE
  } kind_e;

  typedef struct {
    kfl_opnd_e addr;
    longint    x;
    longint    lo;
    longint    hi;
    kind_e     kind;
    bit        internal;
  } exp_t;

  typedef struct {
    kfl_routine_e routine;
    logic [NumFlags-1:0] flags;
    bit cand0;
    bit last;
  } pend_t;

  logic clk;
  logic rst_n;

  logic [NumPorts-1:0] req_valid;
  logic [NumPorts-1:0] req_ready;
  kfl_alu_req_t req[NumPorts];
  kfl_alu_rsp_t rsp[NumPorts];
  kfl_rbus_req_t rbus_req;
  kfl_rbus_rsp_t rbus_rsp;

  kfl_alu #(
    .CFG   (KflCfgDefault),
    .NumReq(NumPorts),
    .req_t (kfl_alu_req_t),
    .rsp_t (kfl_alu_rsp_t),
    .rreq_t(kfl_rbus_req_t),
    .rrsp_t(kfl_rbus_rsp_t)
  ) dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .req_valid_i(req_valid),
    .req_ready_o(req_ready),
    .req_i      (req),
    .rsp_o      (rsp),
    .rbus_o     (rbus_req),
    .rbus_i     (rbus_rsp)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // register-bus owners
  longint rf[128];
  logic [AluW-1:0] lanes[128];
  bit det_signed;

  bit unlock_neg;
  bit best_neg;
  bit best_zero;
  bit min_neg;
  int chk_writes;
  int chk_negs;

  assign rbus_rsp.a = lanes[rbus_req.rd_a];
  assign rbus_rsp.b = lanes[rbus_req.rd_b];
  assign rbus_rsp.c = lanes[rbus_req.rd_c];

  // checker state
  int errors;
  longint cycle;
  longint budget;
  string test_name;

  pend_t pend_q[NumPorts][$];
  pend_t shown[NumPorts];
  bit was_waiting[NumPorts];
  kfl_alu_req_t was_req[NumPorts];
  bit busy;
  int cur_port;
  pend_t cur;
  longint grant_cycle;
  longint last_write_cycle;
  exp_t exp_q[$];
  int latency[8];
  int routines_done[8];
  int outstanding;
  longint model[128];

  function automatic longint smax(int w);
    return (64'sd1 <<< (w - 1)) - 1;
  endfunction

  function automatic longint smin(int w);
    return -(64'sd1 <<< (w - 1));
  endfunction

  function automatic longint umax(int w);
    return (64'sd1 <<< w) - 1;
  endfunction

  function automatic longint sext(logic [AluW-1:0] d, int w);
    longint v;
    v = longint'({16'h0, d});
    v = v <<< (64 - w);
    return v >>> (64 - w);
  endfunction

  function automatic longint zext(logic [AluW-1:0] d, int w);
    return longint'({16'h0, d}) & umax(w);
  endfunction

  function automatic longint clamp(longint x, longint lo, longint hi);
    if (x < lo) return lo;
    if (x > hi) return hi;
    return x;
  endfunction

  function automatic longint iabs(longint x);
    return (x < 0) ? -x : x;
  endfunction

  // width and signedness of every owner register
  function automatic void owner_fmt(kfl_opnd_e a, output int w, output bit sgn);
    sgn = 1'b1;
    case (a)
      OP_WIN_SUM: w = LasSumW;
      OP_WIN_DARK: begin w = AdcW; sgn = 1'b0; end
      OP_RC, OP_AC, OP_RL, OP_AL, OP_ERR, OP_LEVEL, OP_BEST: w = LiaW;
      OP_LZ: w = LasIntW;
      OP_LDAC_MID, OP_LDAC_HI, OP_LDAC_LO, OP_LAS_BIAS, OP_LAS_DEPTH, OP_RESIDUE: begin
        w = DacW;
        sgn = 1'b0;
      end
      OP_PTERM, OP_ITERM, OP_GTERM, OP_DRIFT, OP_OUT_NEXT, OP_SLEW_NEXT: w = AluW;
      OP_FINT, OP_Y, OP_OFFSET, OP_MAG, OP_BEST_OFF: w = YW;
      OP_DETUNE: begin w = det_signed ? YW : 32; sgn = det_signed; end
      OP_NOMINAL, OP_INT_NEXT: begin w = WordW; sgn = 1'b0; end
      OP_N_DET, OP_STG_N_DET, OP_STG_N_LAS, OP_STG_CI, OP_STG_TIMEOUT, OP_STG_DET_DELAY,
      OP_STG_LAS_DELAY: begin
        w = 10;
        sgn = 1'b0;
      end
      OP_KP, OP_KI, OP_KD, OP_LAS_GAIN: begin w = GainW + ShiftW; sgn = 1'b0; end
      OP_LOCK_THR, OP_UNLOCK_THR, OP_SWEEP_STEP: begin w = 32; sgn = 1'b0; end
      OP_SWEEP_MIN: w = 32;
      OP_STG_GUARD, OP_STG_PUMP, OP_STG_DARK, OP_STG_DETECT, OP_STG_DEAD: begin
        w = TickW;
        sgn = 1'b0;
      end
      OP_STG_SETTLE, OP_STG_DARK_LEAD: begin w = 16; sgn = 1'b0; end
      OP_STG_SCK_HALF: begin w = 3; sgn = 1'b0; end
      OP_STG_CAPTURE: begin w = 4; sgn = 1'b0; end
      default: begin w = 0; sgn = 1'b0; end
    endcase
  endfunction

  function automatic bit alu_owned(kfl_opnd_e a);
    return a inside {OP_ZERO, OP_IMM, OP_T0, OP_T1};
  endfunction

  function automatic logic [AluW-1:0] lane_value(kfl_opnd_e a);
    longint v;
    case (a)
      OP_ZERO, OP_IMM, OP_T0, OP_T1: v = 0;
      OP_LOCK_CMP, OP_UNLOCK_CMP, OP_BEST_CMP, OP_MIN_CMP, OP_CHK: v = 0;
      OP_ERR_LO: v = rf[OP_ERR] & umax(MulAW);
      OP_ERR_HI: v = rf[OP_ERR] >>> MulAW;
      OP_AL_LO: v = rf[OP_AL] & umax(MulAW);
      OP_AL_HI: v = rf[OP_AL] >>> MulAW;
      OP_DRIFT_LO16: v = rf[OP_DRIFT] & umax(16);
      default: v = rf[a];
    endcase
    return v[AluW-1:0];
  endfunction

  // random values, biased to the corners
  function automatic longint rand64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic longint rnd_s(int w);
    int pick;
    longint v;
    int bits;
    pick = $urandom_range(0, 99);
    if (pick < 15) begin
      case ($urandom_range(0, 6))
        0: return smin(w);
        1: return smin(w) + 1;
        2: return -1;
        3: return 0;
        4: return 1;
        5: return smax(w) - 1;
        default: return smax(w);
      endcase
    end
    if (pick < 30) return longint'($urandom_range(0, 511)) - 256;
    bits = $urandom_range(1, w - 1);
    v = rand64() & umax(bits);
    return $urandom_range(0, 1) ? -v - 1 : v;
  endfunction

  function automatic longint rnd_u(int w);
    int pick;
    int bits;
    pick = $urandom_range(0, 99);
    if (pick < 15) begin
      case ($urandom_range(0, 4))
        0: return 0;
        1: return 1;
        2: return 2;
        3: return umax(w) - 1;
        default: return umax(w);
      endcase
    end
    if (pick < 30) return longint'($urandom_range(0, 255));
    bits = $urandom_range(1, w);
    return rand64() & umax(bits);
  endfunction

  function automatic longint rnd_range(longint lo, longint hi);
    longint span;
    span = hi - lo + 1;
    if (span <= 0) return lo;
    return lo + ((rand64() & 64'h7fff_ffff_ffff_ffff) % span);
  endfunction

  function automatic longint rnd_gain();
    longint shift;
    longint mant;
    // most shifts leave a nonzero term, so the products are seen
    case ($urandom_range(0, 9))
      0, 1: shift = 18;
      2: shift = 63;
      3: shift = rnd_range(18, 63);
      default: shift = rnd_range(18, 40);
    endcase
    case ($urandom_range(0, 9))
      0: mant = umax(GainW);
      1: mant = 0;
      2: mant = 1;
      default: mant = rand64() & umax(GainW);
    endcase
    return (shift <<< GainW) | mant;
  endfunction

  function automatic longint rnd_owner(kfl_opnd_e a);
    int w;
    bit sgn;
    owner_fmt(a, w, sgn);
    if (a inside {OP_KP, OP_KI, OP_KD, OP_LAS_GAIN}) return rnd_gain();
    if (a == OP_WIN_SUM) return rnd_u(WinW);
    if (a == OP_MAG) return rnd_u(YW - 1);
    if (a inside {OP_PTERM, OP_ITERM, OP_GTERM} && $urandom_range(0, 3) != 0) return rnd_s(42);
    return sgn ? rnd_s(w) : rnd_u(w);
  endfunction

  function automatic void randomize_owners();
    int w;
    bit sgn;
    det_signed = $urandom_range(0, 1);
    for (int i = 0; i < 128; i++) begin
      owner_fmt(kfl_opnd_e'(i), w, sgn);
      rf[i] = (w == 0) ? 0 : rnd_owner(kfl_opnd_e'(i));
    end
  endfunction

  // reference model of the routines, run on model[]
  function automatic void push(kfl_opnd_e a, longint x, longint lo, longint hi, kind_e kind,
                               bit latch);
    exp_t e;
    e.addr = a;
    e.x = x;
    e.lo = lo;
    e.hi = hi;
    e.kind = kind;
    e.internal = alu_owned(a);
    exp_q.push_back(e);
    if (latch && kind == K_VALUE && !e.internal) begin
      model[a] = clamp(x, lo, hi);
    end else if (latch && kind == K_RESIDUE) begin
      model[a] = x & umax(16);
    end else if (e.internal) begin
      model[a] = clamp(x, lo, hi);
    end
  endfunction

  function automatic longint gain_term(longint e, longint gain);
    longint mant;
    longint shift;
    longint t0;
    mant = gain & umax(GainW);
    shift = (gain >>> GainW) & umax(ShiftW);
    t0 = (e * mant) >>> 18;
    return t0 >>> (shift - 18);
  endfunction

  function automatic bit [9:0] check_fails();
    longint g, p, k, e, x, settle, dl, ci, to, sh, cd, nd, dd, nl, ld;
    bit [9:0] f;
    g = model[OP_STG_GUARD];
    p = model[OP_STG_PUMP];
    k = model[OP_STG_DARK];
    e = model[OP_STG_DETECT];
    x = model[OP_STG_DEAD];
    settle = model[OP_STG_SETTLE];
    dl = model[OP_STG_DARK_LEAD];
    ci = model[OP_STG_CI];
    to = model[OP_STG_TIMEOUT];
    sh = model[OP_STG_SCK_HALF];
    cd = model[OP_STG_CAPTURE];
    nd = model[OP_STG_N_DET];
    dd = model[OP_STG_DET_DELAY];
    nl = model[OP_STG_N_LAS];
    ld = model[OP_STG_LAS_DELAY];
    f = '0;
    f[1] = g < longint'(KflCfgDefault.LoadOffset) + settle;
    f[2] = g < dl + 2;
    f[3] = x < 2 * ci + longint'(KflCfgDefault.AluChain);
    f[4] = e < dd + (nd - 1) * ci + 1;
    f[5] = (nl > 0) && (p < ld + (nl - 1) * ci + 1);
    f[6] = (nl > 0) && (dl + ld < ci);
    if (nl > 0) f[7] = p - ld - (nl - 1) * ci + k + dd < ci;
    else f[7] = dl + p + k + dd < ci;
    f[8] = ci < to + 1;
    f[9] = ci < 36 * sh + cd + 7;
    return f;
  endfunction

  function automatic void run_model(pend_t r);
    bit neg, first, close, aux;
    longint t0, t1, x, ae, bc, mc;
    bit integ;
    neg = r.flags[FlagNeg];
    first = r.flags[FlagFirst];
    close = r.flags[FlagClose];
    aux = r.flags[FlagAux];
    exp_q.delete();
    case (r.routine)
      R_WORD: begin
        t0 = model[OP_NOMINAL] + model[OP_Y];
        push(OP_T0, t0, 0, U48Max, K_VALUE, 1);
        t0 = clamp(t0, 0, U48Max);
        push(OP_INT_NEXT, t0 + (neg ? -model[OP_DETUNE] : model[OP_DETUNE]), 0, U48Max, K_VALUE,
             1);
        push(OP_OUT_NEXT, model[OP_Y], -S48Max - 1, S48Max, K_VALUE, 1);
        push(OP_SLEW_NEXT, model[OP_Y], -S48Max - 1, S48Max, K_VALUE, 1);
      end
      R_CLK_WIN: begin
        t0 = model[OP_WIN_SUM] - (aux ? model[OP_WIN_DARK] * model[OP_N_DET] : 0);
        push(OP_T0, t0, -S48Max - 1, S48Max, K_VALUE, 1);
        push(OP_RC, (first ? 0 : model[OP_RC]) + (neg ? -t0 : t0), -S36Max - 1, S36Max, K_VALUE,
             1);
        push(OP_AC, model[OP_AC] + (close ? model[OP_RC] : 0), -S36Max - 1, S36Max, K_VALUE, 1);
      end
      R_LAS_WIN: begin
        push(OP_RL, (first ? 0 : model[OP_RL]) + model[OP_WIN_SUM], -S36Max - 1, S36Max, K_VALUE,
             1);
        push(OP_AL, model[OP_AL] + (close ? model[OP_RL] : 0), -S36Max - 1, S36Max, K_VALUE, 1);
      end
      R_LAS_SRV: begin
        t1 = gain_term(model[OP_AL], model[OP_LAS_GAIN]);
        push(OP_LZ, model[OP_LZ] + (neg ? -t1 : t1), -S24Max - 1, S24Max, K_VALUE, 1);
        push(OP_LDAC_MID, model[OP_LAS_BIAS] + (model[OP_LZ] >>> 8), 0, U16Max, K_VALUE, 1);
        push(OP_LDAC_HI, model[OP_LDAC_MID] + model[OP_LAS_DEPTH], 0, U16Max, K_VALUE, 1);
        push(OP_LDAC_LO, model[OP_LDAC_MID] - model[OP_LAS_DEPTH], 0, U16Max, K_VALUE, 1);
      end
      R_SERVO: begin
        push(OP_ERR, neg ? -model[OP_ERR] : model[OP_ERR], -S36Max - 1, S36Max, K_VALUE, 1);
        push(OP_PTERM, gain_term(model[OP_ERR], model[OP_KP]), -S48Max - 1, S48Max, K_VALUE, 1);
        push(OP_ITERM, gain_term(model[OP_ERR], model[OP_KI]), -S48Max - 1, S48Max, K_VALUE, 1);
        push(OP_GTERM, gain_term(model[OP_ERR], model[OP_KD]), -S48Max - 1, S48Max, K_VALUE, 1);
        ae = iabs(model[OP_ERR]);
        push(OP_LOCK_CMP, model[OP_LOCK_THR] - ae, 0, 0, K_FLAGS, 0);
        x = model[OP_UNLOCK_THR] - ae;
        push(OP_UNLOCK_CMP, x, 0, 0, K_FLAGS, 0);
        integ = !(x < 0) && !(model[OP_Y] == S33Max && model[OP_ITERM] > 0)
            && !(model[OP_Y] == -S33Max - 1 && model[OP_ITERM] < 0);
        push(OP_FINT, model[OP_FINT] + model[OP_ITERM], -S33Max - 1, S33Max, K_VALUE, integ);
        push(OP_DRIFT, model[OP_DRIFT] + model[OP_GTERM], -S48Max - 1, S48Max, K_VALUE, integ);
        push(OP_Y, model[OP_FINT] + model[OP_PTERM], -S33Max - 1, S33Max, K_VALUE, 1);
      end
      R_DRIFT: begin
        x = model[OP_RESIDUE] + (model[OP_DRIFT] & umax(16));
        push(OP_RESIDUE, x, 0, 0, K_RESIDUE, 1);
        push(OP_FINT, model[OP_FINT] + (model[OP_DRIFT] >>> 16) + (x >>> 16), -S33Max - 1,
             S33Max, K_VALUE, 1);
        push(OP_Y, model[OP_FINT] + model[OP_PTERM], -S33Max - 1, S33Max, K_VALUE, 1);
      end
      R_SWEEP: begin
        push(OP_LEVEL, (first ? 0 : model[OP_LEVEL]) + model[OP_ERR], -S36Max - 1, S36Max,
             K_VALUE, 1);
        bc = model[OP_LEVEL] - model[OP_BEST];
        push(OP_BEST_CMP, bc, 0, 0, K_FLAGS, 0);
        if (close && (r.cand0 || bc > 0)) model[OP_BEST_OFF] = model[OP_OFFSET];
        push(OP_BEST, model[OP_LEVEL], -S36Max - 1, S36Max, K_VALUE, close && (r.cand0 || bc > 0));
        push(OP_MAG, model[OP_MAG] + (aux ? model[OP_SWEEP_STEP] : 0), -S33Max - 1, S33Max,
             K_VALUE, close);
        push(OP_OFFSET, neg ? -model[OP_MAG] : model[OP_MAG], -S33Max - 1, S33Max, K_VALUE, close);
        mc = model[OP_BEST] - model[OP_SWEEP_MIN];
        push(OP_MIN_CMP, mc, 0, 0, K_FLAGS, 0);
        push(OP_FINT, model[OP_FINT] + model[OP_BEST_OFF], -S33Max - 1, S33Max, K_VALUE,
             close && r.last && !(mc < 0));
      end
      default: ;
    endcase
  endfunction

  // owner latching of a bus write, from the design's own data and flags
  function automatic void owner_write(kfl_opnd_e a, logic [AluW-1:0] d, kfl_alu_flags_t fl);
    int w;
    bit sgn;
    bit integ;
    bit latch;
    latch = 1'b1;
    case (a)
      OP_UNLOCK_CMP: begin unlock_neg = fl.neg; latch = 1'b0; end
      OP_BEST_CMP: begin best_neg = fl.neg; best_zero = fl.zero; latch = 1'b0; end
      OP_MIN_CMP: begin min_neg = fl.neg; latch = 1'b0; end
      OP_LOCK_CMP: latch = 1'b0;
      OP_CHK: begin
        chk_writes++;
        if (fl.neg) chk_negs++;
        latch = 1'b0;
      end
      OP_RESIDUE: begin rf[a] = zext(d, 16); latch = 1'b0; end
      OP_FINT, OP_DRIFT: begin
        if (busy && cur.routine == R_SERVO) begin
          integ = !unlock_neg && !(rf[OP_Y] == S33Max && rf[OP_ITERM] > 0)
              && !(rf[OP_Y] == -S33Max - 1 && rf[OP_ITERM] < 0);
          latch = integ;
        end else if (busy && cur.routine == R_SWEEP) begin
          latch = a == OP_FINT && cur.flags[FlagClose] && cur.last && !min_neg;
        end
      end
      OP_BEST: begin
        latch = busy && cur.flags[FlagClose] && (cur.cand0 || (!best_neg && !best_zero));
        if (latch) rf[OP_BEST_OFF] = rf[OP_OFFSET];
      end
      OP_MAG, OP_OFFSET: latch = busy && cur.flags[FlagClose];
      default: ;
    endcase
    if (latch) begin
      owner_fmt(a, w, sgn);
      if (w > 0) rf[a] = sgn ? sext(d, w) : zext(d, w);
    end
  endfunction

  function automatic void check_write(kfl_opnd_e a, logic [AluW-1:0] d, kfl_alu_flags_t fl);
    exp_t e;
    longint v;
    logic [AluW-1:0] want;
    while (exp_q.size() > 0 && exp_q[0].internal) void'(exp_q.pop_front());
    if (exp_q.size() == 0) begin
      $error("%0d: unexpected write to %s (data %h) in %s", cycle, a.name(), d,
             cur.routine.name());
      errors++;
      return;
    end
    e = exp_q.pop_front();
    if (e.addr != a) begin
      $error("%0d: %s wrote %s, expected %s", cycle, cur.routine.name(), a.name(), e.addr.name());
      errors++;
      return;
    end
    case (e.kind)
      K_FLAGS: begin
        if (fl.neg !== (e.x < 0) || fl.zero !== (e.x == 0)) begin
          $error("%0d: %s %s flags neg %b zero %b, expected for %0d", cycle, cur.routine.name(),
                 a.name(), fl.neg, fl.zero, e.x);
          errors++;
        end
      end
      K_RESIDUE: begin
        if (d[15:0] !== e.x[15:0]) begin
          $error("%0d: DRIFT residue %h, expected %h", cycle, d[15:0], e.x[15:0]);
          errors++;
        end
      end
      default: begin
        v = clamp(e.x, e.lo, e.hi);
        want = v[AluW-1:0];
        if (d !== want) begin
          $error("%0d: %s %s data %h, expected %h (exact %0d)", cycle, cur.routine.name(),
                 a.name(), d, want, e.x);
          errors++;
        end
        if (fl.neg !== (e.x < 0) || fl.zero !== (e.x == 0) || fl.sat !== (e.x != v)) begin
          $error("%0d: %s %s flags n%b z%b s%b, expected for exact %0d", cycle,
                 cur.routine.name(), a.name(), fl.neg, fl.zero, fl.sat, e.x);
          errors++;
        end
      end
    endcase
  endfunction

  // budgets from the routine latency table
  function automatic int budget_of(kfl_routine_e r);
    case (r)
      R_WORD: return 24;
      R_CLK_WIN: return 16;
      R_LAS_WIN: return 12;
      R_SERVO: return 80;
      R_DRIFT: return 16;
      R_SWEEP: return 36;
      R_LAS_SRV: return 36;
      default: return 130;
    endcase
  endfunction

  function automatic int port_of(kfl_routine_e r);
    case (r)
      R_WORD: return AluPortWord;
      R_CLK_WIN: return AluPortClkWin;
      R_LAS_WIN: return AluPortLasWin;
      R_SERVO, R_DRIFT, R_SWEEP: return AluPortSrv;
      R_LAS_SRV: return AluPortLasSrv;
      default: return AluPortCheck;
    endcase
  endfunction

  function automatic void finish_routine();
    int lat;
    bit fail_expected;
    lat = int'(cycle - grant_cycle);
    while (exp_q.size() > 0 && exp_q[0].internal) void'(exp_q.pop_front());
    if (exp_q.size() != 0) begin
      $error("%0d: %s done with %0d writes missing, next %s", cycle, cur.routine.name(),
             exp_q.size(), exp_q[0].addr.name());
      errors++;
    end
    if (last_write_cycle != cycle) begin
      $error("%0d: %s done is not in the tick of its last write (%0d)", cycle,
             cur.routine.name(), last_write_cycle);
      errors++;
    end
    if (cur.routine == R_CHECK) begin
      fail_expected = check_fails() != 0;
      if (chk_writes == 0) begin
        $error("%0d: CHECK wrote no result", cycle);
        errors++;
      end
      if ((chk_negs != 0) != fail_expected) begin
        $error("%0d: CHECK negative results %0d of %0d, rules failing %b", cycle, chk_negs,
               chk_writes, check_fails());
        errors++;
      end
    end
    if (latency[cur.routine] < 0) latency[cur.routine] = lat;
    else if (latency[cur.routine] != lat) begin
      $error("%0d: %s latency %0d, earlier %0d", cycle, cur.routine.name(), lat,
             latency[cur.routine]);
      errors++;
    end
    if (lat > budget_of(cur.routine)) begin
      $error("%0d: %s latency %0d over its budget %0d", cycle, cur.routine.name(), lat,
             budget_of(cur.routine));
      errors++;
    end
    routines_done[cur.routine]++;
    busy = 1'b0;
    outstanding--;
  endfunction

  // monitor and request driver
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        pend_q[p].delete();
        was_waiting[p] = 1'b0;
      end
      busy = 1'b0;
      outstanding = 0;
      exp_q.delete();
    end else begin
      cycle++;
      if (cycle > budget) $fatal(1, "cycle budget of %0d ticks exhausted", budget);

      // writes
      if (rbus_req.wr_valid && !alu_owned(rbus_req.wr_addr)) begin
        if (!busy) begin
          $error("%0d: write to %s with no routine running", cycle, rbus_req.wr_addr.name());
          errors++;
        end else begin
          if (cur.routine == R_CHECK) begin
            if (rbus_req.wr_addr != OP_CHK) begin
              $error("%0d: CHECK wrote %s", cycle, rbus_req.wr_addr.name());
              errors++;
            end
          end else begin
            check_write(rbus_req.wr_addr, rbus_req.wr_data, rbus_req.wr_flags);
          end
          last_write_cycle = cycle;
        end
        owner_write(rbus_req.wr_addr, rbus_req.wr_data, rbus_req.wr_flags);
      end

      // done
      for (int p = 0; p < NumPorts; p++) begin
        if (rsp[p].done) begin
          if (!busy || p != cur_port) begin
            $error("%0d: done on port %0d with no routine of that port running", cycle, p);
            errors++;
          end else begin
            finish_routine();
          end
        end
      end

      // a waiting request stays valid and unchanged
      for (int p = 0; p < NumPorts; p++) begin
        if (was_waiting[p] && (!req_valid[p] || req[p] != was_req[p])) begin
          $error("%0d: port %0d dropped or changed a waiting request", cycle, p);
          errors++;
        end
        was_waiting[p] = req_valid[p] && !req_ready[p];
        was_req[p] = req[p];
      end

      // grant
      if ($countones(req_ready) > 1) begin
        $error("%0d: ready on several ports %b", cycle, req_ready);
        errors++;
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (req_ready[p]) begin
          if (!req_valid[p]) begin
            $error("%0d: ready on idle port %0d", cycle, p);
            errors++;
          end else begin
            for (int q = 0; q < p; q++) begin
              if (req_valid[q]) begin
                $error("%0d: port %0d granted over waiting port %0d", cycle, p, q);
                errors++;
              end
            end
            if (busy) begin
              $error("%0d: grant on port %0d while %s runs", cycle, p, cur.routine.name());
              errors++;
            end
            busy = 1'b1;
            cur_port = p;
            cur = shown[p];
            grant_cycle = cycle;
            last_write_cycle = -1;
            unlock_neg = 1'b0;
            best_neg = 1'b0;
            best_zero = 1'b0;
            min_neg = 1'b0;
            chk_writes = 0;
            chk_negs = 0;
            for (int i = 0; i < 128; i++) model[i] = rf[i];
            run_model(cur);
            void'(pend_q[p].pop_front());
          end
        end
      end

    end

    for (int i = 0; i < 128; i++) lanes[i] <= lane_value(kfl_opnd_e'(i));
  end

  // present the head of each port queue, away from the sampling edge
  always @(negedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (rst_n && pend_q[p].size() > 0) begin
        shown[p] = pend_q[p][0];
        req_valid[p] = 1'b1;
        req[p] = '{routine: pend_q[p][0].routine, flags: pend_q[p][0].flags};
      end else begin
        req_valid[p] = 1'b0;
      end
    end
  end

  // stimulus helpers
  task automatic issue(kfl_routine_e r, logic [NumFlags-1:0] flags);
    pend_t e;
    e.routine = r;
    e.flags = flags;
    e.cand0 = $urandom_range(0, 3) == 0;
    e.last = $urandom_range(0, 1);
    pend_q[port_of(r)].push_back(e);
    outstanding++;
  endtask

  task automatic wait_idle();
    while (outstanding != 0 || busy) @(negedge clk);
    @(negedge clk);
  endtask

  function automatic kfl_routine_e rnd_routine(bit with_check);
    return kfl_routine_e'($urandom_range(0, with_check ? 7 : 6));
  endfunction

  // staging values for CHECK; target rule r lands at slack d
  function automatic bit gen_check(int r, longint d);
    longint sh, cd, ci, to, nd, dd, nl, ld, p, dl, k, settle, g, x, e, need;
    sh = rnd_range(1, 7);
    cd = rnd_range(2, (2 * sh + 1 > 15) ? 15 : 2 * sh + 1);
    ci = 36 * sh + cd + 7 + ((r == 9) ? d : rnd_range(0, 300));
    if (ci > 1023 || ci < 1) return 0;
    to = (r == 8) ? ci - 1 - d : rnd_range(0, ci - 1);
    if (to < 0 || to > 1023) return 0;
    nd = $urandom_range(0, 3) == 0 ? rnd_range(1, 1000) : rnd_range(1, 8);
    dd = (r == 7) ? rnd_range(1, 20) : rnd_range(1, 1023);
    e = dd + (nd - 1) * ci + 1 + ((r == 4) ? d : rnd_range(0, 100));
    if (r inside {5, 6}) nl = rnd_range(1, 12);
    else if ($urandom_range(0, 1)) nl = 0;
    else nl = $urandom_range(0, 3) == 0 ? rnd_range(1, 1000) : rnd_range(1, 12);
    if (nl > 0 && (nl - 1) * ci > 2000000) nl = 1;
    ld = (nl > 0 || $urandom_range(0, 1)) ? rnd_range(1, 1023) : 0;
    if (r == 7 && nl == 0) ld = rnd_range(0, 20);
    if (nl > 0) p = ld + (nl - 1) * ci + 1 + ((r == 5) ? d : rnd_range(0, (r == 7) ? 10 : 500));
    else p = (r == 7) ? rnd_range(2, 20) : rnd_range(2, 5000);
    if (r == 6) dl = ci - ld + d;
    else if (r == 7 && nl == 0) dl = rnd_range(1, 20);
    else if (nl > 0) dl = ((ci - ld > 1) ? ci - ld : 1) + rnd_range(0, (r == 2) ? 2000 : 100);
    else dl = rnd_range(1, (r == 2) ? 3000 : 300);
    if (dl < 1 || dl > 65535) return 0;
    if (nl > 0) need = ci - (p - ld - (nl - 1) * ci) - dd;
    else need = ci - dl - p - dd;
    k = (r == 7) ? need + d : ((need > 2) ? need : 2) + rnd_range(0, 1000);
    if (k < 2) return 0;
    settle = (r == 2) ? rnd_range(0, 5) : rnd_range(0, 400);
    if (r == 1) g = 160 + settle + d;
    else if (r == 2) g = dl + 2 + d;
    else g = ((160 + settle > dl + 2) ? 160 + settle : dl + 2) + rnd_range(0, 300);
    x = 2 * ci + 320 + ((r == 3) ? d : rnd_range(0, 300));
    rf[OP_STG_GUARD] = g;
    rf[OP_STG_PUMP] = p;
    rf[OP_STG_DARK] = k;
    rf[OP_STG_DETECT] = e;
    rf[OP_STG_DEAD] = x;
    rf[OP_STG_SETTLE] = settle;
    rf[OP_STG_DARK_LEAD] = dl;
    rf[OP_STG_CI] = ci;
    rf[OP_STG_TIMEOUT] = to;
    rf[OP_STG_SCK_HALF] = sh;
    rf[OP_STG_CAPTURE] = cd;
    rf[OP_STG_N_DET] = nd;
    rf[OP_STG_DET_DELAY] = dd;
    rf[OP_STG_N_LAS] = nl;
    rf[OP_STG_LAS_DELAY] = ld;
    foreach (rf[i]) model[i] = rf[i];
    if (r == 0) return check_fails() == 0;
    return check_fails() == ((d < 0) ? (10'b1 << r) : 10'b0);
  endfunction

  task automatic place_check();
    bit ok;
    ok = 1'b0;
    for (int attempt = 0; attempt < 5000 && !ok; attempt++) begin
      ok = gen_check($urandom_range(0, 9), longint'($urandom_range(0, 2)) - 1);
    end
    if (!ok) begin
      $error("could not place a CHECK configuration");
      errors++;
    end
  endtask

  function automatic logic [NumFlags-1:0] rnd_flags(kfl_routine_e r);
    logic [NumFlags-1:0] flags;
    flags = 4'($urandom_range(0, 15));
    if (r == R_CHECK) flags[FlagAux] = rf[OP_STG_N_LAS] > 0;
    if (r == R_LAS_WIN) rf[OP_WIN_SUM] = rnd_s(LasSumW);
    return flags;
  endfunction

  // saturation edges, aimed by solving for one additive operand
  typedef struct {
    kfl_routine_e routine;
    kfl_opnd_e step;
    kfl_opnd_e free;
    int coef;
    longint lo;
    longint hi;
    logic [NumFlags-1:0] set;
    logic [NumFlags-1:0] clr;
    int skip_lo;
    int skip_hi;
  } aim_t;

  aim_t aims[$];

  function automatic void add_aim(kfl_routine_e r, kfl_opnd_e step, kfl_opnd_e free, int coef,
                                  longint lo, longint hi, logic [3:0] set, logic [3:0] clr,
                                  int skip_lo = 0, int skip_hi = 0);
    aim_t a;
    a.routine = r;
    a.step = step;
    a.free = free;
    a.coef = coef;
    a.lo = lo;
    a.hi = hi;
    a.set = set;
    a.clr = clr;
    a.skip_lo = skip_lo;
    a.skip_hi = skip_hi;
    aims.push_back(a);
  endfunction

  function automatic longint exact_of(kfl_opnd_e step);
    foreach (exp_q[i]) if (exp_q[i].addr == step) return exp_q[i].x;
    return 0;
  endfunction

  function automatic bit try_aim(aim_t a, longint target, output pend_t r);
    longint rest;
    longint f;
    int w;
    bit sgn;
    randomize_owners();
    r.routine = a.routine;
    r.flags = (4'($urandom_range(0, 15)) | a.set) & ~a.clr;
    r.cand0 = $urandom_range(0, 1);
    r.last = $urandom_range(0, 1);
    if (a.step == OP_T0) rf[OP_DETUNE] = 0;
    if (a.routine == R_LAS_WIN) rf[OP_WIN_SUM] = rnd_s(LasSumW);
    rf[a.free] = 0;
    foreach (rf[i]) model[i] = rf[i];
    run_model(r);
    rest = exact_of(a.step);
    if (a.coef == 0) f = r.flags[FlagNeg] ? -target : target;
    else if (a.coef > 0) f = target - rest;
    else f = rest - target;
    owner_fmt(a.free, w, sgn);
    if (sgn ? (f < smin(w) || f > smax(w)) : (f < 0 || f > umax(w))) begin
      exp_q.delete();
      return 0;
    end
    rf[a.free] = f;
    foreach (rf[i]) model[i] = rf[i];
    run_model(r);
    rest = exact_of(a.step);
    exp_q.delete();
    return rest == target;
  endfunction

  int edge_hits;

  task automatic run_edges(int repeats);
    pend_t r;
    longint target;
    longint bound;
    bit ok;
    add_aim(R_WORD, OP_T0, OP_NOMINAL, 1, 0, U48Max, 4'b0, 4'b0);
    add_aim(R_WORD, OP_INT_NEXT, OP_NOMINAL, 1, 0, U48Max, 4'b0, 4'b0);
    add_aim(R_CLK_WIN, OP_RC, OP_RC, 1, -S36Max - 1, S36Max, 4'b0, 4'b0010);
    add_aim(R_CLK_WIN, OP_AC, OP_AC, 1, -S36Max - 1, S36Max, 4'b0, 4'b0);
    add_aim(R_LAS_WIN, OP_RL, OP_RL, 1, -S36Max - 1, S36Max, 4'b0, 4'b0010);
    add_aim(R_LAS_WIN, OP_AL, OP_AL, 1, -S36Max - 1, S36Max, 4'b0, 4'b0);
    add_aim(R_LAS_SRV, OP_LZ, OP_LZ, 1, -S24Max - 1, S24Max, 4'b0, 4'b0);
    add_aim(R_LAS_SRV, OP_LDAC_MID, OP_LAS_BIAS, 1, 0, U16Max, 4'b0, 4'b0);
    add_aim(R_LAS_SRV, OP_LDAC_HI, OP_LAS_DEPTH, 1, 0, U16Max, 4'b0, 4'b0, 1, 0);
    add_aim(R_LAS_SRV, OP_LDAC_LO, OP_LAS_DEPTH, -1, 0, U16Max, 4'b0, 4'b0, 0, 1);
    // sums of unsigned terms and negations reach only one side past their bounds
    add_aim(R_SERVO, OP_ERR, OP_ERR, 0, -S36Max - 1, S36Max, 4'b0, 4'b0, 1, 0);
    add_aim(R_SERVO, OP_FINT, OP_FINT, 1, -S33Max - 1, S33Max, 4'b0, 4'b0);
    add_aim(R_SERVO, OP_DRIFT, OP_DRIFT, 1, -S48Max - 1, S48Max, 4'b0, 4'b0);
    add_aim(R_SERVO, OP_Y, OP_FINT, 1, -S33Max - 1, S33Max, 4'b0, 4'b0);
    add_aim(R_DRIFT, OP_FINT, OP_FINT, 1, -S33Max - 1, S33Max, 4'b0, 4'b0);
    add_aim(R_DRIFT, OP_Y, OP_PTERM, 1, -S33Max - 1, S33Max, 4'b0, 4'b0);
    add_aim(R_SWEEP, OP_LEVEL, OP_LEVEL, 1, -S36Max - 1, S36Max, 4'b0, 4'b0010);
    add_aim(R_SWEEP, OP_MAG, OP_MAG, 1, -S33Max - 1, S33Max, 4'b1000, 4'b0, 1, 0);
    add_aim(R_SWEEP, OP_OFFSET, OP_MAG, 0, -S33Max - 1, S33Max, 4'b0, 4'b0, 1, 0);
    add_aim(R_SWEEP, OP_FINT, OP_FINT, 1, -S33Max - 1, S33Max, 4'b0, 4'b0);
    foreach (aims[i]) begin
      for (int side = 0; side < 2; side++) begin
        for (int delta = -1; delta <= 1; delta++) begin
          // past the bound only where the operands can reach it
          if (side == 0 && delta == -1 && aims[i].skip_lo != 0) continue;
          if (side == 1 && delta == 1 && aims[i].skip_hi != 0) continue;
          bound = side ? aims[i].hi : aims[i].lo;
          target = bound + delta;
          for (int n = 0; n < repeats; n++) begin
            ok = 1'b0;
            for (int attempt = 0; attempt < 2000 && !ok; attempt++) ok = try_aim(aims[i], target, r);
            if (!ok) begin
              $error("could not aim %s %s at %0d", aims[i].routine.name(), aims[i].step.name(),
                     target);
              errors++;
              continue;
            end
            edge_hits++;
            pend_q[port_of(r.routine)].push_back(r);
            outstanding++;
            wait_idle();
          end
        end
      end
    end
  endtask

  function automatic string routine_name(int r);
    kfl_routine_e e;
    string s;
    e = kfl_routine_e'(r);
    s = e.name();
    return s.substr(2, s.len() - 1);
  endfunction

  // tests

  task automatic run_random(int count, bit extremes);
    kfl_routine_e r;
    for (int n = 0; n < count; n++) begin
      randomize_owners();
      if (extremes) begin
        case ($urandom_range(0, 3))
          0: rf[OP_ERR] = -S36Max - 1;
          1: rf[OP_ERR] = S36Max;
          2: rf[OP_AL] = -S36Max - 1;
          default: rf[OP_AL] = S36Max;
        endcase
        rf[OP_KP] = (longint'($urandom_range(0, 1) ? 18 : 63) <<< GainW) | umax(GainW);
        rf[OP_KI] = (longint'(18) <<< GainW) | umax(GainW);
        rf[OP_KD] = (longint'(63) <<< GainW) | umax(GainW);
        rf[OP_LAS_GAIN] = (longint'($urandom_range(0, 1) ? 18 : 63) <<< GainW) | umax(GainW);
        r = $urandom_range(0, 1) ? R_SERVO : R_LAS_SRV;
      end else begin
        r = rnd_routine(1'b1);
      end
      if (r == R_CHECK) place_check();
      issue(r, rnd_flags(r));
      wait_idle();
    end
  endtask

  task automatic run_check(int repeats);
    bit ok;
    for (int rule = 0; rule <= 9; rule++) begin
      for (int d = -1; d <= 1; d++) begin
        for (int n = 0; n < repeats; n++) begin
          randomize_owners();
          ok = 1'b0;
          for (int attempt = 0; attempt < 5000 && !ok; attempt++) ok = gen_check(rule, d);
          if (!ok) begin
            $error("could not place rule C%0d at slack %0d", rule, d);
            errors++;
            continue;
          end
          issue(R_CHECK, (rf[OP_STG_N_LAS] > 0) ? 4'b1000 : 4'b0000);
          wait_idle();
        end
      end
    end
  endtask

  task automatic run_multi(int rounds);
    int count;
    for (int n = 0; n < rounds; n++) begin
      randomize_owners();
      place_check();
      count = $urandom_range(2, 8);
      for (int i = 0; i < count; i++) begin
        kfl_routine_e r;
        r = rnd_routine(1'b1);
        issue(r, rnd_flags(r));
      end
      wait_idle();
    end
  endtask

  task automatic run_reset(int rounds);
    kfl_routine_e r;
    int delay;
    for (int n = 0; n < rounds; n++) begin
      randomize_owners();
      r = rnd_routine(1'b1);
      if (r == R_CHECK) place_check();
      issue(r, rnd_flags(r));
      r = rnd_routine(1'b0);
      issue(r, rnd_flags(r));
      while (!busy) @(negedge clk);
      delay = $urandom_range(0, budget_of(cur.routine) - 1);
      repeat (delay) @(negedge clk);
      rst_n = 1'b0;
      repeat (3) begin
        @(posedge clk);
        #0;
        if (req_ready !== '0 || rbus_req.wr_valid !== 1'b0) begin
          $error("%0d: ready %b or write %b during reset", cycle, req_ready, rbus_req.wr_valid);
          errors++;
        end
        for (int p = 0; p < NumPorts; p++) begin
          if (rsp[p].done !== 1'b0) begin
            $error("%0d: done on port %0d during reset", cycle, p);
            errors++;
          end
        end
      end
      @(negedge clk);
      rst_n = 1'b1;
      repeat (2) @(negedge clk);
      randomize_owners();
      r = rnd_routine(1'b1);
      if (r == R_CHECK) place_check();
      issue(r, rnd_flags(r));
      wait_idle();
    end
  endtask

  initial begin
    int count;
    errors = 0;
    cycle = 0;
    edge_hits = 0;
    foreach (latency[i]) latency[i] = -1;
    foreach (routines_done[i]) routines_done[i] = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "alu_random";
    if (!$value$plusargs("COUNT=%d", count)) count = 3000;
    if (!$value$plusargs("BUDGET=%d", budget)) budget = 2000000;
    randomize_owners();
    rst_n = 1'b0;
    busy = 1'b0;
    outstanding = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    case (test_name)
      "alu_random": run_random(count, 1'b0);
      "alu_extremes": run_random(count, 1'b1);
      "alu_edges": run_edges(count);
      "alu_check": run_check(count);
      "alu_multi": run_multi(count);
      "alu_reset": run_reset(count);
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase
    repeat (5) @(negedge clk);

    for (int r = 0; r < 8; r++) begin
      if (latency[r] >= 0) $display("METRIC latency_%s=%0d", routine_name(r), latency[r]);
    end
    for (int r = 0; r < 8; r++) begin
      $display("%s: %0d routines", routine_name(r), routines_done[r]);
    end
    if (test_name inside {"alu_random", "alu_multi"}) begin
      for (int r = 0; r < 8; r++) begin
        if (routines_done[r] == 0) begin
          $error("no %s routine completed", routine_name(r));
          errors++;
        end
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
