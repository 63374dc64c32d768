// Write side with its free list inputs replaced outside phase 3 when PERTURB is set.

module M50_write
  import mtn_pkg::*;
  import mtn_store_pkg::*;
#(
    parameter bit PERTURB = 1'b0,
    parameter int unsigned N_LINE_PORTS = 1,
    parameter int unsigned N_GMII = 1,
    parameter int unsigned N_LANES = 2 * N_LINE_PORTS + 1,
    parameter int unsigned N_PORTS = N_LINE_PORTS + 1
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            enable_i,
    input  logic       [             1:0]                   phase_i,
    input  ptp_time_t                                       now_i,
    input  logic       [     N_LANES-1:0]                   lane_valid_i,
    input  lane_word_t [     N_LANES-1:0]                   lane_word_i,
    output logic       [     N_LANES-1:0]                   lane_ready_o,
    input  logic       [N_LINE_PORTS-1:0]                   rx_flush_i,
    input  logic                                            pool_room_i,
    input  logic       [     N_PORTS-1:0][ NUM_CLASSES-1:0] res_room_i,
    input  logic       [ NUM_CLASSES-1:0]                   sched_i,
    output logic                                            charge_valid_o,
    output charge_e                                         charge_o,
    output port_mask_t                                      charge_dest_o,
    output class_t                                          charge_class_o,
    input  logic                                            free_ok_i,
    input  cell_t                                           free_head_i,
    input  logic                                            other_ok_i,
    input  cell_t                                           other_head_i,
    output logic                                            pop_o,
    output logic                                            pop_line_o,
    output port_t                                           pop_port_o,
    output logic                                            link_we_o,
    output cell_t                                           link_addr_o,
    output cell_t                                           link_data_o,
    output logic                                            buf_we_o,
    output cell_t                                           buf_cell_o,
    output logic       [      WORD_W-1:0]                   buf_data_o,
    output logic                                            hdr_valid_o,
    output hdr_req_t                                        hdr_o,
    input  logic                                            dec_valid_i,
    input  decision_t                                       dec_i,
    output logic       [     N_LANES-1:0][LANE_FRAME_W-1:0] dec_slot_o,
    output logic       [     N_LANES-1:0]                   rec_ready_o,
    output frame_rec_t [     N_LANES-1:0]                   rec_o,
    output logic       [     N_LANES-1:0][LANE_FRAME_W-1:0] rec_slot_o,
    input  logic       [     N_LANES-1:0]                   rec_pop_i,
    output logic       [N_LINE_PORTS-1:0][             3:0] lost_o,
    output logic       [        LANE_W:0]                   truncations_o
);

  logic  free_ok;
  cell_t free_head;

  assign free_ok   = (PERTURB && (phase_i != 2'd3)) ? other_ok_i : free_ok_i;
  assign free_head = (PERTURB && (phase_i != 2'd3)) ? other_head_i : free_head_i;

  mtn_write_side #(
      .N_LINE_PORTS(N_LINE_PORTS),
      .N_GMII      (N_GMII),
      .N_LANES     (N_LANES)
  ) u_write_side (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable_i),
      .phase_i       (phase_i),
      .now_i         (now_i),
      .lane_valid_i  (lane_valid_i),
      .lane_word_i   (lane_word_i),
      .lane_ready_o  (lane_ready_o),
      .rx_flush_i    (rx_flush_i),
      .pool_room_i   (pool_room_i),
      .res_room_i    (res_room_i),
      .sched_i       (sched_i),
      .charge_valid_o(charge_valid_o),
      .charge_o      (charge_o),
      .charge_dest_o (charge_dest_o),
      .charge_class_o(charge_class_o),
      .free_ok_i     (free_ok),
      .free_head_i   (free_head),
      .pop_o         (pop_o),
      .pop_line_o    (pop_line_o),
      .pop_port_o    (pop_port_o),
      .link_we_o     (link_we_o),
      .link_addr_o   (link_addr_o),
      .link_data_o   (link_data_o),
      .buf_we_o      (buf_we_o),
      .buf_cell_o    (buf_cell_o),
      .buf_data_o    (buf_data_o),
      .hdr_valid_o   (hdr_valid_o),
      .hdr_o         (hdr_o),
      .dec_valid_i   (dec_valid_i),
      .dec_i         (dec_i),
      .dec_slot_o    (dec_slot_o),
      .rec_ready_o   (rec_ready_o),
      .rec_o         (rec_o),
      .rec_slot_o    (rec_slot_o),
      .rec_pop_i     (rec_pop_i),
      .lost_o        (lost_o),
      .truncations_o (truncations_o)
  );

`ifdef FORMAL
  // A cell is taken only in phase 3 and only from a free list that offers
  // one. The phase counts from reset, as the store's rotor does.
  logic       started_q = 1'b0;
  logic [1:0] phase_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 2'd1;
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (phase_i == phase_q);
    if (started_q && rst_ni) assert (!pop_o || ((phase_i == 2'd3) && free_ok_i));
  end
`endif

endmodule
