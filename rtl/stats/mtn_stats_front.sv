// Input FIFOs, merge and latency stages in front of the statistics update pipeline.

`include "mtn_assert.svh"

module mtn_stats_front
  import mtn_pkg::*;
  import mtn_stats_pkg::*;
#(
    parameter int unsigned N_STREAMS  = MAX_STREAMS,
    parameter int unsigned FIFO_DEPTH = 8,
    localparam int unsigned EGRESS_SLACK = 3
) (
    input  logic          clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          cur_gen_i,
    input  logic          iev_valid_i,
    input  stat_event_t   iev_i,
    input  logic          eev_valid_i,
    input  stat_event_t   eev_i,
    output logic          eev_ready_o,
    input  logic          copy_valid_i,
    input  record_index_t copy_index_i,
    output logic          copy_ready_o,
    output logic          drained_o,
    output logic          upd_valid_o,
    output stat_update_t  upd_o
);

  // INPUT FIFOS
  tagged_event_t ingress_in;
  tagged_event_t egress_in;
  tagged_event_t ingress_head;
  tagged_event_t egress_head;
  // Only the overflow assertions look at the write ready.
  /* verilator lint_off UNUSEDSIGNAL */
  logic ingress_wr_ready;
  logic egress_wr_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ingress_head_valid;
  logic egress_head_valid;
  logic ingress_pop;
  logic egress_pop;
  logic [$clog2(FIFO_DEPTH):0] egress_count;

  assign ingress_in = '{gen: cur_gen_i, event_data: iev_i};
  assign egress_in  = '{gen: cur_gen_i, event_data: eev_i};

  // The FIFO count is left open because overflow is checked through wr_ready.
  /* verilator lint_off PINCONNECTEMPTY */
  mtn_sync_fifo #(
      .WIDTH($bits(tagged_event_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_ingress_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (1'b0),
      .wr_valid_i(iev_valid_i),
      .wr_data_i (ingress_in),
      .wr_ready_o(ingress_wr_ready),
      .rd_valid_o(ingress_head_valid),
      .rd_data_o (ingress_head),
      .rd_ready_i(ingress_pop),
      .count_o   ()
  );

  mtn_sync_fifo #(
      .WIDTH($bits(tagged_event_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_egress_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (1'b0),
      .wr_valid_i(eev_valid_i),
      .wr_data_i (egress_in),
      .wr_ready_o(egress_wr_ready),
      .rd_valid_o(egress_head_valid),
      .rd_data_o (egress_head),
      .rd_ready_i(egress_pop),
      .count_o   (egress_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // EGRESS READY
  // Ready falls with room for three events left, because the egress side
  // registers its event once and a drop from the read engine twice, so two
  // events started before the fall can still arrive.
  assign eev_ready_o = (32'(egress_count) + EGRESS_SLACK <= FIFO_DEPTH);

  // MERGE
  // Events tagged before a snapshot started leave both FIFOs ahead of any
  // event tagged after it, so the snapshot splits the event order cleanly.
  logic ingress_old;
  logic egress_old;
  logic ingress_candidate;
  logic egress_candidate;
  logic prefer_egress_q;
  logic take_copy;
  tagged_event_t selected;
  logic selected_valid;

  assign ingress_old = ingress_head_valid && (ingress_head.gen != cur_gen_i);
  assign egress_old = egress_head_valid && (egress_head.gen != cur_gen_i);
  assign ingress_candidate = ingress_head_valid && (ingress_old || !egress_old);
  assign egress_candidate = egress_head_valid && (egress_old || !ingress_old);
  assign drained_o = !ingress_old && !egress_old;

  always_comb begin
    ingress_pop = 1'b0;
    egress_pop  = 1'b0;
    if (ingress_candidate && egress_candidate) begin
      egress_pop  = prefer_egress_q;
      ingress_pop = !prefer_egress_q;
    end else begin
      ingress_pop = ingress_candidate;
      egress_pop  = egress_candidate;
    end
  end

  assign selected_valid = ingress_pop || egress_pop;
  assign selected = egress_pop ? egress_head : ingress_head;
  assign take_copy = copy_valid_i && !selected_valid;
  assign copy_ready_o = !selected_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_egress_q <= 1'b0;
    end else if (ingress_candidate && egress_candidate) begin
      prefer_egress_q <= !prefer_egress_q;
    end
  end

  // STAGE 1: RECORD INDEX AND TIME DIFFERENCES
  stat_event_t   selected_event;
  record_index_t selected_index;
  lat_stage1_t   stage1_d;
  lat_stage1_t   stage1_q;
  logic          stage1_valid_q;

  assign selected_event = selected.event_data;
  assign selected_index = selected_event.stream_valid ?
      record_index_t'(selected_event.stream) :
      record_index_t'(N_STREAMS + 32'(selected_event.port));

  always_comb begin
    stage1_d = '0;
    if (take_copy) begin
      stage1_d.copy_op = 1'b1;
      stage1_d.gen     = cur_gen_i;
      stage1_d.index   = copy_index_i;
    end else begin
      stage1_d.gen = selected.gen;
      stage1_d.index = selected_index;
      stage1_d.kind = selected_event.kind;
      stage1_d.reason = selected_event.reason;
      stage1_d.forwarded = (selected_event.reason == DROP_NONE) && (selected_event.copies != '0);
      stage1_d.dropped = selected_event.dropped;
      stage1_d.refused = selected_event.refused;
      stage1_d.removed = selected_event.removed;
      stage1_d.epoch_equal = selected_event.egress_ts.epoch == selected_event.ingress_ts.epoch;
      stage1_d.sec_diff = selected_event.egress_ts.sec - selected_event.ingress_ts.sec;
      stage1_d.ns_diff = $signed({1'b0, selected_event.egress_ts.ns}) -
          $signed({1'b0, selected_event.ingress_ts.ns});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= selected_valid || take_copy;
    end
  end

  always_ff @(posedge clk_i) begin
    stage1_q <= stage1_d;
  end

  // STAGE 2: SECONDS TIMES 1E9, ONE BYTE EACH
  function automatic logic [PRODUCT_W-1:0] billion_times(input logic [7:0] seconds);
    logic [PRODUCT_W-1:0] low_nibble;
    logic [PRODUCT_W-1:0] high_nibble;
    low_nibble  = PRODUCT_W'(seconds[3:0]) * PRODUCT_W'(NS_PER_SEC);
    high_nibble = PRODUCT_W'(seconds[7:4]) * PRODUCT_W'(NS_PER_SEC);
    return low_nibble + (high_nibble << 4);
  endfunction

  lat_stage2_t stage2_q;
  logic        stage2_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_valid_q <= 1'b0;
    end else begin
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    stage2_q.copy_op      <= stage1_q.copy_op;
    stage2_q.gen          <= stage1_q.gen;
    stage2_q.index        <= stage1_q.index;
    stage2_q.kind         <= stage1_q.kind;
    stage2_q.reason       <= stage1_q.reason;
    stage2_q.forwarded    <= stage1_q.forwarded;
    stage2_q.dropped      <= stage1_q.dropped;
    stage2_q.refused      <= stage1_q.refused;
    stage2_q.removed      <= stage1_q.removed;
    stage2_q.epoch_equal  <= stage1_q.epoch_equal;
    stage2_q.product_low  <= billion_times(stage1_q.sec_diff[7:0]);
    stage2_q.product_high <= billion_times(stage1_q.sec_diff[15:8]);
    stage2_q.ns_diff      <= stage1_q.ns_diff;
  end

  // STAGE 3: SAMPLE AND COUNTER INCREMENTS
  stat_update_t update_d;
  logic is_ingress;
  logic is_sent;
  logic is_egress_drop;
  logic time_lost;

  assign is_ingress = !stage2_q.copy_op && (stage2_q.kind == STAT_INGRESS);
  assign is_sent = !stage2_q.copy_op && (stage2_q.kind == STAT_SENT);
  assign is_egress_drop = !stage2_q.copy_op && (stage2_q.kind == STAT_EGRESS_DROP);
  // A copy whose tx record a tx reset lost is sent with reason port reset
  // and has no egress time, so it takes no sample and is not skipped.
  assign time_lost = is_sent && (stage2_q.reason == DROP_PORT_RESET);

  always_comb begin
    update_d                 = '0;
    update_d.copy_op         = stage2_q.copy_op;
    update_d.gen             = stage2_q.gen;
    update_d.index           = stage2_q.index;
    update_d.inc_received    = is_ingress;
    update_d.inc_forwarded   = is_ingress && stage2_q.forwarded;
    update_d.inc_transmitted = is_sent;
    for (int unsigned r = 1; r < NUM_DROP_REASONS; r++) begin
      update_d.inc_dropped[r] = '0;
      if (is_egress_drop && (32'(stage2_q.reason) == r)) begin
        update_d.inc_dropped[r] = INC_W'(1);
      end
      if (is_ingress && (32'(stage2_q.reason) == r)) begin
        update_d.inc_dropped[r] = INC_W'(stage2_q.dropped);
      end
      if (is_ingress && (r == 32'(DROP_CONGESTION))) begin
        update_d.inc_dropped[r] = update_d.inc_dropped[r] + INC_W'(stage2_q.refused);
      end
      if (is_ingress && (r == 32'(DROP_FRER))) begin
        update_d.inc_dropped[r] = update_d.inc_dropped[r] + INC_W'(stage2_q.removed);
      end
    end
    update_d.sample_valid = is_sent && !time_lost && stage2_q.epoch_equal;
    update_d.sample_skipped = is_sent && !time_lost && !stage2_q.epoch_equal;
    update_d.sample = (LAT_W'(stage2_q.product_high) << 8) + LAT_W'(stage2_q.product_low) +
        LAT_W'($signed(stage2_q.ns_diff));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_o <= 1'b0;
    end else begin
      upd_valid_o <= stage2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    upd_o <= update_d;
  end

  // ASSERTIONS
  `MTN_ASSERT_NEVER(a_ingress_overflow, iev_valid_i && !ingress_wr_ready, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(a_egress_overflow, eev_valid_i && !egress_wr_ready, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(a_ingress_stream_range,
                    iev_valid_i && iev_i.stream_valid && (32'(iev_i.stream) >= N_STREAMS), clk_i,
                    rst_ni)
  `MTN_ASSERT_NEVER(a_egress_stream_range,
                    eev_valid_i && eev_i.stream_valid && (32'(eev_i.stream) >= N_STREAMS), clk_i,
                    rst_ni)
  `MTN_ASSERT(a_ingress_kind, iev_valid_i |-> (iev_i.kind == STAT_INGRESS), clk_i, rst_ni)
  `MTN_ASSERT(a_forwarded_drops_none,
              iev_valid_i && (iev_i.reason == DROP_NONE) |-> (iev_i.dropped == '0), clk_i, rst_ni)
  logic egress_sent_ok;
  logic egress_drop_ok;
  assign egress_sent_ok = (eev_i.kind == STAT_SENT) &&
      ((eev_i.reason == DROP_NONE) || (eev_i.reason == DROP_PORT_RESET));
  assign egress_drop_ok = (eev_i.kind == STAT_EGRESS_DROP) && (eev_i.reason != DROP_NONE);
  `MTN_ASSERT(a_egress_kind, eev_valid_i |-> egress_sent_ok || egress_drop_ok, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(a_reason_range, iev_valid_i && (32'(iev_i.reason) >= NUM_DROP_REASONS), clk_i,
                    rst_ni)
  `MTN_ASSERT_NEVER(a_egress_reason_range, eev_valid_i && (32'(eev_i.reason) >= NUM_DROP_REASONS),
                    clk_i, rst_ni)
  `MTN_ASSERT_NEVER(a_copy_during_old_events, copy_valid_i && !drained_o, clk_i, rst_ni)
  `MTN_COVER(c_both_inputs, iev_valid_i && eev_valid_i, clk_i, rst_ni)
  `MTN_COVER(c_egress_held, !eev_ready_o && eev_valid_i, clk_i, rst_ni)
  `MTN_COVER(c_old_and_new_heads, ingress_old && egress_head_valid && !egress_old, clk_i, rst_ni)

endmodule
