// Write side of the store: ingress lanes, write slots, cell writes and frame headers.

`include "mtn_assert.svh"

module mtn_write_side
  import mtn_pkg::*;
  import mtn_store_pkg::*;
#(
    parameter int unsigned N_LINE_PORTS = 10,
    parameter int unsigned N_GMII = 8,
    parameter int unsigned N_LANES = 2 * N_LINE_PORTS + 1,
    localparam int unsigned N_PORTS = N_LINE_PORTS + 1
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic            enable_i,
    input logic      [1:0] phase_i,
    input ptp_time_t       now_i,

    // LANES
    input  logic       [     N_LANES-1:0] lane_valid_i,
    input  lane_word_t [     N_LANES-1:0] lane_word_i,
    output logic       [     N_LANES-1:0] lane_ready_o,
    input  logic       [N_LINE_PORTS-1:0] rx_flush_i,

    // ADMISSION
    input  logic                                          pool_room_i,
    input  logic       [    N_PORTS-1:0][NUM_CLASSES-1:0] res_room_i,
    input  logic       [NUM_CLASSES-1:0]                  sched_i,
    output logic                                          charge_valid_o,
    output charge_e                                       charge_o,
    output port_mask_t                                    charge_dest_o,
    output class_t                                        charge_class_o,

    // FREE LIST AND LINKS
    input  logic  free_ok_i,
    input  cell_t free_head_i,
    output logic  pop_o,
    output logic  pop_line_o,
    output port_t pop_port_o,
    output logic  link_we_o,
    output cell_t link_addr_o,
    output cell_t link_data_o,

    // CELL BUFFER
    output logic               buf_we_o,
    output cell_t              buf_cell_o,
    output logic  [WORD_W-1:0] buf_data_o,

    // HEADERS AND DECISIONS
    output logic                                      hdr_valid_o,
    output hdr_req_t                                  hdr_o,
    input  logic                                      dec_valid_i,
    input  decision_t                                 dec_i,
    output logic      [N_LANES-1:0][LANE_FRAME_W-1:0] dec_slot_o,

    // COMMIT
    output logic       [N_LANES-1:0]                   rec_ready_o,
    output frame_rec_t [N_LANES-1:0]                   rec_o,
    output logic       [N_LANES-1:0][LANE_FRAME_W-1:0] rec_slot_o,
    input  logic       [N_LANES-1:0]                   rec_pop_i,

    // COUNTERS
    output logic [N_LINE_PORTS-1:0][3:0] lost_o,
    output logic [        LANE_W:0]      truncations_o
);

  localparam int unsigned HOST_LANE = 2 * N_LINE_PORTS;
  localparam int unsigned LANE_IDX_W = $clog2(N_LANES);

  // LANE ARRAYS
  logic          [       N_LANES-1:0]             head_valid;
  lane_word_t    [       N_LANES-1:0]             head_word;
  ts_t           [       N_LANES-1:0]             head_ts;
  logic          [       N_LANES-1:0]             pop;
  logic          [       N_LANES-1:0]             res_room;
  logic          [       N_LANES-1:0]             slot_busy;
  logic          [       N_LANES-1:0]             request;
  charge_e       [       N_LANES-1:0]             charge;
  logic          [       N_LANES-1:0]             first;
  cell_t         [       N_LANES-1:0]             tail;
  logic          [       N_LANES-1:0]             cell_done;
  logic          [       N_LANES-1:0]             dec_strobe;
  cell_t         [       N_LANES-1:0]             dec_head;
  port_mask_t    [       N_LANES-1:0]             rx_dest;
  class_t        [       N_LANES-1:0]             rx_class;
  logic          [       N_LANES-1:0][       2:0] lost;
  logic          [       N_LANES-1:0]             truncate;

  // SLOT STATE
  logic                                           eval;
  logic                                           grant_valid;
  lane_t                                          grant_lane;
  logic                                           slot_valid_q;
  lane_t                                          slot_lane_q;
  cell_t                                          slot_cell_q;
  charge_e                                        slot_charge_q;
  logic                                           slot_first_q;
  logic                                           slot_ended_q;
  logic                                           slot_pop;
  logic          [WORDS_PER_CELL-1:0][WORD_W-1:0] hdr_words_q;
  logic          [               6:0]             hdr_bytes_q;
  ts_t                                            hdr_ts_q;
  host_tx_meta_t                                  hdr_meta_q;
  logic                                           hdr_valid_q;
  cell_t                                          hdr_head_q;
  lane_t                                          hdr_lane_q;

  logic          [    LANE_IDX_W-1:0]             grant_index;
  logic          [    LANE_IDX_W-1:0]             slot_index;

  assign eval        = enable_i && (phase_i == 2'd3);
  assign grant_index = LANE_IDX_W'(grant_lane);
  assign slot_index  = LANE_IDX_W'(slot_lane_q);

  // DECISION ROUTING
  lane_t dec_lane;
  assign dec_lane = (dec_i.port == port_t'(N_LINE_PORTS)) ? lane_t'(HOST_LANE) : lane_of(
      dec_i.port, dec_i.preempt
  );

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    localparam bit IsHost = (lane == HOST_LANE);

    logic port_flush;
    if (IsHost) begin : g_host
      assign port_flush = 1'b0;
    end else begin : g_line
      assign port_flush = rx_flush_i[lane/2];
    end

    // Reserve room at every destination port of the frame's class
    always_comb begin
      res_room[lane] = sched_i[rx_class[lane]] && (rx_dest[lane] != '0);
      for (int unsigned p = 0; p < N_PORTS; p++) begin
        if (rx_dest[lane][p] && !res_room_i[p][rx_class[lane]]) begin
          res_room[lane] = 1'b0;
        end
      end
    end

    assign slot_busy[lane]  = slot_valid_q && (slot_lane_q == lane_t'(lane));
    assign pop[lane]        = slot_pop && (slot_lane_q == lane_t'(lane));
    assign cell_done[lane]  = slot_busy[lane] && (phase_i == 2'd3);
    assign dec_strobe[lane] = dec_valid_i && (dec_lane == lane_t'(lane));

    mtn_rx_lane #(
        .HOST(IsHost)
    ) u_lane (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .enable_i     (enable_i),
        .now_i        (now_i),
        .lane_valid_i (lane_valid_i[lane]),
        .lane_word_i  (lane_word_i[lane]),
        .lane_ready_o (lane_ready_o[lane]),
        .flush_i      (port_flush),
        .head_valid_o (head_valid[lane]),
        .head_word_o  (head_word[lane]),
        .head_ts_o    (head_ts[lane]),
        .pop_i        (pop[lane]),
        .pool_room_i  (pool_room_i),
        .res_room_i   (res_room[lane]),
        .eval_i       (eval),
        .slot_busy_i  (slot_busy[lane]),
        .request_o    (request[lane]),
        .charge_o     (charge[lane]),
        .first_o      (first[lane]),
        .tail_o       (tail[lane]),
        .cell_done_i  (cell_done[lane]),
        .cell_i       (slot_cell_q),
        .cell_charge_i(slot_charge_q),
        .dec_valid_i  (dec_strobe[lane]),
        .dec_dest_i   (dec_i.dest),
        .dec_class_i  (dec_i.tclass),
        .dec_drop_i   (dec_i.drop != DROP_NONE),
        .dec_slot_o   (dec_slot_o[lane]),
        .dec_head_o   (dec_head[lane]),
        .rx_dest_o    (rx_dest[lane]),
        .rx_class_o   (rx_class[lane]),
        .rec_ready_o  (rec_ready_o[lane]),
        .rec_o        (rec_o[lane]),
        .rec_slot_o   (rec_slot_o[lane]),
        .rec_pop_i    (rec_pop_i[lane]),
        .lost_o       (lost[lane]),
        .truncate_o   (truncate[lane])
    );
  end

  // The host lane is never flushed, and the lanes need only part of a decision.
  logic unused_inputs;
  assign unused_inputs = ^{lost[HOST_LANE], dec_i};

  for (genvar p = 0; p < N_LINE_PORTS; p++) begin : g_lost
    assign lost_o[p] = 4'(lost[2*p]) + 4'(lost[2*p+1]);
  end

  always_comb begin
    truncations_o = '0;
    for (int unsigned lane = 0; lane < N_LANES; lane++) begin
      truncations_o = truncations_o + (LANE_W + 1)'(truncate[lane]);
    end
  end

  // SLOT GRANT
  mtn_slot_arbiter #(
      .N_LINE_PORTS(N_LINE_PORTS),
      .N_GMII      (N_GMII),
      .N_LANES     (N_LANES)
  ) u_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .eval_i       (eval && free_ok_i),
      .request_i    (request),
      .grant_valid_o(grant_valid),
      .grant_lane_o (grant_lane)
  );

  assign pop_o      = grant_valid;
  assign pop_line_o = grant_valid && (grant_lane != lane_t'(HOST_LANE));
  assign pop_port_o = port_t'(grant_lane >> 1);
  // The charge reaches the counters in the next cycle, two cycles ahead of
  // the next grant.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_valid_o <= 1'b0;
      charge_o       <= CHARGE_NONE;
      charge_dest_o  <= '0;
      charge_class_o <= '0;
    end else begin
      charge_valid_o <= grant_valid;
      charge_o       <= charge[grant_index];
      charge_dest_o  <= rx_dest[grant_index];
      charge_class_o <= rx_class[grant_index];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= 1'b0;
      slot_lane_q   <= '0;
      slot_cell_q   <= '0;
      slot_charge_q <= CHARGE_NONE;
      slot_first_q  <= 1'b0;
    end else if (phase_i == 2'd3) begin
      slot_valid_q <= grant_valid;
      if (grant_valid) begin
        slot_lane_q   <= grant_lane;
        slot_cell_q   <= free_head_i;
        slot_charge_q <= charge[grant_index];
        slot_first_q  <= first[grant_index];
      end
    end
  end

  // CELL WRITE
  // Word k of the cell goes to bank k in the cycle of phase k.
  assign slot_pop    = slot_valid_q && !slot_ended_q && head_valid[slot_index];
  assign buf_we_o    = slot_pop;
  assign buf_cell_o  = slot_cell_q;
  assign buf_data_o  = head_word[slot_index].data;

  assign link_we_o   = slot_valid_q && !slot_first_q && (phase_i == 2'd0);
  assign link_addr_o = tail[slot_index];
  assign link_data_o = slot_cell_q;

  // HEADER CAPTURE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_ended_q <= 1'b0;
      hdr_words_q  <= '0;
      hdr_bytes_q  <= '0;
      hdr_ts_q     <= '0;
      hdr_meta_q   <= '0;
      hdr_valid_q  <= 1'b0;
      hdr_head_q   <= '0;
      hdr_lane_q   <= '0;
    end else begin
      hdr_valid_q <= slot_valid_q && slot_first_q && (phase_i == 2'd3);
      if (phase_i == 2'd3) begin
        slot_ended_q <= 1'b0;
        hdr_head_q   <= slot_cell_q;
        hdr_lane_q   <= slot_lane_q;
      end else if (slot_pop && head_word[slot_index].eof) begin
        slot_ended_q <= 1'b1;
      end
      if (slot_pop && slot_first_q) begin
        hdr_words_q[phase_i] <= head_word[slot_index].data;
        if (head_word[slot_index].eof) begin
          hdr_bytes_q <= 7'({phase_i, 4'b0000}) + 7'(head_word[slot_index].last_bytes) + 7'd1;
        end
        if (head_word[slot_index].sof) begin
          hdr_bytes_q <= 7'(CELL_BYTES);
          hdr_ts_q    <= head_ts[slot_index];
          hdr_meta_q  <= head_word[slot_index].side[$bits(host_tx_meta_t)-1:0];
        end
      end
    end
  end

  assign hdr_valid_o = hdr_valid_q;
  assign hdr_o.head = hdr_head_q;
  assign hdr_o.port          = (hdr_lane_q == lane_t'(HOST_LANE)) ? port_t'(N_LINE_PORTS) :
      port_t'(hdr_lane_q >> 1);
  assign hdr_o.preempt = (hdr_lane_q != lane_t'(HOST_LANE)) && hdr_lane_q[0];
  assign hdr_o.header = hdr_words_q;
  assign hdr_o.header_bytes = hdr_bytes_q;
  assign hdr_o.ts = hdr_ts_q;
  assign hdr_o.host = (hdr_lane_q == lane_t'(HOST_LANE)) ? hdr_meta_q : '0;

  // ASSERTIONS
  `MTN_ASSERT(SlotHasWords, slot_valid_q && !slot_ended_q |-> head_valid[slot_index], clk_i, rst_ni)
  `MTN_ASSERT(DecisionMatchesHeader,
              dec_valid_i |-> (dec_i.head == dec_head[LANE_IDX_W'(dec_lane)]), clk_i, rst_ni)
  `MTN_ASSERT(DecisionLaneExists, dec_valid_i |-> (dec_lane < lane_t'(N_LANES)), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(GrantWithoutCell, grant_valid && !free_ok_i, clk_i, rst_ni)

endmodule
