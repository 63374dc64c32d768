// Random reads and writes on one two-port RAM against an array model.

`timescale 1ns / 1ps

module ram_1r1w_checker #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 16,
    parameter int unsigned OPERATIONS = 4000
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              read;
  logic [ADDR_W-1:0] read_address;
  logic [ WIDTH-1:0] read_data;
  logic              write;
  logic [ADDR_W-1:0] write_address;
  logic [ WIDTH-1:0] write_data;

  mtn_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk_i  (clk_i),
      .re_i   (read),
      .raddr_i(read_address),
      .rdata_o(read_data),
      .we_i   (write),
      .waddr_i(write_address),
      .wdata_i(write_data)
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
    int unsigned collisions;
    done_o = 1'b0;
    errors_o = 0;
    read = 1'b0;
    write = 1'b0;
    read_address = '0;
    write_address = '0;
    write_data = '0;
    expect_known = 1'b0;
    collisions = 0;
    @(posedge clk_i);
    for (int unsigned op = 0; op < OPERATIONS; op++) begin
      write = (op < DEPTH) || ($urandom_range(1) == 0);
      write_address = (op < DEPTH) ? ADDR_W'(op) : ADDR_W'($urandom_range(DEPTH - 1));
      write_data = random_word();
      read = (op >= DEPTH) && ($urandom_range(3) != 0);
      // One read in four goes to the address being written.
      read_address = ($urandom_range(3) == 0) ? write_address : ADDR_W'($urandom_range(DEPTH - 1));
      @(posedge clk_i);
      #0.1ns;
      if (read) begin
        expected = model[read_address];
        expect_known = known[read_address];
        if (write && read_address == write_address) collisions++;
      end
      if (expect_known && read_data !== expected) begin
        $error("%m: read %h, expected %h", read_data, expected);
        errors_o++;
      end
      if (write) begin
        model[write_address] = write_data;
        known[write_address] = 1'b1;
      end
    end
    read  = 1'b0;
    write = 1'b0;
    @(posedge clk_i);
    if (collisions < 10) begin
      $error("%m: only %0d same-address read and write cycles", collisions);
      errors_o++;
    end
    done_o = 1'b1;
  end

endmodule
