module kfl_seq
  import kfl_pkg::*;
#(
    parameter kfl_cfg_t CFG = KflCfgDefault,
    parameter type cfg_t = kfl_seq_cfg_t,
    parameter type evt_t = kfl_seq_evt_t
) (
    input  logic                 clk_i,
    // the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                 enable_i,
    // settle is a commit rule only, and the high tick bits go unused when CFG.TickW is shrunk
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                 cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 armed_i,
    output evt_t                 evt_o,
    output logic                 light_o,
    output logic [CFG.FineW-1:0] light_fine_o
);

  localparam int unsigned LenW = CFG.TickW + 1;
  localparam int unsigned CodeW = CFG.FineW;
  localparam int unsigned LeadW = $bits(cfg_i.dark_lead);
  localparam int unsigned CmpW = (LenW > LeadW) ? LenW : LeadW;
  localparam int unsigned LoadW = $clog2(CFG.LoadOffset + 1);
  localparam logic [LoadW-1:0] LoadTick = LoadW'(CFG.LoadOffset - 1);
  localparam logic [LoadW-1:0] LoadCap = LoadW'(CFG.LoadOffset);

  evt_t evt_q;
  evt_t evt_d;
  kfl_phase_e phase_q;
  kfl_phase_e phase_d;
  logic stopped;
  logic first_q;
  logic first_d;
  logic last_q;
  logic last_d;
  logic [LenW-1:0] remain_q;
  logic [LenW-1:0] remain_next;
  logic [CmpW-1:0] remain_cmp;
  logic [CmpW-1:0] lead_cmp;
  logic [CodeW-1:0] fine_q;
  logic [CodeW-1:0] fine_d;
  logic [1:0] step_d;
  logic [LoadW-1:0] guard_ticks_q;
  logic [LoadW-1:0] guard_ticks_d;
  logic light_d;
  logic [CodeW-1:0] light_fine_d;
  logic apply;

  logic [CFG.TickW-1:0] dur_ticks;
  logic [CodeW-1:0] dur_fine;
  logic [CodeW:0] fine_sum;
  logic [LenW-1:0] len_less2;

  assign phase_q = evt_q.phase;
  assign stopped = phase_q == PH_IDLE;

  // duration of the current phase
  always_comb begin
    dur_ticks = cfg_i.guard.ticks[CFG.TickW-1:0];
    dur_fine  = cfg_i.guard.fine[CodeW-1:0];
    unique case (phase_q)
      PH_PUMP: begin
        dur_ticks = cfg_i.pump.ticks[CFG.TickW-1:0];
        dur_fine  = cfg_i.pump.fine[CodeW-1:0];
      end
      PH_DARK: begin
        dur_ticks = cfg_i.dark.ticks[CFG.TickW-1:0];
        dur_fine  = cfg_i.dark.fine[CodeW-1:0];
      end
      PH_DETECT: begin
        dur_ticks = cfg_i.detect.ticks[CFG.TickW-1:0];
        dur_fine  = cfg_i.detect.fine[CodeW-1:0];
      end
      PH_DEAD: begin
        dur_ticks = cfg_i.dead.ticks[CFG.TickW-1:0];
        dur_fine  = cfg_i.dead.fine[CodeW-1:0];
      end
      PH_IDLE, PH_GUARD: ;
    endcase
  end

  // length in ticks, less two
  // The countdown is loaded at the end of the first tick of a phase, never
  // earlier, because an apply changes cfg_i exactly at the first GUARD tick.
  assign fine_sum = {1'b0, fine_q} + {1'b0, dur_fine};
  assign len_less2 = {1'b0, dur_ticks} + LenW'(fine_sum[CodeW]) - LenW'(2'd2);
  assign remain_next = first_q ? len_less2 : remain_q - LenW'(1'b1);

  // countdown against the dark lead
  always_comb begin
    remain_cmp = '0;
    lead_cmp = '0;
    remain_cmp[LenW-1:0] = remain_next;
    lead_cmp[LeadW-1:0] = cfg_i.dark_lead;
  end

  // phase order
  always_comb begin
    phase_d = phase_q;
    if (stopped || last_q) begin
      unique case (phase_q)
        PH_GUARD:         phase_d = PH_PUMP;
        PH_PUMP:          phase_d = PH_DARK;
        PH_DARK:          phase_d = PH_DETECT;
        PH_DETECT:        phase_d = PH_DEAD;
        PH_DEAD, PH_IDLE: phase_d = enable_i ? PH_GUARD : PH_IDLE;
      endcase
    end
  end

  assign first_d = (phase_d != PH_IDLE) && (stopped || last_q);
  assign last_d  = (phase_d != PH_IDLE) && !first_d && (remain_next == '0);

  // start fine code of the next phase
  always_comb begin
    fine_d = fine_q;
    if (phase_d == PH_IDLE) begin
      fine_d = '0;
    end else if (first_q) begin
      fine_d = fine_sum[CodeW-1:0];
    end
  end

  // step index
  // Step 3 wraps to 0, so an apply in the pattern_last tick also restarts
  // the pattern.
  always_comb begin
    step_d = evt_q.step;
    if (phase_d == PH_IDLE) begin
      step_d = '0;
    end else if (last_q && phase_q == PH_DEAD) begin
      step_d = evt_q.step + 2'd1;
    end
  end

  // guard tick count for the load event
  always_comb begin
    guard_ticks_d = guard_ticks_q;
    if (first_d) begin
      guard_ticks_d = '0;
    end else if (phase_q == PH_GUARD && guard_ticks_q != LoadCap) begin
      guard_ticks_d = guard_ticks_q + LoadW'(1'b1);
    end
  end

  // registered events
  always_comb begin
    evt_d              = '0;
    evt_d.running      = phase_d != PH_IDLE;
    evt_d.phase        = phase_d;
    evt_d.step         = step_d;
    evt_d.cycle_start  = first_d && phase_d == PH_GUARD;
    evt_d.load         = phase_d == PH_GUARD && guard_ticks_d == LoadTick;
    evt_d.dark_cnv     = phase_d == PH_GUARD && !first_d && remain_cmp == lead_cmp;
    evt_d.pump_start   = first_d && phase_d == PH_PUMP;
    evt_d.dark_start   = first_d && phase_d == PH_DARK;
    evt_d.detect_start = first_d && phase_d == PH_DETECT;
    evt_d.dead_start   = first_d && phase_d == PH_DEAD;
    evt_d.pattern_last = last_d && phase_d == PH_DEAD && step_d == 2'd3;
  end

  // light gate
  assign light_d = phase_d == PH_PUMP || phase_d == PH_DETECT;

  always_comb begin
    light_fine_d = light_fine_o;
    if (phase_d == PH_IDLE) begin
      light_fine_d = '0;
    end else if (first_d) begin
      light_fine_d = fine_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q         <= '0;
      first_q       <= 1'b0;
      last_q        <= 1'b0;
      remain_q      <= '0;
      fine_q        <= '0;
      guard_ticks_q <= '0;
      light_o       <= 1'b0;
      light_fine_o  <= '0;
    end else begin
      evt_q         <= evt_d;
      first_q       <= first_d;
      last_q        <= last_d;
      fine_q        <= fine_d;
      guard_ticks_q <= guard_ticks_d;
      light_o       <= light_d;
      light_fine_o  <= light_fine_d;
      if (!stopped) begin
        remain_q <= remain_next;
      end
    end
  end

  // apply
  // Taken straight from armed_i so that a stopped sequencer applies in the
  // tick after ARMED is set.
  assign apply = armed_i && (evt_q.pattern_last || stopped);

  always_comb begin
    evt_o       = evt_q;
    evt_o.apply = apply;
  end

