module seq_bench
  import kfl_pkg::*;
#(
  parameter kfl_cfg_t CFG = KflCfgDefault
) (
  input  logic clk,
  input  logic rst_n,
  output int   errors,
  output bit   finished
);

  string test_name;
  int ticks;

  localparam longint MaxTicks = (64'sd1 <<< CFG.TickW) - 1;

  logic enable;
  logic armed;
  kfl_seq_cfg_t cfg;
  kfl_seq_cfg_t staged;
  kfl_seq_evt_t evt;
  logic light;
  logic [CFG.FineW-1:0] light_fine;

  kfl_seq #(
    .CFG  (CFG),
    .cfg_t(kfl_seq_cfg_t),
    .evt_t(kfl_seq_evt_t)
  ) dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .enable_i    (enable),
    .cfg_i       (cfg),
    .armed_i     (armed),
    .evt_o       (evt),
    .light_o     (light),
    .light_fine_o(light_fine)
  );

  // edge model state
  kfl_phase_e m_phase;
  int m_pos;
  int m_len;
  int m_fine;
  int m_step;
  int m_next_fine;
  bit apply_seen;
  longint tick;
  int cycles;
  int applies_running;
  int applies_stopped;
  int stops;

  function automatic int phase_len(kfl_dur_t d, int fine, output int next_fine);
    int sum;
    sum = fine + int'(d.ticks) * 16 + int'(d.fine);
    next_fine = sum % 16;
    return sum / 16;
  endfunction

  function automatic kfl_dur_t dur_of(kfl_seq_cfg_t c, kfl_phase_e p);
    case (p)
      PH_GUARD: return c.guard;
      PH_PUMP: return c.pump;
      PH_DARK: return c.dark;
      PH_DETECT: return c.detect;
      default: return c.dead;
    endcase
  endfunction

  function automatic void start_phase(kfl_phase_e p, kfl_seq_cfg_t c);
    int next_fine;
    m_len = phase_len(dur_of(c, p), m_fine, next_fine);
    m_phase = p;
    m_pos = 0;
    m_next_fine = next_fine;
  endfunction

  // random legal durations; mode 0 random, 1 shortest, 2 longest tick field
  int dur_mode;

  function automatic kfl_dur_t rnd_dur(longint lo_ticks, longint hi_ticks);
    kfl_dur_t d;
    longint t;
    case (dur_mode)
      1: begin
        d.ticks = 2;
        d.fine = $urandom_range(0, 1) ? 4'd0 : 4'd15;
        return d;
      end
      2: begin
        // the longest tick field only with a shrunk tick counter
        if (CFG.TickW >= 8) return rnd_dur_plain(lo_ticks, hi_ticks);
        d.ticks = TickW'(MaxTicks);
        d.fine = 4'($urandom_range(0, 15));
        return d;
      end
      default: ;
    endcase
    return rnd_dur_plain(lo_ticks, hi_ticks);
  endfunction

  function automatic kfl_dur_t rnd_dur_plain(longint lo_ticks, longint hi_ticks);
    kfl_dur_t d;
    longint t;
    if (hi_ticks > MaxTicks) hi_ticks = MaxTicks;
    if (lo_ticks > hi_ticks) lo_ticks = hi_ticks;
    t = lo_ticks + longint'($urandom_range(0, int'(hi_ticks - lo_ticks)));
    d.ticks = TickW'(t);
    d.fine = 4'($urandom_range(0, 15));
    if ($urandom_range(0, 7) == 0) d.fine = 0;
    return d;
  endfunction

  function automatic kfl_seq_cfg_t rnd_cfg();
    kfl_seq_cfg_t c;
    longint span;
    longint guard_min;
    span = (MaxTicks > 40) ? 40 : MaxTicks;
    c.settle = 16'($urandom_range(0, 3));
    c.dark_lead = 16'($urandom_range(1, 3));
    guard_min = longint'(CFG.LoadOffset) + c.settle;
    if (guard_min < c.dark_lead + 2) guard_min = c.dark_lead + 2;
    c.guard = rnd_dur(guard_min, guard_min + span);
    if (c.guard.ticks < guard_min) c.guard.ticks = TickW'(guard_min);
    c.pump = rnd_dur(2, 2 + span);
    c.dark = rnd_dur(2, 2 + span);
    c.detect = rnd_dur(2, 2 + span);
    c.dead = rnd_dur(2, 2 + span);
    return c;
  endfunction

  // model of one tick, checked against the design at its end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_phase = PH_IDLE;
      m_pos = 0;
      m_len = 0;
      m_fine = 0;
      m_step = 0;
      apply_seen = 1'b0;
    end else begin
      bit last;
      bit exp_apply;
      int dark_cnv_pos;
      tick++;
      last = m_phase != PH_IDLE && m_pos == m_len - 1;
      exp_apply = armed && (m_phase == PH_IDLE || (m_phase == PH_DEAD && last && m_step == 3));
      dark_cnv_pos = m_len - int'(cfg.dark_lead) - 1;

      if (evt.phase !== m_phase) error_at($sformatf("phase %s, expected %s (pos %0d of %0d)",
                                                     evt.phase.name(), m_phase.name(), m_pos,
                                                     m_len));
      if (evt.running !== (m_phase != PH_IDLE)) error_at("running");
      if (light !== (m_phase inside {PH_PUMP, PH_DETECT})) error_at("light_o");
      if (light_fine !== CFG.FineW'(m_phase == PH_IDLE ? 0 : m_fine))
        error_at($sformatf("light_fine_o %0d, expected %0d", light_fine, m_fine));
      if (m_phase != PH_IDLE && evt.step !== 2'(m_step))
        error_at($sformatf("step %0d, expected %0d", evt.step, m_step));
      if (evt.cycle_start !== (m_phase == PH_GUARD && m_pos == 0)) error_at("cycle_start");
      if (evt.load !== (m_phase == PH_GUARD && m_pos == int'(CFG.LoadOffset) - 1))
        error_at("load");
      if (evt.dark_cnv !== (m_phase == PH_GUARD && m_pos == dark_cnv_pos)) error_at("dark_cnv");
      if (evt.pump_start !== (m_phase == PH_PUMP && m_pos == 0)) error_at("pump_start");
      if (evt.dark_start !== (m_phase == PH_DARK && m_pos == 0)) error_at("dark_start");
      if (evt.detect_start !== (m_phase == PH_DETECT && m_pos == 0)) error_at("detect_start");
      if (evt.dead_start !== (m_phase == PH_DEAD && m_pos == 0)) error_at("dead_start");
      if (evt.pattern_last !== (m_phase == PH_DEAD && last && m_step == 3))
        error_at("pattern_last");
      if (evt.apply !== exp_apply) error_at($sformatf("apply %b, expected %b", evt.apply,
                                                      exp_apply));

      // shadows load at the end of the apply tick
      apply_seen = exp_apply;
      if (exp_apply) begin
        if (m_phase == PH_IDLE) applies_stopped++;
        else applies_running++;
      end

      // next tick
      if (m_phase == PH_IDLE) begin
        if (enable) begin
          m_fine = 0;
          m_step = 0;
          start_phase(PH_GUARD, exp_apply ? staged : cfg);
        end
      end else if (!last) begin
        m_pos++;
      end else begin
        m_fine = m_next_fine;
        case (m_phase)
          PH_GUARD: start_phase(PH_PUMP, cfg);
          PH_PUMP: start_phase(PH_DARK, cfg);
          PH_DARK: start_phase(PH_DETECT, cfg);
          PH_DETECT: start_phase(PH_DEAD, cfg);
          default: begin
            cycles++;
            m_step = exp_apply ? 0 : (m_step + 1) % 4;
            if (enable) begin
              start_phase(PH_GUARD, exp_apply ? staged : cfg);
            end else begin
              m_phase = PH_IDLE;
              m_fine = 0;
              stops++;
            end
          end
        endcase
      end
    end
  end

  function automatic void error_at(string what);
    $error("TickW %0d tick %0d: %s", CFG.TickW, tick, what);
    errors++;
  endfunction

  // register file side: shadows and armed
  always @(negedge clk) begin
    if (apply_seen) begin
      cfg = staged;
      armed = 1'b0;
      apply_seen = 1'b0;
    end
  end

  task automatic run(int p_arm, int p_toggle, int p_enable_bias);
    longint stop_at;
    stop_at = tick + longint'(ticks);
    while (tick < stop_at) begin
      @(negedge clk);
      #0;
      if (!armed && !apply_seen && $urandom_range(0, 9999) < p_arm) begin
        staged = rnd_cfg();
        armed = 1'b1;
      end
      if ($urandom_range(0, 99999) < p_toggle) begin
        enable = ($urandom_range(0, 99) < p_enable_bias);
      end
    end
  endtask

  initial begin
    errors = 0;
    finished = 1'b0;
    tick = 0;
    cycles = 0;
    applies_running = 0;
    applies_stopped = 0;
    stops = 0;
    enable = 1'b0;
    armed = 1'b0;
    dur_mode = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "seq_random";
    if (!$value$plusargs("TICKS=%d", ticks)) ticks = 100000;
    cfg = rnd_cfg();
    staged = cfg;
    wait (rst_n === 1'b1);
    repeat (2) @(negedge clk);
    case (test_name)
      "seq_random": begin
        enable = 1'b1;
        run(20, 50, 80);
      end
      "seq_apply": begin
        enable = 1'b1;
        run(2000, 0, 100);
      end
      "seq_stopped": begin
        run(300, 200, 30);
      end
      "seq_disable": begin
        enable = 1'b1;
        run(50, 2000, 50);
      end
      "seq_min": begin
        dur_mode = 1;
        cfg = rnd_cfg();
        enable = 1'b1;
        run(500, 100, 80);
      end
      "seq_max": begin
        dur_mode = 2;
        cfg = rnd_cfg();
        enable = 1'b1;
        run(500, 100, 80);
      end
      default: error_at({"unknown test ", test_name});
    endcase
    $display("TickW %0d: %0d ticks, %0d cycles, %0d applies running, %0d stopped, %0d stops",
             CFG.TickW, tick, cycles, applies_running, applies_stopped, stops);
    if (cycles == 0) error_at("no cycle completed");
    if (test_name == "seq_apply" && applies_running == 0) error_at("no apply while running");
    if (test_name == "seq_stopped" && applies_stopped == 0) error_at("no apply while stopped");
    if (test_name == "seq_disable" && stops == 0) error_at("no stop");
    finished = 1'b1;
  end

  // the proved sequencer properties, run in simulation too
  assert property (@(posedge clk) disable iff (!rst_n)
      evt.phase != $past(evt.phase) |-> ($past(evt.phase) == PH_IDLE && evt.phase == PH_GUARD)
      || ($past(evt.phase) == PH_GUARD && evt.phase == PH_PUMP)
      || ($past(evt.phase) == PH_PUMP && evt.phase == PH_DARK)
      || ($past(evt.phase) == PH_DARK && evt.phase == PH_DETECT)
      || ($past(evt.phase) == PH_DETECT && evt.phase == PH_DEAD)
      || ($past(evt.phase) == PH_DEAD && evt.phase inside {PH_GUARD, PH_IDLE}))
  else error_at("phase order");

  assert property (@(posedge clk) disable iff (!rst_n)
      light == (evt.phase inside {PH_PUMP, PH_DETECT}))
  else error_at("light outside pump and detection");

  assert property (@(posedge clk) disable iff (!rst_n)
      light && evt.phase != $past(evt.phase) |-> !$past(light))
  else error_at("light in two touching phases");

  assert property (@(posedge clk) disable iff (!rst_n)
      evt.phase != $past(evt.phase) && evt.phase != PH_IDLE |=> evt.phase == $past(evt.phase))
  else error_at("phase shorter than two ticks");

  assert property (@(posedge clk) disable iff (!rst_n)
      evt.apply |-> evt.pattern_last || !evt.running)
  else error_at("apply outside the pattern end");

endmodule
