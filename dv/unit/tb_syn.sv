`timescale 1ps / 1ps

module tb_syn;
  import kfl_pkg::*;

  localparam time FirstRise = 1177;
  localparam time HighTime = 1176;
  localparam time LowTime = 1177;
  localparam int LoadOffset = int'(KflCfgDefault.LoadOffset);
  localparam int LoadEvent = LoadOffset - 1;
  localparam int MaxErrors = 40;

  typedef struct {
    int length;
    int guard;
    int step;
    kfl_mode_e mode;
    int grant_delay;
    int latency;
    bit late;
  } plan_t;

  logic clk;
  logic rst_n;
  kfl_seq_evt_t evt;
  kfl_mode_e mode;
  logic req_valid;
  logic req_ready;
  kfl_alu_req_t req;
  kfl_alu_rsp_t rsp;
  kfl_rbus_req_t rbus_req;
  kfl_rbus_rsp_t rbus_rsp;
  logic [KflCfgDefault.WordW-1:0] int_word;
  logic int_load;
  logic [KflCfgDefault.WordW-1:0] out_word;
  logic out_load;
  logic discard;
  logic seq_fault;
  logic word_sat;

  kfl_syn dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .evt_i         (evt),
      .mode_i        (mode),
      .req_valid_o   (req_valid),
      .req_ready_i   (req_ready),
      .req_o         (req),
      .rsp_i         (rsp),
      .rbus_i        (rbus_req),
      .rbus_o        (rbus_rsp),
      .syn_int_word_o(int_word),
      .syn_int_load_o(int_load),
      .syn_out_word_o(out_word),
      .syn_out_load_o(out_load),
      .discard_o     (discard),
      .seq_fault_o   (seq_fault),
      .word_sat_o    (word_sat)
  );

  initial begin
    clk = 1'b0;
    #(FirstRise);
    forever begin
      clk = 1'b1;
      #(HighTime);
      clk = 1'b0;
      #(LowTime);
    end
  end

  string test_name;
  int cycles;
  int runover;
  longint budget;
  longint tick;
  int errors;

  always @(posedge clk) begin
    if (tick > budget)
      $fatal(1, "watchdog: %s ran past its budget of %0d ticks", test_name, budget);
  end

  function automatic void fail(string message);
    errors++;
    $error("tick %0d: %s", tick, message);
    if (errors >= MaxErrors) begin
      $display("stopping after %0d errors", errors);
      $display("TEST FAILED (%0d errors)", errors);
      $finish;
    end
  endfunction

  // cycle plans and the cycle in progress
  plan_t plans[$];
  plan_t cur;
  bit in_cycle;
  longint cycle_index;
  int pos;
  longint boundary;
  int dark_lead;

  // behavioural alu
  bit busy;
  longint done_tick;
  longint base_write_tick;
  longint int_write_tick;
  longint out_write_tick;
  longint owner_cycle;
  logic [47:0] int_value;
  logic [47:0] out_value;
  bit base_sat;
  bit int_sat;
  longint handshakes;
  bit request_pending;
  longint granted_cycle;
  longint last_done_tick;
  kfl_opnd_e prev_rd[3];

  // expected port state
  logic [47:0] exp_int_word;
  logic [47:0] exp_out_word;
  logic [47:0] cycle_int_value;
  logic [47:0] cycle_out_value;
  bit cycle_done_seen;
  bit cycle_on_time;
  int discard_pulses;
  int fault_pulses;
  bit assertion_off;
  bit exp_word_sat;
  bit next_word_sat;
  longint word_sat_tick;

  // results
  int ontime_cycles;
  int late_cycles;
  int runover_cycles;
  int limit_cycles;
  int neg_seen[2];
  int sat_seen[4];

  function automatic bit owned(kfl_opnd_e addr);
    return addr inside {OP_INT_NEXT, OP_OUT_NEXT};
  endfunction

  function automatic kfl_opnd_e random_addr(bit allow_owned);
    kfl_opnd_e addr;
    do
    addr = kfl_opnd_e'(7'($urandom_range(32'(OP_CHK), 32'(OP_ZERO))));
    while (!allow_owned && owned(
        addr
    ));
    return addr;
  endfunction

  function automatic logic [47:0] random_word();
    logic [47:0] value;
    value = 48'({$urandom(), $urandom()});
    case ($urandom_range(
        7, 0
    ))
      0: value = '0;
      1: value = '1;
      2: value = 48'h8000_0000_0000;
      3: value = 48'h7FFF_FFFF_FFFF;
      default: ;
    endcase
    return value;
  endfunction

  function automatic bit expected_neg(int step, kfl_mode_e m);
    return (step == 1 || step == 2) && m != MODE_SWEEP;
  endfunction

  // phase of a position inside a cycle, with the ticks after GUARD split evenly
  function automatic kfl_phase_e phase_at(int p);
    int rest;
    int part;
    if (p < cur.guard) return PH_GUARD;
    rest = cur.length - cur.guard;
    part = rest / 4;
    if (p < cur.guard + part) return PH_PUMP;
    if (p < cur.guard + 2 * part) return PH_DARK;
    if (p < cur.guard + 3 * part) return PH_DETECT;
    return PH_DEAD;
  endfunction

  // drive, just after the rising edge
  task automatic drive_tick();
    kfl_rbus_req_t bus;
    kfl_seq_evt_t  e;

    if (in_cycle && pos == cur.length - 1) in_cycle = 1'b0;
    else if (in_cycle) pos++;
    if (!in_cycle && plans.size() > 0) begin
      cur = plans.pop_front();
      in_cycle = 1'b1;
      pos = 0;
      boundary = tick;
      cycle_index++;
      dark_lead = cur.guard - 2 < 100 ? cur.guard - 2 : 100;
      cycle_done_seen = 1'b0;
      cycle_on_time = 1'b0;
      discard_pulses = 0;
      fault_pulses = 0;
      if (cur.late && !assertion_off) begin
        // late cycles break the on-time assertion of kfl_syn on purpose, so it is off until a cycle is on time again
        $assertoff(0, tb_syn.dut.a_word_on_time);
        assertion_off = 1'b1;
      end
    end

    e = '0;
    e.running = in_cycle;
    if (in_cycle) begin
      e.phase = phase_at(pos);
      e.step = 2'(cur.step);
      e.cycle_start = pos == 0;
      e.load = pos == LoadEvent;
      e.dark_cnv = pos == cur.guard - dark_lead - 1;
      e.pump_start = pos == cur.guard;
      e.dark_start = pos > 0 && phase_at(pos) == PH_DARK && phase_at(pos - 1) != PH_DARK;
      e.detect_start = pos > 0 && phase_at(pos) == PH_DETECT && phase_at(pos - 1) != PH_DETECT;
      e.dead_start = pos > 0 && phase_at(pos) == PH_DEAD && phase_at(pos - 1) != PH_DEAD;
      e.pattern_last = cur.step == 3 && pos == cur.length - 1;
      mode = cur.mode;
    end else begin
      e.phase = PH_IDLE;
    end
    evt = e;

    // alu side
    req_ready = 1'b0;
    rsp.done = busy && tick == done_tick;
    bus = '0;
    bus.rd_a = random_addr($urandom_range(3, 0) == 0);
    bus.rd_b = random_addr($urandom_range(3, 0) == 0);
    bus.rd_c = random_addr($urandom_range(3, 0) == 0);
    bus.wr_flags = 4'($urandom());
    if (busy && tick == base_write_tick) begin
      bus.wr_valid = 1'b1;
      bus.wr_addr  = OP_T0;
      bus.wr_data  = random_word();
      bus.wr_flags.sat = base_sat;
    end else if (busy && tick == int_write_tick) begin
      bus.wr_valid = 1'b1;
      bus.wr_addr  = OP_INT_NEXT;
      bus.wr_data  = int_value;
      bus.wr_flags.sat = int_sat;
      next_word_sat = base_sat || int_sat;
      word_sat_tick = tick + 1;
    end else if (busy && tick == out_write_tick) begin
      bus.wr_valid = 1'b1;
      bus.wr_addr  = OP_OUT_NEXT;
      bus.wr_data  = out_value;
    end else if (busy && tick == done_tick) begin
      bus.wr_valid = 1'b1;
      bus.wr_addr  = OP_SLEW_NEXT;
      bus.wr_data  = random_word();
    end else if ($urandom_range(3, 0) == 0) begin
      // the alu writes only WORD's own results while WORD runs
      bus.wr_valid = 1'b1;
      do bus.wr_addr = random_addr(1'b0); while (busy && bus.wr_addr == OP_T0);
      bus.wr_data = random_word();
    end
    rbus_req = bus;
  endtask

  // grant in the same tick as the request, as the alu does
  task automatic grant();
    int latency;
    int gap;
    latency = cur.latency;
    done_tick = tick + longint'(latency);
    gap = $urandom_range(2, 0);
    out_write_tick = done_tick - 1 - longint'(gap);
    if (out_write_tick < tick + 3) out_write_tick = tick + 3;
    gap = $urandom_range(2, 0);
    int_write_tick = out_write_tick - 1 - longint'(gap);
    if (int_write_tick < tick + 2) int_write_tick = tick + 2;
    gap = $urandom_range(2, 0);
    base_write_tick = int_write_tick - 1 - longint'(gap);
    if (base_write_tick < tick + 1) base_write_tick = tick + 1;
    int_value = random_word();
    out_value = random_word();
    if (test_name == "syn_word_sat") {base_sat, int_sat} = 2'(handshakes);
    else {base_sat, int_sat} = 2'($urandom());
    sat_seen[{base_sat, int_sat}]++;
    owner_cycle = cycle_index;
    busy = 1'b1;
    req_ready = 1'b1;
    request_pending = 1'b0;
    handshakes++;
    granted_cycle = cycle_index;
  endtask

  // sample and check, at the falling edge
  task automatic check_tick();
    logic [47:0] lanes[3];
    kfl_opnd_e addr[3];
    bit exp_load;

    // request port
    if (req_valid === 1'b1) begin
      if (!in_cycle) fail("WORD requested outside a cycle");
      if (req.routine !== R_WORD)
        fail($sformatf("request names routine %0d, not WORD", req.routine));
      if (in_cycle && req.flags[FlagNeg] !== expected_neg(cur.step, cur.mode))
        fail($sformatf(
             "Neg flag %b in step %0d, mode %s", req.flags[FlagNeg], cur.step, cur.mode.name()));
      if (in_cycle) neg_seen[expected_neg(cur.step, cur.mode)]++;
      if (granted_cycle == cycle_index)
        fail("WORD requested again after its grant in the same cycle");
    end else if (req_valid !== 1'b0) begin
      fail("req_valid_o unknown");
    end
    // a WORD whose done comes in the cycle_start tick has finished
    if (in_cycle && pos == 0 && !(busy && tick != done_tick) && req_valid !== 1'b1)
      fail("no WORD request in the cycle_start tick");
    if (in_cycle && pos == 0 && busy && tick != done_tick && req_valid !== 1'b0)
      fail("WORD requested while the previous WORD is still running");
    if (request_pending && req_valid !== 1'b1) fail("request withdrawn before its grant");
    request_pending = req_valid === 1'b1;

    // behavioural alu grant
    if (in_cycle && req_valid === 1'b1 && !busy && granted_cycle != cycle_index &&
        tick >= boundary + longint'(cur.grant_delay) && tick > last_done_tick)
      grant();

    // done bookkeeping
    if (busy && tick == done_tick) begin
      busy = 1'b0;
      last_done_tick = tick;
      if (owner_cycle == cycle_index) begin
        cycle_done_seen = 1'b1;
        cycle_int_value = int_value;
        cycle_out_value = out_value;
        if (pos < LoadEvent && done_tick == boundary + longint'(LoadEvent) - 1) limit_cycles++;
      end else begin
        runover_cycles++;
      end
    end

    // on time or late, decided in the load event tick
    exp_load = 1'b0;
    if (in_cycle && pos == LoadEvent) begin
      // done in this very tick is already late
      cycle_on_time = cycle_done_seen && last_done_tick < tick;
      if (cycle_on_time) ontime_cycles++;
      else late_cycles++;
      if (cycle_on_time && cur.late) fail("a WORD planned late finished on time");
    end
    if (in_cycle && pos == LoadOffset && cycle_on_time) begin
      exp_load = 1'b1;
      exp_int_word = cycle_int_value;
      exp_out_word = cycle_out_value;
    end

    // synthesizer ports
    if (int_load !== exp_load)
      fail($sformatf("syn_int_load_o %b, expected %b (cycle position %0d)", int_load, exp_load, pos
           ));
    if (out_load !== exp_load)
      fail($sformatf("syn_out_load_o %b, expected %b (cycle position %0d)", out_load, exp_load, pos
           ));
    if (int_word !== exp_int_word)
      fail($sformatf("syn_int_word_o %h, expected %h", int_word, exp_int_word));
    if (tick == word_sat_tick) exp_word_sat = next_word_sat;
    if (word_sat !== exp_word_sat)
      fail($sformatf("word_sat_o %b, expected %b", word_sat, exp_word_sat));
    if (out_word !== exp_out_word)
      fail($sformatf("syn_out_word_o %h, expected %h", out_word, exp_out_word));

    // discard and fault, in the load event tick or the port load tick
    if (discard === 1'b1) begin
      if (in_cycle && !cycle_on_time && (pos == LoadEvent || pos == LoadOffset)) discard_pulses++;
      else fail($sformatf("discard_o at cycle position %0d", pos));
    end else if (discard !== 1'b0) begin
      fail("discard_o unknown");
    end
    if (seq_fault === 1'b1) begin
      if (in_cycle && !cycle_on_time && (pos == LoadEvent || pos == LoadOffset)) fault_pulses++;
      else fail($sformatf("seq_fault_o at cycle position %0d", pos));
    end else if (seq_fault !== 1'b0) begin
      fail("seq_fault_o unknown");
    end
    if (in_cycle && pos == LoadOffset && !cycle_on_time) begin
      if (discard_pulses != 1)
        fail($sformatf("late cycle with %0d discard pulses", discard_pulses));
      if (fault_pulses != 1) fail($sformatf("late cycle with %0d seq_fault pulses", fault_pulses));
    end

    // lanes of operands kfl_syn does not own read as zero
    lanes = '{rbus_rsp.a, rbus_rsp.b, rbus_rsp.c};
    addr  = '{rbus_req.rd_a, rbus_req.rd_b, rbus_req.rd_c};
    for (int lane = 0; lane < 3; lane++) begin
      if (!owned(addr[lane]) && !owned(prev_rd[lane]) && lanes[lane] !== '0)
        fail($sformatf("read lane %0d returns %h for %s", lane, lanes[lane], addr[lane].name()));
      prev_rd[lane] = addr[lane];
    end

    if (assertion_off && in_cycle && cycle_on_time && pos == LoadOffset + 2) begin
      $asserton(0, tb_syn.dut.a_word_on_time);
      assertion_off = 1'b0;
    end
  endtask

  // plans
  function automatic plan_t base_plan(int step, kfl_mode_e m);
    plan_t p;
    p.length = $urandom_range(420, 200);
    p.guard  = $urandom_range(p.length - 8 < 220 ? p.length - 8 : 220, LoadOffset + 1);
    p.step   = step;
    p.mode   = m;
    p.late   = 1'b0;
    return p;
  endfunction

  // done lands at or before the last on-time tick, often exactly there
  function automatic void make_on_time(ref plan_t p);
    int last;
    last = LoadEvent - 1;
    case ($urandom_range(
        3, 0
    ))
      0: begin
        p.grant_delay = $urandom_range(last - 4, 0);
        p.latency = last - p.grant_delay;
      end
      1, 2: begin
        p.latency = 17;
        p.grant_delay = $urandom_range(last - 17, 0);
      end
      default: begin
        p.grant_delay = $urandom_range(60, 0);
        p.latency = $urandom_range(last - p.grant_delay, 4);
      end
    endcase
  endfunction

  function automatic void make_late(ref plan_t p, input int late_by);
    p.grant_delay = $urandom_range(100, 0);
    p.latency = LoadEvent + late_by - p.grant_delay;
    p.late = 1'b1;
  endfunction

  kfl_mode_e pattern_mode;
  int plan_step;

  function automatic kfl_mode_e random_mode();
    return kfl_mode_e'($urandom_range(4, 0));
  endfunction

  function automatic plan_t next_plan();
    plan_t p;
    if (plan_step == 0) pattern_mode = random_mode();
    p = base_plan(plan_step, pattern_mode);
    plan_step = (plan_step + 1) % 4;
    make_on_time(p);
    return p;
  endfunction

  task automatic wait_drained();
    while (plans.size() > 0 || in_cycle) @(negedge clk);
  endtask

  task automatic run_ontime(int count);
    for (int n = 0; n < count; n++) begin
      plans.push_back(next_plan());
      while (plans.size() > 4) @(negedge clk);
    end
    wait_drained();
  endtask

  // late by 0, 1 and many ticks, and a WORD still running at the next boundary
  task automatic run_late(int count);
    plan_t p;
    plan_t q;
    int kind;
    int late_by;
    for (int n = 0; n < count; n++) begin
      repeat ($urandom_range(2, 1)) plans.push_back(next_plan());
      p = next_plan();
      kind = n % 5;
      if (runover == 0 && kind == 3) kind = 4;
      case (kind)
        0: late_by = 0;
        1: late_by = 1;
        2: late_by = $urandom_range(p.length - LoadEvent - 2, 2);
        3: late_by = p.length - LoadEvent + $urandom_range(20, 0);
        default: late_by = p.length - LoadEvent - 1;
      endcase
      make_late(p, late_by);
      plans.push_back(p);

      // the cycle after a run-over is either on time or late again
      if (kind == 3) begin
        q = next_plan();
        if (n % 10 == 3) begin
          make_late(q, $urandom_range(q.length - LoadEvent - 2, 0));
          q.grant_delay = late_by - (p.length - LoadEvent) + 1;
          q.latency = LoadEvent + $urandom_range(5, 0) - q.grant_delay;
        end else begin
          q.grant_delay = late_by - (p.length - LoadEvent) + 1 + $urandom_range(20, 0);
          q.latency = $urandom_range(LoadEvent - 1 - q.grant_delay, 4);
        end
        plans.push_back(q);
      end
      wait_drained();
    end
    repeat (2) plans.push_back(next_plan());
    wait_drained();
  endtask

  initial begin
    errors = 0;
    tick = 0;
    cycle_index = 0;
    granted_cycle = -1;
    last_done_tick = -1;
    handshakes = 0;
    busy = 1'b0;
    request_pending = 1'b0;
    in_cycle = 1'b0;
    pos = 0;
    plan_step = 0;
    assertion_off = 1'b0;
    exp_int_word = '0;
    exp_out_word = '0;
    exp_word_sat = 1'b0;
    next_word_sat = 1'b0;
    word_sat_tick = -1;
    neg_seen = '{0, 0};
    sat_seen = '{0, 0, 0, 0};
    prev_rd = '{OP_ZERO, OP_ZERO, OP_ZERO};
    ontime_cycles = 0;
    late_cycles = 0;
    runover_cycles = 0;
    limit_cycles = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "syn_ontime";
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 400;
    if (!$value$plusargs("RUNOVER=%d", runover)) runover = 1;
    if (!$value$plusargs("BUDGET=%d", budget)) budget = 64'(cycles) * 2000 + 10000;

    evt = '0;
    mode = MODE_IDLE;
    rsp = '0;
    rbus_req = '0;
    req_ready = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    fork
      forever begin
        @(posedge clk);
        tick++;
        #1;
        drive_tick();
        @(negedge clk);
        check_tick();
      end
    join_none

    repeat (20) @(negedge clk);
    case (test_name)
      "syn_ontime": run_ontime(cycles);
      "syn_word_sat": run_ontime(cycles);
      "syn_late": run_late(cycles);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (20) @(negedge clk);

    $display(
        "cycles: %0d on time, %0d late, %0d done at the last on-time tick, %0d late dones in a later cycle",
        ontime_cycles, late_cycles, limit_cycles, runover_cycles);
    $display("requests: %0d granted, %0d ticks with Neg set, %0d without", handshakes, neg_seen[1],
             neg_seen[0]);
    $display("WORD clamps: %0d neither, %0d outer only, %0d inner only, %0d both", sat_seen[0],
             sat_seen[1], sat_seen[2], sat_seen[3]);
    if (test_name == "syn_word_sat" && sat_seen[2] == 0) fail("no WORD clamped the inner sum alone");
    if (test_name == "syn_ontime" && late_cycles != 0) fail("late cycles in the on-time test");
    if (test_name == "syn_late" && late_cycles == 0) fail("the late test produced no late cycle");
    if (test_name == "syn_late" && runover != 0 && runover_cycles == 0)
      fail("the late test produced no WORD running past the next boundary");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
