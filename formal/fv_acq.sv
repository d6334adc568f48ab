module fv_acq
  import kfl_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic enable_i,
  input logic advance_i,
  input logic dark_i,
  input logic [1:0] step_i,
  input logic rec_ready_i,
  input logic adc_sdo_i
);

  function automatic kfl_cfg_t small_cfg();
    kfl_cfg_t c;
    c = KflCfgDefault;
    c.AdcW = 2;
    c.SampW = 2;
    c.CiW = 4;
    c.WinW = 6;
    c.LasSumW = 8;
    return c;
  endfunction

  localparam kfl_cfg_t Cfg = small_cfg();
  localparam int unsigned MaxInterval = (1 << Cfg.CiW) - 1;
  localparam int unsigned MaxSamples = (1 << Cfg.SampW) - 1;
  localparam int unsigned AgeW = 6;
  localparam int unsigned SinceW = Cfg.CiW;
  localparam int unsigned PhaseTicksW = 6;

  // configuration, any legal value, held from the start
  // the proof starts this register from any value
  kfl_acq_cfg_t acq_cfg;

  always @(posedge clk_i) begin
    acq_cfg <= acq_cfg;
  end

  // sequencer events
  // The sequencer is replaced by phases of free length that keep the
  // sampling rules of the interface specification: a window phase lasts
  // until its last slot, and every conversion lies at least CI ticks from
  // the one before it. The dark conversion is optional here.
  kfl_seq_evt_t evt;
  kfl_phase_e phase_q = PH_IDLE;
  logic [PhaseTicksW-1:0] phase_ticks_q = '0;
  logic [SinceW-1:0] since_q = '1;
  logic dark_done_q = 1'b0;
  logic leave;

  always_comb begin
    evt = '0;
    evt.running = phase_q != PH_IDLE;
    evt.phase = phase_q;
    evt.step = step_i;
    evt.cycle_start = phase_q == PH_GUARD && phase_ticks_q == '0;
    evt.pump_start = phase_q == PH_PUMP && phase_ticks_q == '0;
    evt.dark_start = phase_q == PH_DARK && phase_ticks_q == '0;
    evt.detect_start = phase_q == PH_DETECT && phase_ticks_q == '0;
    evt.dead_start = phase_q == PH_DEAD && phase_ticks_q == '0;
    evt.dark_cnv = dark_i && phase_q == PH_GUARD && phase_ticks_q != '0 && !dark_done_q;
  end

  assign leave = advance_i && (phase_q == PH_IDLE || phase_ticks_q != '0);

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      phase_q <= PH_IDLE;
      phase_ticks_q <= '0;
      dark_done_q <= 1'b0;
    end else begin
      if (leave) begin
        phase_ticks_q <= '0;
        case (phase_q)
          PH_IDLE: phase_q <= PH_GUARD;
          PH_GUARD: phase_q <= PH_PUMP;
          PH_PUMP: phase_q <= PH_DARK;
          PH_DARK: phase_q <= PH_DETECT;
          PH_DETECT: phase_q <= PH_DEAD;
          default: phase_q <= enable_i ? PH_GUARD : PH_IDLE;
        endcase
      end else if (phase_ticks_q != '1) begin
        phase_ticks_q <= phase_ticks_q + PhaseTicksW'(1);
      end
      if (evt.cycle_start) dark_done_q <= 1'b0;
      else if (evt.dark_cnv) dark_done_q <= 1'b1;
    end
    if (dut.fire) since_q <= SinceW'(1);
    else if (since_q != '1) since_q <= since_q + SinceW'(1);
  end

  logic rec_valid;
  kfl_win_rec_t rec;
  logic fault;
  logic las_toggle;
  logic adc_cnv;
  logic adc_sck;
  logic adc_sdi;

  kfl_acq #(
    .CFG  (Cfg),
    .cfg_t(kfl_acq_cfg_t),
    .evt_t(kfl_seq_evt_t),
    .rec_t(kfl_win_rec_t)
  ) dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cfg_i       (acq_cfg),
    .evt_i       (evt),
    .rec_valid_o (rec_valid),
    .rec_ready_i (rec_ready_i),
    .rec_o       (rec),
    .fault_o     (fault),
    .las_toggle_o(las_toggle),
    .adc_cnv_o   (adc_cnv),
    .adc_sck_o   (adc_sck),
    .adc_sdi_o   (adc_sdi),
    .adc_sdo_i   (adc_sdo_i)
  );

  // commit rules C3 to C5 and C8 to C10 at this size, with AdcW bits in
  // place of 18 in C9, and every field inside the reduced counter widths
  int unsigned interval;
  int unsigned timeout;
  int unsigned sck_half;
  int unsigned capture;
  int unsigned n_det;
  int unsigned det_delay;
  int unsigned n_las;
  int unsigned las_delay;
  int unsigned readout;
  int unsigned ticks;
  int unsigned since;

  assign interval = acq_cfg.conv_interval;
  assign timeout = acq_cfg.conv_timeout;
  assign sck_half = acq_cfg.sck_half;
  assign capture = acq_cfg.capture_delay;
  assign n_det = acq_cfg.n_det;
  assign det_delay = acq_cfg.det_delay;
  assign n_las = acq_cfg.n_las;
  assign las_delay = acq_cfg.las_delay;
  assign readout = 2 * Cfg.AdcW * sck_half + capture + 4;
  assign ticks = phase_ticks_q;
  assign since = since_q;

  always_comb begin
    assume (n_det >= 1 && n_det <= MaxSamples && det_delay >= 1);
    assume (n_las <= MaxSamples && (n_las == 0 || las_delay >= 1));
    assume (interval <= MaxInterval && interval >= timeout + 1);
    assume (det_delay <= MaxInterval && las_delay <= MaxInterval);
    assume (interval >= readout + 3 && sck_half >= 1);
    assume (capture >= 2 && capture <= 2 * sck_half + 1);
    assume (acq_cfg.mod_half >= 1 && acq_cfg.mod_blank < acq_cfg.mod_half);

    // phase lengths, C3 without ALU_CHAIN, C4 and C5
    if (leave && phase_q == PH_DEAD) assume (ticks + 1 >= 2 * interval);
    if (leave && phase_q == PH_PUMP && n_las > 0) begin
      assume (ticks + 1 >= las_delay + (n_las - 1) * interval + 1);
    end
    if (leave && phase_q == PH_DETECT) begin
      assume (ticks + 1 >= det_delay + (n_det - 1) * interval + 1);
    end

    // conversions at least CI apart, C2, C3, C6 and C7
    if (evt.dark_cnv) assume (since >= interval);
    if (evt.pump_start && n_las > 0) assume (since + las_delay - 1 >= interval);
    if (evt.detect_start) assume (since + det_delay - 1 >= interval);
  end

`ifdef FV_REACH
  // the covers run on one configuration, which keeps their search short
  always_comb begin
    assume (interval == 13 && timeout == 9 && sck_half == 1 && capture == 2);
    assume (n_las == 2 && las_delay == 1 && n_det == 2 && det_delay == 1);
  end
`endif

  // the proof starts from these initial values
  logic started = 1'b0;
  logic seen = 1'b0;

  always @(posedge clk_i) begin
    started <= 1'b1;
    seen <= started && rst_ni;
  end

  // reset in the first tick only, converter and record sink free
  always_comb begin
    if (!started) assume (!rst_ni);
    else assume (rst_ni);
  end

  // conversion events
  localparam logic [1:0] KindDark = 2'd0;
  localparam logic [1:0] KindLas = 2'd1;
  localparam logic [1:0] KindDet = 2'd2;
  localparam logic [1:0] WinLas = 2'd1;
  localparam logic [1:0] WinDet = 2'd2;

  logic start;
  logic end_of_conversion;
  logic missing;
  logic result;
  logic sck_fall;
  logic [1:0] start_kind;

  assign start = dut.fire;
  assign end_of_conversion = dut.eoc;
  assign missing = dut.missing;
  assign result = dut.capture && dut.rd_last;

  always_comb begin
    if (evt.dark_cnv) start_kind = KindDark;
    else if (evt.phase == PH_PUMP) start_kind = KindLas;
    else start_kind = KindDet;
  end

  // every conversion awaits its end, then reads out
  logic await_q = 1'b0;
  logic [1:0] await_kind_q;
  logic [AgeW-1:0] await_age_q;
  logic read_q = 1'b0;
  logic [1:0] read_kind_q;
  logic [AgeW-1:0] read_age_q;
  logic [AgeW-1:0] read_since_start_q;
  logic [2:0] falls_q;
  logic sck_q = 1'b0;
  logic start_q = 1'b0;
  logic cnv_q = 1'b0;
  logic missing_q = 1'b0;

  assign sck_fall = sck_q && !adc_sck;

  always @(posedge clk_i) begin
    sck_q <= adc_sck;
    start_q <= start;
    cnv_q <= adc_cnv;
    missing_q <= missing;

    if (start) begin
      await_q <= 1'b1;
      await_kind_q <= start_kind;
      await_age_q <= '0;
    end else if (end_of_conversion || missing) begin
      await_q <= 1'b0;
    end else if (await_q && await_age_q != '1) begin
      await_age_q <= await_age_q + AgeW'(1);
    end

    if (end_of_conversion) begin
      read_q <= 1'b1;
      read_kind_q <= await_kind_q;
      read_age_q <= '0;
      read_since_start_q <= await_age_q + AgeW'(1);
      falls_q <= '0;
    end else if (result) begin
      read_q <= 1'b0;
    end else if (read_q && read_since_start_q != '1) begin
      read_age_q <= read_age_q + AgeW'(1);
      read_since_start_q <= read_since_start_q + AgeW'(1);
      falls_q <= falls_q + 3'(sck_fall);
    end
  end

  // samples of the open windows
  logic [2:0] las_results_q = '0;
  logic [2:0] las_missing_q = '0;
  logic [2:0] det_results_q = '0;
  logic [2:0] det_missing_q = '0;
  logic las_open_q = 1'b0;
  logic det_open_q = 1'b0;
  logic [PhaseTicksW-1:0] after_pump_q = '1;
  logic [PhaseTicksW-1:0] after_detect_q = '1;
  logic closing;
  logic closing_las;

  assign closing = dut.close_q;
  assign closing_las = dut.close_las_q;

  always @(posedge clk_i) begin
    if (phase_q == PH_PUMP) after_pump_q <= '0;
    else if (after_pump_q != '1) after_pump_q <= after_pump_q + PhaseTicksW'(1);
    if (phase_q == PH_DETECT) after_detect_q <= '0;
    else if (after_detect_q != '1) after_detect_q <= after_detect_q + PhaseTicksW'(1);

    if (closing && closing_las) begin
      las_results_q <= '0;
      las_missing_q <= '0;
      las_open_q <= 1'b0;
    end else begin
      if (result && read_kind_q == KindLas) las_results_q <= las_results_q + 3'd1;
      if (missing && await_kind_q == KindLas) las_missing_q <= las_missing_q + 3'd1;
      if (evt.pump_start && n_las != 0) las_open_q <= 1'b1;
    end
    if (closing && !closing_las) begin
      det_results_q <= '0;
      det_missing_q <= '0;
      det_open_q <= 1'b0;
    end else begin
      if (result && read_kind_q == KindDet) det_results_q <= det_results_q + 3'd1;
      if (missing && await_kind_q == KindDet) det_missing_q <= det_missing_q + 3'd1;
      if (evt.detect_start) det_open_q <= 1'b1;
    end
  end

  always_comb begin
    if (seen) begin
      // one result or one missing conversion for every start, and no start
      // ever cuts off a conversion that still awaits its end
      assert (!start || !await_q || end_of_conversion || dut.expire);
      assert (!end_of_conversion || (await_q && !read_q));
      assert (!missing || await_q);
      assert (!result || read_q);
      assert (!(result && missing));
      assert (!await_q || await_age_q <= AgeW'(timeout));
      assert (!read_q || read_age_q <= AgeW'(readout));
      assert (!result || falls_q == 3'(Cfg.AdcW));

      // samples only in their own phase
      assert (!start || evt.dark_cnv || evt.phase == PH_PUMP || evt.phase == PH_DETECT);

      // the same at the pins
      assert (!start || !adc_cnv);
      assert (start_q == (adc_cnv && !cnv_q));
      assert (fault == missing_q);

      // serial clock only during a readout, with the converter selected
      assert (!adc_sck || (read_q && !adc_sdi));

      // sample count of every closed window
      if (closing && closing_las) begin
        assert (las_results_q + las_missing_q == 3'(n_las));
        assert (las_missing_q == '0 || dut.discard_q);
      end
      if (closing && !closing_las) begin
        assert (det_results_q + det_missing_q == 3'(n_det));
        assert (det_missing_q == '0 || dut.discard_q);
      end
      if (evt.pump_start) assert (las_results_q == '0 && las_missing_q == '0);
      if (evt.detect_start) assert (det_results_q == '0 && det_missing_q == '0);
    end
  end

  // induction lemmas
  // These tie the shadow stages, the slot counters and the windows to the
  // unit, so that the induction need not unroll a whole cycle.
  logic [2:0] las_left;
  logic [2:0] det_left;
  logic [2:0] las_flight;
  logic [2:0] det_flight;
  int unsigned fired;

  assign las_left = (dut.win_q == WinLas) ? 3'(dut.left_q) : '0;
  assign det_left = (dut.win_q == WinDet) ? 3'(dut.left_q) : '0;
  assign las_flight = 3'(await_q && await_kind_q == KindLas) + 3'(read_q && read_kind_q == KindLas);
  assign det_flight = 3'(await_q && await_kind_q == KindDet) + 3'(read_q && read_kind_q == KindDet);

  always_comb begin
    fired = (dut.win_q == WinLas) ? n_las - dut.left_q : n_det - dut.left_q;
    if (seen) begin
      // stages
      assert (phase_q <= PH_DEAD && dut.win_q != 2'd3);
      assert (await_q == dut.pend_q);
      assert (read_q == dut.rd_q);
      if (await_q) begin
        assert (int'(await_age_q) + int'(dut.pend_age_q) == timeout);
        assert (await_kind_q == 2'(dut.pend_tag_q.kind) && await_kind_q != 2'd3);
        assert (since == await_age_q + 1);
      end
      if (read_q) begin
        assert (read_kind_q == 2'(dut.rd_tag_q.kind) && read_kind_q != 2'd3);
        assert (read_since_start_q >= read_age_q + 1);
        assert (read_since_start_q <= read_age_q + AgeW'(timeout) + 1);
        assert (since == MaxInterval || since >= read_since_start_q || await_q);
      end else begin
        assert (!adc_sck);
        assert ((dut.fall_line_q & ((16'd2 << capture) - 16'd1)) == '0);
      end
      if (await_q && read_q) begin
        assert (await_age_q + AgeW'(interval) <= read_age_q + AgeW'(timeout) + 1);
      end

      // slots
      if (phase_q == PH_PUMP && ticks >= 1) assert (dut.win_q == WinLas);
      if (dut.win_q == WinLas) assert (phase_q == PH_PUMP || (phase_q == PH_DARK && ticks == 0));
      if (dut.win_q == WinDet && dut.left_q != '0) begin
        assert (phase_q == PH_DETECT && ticks >= 1);
      end
      if (dut.win_q == WinLas && dut.left_q != '0 && ticks >= 1) begin
        assert (dut.left_q <= 2'(n_las));
        if (dut.until_q != '0) begin
          assert (ticks + dut.until_q == las_delay + fired * interval);
        end else begin
          assert (dut.left_q < 2'(n_las) && ticks == las_delay + (fired - 1) * interval);
        end
      end
      if (dut.win_q == WinDet && dut.left_q != '0) begin
        assert (dut.left_q <= 2'(n_det));
        if (dut.until_q != '0) begin
          assert (ticks + dut.until_q == det_delay + fired * interval);
        end else begin
          assert (dut.left_q < 2'(n_det) && ticks == det_delay + (fired - 1) * interval);
        end
      end

      // windows
      assert (int'(las_results_q) + int'(las_missing_q) + int'(las_flight) + int'(las_left) ==
          (las_open_q ? n_las : 0));
      assert (int'(det_results_q) + int'(det_missing_q) + int'(det_flight) + int'(det_left) ==
          (det_open_q ? n_det : 0));
      assert (las_missing_q == '0 || dut.discard_q);
      assert (det_missing_q == '0 || dut.discard_q);
      if (await_q && await_kind_q == KindLas) assert (dut.pend_tag_q.last == (las_left == '0));
      if (await_q && await_kind_q == KindDet) assert (dut.pend_tag_q.last == (det_left == '0));
      if (read_q && read_kind_q == KindLas) begin
        assert (dut.rd_tag_q.last == (las_left == '0 && !(await_q && await_kind_q == KindLas)));
      end
      if (read_q && read_kind_q == KindDet) begin
        assert (dut.rd_tag_q.last == (det_left == '0 && !(await_q && await_kind_q == KindDet)));
      end
      if (las_open_q && las_flight == '0 && las_left == '0) begin
        assert ((dut.done_q && 2'(dut.done_tag_q.kind) == KindLas && dut.done_tag_q.last) ||
            (closing && closing_las));
      end
      if (det_open_q && det_flight == '0 && det_left == '0) begin
        assert ((dut.done_q && 2'(dut.done_tag_q.kind) == KindDet && dut.done_tag_q.last) ||
            (closing && !closing_las));
      end

      // windows close soon after their phase
      if (phase_q != PH_PUMP) begin
        if (await_q && await_kind_q == KindLas) assert (await_age_q >= after_pump_q);
        if (read_q && read_kind_q == KindLas) assert (read_since_start_q >= after_pump_q);
        if (las_open_q) assert (after_pump_q <= AgeW'(timeout + readout + 3));
      end
      if (phase_q != PH_DETECT) begin
        if (await_q && await_kind_q == KindDet) assert (await_age_q >= after_detect_q);
        if (read_q && read_kind_q == KindDet) assert (read_since_start_q >= after_detect_q);
        if (det_open_q) assert (after_detect_q <= AgeW'(timeout + readout + 3));
      end
      if (phase_q == PH_DARK) assert (after_pump_q == phase_ticks_q);
      if (phase_q == PH_DETECT) assert (after_pump_q >= phase_ticks_q + 2 || after_pump_q == '1);
      if (phase_q == PH_DEAD) begin
        assert (after_detect_q == phase_ticks_q);
        assert (after_pump_q >= after_detect_q + 3 || after_pump_q == '1);
      end
      if (phase_q != PH_DEAD && !(phase_q == PH_DETECT && ticks != 0)) begin
        assert (after_detect_q >= 2 * interval || after_detect_q == '1);
      end
      if (phase_q == PH_GUARD || phase_q == PH_IDLE || (phase_q == PH_PUMP && ticks == 0)) begin
        assert (after_pump_q >= after_detect_q + 3 || after_pump_q == '1);
      end
    end
  end

  always_comb begin
    if (seen) begin
      cover (closing && closing_las && n_las == 2 && !dut.discard_q);
      cover (closing && !closing_las && n_det == 2 && !dut.discard_q);
      cover (closing && !closing_las && dut.discard_q && det_missing_q != '0);
      cover (missing && await_kind_q == KindLas);
      cover (result && start);
      cover (read_q && adc_cnv);
    end
  end

endmodule
