// Tx record crossing of one port and the count of records written per lane.

`include "mtn_assert.svh"

module mtn_tx_records
  import mtn_pkg::*;
#(
    parameter  int unsigned RECORD_DEPTH   = 16,
    parameter  int unsigned WRITTEN_W      = 4,
    parameter  int unsigned SENT_DEPTH     = 8,
    localparam int unsigned RECORD_SPACE_W = $clog2(RECORD_DEPTH) + 1
) (
    // tx domain
    input  logic                                            tx_clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertion macros sample the reset in their disable condition.
    input  logic                                            tx_rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                            record_valid_i,
    input  tx_record_t                                      record_i,
    output logic                                            record_ready_o,
    output logic       [RECORD_SPACE_W-1:0]                 record_space_o,
    output logic                                            record_active_o,
    // core domain
    input  logic                                            clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic                                            rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                            flush_i,             // tx lanes flushed
    output logic                                            txrec_valid_o,
    output tx_record_t                                      txrec_o,
    input  logic                                            txrec_ready_i,
    output logic                                            tx_written_valid_o,
    output logic       [               1:0][ WRITTEN_W-1:0] tx_written_o,
    output logic       [               1:0][SENT_DEPTH-1:0] tx_sent_o
);

  // verilator lint_off PINCONNECTEMPTY
  mtn_async_fifo #(
      .WIDTH($bits(tx_record_t)),
      .DEPTH(RECORD_DEPTH)
  ) u_records (
      .wr_clk_i   (tx_clk_i),
      .wr_rst_ni  (tx_rst_ni),
      .wr_valid_i (record_valid_i),
      .wr_data_i  (record_i),
      .wr_ready_o (record_ready_o),
      .wr_space_o (record_space_o),
      .wr_active_o(record_active_o),
      .wr_flush_o (),
      .rd_clk_i   (clk_i),
      .rd_rst_ni  (rst_ni),
      .rd_valid_o (txrec_valid_o),
      .rd_data_o  (txrec_o),
      .rd_ready_i (txrec_ready_i),
      .rd_active_o(),
      .rd_flush_o ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // RECORDS WRITTEN PER LANE
  // The count is kept in the tx domain but cleared by the core reset alone,
  // so it holds through a tx reset, which writes no record, and the core
  // still reads the value reached when the tx side went down. It crosses as
  // Gray code. A tx reset that lands on the edge of a write can resolve only
  // the one bit that the write toggles, so the count is either value.
  function automatic logic [WRITTEN_W-1:0] gray_of(logic [WRITTEN_W-1:0] binary);
    return binary ^ (binary >> 1);
  endfunction

  function automatic logic [WRITTEN_W-1:0] binary_of(logic [WRITTEN_W-1:0] gray);
    logic [WRITTEN_W-1:0] binary;
    binary[WRITTEN_W-1] = gray[WRITTEN_W-1];
    for (int i = WRITTEN_W - 2; i >= 0; i--) begin
      binary[i] = gray[i] ^ binary[i+1];
    end
    return binary;
  endfunction

  logic                       written_rst_n;
  logic                       record_push;
  logic [1:0][ WRITTEN_W-1:0] written_gray_q;
  logic [1:0][ WRITTEN_W-1:0] core_written_gray;
  logic [1:0][ WRITTEN_W-1:0] core_written;
  logic [1:0][ WRITTEN_W-1:0] written_base_q;  // count at the last flush
  logic [1:0]                 written_known_q;
  logic [1:0][SENT_DEPTH-1:0] sent_ring_q;  // sent bit per record, at count mod 8
  logic [1:0][SENT_DEPTH-1:0] core_sent_ring;

  mtn_reset_sync u_written_reset (
      .clk_i (tx_clk_i),
      .rst_ni(rst_ni),
      .rst_no(written_rst_n)
  );

  assign record_push = record_valid_i && record_ready_o;

  // The sent bit goes to the ring entry that the count selects before it
  // advances, so a write changes one bit of the ring and one of the count.
  always_ff @(posedge tx_clk_i or negedge written_rst_n) begin
    if (!written_rst_n) begin
      written_gray_q <= '0;
      sent_ring_q    <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (record_push && (32'(record_i.preempt) == lane)) begin
          logic [WRITTEN_W-1:0] count;
          count = binary_of(written_gray_q[lane]);
          written_gray_q[lane] <= gray_of(count + 1'b1);
          sent_ring_q[lane][count[$clog2(SENT_DEPTH)-1:0]] <= record_i.sent;
        end
      end
    end
  end

  mtn_sync_2ff #(
      .WIDTH(2 * SENT_DEPTH)
  ) u_sent_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (sent_ring_q),
      .q_o   (core_sent_ring)
  );

  mtn_sync_2ff #(
      .WIDTH(2 * WRITTEN_W)
  ) u_written_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (written_gray_q),
      .q_o   (core_written_gray)
  );

  // Count since the last flush
  // No record is written from a tx reset until well after the flush pulse,
  // so the synchronized count has long been still when the pulse comes. The
  // output is zero from the cycle after the pulse.
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      core_written[lane] = binary_of(core_written_gray[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_base_q  <= '0;
      written_known_q <= '0;
      tx_written_o    <= '0;
      tx_sent_o       <= '0;
    end else begin
      written_known_q <= {written_known_q[0], 1'b1};
      // Bit k is the record written k records before the last one
      for (int lane = 0; lane < 2; lane++) begin
        for (int k = 0; k < SENT_DEPTH; k++) begin
          logic [$clog2(SENT_DEPTH)-1:0] slot;
          slot = core_written[lane][$clog2(SENT_DEPTH)-1:0] - 1'b1 - ($clog2(SENT_DEPTH))'(k);
          tx_sent_o[lane][k] <= core_sent_ring[lane][slot];
        end
      end
      if (flush_i) begin
        written_base_q <= core_written;
        tx_written_o   <= '0;
      end else begin
        for (int lane = 0; lane < 2; lane++) begin
          tx_written_o[lane] <= core_written[lane] - written_base_q[lane];
        end
      end
    end
  end

  assign tx_written_valid_o = written_known_q[1];

  `MTN_ASSERT(WrittenStillAtFlush, flush_i |-> $stable(core_written), clk_i, rst_ni)
  `MTN_ASSERT(SentStillAtFlush, flush_i |-> $stable(core_sent_ring), clk_i, rst_ni)
  `MTN_COVER(WrittenAtFlush, flush_i && (tx_written_o != '0), clk_i, rst_ni)

endmodule
