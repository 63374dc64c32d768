// Active copy per tx lane, cell read requests and the words they return.

`include "mtn_assert.svh"

module mtn_read_engine #(
    parameter int unsigned N_LINE_PORTS = 10,
    parameter int unsigned N_GMII = 8,
    parameter int unsigned TX_DEPTH = 32,  // words of every tx lane FIFO
    parameter int unsigned START_CELLS = 2,
    parameter int unsigned LOW_WATER_XGMII = 16,  // words
    parameter int unsigned LOW_WATER_GMII = 12,
    parameter int unsigned SPACE_LAG = 2,
    localparam int unsigned NUM_PORTS = N_LINE_PORTS + 1,
    localparam int unsigned NUM_TX_LANES = 2 * N_LINE_PORTS + 1,
    localparam int unsigned SPACE_W = 6
) (
    input  logic                                                           clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // copies from the scheduler
    input  logic                                                           deq_valid_i,
    input  mtn_pkg::lane_t                                                 deq_lane_i,
    input  mtn_pkg::class_t                                                deq_class_i,
    input  logic                                                           deq_return_i,
    input  logic                                                           deq_copy_valid_i,
    input  mtn_pkg::copy_t                                                 deq_copy_i,
    output logic                   [        NUM_TX_LANES-1:0]              lane_idle_o,
    // latest start of the copy loaded two cycles before on the lane
    input  logic                                                           latest_valid_i,
    input  mtn_pkg::lane_t                                                 latest_lane_i,
    input  mtn_pkg::latest_start_t                                         latest_i,
    input  mtn_pkg::latest_start_t                                         close_i,
    // port state
    input  logic                   [           NUM_PORTS-1:0]              port_blocked_i,
    input  logic                   [        N_LINE_PORTS-1:0]              tx_flush_i,
    output logic                   [           NUM_PORTS-1:0]              abort_busy_o,
    // cell reads
    input  logic                                                           rd_slot_i,
    output logic                                                           rd_req_valid_o,
    output mtn_pkg::cell_t                                                 rd_req_cell_o,
    output mtn_pkg::lane_t                                                 rd_req_lane_o,
    input  logic                                                           rd_word_valid_i,
    input  logic                   [     mtn_pkg::WORD_W-1:0]              rd_word_i,
    input  mtn_pkg::lane_t                                                 rd_word_lane_i,
    input  logic                   [                     1:0]              rd_word_index_i,
    input  mtn_pkg::cell_t                                                 rd_next_i,
    // tx lane FIFOs
    input  logic                   [        NUM_TX_LANES-1:0][SPACE_W-1:0] lane_space_i,
    input  logic                   [        NUM_TX_LANES-1:0]              pending_full_i,
    input  logic                   [        NUM_TX_LANES-1:0]              pending_empty_i,
    input  logic                   [mtn_pkg::NUM_CLASSES-1:0]              sched_classes_i,
    output logic                   [        NUM_TX_LANES-1:0]              push_valid_o,
    output mtn_pkg::lane_word_t                                            push_word_o,
    // copies whose first word went out
    output logic                                                           pend_valid_o,
    output mtn_pkg::lane_t                                                 pend_lane_o,
    output mtn_pkg::copy_t                                                 pend_copy_o,
    output mtn_pkg::class_t                                                pend_class_o,
    output mtn_pkg::latest_start_t                                         pend_close_o,
    output logic                                                           pend_return_o,
    // releases of host copies and of copies that never reached a line FIFO
    output logic                                                           rel_claim_o,
    output logic                                                           rel_valid_o,
    output mtn_pkg::release_t                                              rel_o,
    output logic                                                           drop_valid_o,
    output mtn_pkg::lane_t                                                 drop_lane_o,
    output mtn_pkg::class_t                                                drop_class_o,
    output mtn_pkg::copy_t                                                 drop_copy_o,
    output logic                                                           drop_return_o,
    input  logic                                                           event_ready_i
);

  localparam int unsigned HOST_LANE = 2 * N_LINE_PORTS;
  localparam int unsigned NUM_LINE_LANES = 2 * N_LINE_PORTS;
  localparam int unsigned LEN_W = mtn_pkg::LEN_W;
  localparam int unsigned LANE_INDEX_W = $clog2(NUM_TX_LANES);
  localparam int unsigned WORDS_W = 4;
  localparam int unsigned LEVEL_W = 8;
  localparam int unsigned CELL_BYTES = mtn_pkg::CELL_BYTES;
  localparam int unsigned WORD_BYTES = mtn_pkg::WORD_BYTES;
  localparam int unsigned WORDS_PER_CELL = mtn_pkg::WORDS_PER_CELL;

  // READ TIERS
  localparam int unsigned TIER_BURST = 0;
  localparam int unsigned TIER_FAST_START = 1;  // 10G express starts
  localparam int unsigned TIER_FAST_URGENT = 2;
  localparam int unsigned TIER_SLOW = 3;  // 1G: urgent lanes, express starts
  localparam int unsigned TIER_OTHER = 4;
  localparam int unsigned TIER_HOST = 5;
  localparam int unsigned NUM_TIERS = 6;

  // LANE STATE
  logic [NUM_TX_LANES-1:0] act_valid_q;  // reserved at dequeue
  logic [NUM_TX_LANES-1:0] act_ready_q;  // copy loaded
  mtn_pkg::copy_t [NUM_TX_LANES-1:0] act_copy_q;
  mtn_pkg::class_t [NUM_TX_LANES-1:0] act_class_q;
  mtn_pkg::cell_t [NUM_TX_LANES-1:0] req_cell_q;
  logic [NUM_TX_LANES-1:0] req_known_q;
  logic [NUM_TX_LANES-1:0][LEN_W-1:0] req_bytes_q;  // not yet requested
  logic [NUM_TX_LANES-1:0] started_q;
  logic [NUM_TX_LANES-1:0][WORDS_W-1:0] words_out_q;  // requested, not returned
  logic [NUM_TX_LANES-1:0][1:0] cells_out_q;
  logic [NUM_TX_LANES-1:0][LEN_W-1:0] ret_bytes_q;  // not yet returned
  logic [NUM_TX_LANES-1:0] ret_first_q;
  logic [NUM_TX_LANES-1:0] sof_pushed_q;
  logic [NUM_TX_LANES-1:0] ret_second_q;  // next word is word 1
  mtn_pkg::latest_start_t [NUM_TX_LANES-1:0] act_latest_q;
  mtn_pkg::latest_start_t [NUM_TX_LANES-1:0] act_close_q;
  logic [NUM_TX_LANES-1:0] act_return_q;  // the copy came from the returned FIFO
  logic [NUM_TX_LANES-1:0] abort_q;
  logic [NUM_TX_LANES-1:0] space_ok_q;
  logic [NUM_TX_LANES-1:0] urgent_q;

  logic [LANE_INDEX_W-1:0] load_lane_q;

  logic burst_active_q;
  logic [LANE_INDEX_W-1:0] burst_lane_q;
  logic [2:0] burst_left_q;

  logic [NUM_TIERS-1:0][NUM_TX_LANES-1:0] tier_request;
  logic [NUM_TX_LANES-1:0] can_read;
  logic grant_valid;
  logic [LANE_INDEX_W-1:0] grant_lane;
  logic [2:0] grant_tier;
  logic grant;

  logic [NUM_TX_LANES-1:0] finish;
  logic finish_valid;
  logic [LANE_INDEX_W-1:0] finish_lane;

  logic [LANE_INDEX_W-1:0] word_lane;
  logic frame_word;
  logic [LEN_W-1:0] word_bytes;

  function automatic mtn_pkg::port_t port_of(int lane);
    return (lane == HOST_LANE) ? mtn_pkg::port_t'(N_LINE_PORTS) : mtn_pkg::port_t'(lane / 2);
  endfunction

  function automatic logic [WORDS_W-1:0] words_of(logic [LEN_W-1:0] bytes);
    logic [LEN_W-1:0] words;
    words = (bytes + LEN_W'(WORD_BYTES - 1)) >> $clog2(WORD_BYTES);
    return (words > LEN_W'(WORDS_PER_CELL)) ? WORDS_W'(WORDS_PER_CELL) : WORDS_W'(words);
  endfunction

  function automatic logic [LEN_W-1:0] cells_of(logic [LEN_W-1:0] bytes);
    return (bytes + LEN_W'(CELL_BYTES - 1)) >> $clog2(CELL_BYTES);
  endfunction

  function automatic logic [LEVEL_W-1:0] start_words_of(logic [LEN_W-1:0] bytes);
    logic [LEN_W-1:0] words;
    words = (bytes + LEN_W'(WORD_BYTES - 1)) >> $clog2(WORD_BYTES);
    return (words > LEN_W'(START_CELLS * WORDS_PER_CELL)) ?
        LEVEL_W'(START_CELLS * WORDS_PER_CELL) : LEVEL_W'(words);
  endfunction

  // SPACE AND URGENCY
  // Words requested but not yet returned count as already in the FIFO, and
  // SPACE_LAG more words cover the delay of the FIFO's own space count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      space_ok_q <= '0;
      urgent_q   <= '0;
    end else begin
      for (int l = 0; l < NUM_TX_LANES; l++) begin
        logic [LEVEL_W-1:0] free;
        logic [LEVEL_W-1:0] level;
        logic [LEVEL_W-1:0] need;
        logic [LEVEL_W-1:0] low_water;
        logic line_lane;
        line_lane = (l != HOST_LANE);
        free = LEVEL_W'(lane_space_i[l]) - LEVEL_W'(words_out_q[l]);
        level = LEVEL_W'(TX_DEPTH) - free;
        if (started_q[l] || !line_lane) begin
          need = LEVEL_W'(words_of(req_bytes_q[l]));
        end else begin
          need = start_words_of(req_bytes_q[l]);
        end
        low_water = (32'(port_of(l)) >= N_GMII) ? LEVEL_W'(LOW_WATER_XGMII) :
            LEVEL_W'(LOW_WATER_GMII);
        // A copy loaded in this cycle is judged in the next one, because
        // started_q, req_bytes_q and the pending check still describe the
        // copy before it.
        space_ok_q[l] <= !free[LEVEL_W-1] && (free >= need + LEVEL_W'(SPACE_LAG)) &&
            (started_q[l] || !pending_full_i[l]) &&
            !(deq_copy_valid_i && (32'(load_lane_q) == l));
        urgent_q[l] <= line_lane && started_q[l] && (req_bytes_q[l] != '0) &&
            (free[LEVEL_W-1] || (level < low_water));
      end
    end
  end

  // READ REQUESTS
  // Urgent lanes have a frame on the wire and a FIFO below its low-water
  // mark. 10G express starts rank above urgent 10G lanes, but on 1G ports the
  // two share one round robin, since 1G starts ranked first could hold the
  // third cell of a start burst past the two already in the FIFO. A copy of a
  // scheduled class always takes the start rank. Any other express copy takes
  // it only while its pending FIFO is empty, so a lane of back-to-back
  // best-effort copies gets one ranked start per copy sent.
  // A lane that starts a copy gets its first START_CELLS cells in consecutive
  // slots, and no other copy starts meanwhile.
  //
  // A preemptable copy starts only once the express copy of its port has
  // its first word in the FIFO. Admission of the express copy counted the
  // preemptable copies selected before it, and a later one must not reach
  // the MAC first and hold the wire.
  logic [NUM_TX_LANES-1:0] express_waits;
  logic [NUM_TX_LANES-1:0] start_ranked;

  always_comb begin
    for (int l = 0; l < NUM_TX_LANES; l++) begin
      start_ranked[l] = pending_empty_i[l] || sched_classes_i[act_class_q[l]];
    end
  end

  always_comb begin
    express_waits = '0;
    for (int l = 1; l < NUM_LINE_LANES; l += 2) begin
      express_waits[l] = act_valid_q[l-1] && !sof_pushed_q[l-1] && !abort_q[l-1];
    end
  end

  always_comb begin
    tier_request = '0;
    for (int l = 0; l < NUM_TX_LANES; l++) begin
      logic xgmii;
      logic express_start;
      xgmii = (l != HOST_LANE) && (32'(port_of(l)) >= N_GMII);
      express_start = (l != HOST_LANE) && (l % 2 == 0) && !started_q[l] && !burst_active_q &&
          start_ranked[l];
      can_read[l] = act_ready_q[l] && !abort_q[l] && !port_blocked_i[port_of(l)] &&
          (req_bytes_q[l] != '0) && req_known_q[l] && space_ok_q[l] &&
          (started_q[l] || !express_waits[l]);
      if (can_read[l]) begin
        if (burst_active_q && (32'(burst_lane_q) == l)) begin
          tier_request[TIER_BURST][l] = 1'b1;
        end
        if (l == HOST_LANE) begin
          tier_request[TIER_HOST][l] = 1'b1;
        end else if (xgmii && express_start) begin
          tier_request[TIER_FAST_START][l] = 1'b1;
        end else if (xgmii && urgent_q[l]) begin
          tier_request[TIER_FAST_URGENT][l] = 1'b1;
        end else if (urgent_q[l] || express_start) begin
          tier_request[TIER_SLOW][l] = 1'b1;
        end else if (started_q[l] || !burst_active_q) begin
          tier_request[TIER_OTHER][l] = 1'b1;
        end
      end
    end
  end

  mtn_egr_arbiter #(
      .WIDTH(NUM_TX_LANES),
      .TIERS(NUM_TIERS)
  ) u_read_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (tier_request),
      .advance_i    (rd_slot_i),
      .grant_valid_o(grant_valid),
      .grant_index_o(grant_lane),
      .grant_tier_o (grant_tier)
  );

  assign grant          = rd_slot_i && grant_valid;
  assign rd_req_valid_o = grant;
  assign rd_req_cell_o  = req_cell_q[grant_lane];
  assign rd_req_lane_o  = mtn_pkg::lane_t'(grant_lane);

  // START BURST
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_active_q <= 1'b0;
      burst_lane_q   <= '0;
      burst_left_q   <= '0;
    end else if (rd_slot_i) begin
      logic [LEN_W-1:0] cells;
      cells = cells_of(req_bytes_q[grant_lane]);
      if (grant && !started_q[grant_lane] && (32'(grant_lane) != HOST_LANE) &&
          (cells > 1) && (START_CELLS > 1)) begin
        burst_active_q <= 1'b1;
        burst_lane_q   <= grant_lane;
        burst_left_q   <= (cells > LEN_W'(START_CELLS)) ? 3'(START_CELLS - 1) : 3'(cells - 1);
      end else if (burst_active_q && grant && (grant_lane == burst_lane_q)) begin
        burst_left_q   <= burst_left_q - 1'b1;
        burst_active_q <= (burst_left_q > 3'd1);
      end else begin
        burst_active_q <= 1'b0;
      end
    end
  end

  // RETURNED WORDS
  assign word_lane  = LANE_INDEX_W'(rd_word_lane_i);
  assign word_bytes = ret_bytes_q[word_lane];
  assign frame_word = rd_word_valid_i && (word_bytes != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_valid_o  <= '0;
      push_word_o   <= '0;
      pend_valid_o  <= 1'b0;
      pend_lane_o   <= '0;
      pend_copy_o   <= '0;
      pend_class_o  <= '0;
      pend_close_o  <= '0;
      pend_return_o <= 1'b0;
    end else begin
      logic push;
      push = frame_word && !port_blocked_i[port_of(int'(word_lane))] && !abort_q[word_lane];
      push_valid_o <= '0;
      push_valid_o[word_lane] <= push;
      pend_valid_o <= push && ret_first_q[word_lane];
      if (frame_word) begin
        push_word_o.sof <= ret_first_q[word_lane];
        push_word_o.eof <= (word_bytes <= LEN_W'(WORD_BYTES));
        push_word_o.last_bytes <= (word_bytes <= LEN_W'(WORD_BYTES)) ? 4'(word_bytes - 1'b1) : 4'hf;
        push_word_o.data <= rd_word_i;
        if (ret_first_q[word_lane]) begin
          push_word_o.side <= 64'(act_copy_q[word_lane].edit);
        end else if (ret_second_q[word_lane]) begin
          push_word_o.side <= 64'(act_latest_q[word_lane]);
        end else begin
          push_word_o.side <= '0;
        end
        pend_lane_o   <= mtn_pkg::lane_t'(word_lane);
        pend_copy_o   <= act_copy_q[word_lane];
        pend_class_o  <= act_class_q[word_lane];
        pend_close_o  <= act_close_q[word_lane];
        pend_return_o <= act_return_q[word_lane];
      end
    end
  end

  // COPY DONE OR ABORTED
  // A copy finishes once every cell is back. An aborted copy waits for its
  // cells in flight, so the store never frees a cell that is still read.
  // The lowest finishing lane goes first. Its release flag is found from a
  // one-hot mask rather than through its index, because the flag feeds the
  // event selection of the tx tracker in the same cycle.
  logic [NUM_TX_LANES-1:0] finish_first;
  logic [NUM_TX_LANES-1:0] self_release;

  // An aborted copy with no word in its FIFO gives its own drop event, so it
  // waits while the statistics input has no room.
  always_comb begin
    for (int l = 0; l < NUM_TX_LANES; l++) begin
      finish[l] = act_ready_q[l] && (cells_out_q[l] == '0) &&
          (abort_q[l] || ((req_bytes_q[l] == '0) && (ret_bytes_q[l] == '0))) &&
          !(abort_q[l] && !sof_pushed_q[l] && !event_ready_i);
      self_release[l] = (l == HOST_LANE) || !sof_pushed_q[l];
    end
    finish_valid = |finish;
    for (int l = 0; l < NUM_TX_LANES; l++) begin
      logic below;
      below = 1'b0;
      for (int k = 0; k < l; k++) begin
        below = below | finish[k];
      end
      finish_first[l] = finish[l] && !below;
    end
    finish_lane = '0;
    for (int l = 0; l < NUM_TX_LANES; l++) begin
      finish_lane = finish_lane | (finish_first[l] ? LANE_INDEX_W'(l) : '0);
    end
  end

  // A line copy whose first word reached its FIFO is released by the tx
  // tracker once its record is back, because a late copy keeps its cells.
  assign rel_claim_o = |(finish_first & self_release);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_valid_o   <= 1'b0;
      rel_o         <= '0;
      drop_valid_o  <= 1'b0;
      drop_lane_o   <= '0;
      drop_class_o  <= '0;
      drop_copy_o   <= '0;
      drop_return_o <= 1'b0;
    end else begin
      rel_valid_o  <= rel_claim_o;
      drop_valid_o <= finish_valid && abort_q[finish_lane] && !sof_pushed_q[finish_lane];
      if (finish_valid) begin
        rel_o.head <= act_copy_q[finish_lane].head;
        rel_o.port <= port_of(int'(finish_lane));
        rel_o.tclass <= act_class_q[finish_lane];
        drop_lane_o <= mtn_pkg::lane_t'(finish_lane);
        drop_class_o <= act_class_q[finish_lane];
        drop_copy_o <= act_copy_q[finish_lane];
        drop_return_o <= act_return_q[finish_lane];
      end
    end
  end

  always_comb begin
    abort_busy_o = '0;
    for (int l = 0; l < NUM_TX_LANES; l++) begin
      abort_busy_o[port_of(l)] = abort_busy_o[port_of(l)] | abort_q[l];
    end
  end

  // LANE UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_lane_q <= '0;
    end else if (deq_valid_i) begin
      load_lane_q <= LANE_INDEX_W'(deq_lane_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_valid_q  <= '0;
      act_ready_q  <= '0;
      act_copy_q   <= '0;
      act_class_q  <= '0;
      req_cell_q   <= '0;
      req_known_q  <= '0;
      req_bytes_q  <= '0;
      started_q    <= '0;
      words_out_q  <= '0;
      cells_out_q  <= '0;
      ret_bytes_q  <= '0;
      ret_first_q  <= '0;
      sof_pushed_q <= '0;
      ret_second_q <= '0;
      act_latest_q <= '0;
      act_close_q  <= '0;
      act_return_q <= '0;
      abort_q      <= '0;
    end else begin
      for (int l = 0; l < NUM_TX_LANES; l++) begin
        logic granted;
        logic returned;
        logic [WORDS_W-1:0] words_add;
        granted   = grant && (32'(grant_lane) == l);
        returned  = frame_word && (32'(word_lane) == l);
        words_add = granted ? words_of(req_bytes_q[l]) : '0;

        // dequeue and load
        if (deq_valid_i && (32'(deq_lane_i) == l)) begin
          act_valid_q[l]  <= 1'b1;
          act_class_q[l]  <= deq_class_i;
          act_return_q[l] <= deq_return_i;
        end
        if (deq_copy_valid_i && (32'(load_lane_q) == l)) begin
          act_ready_q[l]  <= 1'b1;
          act_copy_q[l]   <= deq_copy_i;
          req_cell_q[l]   <= deq_copy_i.head;
          req_known_q[l]  <= 1'b1;
          req_bytes_q[l]  <= deq_copy_i.edit.length;
          ret_bytes_q[l]  <= deq_copy_i.edit.length;
          ret_first_q[l]  <= 1'b1;
          ret_second_q[l] <= 1'b0;
          act_latest_q[l] <= '0;
          act_close_q[l]  <= '0;
          started_q[l]    <= 1'b0;
          sof_pushed_q[l] <= 1'b0;
        end

        if (latest_valid_i && (32'(latest_lane_i) == l)) begin
          act_latest_q[l] <= latest_i;
          act_close_q[l]  <= close_i;
        end

        // grant
        if (granted) begin
          req_bytes_q[l] <= (req_bytes_q[l] > LEN_W'(CELL_BYTES)) ?
              req_bytes_q[l] - LEN_W'(CELL_BYTES) : '0;
          req_known_q[l] <= 1'b0;
          started_q[l] <= 1'b1;
        end

        // returned words
        if (rd_word_valid_i && (32'(word_lane) == l) && (rd_word_index_i == 2'd0) &&
            (req_bytes_q[l] != '0)) begin
          req_cell_q[l]  <= rd_next_i;
          req_known_q[l] <= 1'b1;
        end
        if (returned) begin
          ret_bytes_q[l] <= (ret_bytes_q[l] > LEN_W'(WORD_BYTES)) ?
              ret_bytes_q[l] - LEN_W'(WORD_BYTES) : '0;
          ret_first_q[l] <= 1'b0;
          ret_second_q[l] <= ret_first_q[l];
          if (port_blocked_i[port_of(l)] || abort_q[l]) begin
            abort_q[l] <= 1'b1;
          end else if (ret_first_q[l]) begin
            sof_pushed_q[l] <= 1'b1;
          end
        end
        words_out_q[l] <= words_out_q[l] + words_add - WORDS_W'(returned);
        cells_out_q[l] <= cells_out_q[l] + 2'(granted) -
            2'(rd_word_valid_i && (32'(word_lane) == l) && (rd_word_index_i == 2'd3));

        // flush
        if (l != HOST_LANE) begin
          if (tx_flush_i[l/2] && act_valid_q[l]) begin
            abort_q[l] <= 1'b1;
          end
        end

        // done
        if (finish_valid && (32'(finish_lane) == l)) begin
          act_valid_q[l] <= 1'b0;
          act_ready_q[l] <= 1'b0;
          abort_q[l]     <= 1'b0;
        end
      end
    end
  end

  assign lane_idle_o = ~act_valid_q;

  // CHECKS
  `MTN_ASSERT_NEVER(WordForIdleLane, rd_word_valid_i && !act_ready_q[word_lane], clk_i, rst_ni)
  `MTN_ASSERT_NEVER(LoadWithoutReserve,
                    deq_copy_valid_i && !(act_valid_q[load_lane_q] && !act_ready_q[load_lane_q]),
                    clk_i, rst_ni)
  `MTN_ASSERT_NEVER(DequeueBusyLane, deq_valid_i && act_valid_q[LANE_INDEX_W'(deq_lane_i)], clk_i,
                    rst_ni)
  `MTN_ASSERT_NEVER(
      ShortCopy, deq_copy_valid_i && (deq_copy_i.edit.length < LEN_W'(mtn_pkg::MIN_FRAME_BYTES)),
      clk_i, rst_ni)
  `MTN_ASSERT_NEVER(TooManyCellsOut, grant && (cells_out_q[grant_lane] == 2'd2), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(PendingOverflow, pend_valid_o && pending_full_i[pend_lane_o[LANE_INDEX_W-1:0]],
                    clk_i, rst_ni)
  `MTN_ASSERT_NEVER(StartWithPendingFull,
                    grant && !started_q[grant_lane] && pending_full_i[grant_lane], clk_i, rst_ni)
  `MTN_ASSERT_NEVER(LatestAfterWords, latest_valid_i && !ret_first_q[LANE_INDEX_W'(latest_lane_i)],
                    clk_i, rst_ni)
  `MTN_ASSERT(ClaimMatchesLane, rel_claim_o == (finish_valid && self_release[finish_lane]), clk_i,
              rst_ni)
  `MTN_ASSERT_NEVER(
      DropWhileHeld,
      finish_valid && abort_q[finish_lane] && !sof_pushed_q[finish_lane] && !event_ready_i, clk_i,
      rst_ni)
  `MTN_COVER(BurstServed, burst_active_q && grant && (grant_tier == 3'(TIER_BURST)), clk_i, rst_ni)
  `MTN_COVER(FastStartServed, grant && (grant_tier == 3'(TIER_FAST_START)), clk_i, rst_ni)
  `MTN_COVER(FastUrgentServed, grant && (grant_tier == 3'(TIER_FAST_URGENT)), clk_i, rst_ni)
  `MTN_COVER(SlowServed, grant && (grant_tier == 3'(TIER_SLOW)), clk_i, rst_ni)
  `MTN_COVER(
      ExpressStartAsOther,
      grant && (grant_tier == 3'(TIER_OTHER)) && !started_q[grant_lane] && (grant_lane[0] == 1'b0) && !start_ranked[grant_lane],
      clk_i, rst_ni)
  `MTN_ASSERT_NEVER(StartRankWithPending,
                    grant && (grant_tier == 3'(TIER_FAST_START)) && !start_ranked[grant_lane],
                    clk_i, rst_ni)
  `MTN_ASSERT_NEVER(
      SlowStartWithPending,
      grant && (grant_tier == 3'(TIER_SLOW)) && !started_q[grant_lane] && !start_ranked[grant_lane],
      clk_i, rst_ni)
  `MTN_COVER(ScheduledStartWithPending,
             grant && (grant_tier == 3'(TIER_FAST_START)) && !pending_empty_i[grant_lane], clk_i,
             rst_ni)
  `MTN_ASSERT_NEVER(
      StartDuringBurst,
      grant && burst_active_q && (grant_lane != burst_lane_q) && !started_q[grant_lane] && (32'(grant_lane) != HOST_LANE),
      clk_i, rst_ni)

endmodule
