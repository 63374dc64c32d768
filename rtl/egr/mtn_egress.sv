// Egress side: queues, scheduler, read engine, tx tracking and host port.

`include "mtn_assert.svh"

module mtn_egress #(
    parameter int unsigned N_LINE_PORTS = 10,
    parameter int unsigned N_LANES = 2 * N_LINE_PORTS + 1,
    parameter int unsigned N_QENTRIES = 4096,
    parameter int unsigned N_GMII = 8,
    parameter bit EXTERNAL_GATES = 1'b0  // testbench drives gate_status_i
) (
    input  logic                                                 clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                 core_ready_i,
    input  mtn_pkg::ptp_time_t                                   now_i,
    input  mtn_pkg::time_bcast_t                                 time_bcast_i,
    input  logic                                                 enq_valid_i,
    input  mtn_pkg::enqueue_t                                    enq_i,
    input  logic                                                 rd_slot_i,
    output logic                                                 rd_req_valid_o,
    output mtn_pkg::cell_t                                       rd_req_cell_o,
    output mtn_pkg::lane_t                                       rd_req_lane_o,
    input  logic                                                 rd_word_valid_i,
    input  logic                  [             127:0]           rd_word_i,
    input  mtn_pkg::lane_t                                       rd_word_lane_i,
    input  logic                  [               1:0]           rd_word_index_i,
    input  mtn_pkg::cell_t                                       rd_next_i,
    output logic                                                 rel_valid_o,
    output mtn_pkg::release_t                                    rel_o,
    // tx lanes toward the ports: lane 2p express, 2p+1 preemptable
    output logic                  [2*N_LINE_PORTS-1:0]           txl_valid_o,
    output mtn_pkg::lane_word_t   [2*N_LINE_PORTS-1:0]           txl_word_o,
    input  logic                  [2*N_LINE_PORTS-1:0]           txl_ready_i,
    input  logic                  [2*N_LINE_PORTS-1:0][5:0]      txl_space_i,
    input  logic                  [  N_LINE_PORTS-1:0]           tx_active_i,
    input  logic                  [  N_LINE_PORTS-1:0]           preempt_active_i,
    output logic                  [  N_LINE_PORTS-1:0]           mm_hold_o,
    output mtn_pkg::gate_gen_t    [  N_LINE_PORTS-1:0]           gate_generation_o,
    // Used only with EXTERNAL_GATES, where a testbench stands in for the gates.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtn_pkg::gate_status_t [  N_LINE_PORTS-1:0]           gate_status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  [  N_LINE_PORTS-1:0]           tx_flush_i,
    input  logic                  [  N_LINE_PORTS-1:0]           tx_written_valid_i,
    input  logic                  [  N_LINE_PORTS-1:0][1:0][3:0] tx_written_i,
    input  logic                  [  N_LINE_PORTS-1:0][1:0][7:0] tx_sent_i,
    input  logic                  [  N_LINE_PORTS-1:0]           txrec_valid_i,
    input  mtn_pkg::tx_record_t   [  N_LINE_PORTS-1:0]           txrec_i,
    output logic                  [  N_LINE_PORTS-1:0]           txrec_ready_o,
    // host AXI4-Stream, core domain
    input  logic                  [              63:0]           s_axis_tdata_i,
    input  logic                  [               7:0]           s_axis_tkeep_i,
    input  logic                                                 s_axis_tvalid_i,
    input  logic                                                 s_axis_tlast_i,
    output logic                                                 s_axis_tready_o,
    output logic                  [              63:0]           m_axis_tdata_o,
    output logic                  [               7:0]           m_axis_tkeep_o,
    output logic                                                 m_axis_tvalid_o,
    output logic                                                 m_axis_tlast_o,
    input  logic                                                 m_axis_tready_i,
    // host rx lane toward the store
    output logic                                                 host_valid_o,
    output mtn_pkg::lane_word_t                                  host_word_o,
    input  logic                                                 host_ready_i,
    // events
    output logic                                                 sev_valid_o,
    output mtn_pkg::stat_event_t                                 sev_o,
    input  logic                                                 sev_ready_i,
    output logic                                                 tsev_valid_o,
    output mtn_pkg::ts_event_t                                   tsev_o,
    input  mtn_pkg::tbl_req_t                                    tbl_req_i,
    output mtn_pkg::tbl_rsp_t                                    tbl_rsp_o,
    input  mtn_pkg::reg_req_t                                    reg_req_i,
    output mtn_pkg::reg_rsp_t                                    reg_rsp_o,
    input  mtn_pkg::reg_req_t                                    gate_reg_req_i,
    output mtn_pkg::reg_rsp_t                                    gate_reg_rsp_o,
    output logic                                                 irq_gate_change_o,
    input  logic                  [ mtn_pkg::NUM_CLASSES-1:0]    sched_classes_i,
    output logic                                                 init_done_o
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
  localparam int unsigned NUM_LINE_LANES = 2 * N_LINE_PORTS;
  localparam int unsigned NUM_LINE_QUEUES = N_LINE_PORTS * NUM_CLASSES;
  localparam int unsigned PROJ_W = 17;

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
  logic [N_LINE_PORTS-1:0][15:0] path_express;
  logic [N_LINE_PORTS-1:0][15:0] path_preempt;
  logic [N_LINE_PORTS-1:0][1:0] add_frag_size;
  mtn_pkg::len_t [NUM_LINE_QUEUES-1:0] max_sdu;

  // GATES
  // Gate list commands go to the gate engines, every other table number of
  // the egress side is refused.
  mtn_pkg::gate_status_t [N_LINE_PORTS-1:0] gate_status;
  mtn_pkg::gate_runs_t [N_LINE_PORTS-1:0] gate_runs;
  logic [N_LINE_PORTS-1:0] gate_enable;
  logic [N_LINE_PORTS-1:0] gate_renew;
  mtn_pkg::tbl_req_t gates_tbl_req;
  mtn_pkg::tbl_rsp_t gates_tbl_rsp;
  logic gates_init_done;
  logic queue_init_done;

  always_comb begin
    gates_tbl_req = tbl_req_i;
    gates_tbl_req.valid = tbl_req_i.valid && (tbl_req_i.table_id == mtn_pkg::TBL_GATE_LIST);
  end

  if (EXTERNAL_GATES) begin : g_external_gates
    assign gate_status = gate_status_i;
    assign gate_enable = '1;
    assign gate_generation_o = '0;
    mtn_gate_watch #(
        .N_LINE_PORTS(N_LINE_PORTS)
    ) u_watch (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .now_i        (now_i),
        .gate_status_i(gate_status_i),
        .gate_runs_o  (gate_runs)
    );
    assign gate_reg_rsp_o = '{ready: gate_reg_req_i.valid, error: 1'b1, rdata: '0};
    assign irq_gate_change_o = 1'b0;
    assign gates_tbl_rsp = '0;
    assign gates_init_done = 1'b1;
  end else begin : g_gates
    mtn_gates #(
        .N_LINE_PORTS(N_LINE_PORTS)
    ) u_gates (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .time_bcast_i (time_bcast_i),
        .reg_req_i    (gate_reg_req_i),
        .reg_rsp_o    (gate_reg_rsp_o),
        .tbl_req_i    (gates_tbl_req),
        .tbl_rsp_o    (gates_tbl_rsp),
        .init_done_o  (gates_init_done),
        .gate_status_o(gate_status),
        .gate_runs_o  (gate_runs),
        .gate_enable_o(gate_enable),
        .gate_generation_o(gate_generation_o),
        .renew_i      (gate_renew),
        .irq_change_o (irq_gate_change_o)
    );
  end

  for (genvar p = 0; p < N_LINE_PORTS; p++) begin : g_hold
    assign mm_hold_o[p] = gate_status[p].hold;
  end

  // QUEUES
  logic deq_valid;
  logic deq_return;
  logic deq_discard;
  logic [QUEUE_W-1:0] deq_queue;
  mtn_pkg::lane_t deq_lane;
  logic queue_copy_valid;
  mtn_pkg::copy_t queue_copy;
  logic deq_copy_valid;
  mtn_pkg::copy_t deq_copy;
  logic [NUM_QUEUES-1:0][LENGTH_W-1:0] queue_length;
  logic [NUM_QUEUES-1:0] queue_occupied;
  logic [NUM_QUEUES-1:0][LENGTH_W-1:0] queue_nonempty;
  logic [NUM_QUEUES-1:0] head_known;
  mtn_pkg::len_t [NUM_QUEUES-1:0] head_length;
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
      .deq_copy_valid_o(queue_copy_valid),
      .deq_copy_o      (queue_copy),
      .queue_length_o  (queue_length),
      .occupied_o      (queue_occupied),
      .head_known_o    (head_known),
      .head_length_o   (head_length),
      .free_entries_o  (free_entries),
      .init_done_o     (queue_init_done)
  );

  assign init_done_o = queue_init_done && gates_init_done;

  // The scheduler only tests its queue lengths for zero. It gets the occupied
  // flags, which are flops, because the exact length counts a dequeue a cycle
  // late and takes a subtraction.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_nonempty[q] = LENGTH_W'(queue_occupied[q]);
    end
  end

  // SCHEDULER
  logic [NUM_TX_LANES-1:0] lane_idle;
  logic [NUM_PORTS-1:0] port_blocked;
  logic [NUM_PORTS-1:0] abort_busy;
  logic [N_LINE_PORTS-1:0] flush_busy;
  logic sel_valid;
  mtn_pkg::lane_t sel_lane;
  logic [WIRE_W-1:0] sel_bytes;
  logic latest_valid;
  mtn_pkg::lane_t latest_lane;
  mtn_pkg::latest_start_t latest;
  mtn_pkg::latest_start_t close;
  logic [NUM_LINE_LANES-1:0][NUM_CLASSES-1:0] ret_valid;
  mtn_pkg::copy_t ret_copy;
  mtn_pkg::len_t [NUM_LINE_LANES-1:0][NUM_CLASSES-1:0] ret_length;
  logic [NUM_LINE_LANES-1:0][NUM_CLASSES-1:0] ret_classes;
  logic [NUM_LINE_LANES-1:0][PROJ_W-1:0] lane_projection;
  logic refund_valid;
  logic [QUEUE_W-1:0] refund_queue;
  logic [WIRE_W-1:0] refund_bytes;
  logic done_valid;
  logic [QUEUE_W-1:0] done_queue;
  logic discard_room;
  logic discard_copy_valid;
  logic [NUM_TX_LANES-1:0] line_pending_full;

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
      .N_QENTRIES  (N_QENTRIES),
      .N_GMII      (N_GMII)
  ) u_scheduler (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .now_i             (now_i),
      .queue_length_i    (queue_nonempty),
      .head_known_i      (head_known),
      .head_length_i     (head_length),
      .ret_valid_i       (ret_valid),
      .ret_length_i      (ret_length),
      .ret_classes_i     (ret_classes),
      .lane_full_i       (line_pending_full[NUM_LINE_LANES-1:0]),
      .gate_status_i     (gate_status),
      .gate_runs_i       (gate_runs),
      .gate_enable_i     (gate_enable),
      .gate_generation_i (gate_generation_o),
      .preempt_active_i  (preempt_active_i),
      .port_blocked_i    (port_blocked),
      .projection_i      (lane_projection),
      .preempt_map_i     (preempt_map),
      .cbs_enable_i      (cbs_enable),
      .idle_slope_i      (idle_slope),
      .hi_credit_i       (hi_credit),
      .lo_credit_i       (lo_credit),
      .credit_o          (credit),
      .path_express_i    (path_express),
      .path_preempt_i    (path_preempt),
      .add_frag_size_i   (add_frag_size),
      .max_sdu_i         (max_sdu),
      .lane_idle_i       (lane_idle),
      .refund_valid_i    (refund_valid),
      .refund_queue_i    (refund_queue),
      .refund_bytes_i    (refund_bytes),
      .done_valid_i      (done_valid),
      .done_queue_i      (done_queue),
      .discard_room_i    (discard_room),
      .deq_valid_o       (deq_valid),
      .deq_return_o      (deq_return),
      .deq_discard_o     (deq_discard),
      .deq_queue_o       (deq_queue),
      .deq_lane_o        (deq_lane),
      .deq_copy_valid_i  (deq_copy_valid || discard_copy_valid),
      .deq_wire_length_i (deq_copy.wire_length),
      .sel_valid_o       (sel_valid),
      .sel_lane_o        (sel_lane),
      .sel_bytes_o       (sel_bytes),
      .latest_valid_o    (latest_valid),
      .latest_lane_o     (latest_lane),
      .latest_o          (latest),
      .close_o           (close),
      .renew_o           (gate_renew)
  );

  // COPY TO THE LANE OR THE DISCARDS
  // A copy taken from a lane's returned copies comes from the tracker in the
  // cycle in which a queue copy comes from the head flops.
  logic lane_deq_valid;
  logic return_pending_q;
  logic discard_pending_q;
  mtn_pkg::port_t discard_port_q;
  mtn_pkg::class_t discard_class_q;

  assign lane_deq_valid = (deq_valid || deq_return) && !deq_discard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_pending_q  <= 1'b0;
      discard_pending_q <= 1'b0;
      discard_port_q    <= '0;
      discard_class_q   <= '0;
    end else begin
      return_pending_q  <= deq_return;
      discard_pending_q <= deq_discard;
      if (deq_discard) begin
        discard_port_q  <= mtn_pkg::port_t'(deq_queue >> mtn_pkg::CLASS_W);
        discard_class_q <= deq_queue[mtn_pkg::CLASS_W-1:0];
      end
    end
  end

  assign deq_copy = return_pending_q ? ret_copy : queue_copy;
  assign deq_copy_valid = (queue_copy_valid || return_pending_q) && !discard_pending_q;
  assign discard_copy_valid = (queue_copy_valid || return_pending_q) && discard_pending_q;

  // READ ENGINE
  logic [NUM_TX_LANES-1:0][5:0] lane_space;
  logic [NUM_TX_LANES-1:0] pending_full;
  logic [NUM_TX_LANES-1:0] pending_empty;
  logic host_pending_full;
  logic [5:0] host_space;
  logic [NUM_TX_LANES-1:0] push_valid;
  mtn_pkg::lane_word_t push_word;
  logic pend_valid;
  mtn_pkg::lane_t pend_lane;
  mtn_pkg::copy_t pend_copy;
  mtn_pkg::class_t pend_class;
  mtn_pkg::latest_start_t pend_close;
  logic pend_return;
  logic drop_return;
  logic rel_claim;
  logic engine_rel_valid;
  mtn_pkg::release_t engine_rel;
  logic tracker_rel_valid;
  mtn_pkg::release_t tracker_rel;
  logic drop_valid;
  mtn_pkg::lane_t drop_lane;
  mtn_pkg::class_t drop_class;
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
      .deq_valid_i     (lane_deq_valid),
      .deq_lane_i      (deq_lane),
      .deq_class_i     (deq_queue[mtn_pkg::CLASS_W-1:0]),
      .deq_return_i    (deq_return),
      .deq_copy_valid_i(deq_copy_valid),
      .deq_copy_i      (deq_copy),
      .lane_idle_o     (lane_idle),
      .latest_valid_i  (latest_valid),
      .latest_lane_i   (latest_lane),
      .latest_i        (latest),
      .close_i         (close),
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
      .pending_empty_i (pending_empty),
      .sched_classes_i (sched_classes_i),
      .push_valid_o    (push_valid),
      .push_word_o     (push_word),
      .pend_valid_o    (pend_valid),
      .pend_lane_o     (pend_lane),
      .pend_copy_o     (pend_copy),
      .pend_class_o    (pend_class),
      .pend_close_o    (pend_close),
      .pend_return_o   (pend_return),
      .rel_claim_o     (rel_claim),
      .rel_valid_o     (engine_rel_valid),
      .rel_o           (engine_rel),
      .drop_valid_o    (drop_valid),
      .drop_lane_o     (drop_lane),
      .drop_class_o    (drop_class),
      .drop_copy_o     (drop_copy),
      .drop_return_o   (drop_return),
      .event_ready_i   (sev_ready_i)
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

  logic [N_LINE_PORTS-1:0][31:0] late_count;
  logic [N_LINE_PORTS-1:0][31:0] too_long_count;
  logic [N_LINE_PORTS-1:0][31:0] overrun_count;

  mtn_tx_tracker #(
      .N_LINE_PORTS(N_LINE_PORTS),
      .N_GMII      (N_GMII)
  ) u_tx_tracker (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pend_valid_i      (pend_valid && (32'(pend_lane) != HOST_LANE)),
      .pend_lane_i       (pend_lane),
      .pend_copy_i       (pend_copy),
      .pend_class_i      (pend_class),
      .pend_close_i      (pend_close),
      .pend_return_i     (pend_return),
      .pending_full_o    (line_pending_full),
      .pending_empty_o   (pending_empty),
      .txrec_valid_i     (txrec_valid_i),
      .txrec_i           (txrec_i),
      .txrec_ready_o     (txrec_ready_o),
      .tx_flush_i        (tx_flush_i),
      .tx_written_valid_i(tx_written_valid_i),
      .tx_written_i      (tx_written_i),
      .tx_sent_i         (tx_sent_i),
      .flush_busy_o      (flush_busy),
      .ret_valid_o       (ret_valid),
      .ret_length_o      (ret_length),
      .ret_classes_o     (ret_classes),
      .ret_take_i        (deq_return && !deq_discard),
      .ret_take_lane_i   (deq_lane),
      .ret_take_class_i  (deq_queue[mtn_pkg::CLASS_W-1:0]),
      .ret_drop_i        (deq_return && deq_discard),
      .ret_copy_o        (ret_copy),
      .drop_valid_i      (drop_valid),
      .drop_lane_i       (drop_lane),
      .drop_class_i      (drop_class),
      .drop_copy_i       (drop_copy),
      .drop_return_i     (drop_return),
      .discard_valid_i   (discard_copy_valid),
      .discard_port_i    (discard_port_q),
      .discard_class_i   (discard_class_q),
      .discard_copy_i    (deq_copy),
      .discard_room_o    (discard_room),
      .host_sent_valid_i (host_sent_valid),
      .host_sent_copy_i  (host_sent_copy),
      .host_sent_ts_i    (host_sent_ts),
      .host_sent_ready_o (host_sent_ready),
      .sel_valid_i       (sel_valid),
      .sel_lane_i        (sel_lane),
      .sel_bytes_i       (sel_bytes),
      .refund_valid_o    (refund_valid),
      .refund_queue_o    (refund_queue),
      .refund_bytes_o    (refund_bytes),
      .done_valid_o      (done_valid),
      .done_queue_o      (done_queue),
      .rel_claim_i       (rel_claim),
      .rel_valid_o       (tracker_rel_valid),
      .rel_o             (tracker_rel),
      .sev_valid_o       (sev_valid_o),
      .sev_o             (sev_o),
      .sev_ready_i       (sev_ready_i),
      .tsev_valid_o      (tsev_valid_o),
      .tsev_o            (tsev_o),
      .lane_projection_o (lane_projection),
      .projection_o      (projection),
      .sent_count_o      (sent_count),
      .drop_count_o      (drop_count),
      .late_count_o      (late_count),
      .too_long_count_o  (too_long_count),
      .overrun_count_o   (overrun_count)
  );

  // The read engine and the tracker never release in the same cycle.
  assign rel_valid_o = engine_rel_valid || tracker_rel_valid;
  assign rel_o = engine_rel_valid ? engine_rel : tracker_rel;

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
      .N_QENTRIES  (N_QENTRIES),
      .N_GMII      (N_GMII)
  ) u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .reg_req_i         (reg_req_i),
      .reg_rsp_o         (reg_rsp_o),
      .preempt_map_o     (preempt_map),
      .cbs_enable_o      (cbs_enable),
      .idle_slope_o      (idle_slope),
      .hi_credit_o       (hi_credit),
      .lo_credit_o       (lo_credit),
      .path_express_o    (path_express),
      .path_preempt_o    (path_preempt),
      .add_frag_size_o   (add_frag_size),
      .max_sdu_o         (max_sdu),
      .credit_i          (credit),
      .queue_length_i    (queue_length),
      .projection_i      (projection),
      .sent_count_i      (sent_count),
      .drop_count_i      (drop_count),
      .late_count_i      (late_count),
      .too_long_count_i  (too_long_count),
      .overrun_count_i   (overrun_count),
      .free_entries_i    (free_entries),
      .init_done_i       (init_done_o),
      .host_rx_frames_i  (host_rx_frames),
      .host_rx_errors_i  (host_rx_errors),
      .host_tx_frames_i  (host_tx_frames)
  );

  // TABLES
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the strobe, table number and index of a command are needed to refuse it.
  mtn_pkg::tbl_req_t table_request;
  assign table_request = tbl_req_i;
  /* verilator lint_on UNUSEDSIGNAL */
  mtn_pkg::tbl_rsp_t refused_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= '0;
    end else begin
      refused_q.done   <= table_request.valid && (table_request.table_id != mtn_pkg::TBL_GATE_LIST);
      refused_q.status <= mtn_pkg::TBL_BAD_TABLE;
      refused_q.index  <= table_request.index;
      refused_q.data   <= '0;
    end
  end

  assign tbl_rsp_o = refused_q.done ? refused_q : gates_tbl_rsp;

  // CHECKS
  logic [2*N_LINE_PORTS-1:0] lane_active;
  always_comb begin
    for (int l = 0; l < 2 * N_LINE_PORTS; l++) begin
      lane_active[l] = tx_active_i[l/2];
    end
  end

  `MTN_ASSERT_NEVER(TxFifoRefused, |(txl_valid_o & ~txl_ready_i & lane_active), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(TableDoneCollision, refused_q.done && gates_tbl_rsp.done, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(ReleaseCollision, engine_rel_valid && tracker_rel_valid, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(EventBeforeReady, (sev_valid_o || tsev_valid_o) && !core_ready_i, clk_i, rst_ni)

endmodule
