// Commit: joins each frame with its decision, polices, replicates and admits it, and enqueues its copies.

`include "mtn_assert.svh"

module mtn_commit
  import mtn_pkg::*;
  import mtn_store_pkg::*;
#(
    parameter int unsigned N_LINE_PORTS = 10,
    parameter int unsigned N_GMII = 8,  // ports below are 1G, the others 10G
    parameter int unsigned N_LANES = 2 * N_LINE_PORTS + 1,
    parameter int unsigned N_STREAMS = 1024,
    parameter int unsigned N_STREAM_GATES = 32,
    parameter int unsigned N_METERS = 256,
    localparam int unsigned N_PORTS = N_LINE_PORTS + 1
) (
    input logic        clk_i,
    input logic        rst_ni,
    input store_cfg_t  cfg_i,
    input time_bcast_t time_bcast_i,

    // policing and replication: tables, registers, interrupts
    input  tbl_req_t psfp_tbl_req_i,
    output tbl_rsp_t psfp_tbl_rsp_o,
    input  reg_req_t psfp_reg_req_i,
    output reg_rsp_t psfp_reg_rsp_o,
    output logic     irq_psfp_o,
    input  tbl_req_t frer_tbl_req_i,
    output tbl_rsp_t frer_tbl_rsp_o,
    input  reg_req_t frer_reg_req_i,
    output reg_rsp_t frer_reg_rsp_o,
    output logic     irq_frer_latent_o,
    output logic     init_done_o,

    // frames waiting in the lanes
    input  logic       [N_LANES-1:0]                   rec_ready_i,
    input  frame_rec_t [N_LANES-1:0]                   rec_i,
    input  logic       [N_LANES-1:0][LANE_FRAME_W-1:0] rec_slot_i,
    output logic       [N_LANES-1:0]                   rec_pop_o,

    // decisions, stored by lane and frame slot
    input logic                                      dec_valid_i,
    input decision_t                                 dec_i,
    input logic      [N_LANES-1:0][LANE_FRAME_W-1:0] dec_slot_i,

    // admission state
    input logic                                  pool_room_i,
    input logic   [N_PORTS-1:0][NUM_CLASSES-1:0] res_room_i,
    input count_t [N_PORTS-1:0][NUM_CLASSES-1:0] queue_cells_i,
    input count_t [N_PORTS-1:0][NUM_CLASSES-1:0] queue_entries_i,
    input count_t [N_PORTS-1:0][NUM_CLASSES-1:0] res_entries_i,
    input count_t                                entry_pool_used_i,

    output logic           charge_valid_o,
    output commit_charge_t charge_o,

    // frame table, buffer manager
    output logic         ft_we_o,
    output cell_t        ft_head_o,
    output frame_entry_t ft_entry_o,
    output logic         ft_next_o,
    output logic         drop_splice_valid_o,
    output splice_t      drop_splice_o,
    output logic         done_valid_o,
    output frame_cells_t done_cells_o,

    // copies and events
    output logic                enq_valid_o,
    output enqueue_t            enq_o,
    output logic                learn_valid_o,
    output learn_req_t          learn_o,
    output logic                sev_valid_o,
    output stat_event_t         sev_o,
    output logic                tsev_valid_o,
    output ts_event_t           tsev_o,
    output logic                drop_valid_o,
    output port_t               drop_port_o,
    output drop_counter_e       drop_counter_o,
    output logic          [3:0] refused_o
);

  localparam int unsigned HOST_LANE = 2 * N_LINE_PORTS;
  localparam int unsigned LANE_IDX_W = $clog2(N_LANES);
  localparam int unsigned DEC_ADDR_W = LANE_IDX_W + LANE_FRAME_W;
  localparam int unsigned OTHER_W = $clog2(N_LINE_PORTS + 1);
  localparam int unsigned PORT_IDX_W = (N_LINE_PORTS > 1) ? $clog2(N_LINE_PORTS) : 1;
  localparam int unsigned PSFP_LATENCY = 4;
  localparam int unsigned FRER_LATENCY = 8;
  // Frames between selection and admission. Frames of the preemptable and
  // host lanes are selected while fewer than STAGED_FRAMES of them are in
  // flight, express frames while fewer than one more express frames are, so
  // frames of other lanes never hold an express frame back. Each staging FIFO
  // holds every frame that may be in flight for it.
  localparam int unsigned STAGED_FRAMES = 7;
  localparam int unsigned STAGED_W = $clog2(STAGED_FRAMES + 2);
  localparam int unsigned FAST_FRAMES = 3;  // express frames of 10G ports in flight

  // Frame between selection and admission
  typedef struct packed {
    logic                  valid;
    logic                  frer;         // went through policing and replication
    logic                  lookup;       // truncated, enters replication for its split only
    logic                  no_dest;      // dropped before it has a destination, one copy
    logic [LANE_IDX_W-1:0] lane;
    frame_rec_t            rec;
    decision_t             dec;
    drop_reason_e          reason;
    logic                  yellow;
    class_t                res_class;    // class of the decision, charged during reception
    port_mask_t            res_dest;     // ports charged during reception
  } front_t;

  function automatic port_t port_of_lane(logic [LANE_IDX_W-1:0] lane);
    return (lane == LANE_IDX_W'(HOST_LANE)) ? port_t'(N_LINE_PORTS) : port_t'(lane[LANE_IDX_W-1:1]);
  endfunction

  // DECISION STORE
  logic      [LANE_IDX_W-1:0] dec_lane;
  logic                       dec_ram_re;
  logic      [DEC_ADDR_W-1:0] dec_raddr;
  decision_t                  dec_rdata;

  assign dec_lane = (dec_i.port == port_t'(N_LINE_PORTS)) ? LANE_IDX_W'(HOST_LANE) :
      LANE_IDX_W'({dec_i.port, dec_i.preempt});

  mtn_ram_1r1w #(
      .WIDTH($bits(decision_t)),
      .DEPTH(1 << DEC_ADDR_W)
  ) u_decisions (
      .clk_i  (clk_i),
      .re_i   (dec_ram_re),
      .raddr_i(dec_raddr),
      .rdata_o(dec_rdata),
      .we_i   (dec_valid_i),
      .waddr_i({dec_lane, dec_slot_i[dec_lane]}),
      .wdata_i(dec_i)
  );

  // PIPELINE CONTROL
  logic                        a_valid;
  staged_frame_t               a;
  logic                        a_move;
  logic                        a_fast_q;  // the frame in admission is express from a 10G port
  logic                        a_express_q;  // the frame in admission is express from a 1G port
  logic                        selected_q;
  logic       [  STAGED_W-1:0] fast_flight_q;
  logic       [  STAGED_W-1:0] express_flight_q;
  logic       [  STAGED_W-1:0] other_flight_q;
  logic                        fast_go;
  logic                        express_go;
  logic                        other_go;
  logic                        front_init_done;
  logic                        select;
  logic       [LANE_IDX_W-1:0] select_lane;

  // LANE SELECTION
  // Express lanes of 10G ports first, then those of 1G ports. The preemptable
  // lanes and the host lane share a third round robin. A new frame is taken
  // every other cycle at most.
  logic [N_LINE_PORTS-1:0] fast_ready;
  logic [N_LINE_PORTS-1:0] express_ready;
  logic [  N_LINE_PORTS:0] other_ready;
  logic [  PORT_IDX_W-1:0] fast_ptr_q;
  logic [  PORT_IDX_W-1:0] express_ptr_q;
  logic                    fast_found;
  logic [  PORT_IDX_W-1:0] fast_pick;
  logic [     OTHER_W-1:0] other_ptr_q;
  logic                    express_found;
  logic [  PORT_IDX_W-1:0] express_pick;
  logic                    other_found;
  logic [     OTHER_W-1:0] other_pick;

  for (genvar p = 0; p < N_LINE_PORTS; p++) begin : g_ready
    assign fast_ready[p]    = (p >= N_GMII) && rec_ready_i[2*p];
    assign express_ready[p] = (p < N_GMII) && rec_ready_i[2*p];
    assign other_ready[p]   = rec_ready_i[2*p+1];
  end
  assign other_ready[N_LINE_PORTS] = rec_ready_i[HOST_LANE];

  // First ready line port at or after the pointer, with a found bit on top
  function automatic logic [PORT_IDX_W:0] line_pick(input logic [N_LINE_PORTS-1:0] ready,
                                                    input logic [PORT_IDX_W-1:0] ptr);
    logic [PORT_IDX_W:0] index;
    line_pick = '0;
    for (int unsigned i = 0; i < N_LINE_PORTS; i++) begin
      index = (PORT_IDX_W + 1)'(ptr) + (PORT_IDX_W + 1)'(i);
      if (index >= (PORT_IDX_W + 1)'(N_LINE_PORTS)) begin
        index = index - (PORT_IDX_W + 1)'(N_LINE_PORTS);
      end
      if (!line_pick[PORT_IDX_W] && ready[index[PORT_IDX_W-1:0]]) begin
        line_pick = {1'b1, index[PORT_IDX_W-1:0]};
      end
    end
  endfunction

  assign {fast_found, fast_pick} = line_pick(fast_ready, fast_ptr_q);
  assign {express_found, express_pick} = line_pick(express_ready, express_ptr_q);

  always_comb begin
    logic [OTHER_W:0] other_index;
    other_found = 1'b0;
    other_pick  = '0;
    for (int unsigned i = 0; i <= N_LINE_PORTS; i++) begin
      other_index = (OTHER_W + 1)'(other_ptr_q) + (OTHER_W + 1)'(i);
      if (other_index > (OTHER_W + 1)'(N_LINE_PORTS)) begin
        other_index = other_index - (OTHER_W + 1)'(N_LINE_PORTS + 1);
      end
      if (!other_found && other_ready[other_index[OTHER_W-1:0]]) begin
        other_found = 1'b1;
        other_pick  = other_index[OTHER_W-1:0];
      end
    end
  end

  assign fast_go = fast_found && (fast_flight_q < STAGED_W'(FAST_FRAMES));
  assign express_go = express_found && (express_flight_q < STAGED_W'(STAGED_FRAMES + 1));
  assign other_go = other_found && (other_flight_q < STAGED_W'(STAGED_FRAMES));
  assign select = !selected_q && front_init_done && (fast_go || express_go || other_go);

  always_comb begin
    if (fast_go) begin
      select_lane = LANE_IDX_W'({fast_pick, 1'b0});
    end else if (express_go) begin
      select_lane = LANE_IDX_W'({express_pick, 1'b0});
    end else if (other_pick == OTHER_W'(N_LINE_PORTS)) begin
      select_lane = LANE_IDX_W'(HOST_LANE);
    end else begin
      select_lane = LANE_IDX_W'({other_pick, 1'b1});
    end
  end

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_pop
    assign rec_pop_o[lane] = select && (select_lane == LANE_IDX_W'(lane));
  end

  assign dec_ram_re = select;
  assign dec_raddr  = {select_lane, rec_slot_i[select_lane]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fast_ptr_q    <= '0;
      express_ptr_q <= '0;
      other_ptr_q   <= '0;
      selected_q       <= 1'b0;
      fast_flight_q    <= '0;
      express_flight_q <= '0;
      other_flight_q   <= '0;
    end else begin
      selected_q <= select;
      fast_flight_q <= fast_flight_q + STAGED_W'(select && fast_go) -
          STAGED_W'(a_move && a_fast_q);
      express_flight_q <= express_flight_q + STAGED_W'(select && !fast_go && express_go) -
          STAGED_W'(a_move && a_express_q);
      other_flight_q <= other_flight_q + STAGED_W'(select && !fast_go && !express_go) -
          STAGED_W'(a_move && !a_fast_q && !a_express_q);
      if (select && fast_go) begin
        fast_ptr_q <= (fast_pick == PORT_IDX_W'(N_LINE_PORTS - 1)) ? '0 : fast_pick + 1'b1;
      end else if (select && express_go) begin
        express_ptr_q <= (express_pick == PORT_IDX_W'(N_LINE_PORTS - 1)) ? '0 : express_pick + 1'b1;
      end else if (select) begin
        other_ptr_q <= (other_pick == OTHER_W'(N_LINE_PORTS)) ? '0 : other_pick + 1'b1;
      end
    end
  end

  // STAGE 1: EARLY DROPS
  logic                  s1_valid_q;
  logic [LANE_IDX_W-1:0] s1_lane_q;
  frame_rec_t            s1_rec_q;
  drop_reason_e          early_reason;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_lane_q  <= '0;
      s1_rec_q   <= '0;
    end else begin
      // Loaded every cycle and used only with s1_valid_q, so the selection
      // does not gate the load.
      s1_valid_q <= select;
      s1_lane_q  <= select_lane;
      s1_rec_q   <= rec_i[select_lane];
    end
  end

  // receive errors and port reset, then the decision
  always_comb begin
    early_reason = DROP_NONE;
    if (s1_rec_q.flushed) begin
      early_reason = DROP_PORT_RESET;
    end else if (s1_rec_q.eop_error) begin
      early_reason = DROP_RX_ERROR;
    end else if (dec_rdata.drop != DROP_NONE) begin
      early_reason = dec_rdata.drop;
    end else if (s1_rec_q.truncated) begin
      early_reason = DROP_CONGESTION;
    end else if (dec_rdata.dest[N_PORTS-1:0] == '0) begin
      early_reason = DROP_NO_DEST;
    end
  end

  // FIXED-LATENCY STAGES
  // front_q[0] is the frame of stage 2, which sends the policing request and
  // enters replication. front_q[k] is k cycles later.
  localparam int unsigned FRONT_STAGES = FRER_LATENCY + 1;

  front_t [FRONT_STAGES-1:0] front_q;
  front_t                    front_entry;
  front_t                    policed;

  always_comb begin
    front_entry           = '0;
    front_entry.valid     = s1_valid_q;
    front_entry.lane      = s1_lane_q;
    front_entry.rec       = s1_rec_q;
    front_entry.dec       = dec_rdata;
    front_entry.reason    = early_reason;
    front_entry.res_class = dec_rdata.tclass;
    front_entry.res_dest  = dec_rdata.dest;
    front_entry.frer      = s1_valid_q && dec_rdata.stream_valid && (early_reason == DROP_NONE);
    front_entry.lookup    = s1_valid_q && dec_rdata.stream_valid &&
        (early_reason == DROP_CONGESTION) && (dec_rdata.dest[N_PORTS-1:0] != '0);
    front_entry.no_dest   = ((early_reason != DROP_NONE) && (early_reason != DROP_CONGESTION)) ||
        (dec_rdata.dest[N_PORTS-1:0] == '0);
  end

  // POLICING
  logic      psfp_req_valid;
  logic      frer_frame_valid;
  psfp_req_t psfp_req;
  logic      psfp_res_valid;
  psfp_res_t psfp_res;
  logic      psfp_init_done;
  logic      frer_init_done;

  assign psfp_req_valid = front_q[0].valid && front_q[0].frer;
  // A truncated frame enters replication only to read the split of its
  // stream entry. It is never alive there, so no state changes.
  assign frer_frame_valid = front_q[0].valid && (front_q[0].frer || front_q[0].lookup);
  assign psfp_req = '{
          stream: front_q[0].dec.stream,
          src_port: port_of_lane(front_q[0].lane),
          length: front_q[0].rec.length,
          tclass: front_q[0].dec.tclass,
          dei: front_q[0].dec.dei,
          ts: front_q[0].rec.ts
      };

  mtn_psfp #(
      .N_LINE_PORTS  (N_LINE_PORTS),
      .N_STREAMS     (N_STREAMS),
      .N_STREAM_GATES(N_STREAM_GATES),
      .N_METERS      (N_METERS)
  ) u_psfp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .time_bcast_i(time_bcast_i),
      .reg_req_i   (psfp_reg_req_i),
      .reg_rsp_o   (psfp_reg_rsp_o),
      .tbl_req_i   (psfp_tbl_req_i),
      .tbl_rsp_o   (psfp_tbl_rsp_o),
      .init_done_o (psfp_init_done),
      .req_valid_i (psfp_req_valid),
      .req_i       (psfp_req),
      .res_valid_o (psfp_res_valid),
      .res_o       (psfp_res),
      .irq_o       (irq_psfp_o)
  );

  // The policing answer overrides the class and marks yellow frames.
  always_comb begin
    policed = front_q[PSFP_LATENCY];
    if (front_q[PSFP_LATENCY].frer) begin
      if (psfp_res.drop != DROP_NONE) begin
        policed.reason = psfp_res.drop;
      end
      if (psfp_res.ipv_valid) begin
        policed.dec.tclass = psfp_res.ipv;
      end
      policed.yellow = psfp_res.drop_eligible;
    end
  end

  // REPLICATION AND ELIMINATION
  logic       frer_valid;
  logic       frer_drop;
  logic       frer_loop;
  port_mask_t frer_dest;
  port_mask_t frer_insert;
  port_mask_t frer_strip;
  logic [15:0] frer_seq;

  mtn_frer #(
      .N_LINE_PORTS(N_LINE_PORTS),
      .N_STREAMS   (N_STREAMS)
  ) u_frer (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .frame_valid_i     (frer_frame_valid),
      .frame_stream_i    (front_q[0].dec.stream),
      .frame_port_i      (port_of_lane(front_q[0].lane)),
      .frame_rtag_valid_i(front_q[0].dec.rtag_valid),
      .frame_rtag_seq_i  (front_q[0].dec.rtag_seq),
      .frame_dest_i      (front_q[0].dec.dest),
      .frame_alive_i     (psfp_res_valid && (psfp_res.drop == DROP_NONE)),
      .out_valid_o       (frer_valid),
      .out_drop_o        (frer_drop),
      .out_loop_o        (frer_loop),
      .out_dest_o        (frer_dest),
      .out_insert_o      (frer_insert),
      .out_strip_o       (frer_strip),
      .out_seq_o         (frer_seq),
      .tbl_req_i         (frer_tbl_req_i),
      .tbl_rsp_o         (frer_tbl_rsp_o),
      .reg_req_i         (frer_reg_req_i),
      .reg_rsp_o         (frer_reg_rsp_o),
      .init_done_o       (frer_init_done),
      .irq_latent_o      (irq_frer_latent_o)
  );

  assign front_init_done = psfp_init_done && frer_init_done;
  assign init_done_o     = front_init_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_q <= '0;
    end else begin
      front_q[0] <= front_entry;
      for (int unsigned k = 1; k < FRONT_STAGES; k++) begin
        front_q[k] <= (k == PSFP_LATENCY + 1) ? policed : front_q[k-1];
      end
    end
  end

  // STAGED FRAMES
  // Copy count of the frame (D), its copies left by recovery and those
  // removed by recovery
  typedef struct packed {
    logic [3:0] planned;
    logic [3:0] kept;
    logic [3:0] removed;
  } copy_count_t;

  typedef struct packed {
    staged_frame_t frame;
    copy_count_t   count;
  } staged_entry_t;

  front_t  done;
  staged_frame_t staged;
  copy_count_t   staged_count;
  staged_entry_t staged_entry;
  logic    staged_ready;

  assign done = front_q[FRER_LATENCY];

  always_comb begin
    staged = '{
        src_port: port_of_lane(done.lane),
        rec: done.rec,
        dec: done.dec,
        reason: done.reason,
        yellow: done.yellow,
        res_class: done.res_class,
        res_dest: done.res_dest,
        rtag_insert: '0,
        rtag_strip: '0
    };
    if (done.frer && (done.reason == DROP_NONE)) begin
      staged.dec.dest     = frer_dest;
      staged.rtag_insert  = frer_insert;
      staged.rtag_strip   = frer_strip;
      staged.dec.rtag_seq = frer_seq;
      if (frer_drop) begin
        staged.reason = DROP_FRER;
      end
    end
  end

  // COPY COUNT
  // The destination mask before recovery is the decision's mask or-ed with
  // replication's, because recovery only removes ports and is never applied
  // to a generated frame, which is the only one whose mask grows.
  port_mask_t planned_mask;

  assign staged_entry = '{frame: staged, count: staged_count};

  always_comb begin
    planned_mask = done.dec.dest;
    if (done.frer || done.lookup) begin
      planned_mask = done.dec.dest | frer_dest;
    end
    planned_mask = planned_mask & port_mask_t'({N_PORTS{1'b1}});
    staged_count = '0;
    staged_count.planned = done.no_dest ? 4'd1 : 4'($countones(planned_mask));
    staged_count.kept = 4'($countones(staged.dec.dest & port_mask_t'({N_PORTS{1'b1}})));
    if (staged.reason == DROP_NONE) begin
      staged_count.removed = 4'($countones(planned_mask & ~staged.dec.dest));
    end
  end

  logic                           unused_frer;
  logic [  $clog2(FAST_FRAMES):0] fast_count;
  logic [$clog2(STAGED_FRAMES+1):0] express_count;
  logic [  $clog2(STAGED_FRAMES):0] other_count;
  assign unused_frer = ^{frer_valid, frer_loop, fast_count, express_count, other_count};

  // Admission takes the express frames of 10G ports first, then those of 1G
  // ports. Order is kept per lane, which is all that is needed.
  logic    done_fast;
  logic    done_express;
  logic    fast_valid;
  logic    fast_room;
  staged_entry_t fast_head;
  logic    express_valid;
  logic    express_room;
  staged_entry_t express_head;
  logic    other_valid;
  logic    other_room;
  staged_entry_t other_head;
  logic    a_load;
  logic    a_fast;
  logic    a_express;
  logic    a_other;
  logic    a_valid_q;
  logic    express_enqueue_room;
  logic    other_enqueue_room;

  assign done_fast = (done.lane != LANE_IDX_W'(HOST_LANE)) && !done.lane[0] &&
      (port_of_lane(done.lane) >= port_t'(N_GMII));
  assign done_express = (done.lane != LANE_IDX_W'(HOST_LANE)) && !done.lane[0] && !done_fast;
  assign staged_ready = done_fast ? fast_room : (done_express ? express_room : other_room);
  // A frame of a 1G express lane or of another lane is loaded only when its
  // enqueue register will be free for it, so it never holds the admission
  // register against an express frame of a 10G port.
  assign a_fast       = fast_valid;
  assign a_express    = !fast_valid && express_valid && express_enqueue_room;
  assign a_other      = !fast_valid && !a_express && other_valid && other_enqueue_room;
  assign a_load       = (a_fast || a_express || a_other) && (!a_valid_q || a_move);

  mtn_sync_fifo #(
      .WIDTH($bits(staged_entry_t)),
      .DEPTH(FAST_FRAMES)
  ) u_staged_fast (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (1'b0),
      .wr_valid_i(done.valid && done_fast),
      .wr_data_i (staged_entry),
      .wr_ready_o(fast_room),
      .rd_valid_o(fast_valid),
      .rd_data_o (fast_head),
      .rd_ready_i(a_load && a_fast),
      .count_o   (fast_count)
  );

  mtn_sync_fifo #(
      .WIDTH($bits(staged_entry_t)),
      .DEPTH(STAGED_FRAMES + 1)
  ) u_staged_express (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (1'b0),
      .wr_valid_i(done.valid && done_express),
      .wr_data_i (staged_entry),
      .wr_ready_o(express_room),
      .rd_valid_o(express_valid),
      .rd_data_o (express_head),
      .rd_ready_i(a_load && a_express),
      .count_o   (express_count)
  );

  mtn_sync_fifo #(
      .WIDTH($bits(staged_entry_t)),
      .DEPTH(STAGED_FRAMES)
  ) u_staged_other (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (1'b0),
      .wr_valid_i(done.valid && !done_fast && !done_express),
      .wr_data_i (staged_entry),
      .wr_ready_o(other_room),
      .rd_valid_o(other_valid),
      .rd_data_o (other_head),
      .rd_ready_i(a_load && a_other),
      .count_o   (other_count)
  );

  // The frame of admission waits in flops, so that admission starts from
  // registers and not from the FIFOs' read muxes.
  assign a_valid = a_valid_q;

  staged_entry_t a_next;
  copy_count_t   a_count;

  always_comb begin
    a_next = '{frame: a, count: a_count};
    if (a_load) begin
      if (a_fast) begin
        a_next = fast_head;
      end else if (a_express) begin
        a_next = express_head;
      end else begin
        a_next = other_head;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q   <= 1'b0;
      a_fast_q    <= 1'b0;
      a_express_q <= 1'b0;
      a           <= '0;
      a_count     <= '0;
    end else begin
      a_valid_q <= a_load || (a_valid_q && !a_move);
      if (a_load) begin
        a_fast_q    <= a_fast;
        a_express_q <= a_express;
        a           <= a_next.frame;
        a_count     <= a_next.count;
      end
    end
  end

  // LIMITS OF THE ADMITTED CLASS
  // The class and its limits are taken from the configuration one cycle
  // ahead of admission, and reloaded every cycle while the frame waits. A
  // register write therefore reaches admission one cycle after the registers,
  // still ahead of its write response. The limits of every candidate are
  // formed before the load decision, which only picks one of them.
  typedef struct packed {
    logic [NUM_CLASSES-1:0] tclass;     // one-hot
    logic                   sched;
    logic [COUNT_W:0]       cell_room;  // CELL_LIMIT less the frame's cells, signed
    count_t                 entry_limit;
    count_t                 entry_reserve;
  } class_limits_t;

  // Only the fields of one class are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic class_limits_t limits_of(input store_cfg_t cfg, input class_t tclass,
                                              input frame_cells_t cells);
    return '{
        tclass: NUM_CLASSES'(1) << tclass,
        sched: cfg.sched[tclass],
        cell_room: {1'b0, cfg.cell_limit[tclass]} - (COUNT_W + 1)'(cells),
        entry_limit: cfg.entry_limit[tclass],
        entry_reserve: cfg.entry_reserve[tclass]
    };
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  class_limits_t a_limits_q;
  class_limits_t a_limits_d;

  always_comb begin
    a_limits_d = limits_of(cfg_i, a.dec.tclass, a.rec.cells);
    if (a_load) begin
      if (a_fast) begin
        a_limits_d = limits_of(cfg_i, fast_head.frame.dec.tclass, fast_head.frame.rec.cells);
      end else if (a_express) begin
        a_limits_d = limits_of(
            cfg_i, express_head.frame.dec.tclass, express_head.frame.rec.cells
        );
      end else begin
        a_limits_d = limits_of(cfg_i, other_head.frame.dec.tclass, other_head.frame.rec.cells);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_limits_q <= '0;
    end else begin
      a_limits_q <= a_limits_d;
    end
  end

  // ADMISSION AND ENQUEUE
  mtn_commit_admit #(
      .N_LINE_PORTS(N_LINE_PORTS)
  ) u_admit (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg_i),
      .a_valid_i          (a_valid),
      .a_i                (a),
      .a_planned_i        (a_count.planned),
      .a_kept_i           (a_count.kept),
      .a_removed_i        (a_count.removed),
      .a_fast_i           (a_fast_q),
      .a_express_i        (a_express_q),
      .a_class_i          (a_limits_q.tclass),
      .a_sched_i          (a_limits_q.sched),
      .a_cell_room_i      (a_limits_q.cell_room),
      .a_entry_limit_i    (a_limits_q.entry_limit),
      .a_entry_reserve_i  (a_limits_q.entry_reserve),
      .a_move_o           (a_move),
      .express_room_o     (express_enqueue_room),
      .other_room_o       (other_enqueue_room),
      .pool_room_i        (pool_room_i),
      .res_room_i         (res_room_i),
      .queue_cells_i      (queue_cells_i),
      .queue_entries_i    (queue_entries_i),
      .res_entries_i      (res_entries_i),
      .entry_pool_used_i  (entry_pool_used_i),
      .charge_valid_o     (charge_valid_o),
      .charge_o           (charge_o),
      .ft_we_o            (ft_we_o),
      .ft_head_o          (ft_head_o),
      .ft_entry_o         (ft_entry_o),
      .ft_next_o          (ft_next_o),
      .drop_splice_valid_o(drop_splice_valid_o),
      .drop_splice_o      (drop_splice_o),
      .done_valid_o       (done_valid_o),
      .done_cells_o       (done_cells_o),
      .enq_valid_o        (enq_valid_o),
      .enq_o              (enq_o),
      .learn_valid_o      (learn_valid_o),
      .learn_o            (learn_o),
      .sev_valid_o        (sev_valid_o),
      .sev_o              (sev_o),
      .tsev_valid_o       (tsev_valid_o),
      .tsev_o             (tsev_o),
      .drop_valid_o       (drop_valid_o),
      .drop_port_o        (drop_port_o),
      .drop_counter_o     (drop_counter_o),
      .refused_o          (refused_o)
  );

  // ASSERTIONS
  `MTN_ASSERT_NEVER(PopNotReady, |(rec_pop_o & ~rec_ready_i), clk_i, rst_ni)
  `MTN_ASSERT(SelectEveryOtherCycle, select |=> !select, clk_i, rst_ni)
  `MTN_ASSERT(DecisionOfFrame, s1_valid_q |-> (dec_rdata.head == s1_rec_q.head), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(StagedOverflow, done.valid && !staged_ready, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(FastFlightOverflow, fast_flight_q > STAGED_W'(FAST_FRAMES), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(FastLoadWhileOthers, a_load && !a_fast && fast_valid, clk_i, rst_ni)
  `MTN_ASSERT(PolicingAnswerInTime, front_q[PSFP_LATENCY].valid && front_q[PSFP_LATENCY].frer
              |-> psfp_res_valid, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(PolicingAnswerUnasked, psfp_res_valid && !(front_q[PSFP_LATENCY].valid &&
                    front_q[PSFP_LATENCY].frer), clk_i, rst_ni)
  `MTN_ASSERT(ReplicationInStep, frer_valid == (done.valid && (done.frer || done.lookup)), clk_i,
              rst_ni)
  `MTN_ASSERT_NEVER(LookupStaysDead, done.valid && done.lookup && (frer_drop || frer_loop), clk_i,
                    rst_ni)
  // The configuration goes in as an argument, so that it is sampled as the
  // other operands are.
  `MTN_ASSERT(LimitsInStep,
              a_valid && $stable(cfg_i) |-> (a_limits_q == limits_of(cfg_i, a.dec.tclass, a.rec.cells)),
              clk_i, rst_ni)
  `MTN_ASSERT(PlannedCopies, done.valid && !done.no_dest |-> (staged_count.planned != '0), clk_i,
              rst_ni)

endmodule
