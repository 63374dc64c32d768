// Register bus tasks shared by the time testbenches. The including module
// declares clk, reg_req and reg_rsp.

task automatic bus_access(input bit write, input logic [11:0] offset, input logic [31:0] data,
                          output logic [31:0] rdata, output bit error);
  int unsigned wait_cycles;
  reg_req.valid <= 1'b1;
  reg_req.write <= write;
  reg_req.addr  <= 16'(offset);
  reg_req.wdata <= data;
  reg_req.wstrb <= 4'hF;
  wait_cycles = 0;
  do begin
    @(posedge clk);
    #0.1ns;
    wait_cycles++;
    if (wait_cycles > 20) $fatal(1, "register access to %h never answered", offset);
  end while (!reg_rsp.ready);
  rdata = reg_rsp.rdata;
  error = reg_rsp.error;
  // Valid is held through the cycle in which ready is high.
  @(posedge clk);
  #0.1ns;
  reg_req.valid = 1'b0;
  if (reg_rsp.ready) begin
    $error("ready longer than one cycle at %h", offset);
    errors++;
  end
endtask

task automatic reg_write(input logic [11:0] offset, input logic [31:0] data,
                         input bit expect_error = 1'b0);
  logic [31:0] unused_data;
  bit error;
  bus_access(1'b1, offset, data, unused_data, error);
  if (error != expect_error) begin
    $error("write %h to %h: error %b, expected %b", data, offset, error, expect_error);
    errors++;
  end
endtask

task automatic reg_read(input logic [11:0] offset, output logic [31:0] data,
                        input bit expect_error = 1'b0);
  bit error;
  bus_access(1'b0, offset, '0, data, error);
  if (error != expect_error) begin
    $error("read of %h: error %b, expected %b", offset, error, expect_error);
    errors++;
  end
endtask

task automatic reg_expect(input logic [11:0] offset, input logic [31:0] expected,
                          input logic [31:0] mask = '1);
  logic [31:0] data;
  reg_read(offset, data);
  if ((data & mask) !== (expected & mask)) begin
    $error("register %h reads %h, expected %h (mask %h)", offset, data, expected, mask);
    errors++;
  end
endtask
