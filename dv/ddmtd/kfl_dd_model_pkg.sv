`timescale 1ps / 1ps

package kfl_dd_model_pkg;

  localparam int TagBits = 20;
  localparam longint TagMod = 64'd1 << TagBits;

  function automatic longint wrap_mod(longint value, longint n);
    longint r;
    r = value % n;
    if (r < 0) r += n;
    if (r >= n / 2) r -= n;
    return r;
  endfunction

  function automatic longint mod_pos(longint value, longint n);
    longint r;
    r = value % n;
    if (r < 0) r += n;
    return r;
  endfunction

  function automatic longint sat_signed(longint value, int bits);
    longint high;
    longint low;
    high = (64'sd1 <<< (bits - 1)) - 1;
    low = -(64'sd1 <<< (bits - 1));
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic real abs_real(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic longint abs64(longint value);
    return (value < 0) ? -value : value;
  endfunction

  // one beat-edge stamp in helper cycles of the testbench count
  typedef struct {
    int channel;
    longint cycle;
    longint closed;
    bit gap;
  } kfl_dd_stamp_s;

  // deglitcher and loss-of-signal timer of one channel, fed with the levels
  // that the testbench drove at each helper edge
  class kfl_dd_tagger;
    int glitch;
    longint n;
    int los_beats;
    int zeros_run;
    bit open;
    longint first;
    longint zeros_seen;
    int ones_run;
    longint last_stamp;
    longint last_stamp_tag;
    bit lost;
    bit gap_next;
    int abandoned;
    bit have_stamp;

    function new();
      glitch = 4;
      n = 1024;
      los_beats = 4;
      reset();
    endfunction

    function void reset();
      zeros_run = 0;
      open = 1'b0;
      first = 0;
      zeros_seen = 0;
      ones_run = 0;
      lost = 1'b0;
      gap_next = 1'b0;
      abandoned = 0;
      have_stamp = 1'b0;
      last_stamp = 0;
      last_stamp_tag = 0;
    endfunction

    // returns 1 when this sample closes a window
    function bit sample(longint cycle, bit level, output longint stamp);
      bit closed;
      closed = 1'b0;
      stamp = 0;
      if (!open) begin
        if (level) begin
          if (zeros_run >= glitch) begin
            open = 1'b1;
            first = cycle;
            zeros_seen = 0;
            ones_run = 1;
          end
          zeros_run = 0;
        end else if (zeros_run < 255) begin
          zeros_run++;
        end
      end else if (level) begin
        ones_run++;
      end else begin
        zeros_seen++;
        ones_run = 0;
      end

      if (open && ones_run >= glitch) begin
        open = 1'b0;
        stamp = first + zeros_seen;
        closed = 1'b1;
        last_stamp = cycle;
        last_stamp_tag = stamp;
        have_stamp = 1'b1;
        lost = 1'b0;
        zeros_run = 0;
      end else if (open && cycle - first >= n / 4 - 1) begin
        open = 1'b0;
        abandoned++;
        gap_next = 1'b1;
        zeros_run = 0;
      end
      return closed;
    endfunction
  endclass

  // aux block average, unwrapped against the first sample of each block
  class kfl_dd_aux_avg;
    longint n;
    int exponent;
    longint count;
    longint first;
    longint sum;
    longint last_sum_mod;

    function new();
      n = 1024;
      exponent = 0;
      clear();
    endfunction

    function void clear();
      count = 0;
      first = 0;
      sum = 0;
    endfunction

    // returns 1 with the block mean in tag units when a block completes
    function bit add(longint x, output real mean);
      longint unwrapped;
      mean = 0.0;
      if (count == 0) begin
        first = x;
        unwrapped = x;
      end else begin
        unwrapped = first + wrap_mod(x - first, n);
      end
      sum += unwrapped;
      count++;
      if (count == (64'd1 << exponent)) begin
        mean = real'(sum) / real'(count);
        last_sum_mod = wrap_mod(sum, n << exponent);
        clear();
        return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  // system-domain view: pairing, phase and frequency errors, AUX blocks
  class kfl_dd_pd_model;
    int num_ch;
    int nexp;
    longint n;
    longint offset;
    longint sp_h;
    longint sp_m;
    int aux_ch;
    kfl_dd_aux_avg aux;

    bit have_prev[4];
    bit prev_only_next[4];
    longint prev_cycle[4];
    bit ref_valid;
    longint ref_cycle;
    longint ref_period;

    bit h_valid;
    longint e_h;
    longint f_h;
    bit m_valid;
    longint raw_m;
    longint e_m;
    longint f_m;
    bit aux_valid;
    longint aux_x;
    bit aux_done;
    real aux_mean;
    longint aux_sum_mod;
    longint aux_count;
    int updates_h;
    int updates_m;
    int aux_samples;

    function new(int channels);
      num_ch = channels;
      nexp = 14;
      n = 64'd1 << nexp;
      offset = 0;
      sp_h = 0;
      sp_m = 0;
      aux_ch = 2;
      aux = new();
      aux_sum_mod = 0;
      aux_count = 0;
      restart();
    endfunction

    function void set_nexp(int value);
      nexp = value;
      n = 64'd1 << value;
      aux.n = n;
    endfunction

    // every channel starts again with a previous-only stamp
    function void restart();
      for (int ch = 0; ch < 4; ch++) begin
        have_prev[ch] = 1'b0;
        prev_only_next[ch] = 1'b1;
        prev_cycle[ch] = 0;
      end
      ref_valid = 1'b0;
      ref_cycle = 0;
      ref_period = 0;
      aux.clear();
      updates_h = 0;
      updates_m = 0;
    endfunction

    // a new AUX_EXP or AUX_CH restarts the block
    function void set_aux(int ch, int exponent);
      if (ch != aux_ch || exponent != aux.exponent) aux.clear();
      aux_ch = ch;
      aux.exponent = exponent;
    endfunction

    function void los_rose(int ch);
      prev_only_next[ch] = 1'b1;
      if (ch == 0) begin
        ref_valid = 1'b0;
        aux.clear();
      end
      if (ch == aux_ch) aux.clear();
    endfunction

    function void stamp(int ch, longint cycle, bit gap);
      bit prev_only;
      longint period;
      prev_only = prev_only_next[ch] || gap || !have_prev[ch];
      period = mod_pos(cycle - prev_cycle[ch], TagMod);
      h_valid = 1'b0;
      m_valid = 1'b0;
      aux_valid = 1'b0;
      aux_done = 1'b0;
      if (ch == 0) begin
        if (prev_only) begin
          ref_valid = 1'b0;
        end else begin
          e_h = wrap_mod(cycle + offset - sp_h, n);
          f_h = period - n;
          h_valid = 1'b1;
          ref_valid = 1'b1;
          ref_period = period;
          updates_h++;
        end
        ref_cycle = cycle;
      end else if (!prev_only && ref_valid) begin
        if (ch == 1) begin
          e_m = wrap_mod(cycle - ref_cycle - sp_m, n);
          raw_m = wrap_mod(cycle - ref_cycle, n);
          f_m = period - ref_period;
          m_valid = 1'b1;
          updates_m++;
        end else if (ch == aux_ch) begin
          aux_x = wrap_mod(cycle - ref_cycle, n);
          aux_valid = 1'b1;
          aux_samples++;
          aux_done = aux.add(aux_x, aux_mean);
          if (aux_done) begin
            aux_sum_mod = aux.last_sum_mod;
            aux_count = longint'(1) << aux.exponent;
          end
        end
      end
      have_prev[ch] = 1'b1;
      prev_only_next[ch] = 1'b0;
      prev_cycle[ch] = cycle;
    endfunction
  endclass

endpackage
