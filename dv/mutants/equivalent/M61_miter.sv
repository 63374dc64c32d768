// Tx tracker against its M61 copy, fed tx records from a model of the MAC.

module M61_miter
  import mtn_pkg::*;
#(
    parameter int unsigned N_LINE_PORTS = 1,
    parameter int unsigned PENDING_DEPTH = 8,
    parameter int unsigned N_GMII = 1,
    parameter int unsigned NUM_PORTS = N_LINE_PORTS + 1,
    parameter int unsigned NUM_TX_LANES = 2 * N_LINE_PORTS + 1,
    parameter int unsigned NUM_LINE_LANES = 2 * N_LINE_PORTS,
    parameter int unsigned QUEUE_W = PORT_W + CLASS_W,
    parameter int unsigned WIRE_W = 12,
    parameter int unsigned PROJ_W = 17
) (
    input logic clk_i,
    input logic rst_ni,
    input logic pend_valid_i,
    input lane_t pend_lane_i,
    input copy_t pend_copy_i,
    input class_t pend_class_i,
    input latest_start_t pend_close_i,
    input logic pend_return_i,
    input logic [N_LINE_PORTS-1:0] txrec_valid_i,
    input tx_record_t [N_LINE_PORTS-1:0] txrec_i,
    input logic [N_LINE_PORTS-1:0] tx_flush_i,
    input logic [N_LINE_PORTS-1:0] tx_written_valid_i,
    input logic [N_LINE_PORTS-1:0][1:0][7:0] tx_sent_i,
    input logic [NUM_LINE_LANES-1:0] mac_write_i,  // the MAC writes a record
    input logic ret_take_i,
    input lane_t ret_take_lane_i,
    input class_t ret_take_class_i,
    input logic ret_drop_i,
    input logic drop_valid_i,
    input lane_t drop_lane_i,
    input class_t drop_class_i,
    input copy_t drop_copy_i,
    input logic drop_return_i,
    input logic discard_valid_i,
    input port_t discard_port_i,
    input class_t discard_class_i,
    input copy_t discard_copy_i,
    input logic host_sent_valid_i,
    input copy_t host_sent_copy_i,
    input ts_t host_sent_ts_i,
    input logic sel_valid_i,
    input lane_t sel_lane_i,
    input logic [WIRE_W-1:0] sel_bytes_i,
    input logic rel_claim_i,
    input logic sev_ready_i
);

  // OUTPUTS OF BOTH SIDES
  typedef struct packed {
    logic [NUM_TX_LANES-1:0]                    pending_full;
    logic [N_LINE_PORTS-1:0]                    txrec_ready;
    logic [N_LINE_PORTS-1:0]                    flush_busy;
    logic [NUM_LINE_LANES-1:0][NUM_CLASSES-1:0] ret_valid;
    len_t [NUM_LINE_LANES-1:0][NUM_CLASSES-1:0] ret_length;
    logic [NUM_LINE_LANES-1:0][NUM_CLASSES-1:0] ret_classes;
    copy_t                                      ret_copy;
    logic                                       discard_room;
    logic                                       host_sent_ready;
    logic                                       refund_valid;
    logic [QUEUE_W-1:0]                         refund_queue;
    logic [WIRE_W-1:0]                          refund_bytes;
    logic                                       done_valid;
    logic [QUEUE_W-1:0]                         done_queue;
    logic                                       rel_valid;
    release_t                                   rel;
    logic                                       sev_valid;
    stat_event_t                                sev;
    logic                                       tsev_valid;
    ts_event_t                                  tsev;
    logic [NUM_LINE_LANES-1:0][PROJ_W-1:0]      lane_projection;
    logic [NUM_PORTS-1:0][31:0]                 projection;
    logic [NUM_PORTS-1:0][31:0]                 sent_count;
    logic [NUM_PORTS-1:0][31:0]                 drop_count;
    logic [N_LINE_PORTS-1:0][31:0]              late_count;
    logic [N_LINE_PORTS-1:0][31:0]              too_long_count;
    logic [N_LINE_PORTS-1:0][31:0]              overrun_count;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;
  logic [N_LINE_PORTS-1:0][1:0][3:0] tx_written;

  `define M61_TRACKER(side) \
      .clk_i             (clk_i), \
      .rst_ni            (rst_ni), \
      .pend_valid_i      (pend_valid_i), \
      .pend_lane_i       (pend_lane_i), \
      .pend_copy_i       (pend_copy_i), \
      .pend_class_i      (pend_class_i), \
      .pend_close_i      (pend_close_i), \
      .pend_return_i     (pend_return_i), \
      .pending_full_o    (side.pending_full), \
      .txrec_valid_i     (txrec_valid_i), \
      .txrec_i           (txrec_i), \
      .txrec_ready_o     (side.txrec_ready), \
      .tx_flush_i        (tx_flush_i), \
      .tx_written_valid_i(tx_written_valid_i), \
      .tx_written_i      (tx_written), \
      .tx_sent_i         (tx_sent_i), \
      .flush_busy_o      (side.flush_busy), \
      .ret_valid_o       (side.ret_valid), \
      .ret_length_o      (side.ret_length), \
      .ret_classes_o     (side.ret_classes), \
      .ret_take_i        (ret_take_i), \
      .ret_take_lane_i   (ret_take_lane_i), \
      .ret_take_class_i  (ret_take_class_i), \
      .ret_drop_i        (ret_drop_i), \
      .ret_copy_o        (side.ret_copy), \
      .drop_valid_i      (drop_valid_i), \
      .drop_lane_i       (drop_lane_i), \
      .drop_class_i      (drop_class_i), \
      .drop_copy_i       (drop_copy_i), \
      .drop_return_i     (drop_return_i), \
      .discard_valid_i   (discard_valid_i), \
      .discard_port_i    (discard_port_i), \
      .discard_class_i   (discard_class_i), \
      .discard_copy_i    (discard_copy_i), \
      .discard_room_o    (side.discard_room), \
      .host_sent_valid_i (host_sent_valid_i), \
      .host_sent_copy_i  (host_sent_copy_i), \
      .host_sent_ts_i    (host_sent_ts_i), \
      .host_sent_ready_o (side.host_sent_ready), \
      .sel_valid_i       (sel_valid_i), \
      .sel_lane_i        (sel_lane_i), \
      .sel_bytes_i       (sel_bytes_i), \
      .refund_valid_o    (side.refund_valid), \
      .refund_queue_o    (side.refund_queue), \
      .refund_bytes_o    (side.refund_bytes), \
      .done_valid_o      (side.done_valid), \
      .done_queue_o      (side.done_queue), \
      .rel_claim_i       (rel_claim_i), \
      .rel_valid_o       (side.rel_valid), \
      .rel_o             (side.rel), \
      .sev_valid_o       (side.sev_valid), \
      .sev_o             (side.sev), \
      .sev_ready_i       (sev_ready_i), \
      .tsev_valid_o      (side.tsev_valid), \
      .tsev_o            (side.tsev), \
      .lane_projection_o (side.lane_projection), \
      .projection_o      (side.projection), \
      .sent_count_o      (side.sent_count), \
      .drop_count_o      (side.drop_count), \
      .late_count_o      (side.late_count), \
      .too_long_count_o  (side.too_long_count), \
      .overrun_count_o   (side.overrun_count)

  mtn_tx_tracker #(
      .N_LINE_PORTS (N_LINE_PORTS),
      .PENDING_DEPTH(PENDING_DEPTH),
      .N_GMII       (N_GMII)
  ) u_gold (
      `M61_TRACKER(gold)
  );

  // The copy was elaborated on its own at the same sizes, so it takes no
  // parameters here.
  mtn_tx_tracker_m61 u_gate (
      `M61_TRACKER(gate)
  );

  // MAC RECORD MODEL
  // Per line lane: copies whose first word entered the transmit FIFO and
  // that have no record yet (owed), records written and not yet taken from
  // the crossing (crossing), and records written since the last tx_flush_i
  // pulse (written, 4 bits wrapping). A record is written only for an owed
  // copy, in lane order, and a pulse loses the owed copies and the records
  // in the crossing (Port MAC, Resets). No record is written in the pulse
  // cycle, so tx_written_i is final then.
  localparam int unsigned OWED_W = $clog2(PENDING_DEPTH) + 1;

  logic [NUM_LINE_LANES-1:0][OWED_W-1:0] owed_q;
  logic [NUM_LINE_LANES-1:0][OWED_W-1:0] crossing_q;
  logic [NUM_LINE_LANES-1:0][       3:0] written_q;
  logic [NUM_LINE_LANES-1:0]             push;
  logic [NUM_LINE_LANES-1:0]             write;
  logic [NUM_LINE_LANES-1:0]             take;

  for (genvar l = 0; l < NUM_LINE_LANES; l++) begin : g_model
    assign push[l] = pend_valid_i && (32'(pend_lane_i) == l);
    assign write[l] = mac_write_i[l] && (owed_q[l] != '0) && !tx_flush_i[l/2];
    assign take[l] = txrec_valid_i[l/2] && gold.txrec_ready[l/2] &&
        (32'(txrec_i[l/2].preempt) == l % 2);
    assign tx_written[l/2][l%2] = written_q[l];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owed_q[l]     <= '0;
        crossing_q[l] <= '0;
        written_q[l]  <= '0;
      end else if (tx_flush_i[l/2]) begin
        owed_q[l]     <= '0;
        crossing_q[l] <= '0;
        written_q[l]  <= '0;
      end else begin
        owed_q[l]     <= owed_q[l] + OWED_W'(push[l]) - OWED_W'(write[l]);
        crossing_q[l] <= crossing_q[l] + OWED_W'(write[l]) - OWED_W'(take[l]);
        written_q[l]  <= written_q[l] + 4'(write[l]);
      end
    end
  end

  // ASSUMPTIONS
  // Both sides leave reset together in the first cycle. A record is
  // presented only for a lane with a record in its crossing, since the MAC
  // returns one record per copy in lane order (Egress, Tx records and
  // events). No copy enters a full pending FIFO, and none enters a port
  // whose walk after a tx reset still runs, because the port is served again
  // only once the walk is done (Egress, Tx reset of a port). Every other
  // input is free.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (32'(pend_lane_i) < NUM_TX_LANES);
    for (int p = 0; p < N_LINE_PORTS; p++) begin
      if (txrec_valid_i[p]) assume (crossing_q[2*p+32'(txrec_i[p].preempt)] != '0);
    end
    for (int l = 0; l < NUM_LINE_LANES; l++) begin
      if (push[l]) begin
        assume (32'(owed_q[l]) + 32'(crossing_q[l]) < PENDING_DEPTH);
        assume (!gold.flush_busy[l/2]);
      end
    end
  end

  // COMPARISON
  always_comb begin
    if (started_q && rst_ni) assert (gold == gate);
  end

  // COVERS
  // A pulse that loses a record, and a second pulse while the walk of the
  // first still runs
  always_comb begin
    if (started_q && rst_ni) begin
      cover (tx_flush_i[0] && tx_written_valid_i[0] && (crossing_q[0] != '0));
      cover (tx_flush_i[0] && gold.flush_busy[0] && tx_written_valid_i[0] && (crossing_q[0] != '0));
    end
  end

  `undef M61_TRACKER

endmodule
