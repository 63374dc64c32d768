// Passive monitor of the timestamps that one port hands to the core.

module tb_stamp_monitor
  import mtn_pkg::*;
  import tb_top_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic       [   1:0] rx_valid_i,
    input lane_word_t [   1:0] rx_word_i,
    input logic       [   1:0] rx_ready_i,
    input logic                rx_flush_i,
    input logic                txrec_valid_i,
    input tx_record_t          txrec_i,
    input logic                txrec_ready_i
);
  timeunit 1ns; timeprecision 1ps;

  bytes_t collected[2];
  tb_stamp_t rx_stamp[2];
  bit in_frame[2];

  function automatic tb_stamp_t stamp_of(ts_t ts);
    tb_stamp_t stamp;
    stamp.valid = 1'b1;
    stamp.epoch = int'(ts.epoch);
    stamp.sec = longint'(ts.sec);
    stamp.ns = longint'(ts.ns);
    return stamp;
  endfunction

  // RX LANES
  // The id of a frame is read from its trailer once its last word is in. A
  // frame cut by a flush keeps its first bytes, which name it just as well.
  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      in_frame[0] = 1'b0;
      in_frame[1] = 1'b0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (in_frame[lane] && rx_flush_i === 1'b1) begin
          partial_frames[PORT].push_back(collected[lane]);
          in_frame[lane] = 1'b0;
        end
        if (rx_valid_i[lane] === 1'b1 && rx_ready_i[lane] === 1'b1) begin
          automatic lane_word_t word = rx_word_i[lane];
          automatic int valid_bytes = word.eof ? int'(word.last_bytes) + 1 : WORD_BYTES;
          if (word.sof) begin
            if (in_frame[lane]) partial_frames[PORT].push_back(collected[lane]);
            collected[lane].delete();
            rx_stamp[lane] = stamp_of(ts_t'(word.side[TS_W-1:0]));
            in_frame[lane] = 1'b1;
          end
          if (in_frame[lane]) begin
            for (int i = 0; i < valid_bytes; i++) collected[lane].push_back(word.data[8*i+:8]);
          end
          if (word.eof && in_frame[lane]) begin
            automatic tb_frame frame = new();
            automatic rx_status_t status = rx_status_t'(word.side[$bits(rx_status_t)-1:0]);
            automatic longint id;
            frame.data = collected[lane];
            id = frame.trailer_id();
            if (id >= 0) core_frames[int'(id)] = 1'b1;
            // a frame cut at the length limit has lost its trailer
            else partial_frames[PORT].push_back(collected[lane]);
            if (id >= 0 && !status.eop_error) begin
              ingress_stamp[int'(id)] = rx_stamp[lane];
              ingress_stamp_lane[int'(id)] = lane;
            end
            in_frame[lane] = 1'b0;
          end
        end
      end
    end
  end

  // TX RECORDS
  // Records of copies sent are kept in order for the frames the partner
  // receives; the others are only counted
  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1) tx_stamps[PORT].delete();
    else if (txrec_valid_i === 1'b1 && txrec_ready_i === 1'b1) begin
      if (txrec_i.sent) begin
        automatic tb_stamp_t stamp = stamp_of(txrec_i.egress_ts);
        stamp.preempt = txrec_i.preempt;
        tx_stamps[PORT].push_back(stamp);
      end else if (txrec_i.late) tx_late_records[PORT]++;
      else tx_unsent_records[PORT]++;
    end
  end
endmodule
