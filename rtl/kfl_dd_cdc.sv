module kfl_dd_cdc #(
    parameter type data_t = logic
) (
    input  logic  src_clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample both resets in their disable clauses
    input  logic  src_rst_ni,
    input  logic  src_valid_i,
    output logic  src_ready_o,
    input  data_t src_data_i,
    input  logic  dst_clk_i,
    input  logic  dst_rst_ni,
    // verilator lint_on SYNCASYNCNET
    output logic  dst_valid_o,
    output data_t dst_data_o
);

  logic  src_req_q;
  data_t src_data_q;
  logic  src_ack;
  logic  src_accept;

  logic  dst_req;
  logic  dst_ack_q;
  logic  dst_valid_q;
  data_t dst_data_q;
  logic  dst_capture;

  // source side
  // The ack synchronizer leaves reset at 1, so after a source reset no new request starts
  // until the destination has dropped the ack of a transfer that the reset cut short.
  kfl_sync #(
      .ResetValue(1'b1)
  ) u_sync_ack (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_ack_q),
      .q_o   (src_ack)
  );

  assign src_ready_o = !src_req_q && !src_ack;
  assign src_accept  = src_valid_i && src_ready_o;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_req_q <= 1'b0;
    end else if (src_accept) begin
      src_req_q <= 1'b1;
    end else if (src_ack) begin
      src_req_q <= 1'b0;
    end
  end

  // The held word has no reset, so a source reset cannot change it while the destination
  // may still capture a request that the reset cut short.
  always_ff @(posedge src_clk_i) begin
    if (src_accept) begin
      src_data_q <= src_data_i;
    end
  end

  // destination side
  kfl_sync u_sync_req (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_req_q),
      .q_o   (dst_req)
  );

  assign dst_capture = dst_req && !dst_ack_q;

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_ack_q   <= 1'b0;
      dst_valid_q <= 1'b0;
      dst_data_q  <= '0;
    end else begin
      dst_ack_q   <= dst_req;
      dst_valid_q <= dst_capture;
      if (dst_capture) begin
        dst_data_q <= src_data_q;
      end
    end
  end

  assign dst_valid_o = dst_valid_q;
  assign dst_data_o  = dst_data_q;

`ifndef SYNTHESIS
  // verilog_format: off
  // source handshake
  a_ready_idle :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
    src_ready_o |-> !src_req_q && !src_ack);

  a_req_rise_on_accept :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
    $rose(src_req_q) |-> $past(src_accept));

  a_req_fall_on_ack :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
    $fell(src_req_q) |-> $past(src_ack));

  a_data_held :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
    src_req_q || src_ack |=> $stable(src_data_q));

  // destination handshake
  a_ack_follows_req :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni) dst_ack_q == $past(dst_req));

  a_valid_pulse :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni) dst_valid_o |=> !dst_valid_o);

  a_one_valid_per_req :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    dst_valid_o == (dst_ack_q && !$past(dst_ack_q)));

  a_data_until_capture :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    !dst_valid_o |-> $stable(dst_data_o));

  // held word stable over the two destination cycles before the capture
  a_capture_stable :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    dst_capture |-> src_data_q == $past(src_data_q) && src_data_q == $past(src_data_q, 2));

  // a new transfer starts only from an idle destination
  a_accept_dst_idle :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
    src_accept |-> !dst_req && !dst_ack_q);

  // progress of each side, counted in its own edges
  // The reset is also sampled in each sequence, because disable iff reads it unsampled and
  // lets an attempt start at the edge that releases it. The synchronizers' simulation model of
  // metastability can add one edge to each bound.
`ifdef KFL_SYNC_JITTER
  localparam int unsigned SettleEdges = 1;
`else
  localparam int unsigned SettleEdges = 0;
`endif

  a_request_served :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni || !src_rst_ni)
    (dst_rst_ni && src_req_q && !dst_ack_q) [* 3 + SettleEdges] |=> dst_valid_o);

  a_ack_released :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    (dst_rst_ni && !src_req_q) [* 3 + SettleEdges] |=> !dst_req && !dst_ack_q);

  a_ack_high_seen :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
    (src_rst_ni && dst_ack_q) [* 2 + SettleEdges] |=> src_ack);

  a_ack_low_seen :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
    (src_rst_ni && !dst_ack_q) [* 2 + SettleEdges] |=> !src_ack);

  a_req_released :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni) src_ack |=> !src_req_q);

  // transfer numbers for the order check
  // A capture takes the word after the one captured before it. After a destination reset the
  // last word may be taken again, and the capture that follows a request cut by a source
  // reset is not checked, because the cut word may be lost. The numbers start at 0 in
  // simulation and, like the held word, survive a reset.
  // verilator lint_off PROCASSINIT
  logic [1:0] sva_sent_q = '0;
  logic       sva_open_q = 1'b0;
  logic       sva_cut_q = 1'b0;
  logic       sva_after_cut_q = 1'b0;
  logic [1:0] sva_got_q = '0;
  logic       sva_got_any_q = 1'b0;
  logic       sva_dst_reset_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      sva_cut_q <= sva_cut_q || sva_open_q;
    end else begin
      sva_open_q <= src_accept || (sva_open_q && !(src_req_q && src_ack));
      if (src_accept) begin
        sva_sent_q      <= sva_sent_q + 1'b1;
        sva_after_cut_q <= sva_cut_q;
        sva_cut_q       <= 1'b0;
      end
    end
  end

  always @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      sva_dst_reset_q <= 1'b1;
    end else if (dst_capture) begin
      sva_got_q       <= sva_sent_q;
      sva_got_any_q   <= 1'b1;
      sva_dst_reset_q <= 1'b0;
    end
  end

  a_capture_in_order :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    dst_capture && sva_got_any_q && !sva_after_cut_q |->
    sva_sent_q == sva_got_q + 1'b1 || (sva_dst_reset_q && sva_sent_q == sva_got_q));
  // verilog_format: on
`endif

endmodule
