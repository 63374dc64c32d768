// Core side of the rx lane crossing: both lanes of a port in one RAM.

`include "mtn_assert.svh"

module mtn_rx_crossing_core
  import mtn_pkg::*;
  import mtn_mac_pkg::*;
#(
    parameter int unsigned RAM_DEPTH = 64
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertion macros sample the reset in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // CROSSING FIFO HEADS
    input  logic           [1:0]                  data_valid_i,
    input  rx_cross_word_t [1:0]                  data_i,
    output logic           [1:0]                  data_ready_o,
    input  logic           [1:0]                  data_active_i,
    input  logic           [1:0]                  data_flush_i,
    input  logic           [1:0][EOF_COUNT_W-1:0] ended_i,
    input  logic           [1:0]                  side_valid_i,
    input  logic           [1:0][  RX_SIDE_W-1:0] side_i,
    output logic           [1:0]                  side_ready_o,

    // CORE LANES
    output logic       [          1:0] rx_valid_o,
    output lane_word_t [          1:0] rx_word_o,
    input  logic       [          1:0] rx_ready_i,
    output logic                       rx_flush_o,
    output logic       [RX_LOST_W-1:0] rx_lost_o
);

  localparam int unsigned LANE_DEPTH = RAM_DEPTH / 2;
  localparam int unsigned LANE_ADDR_W = $clog2(LANE_DEPTH);
  localparam int unsigned PTR_W = LANE_ADDR_W + 1;
  localparam int unsigned ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned BUFFER_DEPTH = 2;
  localparam int unsigned BUFFER_COUNT_W = $clog2(BUFFER_DEPTH) + 1;

  // RAM WRITES
  logic          [       1:0]            need_side;
  logic          [       1:0]            write_side;
  logic          [       1:0]            want_write;
  logic          [       1:0]            write_grant;
  logic          [       1:0]            lane_room;
  logic          [       1:0]            side_done_q;
  logic          [       1:0][PTR_W-1:0] wr_ptr_q;
  logic          [       1:0][PTR_W-1:0] boundary_q;
  logic          [       1:0][PTR_W-1:0] rd_ptr_q;
  logic                                  write_lane;
  logic                                  ram_we;
  logic          [ADDR_W-1:0]            ram_waddr;
  rx_ram_entry_t                         ram_wdata;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      need_side[lane] = data_i[lane].sof || data_i[lane].eof;
      write_side[lane] = need_side[lane] && !side_done_q[lane];
      lane_room[lane] = (wr_ptr_q[lane] - rd_ptr_q[lane]) != PTR_W'(LANE_DEPTH);
      want_write[lane] = data_valid_i[lane] && lane_room[lane] &&
          (!write_side[lane] || side_valid_i[lane]);
    end
  end

  // The express lane has priority, which keeps its latency exact.
  assign write_grant[0] = want_write[0];
  assign write_grant[1] = want_write[1] && !want_write[0];
  assign write_lane     = !write_grant[0];

  assign data_ready_o   = write_grant & ~write_side;
  assign side_ready_o   = write_grant & write_side;

  assign ram_we         = |write_grant;
  assign ram_waddr      = {write_lane, wr_ptr_q[write_lane][LANE_ADDR_W-1:0]};

  always_comb begin
    ram_wdata = '{side: 1'b0, word: data_i[write_lane]};
    if (write_side[write_lane]) begin
      ram_wdata = '{
          side: 1'b1,
          word: '{sof: 1'b0, eof: 1'b0, last_bytes: '0, data: WORD_W'(side_i[write_lane])}
      };
    end
  end

  // LANE STATE
  logic [          1:0]                  pending_q;  // rx reset seen, waiting for the flush pulse
  logic [          1:0]                  cut_q;  // part of the cut frame was already read
  logic [          1:0]                  passed;
  logic [          1:0]                  inflight_q;
  logic [          1:0]                  read_grant;
  logic [          1:0]                  want_read;
  logic [          1:0]                  out_in_frame_q;
  logic [          1:0]                  shown_q;
  logic [          1:0]                  waiting;
  logic [          1:0]                  present;
  logic [          1:0]                  delivered;
  logic                                  flush_q;
  logic [          1:0][EOF_COUNT_W-1:0] eof_moved_q;  // eof words written into the RAM
  logic [          1:0][EOF_COUNT_W-1:0] lost_q;  // ended frames flushed from the crossing
  logic [          1:0][EOF_COUNT_W-1:0] reported;
  logic [RX_LOST_W-1:0]                  rx_lost_q;

  // A cut frame that the core has started and that had ended on the wire is
  // the first of the lost frames, and the store already counts it as its
  // partial frame.
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      reported[lane] = lost_q[lane] - EOF_COUNT_W'(cut_q[lane] && out_in_frame_q[lane] &&
                                                    (lost_q[lane] != '0));
    end
  end
  logic                                    flush_now;

  logic          [1:0][BUFFER_COUNT_W-1:0] buffer_count;
  logic          [1:0]                     buffer_valid;
  logic          [1:0]                     buffer_ready;
  logic          [1:0]                     buffer_pop;
  rx_ram_entry_t [1:0]                     buffer_head;
  rx_ram_entry_t                           ram_rdata;
  logic          [1:0][     RX_SIDE_W-1:0] side_q;
  logic          [1:0]                     side_fresh_q;  // side entry taken, its word not yet

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      passed[lane] = (boundary_q[lane] - rd_ptr_q[lane]) > (wr_ptr_q[lane] - rd_ptr_q[lane]);
    end
  end

  // A lane waits for the flush pulse at a frame boundary, or once the words
  // of a cut frame that had already left the RAM have been delivered.
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      waiting[lane] = pending_q[lane] && (cut_q[lane] ?
          (buffer_count[lane] == '0 && !inflight_q[lane]) :
          (!out_in_frame_q[lane] && !shown_q[lane]));
    end
  end

  // Both lanes see the same resets, so their flushes normally come in one
  // cycle. The pulse also goes out when a lane is back in service without a
  // flush of its own, so that a flush seen a cycle apart in silicon cannot
  // hold the other lane forever.
  assign flush_now = (|pending_q) && (&(waiting | ~pending_q)) && (&data_active_i) &&
      !(|data_flush_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_done_q    <= '0;
      wr_ptr_q       <= '0;
      boundary_q     <= '0;
      rd_ptr_q       <= '0;
      pending_q      <= '0;
      cut_q          <= '0;
      inflight_q     <= '0;
      out_in_frame_q <= '0;
      shown_q        <= '0;
      flush_q        <= 1'b0;
      eof_moved_q    <= '0;
      lost_q         <= '0;
      rx_lost_q      <= '0;
    end else begin
      flush_q   <= flush_now;
      rx_lost_q <= flush_now ? RX_LOST_W'(reported[0]) + RX_LOST_W'(reported[1]) : '0;
      for (int lane = 0; lane < 2; lane++) begin
        // write side
        if (!data_active_i[lane]) begin
          side_done_q[lane] <= 1'b0;
        end else if (write_grant[lane]) begin
          side_done_q[lane] <= write_side[lane];
        end
        if (write_grant[lane]) begin
          wr_ptr_q[lane] <= wr_ptr_q[lane] + 1'b1;
          if (!write_side[lane] && data_i[lane].eof) begin
            boundary_q[lane] <= wr_ptr_q[lane] + 1'b1;
          end
        end

        // Ended frames that the flush took are those counted on the rx side
        // whose eof word never moved. The moved count then catches up.
        if (data_flush_i[lane]) begin
          lost_q[lane]      <= ended_i[lane] - eof_moved_q[lane];
          eof_moved_q[lane] <= ended_i[lane];
        end else begin
          if (flush_now) begin
            lost_q[lane] <= '0;
          end
          if (write_grant[lane] && !write_side[lane] && data_i[lane].eof) begin
            eof_moved_q[lane] <= eof_moved_q[lane] + 1'b1;
          end
        end

        // back to the last frame boundary
        if (data_flush_i[lane]) begin
          pending_q[lane] <= 1'b1;
          cut_q[lane]     <= passed[lane];
          if (passed[lane]) begin
            wr_ptr_q[lane]   <= rd_ptr_q[lane];
            boundary_q[lane] <= rd_ptr_q[lane];
          end else begin
            wr_ptr_q[lane] <= boundary_q[lane];
          end
        end else if (flush_now) begin
          pending_q[lane] <= 1'b0;
          cut_q[lane]     <= 1'b0;
        end

        // read side
        inflight_q[lane] <= read_grant[lane];
        if (read_grant[lane]) begin
          rd_ptr_q[lane] <= rd_ptr_q[lane] + 1'b1;
        end

        // delivery
        if (flush_now) begin
          out_in_frame_q[lane] <= 1'b0;
        end else if (delivered[lane]) begin
          out_in_frame_q[lane] <= !buffer_head[lane].word.eof;
        end
        shown_q[lane] <= rx_valid_o[lane] && !rx_ready_i[lane];
      end
    end
  end

  // RAM READS
  // No read in the cycle of a flush, because the cut is taken from the read
  // pointer of that cycle. A read of the cut frame's first entry there would
  // leave the write pointer one entry behind the read pointer.
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      want_read[lane] = (rd_ptr_q[lane] != wr_ptr_q[lane]) && !(pending_q[lane] && cut_q[lane]) &&
          !data_flush_i[lane] && (32'(buffer_count[lane]) + 32'(inflight_q[lane]) < BUFFER_DEPTH);
    end
  end

  assign read_grant[0] = want_read[0];
  assign read_grant[1] = want_read[1] && !want_read[0];

  logic                             ram_re;
  logic [               ADDR_W-1:0] ram_raddr;
  logic [$bits(rx_ram_entry_t)-1:0] ram_rdata_bits;

  assign ram_re = |read_grant;
  assign ram_raddr = read_grant[0] ? {1'b0, rd_ptr_q[0][LANE_ADDR_W-1:0]} :
      {1'b1, rd_ptr_q[1][LANE_ADDR_W-1:0]};

  mtn_ram_1r1w #(
      .WIDTH($bits(rx_ram_entry_t)),
      .DEPTH(RAM_DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata_bits),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata)
  );

  assign ram_rdata = rx_ram_entry_t'(ram_rdata_bits);

  // OUTPUT BUFFERS
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    mtn_sync_fifo #(
        .WIDTH($bits(rx_ram_entry_t)),
        .DEPTH(BUFFER_DEPTH)
    ) u_buffer (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .flush_i   (1'b0),
        .wr_valid_i(inflight_q[lane]),
        .wr_data_i (ram_rdata),
        .wr_ready_o(buffer_ready[lane]),
        .rd_valid_o(buffer_valid[lane]),
        .rd_data_o (buffer_head[lane]),
        .rd_ready_i(buffer_pop[lane]),
        .count_o   (buffer_count[lane])
    );

    // A lane that waits at a frame boundary shows nothing, so that the
    // flush pulse finds no word of its next frame in the core.
    assign present[lane] = buffer_valid[lane] && !buffer_head[lane].side && !flush_q &&
        (shown_q[lane] || !waiting[lane]);
    assign delivered[lane] = present[lane] && rx_ready_i[lane];
    assign buffer_pop[lane] = delivered[lane] || (buffer_valid[lane] && buffer_head[lane].side);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        side_q[lane] <= '0;
      end else if (buffer_valid[lane] && buffer_head[lane].side) begin
        side_q[lane] <= buffer_head[lane].word.data[RX_SIDE_W-1:0];
      end
    end

    // A cut lane reads nothing while it waits, so a side entry that it has
    // taken without its word belongs to the cut frame and is dropped with it.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        side_fresh_q[lane] <= 1'b0;
      end else if (buffer_valid[lane] && buffer_head[lane].side) begin
        side_fresh_q[lane] <= 1'b1;
      end else if ((flush_now && cut_q[lane]) ||
                   (delivered[lane] && (buffer_head[lane].word.sof || buffer_head[lane].word.eof)))
          begin
        side_fresh_q[lane] <= 1'b0;
      end
    end

    assign rx_valid_o[lane] = present[lane];
    assign rx_word_o[lane] = '{
            sof: buffer_head[lane].word.sof,
            eof: buffer_head[lane].word.eof,
            last_bytes: buffer_head[lane].word.last_bytes,
            data: buffer_head[lane].word.data,
            side: (buffer_head[lane].word.sof || buffer_head[lane].word.eof) ? side_q[lane] : '0
        };

    `MTN_ASSERT_NEVER(BufferOverflow, inflight_q[lane] && !buffer_ready[lane], clk_i, rst_ni)
    `MTN_ASSERT_NEVER(LaneOverflow, (wr_ptr_q[lane] - rd_ptr_q[lane]) > PTR_W'(LANE_DEPTH), clk_i,
                      rst_ni)
    `MTN_ASSERT_NEVER(FlushWhileWriting, data_flush_i[lane] && write_grant[lane], clk_i, rst_ni)
    `MTN_ASSERT_NEVER(ReadAtFlush, data_flush_i[lane] && read_grant[lane], clk_i, rst_ni)

    // Side entries and words pair up
    `MTN_ASSERT_NEVER(SideTwice, buffer_valid[lane] && buffer_head[lane].side && side_fresh_q[lane],
                      clk_i, rst_ni)
    `MTN_ASSERT_NEVER(WordWithoutSide,
                      delivered[lane] && (buffer_head[lane].word.sof || buffer_head[lane].word.eof) &&
        !side_fresh_q[lane],
                      clk_i, rst_ni)
    `MTN_ASSERT_NEVER(SideWithoutWord,
                      delivered[lane] && !buffer_head[lane].word.sof && !buffer_head[lane].word.eof &&
        side_fresh_q[lane],
                      clk_i, rst_ni)
    `MTN_ASSERT_NEVER(
        RamSideWithoutWord,
        write_grant[lane] && !write_side[lane] && side_done_q[lane] && !need_side[lane], clk_i,
        rst_ni)
    `MTN_ASSERT_HANDSHAKE(CoreLaneHeld, rx_valid_o[lane], rx_ready_i[lane], rx_word_o[lane], clk_i,
                          rst_ni)
  end

  assign rx_flush_o = flush_q;
  assign rx_lost_o  = rx_lost_q;

  // ASSERTIONS
  `MTN_ASSERT_NEVER(TwoWrites, write_grant == 2'b11, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(TwoReads, read_grant == 2'b11, clk_i, rst_ni)
  `MTN_ASSERT(LanesFlushTogether, data_flush_i[0] == data_flush_i[1], clk_i, rst_ni)
  `MTN_ASSERT(FlushOnePulse, flush_q |=> !flush_q, clk_i, rst_ni)

endmodule
