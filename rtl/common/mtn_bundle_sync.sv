// Bundled-data crossing with a toggle request and a toggle acknowledge.

`include "mtn_assert.svh"

module mtn_bundle_sync #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             src_clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertion macros sample the reset in their disable condition.
    input  logic             src_rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic             src_valid_i,
    input  logic [WIDTH-1:0] src_data_i,
    output logic             src_ready_o,
    input  logic             dst_clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertion macros sample the reset in their disable condition.
    input  logic             dst_rst_ni,
    // verilator lint_on SYNCASYNCNET
    output logic             dst_valid_o,
    output logic [WIDTH-1:0] dst_data_o
);

  // SOURCE SIDE
  // The held word carries a marker bit that only a real transfer sets. A source
  // reset clears it together with the request, so an edge caused only by the
  // reset is dropped. The transfer in flight across a source reset can still
  // be lost or delivered twice, which is harmless for the state it carries.
  logic             src_alive_q;
  logic             src_request_q;
  logic             src_marked_q;
  logic [WIDTH-1:0] src_data_q;
  logic             src_acknowledge;
  logic             src_start;

  assign src_ready_o = src_alive_q && (src_request_q == src_acknowledge);
  assign src_start   = src_valid_i && src_ready_o;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_alive_q   <= 1'b0;
      src_request_q <= 1'b0;
      src_marked_q  <= 1'b0;
      src_data_q    <= '0;
    end else begin
      src_alive_q <= 1'b1;
      if (src_start) begin
        src_request_q <= !src_request_q;
        src_marked_q  <= 1'b1;
        src_data_q    <= src_data_i;
      end
    end
  end

  // DESTINATION SIDE
  // After its own reset the destination waits until its synchronizer shows
  // the true request level and adopts that level without a pulse. A transfer
  // in flight across the reset is dropped, never delivered stale.
  localparam int unsigned ARM_CYCLES = 3;

  logic                            dst_request;
  logic                            dst_seen_q;
  logic [$clog2(ARM_CYCLES+1)-1:0] dst_arm_q;
  logic                            dst_armed;
  logic                            dst_edge;
  logic                            dst_valid_q;
  logic [               WIDTH-1:0] dst_data_q;

  mtn_sync_2ff #(
      .WIDTH(1)
  ) u_request_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_request_q),
      .q_o   (dst_request)
  );

  assign dst_armed = (dst_arm_q == ARM_CYCLES[$bits(dst_arm_q)-1:0]);
  assign dst_edge  = dst_armed && (dst_request != dst_seen_q);

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_arm_q   <= '0;
      dst_seen_q  <= 1'b0;
      dst_valid_q <= 1'b0;
      dst_data_q  <= '0;
    end else begin
      dst_valid_q <= 1'b0;
      if (!dst_armed) begin
        dst_arm_q <= dst_arm_q + 1'b1;
        if (dst_arm_q == ARM_CYCLES[$bits(dst_arm_q)-1:0] - 1'b1) begin
          dst_seen_q <= dst_request;
        end
      end else if (dst_edge) begin
        dst_seen_q <= dst_request;
        if (src_marked_q) begin
          dst_valid_q <= 1'b1;
          dst_data_q  <= src_data_q;
        end
      end
    end
  end

  assign dst_valid_o = dst_valid_q;
  assign dst_data_o  = dst_data_q;

  // ACKNOWLEDGE
  mtn_sync_2ff #(
      .WIDTH(1)
  ) u_acknowledge_sync (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_seen_q),
      .q_o   (src_acknowledge)
  );

  `MTN_ASSERT_KNOWN(SourceValidKnown, src_valid_i, src_clk_i, src_rst_ni)
  `MTN_ASSERT(SourceHeldWhileBusy, !src_ready_o && src_alive_q |=> $stable(src_data_q)
                                   || !src_alive_q, src_clk_i, src_rst_ni)
  `MTN_ASSERT_NEVER(PulseBeforeArmed, dst_valid_q && $past(!dst_armed), dst_clk_i, dst_rst_ni)

endmodule
