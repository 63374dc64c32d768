// Per-stream statistics and latency unit.

`include "mtn_assert.svh"

module mtn_stats
  import mtn_pkg::*;
  import mtn_stats_pkg::*;
#(
    parameter int unsigned N_LINE_PORTS = MAX_LINE_PORTS,
    parameter int unsigned N_STREAMS = MAX_STREAMS
) (
    input  logic        clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  ptp_time_t   now_i,
    input  logic        iev_valid_i,
    input  stat_event_t iev_i,
    input  logic        eev_valid_i,
    input  stat_event_t eev_i,
    output logic        eev_ready_o,
    // No table is owned, so only the strobe and index of a command are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  tbl_req_t    tbl_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output tbl_rsp_t    tbl_rsp_o,
    input  reg_req_t    reg_req_i,
    output reg_rsp_t    reg_rsp_o,
    output logic        irq_snapshot_o,
    output logic        init_done_o
);

  localparam int unsigned N_RECORDS = N_STREAMS + N_LINE_PORTS + 1;

  // FRONT
  logic cur_gen;
  logic drained;
  logic copy_valid;
  record_index_t copy_index;
  logic copy_ready;
  logic upd_valid;
  stat_update_t upd;

  mtn_stats_front #(
      .N_STREAMS(N_STREAMS)
  ) u_front (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cur_gen_i   (cur_gen),
      .iev_valid_i (iev_valid_i),
      .iev_i       (iev_i),
      .eev_valid_i (eev_valid_i),
      .eev_i       (eev_i),
      .eev_ready_o (eev_ready_o),
      .copy_valid_i(copy_valid),
      .copy_index_i(copy_index),
      .copy_ready_o(copy_ready),
      .drained_o   (drained),
      .upd_valid_o (upd_valid),
      .upd_o       (upd)
  );

  // UPDATE PIPELINE AND RECORDS
  logic snap_cmd;
  logic clear_on_read;
  logic time_arm;
  logic [47:0] snap_at_sec;
  logic [29:0] snap_at_ns;
  logic time_fired;
  logic busy;
  logic done;
  logic window_req;
  record_index_t window_index;
  logic window_valid;
  stat_record_t window;

  mtn_stats_update #(
      .N_RECORDS(N_RECORDS)
  ) u_update (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .now_i          (now_i),
      .upd_valid_i    (upd_valid),
      .upd_i          (upd),
      .cur_gen_o      (cur_gen),
      .drained_i      (drained),
      .copy_valid_o   (copy_valid),
      .copy_index_o   (copy_index),
      .copy_ready_i   (copy_ready),
      .snap_cmd_i     (snap_cmd),
      .clear_on_read_i(clear_on_read),
      .time_arm_i     (time_arm),
      .snap_at_sec_i  (snap_at_sec),
      .snap_at_ns_i   (snap_at_ns),
      .time_fired_o   (time_fired),
      .busy_o         (busy),
      .done_o         (done),
      .init_done_o    (init_done_o),
      .window_req_i   (window_req),
      .window_index_i (window_index),
      .window_valid_o (window_valid),
      .window_o       (window)
  );

  // REGISTERS
  mtn_stats_regs #(
      .N_LINE_PORTS(N_LINE_PORTS),
      .N_STREAMS   (N_STREAMS),
      .N_RECORDS   (N_RECORDS)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reg_req_i      (reg_req_i),
      .reg_rsp_o      (reg_rsp_o),
      .snap_cmd_o     (snap_cmd),
      .clear_on_read_o(clear_on_read),
      .time_arm_o     (time_arm),
      .snap_at_sec_o  (snap_at_sec),
      .snap_at_ns_o   (snap_at_ns),
      .time_fired_i   (time_fired),
      .busy_i         (busy),
      .done_i         (done),
      .init_done_i    (init_done_o),
      .window_req_o   (window_req),
      .window_index_o (window_index),
      .window_valid_i (window_valid),
      .window_i       (window)
  );

  assign irq_snapshot_o = done;

  // TABLES
  // The unit owns no table, so every command in its range is answered at
  // once as a bad table.
  tbl_rsp_t tbl_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_rsp_q <= '0;
    end else begin
      tbl_rsp_q        <= '0;
      tbl_rsp_q.done   <= tbl_req_i.valid;
      tbl_rsp_q.status <= TBL_BAD_TABLE;
      tbl_rsp_q.index  <= tbl_req_i.index;
    end
  end

  assign tbl_rsp_o = tbl_rsp_q;

  // ASSERTIONS
  `MTN_ASSERT_KNOWN(a_rsp_known, reg_rsp_o.ready, clk_i, rst_ni)
  `MTN_ASSERT_KNOWN(a_irq_known, irq_snapshot_o, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(a_ingress_port_range, iev_valid_i && (32'(iev_i.port) > N_LINE_PORTS), clk_i,
                    rst_ni)
  `MTN_ASSERT_NEVER(a_egress_port_range, eev_valid_i && (32'(eev_i.port) > N_LINE_PORTS), clk_i,
                    rst_ni)
  `MTN_ASSERT_NEVER(a_events_before_init, (iev_valid_i || eev_valid_i) && !init_done_o, clk_i,
                    rst_ni)

endmodule
