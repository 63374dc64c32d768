// Store against its M50 copy, fed the same inputs, with the outputs compared where defined.

module M50_miter
  import mtn_pkg::*;
  import mtn_store_pkg::*;
#(
    parameter int unsigned N_LINE_PORTS = 1,
    parameter int unsigned N_LANES = 2 * N_LINE_PORTS + 1,
    parameter int unsigned N_CELLS = 8,
    parameter int unsigned N_QENTRIES = 8,
    parameter int unsigned N_STREAMS = 8,
    parameter int unsigned N_STREAM_GATES = 2,
    parameter int unsigned N_METERS = 2
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input ptp_time_t                     now_i,
    input time_bcast_t                   time_bcast_i,
    input logic       [     N_LANES-1:0] lane_valid_i,
    input lane_word_t [     N_LANES-1:0] lane_word_i,
    input logic       [N_LINE_PORTS-1:0] rx_flush_i,
    input logic       [N_LINE_PORTS-1:0][RX_LOST_W-1:0] rx_lost_i,
    input logic                          dec_valid_i,
    input decision_t                     dec_i,
    input logic                          rd_req_valid_i,
    input cell_t                         rd_req_cell_i,
    input lane_t                         rd_req_lane_i,
    input logic                          rel_valid_i,
    input release_t                      rel_i,
    input tbl_req_t                      tbl_req_i,
    input reg_req_t                      reg_req_i,
    input reg_req_t                      frer_reg_req_i,
    input reg_req_t                      psfp_reg_req_i
);

  // OUTPUTS OF BOTH SIDES
  typedef struct packed {
    logic [N_LANES-1:0]                   lane_ready;
    logic                                 hdr_valid;
    hdr_req_t                             hdr;
    logic                                 learn_valid;
    learn_req_t                           learn;
    logic                                 enq_valid;
    enqueue_t                             enq;
    logic                                 rd_slot;
    logic                                 rd_word_valid;
    logic [WORD_W-1:0]                    rd_word;
    lane_t                                rd_word_lane;
    logic [1:0]                           rd_word_index;
    logic                                 sev_valid;
    stat_event_t                          sev;
    logic                                 tsev_valid;
    ts_event_t                            tsev;
    logic [N_LINE_PORTS-1:0][CELL_W:0]    port_use;
    tbl_rsp_t                             tbl_rsp;
    reg_rsp_t                             reg_rsp;
    reg_rsp_t                             frer_reg_rsp;
    reg_rsp_t                             psfp_reg_rsp;
    logic                                 init_done;
    logic                                 irq_frer_latent;
    logic                                 irq_psfp;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;
  cell_t    gold_rd_next;
  cell_t    gate_rd_next;

  mtn_store #(
      .N_LINE_PORTS  (N_LINE_PORTS),
      .N_LANES       (N_LANES),
      .N_CELLS       (N_CELLS),
      .N_QENTRIES    (N_QENTRIES),
      .N_STREAMS     (N_STREAMS),
      .N_STREAM_GATES(N_STREAM_GATES),
      .N_METERS      (N_METERS)
  ) u_gold (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .now_i            (now_i),
      .time_bcast_i     (time_bcast_i),
      .lane_valid_i     (lane_valid_i),
      .lane_word_i      (lane_word_i),
      .lane_ready_o     (gold.lane_ready),
      .rx_flush_i       (rx_flush_i),
      .rx_lost_i        (rx_lost_i),
      .hdr_valid_o      (gold.hdr_valid),
      .hdr_o            (gold.hdr),
      .dec_valid_i      (dec_valid_i),
      .dec_i            (dec_i),
      .learn_valid_o    (gold.learn_valid),
      .learn_o          (gold.learn),
      .enq_valid_o      (gold.enq_valid),
      .enq_o            (gold.enq),
      .rd_slot_o        (gold.rd_slot),
      .rd_req_valid_i   (rd_req_valid_i),
      .rd_req_cell_i    (rd_req_cell_i),
      .rd_req_lane_i    (rd_req_lane_i),
      .rd_word_valid_o  (gold.rd_word_valid),
      .rd_word_o        (gold.rd_word),
      .rd_word_lane_o   (gold.rd_word_lane),
      .rd_word_index_o  (gold.rd_word_index),
      .rd_next_o        (gold_rd_next),
      .rel_valid_i      (rel_valid_i),
      .rel_i            (rel_i),
      .sev_valid_o      (gold.sev_valid),
      .sev_o            (gold.sev),
      .tsev_valid_o     (gold.tsev_valid),
      .tsev_o           (gold.tsev),
      .port_use_o       (gold.port_use),
      .tbl_req_i        (tbl_req_i),
      .tbl_rsp_o        (gold.tbl_rsp),
      .reg_req_i        (reg_req_i),
      .reg_rsp_o        (gold.reg_rsp),
      .frer_reg_req_i   (frer_reg_req_i),
      .frer_reg_rsp_o   (gold.frer_reg_rsp),
      .psfp_reg_req_i   (psfp_reg_req_i),
      .psfp_reg_rsp_o   (gold.psfp_reg_rsp),
      .init_done_o      (gold.init_done),
      .irq_frer_latent_o(gold.irq_frer_latent),
      .irq_psfp_o       (gold.irq_psfp)
  );

  // The copy was elaborated on its own at the same sizes, so it takes no
  // parameters here.
  mtn_store_m50 u_gate (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .now_i            (now_i),
      .time_bcast_i     (time_bcast_i),
      .lane_valid_i     (lane_valid_i),
      .lane_word_i      (lane_word_i),
      .lane_ready_o     (gate.lane_ready),
      .rx_flush_i       (rx_flush_i),
      .rx_lost_i        (rx_lost_i),
      .hdr_valid_o      (gate.hdr_valid),
      .hdr_o            (gate.hdr),
      .dec_valid_i      (dec_valid_i),
      .dec_i            (dec_i),
      .learn_valid_o    (gate.learn_valid),
      .learn_o          (gate.learn),
      .enq_valid_o      (gate.enq_valid),
      .enq_o            (gate.enq),
      .rd_slot_o        (gate.rd_slot),
      .rd_req_valid_i   (rd_req_valid_i),
      .rd_req_cell_i    (rd_req_cell_i),
      .rd_req_lane_i    (rd_req_lane_i),
      .rd_word_valid_o  (gate.rd_word_valid),
      .rd_word_o        (gate.rd_word),
      .rd_word_lane_o   (gate.rd_word_lane),
      .rd_word_index_o  (gate.rd_word_index),
      .rd_next_o        (gate_rd_next),
      .rel_valid_i      (rel_valid_i),
      .rel_i            (rel_i),
      .sev_valid_o      (gate.sev_valid),
      .sev_o            (gate.sev),
      .tsev_valid_o     (gate.tsev_valid),
      .tsev_o           (gate.tsev),
      .port_use_o       (gate.port_use),
      .tbl_req_i        (tbl_req_i),
      .tbl_rsp_o        (gate.tbl_rsp),
      .reg_req_i        (reg_req_i),
      .reg_rsp_o        (gate.reg_rsp),
      .frer_reg_req_i   (frer_reg_req_i),
      .frer_reg_rsp_o   (gate.frer_reg_rsp),
      .psfp_reg_req_i   (psfp_reg_req_i),
      .psfp_reg_rsp_o   (gate.psfp_reg_rsp),
      .init_done_o      (gate.init_done),
      .irq_frer_latent_o(gate.irq_frer_latent),
      .irq_psfp_o       (gate.irq_psfp)
  );

  // RESET AND READ REQUESTS
  // Both sides leave reset together. A read is presented only while
  // rd_slot_o is high (Store, sections Ports and Read slots).
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (!rd_req_valid_i || gold.rd_slot);
  end

  // COMPARISON
  // Strobes, ready flags, slot and counts are compared in every cycle. A
  // payload is compared in the cycles its strobe defines it (Store, section
  // Ports): hdr_o with hdr_valid_o, learn_o with learn_valid_o, enq_o with
  // enq_valid_o, rd_word_o, rd_word_lane_o and rd_word_index_o with
  // rd_word_valid_o, sev_o with sev_valid_o, tsev_o with tsev_valid_o, a
  // table answer with its done strobe and a register answer with its ready.
  // rd_next_o is defined only with word 0 of a read cell, rd_word_valid_o
  // high and rd_word_index_o zero (Store, sections Ports and Read slots).
  always_comb begin
    if (started_q && rst_ni) begin
      assert (gold.lane_ready == gate.lane_ready);
      assert (gold.hdr_valid == gate.hdr_valid);
      assert (gold.learn_valid == gate.learn_valid);
      assert (gold.enq_valid == gate.enq_valid);
      assert (gold.rd_slot == gate.rd_slot);
      assert (gold.rd_word_valid == gate.rd_word_valid);
      assert (gold.sev_valid == gate.sev_valid);
      assert (gold.tsev_valid == gate.tsev_valid);
      assert (gold.port_use == gate.port_use);
      assert (gold.tbl_rsp.done == gate.tbl_rsp.done);
      assert (gold.reg_rsp.ready == gate.reg_rsp.ready);
      assert (gold.frer_reg_rsp.ready == gate.frer_reg_rsp.ready);
      assert (gold.psfp_reg_rsp.ready == gate.psfp_reg_rsp.ready);
      assert (gold.init_done == gate.init_done);
      assert (gold.irq_frer_latent == gate.irq_frer_latent);
      assert (gold.irq_psfp == gate.irq_psfp);

      if (gold.hdr_valid) assert (gold.hdr == gate.hdr);
      if (gold.learn_valid) assert (gold.learn == gate.learn);
      if (gold.enq_valid) assert (gold.enq == gate.enq);
      if (gold.rd_word_valid) begin
        assert (gold.rd_word == gate.rd_word);
        assert (gold.rd_word_lane == gate.rd_word_lane);
        assert (gold.rd_word_index == gate.rd_word_index);
      end
      if (gold.sev_valid) assert (gold.sev == gate.sev);
      if (gold.tsev_valid) assert (gold.tsev == gate.tsev);
      if (gold.tbl_rsp.done) assert (gold.tbl_rsp == gate.tbl_rsp);
      if (gold.reg_rsp.ready) assert (gold.reg_rsp == gate.reg_rsp);
      if (gold.frer_reg_rsp.ready) assert (gold.frer_reg_rsp == gate.frer_reg_rsp);
      if (gold.psfp_reg_rsp.ready) assert (gold.psfp_reg_rsp == gate.psfp_reg_rsp);

      if (gold.rd_word_valid && (gold.rd_word_index == 2'd0)) begin
        assert (gold_rd_next == gate_rd_next);
      end
    end
  end

  // The read path is reached within the depth.
  always_comb begin
    if (started_q && rst_ni) cover (gold.rd_word_valid && (gold.rd_word_index == 2'd0));
  end

endmodule
