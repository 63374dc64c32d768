// Write-slot arbiter: express lanes first, then preemptable lanes, then the host lane.

`include "mtn_assert.svh"

module mtn_slot_arbiter
  import mtn_pkg::*;
#(
    parameter int unsigned N_LINE_PORTS = 10,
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

  logic [N_LINE_PORTS-1:0] express_req;
  logic [N_LINE_PORTS-1:0] preempt_req;
  logic                    host_req;
  logic [  PORT_IDX_W-1:0] express_ptr_q;
  logic [  PORT_IDX_W-1:0] preempt_ptr_q;
  logic                    express_found;
  logic                    preempt_found;
  logic [  PORT_IDX_W-1:0] express_pick;
  logic [  PORT_IDX_W-1:0] preempt_pick;

  for (genvar p = 0; p < N_LINE_PORTS; p++) begin : g_split
    assign express_req[p] = request_i[2*p];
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

  assign {express_found, express_pick} = rr_pick(express_req, express_ptr_q);
  assign {preempt_found, preempt_pick} = rr_pick(preempt_req, preempt_ptr_q);

  always_comb begin
    grant_valid_o = eval_i && (express_found || preempt_found || host_req);
    grant_lane_o  = lane_t'(2 * N_LINE_PORTS);
    if (express_found) begin
      grant_lane_o = lane_of(port_t'(express_pick), 1'b0);
    end else if (preempt_found) begin
      grant_lane_o = lane_of(port_t'(preempt_pick), 1'b1);
    end
  end

  function automatic logic [PORT_IDX_W-1:0] next_port(logic [PORT_IDX_W-1:0] port);
    return (port == PORT_IDX_W'(N_LINE_PORTS - 1)) ? '0 : port + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      express_ptr_q <= '0;
      preempt_ptr_q <= '0;
    end else if (eval_i) begin
      if (express_found) begin
        express_ptr_q <= next_port(express_pick);
      end else if (preempt_found) begin
        preempt_ptr_q <= next_port(preempt_pick);
      end
    end
  end

  `MTN_ASSERT(GrantRequested, grant_valid_o |-> request_i[$clog2(N_LANES)'(grant_lane_o)], clk_i,
              rst_ni)
  `MTN_ASSERT(GrantOnlyAtEval, grant_valid_o |-> eval_i, clk_i, rst_ni)

endmodule
