// Register and table bus tasks of the forwarding testbenches.

// The including module declares clk and the bus signals used here.

int errors = 0;

task automatic fail(string message);
  errors++;
  $error("%s", message);
endtask

// REGISTER ACCESS
task automatic reg_access(bit write, bit [15:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                          output bit error);
  int cycles = 0;
  @(negedge clk);
  reg_req = '{valid: 1'b1, write: write, addr: addr, wdata: wdata, wstrb: 4'hF};
  do begin
    @(negedge clk);
    cycles++;
    if (cycles > 100) $fatal(1, "register access to %h hangs", addr);
  end while (!reg_rsp.ready);
  rdata   = reg_rsp.rdata;
  error   = reg_rsp.error;
  reg_req = '0;
endtask

task automatic reg_write(bit [15:0] addr, bit [31:0] wdata);
  bit [31:0] rdata;
  bit error;
  reg_access(1, addr, wdata, rdata, error);
  if (error) fail($sformatf("register write %h refused", addr));
endtask

task automatic reg_read(bit [15:0] addr, output bit [31:0] rdata);
  bit error;
  reg_access(0, addr, 0, rdata, error);
  if (error) fail($sformatf("register read %h refused", addr));
endtask

task automatic reg_check(bit [15:0] addr, bit [31:0] expected, string what);
  bit [31:0] rdata;
  reg_read(addr, rdata);
  if (rdata !== expected) fail($sformatf("%s: read %h, expected %h", what, rdata, expected));
endtask

// TABLE COMMANDS
task automatic tbl_command(tbl_id_e table_id, tbl_op_e op, bit [15:0] index, logic [255:0] data,
                           output tbl_rsp_t rsp);
  int cycles = 0;
  @(negedge clk);
  tbl_req = '{valid: 1'b1, table_id: table_id, op: op, index: index, data: data};
  @(negedge clk);
  tbl_req = '0;
  while (!tbl_rsp.done) begin
    @(negedge clk);
    cycles++;
    if (cycles > 5000) $fatal(1, "table command %s %s hangs", table_id.name(), op.name());
  end
  rsp = tbl_rsp;
endtask

task automatic tbl_expect(tbl_id_e table_id, tbl_op_e op, bit [15:0] index, logic [255:0] data,
                          tbl_status_e status, string what, output tbl_rsp_t rsp);
  tbl_command(table_id, op, index, data, rsp);
  if (rsp.status !== status) begin
    fail($sformatf("%s: status %s, expected %s", what, rsp.status.name(), status.name()));
  end
endtask
