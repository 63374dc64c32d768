// Transmission overrun of sent copies, counted per line port.

`include "mtn_assert.svh"

module mtn_tx_overrun #(
    parameter int unsigned N_LINE_PORTS = 10,
    parameter int unsigned N_GMII = 8,
    localparam int unsigned PORT_INDEX_W = (N_LINE_PORTS > 1) ? $clog2(N_LINE_PORTS) : 1,
    localparam int unsigned WIRE_W = 12
) (
    input logic clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // tx record taken for a pending copy, with the copy's length and close
    input logic record_valid_i,
    input logic [PORT_INDEX_W-1:0] record_port_i,
    // Lane, late flag and the seconds above bit 1 are not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input mtn_pkg::tx_record_t record_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input mtn_pkg::len_t wire_length_i,
    input mtn_pkg::latest_start_t close_i,
    output logic [N_LINE_PORTS-1:0][31:0] overrun_count_o
);

  localparam int unsigned MIN_WIRE_BYTES = mtn_pkg::MIN_FRAME_BYTES;
  localparam int unsigned WIRE_OVERHEAD = 24;

  function automatic logic [WIRE_W-1:0] wire_bytes_of(mtn_pkg::len_t wire_length);
    mtn_pkg::len_t bytes;
    bytes = wire_length;
    if (bytes < mtn_pkg::len_t'(MIN_WIRE_BYTES)) begin
      bytes = mtn_pkg::len_t'(MIN_WIRE_BYTES);
    end
    return WIRE_W'(bytes + mtn_pkg::len_t'(WIRE_OVERHEAD));
  endfunction

  // END OF THE COPY
  // A sent copy overran its gate when its end passes the close that the
  // scheduler saw at selection. A copy sent whole ends its bytes after the
  // SFD past its SFD time, with the wire time rounded up as admission rounds
  // it. A copy sent in fragments ends two line periods after the stamp the
  // MAC took as it ended the last fragment. The sum is taken one stage after
  // its operands, because the wire time of the copy already fills a cycle.
  localparam int unsigned AFTER_W = WIRE_W + 9;
  localparam int unsigned GMII_FRAG_TAIL = 16;  // ns
  localparam int unsigned XGMII_FRAG_TAIL = 13;

  logic overrun1_valid_q;
  logic [PORT_INDEX_W-1:0] overrun1_port_q;
  mtn_pkg::latest_start_t overrun1_close_q;
  logic [1:0] overrun1_sec_q;
  logic [mtn_pkg::EPOCH_W-1:0] overrun1_epoch_q;
  logic [mtn_pkg::NS_W-1:0] overrun1_ns_q;
  logic [AFTER_W-1:0] overrun1_after_q;  // ns from the stamp to the end
  logic overrun2_valid_q;
  logic [PORT_INDEX_W-1:0] overrun2_port_q;
  mtn_pkg::latest_start_t overrun2_close_q;
  logic [1:0] overrun2_sec_q;
  logic [mtn_pkg::EPOCH_W-1:0] overrun2_epoch_q;
  logic [30:0] overrun2_end_q;
  logic overrun3_valid_q;
  logic [PORT_INDEX_W-1:0] overrun3_port_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun1_valid_q <= 1'b0;
      overrun1_port_q  <= '0;
      overrun1_close_q <= '0;
      overrun1_sec_q   <= '0;
      overrun1_epoch_q <= '0;
      overrun1_ns_q    <= '0;
      overrun1_after_q <= '0;
    end else begin
      overrun1_valid_q <= record_valid_i && record_i.sent && close_i.valid;
      if (record_valid_i) begin
        logic [AFTER_W-1:0] after_sfd;
        logic [AFTER_W-1:0] wire_ns;
        logic xgmii;
        mtn_pkg::frag_end_t frag_end;
        xgmii = (32'(record_port_i) >= N_GMII);
        frag_end = record_i.frag_end;
        after_sfd = AFTER_W'(wire_bytes_of(wire_length_i) - 20);
        if (xgmii) begin
          wire_ns = ((after_sfd << 7) + (after_sfd << 6) + (after_sfd << 3) + (after_sfd << 2) +
                     after_sfd + AFTER_W'(255)) >> 8;
        end else begin
          wire_ns = after_sfd << 3;
        end
        overrun1_port_q  <= record_port_i;
        overrun1_close_q <= close_i;
        if (frag_end.valid) begin
          overrun1_sec_q   <= frag_end.sec;
          overrun1_epoch_q <= frag_end.epoch;
          overrun1_ns_q    <= frag_end.ns;
          overrun1_after_q <= AFTER_W'(xgmii ? XGMII_FRAG_TAIL : GMII_FRAG_TAIL);
        end else begin
          overrun1_sec_q   <= record_i.egress_ts.sec[1:0];
          overrun1_epoch_q <= record_i.egress_ts.epoch;
          overrun1_ns_q    <= record_i.egress_ts.ns;
          overrun1_after_q <= wire_ns;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun2_valid_q <= 1'b0;
      overrun2_port_q  <= '0;
      overrun2_close_q <= '0;
      overrun2_sec_q   <= '0;
      overrun2_epoch_q <= '0;
      overrun2_end_q   <= '0;
    end else begin
      overrun2_valid_q <= overrun1_valid_q;
      overrun2_port_q  <= overrun1_port_q;
      overrun2_close_q <= overrun1_close_q;
      overrun2_sec_q   <= overrun1_sec_q;
      overrun2_epoch_q <= overrun1_epoch_q;
      overrun2_end_q   <= 31'(overrun1_ns_q) + 31'(overrun1_after_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun3_valid_q <= 1'b0;
      overrun3_port_q  <= '0;
    end else begin
      logic [1:0] end_sec;
      logic [mtn_pkg::NS_W-1:0] end_ns;
      logic [1:0] seconds;
      logic overran;
      if (overrun2_end_q >= 31'(mtn_pkg::NS_PER_SEC)) begin
        end_sec = overrun2_sec_q + 1'b1;
        end_ns  = mtn_pkg::NS_W'(overrun2_end_q - 31'(mtn_pkg::NS_PER_SEC));
      end else begin
        end_sec = overrun2_sec_q;
        end_ns  = mtn_pkg::NS_W'(overrun2_end_q);
      end
      seconds = end_sec - overrun2_close_q.sec;
      overran = (seconds == 2'd0) ? (end_ns > overrun2_close_q.ns) : (seconds != 2'd3);
      overrun3_valid_q <= overrun2_valid_q && overrun2_close_q.valid &&
          (overrun2_epoch_q == overrun2_close_q.epoch) &&
          overran;
      overrun3_port_q <= overrun2_port_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_count_o <= '0;
    end else if (overrun3_valid_q) begin
      overrun_count_o[overrun3_port_q] <= overrun_count_o[overrun3_port_q] + 1'b1;
    end
  end

  // CHECKS
  `MTN_ASSERT_NEVER(OverrunWithoutRecord, overrun1_valid_q && !$past(record_valid_i), clk_i, rst_ni)
  `MTN_COVER(FragmentedOverrun, overrun3_valid_q && $past(record_i.frag_end.valid, 3), clk_i,
             rst_ni)

endmodule
