// Show-ahead FIFO on one clock.

`include "mtn_assert.svh"

module mtn_sync_fifo #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH) + 1
) (
    input  logic               clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertion macros sample the reset in their disable condition.
    input  logic               rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic               flush_i,
    input  logic               wr_valid_i,
    input  logic [  WIDTH-1:0] wr_data_i,
    output logic               wr_ready_o,
    output logic               rd_valid_o,
    output logic [  WIDTH-1:0] rd_data_o,
    input  logic               rd_ready_i,
    output logic [COUNT_W-1:0] count_o
);

  localparam int unsigned RAM_LIMIT_BITS = 4096;
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] count_q;

  assign wr_ready_o = (count_q < COUNT_W'(DEPTH));
  assign push       = wr_valid_i && wr_ready_o;
  assign pop        = rd_valid_o && rd_ready_i;
  assign count_o    = count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (flush_i) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  function automatic logic [PTR_W-1:0] next_pointer(logic [PTR_W-1:0] pointer);
    return (32'(pointer) == DEPTH - 1) ? '0 : pointer + 1'b1;
  endfunction

  if (WIDTH * DEPTH <= RAM_LIMIT_BITS) begin : g_flops

    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [PTR_W-1:0] write_q;
    logic [PTR_W-1:0] read_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_q <= '0;
        read_q  <= '0;
      end else if (flush_i) begin
        write_q <= '0;
        read_q  <= '0;
      end else begin
        if (push) begin
          write_q <= next_pointer(write_q);
        end
        if (pop) begin
          read_q <= next_pointer(read_q);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        memory_q[write_q] <= wr_data_i;
      end
    end

    assign rd_valid_o = (count_q != '0);
    assign rd_data_o  = memory_q[read_q];

  end else begin : g_ram

    // RAM WITH PREFETCH
    // Words go through the RAM into a two-entry output buffer. A RAM read is
    // started whenever the buffer will have room for it after this cycle's
    // pop, which keeps one push and one pop every cycle.
    localparam int unsigned OUT_DEPTH = 2;

    logic [PTR_W-1:0] write_q;
    logic [PTR_W-1:0] read_q;
    logic [COUNT_W-1:0] stored_q;  // words in the RAM not yet read
    logic in_flight_q;
    logic [1:0] out_count_q;
    logic [OUT_DEPTH-1:0][WIDTH-1:0] out_q;
    logic fetch;
    logic [WIDTH-1:0] ram_rdata;

    assign fetch = (stored_q != '0) &&
        ({1'b0, out_count_q} + {2'b00, in_flight_q} - {2'b00, pop} < 3'(OUT_DEPTH));

    mtn_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (fetch),
        .raddr_i(read_q),
        .rdata_o(ram_rdata),
        .we_i   (push),
        .waddr_i(write_q),
        .wdata_i(wr_data_i)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_q     <= '0;
        read_q      <= '0;
        stored_q    <= '0;
        in_flight_q <= 1'b0;
        out_count_q <= '0;
      end else if (flush_i) begin
        write_q     <= '0;
        read_q      <= '0;
        stored_q    <= '0;
        in_flight_q <= 1'b0;
        out_count_q <= '0;
      end else begin
        if (push) begin
          write_q <= next_pointer(write_q);
        end
        if (fetch) begin
          read_q <= next_pointer(read_q);
        end
        stored_q    <= stored_q + COUNT_W'(push) - COUNT_W'(fetch);
        in_flight_q <= fetch;
        out_count_q <= out_count_q + 2'(in_flight_q) - 2'(pop);
      end
    end

    // Output buffer: entry 0 is the head
    always_ff @(posedge clk_i) begin
      if (pop) begin
        out_q[0] <= out_q[1];
      end
      if (in_flight_q) begin
        if (out_count_q - 2'(pop) == 2'd0) begin
          out_q[0] <= ram_rdata;
        end else begin
          out_q[1] <= ram_rdata;
        end
      end
    end

    assign rd_valid_o = (out_count_q != '0);
    assign rd_data_o  = out_q[0];

    `MTN_ASSERT(OutputBufferBound, out_count_q + 2'(in_flight_q) <= 2'(OUT_DEPTH), clk_i, rst_ni)
    `MTN_ASSERT(CountsAgree, count_q == stored_q + COUNT_W'(in_flight_q) + COUNT_W'(out_count_q),
                clk_i, rst_ni)

  end

  `MTN_ASSERT_NEVER(Overflow, count_q > COUNT_W'(DEPTH), clk_i, rst_ni)
  `MTN_ASSERT(ValidMatchesCount, rd_valid_o |-> (count_q != '0), clk_i, rst_ni)
  `MTN_ASSERT_HANDSHAKE(ReadHeld, rd_valid_o, rd_ready_i || flush_i, rd_data_o, clk_i, rst_ni)

endmodule
