// Random and full-rate traffic through one single-clock FIFO against a queue model.

`timescale 1ns / 1ps

module sync_fifo_checker #(
    parameter int unsigned WIDTH  = 16,
    parameter int unsigned DEPTH  = 5,
    parameter int unsigned CYCLES = 6000
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  logic                   rst_n;
  logic                   flush;
  logic                   wr_valid;
  logic [      WIDTH-1:0] wr_data;
  logic                   wr_ready;
  logic                   rd_valid;
  logic [      WIDTH-1:0] rd_data;
  logic                   rd_ready;
  logic [$clog2(DEPTH):0] count;

  mtn_sync_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .flush_i   (flush),
      .wr_valid_i(wr_valid),
      .wr_data_i (wr_data),
      .wr_ready_o(wr_ready),
      .rd_valid_o(rd_valid),
      .rd_data_o (rd_data),
      .rd_ready_i(rd_ready),
      .count_o   (count)
  );

  logic [WIDTH-1:0] model[$];

  initial begin
    int unsigned write_percent;
    int unsigned read_percent;
    int unsigned full_rate_pops;
    int unsigned full_rate_cycles;
    int unsigned pops;
    done_o = 1'b0;
    errors_o = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    wr_valid = 1'b0;
    wr_data = '0;
    rd_ready = 1'b0;
    full_rate_pops = 0;
    full_rate_cycles = 0;
    pops = 0;
    repeat (3) @(posedge clk_i);
    #0.1ns;
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      // Phases: random rates, then a stretch with both sides always ready
      if (cycle % 1000 == 0) begin
        write_percent = $urandom_range(10, 100);
        read_percent  = $urandom_range(10, 100);
      end
      if (cycle % 1000 >= 700) begin
        write_percent = 100;
        read_percent  = 100;
      end
      wr_valid = ($urandom_range(99) < write_percent);
      wr_data  = WIDTH'({$urandom(), $urandom()});
      rd_ready = ($urandom_range(99) < read_percent);
      flush    = (cycle % 1000 < 700) && ($urandom_range(299) == 0);
      #0.1ns;

      if (count != model.size()) begin
        $error("%m: count %0d, model holds %0d", count, model.size());
        errors_o++;
      end
      if (wr_ready != (model.size() < DEPTH)) begin
        $error("%m: ready %b with %0d held", wr_ready, model.size());
        errors_o++;
      end
      if (rd_valid && (model.size() == 0 || rd_data !== model[0])) begin
        $error("%m: head %h does not match the model", rd_data);
        errors_o++;
      end
      if (cycle % 1000 >= 720) begin
        full_rate_cycles++;
        if (rd_valid) full_rate_pops++;
      end

      @(posedge clk_i);
      if (flush) begin
        model.delete();
      end else begin
        if (rd_valid && rd_ready) begin
          void'(model.pop_front());
          pops++;
        end
        if (wr_valid && wr_ready) model.push_back(wr_data);
      end
      #0.1ns;
    end
    // Prefetch must keep up with one push and one pop every cycle.
    if (full_rate_pops != full_rate_cycles) begin
      $error("%m: %0d pops in %0d full-rate cycles", full_rate_pops, full_rate_cycles);
      errors_o++;
    end
    if (pops < CYCLES / 4) begin
      $error("%m: only %0d pops", pops);
      errors_o++;
    end
    done_o = 1'b1;
  end

endmodule
