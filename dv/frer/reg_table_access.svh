  // REGISTER AND TABLE ACCESS
  // The including bench provides access_strobe, table_slot and
  // end_table_request, and the answer limits REG_ANSWER_LIMIT and
  // TABLE_ANSWER_LIMIT in cycles.
  task automatic reg_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    longint unsigned waited;
    @(negedge clk);
    reg_req = '{valid: 1'b1, write: write, addr: addr, wdata: wdata, wstrb: access_strobe()};
    waited  = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!reg_rsp.ready && waited < REG_ANSWER_LIMIT);
    if (!reg_rsp.ready) begin
      $error("register access 0x%0h not answered", addr);
      errors++;
    end
    rdata   = reg_rsp.rdata;
    error   = reg_rsp.error;
    reg_req = '0;
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    bit error;
    reg_access(1'b1, addr, wdata, rdata, error);
    if (error) begin
      $error("register write 0x%0h refused", addr);
      errors++;
    end
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] rdata);
    bit error;
    reg_access(1'b0, addr, '0, rdata, error);
    if (error) begin
      $error("register read 0x%0h refused", addr);
      errors++;
    end
  endtask

  task automatic table_cmd(input logic [7:0] table_id, input tbl_op_e op, input int unsigned index,
                           input logic [255:0] data, output tbl_rsp_t rsp);
    longint unsigned waited;
    table_slot();
    tbl_req = '{
        valid: 1'b1,
        table_id: tbl_id_e'(table_id),
        op: op,
        index: 16'(index),
        data: data
    };
    @(negedge clk);
    end_table_request();
    waited = 0;
    while (!tbl_rsp.done && waited < TABLE_ANSWER_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (!tbl_rsp.done) begin
      $error("table 0x%0h command %0d index 0x%0h not answered", table_id, op, index);
      errors++;
    end
    rsp = tbl_rsp;
  endtask
