module fv_alu
  import kfl_pkg::*;
(
  input logic                          clk_i,
  input logic                          rst_ni,
  input logic         [NumAluReq-1:0]  req_valid_i,
  input kfl_alu_req_t [NumAluReq-1:0]  req_i,
  input kfl_rbus_rsp_t                 rbus_i
);

  localparam int unsigned PortW = $clog2(NumAluReq);
  localparam int unsigned CountW = 8;

  logic [NumAluReq-1:0] ready;
  kfl_alu_req_t req[NumAluReq];
  kfl_alu_rsp_t rsp[NumAluReq];
  kfl_rbus_req_t rbus_o;

  for (genvar i = 0; i < NumAluReq; i++) begin : g_req
    assign req[i] = req_i[i];
  end

  kfl_alu #(
    .CFG   (KflCfgDefault),
    .NumReq(NumAluReq),
    .req_t (kfl_alu_req_t),
    .rsp_t (kfl_alu_rsp_t),
    .rreq_t(kfl_rbus_req_t),
    .rrsp_t(kfl_rbus_rsp_t)
  ) dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(req_valid_i),
    .req_ready_o(ready),
    .req_i      (req),
    .rsp_o      (rsp),
    .rbus_o     (rbus_o),
    .rbus_i     (rbus_i)
  );

  // routine latencies from the interface specification
  function automatic logic [CountW-1:0] stated_latency(kfl_routine_e routine);
    case (routine)
      R_WORD: return CountW'(17);
      R_CLK_WIN: return CountW'(15);
      R_LAS_WIN: return CountW'(8);
      R_SERVO: return CountW'(75);
      R_DRIFT: return CountW'(13);
      R_SWEEP: return CountW'(31);
      R_LAS_SRV: return CountW'(30);
      R_CHECK: return CountW'(124);
      default: return '0;
    endcase
  endfunction

  logic [NumAluReq-1:0] done;
  logic [PortW-1:0] ready_port;

  always_comb begin
    ready_port = '0;
    for (int i = 0; i < NumAluReq; i++) begin
      done[i] = rsp[i].done;
      if (ready[i]) ready_port = PortW'(i);
    end
  end

  // routine in flight, from its grant to its done
  // the proof starts from these initial values
  logic started = 1'b0;
  logic seen = 1'b0;
  logic busy_q = 1'b0;
  logic [PortW-1:0] port_q;
  logic [CountW-1:0] latency_q;
  logic [CountW-1:0] elapsed_q;

  always @(posedge clk_i) begin
    started <= 1'b1;
    seen <= started && rst_ni;
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (ready != '0) begin
      busy_q <= 1'b1;
      port_q <= ready_port;
      latency_q <= stated_latency(req[ready_port].routine);
      elapsed_q <= CountW'(1);
    end else if (done != '0) begin
      busy_q <= 1'b0;
    end else if (busy_q) begin
      elapsed_q <= elapsed_q + CountW'(1);
    end
  end

  // progress lemmas
  // The latency check needs the ticks left to the done in every microcode
  // state, or the proof would have to unroll the longest routine. The table
  // holds the ticks of each microcode entry (read, add, clamp and write, plus
  // one for a multiply and one for an align), and the last entry of each
  // routine. A change of the microcode makes these lemmas fail until the
  // table follows it.
  localparam int unsigned NumUops = 67;
  localparam int unsigned PcW = $clog2(NumUops);
  localparam logic [2:0] StIdle = 3'd0;
  localparam logic [2:0] StRead = 3'd1;
  localparam logic [2:0] StMul = 3'd2;
  localparam logic [2:0] StAlign = 3'd3;
  localparam logic [2:0] StAdd = 3'd4;
  localparam logic [2:0] StClamp = 3'd5;
  localparam logic [2:0] StWrite = 3'd6;

  localparam int UopTicks[NumUops] = '{
    4, 5, 4, 4, 6, 5, 4, 4, 4, 6, 5, 5, 5, 4, 5, 5, 6, 5, 5, 6,
    5, 5, 6, 5, 5, 5, 5, 4, 4, 4, 4, 5, 4, 4, 5, 4, 4, 5, 5, 4,
    4, 5, 4, 5, 4, 6, 4, 6, 5, 4, 6, 5, 4, 5, 4, 4, 5, 4, 6, 5,
    5, 5, 4, 5, 5, 5, 4
  };

  function automatic logic uop_last(int pc);
    return pc == 3 || pc == 6 || pc == 8 || pc == 14 || pc == 29 || pc == 32 || pc == 39 ||
        pc == 65;
  endfunction

  // ticks from the read of an entry to the done of its routine
  function automatic int to_done(int pc);
    int ticks = 0;
    for (int k = pc; k < NumUops; k++) begin
      ticks += UopTicks[k];
      if (uop_last(k)) return ticks;
    end
    return ticks;
  endfunction

  logic [2:0] state;
  logic [PcW-1:0] pc;
  logic uop_mul;
  logic uop_align;
  logic uop_is_last;
  logic [CountW-1:0] pc_to_done;
  logic [CountW-1:0] pc_ticks;
  logic [CountW-1:0] into_uop;
  logic [CountW-1:0] left;

  assign state = dut.state_q;
  assign pc = dut.pc_q;
  assign uop_mul = dut.uop_q.mul;
  assign uop_align = dut.align_used;
  assign uop_is_last = dut.uop_q.last;

  always_comb begin
    pc_to_done = '0;
    pc_ticks = '0;
    for (int k = 0; k < NumUops; k++) begin
      if (pc == PcW'(k)) begin
        pc_to_done = CountW'(to_done(k));
        pc_ticks = CountW'(UopTicks[k]);
      end
    end
    case (state)
      StMul: into_uop = CountW'(1);
      StAlign: into_uop = CountW'(1) + CountW'(uop_mul);
      StAdd: into_uop = CountW'(1) + CountW'(uop_mul) + CountW'(uop_align);
      StClamp: into_uop = CountW'(2) + CountW'(uop_mul) + CountW'(uop_align);
      default: into_uop = '0;
    endcase
    // in the write tick the entry has already moved on, unless it was the last
    if (state == StWrite) left = dut.last_write ? '0 : pc_to_done;
    else left = pc_to_done - CountW'(1) - into_uop;
  end

  // reset in the first tick only, every request input free but for a
  // defined routine code, because every requester sends a constant one
  always_comb begin
    if (!started) assume (!rst_ni);
    else assume (rst_ni);
    for (int i = 0; i < NumAluReq; i++) begin
      assume (req[i].routine <= R_CHECK);
    end
  end

  always_comb begin
    if (seen) begin
      // grant only when idle, to the first valid port
      assert (ready == '0 || ready == (NumAluReq'(1) << ready_port));
      assert ((ready & ~req_valid_i) == '0);
      assert (ready == '0 || (req_valid_i & (ready - NumAluReq'(1))) == '0);
      assert ((ready != '0) == (!busy_q && req_valid_i != '0));

      // one done per grant, on its port, at the stated latency
      if (busy_q && elapsed_q == latency_q) begin
        assert (done == (NumAluReq'(1) << port_q));
      end else begin
        assert (done == '0);
      end

      // register-bus writes only inside a routine
      assert (!rbus_o.wr_valid || busy_q);

      // lemmas
      assert (state <= StWrite);
      assert (busy_q == (state != StIdle));
      assert (rbus_o.wr_valid == (state == StWrite));
      if (busy_q) begin
        assert (dut.port_q == port_q && port_q < PortW'(NumAluReq));
        assert (pc < PcW'(NumUops - 1));
        assert (pc_ticks == CountW'(4) + CountW'(uop_mul) + CountW'(uop_align));
        assert (uop_is_last == uop_last(int'(pc)));
        assert (elapsed_q <= latency_q && latency_q != '0);
        assert (elapsed_q + left == latency_q);
      end
    end
  end

  // short routines complete, long ones start, and a grant follows a done at once
  logic done_q = 1'b0;

  always @(posedge clk_i) begin
    done_q <= done != '0;
  end

  always_comb begin
    if (seen) begin
      cover (done[AluPortWord] && latency_q == CountW'(17));
      cover (done[AluPortClkWin] && latency_q == CountW'(15));
      cover (done[AluPortLasSrv] && latency_q == CountW'(30));
      cover (done[AluPortSrv] && latency_q == CountW'(31));
      cover (ready[AluPortSrv] && req[AluPortSrv].routine == R_SERVO);
      cover (ready[AluPortCheck] && req[AluPortCheck].routine == R_CHECK);
      cover (done_q && ready != '0 && req_valid_i[AluPortWord] && req_valid_i[AluPortCheck]);
      cover (rbus_o.wr_valid && elapsed_q == latency_q);
    end
  end

endmodule
