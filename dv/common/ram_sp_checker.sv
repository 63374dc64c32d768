// Random reads and writes on one single-port RAM against an array model.

`timescale 1ns / 1ps

module ram_sp_checker #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 16,
    parameter int unsigned OPERATIONS = 4000
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              enable;
  logic              write;
  logic [ADDR_W-1:0] address;
  logic [ WIDTH-1:0] write_data;
  logic [ WIDTH-1:0] read_data;

  mtn_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk_i  (clk_i),
      .en_i   (enable),
      .we_i   (write),
      .addr_i (address),
      .wdata_i(write_data),
      .rdata_o(read_data)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit               known[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'($urandom());
    return word;
  endfunction

  initial begin
    logic [WIDTH-1:0] expected;
    bit expect_known;
    int unsigned reads;
    done_o = 1'b0;
    errors_o = 0;
    enable = 1'b0;
    write = 1'b0;
    address = '0;
    write_data = '0;
    expect_known = 1'b0;
    reads = 0;
    @(posedge clk_i);
    for (int unsigned op = 0; op < OPERATIONS; op++) begin
      // Fill first, then mix. Idle cycles check that read data is held.
      enable = ($urandom_range(9) != 0);
      write = (op < DEPTH) || ($urandom_range(2) == 0);
      address = (op < DEPTH) ? ADDR_W'(op) : ADDR_W'($urandom_range(DEPTH - 1));
      write_data = random_word();
      @(posedge clk_i);
      #0.1ns;
      if (enable && !write) begin
        expected = model[address];
        expect_known = known[address];
        reads++;
      end
      if (expect_known && read_data !== expected) begin
        $error("%m: read %h, expected %h", read_data, expected);
        errors_o++;
      end
      if (enable && write) begin
        model[address] = write_data;
        known[address] = 1'b1;
      end
    end
    enable = 1'b0;
    @(posedge clk_i);
    if (reads < OPERATIONS / 5) begin
      $error("%m: only %0d reads", reads);
      errors_o++;
    end
    done_o = 1'b1;
  end

endmodule
