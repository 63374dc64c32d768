  // REGISTER ACCESS
  task automatic reg_access(input logic write, input logic [15:0] address, input logic [31:0] data,
                            output logic [31:0] rdata);
    @(posedge clk);
    req.valid <= 1'b1;
    req.write <= write;
    req.addr  <= address;
    req.wdata <= data;
    req.wstrb <= 4'hF;
    do @(posedge clk); while (!rsp.ready);
    rdata = rsp.rdata;
    if (rsp.error) fail($sformatf("register %h answered with an error", address));
    req.valid <= 1'b0;
  endtask

  task automatic reg_write(input logic [15:0] address, input logic [31:0] data);
    logic [31:0] unused;
    reg_access(1'b1, address, data, unused);
  endtask

  task automatic reg_read(input logic [15:0] address, output logic [31:0] value);
    reg_access(1'b0, address, '0, value);
  endtask
