module kfl_syn
  import kfl_pkg::*;
#(
    parameter kfl_cfg_t CFG = KflCfgDefault,
    parameter type evt_t = kfl_seq_evt_t,
    parameter type req_t = kfl_alu_req_t,
    parameter type rsp_t = kfl_alu_rsp_t,
    parameter type rreq_t = kfl_rbus_req_t,
    parameter type rrsp_t = kfl_rbus_rsp_t
) (
    input  logic                      clk_i,
    // the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // only the cycle_start, load, step and phase events are needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  evt_t                      evt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kfl_mode_e                 mode_i,
    output logic                      req_valid_o,
    input  logic                      req_ready_i,
    output req_t                      req_o,
    input  rsp_t                      rsp_i,
    // the read addresses and the other write flags belong to other owners
    /* verilator lint_off UNUSEDSIGNAL */
    input  rreq_t                     rbus_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output rrsp_t                     rbus_o,
    output logic      [CFG.WordW-1:0] syn_int_word_o,
    output logic                      syn_int_load_o,
    output logic      [CFG.WordW-1:0] syn_out_word_o,
    output logic                      syn_out_load_o,
    output logic                      discard_o,
    output logic                      seq_fault_o,
    output logic                      word_sat_o
);

  typedef enum logic [1:0] {
    WORD_IDLE,
    WORD_WAIT,
    WORD_RUN
  } word_state_e;

  word_state_e word_q;
  word_state_e word_d;
  logic issue;
  logic finish;
  logic neg_now;
  logic neg_q;
  logic stale_q;
  logic stale_d;
  logic done_seen_q;
  logic on_time;
  logic late;
  logic [CFG.WordW-1:0] int_next_q;
  logic [CFG.WordW-1:0] out_next_q;
  logic load_q;
  logic fault_q;
  logic base_sat_q;
  logic sat_q;

  // word request
  // A new WORD is raised only once the previous one has finished, so at most
  // one is outstanding and its done is never confused with a later one.
  assign finish = word_q == WORD_RUN && rsp_i.done;
  assign issue = evt_i.cycle_start && (word_q == WORD_IDLE || finish);
  assign req_valid_o = issue || word_q == WORD_WAIT;
  assign neg_now = (evt_i.step == 2'd1 || evt_i.step == 2'd2) && mode_i != MODE_SWEEP;

  always_comb begin
    req_o                = '0;
    req_o.routine        = R_WORD;
    req_o.flags[FlagNeg] = issue ? neg_now : neg_q;
  end

  always_comb begin
    word_d = word_q;
    if (req_valid_o) begin
      word_d = req_ready_i ? WORD_RUN : WORD_WAIT;
    end else if (finish) begin
      word_d = WORD_IDLE;
    end
  end

  // lateness at the load event
  // A WORD still outstanding at a late load is marked stale, and its done is
  // ignored so that it can never load the ports in a later cycle.
  assign on_time = evt_i.load && done_seen_q;
  assign late = evt_i.load && !done_seen_q;

  always_comb begin
    stale_d = stale_q;
    if (late && word_d != WORD_IDLE) begin
      stale_d = 1'b1;
    end else if (finish) begin
      stale_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q      <= WORD_IDLE;
      neg_q       <= 1'b0;
      stale_q     <= 1'b0;
      done_seen_q <= 1'b0;
    end else begin
      word_q  <= word_d;
      stale_q <= stale_d;
      if (issue) begin
        neg_q <= neg_now;
      end
      if (evt_i.load) begin
        done_seen_q <= 1'b0;
      end else if (finish && !stale_q) begin
        done_seen_q <= 1'b1;
      end
    end
  end

  // next words from the register bus
  // WORD clamps nominal + y into T0 before it adds x, and the alu flags only the
  // write in hand, so the T0 flag is kept for the saturation bit of INT_NEXT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_next_q <= '0;
      out_next_q <= '0;
      base_sat_q <= 1'b0;
      sat_q      <= 1'b0;
    end else if (rbus_i.wr_valid) begin
      if (rbus_i.wr_addr == OP_T0 && word_q == WORD_RUN) begin
        base_sat_q <= rbus_i.wr_flags.sat;
      end
      if (rbus_i.wr_addr == OP_INT_NEXT) begin
        int_next_q <= rbus_i.wr_data[CFG.WordW-1:0];
        sat_q      <= rbus_i.wr_flags.sat || base_sat_q;
      end
      if (rbus_i.wr_addr == OP_OUT_NEXT) begin
        out_next_q <= rbus_i.wr_data[CFG.WordW-1:0];
      end
    end
  end

  // port load
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syn_int_word_o <= '0;
      syn_out_word_o <= '0;
      load_q         <= 1'b0;
      fault_q        <= 1'b0;
    end else begin
      load_q  <= on_time;
      fault_q <= late;
      if (on_time) begin
        syn_int_word_o <= int_next_q;
        syn_out_word_o <= out_next_q;
      end
    end
  end

  assign syn_int_load_o = load_q;
  assign syn_out_load_o = load_q;
  assign discard_o = fault_q;
  assign seq_fault_o = fault_q;
  assign word_sat_o = sat_q;

  // no read operands here
  assign rbus_o = '0;

`ifndef SYNTHESIS
  // request of the previous tick
  req_t req_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_prev_q <= '0;
    end else begin
      req_prev_q <= req_o;
    end
  end

  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_o && !req_ready_i |=> req_valid_o && req_o == req_prev_q);

  a_load_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) syn_int_load_o |=> !syn_int_load_o);

  a_load_in_guard :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    syn_int_load_o |-> evt_i.phase == PH_GUARD);

  a_load_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) syn_int_load_o == syn_out_load_o);

  a_fault_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_fault_o |=> !seq_fault_o);

  a_word_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_i.load |-> done_seen_q);

  // the T0 flag belongs to the same WORD only while WORD holds the alu
  a_int_next_in_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rbus_i.wr_valid && rbus_i.wr_addr == OP_INT_NEXT |-> word_q == WORD_RUN);
`endif

endmodule
