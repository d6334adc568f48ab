module fv_seq
  import kfl_pkg::*;
(
  input logic         clk_i,
  input logic         rst_ni,
  input logic         enable_i,
  input logic         armed_i,
  input kfl_seq_cfg_t cfg_i
);

  function automatic kfl_cfg_t small_cfg();
    kfl_cfg_t c;
    c = KflCfgDefault;
    c.TickW = 4;
    c.LoadOffset = 3;
    return c;
  endfunction

  localparam kfl_cfg_t Cfg = small_cfg();
  localparam int unsigned MaxTicks = (1 << Cfg.TickW) - 1;

  kfl_seq_evt_t evt;
  logic light;
  logic [Cfg.FineW-1:0] light_fine;

  kfl_seq #(
    .CFG  (Cfg),
    .cfg_t(kfl_seq_cfg_t),
    .evt_t(kfl_seq_evt_t)
  ) dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .enable_i    (enable_i),
    .cfg_i       (cfg_i),
    .armed_i     (armed_i),
    .evt_o       (evt),
    .light_o     (light),
    .light_fine_o(light_fine)
  );

  // history
  // the proof starts from these initial values
  logic started = 1'b0;
  logic seen = 1'b0;
  logic seen2 = 1'b0;
  kfl_phase_e phase_q;
  kfl_phase_e phase_qq;
  logic light_q;
  logic apply_q;
  kfl_seq_cfg_t cfg_q;

  always @(posedge clk_i) begin
    started <= 1'b1;
    seen <= started && rst_ni;
    seen2 <= seen && rst_ni;
    phase_q <= evt.phase;
    phase_qq <= phase_q;
    light_q <= light;
    apply_q <= evt.apply;
    cfg_q <= cfg_i;
  end

  function automatic logic legal_dur(kfl_dur_t d);
    return d.ticks >= 2 && d.ticks <= MaxTicks;
  endfunction

  // reset once, then legal shadow values that change only after apply
  always_comb begin
    if (!started) assume (!rst_ni);
    else assume (rst_ni);
    assume (legal_dur(cfg_i.guard));
    assume (legal_dur(cfg_i.pump));
    assume (legal_dur(cfg_i.dark));
    assume (legal_dur(cfg_i.detect));
    assume (legal_dur(cfg_i.dead));
    assume (cfg_i.dark_lead >= 1);
    assume (cfg_i.guard.ticks >= cfg_i.dark_lead + 2);
    assume (cfg_i.guard.ticks >= Cfg.LoadOffset + cfg_i.settle);
    if (seen && !apply_q) assume (cfg_i == cfg_q);
  end

  function automatic logic next_phase_ok(kfl_phase_e from, kfl_phase_e to);
    case (from)
      PH_IDLE: return to == PH_GUARD;
      PH_GUARD: return to == PH_PUMP;
      PH_PUMP: return to == PH_DARK;
      PH_DARK: return to == PH_DETECT;
      PH_DETECT: return to == PH_DEAD;
      PH_DEAD: return to == PH_GUARD || to == PH_IDLE;
      default: return 1'b0;
    endcase
  endfunction

  always_comb begin
    if (seen) begin
      // phase order
      assert (evt.phase == phase_q || next_phase_ok(phase_q, evt.phase));
      // light only in pump and detection, never in two touching phases
      assert (light == (evt.phase == PH_PUMP || evt.phase == PH_DETECT));
      assert (!(light && light_q && evt.phase != phase_q));
      // apply only at the pattern end or while stopped
      assert (!evt.apply || evt.pattern_last || !evt.running);
    end
    if (seen2) begin
      // at least two ticks in every running phase
      assert (phase_q == phase_qq || phase_q == PH_IDLE || evt.phase == phase_q);
    end
  end

  // reachability of a full cycle and of both kinds of apply
  always_comb begin
    if (seen) begin
      cover (phase_q == PH_DEAD && evt.phase == PH_GUARD);
      cover (phase_q == PH_DEAD && evt.phase == PH_IDLE);
      cover (evt.apply && evt.running);
      cover (evt.apply && !evt.running);
    end
  end

endmodule
