// Tx lanes of one port: core-side RAM FIFO, shallow crossings and sideband.

`include "mtn_assert.svh"

module mtn_tx_lanes
  import mtn_pkg::*;
#(
    parameter int unsigned LANE_DEPTH = 32,  // words per lane, RAM and crossing together
    parameter int unsigned CROSS_DEPTH = 8,
    parameter int unsigned SIDE_DEPTH = 8,
    localparam int unsigned SPACE_W = $clog2(LANE_DEPTH) + 1
) (
    // core domain
    input  logic                             clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertion macros sample the reset in their disable condition.
    input  logic                             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic          [1:0]              tx_valid_i,
    input  lane_word_t    [1:0]              tx_word_i,
    output logic          [1:0]              tx_ready_o,
    output logic          [1:0][SPACE_W-1:0] tx_space_o,
    output logic                             tx_active_o,
    output logic                             tx_flush_o,
    // tx domain
    input  logic                             tx_clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic                             tx_rst_ni,
    // verilator lint_on SYNCASYNCNET
    output logic          [1:0]              lane_valid_o,
    output tx_lane_word_t [1:0]              lane_word_o,
    output tx_side_t      [1:0]              lane_side_o,    // valid with the second word
    input  logic          [1:0]              lane_ready_i,
    output logic          [3:0]              read_active_o,  // data 1:0, sideband 3:2
    output logic          [3:0]              read_flush_o
);

  localparam int unsigned PTR_W = $clog2(LANE_DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;
  localparam int unsigned CROSS_SPACE_W = $clog2(CROSS_DEPTH) + 1;
  localparam int unsigned SIDE_SPACE_W = $clog2(SIDE_DEPTH) + 1;
  localparam int unsigned RAM_DEPTH = 2 * LANE_DEPTH;

  // Status outputs of the crossings that are not needed are left open
  // verilator lint_off PINCONNECTEMPTY

  // Words without their side field
  tx_lane_word_t [1:0] tx_bare;

  for (genvar lane = 0; lane < 2; lane++) begin : g_bare
    assign tx_bare[lane] = tx_lane_word_t'(tx_word_i[lane][LANE_WORD_W-1-:$bits(tx_lane_word_t)]);
  end

  // CROSSING STATE
  logic          [1:0]                    cross_valid;
  tx_lane_word_t [1:0]                    cross_word;
  logic          [1:0]                    cross_ready;
  logic          [1:0][CROSS_SPACE_W-1:0] cross_space;
  logic          [1:0]                    cross_active;
  logic          [1:0]                    side_valid;
  tx_side_t      [1:0]                    side_word;
  logic          [1:0]                    side_ready;
  logic          [1:0][ SIDE_SPACE_W-1:0] side_space;
  logic          [1:0]                    side_active;
  logic                                   all_active;
  logic                                   lost_q;  // out of service since the last flush
  logic                                   in_service;

  assign all_active  = (&cross_active) && (&side_active);
  assign in_service  = all_active && !lost_q;
  assign tx_active_o = in_service;
  assign tx_flush_o  = all_active && lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= 1'b1;
    end else if (!all_active) begin
      lost_q <= 1'b1;
    end else if (lost_q) begin
      lost_q <= 1'b0;
    end
  end

  // SIDEBAND CAPTURE
  logic     [1:0] push;
  logic     [1:0] second_q;  // next word of the lane is a copy's second word
  tx_edit_t [1:0] edit_q;

  assign push = tx_valid_i & tx_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= '0;
      edit_q   <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (!in_service) begin
          second_q[lane] <= 1'b0;
        end else if (push[lane]) begin
          second_q[lane] <= tx_word_i[lane].sof;
          if (tx_word_i[lane].sof) begin
            edit_q[lane] <= tx_edit_t'(tx_word_i[lane].side[$bits(tx_edit_t)-1:0]);
          end
        end
      end
    end
  end

  // CORE-SIDE FIFO
  // Both lanes share one RAM, lane in the top address bit. The read engine
  // writes at most one word a cycle for the whole port. A lane whose FIFO is
  // empty writes straight into its crossing while that has room, so an idle
  // lane adds no latency. count_q holds the words in the RAM and the one in
  // the read register, and a lane counts as empty only at zero. A word
  // written in the cycle after the read of the last queued word would
  // otherwise pass that word on its way to the crossing.
  logic          [1:0][  PTR_W-1:0] write_ptr_q;
  logic          [1:0][  PTR_W-1:0] read_ptr_q;
  logic          [1:0][COUNT_W-1:0] count_q;
  logic          [1:0]              bypass;
  logic          [1:0]              cross_push;
  logic          [1:0]              to_ram;
  logic                             ram_write;
  logic                             ram_write_lane;
  logic                             read_valid_q;  // RAM data of read_lane_q this cycle
  logic                             read_lane_q;
  logic          [1:0]              in_flight;
  logic          [1:0]              can_read;
  logic                             ram_read;
  logic                             ram_read_lane;
  tx_lane_word_t                    ram_rdata;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      in_flight[lane] = read_valid_q && (read_lane_q == 1'(lane));
      bypass[lane] = push[lane] && (count_q[lane] == '0) && cross_ready[lane];
      to_ram[lane] = push[lane] && !bypass[lane];
      can_read[lane]  = in_service && (count_q[lane] > COUNT_W'(in_flight[lane])) &&
          (cross_space[lane] > CROSS_SPACE_W'(in_flight[lane]));
    end
  end

  assign ram_write      = |to_ram;
  assign ram_write_lane = to_ram[1];

  // The lanes take the read in turn when both can
  always_comb begin
    ram_read      = |can_read;
    ram_read_lane = can_read[1] && (!can_read[0] || !read_lane_q);
  end

  mtn_ram_1r1w #(
      .WIDTH($bits(tx_lane_word_t)),
      .DEPTH(RAM_DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (ram_read),
      .raddr_i({ram_read_lane, read_ptr_q[ram_read_lane]}),
      .rdata_o(ram_rdata),
      .we_i   (ram_write),
      .waddr_i({ram_write_lane, write_ptr_q[ram_write_lane]}),
      .wdata_i(tx_bare[ram_write_lane])
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q  <= '0;
      read_ptr_q   <= '0;
      count_q      <= '0;
      read_valid_q <= 1'b0;
      read_lane_q  <= 1'b0;
    end else if (!in_service) begin
      write_ptr_q  <= '0;
      read_ptr_q   <= '0;
      count_q      <= '0;
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= ram_read;
      if (ram_read) begin
        read_lane_q <= ram_read_lane;
        read_ptr_q[ram_read_lane] <= read_ptr_q[ram_read_lane] + 1'b1;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (to_ram[lane]) begin
          write_ptr_q[lane] <= write_ptr_q[lane] + 1'b1;
        end
        count_q[lane] <= count_q[lane] + COUNT_W'(to_ram[lane]) - COUNT_W'(in_flight[lane]);
      end
    end
  end

  // CREDITS
  // Words in the RAM and in the crossing count together. A lane whose
  // sideband FIFO looks full gets no credit, so that no copy can start that
  // would find no sideband entry. The read engine never writes both lanes
  // in one cycle, but a writer that does is held off on lane 1 when both
  // words would go to the RAM.
  logic [1:0] lane_room;
  logic [1:0] needs_ram;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic [SPACE_W-1:0] used;
      used = SPACE_W'(count_q[lane]) + SPACE_W'(CROSS_DEPTH) - SPACE_W'(cross_space[lane]);
      lane_room[lane] = in_service && (used < SPACE_W'(LANE_DEPTH)) &&
          (!second_q[lane] || (side_space[lane] != '0));
      needs_ram[lane] = (count_q[lane] != '0) || !cross_ready[lane];
      tx_space_o[lane] = (in_service && (side_space[lane] != '0)) ?
          SPACE_W'(LANE_DEPTH) - used : '0;
    end
    tx_ready_o[0] = lane_room[0];
    tx_ready_o[1] = lane_room[1] && !(tx_valid_i[0] && lane_room[0] && needs_ram[0] &&
                                      needs_ram[1]);
  end

  // CROSSINGS
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    tx_lane_word_t cross_data;
    logic          side_push;
    tx_side_t      side_data;
    logic          read_second_q;
    logic          taken;

    assign cross_push[lane] = in_service && (bypass[lane] || in_flight[lane]);
    assign cross_data = bypass[lane] ? tx_bare[lane] : ram_rdata;
    assign side_push = push[lane] && second_q[lane];
    assign side_data = '{
            edit: edit_q[lane],
            latest: latest_start_t'(tx_word_i[lane].side[$bits(latest_start_t)-1:0])
        };

    mtn_async_fifo #(
        .WIDTH($bits(tx_lane_word_t)),
        .DEPTH(CROSS_DEPTH)
    ) u_words (
        .wr_clk_i   (clk_i),
        .wr_rst_ni  (rst_ni),
        .wr_valid_i (cross_push[lane]),
        .wr_data_i  (cross_data),
        .wr_ready_o (cross_ready[lane]),
        .wr_space_o (cross_space[lane]),
        .wr_active_o(cross_active[lane]),
        .wr_flush_o (),
        .rd_clk_i   (tx_clk_i),
        .rd_rst_ni  (tx_rst_ni),
        .rd_valid_o (cross_valid[lane]),
        .rd_data_o  (cross_word[lane]),
        .rd_ready_i (lane_ready_i[lane]),
        .rd_active_o(read_active_o[lane]),
        .rd_flush_o (read_flush_o[lane])
    );

    mtn_async_fifo #(
        .WIDTH($bits(tx_side_t)),
        .DEPTH(SIDE_DEPTH)
    ) u_side (
        .wr_clk_i   (clk_i),
        .wr_rst_ni  (rst_ni),
        .wr_valid_i (side_push),
        .wr_data_i  (side_data),
        .wr_ready_o (),
        .wr_space_o (side_space[lane]),
        .wr_active_o(side_active[lane]),
        .wr_flush_o (),
        .rd_clk_i   (tx_clk_i),
        .rd_rst_ni  (tx_rst_ni),
        .rd_valid_o (side_valid[lane]),
        .rd_data_o  (side_word[lane]),
        .rd_ready_i (side_ready[lane]),
        .rd_active_o(read_active_o[2+lane]),
        .rd_flush_o (read_flush_o[2+lane])
    );

    // TX SIDE
    // The second word of a copy waits for its sideband entry. The two FIFOs
    // of a lane leave service a few cycles apart on a core reset, so no word
    // is offered while either is out, and the lane then starts again at a
    // first word.
    assign taken = lane_valid_o[lane] && lane_ready_i[lane];
    assign lane_valid_o[lane] = cross_valid[lane] && read_active_o[2+lane] &&
        (!read_second_q || side_valid[lane]);
    assign lane_word_o[lane] = cross_word[lane];
    assign lane_side_o[lane] = side_word[lane];
    assign side_ready[lane] = taken && read_second_q;

    always_ff @(posedge tx_clk_i or negedge tx_rst_ni) begin
      if (!tx_rst_ni) begin
        read_second_q <= 1'b0;
      end else if (!read_active_o[lane] || !read_active_o[2+lane]) begin
        read_second_q <= 1'b0;
      end else if (taken) begin
        read_second_q <= cross_word[lane].sof;
      end
    end

    `MTN_ASSERT_NEVER(SecondWordIsFirst, side_push && tx_word_i[lane].sof, clk_i, rst_ni)
    `MTN_ASSERT_NEVER(CrossingRefused, cross_push[lane] && !cross_ready[lane], clk_i, rst_ni)
    `MTN_ASSERT_NEVER(SideRefused, side_push && (side_space[lane] == '0), clk_i, rst_ni)
  end

  // verilator lint_on PINCONNECTEMPTY

  // CHECKS
  `MTN_ASSERT_NEVER(TwoRamWrites, &to_ram, clk_i, rst_ni)

`ifndef SYNTHESIS
  logic [1:0] overrun;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      overrun[lane] = 32'(count_q[lane]) + CROSS_DEPTH - 32'(cross_space[lane]) > LANE_DEPTH;
    end
  end

  `MTN_ASSERT_NEVER(CreditsOverrun, in_service && (|overrun), clk_i, rst_ni)

  // WORD ORDER
  // Each word taken from the core gets a ticket of its lane, which follows
  // it through a shadow of the RAM or through the bypass. The crossing must
  // take the tickets of a lane in order, with none lost or repeated.
  localparam int unsigned TICKET_W = 8;

  logic [         1:0][TICKET_W-1:0] next_ticket_q;  // ticket of the next word taken
  logic [         1:0][TICKET_W-1:0] expect_ticket_q;  // ticket due at the crossing
  logic [         1:0][TICKET_W-1:0] cross_ticket;
  logic [         1:0]               out_of_order;
  logic [TICKET_W-1:0]               read_ticket_q;
  logic [TICKET_W-1:0]               ticket_ram                                      [RAM_DEPTH];

  always_ff @(posedge clk_i) begin
    if (ram_write) begin
      ticket_ram[{ram_write_lane, write_ptr_q[ram_write_lane]}] <= next_ticket_q[ram_write_lane];
    end
    if (ram_read) begin
      read_ticket_q <= ticket_ram[{ram_read_lane, read_ptr_q[ram_read_lane]}];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_ticket_q   <= '0;
      expect_ticket_q <= '0;
    end else if (!in_service) begin
      next_ticket_q   <= '0;
      expect_ticket_q <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (push[lane]) begin
          next_ticket_q[lane] <= next_ticket_q[lane] + 1'b1;
        end
        if (cross_push[lane]) begin
          expect_ticket_q[lane] <= expect_ticket_q[lane] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      cross_ticket[lane] = bypass[lane] ? next_ticket_q[lane] : read_ticket_q;
      out_of_order[lane] = cross_push[lane] && (cross_ticket[lane] != expect_ticket_q[lane]);
    end
  end

  `MTN_ASSERT_NEVER(WordOutOfOrder, |out_of_order, clk_i, rst_ni)
`endif
  `MTN_ASSERT(FlushOneCycle, tx_flush_o |=> !tx_flush_o, clk_i, rst_ni)
  `MTN_COVER(BothLanesRead, can_read[0] && can_read[1], clk_i, rst_ni)
  `MTN_COVER(WordThroughRam, to_ram[0] || to_ram[1], clk_i, rst_ni)

endmodule
