module fv_lia
  import kfl_pkg::*;
(
  input logic                     clk_i,
  input logic                     rst_ni,
  input kfl_lia_cfg_t             cfg_i,
  input logic [SampW-1:0]         n_las_i,
  input kfl_seq_evt_t             evt_i,
  input kfl_mode_e                mode_i,
  input logic                     clear_i,
  input logic                     discard_i,
  input logic                     las_toggle_i,
  input logic                     rec_valid_i,
  input kfl_win_rec_t             rec_i,
  input logic                     pat_ready_i,
  input logic                     clk_req_ready_i,
  input kfl_alu_rsp_t             clk_rsp_i,
  input logic                     las_req_ready_i,
  input kfl_alu_rsp_t             las_rsp_i,
  input logic                     lsrv_req_ready_i,
  input kfl_alu_rsp_t             lsrv_rsp_i,
  input kfl_rbus_req_t            rbus_i
);

  logic rec_ready;
  logic pat_valid;
  kfl_pat_rec_t pat;
  logic clk_req_valid;
  kfl_alu_req_t clk_req;
  logic las_req_valid;
  kfl_alu_req_t las_req;
  logic lsrv_req_valid;
  kfl_alu_req_t lsrv_req;
  kfl_rbus_rsp_t rbus_o;
  logic [DacW-1:0] dac_word;
  logic dac_load;
  logic [LasIntW-1:0] lz;
  logic [DacW-1:0] las_word;
  logic ac_sat;
  logic al_sat;
  logic lz_sat;

  kfl_lia #(
    .CFG   (KflCfgDefault),
    .cfg_t (kfl_lia_cfg_t),
    .evt_t (kfl_seq_evt_t),
    .rec_t (kfl_win_rec_t),
    .pat_t (kfl_pat_rec_t),
    .req_t (kfl_alu_req_t),
    .rsp_t (kfl_alu_rsp_t),
    .rreq_t(kfl_rbus_req_t),
    .rrsp_t(kfl_rbus_rsp_t)
  ) dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cfg_i           (cfg_i),
    .n_las_i         (n_las_i),
    .evt_i           (evt_i),
    .mode_i          (mode_i),
    .clear_i         (clear_i),
    .discard_i       (discard_i),
    .las_toggle_i    (las_toggle_i),
    .rec_valid_i     (rec_valid_i),
    .rec_ready_o     (rec_ready),
    .rec_i           (rec_i),
    .pat_valid_o     (pat_valid),
    .pat_ready_i     (pat_ready_i),
    .pat_o           (pat),
    .clk_req_valid_o (clk_req_valid),
    .clk_req_ready_i (clk_req_ready_i),
    .clk_req_o       (clk_req),
    .clk_rsp_i       (clk_rsp_i),
    .las_req_valid_o (las_req_valid),
    .las_req_ready_i (las_req_ready_i),
    .las_req_o       (las_req),
    .las_rsp_i       (las_rsp_i),
    .lsrv_req_valid_o(lsrv_req_valid),
    .lsrv_req_ready_i(lsrv_req_ready_i),
    .lsrv_req_o      (lsrv_req),
    .lsrv_rsp_i      (lsrv_rsp_i),
    .rbus_i          (rbus_i),
    .rbus_o          (rbus_o),
    .laser_dac_word_o(dac_word),
    .laser_dac_load_o(dac_load),
    .lz_o            (lz),
    .las_word_o      (las_word),
    .ac_sat_o        (ac_sat),
    .al_sat_o        (al_sat),
    .lz_sat_o        (lz_sat)
  );

  logic accept;
  logic step3_taken;
  logic pattern_taken;
  logic flush;

  assign accept = rec_valid_i && rec_ready;
  assign step3_taken = accept && !rec_i.las && rec_i.step == 2'd3;
  assign pattern_taken = pat_valid && pat_ready_i;
  assign flush = clear_i || evt_i.apply;

  // pattern records owed for step-3 detection records taken
  // the proof starts from these initial values
  logic started = 1'b0;
  logic seen = 1'b0;
  logic [1:0] owed_q = 2'd0;
  logic flush_seen_q = 1'b0;
  logic discard_seen_q = 1'b0;
  logic close_seen_q = 1'b0;

  always @(posedge clk_i) begin
    started <= 1'b1;
    seen <= started && rst_ni;
    if (!rst_ni) begin
      owed_q <= 2'd0;
    end else begin
      owed_q <= owed_q + 2'(step3_taken) - 2'(pattern_taken);
    end
    flush_seen_q <= (flush_seen_q || flush) && !step3_taken;
    discard_seen_q <= (discard_seen_q || discard_i) && !step3_taken;
    close_seen_q <= (close_seen_q || (las_req_valid && las_req_ready_i &&
        las_req.flags[FlagClose])) && !step3_taken;
  end

  // reset in the first tick only, every other input free
  always_comb begin
    if (!started) assume (!rst_ni);
    else assume (rst_ni);
  end

  always_comb begin
    if (seen) begin
      // no pattern record without its detection record, none twice
      assert (!pattern_taken || owed_q == 2'd1);
      // none lost, because no record is taken while one is owed
      assert (!rec_ready || owed_q == 2'd0);
      assert (owed_q <= 2'd1);
    end
  end

  // good and invalid pattern records, after a laser close, and with a flush
  // or a discard between the detection record and its pattern record
  always_comb begin
    if (seen) begin
      cover (pattern_taken && pat.valid);
      cover (pattern_taken && !pat.valid);
      cover (pattern_taken && pat.valid && close_seen_q);
      cover (pattern_taken && pat.valid && flush_seen_q);
      cover (pattern_taken && discard_seen_q);
    end
  end

endmodule
