// One ingress lane of the store: staging, the frame in reception and the frames waiting for commit.

`include "mtn_assert.svh"

module mtn_rx_lane
  import mtn_pkg::*;
  import mtn_store_pkg::*;
#(
    parameter bit HOST = 1'b0
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      enable_i,
    input ptp_time_t now_i,

    // LANE STREAM
    input  logic       lane_valid_i,
    input  lane_word_t lane_word_i,
    output logic       lane_ready_o,
    input  logic       flush_i,

    // STAGING HEAD
    output logic       head_valid_o,
    output lane_word_t head_word_o,
    output ts_t        head_ts_o,
    input  logic       pop_i,

    // WRITE SLOTS
    input  logic    pool_room_i,
    input  logic    res_room_i,
    input  logic    eval_i,
    input  logic    slot_busy_i,
    output logic    request_o,
    output charge_e charge_o,
    output logic    first_o,
    output cell_t   tail_o,
    input  logic    cell_done_i,
    input  cell_t   cell_i,
    input  charge_e cell_charge_i,

    // DECISIONS
    input  logic                          dec_valid_i,
    input  port_mask_t                    dec_dest_i,
    input  class_t                        dec_class_i,
    input  logic                          dec_drop_i,
    output logic       [LANE_FRAME_W-1:0] dec_slot_o,
    output cell_t                         dec_head_o,
    output port_mask_t                    rx_dest_o,
    output class_t                        rx_class_o,

    // COMMIT
    output logic                          rec_ready_o,
    output frame_rec_t                    rec_o,
    output logic       [LANE_FRAME_W-1:0] rec_slot_o,
    input  logic                          rec_pop_i,

    output logic [2:0] lost_o,
    output logic       truncate_o
);

  localparam int unsigned STAGE_COUNT_W = $clog2(STAGE_DEPTH) + 1;
  localparam int unsigned PTR_W = LANE_FRAME_W + 1;
  localparam int unsigned HOST_TS_DEPTH = 4;

  // STAGING
  logic                           stage_push;
  logic                           stage_ready;
  logic                           stage_valid;
  lane_word_t                     stage_word;
  logic                           stage_pop;
  logic                           stage_flush;
  logic       [STAGE_COUNT_W-1:0] stage_count;
  logic       [STAGE_COUNT_W-1:0] eof_count_q;
  logic       [STAGE_COUNT_W-1:0] sof_count_q;
  logic                           ts_ready;
  logic                           ts_valid;
  ts_t                            ts_head;
  logic                           flush_pending_q;

  assign lane_ready_o = enable_i && stage_ready && ts_ready && !flush_pending_q && !flush_i;
  assign stage_push   = lane_valid_i && lane_ready_o;

  mtn_sync_fifo #(
      .WIDTH($bits(lane_word_t)),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (stage_flush),
      .wr_valid_i(stage_push),
      .wr_data_i (lane_word_i),
      .wr_ready_o(stage_ready),
      .rd_valid_o(stage_valid),
      .rd_data_o (stage_word),
      .rd_ready_i(stage_pop),
      .count_o   (stage_count)
  );

  // The host lane is stamped when its first word is accepted. That word's side
  // field carries the host metadata, so the stamp waits in a FIFO of its own.
  if (HOST) begin : g_host_ts
    logic [$clog2(HOST_TS_DEPTH):0] unused_ts_count;
    logic                           ts_push;
    logic                           ts_space;

    assign ts_push  = stage_push && lane_word_i.sof;
    assign ts_ready = !lane_word_i.sof || ts_space;

    mtn_sync_fifo #(
        .WIDTH($bits(ts_t)),
        .DEPTH(HOST_TS_DEPTH)
    ) u_host_ts (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .flush_i   (stage_flush),
        .wr_valid_i(ts_push),
        .wr_data_i (ts_of(now_i)),
        .wr_ready_o(ts_space),
        .rd_valid_o(ts_valid),
        .rd_data_o (ts_head),
        .rd_ready_i(stage_pop && stage_word.sof),
        .count_o   (unused_ts_count)
    );

    `MTN_ASSERT(HostStampWithSof, stage_valid && stage_word.sof |-> ts_valid, clk_i, rst_ni)

  end else begin : g_line_ts
    assign ts_ready = 1'b1;
    assign ts_valid = 1'b1;
    assign ts_head  = stage_word.side[$bits(ts_t)-1:0];
  end

  logic unused_inputs;
  assign unused_inputs = ^{now_i, ts_valid};

  assign head_valid_o = stage_valid;
  assign head_word_o  = stage_word;
  assign head_ts_o    = ts_head;

  // LANE STATE
  frame_rec_t [ LANE_FRAMES-1:0] recs_q;
  frame_rec_t [ LANE_FRAMES-1:0] recs_d;
  logic       [       PTR_W-1:0] wr_ptr_q;
  logic       [       PTR_W-1:0] rd_ptr_q;
  logic       [       PTR_W-1:0] dec_ptr_q;
  logic       [       PTR_W-1:0] wr_ptr_d;
  logic       [       PTR_W-1:0] rd_ptr_d;
  logic       [       PTR_W-1:0] dec_ptr_d;
  logic                          in_frame_q;
  logic                          in_frame_d;
  logic                          discard_q;
  logic                          discard_d;
  logic                          dec_known_q;
  logic                          dec_known_d;
  port_mask_t                    rx_dest_q;
  port_mask_t                    rx_dest_d;
  class_t                        rx_class_q;
  class_t                        rx_class_d;
  logic                          rx_drop_q;
  logic                          rx_drop_d;
  logic                          lane_res_q;
  logic                          lane_res_d;
  logic                          slot_eof_q;
  logic                          slot_eof_d;
  rx_status_t                    slot_status_q;
  rx_status_t                    slot_status_d;
  ts_t                           sof_ts_q;
  logic                          flush_apply;

  logic       [LANE_FRAME_W-1:0] cur_slot;
  logic                          have_cell;
  logic                          frames_full;
  logic                          go_discard;
  logic                          go_truncate;
  logic                          discard_pop;
  rx_status_t                    head_status;
  logic                          eof_now;

  assign cur_slot = LANE_FRAME_W'(wr_ptr_q - 1'b1);
  assign have_cell = (stage_count >= STAGE_COUNT_W'(WORDS_PER_CELL)) || (eof_count_q != '0);
  assign frames_full = (wr_ptr_q - rd_ptr_q) == PTR_W'(LANE_FRAMES);
  assign head_status = stage_word.side[$bits(rx_status_t)-1:0];
  assign flush_apply = flush_pending_q && !slot_busy_i;

  // Stray words ahead of a first word are dropped, as are the rest of a
  // frame that is being discarded.
  assign discard_pop = stage_valid && !slot_busy_i && !flush_apply &&
      (discard_q || (!in_frame_q && !stage_word.sof));
  assign stage_pop = pop_i || discard_pop;
  assign stage_flush = flush_apply;
  assign eof_now = pop_i && stage_word.eof;

  // NEXT CELL
  always_comb begin
    charge_o    = CHARGE_NONE;
    go_discard  = 1'b0;
    go_truncate = 1'b0;
    if (!enable_i || flush_pending_q || flush_i || slot_busy_i || discard_q) begin
      charge_o = CHARGE_NONE;
    end else if (!in_frame_q) begin
      if (stage_valid && stage_word.sof && have_cell && !frames_full) begin
        if (pool_room_i) begin
          charge_o = CHARGE_POOL;
        end else if (!lane_res_q) begin
          charge_o = CHARGE_LANE;
        end
      end
    end else if (dec_known_q) begin
      if (rx_drop_q) begin
        go_discard = 1'b1;
      end else if (stage_valid && have_cell) begin
        if (res_room_i) begin
          charge_o = CHARGE_RESERVE;
        end else if (pool_room_i) begin
          charge_o = CHARGE_POOL;
        end else begin
          go_discard  = 1'b1;
          go_truncate = 1'b1;
        end
      end
    end else if (stage_valid && have_cell && pool_room_i) begin
      charge_o = CHARGE_POOL;
    end
  end

  assign request_o  = (charge_o != CHARGE_NONE);
  assign first_o    = !in_frame_q;
  assign tail_o     = recs_q[cur_slot].tail;
  assign truncate_o = eval_i && go_truncate;

  // FRAME RECORDS
  always_comb begin
    recs_d        = recs_q;
    wr_ptr_d      = wr_ptr_q;
    rd_ptr_d      = rd_ptr_q;
    dec_ptr_d     = dec_ptr_q;
    in_frame_d    = in_frame_q;
    discard_d     = discard_q;
    dec_known_d   = dec_known_q;
    rx_dest_d     = rx_dest_q;
    rx_class_d    = rx_class_q;
    rx_drop_d     = rx_drop_q;
    lane_res_d    = lane_res_q;
    slot_eof_d    = slot_eof_q;
    slot_status_d = slot_status_q;

    // eof inside a write slot
    if (eof_now) begin
      slot_eof_d    = 1'b1;
      slot_status_d = head_status;
    end

    // cell written
    if (cell_done_i) begin
      if (!in_frame_q) begin
        recs_d[wr_ptr_q[LANE_FRAME_W-1:0]] = '{
            complete: 1'b0,
            has_dec: 1'b0,
            flushed: 1'b0,
            eop_error: 1'b0,
            truncated: 1'b0,
            lane_charged: (cell_charge_i == CHARGE_LANE),
            head: cell_i,
            tail: cell_i,
            cells: frame_cells_t'(1),
            res_cells: '0,
            pool_cells: frame_cells_t'(cell_charge_i == CHARGE_POOL),
            length: '0,
            ts: sof_ts_q
        };
        wr_ptr_d = wr_ptr_q + 1'b1;
        dec_known_d = 1'b0;
        if (slot_eof_q || eof_now) begin
          recs_d[wr_ptr_q[LANE_FRAME_W-1:0]].complete = 1'b1;
          recs_d[wr_ptr_q[LANE_FRAME_W-1:0]].length = eof_now ? head_status.length :
              slot_status_q.length;
          recs_d[wr_ptr_q[LANE_FRAME_W-1:0]].eop_error = eof_now ? head_status.eop_error :
              slot_status_q.eop_error;
          in_frame_d = 1'b0;
        end else begin
          in_frame_d = 1'b1;
        end
      end else begin
        recs_d[cur_slot].tail  = cell_i;
        recs_d[cur_slot].cells = recs_q[cur_slot].cells + 1'b1;
        if (cell_charge_i == CHARGE_RESERVE) begin
          recs_d[cur_slot].res_cells = recs_q[cur_slot].res_cells + 1'b1;
        end
        if (cell_charge_i == CHARGE_POOL) begin
          recs_d[cur_slot].pool_cells = recs_q[cur_slot].pool_cells + 1'b1;
        end
        if (slot_eof_q || eof_now) begin
          recs_d[cur_slot].complete = 1'b1;
          recs_d[cur_slot].length = eof_now ? head_status.length : slot_status_q.length;
          recs_d[cur_slot].eop_error = eof_now ? head_status.eop_error : slot_status_q.eop_error;
          in_frame_d = 1'b0;
        end
      end
      if (cell_charge_i == CHARGE_LANE) begin
        lane_res_d = 1'b1;
      end
      slot_eof_d = 1'b0;
    end

    // discard to the end of the frame
    if (eval_i && go_discard) begin
      discard_d = 1'b1;
      if (go_truncate) begin
        recs_d[cur_slot].truncated = 1'b1;
      end
    end
    if (discard_pop && discard_q && stage_word.eof) begin
      discard_d                  = 1'b0;
      in_frame_d                 = 1'b0;
      recs_d[cur_slot].complete  = 1'b1;
      recs_d[cur_slot].length    = head_status.length;
      recs_d[cur_slot].eop_error = head_status.eop_error;
    end

    // decision in header order
    if (dec_valid_i) begin
      recs_d[dec_ptr_q[LANE_FRAME_W-1:0]].has_dec = 1'b1;
      dec_ptr_d = dec_ptr_q + 1'b1;
      if (in_frame_q && (dec_ptr_q[LANE_FRAME_W-1:0] == cur_slot)) begin
        dec_known_d = 1'b1;
        rx_dest_d   = dec_dest_i;
        rx_class_d  = dec_class_i;
        rx_drop_d   = dec_drop_i;
      end
    end

    // port reset ends the frame in reception
    if (flush_apply && in_frame_q) begin
      recs_d[cur_slot].complete = 1'b1;
      recs_d[cur_slot].flushed  = 1'b1;
      in_frame_d                = 1'b0;
      discard_d                 = 1'b0;
    end

    // commit takes the oldest frame
    if (rec_pop_i) begin
      rd_ptr_d = rd_ptr_q + 1'b1;
      if (recs_q[rd_ptr_q[LANE_FRAME_W-1:0]].lane_charged &&
          !(cell_done_i && cell_charge_i == CHARGE_LANE)) begin
        lane_res_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recs_q          <= '0;
      wr_ptr_q        <= '0;
      rd_ptr_q        <= '0;
      dec_ptr_q       <= '0;
      in_frame_q      <= 1'b0;
      discard_q       <= 1'b0;
      dec_known_q     <= 1'b0;
      rx_dest_q       <= '0;
      rx_class_q      <= '0;
      rx_drop_q       <= 1'b0;
      lane_res_q      <= 1'b0;
      slot_eof_q      <= 1'b0;
      slot_status_q   <= '0;
      sof_ts_q        <= '0;
      flush_pending_q <= 1'b0;
      eof_count_q     <= '0;
      sof_count_q     <= '0;
    end else begin
      recs_q        <= recs_d;
      wr_ptr_q      <= wr_ptr_d;
      rd_ptr_q      <= rd_ptr_d;
      dec_ptr_q     <= dec_ptr_d;
      in_frame_q    <= in_frame_d;
      discard_q     <= discard_d;
      dec_known_q   <= dec_known_d;
      rx_dest_q     <= rx_dest_d;
      rx_class_q    <= rx_class_d;
      rx_drop_q     <= rx_drop_d;
      lane_res_q    <= lane_res_d;
      slot_eof_q    <= slot_eof_d;
      slot_status_q <= slot_status_d;
      if (pop_i && stage_word.sof) begin
        sof_ts_q <= ts_head;
      end
      if (flush_apply) begin
        flush_pending_q <= 1'b0;
        eof_count_q     <= '0;
        sof_count_q     <= '0;
      end else begin
        if (flush_i) begin
          flush_pending_q <= 1'b1;
        end
        eof_count_q <= eof_count_q + STAGE_COUNT_W'(stage_push && lane_word_i.eof) -
            STAGE_COUNT_W'(stage_pop && stage_word.eof);
        sof_count_q <= sof_count_q + STAGE_COUNT_W'(stage_push && lane_word_i.sof) -
            STAGE_COUNT_W'(stage_pop && stage_word.sof);
      end
    end
  end

  assign lost_o      = flush_apply ? 3'(sof_count_q) : '0;

  // OUTPUTS
  assign dec_slot_o  = dec_ptr_q[LANE_FRAME_W-1:0];
  assign dec_head_o  = recs_q[dec_ptr_q[LANE_FRAME_W-1:0]].head;
  assign rx_dest_o   = rx_dest_q;
  assign rx_class_o  = rx_class_q;
  assign rec_slot_o  = rd_ptr_q[LANE_FRAME_W-1:0];
  assign rec_o       = recs_q[rd_ptr_q[LANE_FRAME_W-1:0]];
  assign rec_ready_o = (wr_ptr_q != rd_ptr_q) && rec_o.complete && rec_o.has_dec;

  // ASSERTIONS
  `MTN_ASSERT_HANDSHAKE(LaneHeld, lane_valid_i, lane_ready_o, lane_word_i, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(DecisionWithoutHeader, dec_valid_i && (dec_ptr_q == wr_ptr_q), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(PopEmptyRecord, rec_pop_i && !rec_ready_o, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(RecordOverflow, (wr_ptr_q - rd_ptr_q) > PTR_W'(LANE_FRAMES), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(SofInsideFrame, pop_i && stage_word.sof && in_frame_q, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(SlotPopEmpty, pop_i && !stage_valid, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(FrameTooLong, cell_done_i && in_frame_q && (recs_q[cur_slot].cells == '1),
                    clk_i, rst_ni)
  `MTN_ASSERT_NEVER(CellDoneWhileDiscarding, cell_done_i && discard_q, clk_i, rst_ni)

endmodule
