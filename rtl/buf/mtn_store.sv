// Store: ingress lanes, cell buffer, buffer manager and commit with policing and replication.

`include "mtn_assert.svh"

module mtn_store
  import mtn_pkg::*;
  import mtn_store_pkg::*;
#(
    parameter int unsigned N_LINE_PORTS = 10,
    parameter int unsigned N_GMII = 8,  // ports below are 1G, the others 10G
    parameter int unsigned N_LANES = 2 * N_LINE_PORTS + 1,
    parameter int unsigned N_CELLS = 4096,
    parameter int unsigned N_QENTRIES = 4096,
    parameter int unsigned N_STREAMS = 1024,
    parameter int unsigned N_STREAM_GATES = 32,
    parameter int unsigned N_METERS = 256
) (
    input logic      clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertion macros sample the reset in their disable condition.
    input logic      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input ptp_time_t now_i,
    input time_bcast_t time_bcast_i,

    // RX LANES
    input  logic       [     N_LANES-1:0] lane_valid_i,
    input  lane_word_t [     N_LANES-1:0] lane_word_i,
    output logic       [     N_LANES-1:0] lane_ready_o,
    input  logic       [N_LINE_PORTS-1:0] rx_flush_i,
    input  logic       [N_LINE_PORTS-1:0][RX_LOST_W-1:0] rx_lost_i,

    // FORWARDING
    output logic       hdr_valid_o,
    output hdr_req_t   hdr_o,
    input  logic       dec_valid_i,
    input  decision_t  dec_i,
    output logic       learn_valid_o,
    output learn_req_t learn_o,

    // ENQUEUE
    output logic     enq_valid_o,
    output enqueue_t enq_o,

    // CELL READS
    output logic               rd_slot_o,
    input  logic               rd_req_valid_i,
    input  cell_t              rd_req_cell_i,
    input  lane_t              rd_req_lane_i,
    output logic               rd_word_valid_o,
    output logic  [WORD_W-1:0] rd_word_o,
    output lane_t              rd_word_lane_o,
    output logic  [       1:0] rd_word_index_o,
    output cell_t              rd_next_o,

    // RELEASES
    input logic     rel_valid_i,
    input release_t rel_i,

    // EVENTS
    output logic                                     sev_valid_o,
    output stat_event_t                              sev_o,
    output logic                                     tsev_valid_o,
    output ts_event_t                                tsev_o,
    output logic        [N_LINE_PORTS-1:0][CELL_W:0] port_use_o,

    // TABLES AND REGISTERS
    input  tbl_req_t tbl_req_i,
    output tbl_rsp_t tbl_rsp_o,
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,
    input  reg_req_t frer_reg_req_i,
    output reg_rsp_t frer_reg_rsp_o,
    input  reg_req_t psfp_reg_req_i,
    output reg_rsp_t psfp_reg_rsp_o,
    output logic     [mtn_pkg::NUM_CLASSES-1:0] sched_o,  // SCHED register
    output logic     init_done_o,
    output logic     irq_frer_latent_o,
    output logic     irq_psfp_o
);

  localparam int unsigned N_PORTS = N_LINE_PORTS + 1;

  // Word k of a read slot leaves this many cycles after the slot's first cycle.
  localparam int unsigned RD_LATENCY = 2;

  // ROTOR
  // Phase 0 starts a write slot and phase 2 a read slot.
  logic [1:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 2'd1;
    end
  end

  // INTERNAL NETS
  store_cfg_t                                           cfg;
  logic                                                 init_done;
  logic                                                 pool_room;
  logic            [     N_PORTS-1:0][ NUM_CLASSES-1:0] res_room;
  count_t          [     N_PORTS-1:0][ NUM_CLASSES-1:0] queue_cells;
  count_t          [     N_PORTS-1:0][ NUM_CLASSES-1:0] queue_entries;
  count_t          [     N_PORTS-1:0][ NUM_CLASSES-1:0] res_cells;
  count_t          [     N_PORTS-1:0][ NUM_CLASSES-1:0] res_entries;
  count_t                                               cell_pool_used;
  count_t                                               entry_pool_used;

  logic                                                 write_charge_valid;
  charge_e                                              write_charge;
  port_mask_t                                           write_dest;
  class_t                                               write_class;
  logic                                                 free_ok;
  cell_t                                                free_head;
  logic                                                 pop;
  logic                                                 pop_line;
  port_t                                                pop_port;
  logic                                                 link_we;
  cell_t                                                link_addr;
  cell_t                                                link_data;
  logic                                                 buf_we;
  cell_t                                                buf_cell;
  logic            [      WORD_W-1:0]                   buf_data;
  logic            [     N_LANES-1:0][LANE_FRAME_W-1:0] dec_slot;
  logic            [     N_LANES-1:0]                   rec_ready;
  frame_rec_t      [     N_LANES-1:0]                   rec;
  logic            [     N_LANES-1:0][LANE_FRAME_W-1:0] rec_slot;
  logic            [     N_LANES-1:0]                   rec_pop;
  logic            [N_LINE_PORTS-1:0][             3:0] lost;
  logic            [N_LINE_PORTS-1:0][ RESET_LOST_W-1:0] reset_lost;
  logic            [        LANE_W:0]                   truncations;

  logic                                                 commit_charge_valid;
  commit_charge_t                                       commit_charge;
  logic                                                 ft_we;
  cell_t                                                ft_head;
  frame_entry_t                                         ft_entry;
  logic                                                 ft_next;
  logic                                                 drop_splice_valid;
  splice_t                                              drop_splice;
  logic                                                 done_valid;
  frame_cells_t                                         done_cells;
  logic                                                 drop_valid;
  port_t                                                drop_port;
  drop_counter_e                                        drop_counter;
  logic            [             3:0]                   refused;

  logic                                                 release_charge_valid;
  release_charge_t                                      release_charge;
  logic                                                 rel_splice_valid;
  splice_t                                              rel_splice;

  count_t                                               free_count;
  count_t                                               recv_count;
  count_t                                               held_count;
  logic                                                 invariant_ok;
  logic                                                 commit_init_done;

  assign init_done_o = init_done && commit_init_done;
  assign sched_o     = cfg.sched;
  assign rd_slot_o   = init_done && (phase_q == 2'd1);

  // WRITE SIDE
  mtn_write_side #(
      .N_LINE_PORTS(N_LINE_PORTS),
      .N_GMII      (N_GMII),
      .N_LANES     (N_LANES)
  ) u_write_side (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (init_done),
      .phase_i       (phase_q),
      .now_i         (now_i),
      .lane_valid_i  (lane_valid_i),
      .lane_word_i   (lane_word_i),
      .lane_ready_o  (lane_ready_o),
      .rx_flush_i    (rx_flush_i),
      .pool_room_i   (pool_room),
      .res_room_i    (res_room),
      .sched_i       (cfg.sched),
      .charge_valid_o(write_charge_valid),
      .charge_o      (write_charge),
      .charge_dest_o (write_dest),
      .charge_class_o(write_class),
      .free_ok_i     (free_ok),
      .free_head_i   (free_head),
      .pop_o         (pop),
      .pop_line_o    (pop_line),
      .pop_port_o    (pop_port),
      .link_we_o     (link_we),
      .link_addr_o   (link_addr),
      .link_data_o   (link_data),
      .buf_we_o      (buf_we),
      .buf_cell_o    (buf_cell),
      .buf_data_o    (buf_data),
      .hdr_valid_o   (hdr_valid_o),
      .hdr_o         (hdr_o),
      .dec_valid_i   (dec_valid_i),
      .dec_i         (dec_i),
      .dec_slot_o    (dec_slot),
      .rec_ready_o   (rec_ready),
      .rec_o         (rec),
      .rec_slot_o    (rec_slot),
      .rec_pop_i     (rec_pop),
      .lost_o        (lost),
      .truncations_o (truncations)
  );

  // CELL BUFFER
  mtn_cell_buffer #(
      .N_CELLS(N_CELLS)
  ) u_cell_buffer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .phase_i        (phase_q),
      .wr_en_i        (buf_we),
      .wr_cell_i      (buf_cell),
      .wr_data_i      (buf_data),
      .rd_req_i       (rd_slot_o && rd_req_valid_i),
      .rd_cell_i      (rd_req_cell_i),
      .rd_lane_i      (rd_req_lane_i),
      .rd_word_valid_o(rd_word_valid_o),
      .rd_word_o      (rd_word_o),
      .rd_word_lane_o (rd_word_lane_o),
      .rd_word_index_o(rd_word_index_o)
  );

  // BUFFER MANAGER
  mtn_buffer_mgr #(
      .N_LINE_PORTS(N_LINE_PORTS),
      .N_CELLS     (N_CELLS)
  ) u_buffer_mgr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .phase_i            (phase_q),
      .init_done_o        (init_done),
      .free_ok_o          (free_ok),
      .free_head_o        (free_head),
      .pop_i              (pop),
      .pop_line_i         (pop_line),
      .pop_port_i         (pop_port),
      .link_we_i          (link_we),
      .link_addr_i        (link_addr),
      .link_data_i        (link_data),
      .drop_splice_valid_i(drop_splice_valid),
      .drop_splice_i      (drop_splice),
      .rel_splice_valid_i (rel_splice_valid),
      .rel_splice_i       (rel_splice),
      .commit_valid_i     (done_valid),
      .commit_cells_i     (done_cells),
      .rd_req_i           (rd_slot_o && rd_req_valid_i),
      .rd_cell_i          (rd_req_cell_i),
      .rd_next_o          (rd_next_o),
      .free_count_o       (free_count),
      .recv_count_o       (recv_count),
      .held_count_o       (held_count),
      .invariant_ok_o     (invariant_ok),
      .port_use_o         (port_use_o)
  );

  // ADMISSION
  mtn_admission #(
      .N_LINE_PORTS(N_LINE_PORTS)
  ) u_admission (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .write_valid_i    (write_charge_valid),
      .write_charge_i   (write_charge),
      .write_dest_i     (write_dest),
      .write_class_i    (write_class),
      .commit_valid_i   (commit_charge_valid),
      .commit_i         (commit_charge),
      .release_valid_i  (release_charge_valid),
      .release_i        (release_charge),
      .pool_room_o      (pool_room),
      .res_room_o       (res_room),
      .queue_cells_o    (queue_cells),
      .queue_entries_o  (queue_entries),
      .res_cells_o      (res_cells),
      .res_entries_o    (res_entries),
      .cell_pool_used_o (cell_pool_used),
      .entry_pool_used_o(entry_pool_used)
  );

  // TABLES
  // Replication and policing own their tables. The registers answer every
  // other store table as unknown. One command is in flight at a time.
  tbl_req_t frer_tbl_req;
  tbl_rsp_t frer_tbl_rsp;
  tbl_req_t psfp_tbl_req;
  tbl_rsp_t psfp_tbl_rsp;
  tbl_req_t regs_tbl_req;
  tbl_rsp_t regs_tbl_rsp;
  logic     frer_table;
  logic     psfp_table;

  assign frer_table = (tbl_req_i.table_id == TBL_FRER_STREAM) ||
      (tbl_req_i.table_id == TBL_FRER_SEQ) || (tbl_req_i.table_id == TBL_FRER_IND);
  assign psfp_table = (tbl_req_i.table_id == TBL_PSFP_FILTER) ||
      (tbl_req_i.table_id == TBL_PSFP_METER) || (tbl_req_i.table_id == TBL_PSFP_GATE);

  always_comb begin
    frer_tbl_req       = tbl_req_i;
    psfp_tbl_req       = tbl_req_i;
    regs_tbl_req       = tbl_req_i;
    frer_tbl_req.valid = tbl_req_i.valid && frer_table;
    psfp_tbl_req.valid = tbl_req_i.valid && psfp_table;
    regs_tbl_req.valid = tbl_req_i.valid && !frer_table && !psfp_table;
    if (frer_tbl_rsp.done) begin
      tbl_rsp_o = frer_tbl_rsp;
    end else if (psfp_tbl_rsp.done) begin
      tbl_rsp_o = psfp_tbl_rsp;
    end else begin
      tbl_rsp_o = regs_tbl_rsp;
    end
  end

  // COMMIT
  mtn_commit #(
      .N_LINE_PORTS  (N_LINE_PORTS),
      .N_GMII        (N_GMII),
      .N_LANES       (N_LANES),
      .N_STREAMS     (N_STREAMS),
      .N_STREAM_GATES(N_STREAM_GATES),
      .N_METERS      (N_METERS)
  ) u_commit (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg),
      .time_bcast_i       (time_bcast_i),
      .psfp_tbl_req_i     (psfp_tbl_req),
      .psfp_tbl_rsp_o     (psfp_tbl_rsp),
      .psfp_reg_req_i     (psfp_reg_req_i),
      .psfp_reg_rsp_o     (psfp_reg_rsp_o),
      .irq_psfp_o         (irq_psfp_o),
      .frer_tbl_req_i     (frer_tbl_req),
      .frer_tbl_rsp_o     (frer_tbl_rsp),
      .frer_reg_req_i     (frer_reg_req_i),
      .frer_reg_rsp_o     (frer_reg_rsp_o),
      .irq_frer_latent_o  (irq_frer_latent_o),
      .init_done_o        (commit_init_done),
      .rec_ready_i        (rec_ready),
      .rec_i              (rec),
      .rec_slot_i         (rec_slot),
      .rec_pop_o          (rec_pop),
      .dec_valid_i        (dec_valid_i),
      .dec_i              (dec_i),
      .dec_slot_i         (dec_slot),
      .pool_room_i        (pool_room),
      .res_room_i         (res_room),
      .queue_cells_i      (queue_cells),
      .queue_entries_i    (queue_entries),
      .res_entries_i      (res_entries),
      .entry_pool_used_i  (entry_pool_used),
      .charge_valid_o     (commit_charge_valid),
      .charge_o           (commit_charge),
      .ft_we_o            (ft_we),
      .ft_head_o          (ft_head),
      .ft_entry_o         (ft_entry),
      .ft_next_o          (ft_next),
      .drop_splice_valid_o(drop_splice_valid),
      .drop_splice_o      (drop_splice),
      .done_valid_o       (done_valid),
      .done_cells_o       (done_cells),
      .enq_valid_o        (enq_valid_o),
      .enq_o              (enq_o),
      .learn_valid_o      (learn_valid_o),
      .learn_o            (learn_o),
      .sev_valid_o        (sev_valid_o),
      .sev_o              (sev_o),
      .tsev_valid_o       (tsev_valid_o),
      .tsev_o             (tsev_o),
      .drop_valid_o       (drop_valid),
      .drop_port_o        (drop_port),
      .drop_counter_o     (drop_counter),
      .refused_o          (refused)
  );

  // FRAME TABLE AND RELEASES
  mtn_frame_table #(
      .N_CELLS(N_CELLS)
  ) u_frame_table (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .commit_we_i   (ft_we),
      .commit_head_i (ft_head),
      .commit_entry_i(ft_entry),
      .commit_next_i (ft_next),
      .rel_valid_i   (rel_valid_i),
      .rel_i         (rel_i),
      .charge_valid_o(release_charge_valid),
      .charge_o      (release_charge),
      .splice_valid_o(rel_splice_valid),
      .splice_o      (rel_splice)
  );

  // REGISTERS
  mtn_store_regs #(
      .N_LINE_PORTS(N_LINE_PORTS),
      .N_LANES     (N_LANES),
      .N_CELLS     (N_CELLS),
      .N_QENTRIES  (N_QENTRIES)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .reg_req_i        (reg_req_i),
      .reg_rsp_o        (reg_rsp_o),
      .tbl_req_i        (regs_tbl_req),
      .tbl_rsp_o        (regs_tbl_rsp),
      .cfg_o            (cfg),
      .init_done_i      (init_done),
      .invariant_ok_i   (invariant_ok),
      .free_count_i     (free_count),
      .recv_count_i     (recv_count),
      .held_count_i     (held_count),
      .cell_pool_used_i (cell_pool_used),
      .entry_pool_used_i(entry_pool_used),
      .queue_cells_i    (queue_cells),
      .queue_entries_i  (queue_entries),
      .res_cells_i      (res_cells),
      .res_entries_i    (res_entries),
      .drop_valid_i     (drop_valid),
      .drop_port_i      (drop_port),
      .drop_counter_i   (drop_counter),
      .refused_i        (refused),
      .lost_i           (reset_lost),
      .truncations_i    (truncations)
  );

  // Port-reset drops of the store and of the port's rx crossing
  for (genvar p = 0; p < N_LINE_PORTS; p++) begin : g_reset_lost
    assign reset_lost[p] = RESET_LOST_W'(lost[p]) + RESET_LOST_W'(rx_lost_i[p]);
  end

  // ASSERTIONS
  `MTN_ASSERT_NEVER(ReadRequestOutsideSlot, rd_req_valid_i && !rd_slot_o, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(ReleaseBeforeInit, rel_valid_i && !init_done, clk_i, rst_ni)
  `MTN_ASSERT(EntriesWithinBudget, entry_pool_used <= cfg.entry_pool, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(TwoTableAnswers, (frer_tbl_rsp.done && psfp_tbl_rsp.done) ||
                    ((frer_tbl_rsp.done || psfp_tbl_rsp.done) && regs_tbl_rsp.done), clk_i, rst_ni)
  `MTN_ASSERT_KNOWN(EnqueueValidKnown, enq_valid_o, clk_i, rst_ni)
  `MTN_ASSERT_KNOWN(LaneReadyKnown, lane_ready_o, clk_i, rst_ni)
  `MTN_ASSERT(
      ReadLatency,
      rd_slot_o && rd_req_valid_i |-> ##(RD_LATENCY+1) rd_word_valid_o && (rd_word_index_o == 2'd0),
      clk_i, rst_ni)

endmodule
