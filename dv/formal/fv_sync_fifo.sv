// Proof harness of the single-clock FIFO: one tracked word and the count.

`include "mtn_assert.svh"

module fv_sync_fifo #(
    parameter int unsigned WIDTH   = 4,
    parameter int unsigned DEPTH   = 3,
    parameter int unsigned INDEX_W = 5
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               flush_i,
    input logic               wr_valid_i,
    input logic [  WIDTH-1:0] wr_data_i,
    input logic               rd_ready_i,
    input logic [INDEX_W-1:0] track_index_i  // held constant for the whole run
);

  localparam int unsigned COUNT_W = $clog2(DEPTH) + 1;

  logic               wr_ready;
  logic               rd_valid;
  logic [  WIDTH-1:0] rd_data;
  logic [COUNT_W-1:0] count;

  mtn_sync_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (flush_i),
      .wr_valid_i(wr_valid_i),
      .wr_data_i (wr_data_i),
      .wr_ready_o(wr_ready),
      .rd_valid_o(rd_valid),
      .rd_data_o (rd_data),
      .rd_ready_i(rd_ready_i),
      .count_o   (count)
  );

  // SCOREBOARD
  // Words are numbered from reset or flush. The word numbered track_index_i
  // is kept until it is read. INDEX_W must exceed the count width, so that
  // a number is never in the FIFO twice.
  logic               push;
  logic               pop;
  logic [INDEX_W-1:0] pushed_q;
  logic [INDEX_W-1:0] popped_q;
  logic               tracked_q;
  logic [  WIDTH-1:0] tracked_data_q;
  logic               tracked_out;
  logic               tracked_in;

  assign push        = wr_valid_i && wr_ready;
  assign pop         = rd_valid && rd_ready_i;
  assign tracked_in  = push && (pushed_q == track_index_i);
  assign tracked_out = pop && (popped_q == track_index_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q       <= '0;
      popped_q       <= '0;
      tracked_q      <= 1'b0;
      tracked_data_q <= '0;
    end else if (flush_i) begin
      pushed_q  <= '0;
      popped_q  <= '0;
      tracked_q <= 1'b0;
    end else begin
      pushed_q <= pushed_q + INDEX_W'(push);
      popped_q <= popped_q + INDEX_W'(pop);
      if (tracked_in) begin
        tracked_q      <= 1'b1;
        tracked_data_q <= wr_data_i;
      end else if (tracked_out) begin
        tracked_q <= 1'b0;
      end
    end
  end

  // PROPERTIES
  // Each is one expression, proved as an immediate assertion and checked in
  // simulation as the same expression on the clock.
  logic tracked_word_right;
  logic count_right;
  logic valid_right;
  logic ready_right;
  logic tracked_held;

  assign tracked_word_right = !tracked_out || (tracked_q && (rd_data == tracked_data_q));
  assign count_right = (INDEX_W'(count) == INDEX_W'(pushed_q - popped_q));
  assign valid_right = !rd_valid || (count != '0);
  assign ready_right = (wr_ready == (count < COUNT_W'(DEPTH)));
  assign tracked_held       = (tracked_q == ((INDEX_W'(track_index_i - popped_q) <
                                              INDEX_W'(pushed_q - popped_q))));

  // PROGRESS
  // A stored word is offered within VALID_LATENCY cycles. The flop FIFO
  // offers it at once, the RAM FIFO after its read and output stage.
  localparam int unsigned VALID_LATENCY = (WIDTH * DEPTH <= 4096) ? 0 : 2;

  logic [2:0] waiting_q;  // cycles with a stored word and nothing offered
  logic       progress_right;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else if (flush_i || rd_valid || (count == '0)) begin
      waiting_q <= '0;
    end else if (waiting_q != 3'h7) begin
      waiting_q <= waiting_q + 3'd1;
    end
  end

  assign progress_right = (rd_valid || (count == '0)) || (waiting_q < 3'(VALID_LATENCY));

  // STORAGE INVARIANTS
  // The tracked word sits where the FIFO's own pointers say it does. These
  // reach into the FIFO and are needed for the induction step only.
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [INDEX_W-1:0] position;  // of the tracked word, 0 at the head
  logic               storage_right;

  assign position = INDEX_W'(track_index_i - popped_q);

  function automatic logic [PTR_W-1:0] slot_after(logic [PTR_W-1:0] start,
                                                  logic [INDEX_W-1:0] ahead);
    logic [INDEX_W:0] sum;
    sum = (INDEX_W + 1)'(start) + (INDEX_W + 1)'(ahead);
    if (sum >= (INDEX_W + 1)'(DEPTH)) begin
      sum = sum - (INDEX_W + 1)'(DEPTH);
    end
    return PTR_W'(sum);
  endfunction

  if (WIDTH * DEPTH <= 4096) begin : g_flops_invariant
    logic [PTR_W-1:0] slot;
    assign slot = slot_after(u_dut.g_flops.read_q, position);
    assign storage_right = (32'(u_dut.g_flops.read_q) < DEPTH) && (32'(count) <= DEPTH) &&
        (u_dut.g_flops.write_q == slot_after(
        u_dut.g_flops.read_q, INDEX_W'(count)
    )) && (!tracked_q || (u_dut.g_flops.memory_q[slot] == tracked_data_q));
  end else begin : g_ram_invariant
    logic [INDEX_W-1:0] out_count;
    logic [INDEX_W-1:0] ram_position;
    logic [PTR_W-1:0] slot;
    logic in_out_buffer;
    logic in_flight;

    assign out_count = INDEX_W'(u_dut.g_ram.out_count_q);
    assign ram_position = position - out_count - INDEX_W'(u_dut.g_ram.in_flight_q);
    assign slot = slot_after(u_dut.g_ram.read_q, ram_position);
    assign in_out_buffer = position < out_count;
    assign in_flight = u_dut.g_ram.in_flight_q && (position == out_count);
    logic pointers_right;
    logic counts_right;
    logic word_right;

    assign pointers_right = (32'(u_dut.g_ram.read_q) < DEPTH) && (u_dut.g_ram.write_q == slot_after(
        u_dut.g_ram.read_q, INDEX_W'(u_dut.g_ram.stored_q)
    ));
    assign counts_right = (32'(u_dut.g_ram.stored_q) <= DEPTH) && (32'(count) <= DEPTH) &&
        (count == u_dut.g_ram.stored_q + COUNT_W'(u_dut.g_ram.in_flight_q) +
         COUNT_W'(u_dut.g_ram.out_count_q)) &&
        (u_dut.g_ram.out_count_q + 2'(u_dut.g_ram.in_flight_q) <= 2'd2);

    always_comb begin
      if (in_out_buffer) begin
        word_right = (u_dut.g_ram.out_q[position[0]] == tracked_data_q);
      end else if (in_flight) begin
        word_right = (u_dut.g_ram.ram_rdata == tracked_data_q);
      end else begin
        word_right = (u_dut.g_ram.u_ram.g_flops.memory[slot] == tracked_data_q);
      end
    end

    assign storage_right = pointers_right && counts_right && (!tracked_q || word_right);
  end

`ifdef FORMAL
  logic past_valid_q = 1'b0;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
  end

  // Start in reset and keep the tracked number
  always_comb begin
    if (!past_valid_q) begin
      assume (!rst_ni);
    end
  end

  always_ff @(posedge clk_i) begin
    if (past_valid_q) begin
      assume (track_index_i == $past(track_index_i));
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (tracked_word_right);
      assert (count_right);
      assert (valid_right);
      assert (ready_right);
      assert (tracked_held);
      assert (storage_right);
      assert (progress_right);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (tracked_out && (popped_q == INDEX_W'(DEPTH + 1)));
      cover (!wr_ready && tracked_out);
    end
  end
`else
  `MTN_ASSERT(TrackedWordRight, tracked_word_right, clk_i, rst_ni)
  `MTN_ASSERT(CountRight, count_right, clk_i, rst_ni)
  `MTN_ASSERT(ValidRight, valid_right, clk_i, rst_ni)
  `MTN_ASSERT(ReadyRight, ready_right, clk_i, rst_ni)
  `MTN_ASSERT(TrackedHeld, tracked_held, clk_i, rst_ni)
  `MTN_ASSERT(ProgressRight, progress_right, clk_i, rst_ni)
  `MTN_ASSERT(StorageRight, storage_right, clk_i, rst_ni)
  `MTN_ASSERT(TrackIndexStable, $stable(track_index_i), clk_i, rst_ni)
  `MTN_COVER(TrackedWordOut, tracked_out, clk_i, rst_ni)
`endif

endmodule
