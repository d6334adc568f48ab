module tb_dd_tag;
  import kfl_dd_pkg::*;
  import kfl_dd_tag_model_pkg::*;

  localparam kfl_dd_cfg_t CFG = KflDdCfgDefault;
  localparam int unsigned NumCh = CFG.NumCh;
  localparam int unsigned HistLen = 16;
  localparam int unsigned EdgeLen = 64;
  localparam real InputPs = 8000.0;
  // settings crossing at a 5 ns helper clock, the same cycle count when slower
  localparam real HsetLimitPs = 58800.0;

  localparam kfl_dd_hset_t HsetReset = '{
      run: 1'b0,
      ch_en: '0,
      nexp: 5'd14,
      glitch: 8'd32,
      los_beats: 3'd4
  };

  // clocks and resets
  logic clk;
  logic clk_dmtd;
  logic rst_sys_n;
  logic rst_hlp_n;
  logic rst_n;
  logic rst_dmtd_n;
  int unsigned sys_ps;
  int unsigned sys_nominal_ps;
  int unsigned hlp_ps;

  // helper domain
  kfl_dd_hset_t hset_hlp;
  logic hset_hlp_valid;
  kfl_dd_hset_t hset_run;
  logic [NumCh-1:0] ch_run;
  logic [TagW-1:0] tag_count;
  logic helper_up;

  logic [NumCh-1:0] dd_clk;
  logic [NumCh-1:0] stamp_hlp_valid;
  logic [NumCh-1:0] stamp_hlp_ready;
  kfl_dd_stamp_t stamp_hlp[NumCh];
  logic [NumCh-1:0] los_hlp;
  logic [NumCh-1:0] los_toggle_hlp;

  // system domain
  kfl_dd_hset_t hset_sys;
  logic hset_sys_valid;
  logic hset_sys_ready;

  logic [NumCh-1:0] stamp_valid;
  kfl_dd_stamp_t stamp[NumCh];
  logic [NumCh-1:0] los;
  logic [NumCh-1:0] los_toggle;
  logic helper_ready;

  kfl_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_sys_n),
      .rst_no(rst_n)
  );

  kfl_rst_sync u_rst_sync_dmtd (
      .clk_i (clk_dmtd),
      .rst_ni(rst_hlp_n),
      .rst_no(rst_dmtd_n)
  );

  kfl_dd_hctl #(
      .CFG   (CFG),
      .hset_t(kfl_dd_hset_t)
  ) u_hctl (
      .clk_i      (clk_dmtd),
      .rst_ni     (rst_dmtd_n),
      .set_valid_i(hset_hlp_valid),
      .set_i      (hset_hlp),
      .set_o      (hset_run),
      .run_o      (ch_run),
      .count_o    (tag_count),
      .up_o       (helper_up)
  );

  kfl_dd_cdc #(
      .data_t(kfl_dd_hset_t)
  ) u_cdc_set (
      .src_clk_i  (clk),
      .src_rst_ni (rst_n),
      .src_valid_i(hset_sys_valid),
      .src_ready_o(hset_sys_ready),
      .src_data_i (hset_sys),
      .dst_clk_i  (clk_dmtd),
      .dst_rst_ni (rst_dmtd_n),
      .dst_valid_o(hset_hlp_valid),
      .dst_data_o (hset_hlp)
  );

  for (genvar ch = 0; ch < NumCh; ch++) begin : g_ch
    kfl_dd_tag #(
        .CFG    (CFG),
        .hset_t (kfl_dd_hset_t),
        .stamp_t(kfl_dd_stamp_t)
    ) u_tag (
        .clk_i        (clk_dmtd),
        .rst_ni       (rst_dmtd_n),
        .run_i        (ch_run[ch]),
        .set_i        (hset_run),
        .count_i      (tag_count),
        .clk_in_i     (dd_clk[ch]),
        .stamp_valid_o(stamp_hlp_valid[ch]),
        .stamp_ready_i(stamp_hlp_ready[ch]),
        .stamp_o      (stamp_hlp[ch]),
        .los_o        (los_hlp[ch]),
        .los_toggle_o (los_toggle_hlp[ch])
    );

    kfl_dd_cdc #(
        .data_t(kfl_dd_stamp_t)
    ) u_cdc_stamp (
        .src_clk_i  (clk_dmtd),
        .src_rst_ni (rst_dmtd_n),
        .src_valid_i(stamp_hlp_valid[ch]),
        .src_ready_o(stamp_hlp_ready[ch]),
        .src_data_i (stamp_hlp[ch]),
        .dst_clk_i  (clk),
        .dst_rst_ni (rst_n),
        .dst_valid_o(stamp_valid[ch]),
        .dst_data_o (stamp[ch])
    );
  end

  kfl_sync #(
      .Width(2 * NumCh + 1)
  ) u_sync_levels (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   ({helper_up, los_toggle_hlp, los_hlp}),
      .q_o   ({helper_ready, los_toggle, los})
  );

  // The period is set by the test's initial block at time 0. Waiting for it
  // leaves out a rising edge at time 0, before the resets fall, while the later
  // edges keep their times.
  initial begin
    clk = 1'b0;
    wait (sys_ps != 0);
    #(sys_ps - sys_ps / 2);
    forever begin
      #(sys_ps / 2) clk = 1'b1;
      #(sys_ps - sys_ps / 2) clk = 1'b0;
    end
  end

  initial begin
    clk_dmtd = 1'b0;
    #(hlp_ps / 3);
    forever begin
      #(hlp_ps / 2) clk_dmtd = 1'b1;
      #(hlp_ps - hlp_ps / 2) clk_dmtd = 1'b0;
    end
  end

  // run state
  string test_name;
  real helper_ppm;
  int errors;
  longint hk;
  longint budget;
  longint hk_e1;
  bit e1_seen;
  bit hlp_out;
  longint first_k;
  bit x_hist[NumCh][HistLen];
  longint stray[NumCh][$];
  kfl_dd_tag_input src[NumCh];
  kfl_dd_tag_model model[NumCh];
  kfl_dd_xfer_check stamp_xfer[NumCh];
  kfl_dd_xfer_check hset_xfer;
  kfl_dd_tag_rng rng;

  // helper-domain control as specified
  kfl_dd_hset_t hctl_set;
  bit hctl_arrived;

  // per-channel record
  localparam int unsigned SinceReset = 0;
  localparam int unsigned SinceIdle = 1;
  localparam int unsigned SinceExpiry = 2;
  localparam int unsigned SinceDrop = 3;
  localparam int unsigned SinceAbandon = 4;
  logic [4:0] since[NumCh];
  int stamps[NumCh];
  longint last_stamp_edge[NumCh];
  longint last_stamp_k[NumCh];
  bit last_stamp_ok[NumCh];
  longint los_rise_edge[NumCh];
  bit exact_on;
  bit bias_on;
  int bias_skip[NumCh];
  real bias_sum[NumCh];
  real bias_sq[NumCh];
  int bias_n[NumCh];

  // crossing record
  longint stamp_acc_edge[NumCh];
  bit stamp_wait_ready[NumCh];
  int stamp_acc_epoch[NumCh];
  realtime hset_acc_t;
  realtime hset_took_max;
  longint stamp_took_max;
  bit hset_wait_ready;
  int timing_epoch;
  int hset_acc_epoch;
  realtime sys_edge_t[EdgeLen];
  longint sys_edges;
  kfl_dd_stamp_t dst_last[NumCh];
  realtime dst_edge_t[NumCh];
  bit must_again[NumCh];
  kfl_dd_stamp_t again_word[NumCh];
  realtime hlp_edge_t;
  realtime hset_edge_t;
  bit hset_have;
  kfl_dd_hset_t hset_last;
  kfl_dd_hset_t hset_again_word;
  bit hset_must_again;
  int n_again_required;
  bit dst_have[NumCh];
  logic [2*NumCh:0] level_pipe[2];
  int sys_out_edges;

  // cover counts
  int n_open;
  int n_close;
  int n_abandon;
  int n_take;
  int n_drop;
  int n_expiry;
  int n_los_end;
  int n_idle;
  int n_gap;
  int n_glitch;
  int n_overrun;
  int n_gap_reset;
  int n_gap_idle;
  int n_gap_los;
  int n_gap_drop;
  int n_gap_abandon;
  int n_boundary_close;
  int n_boundary_abandon;
  int n_idle_cut;
  int n_hlp_reset;
  int n_sys_reset;
  int n_hlp_reset_busy;
  int n_sys_reset_busy;
  int n_hset_reset_busy;
  int n_stamp_lat[5];

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $error("%0d: %s", hk, msg);
  endfunction

  function automatic longint tag_of(longint k);
    return (k - hk_e1 - 2) & TagMask;
  endfunction

  // inputs at the next helper edge
  always @(negedge clk_dmtd) begin
    for (int ch = 0; ch < NumCh; ch++) begin
      bit x;
      longint k;
      k = hk + 1;
      x = src[ch].level(k);
      while (stray[ch].size() > 0 && stray[ch][0] < k) void'(stray[ch].pop_front());
      if (stray[ch].size() > 0 && stray[ch][0] == k) begin
        x = 1'b1;
        void'(stray[ch].pop_front());
      end
      dd_clk[ch] = x;
      x_hist[ch][k%HistLen] = x;
    end
  end

  // model steps on the sample that each helper edge handles
  always @(posedge clk_dmtd) begin
    hk++;
    hlp_edge_t = $realtime;
    if (hk > budget) $fatal(1, "cycle budget of %0d helper cycles exhausted", budget);
    if (!rst_hlp_n) e1_seen = 1'b0;
    else if (!e1_seen) begin
      e1_seen = 1'b1;
      hk_e1   = hk;
    end

    if (!rst_dmtd_n) begin
      hlp_out = 1'b0;
      for (int ch = 0; ch < NumCh; ch++) begin
        model[ch].reset();
        since[ch] = 5'b1 << SinceReset;
      end
      hctl_set = HsetReset;
      hctl_arrived = 1'b0;
    end else begin
      if (!hlp_out) begin
        hlp_out = 1'b1;
        first_k = hk;
        if (hk != hk_e1 + 2)
          fail($sformatf("helper domain left reset at edge %0d, not 3", hk - hk_e1 + 1));
      end
      for (int ch = 0; ch < NumCh; ch++) step_channel(ch);
      if (hset_hlp_valid) begin
        hctl_set = hset_hlp;
        hctl_arrived = 1'b1;
      end
      for (int ch = 0; ch < NumCh; ch++) begin
        if (stamp_hlp_valid[ch] && stamp_hlp_ready[ch]) begin
          stamp_xfer[ch].accept(longint'(stamp_hlp[ch]), $realtime);
          stamp_acc_edge[ch]   = hk;
          stamp_acc_epoch[ch]  = timing_epoch;
          stamp_wait_ready[ch] = 1'b1;
        end
      end
    end
  end

  task automatic step_channel(int ch);
    longint k;
    bit x;
    kfl_dd_tag_model m;
    m = model[ch];
    k = hk - 3;
    x = (k >= first_k) ? x_hist[ch][k%HistLen] : 1'b0;
    if (m.open && !ch_run[ch]) n_idle_cut++;
    m.step(x, k, ch_run[ch], hset_run, tag_count, stamp_hlp_ready[ch]);
    if (m.ev_take) since[ch] = '0;
    since[ch] |= {m.ev_abandon, m.ev_drop, m.ev_expiry, m.ev_idle, 1'b0};
    n_open += m.ev_open;
    n_abandon += m.ev_abandon;
    n_take += m.ev_take;
    n_drop += m.ev_drop;
    n_expiry += m.ev_expiry;
    n_los_end += m.ev_los_end;
    n_idle += m.ev_idle;
    if (m.ev_abandon && m.ones == g_of(hset_run) - 1) n_boundary_abandon++;
    if (m.ev_expiry && !los_rise_edge[ch]) los_rise_edge[ch] = hk;
    if (m.ev_close) begin
      n_close++;
      if (m.index == n_of(hset_run) / 4 - 1) n_boundary_close++;
      n_gap += m.stamp.gap;
      n_glitch += m.stamp.glitch;
      n_overrun += m.stamp.overrun;
      check_flags(ch);
      check_stamp(ch);
    end
  endtask

  // flags straight from the events since the latest stamp taken
  task automatic check_flags(int ch);
    kfl_dd_stamp_t got;
    got = model[ch].stamp;
    if (got.gap !== (since[ch] != 0) || got.glitch !== since[ch][SinceAbandon] ||
        got.overrun !== since[ch][SinceDrop])
      fail($sformatf(
           "ch%0d model flags %b%b%b after events %b",
           ch,
           got.gap,
           got.glitch,
           got.overrun,
           since[ch]
           ));
    if (got.gap) begin
      n_gap_reset += since[ch][SinceReset];
      n_gap_idle += since[ch][SinceIdle];
      n_gap_los += since[ch][SinceExpiry];
      n_gap_drop += since[ch][SinceDrop];
      n_gap_abandon += since[ch][SinceAbandon];
    end
  endtask

  // stamp against the jitter-free edges, from the model's own sample index. A
  // clean stamp k is the first sample at or after the edge, so the bias is
  // taken from k - 1/2, the middle of the helper cycle that holds the edge.
  task automatic check_stamp(int ch);
    kfl_dd_tag_model m;
    real e;
    longint expect_k;
    int unsigned n;
    m = model[ch];
    n = n_of(hset_run);
    e = src[ch].edge_near(real'(m.stamp_k));
    if (tag_of(m.stamp_k) != m.stamp.tag)
      fail($sformatf(
           "ch%0d model tag %05h is not the tag %05h of its sample",
           ch,
           m.stamp.tag,
           tag_of(
               m.stamp_k
           )
           ));
    if (exact_on) begin
      expect_k = longint'($ceil(e));
      if (m.stamp_k != expect_k)
        fail($sformatf(
             "ch%0d clean stamp at sample %0d, first one after the edge at %0.3f is %0d",
             ch,
             m.stamp_k,
             e,
             expect_k
             ));
      if (helper_ppm == 0.0 && last_stamp_ok[ch] && !m.stamp.gap &&
          m.stamp_k - last_stamp_k[ch] != n)
        fail($sformatf(
             "ch%0d clean stamps %0d apart, not N = %0d", ch, m.stamp_k - last_stamp_k[ch], n));
    end
    if (bias_on) begin
      if (bias_skip[ch] > 0) bias_skip[ch]--;
      else begin
        real err;
        err = real'(m.stamp_k) - 0.5 - e;
        bias_sum[ch] += err;
        bias_sq[ch] += err * err;
        bias_n[ch]++;
      end
    end
    stamps[ch]++;
    last_stamp_edge[ch] = hk;
    last_stamp_k[ch] = m.stamp_k;
    last_stamp_ok[ch] = 1'b1;
    los_rise_edge[ch] = 0;
  endtask

  // helper outputs in the cycle after each edge
  always @(negedge clk_dmtd) begin
    if (hk > 0) check_helper();
  end

  task automatic check_helper();
    longint rel;
    rel = hk - hk_e1 + 1;
    if (!rst_dmtd_n) begin
      if (tag_count !== '0 || helper_up !== 1'b0 || ch_run !== '0)
        fail($sformatf("hctl in reset: count %0d up %b run %b", tag_count, helper_up, ch_run));
      for (int ch = 0; ch < NumCh; ch++) begin
        if (stamp_hlp_valid[ch] !== 1'b0 || los_hlp[ch] !== 1'b0 || los_toggle_hlp[ch] !== 1'b0)
          fail($sformatf(
               "ch%0d in reset: valid %b los %b toggle %b",
               ch,
               stamp_hlp_valid[ch],
               los_hlp[ch],
               los_toggle_hlp[ch]
               ));
        if (stamp_hlp_ready[ch] !== 1'b0) fail($sformatf("ch%0d crossing ready in reset", ch));
      end
      if (hset_hlp_valid !== 1'b0) fail("settings delivered in helper reset");
      return;
    end

    // hctl
    if (e1_seen) begin
      if (tag_count !== TagW'(rel - 2))
        fail(
            $sformatf(
            "tag counter %0d at helper cycle %0d, expected %0d", tag_count, rel, (rel - 2) & TagMask
            ));
      if (helper_up !== (rel >= 3)) fail($sformatf("up %b at helper cycle %0d", helper_up, rel));
    end
    if (hset_run !== hctl_set) fail($sformatf("set_o %h, expected %h", hset_run, hctl_set));
    for (int ch = 0; ch < NumCh; ch++) begin
      if (ch_run[ch] !== (hctl_arrived && hctl_set.run && hctl_set.ch_en[ch]))
        fail($sformatf(
             "run_o[%0d] %b, bundle arrived %b run %b ch_en %b",
             ch,
             ch_run[ch],
             hctl_arrived,
             hctl_set.run,
             hctl_set.ch_en
             ));
    end

    // taggers
    for (int ch = 0; ch < NumCh; ch++) begin
      kfl_dd_tag_model m;
      m = model[ch];
      if (stamp_hlp_valid[ch] !== m.valid)
        fail($sformatf(
             "ch%0d stamp_valid %b, expected %b (model stamp %05h)",
             ch,
             stamp_hlp_valid[ch],
             m.valid,
             m.stamp.tag
             ));
      else if (m.have_stamp && stamp_hlp[ch] !== m.stamp)
        fail($sformatf(
             "ch%0d stamp %05h gap %b glitch %b overrun %b, expected %05h %b %b %b%s",
             ch,
             stamp_hlp[ch].tag,
             stamp_hlp[ch].gap,
             stamp_hlp[ch].glitch,
             stamp_hlp[ch].overrun,
             m.stamp.tag,
             m.stamp.gap,
             m.stamp.glitch,
             m.stamp.overrun,
             m.valid ? "" : " (held)"
             ));
      if (los_hlp[ch] !== m.los)
        fail($sformatf("ch%0d los %b, expected %b", ch, los_hlp[ch], m.los));
      if (los_toggle_hlp[ch] !== m.toggle)
        fail($sformatf("ch%0d los_toggle %b, expected %b", ch, los_toggle_hlp[ch], m.toggle));

      // crossing source, not ready before it has seen ack low for two cycles
      if (rel <= 3 && stamp_hlp_ready[ch] !== 1'b0)
        fail($sformatf("ch%0d crossing ready in helper cycle %0d after its reset", ch, rel - 2));
      if (stamp_wait_ready[ch] && hk == stamp_acc_edge[ch] && stamp_hlp_ready[ch] !== 1'b0)
        fail($sformatf("ch%0d crossing ready in the cycle after an accept", ch));
      if (stamp_wait_ready[ch] && stamp_hlp_ready[ch] === 1'b1) begin
        stamp_wait_ready[ch] = 1'b0;
        if (stamp_acc_epoch[ch] == timing_epoch && sys_ps == sys_nominal_ps) begin
          if (hk + 1 - stamp_acc_edge[ch] > stamp_took_max)
            stamp_took_max = hk + 1 - stamp_acc_edge[ch];
          if (hk + 1 - stamp_acc_edge[ch] > 10)
            fail($sformatf(
                 "ch%0d stamp crossing took %0d helper cycles to the next accept",
                 ch,
                 hk + 1 - stamp_acc_edge[ch]
                 ));
        end
      end
    end

    // settings delivered
    if (hset_hlp_valid && hset_must_again) begin
      hset_must_again = 1'b0;
      n_again_required++;
      if (hset_hlp !== hset_again_word)
        fail($sformatf(
             "settings crossing delivered %h after the helper reset, not %h again",
             hset_hlp,
             hset_again_word
             ));
    end
    if (hset_hlp_valid) begin
      realtime t;
      bit clean;
      hset_last   = hset_hlp;
      hset_edge_t = hlp_edge_t;
      hset_have   = 1'b1;
      if (!hset_xfer.deliver(longint'(hset_hlp), t, clean))
        fail($sformatf("settings crossing delivered %h, not a sent bundle", hset_hlp));
    end
  endtask

  // system edge
  always @(posedge clk) begin
    sys_edges++;
    sys_edge_t[sys_edges%EdgeLen] = $realtime;
    if (rst_n) begin
      if (hset_sys_valid && hset_sys_ready) begin
        hset_xfer.accept(longint'(hset_sys), $realtime);
        hset_acc_t = $realtime;
        hset_acc_epoch = timing_epoch;
        hset_wait_ready = 1'b1;
      end
    end
    level_pipe[1] <= level_pipe[0];
    level_pipe[0] <= {helper_up, los_toggle_hlp, los_hlp};
    if (!rst_n) sys_out_edges = 0;
    else sys_out_edges++;
  end

  always @(negedge clk) begin
    if (sys_edges > 0) check_system();
  end

  task automatic check_system();
    if (!rst_n) begin
      if (stamp_valid !== '0) fail($sformatf("stamps %b delivered in system reset", stamp_valid));
      if (hset_sys_ready !== 1'b0) fail("settings crossing ready in system reset");
      if ({helper_ready, los_toggle, los} !== '0) fail("levels not 0 in system reset");
      return;
    end
    for (int ch = 0; ch < NumCh; ch++) begin
      if (stamp_valid[ch] && must_again[ch]) begin
        must_again[ch] = 1'b0;
        n_again_required++;
        if (stamp[ch] !== again_word[ch])
          fail($sformatf(
               "ch%0d crossing delivered %05h after the system reset, not %05h again",
               ch,
               stamp[ch].tag,
               again_word[ch].tag
               ));
      end
      if (stamp_valid[ch]) begin
        realtime t;
        bit clean;
        if (!stamp_xfer[ch].deliver(longint'(stamp[ch]), t, clean)) begin
          fail($sformatf(
               "ch%0d crossing delivered %05h flags %b%b%b, not the next accepted stamp",
               ch,
               stamp[ch].tag,
               stamp[ch].gap,
               stamp[ch].glitch,
               stamp[ch].overrun
               ));
        end else if (clean && sys_ps == sys_nominal_ps) begin
          int edges;
          edges = 0;
          for (int i = 0; i < EdgeLen; i++) begin
            if (sys_edges - i <= 0) break;
            if (sys_edge_t[(sys_edges-i)%EdgeLen] <= t) break;
            edges++;
          end
          if (edges < 3 || edges > 4)
            fail($sformatf(
                 "ch%0d stamp delivered at the system edge %0d after its accept", ch, edges));
          else n_stamp_lat[edges]++;
        end
        dst_last[ch]   = stamp[ch];
        dst_edge_t[ch] = sys_edge_t[sys_edges%EdgeLen];
        dst_have[ch]   = 1'b1;
      end else if (dst_have[ch] && stamp[ch] !== dst_last[ch]) begin
        fail($sformatf("ch%0d crossing output changed to %05h with no delivery", ch, stamp[ch].tag
             ));
        dst_last[ch] = stamp[ch];
      end
    end
    if (sys_out_edges >= 2 && {helper_ready, los_toggle, los} !== level_pipe[1])
      fail($sformatf(
           "synchronized levels %b, two edges after %b",
           {
             helper_ready, los_toggle, los
           },
           level_pipe[1]
           ));
    if (sys_out_edges <= 1 && hset_sys_ready !== 1'b0)
      fail($sformatf("settings crossing ready in tick %0d after its reset", sys_out_edges));
    if (hset_wait_ready && hset_sys_ready === 1'b1) begin
      realtime took;
      hset_wait_ready = 1'b0;
      took = sys_edge_t[sys_edges%EdgeLen] + sys_ps - hset_acc_t;
      if (hset_acc_epoch == timing_epoch && sys_ps == sys_nominal_ps) begin
        if (took > hset_took_max) hset_took_max = took;
        if (took > HsetLimitPs * hlp_ps / 5000.0)
          fail($sformatf("settings crossing took %0.0f ps to the next accept", took));
      end
    end
  endtask

  always @(posedge rst_dmtd_n or posedge rst_n) retime();

  always @(negedge rst_dmtd_n) begin
    retime();
    n_hlp_reset++;
    for (int ch = 0; ch < NumCh; ch++) begin
      if (stamp_xfer[ch].queue.size() > 0 || !stamp_hlp_ready[ch]) n_hlp_reset_busy++;
      stamp_xfer[ch].src_reset();
      stamp_wait_ready[ch] = 1'b0;
      must_again[ch] = 1'b0;
    end
    if (hset_xfer.queue.size() > 0) n_hset_reset_busy++;
    hset_xfer.dst_reset();

    // ack raised at the delivering edge cannot have reached the source yet, so
    // the word is delivered again, also when the reset cut its valid cycle
    if (hset_hlp_valid === 1'b1) begin
      hset_must_again = sys_edge_t[sys_edges%EdgeLen] < hlp_edge_t;
      hset_again_word = hset_hlp;
    end else begin
      hset_must_again = hset_have && sys_edge_t[sys_edges%EdgeLen] < hset_edge_t;
      hset_again_word = hset_last;
    end
    hset_have = 1'b0;
  end

  always @(negedge rst_n) begin
    retime();
    n_sys_reset++;
    for (int ch = 0; ch < NumCh; ch++) begin
      if (stamp_xfer[ch].queue.size() > 0 || !stamp_hlp_ready[ch]) n_sys_reset_busy++;
      stamp_xfer[ch].dst_reset();
      if (stamp_valid[ch] === 1'b1) begin
        must_again[ch] = hlp_edge_t < sys_edge_t[sys_edges%EdgeLen];
        again_word[ch] = stamp[ch];
      end else begin
        must_again[ch] = dst_have[ch] && hlp_edge_t < dst_edge_t[ch];
        again_word[ch] = dst_last[ch];
      end
      dst_have[ch] = 1'b0;
    end
    if (hset_xfer.queue.size() > 0) n_hset_reset_busy++;
    hset_xfer.src_reset();
    hset_wait_ready = 1'b0;
    hset_must_again = 1'b0;
  end

  // stand-in for the register block. Its pending bit is set by its reset, by
  // a new setting and by the rise of helper_ready while tagging, and the
  // bundle is held valid until the crossing takes it.
  kfl_dd_hset_t want;
  int want_count;
  int want_seen;
  kfl_dd_hset_t prog;
  bit pending;
  logic ready_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hset_sys_valid <= 1'b0;
      hset_sys <= HsetReset;
      prog <= '{
          run: 1'b0,
          ch_en: 4'((1 << NumCh) - 1),
          nexp: 5'd14,
          glitch: 8'd32,
          los_beats: 3'd4
      };
      pending <= 1'b1;
      ready_seen <= 1'b0;
    end else begin
      kfl_dd_hset_t next_prog;
      bit next_pending;
      next_prog = prog;
      next_pending = pending;
      if (want_seen != want_count) begin
        next_prog = want;
        next_pending = 1'b1;
        want_seen <= want_count;
      end
      ready_seen <= helper_ready;
      if (helper_ready && !ready_seen && next_prog.run) next_pending = 1'b1;
      if (hset_sys_valid && hset_sys_ready) begin
        hset_sys_valid <= 1'b0;
      end else if (!hset_sys_valid && next_pending) begin
        hset_sys_valid <= 1'b1;
        hset_sys <= next_prog;
        next_pending = 1'b0;
      end
      prog <= next_prog;
      pending <= next_pending;
    end
  end

  // test steps
  task automatic send_settings(kfl_dd_hset_t set);
    @(negedge clk);
    want = set;
    want_count++;
  endtask

  task automatic wait_settings(kfl_dd_hset_t set);
    longint limit;
    limit = hk + 2000;
    while (!(hctl_arrived && hset_run === set)) begin
      @(negedge clk_dmtd);
      if (hk > limit) begin
        fail($sformatf("settings %h not in use after 2000 helper cycles", set));
        return;
      end
    end
  endtask

  task automatic wait_stamps(int ch, int count);
    int target;
    target = stamps[ch] + count;
    while (stamps[ch] < target) @(negedge clk_dmtd);
  endtask

  task automatic helper_cycles(int count);
    repeat (count) @(negedge clk_dmtd);
  endtask

  // each reset is held low for at least three periods of the other clock
  task automatic reset_helper(int cycles);
    int low;
    low = cycles;
    while (low * hlp_ps < 3 * sys_ps + sys_ps) low++;
    rst_hlp_n = 1'b0;
    helper_cycles(low);
    rst_hlp_n = 1'b1;
  endtask

  task automatic reset_system(int ticks);
    @(negedge clk);
    reset_system_now(ticks);
  endtask

  task automatic reset_system_now(int ticks);
    int low;
    low = ticks;
    while (low * sys_ps < 3 * hlp_ps + hlp_ps) low++;
    rst_sys_n = 1'b0;
    repeat (low) @(negedge clk);
    rst_sys_n = 1'b1;
  endtask

  // the register block sends TAG_EN 0 after its reset, and tagging is then
  // enabled again
  task automatic restart_after_system_reset(kfl_dd_hset_t set);
    wait_settings(bundle(0, (1 << NumCh) - 1, 14, 32, 4));
    send_settings(set);
    wait_settings(set);
  endtask

  function automatic kfl_dd_hset_t bundle(bit run, int unsigned ch_en, int unsigned nexp,
                                          int unsigned glitch, int unsigned los_beats);
    kfl_dd_hset_t set;
    set.run = run;
    set.ch_en = 4'(ch_en);
    set.nexp = 5'(nexp);
    set.glitch = 8'(glitch);
    set.los_beats = 3'(los_beats);
    return set;
  endfunction

  function automatic void setup_inputs(int unsigned n, real jitter_ps, real ppm);
    for (int ch = 0; ch < NumCh; ch++) begin
      real phase;
      phase = (real'(rng.range(0, n - 1)) + 0.05 + 0.9 * rng.uniform()) / real'(n);
      src[ch].setup(n, InputPs, jitter_ps, phase, ppm + helper_ppm);
      src[ch].stuck = 1'b0;
    end
  endfunction

  // absolute sample index of the jitter-free rising edge of channel ch that
  // follows sample k
  function automatic longint next_edge(int ch, longint k);
    real e;
    e = src[ch].edge_near(real'(k));
    while (e <= real'(k)) e += 1.0 / src[ch].beat;
    return longint'($ceil(e));
  endfunction

  task automatic start(kfl_dd_hset_t set);
    rst_sys_n = 1'b0;
    rst_hlp_n = 1'b0;
    helper_cycles(4);
    rst_hlp_n = 1'b1;
    @(negedge clk);
    rst_sys_n = 1'b1;
    send_settings(set);
    wait_settings(set);
  endtask

  // latency checks skip transfers that span a change of the system clock
  function automatic void retime();
    timing_epoch++;
    for (int ch = 0; ch < NumCh; ch++) stamp_xfer[ch].retime();
    hset_xfer.retime();
  endfunction

  function automatic void require(bit cond, string what);
    if (!cond) fail({"scenario not reached: ", what});
  endfunction

  // tests
  task automatic test_clean(int unsigned nexp, int beats);
    kfl_dd_hset_t set;
    set = bundle(1, (1 << NumCh) - 1, nexp, 32, 4);
    setup_inputs(1 << nexp, 0.0, 0.0);
    exact_on = 1'b1;
    budget   = longint'(beats + 3) * (1 << nexp) * 2 + 4000;
    start(set);
    for (int ch = 0; ch < NumCh; ch++) wait_stamps(ch, beats - stamps[ch]);
    require(n_close >= NumCh * beats, "stamps on every channel");
  endtask

  task automatic test_jitter(int unsigned nexp, int unsigned glitch, real jitter_ps, int beats);
    kfl_dd_hset_t set;
    if (glitch == 0) glitch = rng.range(2, 24);
    $display("GLITCH %0d jitter %0.1f ps", glitch, jitter_ps);
    set = bundle(1, (1 << NumCh) - 1, nexp, glitch, 4);
    setup_inputs(1 << nexp, jitter_ps, 0.0);
    budget = longint'(beats + 8) * (1 << nexp) * 2 + 4000;
    start(set);
    for (int ch = 0; ch < NumCh; ch++) wait_stamps(ch, beats - stamps[ch]);
  endtask

  // stray ones in the low half open windows that are abandoned, or that run
  // into the next edge, with both boundaries of the N/4 limit
  task automatic test_abandon(int beats);
    kfl_dd_hset_t set;
    int unsigned  n;
    int unsigned  g;
    n   = 1024;
    g   = 8;
    set = bundle(1, (1 << NumCh) - 1, 10, g, 4);
    setup_inputs(n, 0.0, 0.0);
    budget = longint'(beats + 4) * n * 2 + 4000;
    start(set);
    wait_stamps(0, 1);
    for (int i = 0; i < beats; i++) begin
      for (int ch = 0; ch < NumCh; ch++) begin
        longint e;
        longint fall;
        e = next_edge(ch, hk + 8);
        fall = e + n / 2;
        case ((i + ch) % 6)
          0: stray[ch].push_back(fall + g + 5);
          1: begin
            stray[ch].push_back(fall + g + 5);
            stray[ch].push_back(fall + n / 4 + 2 * g + 8);
          end
          2: stray[ch].push_back(e + n - n / 8);
          3: stray[ch].push_back(e + n + g - n / 4);
          4: stray[ch].push_back(e + n + g - n / 4 - 1);
          default: ;
        endcase
      end
      helper_cycles(n);
    end
    require(n_abandon > 0 && n_glitch > 0, "abandoned windows and the glitch flag");
    require(n_gap_abandon > 0, "gap flag after an abandoned window");
    require(n_boundary_close > 0 && n_boundary_abandon > 0, "both sides of the N/4 limit");
  endtask

  // channel 1 stops low and channel 2 high for several LOS times, channel 0
  // misses one beat
  task automatic test_los(int unsigned los_beats, int unsigned loss_beats);
    kfl_dd_hset_t set;
    int unsigned n;
    int unsigned limit;
    int expiries;
    int period;
    longint last_k;
    n = 1024;
    if (los_beats == 0) los_beats = rng.range(2, 7);
    $display("LOS_BEATS %0d", los_beats);
    set   = bundle(1, (1 << NumCh) - 1, 10, 16, los_beats);
    limit = los_of(set);
    setup_inputs(n, 0.0, 0.0);
    budget = longint'(loss_beats + 20) * n * 2 + 4000;
    start(set);
    for (int ch = 0; ch < NumCh; ch++) wait_stamps(ch, 2);

    // one missed beat on channel 0, released in the low half of the beat after
    wait_stamps(0, 1);
    last_k   = last_stamp_k[0];
    expiries = n_expiry;
    period   = int'(1.0 / src[0].beat);
    helper_cycles(period / 4);
    src[0].stuck = 1'b1;
    src[0].stuck_level = 1'b0;
    helper_cycles(3 * period / 2);
    src[0].stuck = 1'b0;
    wait_stamps(0, 1);
    if (last_stamp_k[0] - last_k < 2 * period - 2 || last_stamp_k[0] - last_k > 2 * period + 2)
      fail($sformatf(
           "ch0 stamp %0d cycles after the last one, not two beats", last_stamp_k[0] - last_k));
    if (2 * period > limit + 2 && n_expiry == expiries)
      fail("no LOS on channel 0 after a missed beat longer than the LOS time");
    if (2 * period + 2 < limit && n_expiry != expiries)
      fail("LOS on channel 0 after one missed beat within the LOS time");

    // channels 1 and 2 stop
    expiries = n_expiry;
    wait_stamps(1, 1);
    src[1].stuck = 1'b1;
    src[1].stuck_level = 1'b0;
    src[2].stuck = 1'b1;
    src[2].stuck_level = 1'b1;
    helper_cycles(limit + n);
    for (int ch = 1; ch < NumCh; ch++) begin
      if (los_rise_edge[ch] == 0)
        fail($sformatf("ch%0d no LOS %0d cycles after its last stamp", ch, limit));
      else if (los_rise_edge[ch] - last_stamp_edge[ch] != limit)
        fail($sformatf(
             "ch%0d LOS %0d cycles after its last stamp, not %0d",
             ch,
             los_rise_edge[ch] - last_stamp_edge[ch],
             limit
             ));
    end
    helper_cycles(loss_beats * n);
    src[1].stuck = 1'b0;
    src[2].stuck = 1'b0;
    for (int ch = 1; ch < NumCh; ch++) wait_stamps(ch, 2);
    require(n_expiry - expiries >= 4, "repeated LOS expiries");
    require(n_los_end >= 2, "LOS cleared by a stamp");
    require(n_gap_los >= 2, "gap flag after LOS");
  endtask

  // the system clock slows so much that a handshake spans several beats
  task automatic test_overrun_slow(int beats);
    kfl_dd_hset_t set;
    int unsigned  n;
    n   = 1024;
    set = bundle(1, (1 << NumCh) - 1, 10, 16, 4);
    setup_inputs(n, 0.0, 0.0);
    budget = longint'(beats * 2 + 20) * n + 4000;
    start(set);
    for (int ch = 0; ch < NumCh; ch++) wait_stamps(ch, 2);
    retime();
    sys_ps = 300 * hlp_ps;
    wait_stamps(0, beats);
    sys_ps = sys_nominal_ps;
    retime();
    helper_cycles(2 * n);
    for (int ch = 0; ch < NumCh; ch++) wait_stamps(ch, 3);
    require(n_drop >= beats / 2 && n_overrun > 0, "dropped stamps and the overrun flag");
    require(n_gap_drop > 0, "gap flag after a dropped stamp");
  endtask

  // a long system reset holds one stamp in each crossing and drops the rest
  task automatic test_overrun_reset(int beats);
    kfl_dd_hset_t set;
    int accepted[NumCh];
    int unsigned n;
    n   = 1024;
    set = bundle(1, (1 << NumCh) - 1, 10, 16, 4);
    setup_inputs(n, 0.0, 0.0);
    budget = longint'(beats + 30) * n + 4000;
    start(set);
    for (int ch = 0; ch < NumCh; ch++) wait_stamps(ch, 2);
    helper_cycles(n / 2);
    for (int ch = 0; ch < NumCh; ch++) accepted[ch] = stamp_xfer[ch].accepted;
    reset_system(beats * n * hlp_ps / sys_ps);
    for (int ch = 0; ch < NumCh; ch++) begin
      if (stamp_xfer[ch].accepted - accepted[ch] != 1)
        fail($sformatf(
             "ch%0d crossing took %0d stamps in the system reset, not 1",
             ch,
             stamp_xfer[ch].accepted - accepted[ch]
             ));
    end
    repeat (12) @(negedge clk);
    for (int ch = 0; ch < NumCh; ch++) begin
      if (stamp_xfer[ch].queue.size() != 0)
        fail($sformatf("ch%0d held stamp not delivered after the system reset", ch));
    end
    wait_settings(bundle(0, (1 << NumCh) - 1, 14, 32, 4));
    helper_cycles(n);
    send_settings(set);
    wait_settings(set);
    for (int ch = 0; ch < NumCh; ch++) wait_stamps(ch, 3);
    require(n_gap_drop >= NumCh, "gap flag after a dropped stamp");
    require(n_drop >= NumCh && n_overrun >= NumCh, "stamps dropped in the system reset");
  endtask

  // resets of one side, each a chosen number of cycles after a stamp of
  // channel 0 was accepted, so that every phase of the handshake is cut
  task automatic test_reset_sys(int rounds);
    kfl_dd_hset_t set;
    int unsigned  n;
    n   = 1024;
    set = bundle(1, (1 << NumCh) - 1, 10, 12, 4);
    setup_inputs(n, 0.0, 0.0);
    budget = longint'(rounds) * n * 8 + 20000;
    start(set);
    for (int ch = 0; ch < NumCh; ch++) wait_stamps(ch, 2);
    for (int r = 0; r < rounds; r++) begin
      wait_stamps(0, 1);
      if (r % 13 == 12) begin
        @(posedge stamp_valid[0]);
        #1;
      end else begin
        @(posedge clk_dmtd);
        repeat (r % 13) @(negedge clk);
      end
      reset_system_now(3 + r % 5);
      restart_after_system_reset(set);
      for (int ch = 0; ch < NumCh; ch++) wait_stamps(ch, 1);
    end
    require(n_sys_reset_busy > 0, "system reset with a stamp in flight");
    require(n_again_required > 0, "system reset before the source saw ack");
  endtask

  task automatic test_reset_hlp(int rounds);
    kfl_dd_hset_t set;
    int unsigned  n;
    n   = 1 << 11;
    set = bundle(1, (1 << NumCh) - 1, 11, 6, 3);
    setup_inputs(n, 0.0, 0.0);
    budget = longint'(rounds) * n * 6 + 20000;
    start(set);
    for (int ch = 0; ch < NumCh; ch++) wait_stamps(ch, 2);
    for (int r = 0; r < rounds; r++) begin
      int earlier;
      wait_stamps(0, 1);
      helper_cycles(r % 12);
      reset_helper(1 + r % 4);
      earlier = stamps[0] + stamps[1] + stamps[2];
      wait_settings(set);
      if (stamps[0] + stamps[1] + stamps[2] != earlier)
        fail("stamp while the settings were still on their way");
      for (int ch = 0; ch < NumCh; ch++) wait_stamps(ch, 1);
    end
    require(n_hlp_reset_busy > 0, "helper reset with a stamp in flight");
    require(n_gap_reset >= NumCh * rounds, "gap flag after each helper reset");
  endtask

  // resets of either side while a bundle is in flight
  task automatic test_reset_hset(int rounds);
    kfl_dd_hset_t set;
    kfl_dd_hset_t other;
    int unsigned  n;
    n = 1024;
    set = bundle(1, 3'b101, 10, 9, 5);
    other = bundle(1, 3'b011, 10, 9, 5);
    setup_inputs(n, 0.0, 0.0);
    budget = longint'(rounds) * n * 4 + 20000;
    start(set);
    for (int r = 0; r < rounds; r++) begin
      kfl_dd_hset_t now;
      now = (r % 2 != 0) ? other : set;
      send_settings(now);
      if (r % 4 == 3) begin
        @(posedge hset_hlp_valid);
        #1;
      end else begin
        repeat (r % 12) @(negedge clk);
      end
      if (r % 3 == 2) begin
        reset_system(3);
        restart_after_system_reset(now);
      end else begin
        reset_helper(1 + r % 3);
      end
      wait_settings(now);
      helper_cycles(n);
    end
    require(n_hset_reset_busy > 0, "reset with a bundle in flight");
    require(n_again_required > 0, "helper reset before the source saw ack");
  endtask

  // channel enables and TAG_EN change while other channels run
  task automatic test_enable(int rounds);
    int unsigned  n;
    kfl_dd_hset_t set;
    n = 1024;
    setup_inputs(n, 0.0, 0.0);
    budget = longint'(rounds) * n * 2 + 20000;
    set = bundle(1, (1 << NumCh) - 1, 10, 200, 3);
    start(set);
    for (int r = 0; r < rounds; r++) begin
      set.ch_en = 4'(rng.range(0, (1 << NumCh) - 1));
      set.run   = (rng.range(0, 5) != 0);
      send_settings(set);
      helper_cycles(rng.range(n / 8, 2 * n));
    end
    require(n_idle_cut > 0, "window cut by run falling");
    require(n_gap_idle > 0, "gap flag after run low");
  endtask

  // settings outside their ranges are taken at the nearest limit
  task automatic test_limits(bit high, int beats);
    kfl_dd_hset_t set;
    int unsigned  n;
    set = high ? bundle(1, (1 << NumCh) - 1, 31, 255, 7) : bundle(1, (1 << NumCh) - 1, 3, 1, 1);
    n   = n_of(set);
    setup_inputs(n, 0.0, 0.0);
    exact_on = 1'b1;
    budget   = longint'(beats + 4) * n * 3 + 4000;
    start(set);
    for (int ch = 0; ch < NumCh; ch++) wait_stamps(ch, beats);
    exact_on = 1'b0;
    src[1].stuck = 1'b1;
    helper_cycles(los_of(set) + n);
    require(model[1].los, "LOS at the limited LOS time");
    src[1].stuck = 1'b0;
    wait_stamps(1, 1);
  endtask

  task automatic test_bias(real jitter_ps, int unsigned glitch, int beats);
    kfl_dd_hset_t set;
    int unsigned  n;
    n   = 1 << 14;
    set = bundle(1, (1 << NumCh) - 1, 14, glitch, 4);
    setup_inputs(n, jitter_ps, 0.0);
    budget   = longint'(beats + 3) * n + 4000;
    bias_on  = 1'b1;
    exact_on = (jitter_ps == 0.0);
    for (int ch = 0; ch < NumCh; ch++) bias_skip[ch] = 1;
    start(set);
    for (int ch = 0; ch < NumCh; ch++) while (bias_n[ch] < beats) @(negedge clk_dmtd);
    for (int ch = 0; ch < NumCh; ch++) begin
      real mean;
      real rms;
      mean = bias_sum[ch] / real'(bias_n[ch]);
      rms  = $sqrt(bias_sq[ch] / real'(bias_n[ch]));
      $display("METRIC dd_deglitch_bias jitter_ps=%0.0f ch=%0d beats=%0d mean_err=%0.3f %s",
               jitter_ps, ch, bias_n[ch], mean, $sformatf("rms_err=%0.3f mean_from_edge=%0.3f",
                                                          rms, mean + 0.5));
      if (mean > 0.5 || mean < -0.5)
        fail($sformatf("ch%0d mean stamp error %0.3f tag units, over 0.5", ch, mean));
    end
    require(n_abandon == 0, "no abandoned window at this GLITCH");
  endtask

  // mixed traffic for the random initial state
  task automatic test_mixed();
    int unsigned  n;
    kfl_dd_hset_t set;
    n   = 1024;
    set = bundle(1, (1 << NumCh) - 1, 10, 10, 3);
    setup_inputs(n, 15.0, 0.0);
    budget = 60 * n;
    start(set);
    for (int ch = 0; ch < NumCh; ch++) wait_stamps(ch, 3);
    reset_system(4);
    restart_after_system_reset(set);
    for (int ch = 0; ch < NumCh; ch++) wait_stamps(ch, 2);
    reset_helper(2);
    wait_settings(set);
    for (int ch = 0; ch < NumCh; ch++) wait_stamps(ch, 3);
  endtask

  task automatic finish_checks();
    helper_cycles(40);
    for (int ch = 0; ch < NumCh; ch++) begin
      if (stamp_xfer[ch].missing() != 0)
        fail($sformatf("ch%0d %0d accepted stamps never delivered", ch, stamp_xfer[ch].missing()));
    end
    for (int ch = 0; ch < NumCh; ch++)
      if (must_again[ch])
        fail($sformatf("ch%0d word cut by the system reset never delivered again", ch));
    if (hset_must_again) fail("bundle cut by the helper reset never delivered again");
    if (hset_xfer.missing() != 0)
      fail($sformatf("%0d sent bundles never delivered", hset_xfer.missing()));
    $display("cover stamps %0d opened %0d abandoned %0d taken %0d dropped %0d", n_close, n_open,
             n_abandon, n_take, n_drop);
    $display("cover flags gap %0d glitch %0d overrun %0d, N/4 close %0d abandon %0d", n_gap,
             n_glitch, n_overrun, n_boundary_close, n_boundary_abandon);
    $display("cover gap after reset %0d run low %0d LOS %0d drop %0d abandon %0d", n_gap_reset,
             n_gap_idle, n_gap_los, n_gap_drop, n_gap_abandon);
    $display("cover los expiries %0d ended %0d idle edges %0d windows cut %0d", n_expiry,
             n_los_end, n_idle, n_idle_cut);
    $display("cover resets helper %0d (%0d busy) system %0d (%0d busy) bundle busy %0d",
             n_hlp_reset, n_hlp_reset_busy, n_sys_reset, n_sys_reset_busy, n_hset_reset_busy);
    $display("cover deliveries required again after a destination reset %0d", n_again_required);
    $display("cover longest transfer stamp %0d helper cycles, settings %0.0f ps", stamp_took_max,
             hset_took_max);
    $display("cover stamp latency 3 edges %0d 4 edges %0d", n_stamp_lat[3], n_stamp_lat[4]);
    for (int ch = 0; ch < NumCh; ch++)
      $display(
          "cover ch%0d crossing accepted %0d delivered %0d lost %0d again %0d",
          ch,
          stamp_xfer[ch].accepted,
          stamp_xfer[ch].delivered,
          stamp_xfer[ch].lost,
          stamp_xfer[ch].again
      );
    $display("cover bundles accepted %0d delivered %0d lost %0d again %0d", hset_xfer.accepted,
             hset_xfer.delivered, hset_xfer.lost, hset_xfer.again);
  endtask

  initial begin
    int unsigned nexp;
    int unsigned glitch;
    int unsigned los_beats;
    int beats;
    int seed;
    real jitter_ps;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "clean";
    if (!$value$plusargs("NEXP=%d", nexp)) nexp = 10;
    if (!$value$plusargs("GLITCH=%d", glitch)) glitch = 0;
    if (!$value$plusargs("LOS_BEATS=%d", los_beats)) los_beats = 0;
    if (!$value$plusargs("BEATS=%d", beats)) beats = 20;
    if (!$value$plusargs("JITTER_PS=%f", jitter_ps)) jitter_ps = 0.0;
    if (!$value$plusargs("PPM=%f", helper_ppm)) helper_ppm = 0.0;
    if (!$value$plusargs("HLP_PS=%d", hlp_ps)) hlp_ps = 8000;
    if (!$value$plusargs("SYS_PS=%d", sys_ps)) sys_ps = 2353;
    if (!$value$plusargs("SEED=%d", seed)) seed = $urandom();
    sys_nominal_ps = sys_ps;
    $display("seed %0d", seed);

    rng = new(seed);
    for (int ch = 0; ch < NumCh; ch++) begin
      src[ch] = new(longint'(seed) * 8 + ch + 1);
      model[ch] = new();
      stamp_xfer[ch] = new($sformatf("stamp%0d", ch));
    end
    hset_xfer = new("settings");
    budget = 1000000;

    // both resets fall after time 0, so that a random initial state is reset
    rst_sys_n = 1'b1;
    rst_hlp_n = 1'b1;
    #1;
    rst_sys_n = 1'b0;
    rst_hlp_n = 1'b0;

    case (test_name)
      "clean": test_clean(nexp, beats);
      "jitter": test_jitter(nexp, glitch, jitter_ps, beats);
      "abandon": test_abandon(beats);
      "los": test_los(los_beats, beats);
      "overrun_slow": test_overrun_slow(beats);
      "overrun_reset": test_overrun_reset(beats);
      "reset_sys": test_reset_sys(beats);
      "reset_hlp": test_reset_hlp(beats);
      "reset_hset": test_reset_hset(beats);
      "enable": test_enable(beats);
      "limits_low": test_limits(1'b0, beats);
      "limits_high": test_limits(1'b1, beats);
      "bias": test_bias(jitter_ps, glitch, beats);
      "mixed": test_mixed();
      default: fail({"unknown test ", test_name});
    endcase
    finish_checks();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
