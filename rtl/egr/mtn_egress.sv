// Egress side: queues, scheduler, read engine, tx tracking and host port.

`include "mtn_assert.svh"

module mtn_egress #(
    parameter int unsigned N_LINE_PORTS = 10,
    parameter int unsigned N_LANES = 2 * N_LINE_PORTS + 1,
    parameter int unsigned N_QENTRIES = 4096,
    parameter int unsigned N_GMII = 8
) (
    input  logic                                           clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                           core_ready_i,
    input  mtn_pkg::ptp_time_t                             now_i,
    input  logic                                           enq_valid_i,
    input  mtn_pkg::enqueue_t                              enq_i,
    input  logic                                           rd_slot_i,
    output logic                                           rd_req_valid_o,
    output mtn_pkg::cell_t                                 rd_req_cell_o,
    output mtn_pkg::lane_t                                 rd_req_lane_o,
    input  logic                                           rd_word_valid_i,
    input  logic                 [             127:0]      rd_word_i,
    input  mtn_pkg::lane_t                                 rd_word_lane_i,
    input  logic                 [               1:0]      rd_word_index_i,
    input  mtn_pkg::cell_t                                 rd_next_i,
    output logic                                           rel_valid_o,
    output mtn_pkg::release_t                              rel_o,
    // tx lanes toward the ports: lane 2p express, 2p+1 preemptable
    output logic                 [2*N_LINE_PORTS-1:0]      txl_valid_o,
    output mtn_pkg::lane_word_t  [2*N_LINE_PORTS-1:0]      txl_word_o,
    input  logic                 [2*N_LINE_PORTS-1:0]      txl_ready_i,
    input  logic                 [2*N_LINE_PORTS-1:0][5:0] txl_space_i,
    input  logic                 [  N_LINE_PORTS-1:0]      tx_active_i,
    input  logic                 [  N_LINE_PORTS-1:0]      tx_flush_i,
    input  logic                 [  N_LINE_PORTS-1:0]      txrec_valid_i,
    input  mtn_pkg::tx_record_t  [  N_LINE_PORTS-1:0]      txrec_i,
    output logic                 [  N_LINE_PORTS-1:0]      txrec_ready_o,
    // host AXI4-Stream, core domain
    input  logic                 [              63:0]      s_axis_tdata_i,
    input  logic                 [               7:0]      s_axis_tkeep_i,
    input  logic                                           s_axis_tvalid_i,
    input  logic                                           s_axis_tlast_i,
    output logic                                           s_axis_tready_o,
    output logic                 [              63:0]      m_axis_tdata_o,
    output logic                 [               7:0]      m_axis_tkeep_o,
    output logic                                           m_axis_tvalid_o,
    output logic                                           m_axis_tlast_o,
    input  logic                                           m_axis_tready_i,
    // host rx lane toward the store
    output logic                                           host_valid_o,
    output mtn_pkg::lane_word_t                            host_word_o,
    input  logic                                           host_ready_i,
    // events
    output logic                                           sev_valid_o,
    output mtn_pkg::stat_event_t                           sev_o,
    output logic                                           tsev_valid_o,
    output mtn_pkg::ts_event_t                             tsev_o,
    input  mtn_pkg::tbl_req_t                              tbl_req_i,
    output mtn_pkg::tbl_rsp_t                              tbl_rsp_o,
    input  mtn_pkg::reg_req_t                              reg_req_i,
    output mtn_pkg::reg_rsp_t                              reg_rsp_o,
    output logic                                           init_done_o
);

  localparam int unsigned NUM_PORTS = N_LINE_PORTS + 1;
  localparam int unsigned NUM_CLASSES = mtn_pkg::NUM_CLASSES;
  localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam int unsigned NUM_TX_LANES = 2 * N_LINE_PORTS + 1;
  localparam int unsigned HOST_LANE = 2 * N_LINE_PORTS;
  localparam int unsigned QUEUE_W = mtn_pkg::PORT_W + mtn_pkg::CLASS_W;
  localparam int unsigned LENGTH_W = $clog2(N_QENTRIES + 1);
  localparam int unsigned CREDIT_W = 40;
  localparam int unsigned BOUND_W = 23;
  localparam int unsigned WIRE_W = 12;
  localparam int unsigned TX_DEPTH = 32;

  if (N_LANES != NUM_TX_LANES) begin : g_lane_check
    $error("N_LANES must be 2 * N_LINE_PORTS + 1");
  end

  // CONFIGURATION
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] preempt_map;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] cbs_enable;
  logic [NUM_QUEUES-1:0][31:0] idle_slope;
  logic [NUM_QUEUES-1:0][BOUND_W-1:0] hi_credit;
  logic [NUM_QUEUES-1:0][BOUND_W-1:0] lo_credit;
  logic [NUM_QUEUES-1:0][CREDIT_W-1:0] credit;

  // Gates plug in here; every class is open until they exist.
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] gate_open;
  assign gate_open = '1;

  // QUEUES
  logic deq_valid;
  logic [QUEUE_W-1:0] deq_queue;
  mtn_pkg::lane_t deq_lane;
  logic deq_copy_valid;
  mtn_pkg::copy_t deq_copy;
  logic [NUM_QUEUES-1:0][LENGTH_W-1:0] queue_length;
  logic [LENGTH_W-1:0] free_entries;

  mtn_queue_mgr #(
      .N_LINE_PORTS(N_LINE_PORTS),
      .N_QENTRIES  (N_QENTRIES)
  ) u_queue_mgr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enq_valid_i     (enq_valid_i),
      .enq_i           (enq_i),
      .deq_valid_i     (deq_valid),
      .deq_queue_i     (deq_queue),
      .deq_copy_valid_o(deq_copy_valid),
      .deq_copy_o      (deq_copy),
      .queue_length_o  (queue_length),
      .free_entries_o  (free_entries),
      .init_done_o     (init_done_o)
  );

  // SCHEDULER
  logic [NUM_TX_LANES-1:0] lane_idle;
  logic [NUM_PORTS-1:0] port_blocked;
  logic [NUM_PORTS-1:0] abort_busy;
  logic [N_LINE_PORTS-1:0] flush_busy;
  logic sel_valid;
  mtn_pkg::port_t sel_port;
  logic [WIRE_W-1:0] sel_bytes;

  // A port is out of service from its flush pulse until the flush has been
  // worked off, even where the MAC raises tx_active in the pulse cycle.
  always_comb begin
    port_blocked = abort_busy;
    for (int p = 0; p < N_LINE_PORTS; p++) begin
      port_blocked[p] = abort_busy[p] || flush_busy[p] || tx_flush_i[p] || !tx_active_i[p];
    end
  end

  mtn_scheduler #(
      .N_LINE_PORTS(N_LINE_PORTS),
      .N_QENTRIES  (N_QENTRIES)
  ) u_scheduler (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .queue_length_i   (queue_length),
      .gate_open_i      (gate_open),
      .port_blocked_i   (port_blocked),
      .preempt_map_i    (preempt_map),
      .cbs_enable_i     (cbs_enable),
      .idle_slope_i     (idle_slope),
      .hi_credit_i      (hi_credit),
      .lo_credit_i      (lo_credit),
      .credit_o         (credit),
      .lane_idle_i      (lane_idle),
      .deq_valid_o      (deq_valid),
      .deq_queue_o      (deq_queue),
      .deq_lane_o       (deq_lane),
      .deq_copy_valid_i (deq_copy_valid),
      .deq_wire_length_i(deq_copy.wire_length),
      .sel_valid_o      (sel_valid),
      .sel_port_o       (sel_port),
      .sel_bytes_o      (sel_bytes)
  );

  // READ ENGINE
  logic [NUM_TX_LANES-1:0][5:0] lane_space;
  logic [NUM_TX_LANES-1:0] pending_full;
  logic [NUM_TX_LANES-1:0] line_pending_full;
  logic host_pending_full;
  logic [5:0] host_space;
  logic [NUM_TX_LANES-1:0] push_valid;
  mtn_pkg::lane_word_t push_word;
  logic pend_valid;
  mtn_pkg::lane_t pend_lane;
  mtn_pkg::copy_t pend_copy;
  logic drop_valid;
  mtn_pkg::port_t drop_port;
  mtn_pkg::copy_t drop_copy;

  assign lane_space = {host_space, txl_space_i};
  always_comb begin
    pending_full = line_pending_full;
    pending_full[HOST_LANE] = host_pending_full;
  end

  mtn_read_engine #(
      .N_LINE_PORTS(N_LINE_PORTS),
      .N_GMII      (N_GMII),
      .TX_DEPTH    (TX_DEPTH)
  ) u_read_engine (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .deq_valid_i     (deq_valid),
      .deq_lane_i      (deq_lane),
      .deq_class_i     (deq_queue[mtn_pkg::CLASS_W-1:0]),
      .deq_copy_valid_i(deq_copy_valid),
      .deq_copy_i      (deq_copy),
      .lane_idle_o     (lane_idle),
      .port_blocked_i  (port_blocked),
      .tx_flush_i      (tx_flush_i),
      .abort_busy_o    (abort_busy),
      .rd_slot_i       (rd_slot_i),
      .rd_req_valid_o  (rd_req_valid_o),
      .rd_req_cell_o   (rd_req_cell_o),
      .rd_req_lane_o   (rd_req_lane_o),
      .rd_word_valid_i (rd_word_valid_i),
      .rd_word_i       (rd_word_i),
      .rd_word_lane_i  (rd_word_lane_i),
      .rd_word_index_i (rd_word_index_i),
      .rd_next_i       (rd_next_i),
      .lane_space_i    (lane_space),
      .pending_full_i  (pending_full),
      .push_valid_o    (push_valid),
      .push_word_o     (push_word),
      .pend_valid_o    (pend_valid),
      .pend_lane_o     (pend_lane),
      .pend_copy_o     (pend_copy),
      .rel_valid_o     (rel_valid_o),
      .rel_o           (rel_o),
      .drop_valid_o    (drop_valid),
      .drop_port_o     (drop_port),
      .drop_copy_o     (drop_copy)
  );

  assign txl_valid_o = push_valid[2*N_LINE_PORTS-1:0];
  assign txl_word_o  = {(2 * N_LINE_PORTS) {push_word}};

  // TX RECORDS AND EVENTS
  logic host_sent_valid;
  mtn_pkg::copy_t host_sent_copy;
  mtn_pkg::ts_t host_sent_ts;
  logic host_sent_ready;
  logic [NUM_PORTS-1:0][31:0] projection;
  logic [NUM_PORTS-1:0][31:0] sent_count;
  logic [NUM_PORTS-1:0][31:0] drop_count;

  mtn_tx_tracker #(
      .N_LINE_PORTS(N_LINE_PORTS)
  ) u_tx_tracker (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .pend_valid_i     (pend_valid && (32'(pend_lane) != HOST_LANE)),
      .pend_lane_i      (pend_lane),
      .pend_copy_i      (pend_copy),
      .pending_full_o   (line_pending_full),
      .txrec_valid_i    (txrec_valid_i),
      .txrec_i          (txrec_i),
      .txrec_ready_o    (txrec_ready_o),
      .tx_flush_i       (tx_flush_i),
      .flush_busy_o     (flush_busy),
      .drop_valid_i     (drop_valid),
      .drop_port_i      (drop_port),
      .drop_copy_i      (drop_copy),
      .host_sent_valid_i(host_sent_valid),
      .host_sent_copy_i (host_sent_copy),
      .host_sent_ts_i   (host_sent_ts),
      .host_sent_ready_o(host_sent_ready),
      .sel_valid_i      (sel_valid),
      .sel_port_i       (sel_port),
      .sel_bytes_i      (sel_bytes),
      .sev_valid_o      (sev_valid_o),
      .sev_o            (sev_o),
      .tsev_valid_o     (tsev_valid_o),
      .tsev_o           (tsev_o),
      .projection_o     (projection),
      .sent_count_o     (sent_count),
      .drop_count_o     (drop_count)
  );

  // HOST PORT
  logic [31:0] host_rx_frames;
  logic [31:0] host_rx_errors;
  logic [31:0] host_tx_frames;

  mtn_host_rx u_host_rx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .core_ready_i   (core_ready_i),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tkeep_i (s_axis_tkeep_i),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tready_o(s_axis_tready_o),
      .host_valid_o   (host_valid_o),
      .host_word_o    (host_word_o),
      .host_ready_i   (host_ready_i),
      .frame_count_o  (host_rx_frames),
      .error_count_o  (host_rx_errors)
  );

  mtn_host_tx #(
      .DEPTH(TX_DEPTH)
  ) u_host_tx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .now_i          (now_i),
      .push_valid_i   (push_valid[HOST_LANE]),
      .push_word_i    (push_word),
      .pend_valid_i   (pend_valid && (32'(pend_lane) == HOST_LANE)),
      .pend_copy_i    (pend_copy),
      .space_o        (host_space),
      .pending_full_o (host_pending_full),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tkeep_o (m_axis_tkeep_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .m_axis_tready_i(m_axis_tready_i),
      .sent_valid_o   (host_sent_valid),
      .sent_copy_o    (host_sent_copy),
      .sent_ts_o      (host_sent_ts),
      .sent_ready_i   (host_sent_ready),
      .frame_count_o  (host_tx_frames)
  );

  // REGISTERS
  mtn_egress_regs #(
      .N_LINE_PORTS(N_LINE_PORTS),
      .N_QENTRIES  (N_QENTRIES)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .reg_req_i       (reg_req_i),
      .reg_rsp_o       (reg_rsp_o),
      .preempt_map_o   (preempt_map),
      .cbs_enable_o    (cbs_enable),
      .idle_slope_o    (idle_slope),
      .hi_credit_o     (hi_credit),
      .lo_credit_o     (lo_credit),
      .credit_i        (credit),
      .queue_length_i  (queue_length),
      .projection_i    (projection),
      .sent_count_i    (sent_count),
      .drop_count_i    (drop_count),
      .free_entries_i  (free_entries),
      .init_done_i     (init_done_o),
      .host_rx_frames_i(host_rx_frames),
      .host_rx_errors_i(host_rx_errors),
      .host_tx_frames_i(host_tx_frames)
  );

  // TABLES
  // The egress side owns no table yet, so every command is refused.
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the strobe and the index of a command are needed to refuse it.
  mtn_pkg::tbl_req_t table_request;
  assign table_request = tbl_req_i;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_rsp_o <= '0;
    end else begin
      tbl_rsp_o.done   <= table_request.valid;
      tbl_rsp_o.status <= mtn_pkg::TBL_BAD_TABLE;
      tbl_rsp_o.index  <= table_request.index;
      tbl_rsp_o.data   <= '0;
    end
  end

  // CHECKS
  logic [2*N_LINE_PORTS-1:0] lane_active;
  always_comb begin
    for (int l = 0; l < 2 * N_LINE_PORTS; l++) begin
      lane_active[l] = tx_active_i[l/2];
    end
  end

  `MTN_ASSERT_NEVER(TxFifoRefused, |(txl_valid_o & ~txl_ready_i & lane_active), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(EventBeforeReady, (sev_valid_o || tsev_valid_o) && !core_ready_i, clk_i, rst_ni)

endmodule
