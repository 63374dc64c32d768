// Stand-in for one unit's register region: answers after a random delay.

`timescale 1ns / 1ps

module tb_regs_unit
  import mtn_pkg::*;
#(
    parameter int unsigned UNIT = 1,
    parameter int unsigned MAX_DELAY = 7
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  reg_req_t req_i,
    output reg_rsp_t rsp_o
);

  // Read data identifies the unit and the offset; offsets with bit 11 set
  // are refused, so the unit error path is exercised.
  function automatic logic [31:0] read_value(input logic [11:0] offset);
    return {8'(UNIT), offset, 12'hA5C};
  endfunction

  int writes = 0;
  int reads = 0;
  logic [11:0] last_offset;
  logic [31:0] last_wdata;
  logic [3:0] last_wstrb;
  int wait_left = -1;
  int since_answer = 0;  // edges since the answer: the request may stay for one, then must drop

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_o <= '0;
      wait_left = -1;
      since_answer = 0;
    end else begin
      rsp_o <= '0;
      if (since_answer == 1) begin
        since_answer = 2;
      end else if (since_answer == 2) begin
        if (req_i.valid) $error("unit %0d: no idle cycle after an answer", UNIT);
        since_answer = 0;
      end else if (req_i.valid) begin
        if (req_i.addr[15:12] != 4'h0) begin
          $error("unit %0d: address 0x%04h beyond its region", UNIT, req_i.addr);
        end
        if (wait_left < 0) wait_left = $urandom_range(0, MAX_DELAY);
        if (wait_left == 0) begin
          rsp_o.ready <= 1'b1;
          rsp_o.error <= req_i.addr[11];
          rsp_o.rdata <= req_i.write ? 32'h0 : read_value(req_i.addr[11:0]);
          if (req_i.write) begin
            writes++;
            last_offset = req_i.addr[11:0];
            last_wdata  = req_i.wdata;
            last_wstrb  = req_i.wstrb;
          end else begin
            reads++;
          end
          since_answer = 1;
        end
        wait_left--;
      end
    end
  end

endmodule
