// Gate engines of N ports on their own, with the signals and the core clock
// of the benches that drive them

logic clk;
logic rst_n;
reg_req_t reg_req;
reg_rsp_t reg_rsp;
tbl_req_t tbl_req;
tbl_rsp_t tbl_rsp;
logic init_done;
gate_status_t [N-1:0] status;
gate_runs_t [N-1:0] runs;
logic [N-1:0] gate_enable;
gate_gen_t [N-1:0] generation;
logic irq_change;
time_bcast_t bcast;

initial begin
  clk = 1'b0;
  forever #(PERIOD / 2) clk = !clk;
end

mtn_gates #(
    .N_LINE_PORTS(N)
) dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .time_bcast_i     (bcast),
    .reg_req_i        (reg_req),
    .reg_rsp_o        (reg_rsp),
    .tbl_req_i        (tbl_req),
    .tbl_rsp_o        (tbl_rsp),
    .init_done_o      (init_done),
    .gate_status_o    (status),
    .gate_runs_o      (runs),
    .gate_enable_o    (gate_enable),
    .gate_generation_o(generation),
    .renew_i          ('0),
    .irq_change_o     (irq_change)
);
