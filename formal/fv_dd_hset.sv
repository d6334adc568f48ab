module fv_dd_hset
  import kfl_dd_pkg::*;
(
  input logic              clk_i,
  input logic              rst_ni,
  input kfl_dd_apb_req_t   apb_i,
  input logic              helper_ready_i,
  input logic              hset_ready_i,
  input kfl_dd_pd_stat_t   pd_stat_i,
  input kfl_dd_srv_stat_t  srv_stat_i,
  input kfl_dd_srv_evt_t   srv_evt_i,
  input logic              aux_done_i,
  input logic              tag_err_i,
  input logic              los_evt_i
);

  kfl_dd_apb_rsp_t    apb_o;
  logic               hset_valid;
  kfl_dd_hset_t       hset;
  kfl_dd_pd_cfg_t     pd_cfg;
  kfl_dd_srv_cfg_t    srv_cfg;
  logic [NumLoop-1:0] bias_load;
  logic               count_clear;
  logic               irq;

  kfl_dd_reg #(
    .CFG       (KflDdCfgDefault),
    .apb_req_t (kfl_dd_apb_req_t),
    .apb_rsp_t (kfl_dd_apb_rsp_t),
    .hset_t    (kfl_dd_hset_t),
    .pd_cfg_t  (kfl_dd_pd_cfg_t),
    .srv_cfg_t (kfl_dd_srv_cfg_t),
    .pd_stat_t (kfl_dd_pd_stat_t),
    .srv_stat_t(kfl_dd_srv_stat_t),
    .srv_evt_t (kfl_dd_srv_evt_t)
  ) dut (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .apb_i         (apb_i),
    .apb_o         (apb_o),
    .helper_ready_i(helper_ready_i),
    .hset_valid_o  (hset_valid),
    .hset_ready_i  (hset_ready_i),
    .hset_o        (hset),
    .pd_cfg_o      (pd_cfg),
    .srv_cfg_o     (srv_cfg),
    .bias_load_o   (bias_load),
    .count_clear_o (count_clear),
    .pd_stat_i     (pd_stat_i),
    .srv_stat_i    (srv_stat_i),
    .srv_evt_i     (srv_evt_i),
    .aux_done_i    (aux_done_i),
    .tag_err_i     (tag_err_i),
    .los_evt_i     (los_evt_i),
    .irq_o         (irq)
  );

  // reset first, every other input free
  // the proof starts from these initial values
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_ni);
  end

  // design state read by the checks
  logic        busy;
  logic        tag_en;
  logic [31:0] tag_cfg;

  assign busy    = dut.hset_pending_q || hset_valid;
  assign tag_en  = dut.tag_en;
  assign tag_cfg = dut.slot_q[dut.SlTagCfg];

  // events that owe a bundle, from the ports
  // A write to CTRL always completes, so one that changes TAG_EN is an event, as is a rise of
  // HELPER_READY while TAG_EN is 1. The previous HELPER_READY reads 0 in reset.
  logic ready_q = 1'b0;
  logic event_q = 1'b0;
  logic valid_q = 1'b0;
  logic ctrl_write;
  logic owe;
  logic rise;

  assign ctrl_write = rst_ni && apb_i.psel && apb_i.penable && apb_i.pwrite
      && apb_i.paddr == 12'h004 && apb_i.pstrb[0];
  assign owe = (ctrl_write && apb_i.pwdata[0] != tag_en) || (helper_ready_i && !ready_q && tag_en);
  assign rise = hset_valid && !valid_q;

  // settings owed to the helper domain
  // A bundle is loaded in the tick before its valid rises, and is current when no event came
  // in that tick or since.
  logic owed = 1'b1;
  logic fresh_q = 1'b0;
  logic fresh;
  logic rst_q = 1'b0;
  logic present_q = 1'b0;

  assign fresh = rise ? !event_q : fresh_q;

  always_ff @(posedge clk_i) begin
    rst_q     <= rst_ni;
    present_q <= dut.hset_pending_q && !hset_valid;
    valid_q   <= rst_ni && hset_valid;
    ready_q   <= rst_ni && helper_ready_i;
    event_q   <= rst_ni && owe;
    if (!rst_ni || owe) begin
      owed    <= 1'b1;
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= fresh;
      if (hset_valid && hset_ready_i && fresh) owed <= 1'b0;
    end
  end

  logic current;

  assign current = hset.run == tag_en && (!tag_en || (hset.ch_en == tag_cfg[MaxCh-1:0]
      && hset.nexp == tag_cfg[8+:NExpW] && hset.glitch == tag_cfg[16+:GlitchW]
      && hset.los_beats == tag_cfg[24+:LosBeatsW]));

  always_comb begin
    if (started && rst_ni) begin
      // a_hset_owed_busy
      if (owed) assert (busy);
      // a_hset_current
      if (hset_valid && hset_ready_i && fresh) assert (current);
    end
    if (started && rst_ni && rst_q) begin
      // a_hset_presented
      if (present_q) assert (hset_valid);
    end
  end

  // reachability
  logic helper_up_seen = 1'b0;

  always_ff @(posedge clk_i) begin
    if (rst_ni && helper_ready_i && !ready_q && tag_en) helper_up_seen <= 1'b1;
  end

  always_comb begin
    if (started && rst_ni) begin
      cover (helper_ready_i && !ready_q && tag_en && hset_valid);
      cover (helper_up_seen && hset_valid && hset_ready_i && fresh && hset.run);
      cover (ctrl_write && apb_i.pwdata[0] != tag_en && hset_valid && !hset_ready_i);
    end
  end

endmodule
