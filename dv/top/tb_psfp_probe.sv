// Passive watch on the policing unit's request and answer ports, bound to every mtn_psfp.

package tb_psfp_probe_pkg;
  timeunit 1ns; timeprecision 1ps;

  typedef struct {
    longint cycle;  // core cycle of the request, counted by the probe
    mtn_pkg::psfp_req_t req;
    mtn_pkg::ptp_time_t now_request;
    mtn_pkg::ptp_time_t now_check;  // master time in the cycle after the request
    mtn_pkg::ptp_time_t now_gate;  // master time two cycles after the request, when the gate is read
    mtn_pkg::psfp_res_t res;
    int latency;  // cycles from request to answer
  } psfp_event_t;

  mailbox #(psfp_event_t) events = new();
  bit probe_on;  // set by the policing tests alone
  int protocol_errors;
  int requests;
  mtn_pkg::ptp_time_t step_landed[$];  // master time in the first cycle of each new epoch

endpackage

module tb_psfp_probe
  import mtn_pkg::*;
  import tb_psfp_probe_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input time_bcast_t time_bcast_i,
    input logic        req_valid_i,
    input psfp_req_t   req_i,
    input logic        res_valid_o,
    input psfp_res_t   res_o
);
  timeunit 1ns; timeprecision 1ps;

  longint cycle = 0;
  longint last_request = -10;
  psfp_event_t open[$];
  logic [mtn_pkg::EPOCH_W-1:0] last_epoch;

  // Every value is taken at the clock edge, so it is the one the unit saw
  always @(posedge clk_i) if (probe_on) begin
    if (!rst_ni) begin
      open.delete();
      last_request = -10;
    end else begin
      cycle++;
      if (cycle > 1 && time_bcast_i.now.epoch != last_epoch) step_landed.push_back(time_bcast_i.now);
      last_epoch = time_bcast_i.now.epoch;
      foreach (open[i]) begin
        if (open[i].cycle == cycle - 1) open[i].now_check = time_bcast_i.now;
        if (open[i].cycle == cycle - 2) open[i].now_gate = time_bcast_i.now;
      end

      if (res_valid_o) begin
        if (open.size() == 0) begin
          protocol_errors++;
          $error("policing answer without a request");
        end else begin
          psfp_event_t event_done;
          event_done = open.pop_front();
          event_done.res = res_o;
          event_done.latency = int'(cycle - event_done.cycle);
          if (event_done.latency != 4) begin
            protocol_errors++;
            $error("policing answer %0d cycles after its request", event_done.latency);
          end
          void'(events.try_put(event_done));
        end
      end

      if (req_valid_i) begin
        psfp_event_t event_new;
        if (cycle - last_request < 2) begin
          protocol_errors++;
          $error("policing requests one cycle apart");
        end
        last_request = cycle;
        event_new.cycle = cycle;
        event_new.req = req_i;
        event_new.now_request = time_bcast_i.now;
        event_new.now_check = time_bcast_i.now;
        event_new.now_gate = time_bcast_i.now;
        open.push_back(event_new);
        requests++;
      end
    end
  end
endmodule
