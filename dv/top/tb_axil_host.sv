// AXI4-Lite master of the host processor.

module tb_axil_host (
  input  logic        clk_i,
  output logic [19:0] awaddr_o,
  output logic        awvalid_o,
  input  logic        awready_i,
  output logic [31:0] wdata_o,
  output logic [ 3:0] wstrb_o,
  output logic        wvalid_o,
  input  logic        wready_i,
  input  logic [ 1:0] bresp_i,
  input  logic        bvalid_i,
  output logic        bready_o,
  output logic [19:0] araddr_o,
  output logic        arvalid_o,
  input  logic        arready_i,
  input  logic [31:0] rdata_i,
  input  logic [ 1:0] rresp_i,
  input  logic        rvalid_i,
  output logic        rready_o
);
  timeunit 1ns; timeprecision 1ps;

  semaphore bus = new(1);
  int errors;
  int accesses;
  bit trace = $test$plusargs("trace_regs");
  int timeout_cycles = 20_000;  // an access with no answer by then is an error

  typedef enum {
    WAIT_B,
    WAIT_AR,
    WAIT_R
  } wait_e;

  function automatic bit answered(wait_e which);
    case (which)
      WAIT_B:  return bvalid_i === 1'b1;
      WAIT_AR: return arready_i === 1'b1;
      default: return rvalid_i === 1'b1;
    endcase
  endfunction

  task automatic wait_for(input wait_e which, input string what, input logic [19:0] addr,
                          output bit timed_out);
    int waited = 0;
    timed_out = 1'b0;
    while (!answered(
        which
    )) begin
      @(posedge clk_i);
      if (++waited == timeout_cycles) begin
        errors++;
        timed_out = 1'b1;
        $error("AXI4-Lite %s for %05h: no answer in %0d cycles", what, addr, timeout_cycles);
        return;
      end
    end
  endtask

  initial begin
    awaddr_o  = '0;
    awvalid_o = 1'b0;
    wdata_o   = '0;
    wstrb_o   = '0;
    wvalid_o  = 1'b0;
    bready_o  = 1'b0;
    araddr_o  = '0;
    arvalid_o = 1'b0;
    rready_o  = 1'b0;
  end

  // Every access is driven from a falling edge. A call made in the time
  // step of a rising edge could otherwise miss that edge and take it for a
  // handshake. A call made at the edge that releases the reset is presented
  // in the first cycle after it.
  task automatic write_resp(input logic [19:0] addr, input logic [31:0] data,
                            output logic [1:0] resp);
    bit address_done = 1'b0;
    bit data_done = 1'b0;
    bit timed_out;
    int waited = 0;
    bus.get(1);
    @(negedge clk_i);
    awaddr_o  <= addr;
    awvalid_o <= 1'b1;
    wdata_o   <= data;
    wstrb_o   <= 4'hF;
    wvalid_o  <= 1'b1;
    bready_o  <= 1'b1;
    while (!(address_done && data_done)) begin
      @(posedge clk_i);
      if (++waited == timeout_cycles) begin
        errors++;
        $error("AXI4-Lite write %05h: address or data not taken in %0d cycles", addr, waited);
        awvalid_o <= 1'b0;
        wvalid_o  <= 1'b0;
        break;
      end
      if (awvalid_o && awready_i === 1'b1) begin
        address_done = 1'b1;
        awvalid_o <= 1'b0;
      end
      if (wvalid_o && wready_i === 1'b1) begin
        data_done = 1'b1;
        wvalid_o <= 1'b0;
      end
    end
    wait_for(WAIT_B, "write response", addr, timed_out);
    resp = timed_out ? 2'b11 : bresp_i;
    bready_o <= 1'b0;
    accesses++;
    if (trace) $display("%t axil write %05h = %08h resp %0d", $realtime, addr, data, resp);
    bus.put(1);
  endtask

  task automatic read_resp(input logic [19:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    bit timed_out;
    bus.get(1);
    @(negedge clk_i);
    araddr_o  <= addr;
    arvalid_o <= 1'b1;
    rready_o  <= 1'b1;
    @(posedge clk_i);
    wait_for(WAIT_AR, "read address", addr, timed_out);
    arvalid_o <= 1'b0;
    if (!timed_out) wait_for(WAIT_R, "read data", addr, timed_out);
    data = timed_out ? '0 : rdata_i;
    resp = timed_out ? 2'b11 : rresp_i;
    rready_o <= 1'b0;
    accesses++;
    if (trace) $display("%t axil read %05h = %08h resp %0d", $realtime, addr, data, resp);
    bus.put(1);
  endtask

  task automatic write(input logic [19:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    write_resp(addr, data, resp);
    if (resp != 2'b00) begin
      errors++;
      $error("AXI4-Lite write %05h = %08h answered %0d", addr, data, resp);
    end
  endtask

  task automatic read(input logic [19:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read_resp(addr, data, resp);
    if (resp != 2'b00) begin
      errors++;
      $error("AXI4-Lite read %05h answered %0d", addr, resp);
    end
  endtask

  task automatic expect_read(input logic [19:0] addr, input logic [31:0] want,
                             input logic [31:0] mask = '1, input string what = "");
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (want & mask)) begin
      errors++;
      $error("%s: read %05h = %08h, expected %08h (mask %08h)", what, addr, data, want, mask);
    end
  endtask
endmodule
