// Counter increments gathered in a line domain and carried to the core.

`include "mtn_assert.svh"

module mtn_mac_count_link #(
    parameter int unsigned EVENTS  = 4,
    parameter int unsigned STEP_W  = 8,  // saturating increment per transfer
    parameter int unsigned OCTET_W = 16
) (
    input  logic                           line_clk_i,
    input  logic                           line_rst_ni,
    input  logic [ EVENTS-1:0]             events_i,
    input  logic [OCTET_W-1:0]             octets_i,
    input  logic                           core_clk_i,
    input  logic                           core_rst_ni,
    output logic                           step_valid_o,
    output logic [ EVENTS-1:0][STEP_W-1:0] steps_o,
    output logic [OCTET_W+3:0]             octets_o
);

  localparam int unsigned OCTET_SUM_W = OCTET_W + 4;

  // LINE SIDE
  // Increments accumulate until the crossing is free. A transfer takes the
  // whole sum and the same cycle starts the next one from this cycle's events.
  logic [     EVENTS-1:0][STEP_W-1:0] sum_q;
  logic [     EVENTS-1:0][STEP_W-1:0] sum_d;
  logic [OCTET_SUM_W-1:0]             octet_sum_q;
  logic [OCTET_SUM_W-1:0]             octet_sum_d;
  logic                               send_ready;
  logic                               send;
  logic                               pending;
  logic                               offer;
  logic                               core_alive;  // core out of reset, line clock
  logic                               sum_rst_n;

  // Hold the sums from the start of a core reset until two line clocks after
  // it ends. The destination drops a transfer that meets its reset or its
  // first three cycles after it, and the line clocks are slow enough that two
  // of them cover those three core cycles.
  mtn_reset_sync u_core_reset (
      .clk_i (line_clk_i),
      .rst_ni(core_rst_ni),
      .rst_no(core_alive)
  );

  // The sums and the source side of the crossing are cleared only while the
  // line domain and the core are both in reset. A line reset alone keeps the
  // increments of frames that ended before it, and the transfer in flight.
  // Both inputs rise on a line clock edge, so the release is synchronous.
  assign sum_rst_n = line_rst_ni || core_alive;

  assign pending = (sum_q != '0) || (octet_sum_q != '0);
  assign offer = pending && core_alive;
  assign send = offer && send_ready;

  always_comb begin
    for (int index = 0; index < EVENTS; index++) begin
      if (send) begin
        sum_d[index] = STEP_W'(events_i[index]);
      end else if (sum_q[index] == '1) begin
        sum_d[index] = sum_q[index];
      end else begin
        sum_d[index] = sum_q[index] + STEP_W'(events_i[index]);
      end
    end
    if (send) begin
      octet_sum_d = OCTET_SUM_W'(octets_i);
    end else begin
      octet_sum_d = octet_sum_q + OCTET_SUM_W'(octets_i);
    end
  end

  always_ff @(posedge line_clk_i or negedge sum_rst_n) begin
    if (!sum_rst_n) begin
      sum_q       <= '0;
      octet_sum_q <= '0;
    end else begin
      sum_q       <= sum_d;
      octet_sum_q <= octet_sum_d;
    end
  end

  // CROSSING
  mtn_bundle_sync #(
      .WIDTH(EVENTS * STEP_W + OCTET_SUM_W)
  ) u_sync (
      .src_clk_i  (line_clk_i),
      .src_rst_ni (sum_rst_n),
      .src_valid_i(offer),
      .src_data_i ({sum_q, octet_sum_q}),
      .src_ready_o(send_ready),
      .dst_clk_i  (core_clk_i),
      .dst_rst_ni (core_rst_ni),
      .dst_valid_o(step_valid_o),
      .dst_data_o ({steps_o, octets_o})
  );

  `MTN_ASSERT_NEVER(OctetSumWraps, !send && (octet_sum_d < octet_sum_q), line_clk_i, sum_rst_n)
  // The sources are cleared by the line reset, so from its second edge on
  // they give no increment. The first edge is left out because a reset held
  // from power-up clears them only there.
  `MTN_ASSERT(EventUnderLineReset,
              (!line_rst_ni ##1 !line_rst_ni) |-> ((events_i == '0) && (octets_i == '0)),
              line_clk_i, sum_rst_n)

endmodule
