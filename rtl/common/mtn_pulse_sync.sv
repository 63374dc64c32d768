// Pulse synchronizer over a toggle level.

`include "mtn_assert.svh"

module mtn_pulse_sync (
    input  logic src_clk_i,
    input  logic src_rst_ni,
    input  logic src_pulse_i,
    input  logic dst_clk_i,
    input  logic dst_rst_ni,
    output logic dst_pulse_o
);

  // SOURCE TOGGLE
  logic src_toggle_q;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_toggle_q <= 1'b0;
    end else if (src_pulse_i) begin
      src_toggle_q <= !src_toggle_q;
    end
  end

  // DESTINATION EDGE
  logic dst_toggle;
  logic dst_toggle_q;

  mtn_sync_2ff #(
      .WIDTH(1)
  ) u_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_toggle_q),
      .q_o   (dst_toggle)
  );

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_toggle_q <= 1'b0;
    end else begin
      dst_toggle_q <= dst_toggle;
    end
  end

  assign dst_pulse_o = dst_toggle ^ dst_toggle_q;

  `MTN_ASSERT_KNOWN(PulseKnown, dst_pulse_o, dst_clk_i, dst_rst_ni)
  `MTN_ASSERT_KNOWN(SourceKnown, src_pulse_i, src_clk_i, src_rst_ni)

endmodule
