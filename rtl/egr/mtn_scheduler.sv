// Strict-priority selection per tx lane with a credit-based shaper per class.

`include "mtn_assert.svh"

module mtn_scheduler #(
    parameter int unsigned N_LINE_PORTS = 10,
    parameter int unsigned N_QENTRIES = 4096,
    localparam int unsigned NUM_PORTS = N_LINE_PORTS + 1,
    localparam int unsigned NUM_CLASSES = mtn_pkg::NUM_CLASSES,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned NUM_TX_LANES = 2 * N_LINE_PORTS + 1,
    localparam int unsigned QUEUE_W = mtn_pkg::PORT_W + mtn_pkg::CLASS_W,
    localparam int unsigned LENGTH_W = $clog2(N_QENTRIES + 1),
    localparam int unsigned CREDIT_W = 40,
    localparam int unsigned BOUND_W = 23,
    localparam int unsigned WIRE_W = 12
) (
    input logic clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [NUM_QUEUES-1:0][LENGTH_W-1:0] queue_length_i,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] gate_open_i,
    input logic [NUM_PORTS-1:0] port_blocked_i,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] preempt_map_i,  // 1: preemptable lane
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] cbs_enable_i,
    input logic [NUM_QUEUES-1:0][31:0] idle_slope_i,
    input logic [NUM_QUEUES-1:0][BOUND_W-1:0] hi_credit_i,
    input logic [NUM_QUEUES-1:0][BOUND_W-1:0] lo_credit_i,
    output logic [NUM_QUEUES-1:0][CREDIT_W-1:0] credit_o,
    input logic [NUM_TX_LANES-1:0] lane_idle_i,  // lane takes a copy
    // dequeue
    output logic deq_valid_o,
    output logic [QUEUE_W-1:0] deq_queue_o,
    output mtn_pkg::lane_t deq_lane_o,
    input logic deq_copy_valid_i,
    input mtn_pkg::len_t deq_wire_length_i,
    // selected wire bytes, for the projection
    output logic sel_valid_o,
    output mtn_pkg::port_t sel_port_o,
    output logic [WIRE_W-1:0] sel_bytes_o
);

  localparam int unsigned HOST_LANE = 2 * N_LINE_PORTS;
  localparam int unsigned MIN_WIRE_BYTES = mtn_pkg::MIN_FRAME_BYTES;
  localparam int unsigned WIRE_OVERHEAD = 24;  // preamble and SFD, FCS, IFG
  localparam int unsigned LANE_INDEX_W = $clog2(NUM_TX_LANES);

  logic [NUM_QUEUES-1:0] cbs_eligible;
  logic [NUM_QUEUES-1:0] charge;
  logic [NUM_TX_LANES-1:0][NUM_CLASSES-1:0] lane_eligible;
  logic [NUM_TX_LANES-1:0][mtn_pkg::CLASS_W-1:0] lane_class;
  logic [2:0][NUM_TX_LANES-1:0] lane_request;
  logic grant_valid;
  logic [LANE_INDEX_W-1:0] grant_lane;
  logic [1:0] grant_tier;
  logic last_valid_q;
  logic [QUEUE_W-1:0] last_queue_q;
  logic [WIRE_W-1:0] wire_bytes;

  // ELIGIBILITY
  // A class is eligible on its lane when its queue holds a copy, its gate
  // is open and its credit is not negative. The highest class wins.
  always_comb begin
    lane_eligible = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int   q;
        logic ready;
        q = p * NUM_CLASSES + c;
        ready = (queue_length_i[q] != '0) && gate_open_i[p][c] && cbs_eligible[q] &&
            !port_blocked_i[p] && !(last_valid_q && (32'(last_queue_q) == q));
        if (p == N_LINE_PORTS) begin
          lane_eligible[HOST_LANE][c] = ready;
        end else begin
          lane_eligible[2*p+int'(preempt_map_i[p][c])][c] = ready;
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_TX_LANES; l++) begin
      lane_class[l] = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (lane_eligible[l][c]) begin
          lane_class[l] = mtn_pkg::CLASS_W'(c);
        end
      end
    end
  end

  // DEQUEUE ARBITER
  // One dequeue per cycle, express lanes first, then preemptable, then host.
  always_comb begin
    lane_request = '0;
    for (int l = 0; l < NUM_TX_LANES; l++) begin
      logic wants;
      wants = lane_idle_i[l] && (|lane_eligible[l]);
      if (l == HOST_LANE) begin
        lane_request[2][l] = wants;
      end else begin
        lane_request[l%2][l] = wants;
      end
    end
  end

  mtn_egr_arbiter #(
      .WIDTH(NUM_TX_LANES),
      .TIERS(3)
  ) u_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (lane_request),
      .advance_i    (1'b1),
      .grant_valid_o(grant_valid),
      .grant_index_o(grant_lane),
      .grant_tier_o (grant_tier)
  );

  assign deq_valid_o = grant_valid;
  assign deq_lane_o  = mtn_pkg::lane_t'(grant_lane);
  always_comb begin
    mtn_pkg::port_t port;
    port = (32'(grant_lane) == HOST_LANE) ? mtn_pkg::port_t'(N_LINE_PORTS)
                                           : mtn_pkg::port_t'(grant_lane >> 1);
    deq_queue_o = {port, lane_class[grant_lane]};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_queue_q <= '0;
    end else begin
      last_valid_q <= grant_valid;
      if (grant_valid) begin
        last_queue_q <= deq_queue_o;
      end
    end
  end

  // CHARGE AT SELECTION
  // The copy's wire bytes are known once its entry has been read.
  always_comb begin
    logic [WIRE_W-1:0] frame_bytes;
    frame_bytes = WIRE_W'(deq_wire_length_i);
    if (frame_bytes < WIRE_W'(MIN_WIRE_BYTES)) begin
      frame_bytes = WIRE_W'(MIN_WIRE_BYTES);
    end
    wire_bytes = frame_bytes + WIRE_W'(WIRE_OVERHEAD);
  end

  always_comb begin
    charge = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      charge[q] = deq_copy_valid_i && (32'(last_queue_q) == q);
    end
  end

  assign sel_valid_o = deq_copy_valid_i;
  assign sel_port_o  = mtn_pkg::port_t'(last_queue_q >> mtn_pkg::CLASS_W);
  assign sel_bytes_o = wire_bytes;

  // SHAPERS
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_cbs
    mtn_cbs #(
        .CREDIT_W(CREDIT_W),
        .BOUND_W (BOUND_W),
        .CHARGE_W(WIRE_W)
    ) u_cbs (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .enable_i      (cbs_enable_i[q/NUM_CLASSES][q%NUM_CLASSES]),
        .idle_slope_i  (idle_slope_i[q]),
        .hi_credit_i   (hi_credit_i[q]),
        .lo_credit_i   (lo_credit_i[q]),
        .backlog_i     (queue_length_i[q] != '0),
        .charge_valid_i(charge[q]),
        .charge_bytes_i(wire_bytes),
        .eligible_o    (cbs_eligible[q]),
        .credit_o      (credit_o[q])
    );
  end

  `MTN_ASSERT(CopyFollowsDequeue, deq_copy_valid_i == $past(deq_valid_o), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(DequeueIdleLane, deq_valid_o && !lane_idle_i[grant_lane], clk_i, rst_ni)
  `MTN_ASSERT_NEVER(WireTooLong,
                    deq_copy_valid_i && (32'(deq_wire_length_i) > mtn_pkg::MAX_FRAME_BYTES + 8),
                    clk_i, rst_ni)
  `MTN_ASSERT(HostTierHostLane,
              deq_valid_o && (grant_tier == 2'd2) |-> (32'(grant_lane) == HOST_LANE), clk_i, rst_ni)

endmodule
