// AXI4-Lite master tasks with separate channel control, included in a testbench module.
// The module declares clk and includes topregs_bus.svh ahead of it.

localparam logic [1:0] RESP_OKAY = 2'b00;
localparam logic [1:0] RESP_SLVERR = 2'b10;
localparam int CHANNEL_TIMEOUT = 20_000;  // cycles before a channel wait is an error

// Responses seen on the bus and responses the tasks waited for. A response
// that nobody waited for (after a reset in mid-access, say) shows as a difference.
int b_seen;
int r_seen;
int b_taken;
int r_taken;

always @(posedge clk) begin
  if (axil_bvalid === 1'b1 && axil_bready === 1'b1) b_seen++;
  if (axil_rvalid === 1'b1 && axil_rready === 1'b1) r_seen++;
end

initial begin
  axil_awaddr  = '0;
  axil_awvalid = 1'b0;
  axil_wdata   = '0;
  axil_wstrb   = '0;
  axil_wvalid  = 1'b0;
  axil_bready  = 1'b0;
  axil_araddr  = '0;
  axil_arvalid = 1'b0;
  axil_rready  = 1'b0;
end

// CHANNEL TASKS
// Each drives its signals with nonblocking assignments after a clock edge and
// samples the slave at the next edges, so several can run in one fork.
task automatic aw_put(input logic [19:0] addr);
  int waited = 0;
  axil_awaddr  <= addr;
  axil_awvalid <= 1'b1;
  do begin
    @(posedge clk);
    if (++waited > CHANNEL_TIMEOUT) begin
      errors++;
      $error("AW %05h not taken in %0d cycles", addr, CHANNEL_TIMEOUT);
      break;
    end
  end while (axil_awready !== 1'b1);
  axil_awvalid <= 1'b0;
endtask

task automatic w_put(input logic [31:0] data, input logic [3:0] strb = 4'hF);
  int waited = 0;
  axil_wdata  <= data;
  axil_wstrb  <= strb;
  axil_wvalid <= 1'b1;
  do begin
    @(posedge clk);
    if (++waited > CHANNEL_TIMEOUT) begin
      errors++;
      $error("W %08h not taken in %0d cycles", data, CHANNEL_TIMEOUT);
      break;
    end
  end while (axil_wready !== 1'b1);
  axil_wvalid <= 1'b0;
endtask

task automatic ar_put(input logic [19:0] addr);
  int waited = 0;
  axil_araddr  <= addr;
  axil_arvalid <= 1'b1;
  do begin
    @(posedge clk);
    if (++waited > CHANNEL_TIMEOUT) begin
      errors++;
      $error("AR %05h not taken in %0d cycles", addr, CHANNEL_TIMEOUT);
      break;
    end
  end while (axil_arready !== 1'b1);
  axil_arvalid <= 1'b0;
endtask

// Waits for BVALID, then holds BREADY low for hold cycles before taking it.
task automatic b_get(output logic [1:0] resp, input int hold = 0);
  int waited = 0;
  while (axil_bvalid !== 1'b1) begin
    @(posedge clk);
    if (++waited > CHANNEL_TIMEOUT) begin
      errors++;
      $error("B not given in %0d cycles", CHANNEL_TIMEOUT);
      resp = 2'bxx;
      return;
    end
  end
  resp = axil_bresp;
  repeat (hold) begin
    @(posedge clk);
    if (axil_bvalid !== 1'b1 || axil_bresp !== resp) begin
      errors++;
      $error("B changed while BREADY was low: valid %b resp %0d", axil_bvalid, axil_bresp);
    end
  end
  axil_bready <= 1'b1;
  @(posedge clk);
  axil_bready <= 1'b0;
  b_taken++;
endtask

task automatic r_get(output logic [31:0] data, output logic [1:0] resp, input int hold = 0);
  int waited = 0;
  while (axil_rvalid !== 1'b1) begin
    @(posedge clk);
    if (++waited > CHANNEL_TIMEOUT) begin
      errors++;
      $error("R not given in %0d cycles", CHANNEL_TIMEOUT);
      data = 'x;
      resp = 2'bxx;
      return;
    end
  end
  data = axil_rdata;
  resp = axil_rresp;
  repeat (hold) begin
    @(posedge clk);
    if (axil_rvalid !== 1'b1 || axil_rresp !== resp || axil_rdata !== data) begin
      errors++;
      $error("R changed while RREADY was low: valid %b resp %0d data %08h", axil_rvalid,
             axil_rresp, axil_rdata);
    end
  end
  axil_rready <= 1'b1;
  @(posedge clk);
  axil_rready <= 1'b0;
  r_taken++;
endtask

// WHOLE ACCESSES
task automatic axil_write(input logic [19:0] addr, input logic [31:0] data,
                          output logic [1:0] resp);
  fork
    aw_put(addr);
    w_put(data);
  join
  b_get(resp);
endtask

task automatic axil_read(input logic [19:0] addr, output logic [31:0] data,
                         output logic [1:0] resp);
  ar_put(addr);
  r_get(data, resp);
endtask

// CHECKS
task automatic fail(input string what);
  errors++;
  $error("%s", what);
endtask

task automatic wr(input logic [19:0] addr, input logic [31:0] data, input string name = "");
  logic [1:0] resp;
  axil_write(addr, data, resp);
  if (resp !== RESP_OKAY)
    fail($sformatf("write %s (%05h) = %08h: response %0d, expected OKAY", name, addr, data, resp));
endtask

task automatic rd(input logic [19:0] addr, output logic [31:0] data, input string name = "");
  logic [1:0] resp;
  axil_read(addr, data, resp);
  if (resp !== RESP_OKAY)
    fail($sformatf("read %s (%05h): response %0d, expected OKAY", name, addr, resp));
endtask

int reads_checked;

task automatic expect_rd(input logic [19:0] addr, input logic [31:0] want, input string name,
                         input logic [31:0] mask = '1);
  logic [31:0] data;
  rd(addr, data, name);
  reads_checked++;
  if ((data & mask) !== (want & mask))
    fail($sformatf("read %s (%05h) = %08h, expected %08h (mask %08h)", name, addr, data, want, mask
         ));
endtask

task automatic expect_slverr_rd(input logic [19:0] addr, input string name);
  logic [31:0] data;
  logic [ 1:0] resp;
  axil_read(addr, data, resp);
  reads_checked++;
  if (resp !== RESP_SLVERR)
    fail($sformatf("read %s (%05h): response %0d, expected SLVERR", name, addr, resp));
  else if (data !== '0)
    fail($sformatf("read %s (%05h): SLVERR with data %08h, expected 0", name, addr, data));
endtask

task automatic expect_slverr_wr(input logic [19:0] addr, input logic [31:0] data,
                                input string name);
  logic [1:0] resp;
  axil_write(addr, data, resp);
  if (resp !== RESP_SLVERR)
    fail($sformatf("write %s (%05h) = %08h: response %0d, expected SLVERR", name, addr, data, resp
         ));
endtask

// Writes a pattern and its complement, reads each back through mask, and
// restores the value found.
task automatic check_rw(input logic [19:0] addr, input logic [31:0] pattern,
                        input logic [31:0] mask, input string name, input bit complement = 1'b1);
  logic [31:0] saved;
  rd(addr, saved, name);
  wr(addr, pattern, name);
  expect_rd(addr, pattern & mask, name);
  if (complement) begin
    wr(addr, ~pattern, name);
    expect_rd(addr, ~pattern & mask, name);
  end
  wr(addr, saved, name);
  expect_rd(addr, saved & mask, name);
endtask