`ifndef SYNTHESIS
  // previous phase and guard events seen in this cycle
  kfl_phase_e phase_prev_q;
  logic phase_legal;
  logic load_seen_q;
  logic cnv_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_prev_q <= PH_IDLE;
    end else begin
      phase_prev_q <= phase_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_seen_q <= 1'b0;
      cnv_seen_q  <= 1'b0;
    end else if (evt_o.cycle_start) begin
      load_seen_q <= evt_o.load;
      cnv_seen_q  <= evt_o.dark_cnv;
    end else begin
      load_seen_q <= load_seen_q || evt_o.load;
      cnv_seen_q  <= cnv_seen_q || evt_o.dark_cnv;
    end
  end

  assign phase_legal = phase_q == phase_prev_q ||
      (phase_prev_q == PH_IDLE && phase_q == PH_GUARD) ||
      (phase_prev_q == PH_GUARD && phase_q == PH_PUMP) ||
      (phase_prev_q == PH_PUMP && phase_q == PH_DARK) ||
      (phase_prev_q == PH_DARK && phase_q == PH_DETECT) ||
      (phase_prev_q == PH_DETECT && phase_q == PH_DEAD) ||
      (phase_prev_q == PH_DEAD && phase_q inside {PH_GUARD, PH_IDLE});

  if (CFG.TickW < 2 || CFG.TickW > TickW) begin : g_tick_width
    $error("kfl_seq: CFG.TickW out of range");
  end

  if (CFG.FineW < 1 || CFG.FineW > FineW) begin : g_fine_width
    $error("kfl_seq: CFG.FineW out of range");
  end

  if (CFG.LoadOffset < 1) begin : g_load_offset
    $error("kfl_seq: CFG.LoadOffset below 1");
  end

  a_phase_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_legal);

  a_phase_min :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_q != PH_IDLE && phase_q != phase_prev_q |=> phase_q == phase_prev_q);

  a_light :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    light_o == (phase_q inside {PH_PUMP, PH_DETECT}));

  a_light_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stopped |-> !light_o && light_fine_o == '0);

  a_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_o.running == !stopped);

  a_apply :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_o.apply |-> evt_o.pattern_last || stopped);

  a_pattern_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_o.pattern_last |=> evt_o.step == 2'd0);

  a_load_in_guard :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_o.load |-> phase_q == PH_GUARD);

  a_cnv_in_guard :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_o.dark_cnv |-> phase_q == PH_GUARD);

  a_load_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_o.load && !evt_o.cycle_start |-> !load_seen_q);

  a_cnv_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_o.dark_cnv && !evt_o.cycle_start |-> !cnv_seen_q);

  a_guard_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_o.pump_start |-> load_seen_q && cnv_seen_q);
`endif

endmodule
