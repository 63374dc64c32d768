// Write-slot arbiter: express lanes of 10G ports, then of 1G ports, then preemptable lanes, then the host lane.

`include "mtn_assert.svh"

module mtn_slot_arbiter
  import mtn_pkg::*;
#(
    parameter int unsigned N_LINE_PORTS = 10,
    parameter int unsigned N_GMII = 8,  // ports below are 1G, the others 10G
    parameter int unsigned N_LANES = 2 * N_LINE_PORTS + 1,
    localparam int unsigned PORT_IDX_W = (N_LINE_PORTS > 1) ? $clog2(N_LINE_PORTS) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                eval_i,
    input  logic  [N_LANES-1:0] request_i,
    output logic                grant_valid_o,
    output lane_t               grant_lane_o
);

  logic [N_LINE_PORTS-1:0] fast_req;  // express lanes of 10G ports
  logic [N_LINE_PORTS-1:0] slow_req;  // express lanes of 1G ports
  logic [N_LINE_PORTS-1:0] preempt_req;
  logic                    host_req;
  logic [  PORT_IDX_W-1:0] fast_ptr_q;
  logic [  PORT_IDX_W-1:0] slow_ptr_q;
  logic [  PORT_IDX_W-1:0] preempt_ptr_q;
  logic                    fast_found;
  logic                    slow_found;
  logic                    preempt_found;
  logic [  PORT_IDX_W-1:0] fast_pick;
  logic [  PORT_IDX_W-1:0] slow_pick;
  logic [  PORT_IDX_W-1:0] preempt_pick;

  for (genvar p = 0; p < N_LINE_PORTS; p++) begin : g_split
    if (p >= N_GMII) begin : g_fast
      assign fast_req[p] = request_i[2*p];
      assign slow_req[p] = 1'b0;
    end else begin : g_slow
      assign fast_req[p] = 1'b0;
      assign slow_req[p] = request_i[2*p];
    end
    assign preempt_req[p] = request_i[2*p+1];
  end
  assign host_req = request_i[2*N_LINE_PORTS];

  // Round robin from the port after the last one served
  function automatic logic [PORT_IDX_W:0] rr_pick(logic [N_LINE_PORTS-1:0] req,
                                                  logic [PORT_IDX_W-1:0] start);
    logic                  found;
    logic [PORT_IDX_W-1:0] pick;
    logic [  PORT_IDX_W:0] index;
    found = 1'b0;
    pick  = '0;
    for (int unsigned i = 0; i < N_LINE_PORTS; i++) begin
      index = (PORT_IDX_W + 1)'(start) + (PORT_IDX_W + 1)'(i);
      if (index >= (PORT_IDX_W + 1)'(N_LINE_PORTS)) begin
        index = index - (PORT_IDX_W + 1)'(N_LINE_PORTS);
      end
      if (!found && req[index[PORT_IDX_W-1:0]]) begin
        found = 1'b1;
        pick  = index[PORT_IDX_W-1:0];
      end
    end
    return {found, pick};
  endfunction

  assign {fast_found, fast_pick} = rr_pick(fast_req, fast_ptr_q);
  assign {slow_found, slow_pick} = rr_pick(slow_req, slow_ptr_q);
  assign {preempt_found, preempt_pick} = rr_pick(preempt_req, preempt_ptr_q);

  always_comb begin
    grant_valid_o = eval_i && (fast_found || slow_found || preempt_found || host_req);
    grant_lane_o  = lane_t'(2 * N_LINE_PORTS);
    if (fast_found) begin
      grant_lane_o = lane_of(port_t'(fast_pick), 1'b0);
    end else if (slow_found) begin
      grant_lane_o = lane_of(port_t'(slow_pick), 1'b0);
    end else if (preempt_found) begin
      grant_lane_o = lane_of(port_t'(preempt_pick), 1'b1);
    end
  end

  function automatic logic [PORT_IDX_W-1:0] next_port(logic [PORT_IDX_W-1:0] port);
    return (port == PORT_IDX_W'(N_LINE_PORTS - 1)) ? '0 : port + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fast_ptr_q    <= '0;
      slow_ptr_q    <= '0;
      preempt_ptr_q <= '0;
    end else if (eval_i) begin
      if (fast_found) begin
        fast_ptr_q <= next_port(fast_pick);
      end else if (slow_found) begin
        slow_ptr_q <= next_port(slow_pick);
      end else if (preempt_found) begin
        preempt_ptr_q <= next_port(preempt_pick);
      end
    end
  end

  `MTN_ASSERT(GrantRequested, grant_valid_o |-> request_i[$clog2(N_LANES)'(grant_lane_o)], clk_i,
              rst_ni)
  `MTN_ASSERT(GrantOnlyAtEval, grant_valid_o |-> eval_i, clk_i, rst_ni)
  `MTN_ASSERT(FastExpressFirst, grant_valid_o && (fast_req != '0) |->
              (grant_lane_o == lane_of(port_t'(fast_pick), 1'b0)), clk_i, rst_ni)
  `MTN_ASSERT(ExpressBeforePreempt, grant_valid_o && ((fast_req | slow_req) != '0) |->
              !grant_lane_o[0] && (grant_lane_o != lane_t'(2 * N_LINE_PORTS)), clk_i, rst_ni)

endmodule
