// Commit: joins each frame with its decision, applies drops and admission, and enqueues its copies.

`include "mtn_assert.svh"

module mtn_commit
  import mtn_pkg::*;
  import mtn_store_pkg::*;
#(
    parameter int unsigned N_LINE_PORTS = 10,
    parameter int unsigned N_LANES = 2 * N_LINE_PORTS + 1,
    localparam int unsigned N_PORTS = N_LINE_PORTS + 1
) (
    input logic       clk_i,
    input logic       rst_ni,
    input store_cfg_t cfg_i,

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

  typedef struct packed {
    decision_t  dec;
    cell_t      head;
    len_t       length;
    ts_t        ts;
    port_t      src_port;
    port_mask_t mask;
  } pending_t;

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
  logic                        c1_valid_q;
  logic                        c1_fresh_q;
  logic       [LANE_IDX_W-1:0] c1_lane_q;
  frame_rec_t                  c1_rec_q;
  decision_t                   c1_dec_q;
  logic                        c2_valid_q;
  pending_t                    c2_q;
  logic                        e_valid_q;
  pending_t                    e_q;
  logic                        selected_q;

  logic                        e_last;
  logic                        c2_move;
  logic                        c2_free;
  logic                        c1_move;
  logic                        c1_free;
  logic                        c1_keep;
  logic                        select;
  logic       [LANE_IDX_W-1:0] select_lane;

  assign e_last  = e_valid_q && ((e_q.mask & (e_q.mask - 1'b1)) == '0);
  assign c2_move = c2_valid_q && (!e_valid_q || e_last);
  assign c2_free = !c2_valid_q || c2_move;
  // The charges of a frame reach the counters one cycle after it moves on, so
  // the next frame waits for them. This is the two-cycle loop of commit.
  assign c1_move = c1_valid_q && c2_free && !charge_valid_o;
  assign c1_free = !c1_valid_q || c1_move;

  // LANE SELECTION
  // Express lanes first. The preemptable lanes and the host lane share a
  // second round robin. A new frame is taken every other cycle at most, and
  // only while no committed frame waits for the enqueue stage.
  logic [N_LINE_PORTS-1:0] express_ready;
  logic [  N_LINE_PORTS:0] other_ready;
  logic [  PORT_IDX_W-1:0] express_ptr_q;
  logic [     OTHER_W-1:0] other_ptr_q;
  logic                    express_found;
  logic [  PORT_IDX_W-1:0] express_pick;
  logic                    other_found;
  logic [     OTHER_W-1:0] other_pick;

  for (genvar p = 0; p < N_LINE_PORTS; p++) begin : g_ready
    assign express_ready[p] = rec_ready_i[2*p];
    assign other_ready[p]   = rec_ready_i[2*p+1];
  end
  assign other_ready[N_LINE_PORTS] = rec_ready_i[HOST_LANE];

  always_comb begin
    logic [PORT_IDX_W:0] index;
    logic [   OTHER_W:0] other_index;
    express_found = 1'b0;
    express_pick  = '0;
    for (int unsigned i = 0; i < N_LINE_PORTS; i++) begin
      index = (PORT_IDX_W + 1)'(express_ptr_q) + (PORT_IDX_W + 1)'(i);
      if (index >= (PORT_IDX_W + 1)'(N_LINE_PORTS)) begin
        index = index - (PORT_IDX_W + 1)'(N_LINE_PORTS);
      end
      if (!express_found && express_ready[index[PORT_IDX_W-1:0]]) begin
        express_found = 1'b1;
        express_pick  = index[PORT_IDX_W-1:0];
      end
    end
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

  assign select = !selected_q && c1_free && c2_free && (express_found || other_found);

  always_comb begin
    if (express_found) begin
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
      express_ptr_q <= '0;
      other_ptr_q   <= '0;
      selected_q    <= 1'b0;
    end else begin
      selected_q <= select;
      if (select && express_found) begin
        express_ptr_q <= (express_pick == PORT_IDX_W'(N_LINE_PORTS - 1)) ? '0 : express_pick + 1'b1;
      end else if (select) begin
        other_ptr_q <= (other_pick == OTHER_W'(N_LINE_PORTS)) ? '0 : other_pick + 1'b1;
      end
    end
  end

  // STAGE 1: DROPS AND ADMISSION
  decision_t                  dec;
  frame_rec_t                 rec;
  class_t                     tclass;
  drop_reason_e               reason;
  drop_reason_e               reason_before_queues;
  logic                       res_add;
  logic                       pool_add;
  logic         [N_PORTS-1:0] limit_ok;
  logic         [N_PORTS-1:0] res_entry;
  logic         [N_PORTS-1:0] pool_entry;
  logic         [N_PORTS-1:0] pool_wish;
  logic         [N_PORTS-1:0] accept;
  logic         [N_PORTS-1:0] refused;
  count_t                     pool_left;
  logic         [        3:0] pool_room;
  logic         [        3:0] copies;
  logic         [        3:0] refused_count;
  logic         [        3:0] pool_count;
  logic         [        3:0] pool_wishes;
  logic         [        3:0] accept_count;
  logic                       dropped;

  assign dec = c1_fresh_q ? dec_rdata : c1_dec_q;
  assign rec = c1_rec_q;
  assign tclass = dec.tclass;
  assign pool_left = (cfg_i.entry_pool > entry_pool_used_i) ?
      cfg_i.entry_pool - entry_pool_used_i : '0;

  always_comb begin
    logic       res_ok;
    logic [3:0] below;
    logic       no_entry;
    reason   = DROP_NONE;
    res_add  = 1'b0;
    pool_add = 1'b0;

    // receive errors and port reset, then the decision, then congestion
    if (rec.flushed) begin
      reason = DROP_PORT_RESET;
    end else if (rec.eop_error) begin
      reason = DROP_RX_ERROR;
    end else if (dec.drop != DROP_NONE) begin
      reason = dec.drop;
    end else if (rec.truncated) begin
      reason = DROP_CONGESTION;
    end else if (dec.dest[N_PORTS-1:0] == '0) begin
      reason = DROP_NO_DEST;
    end

    // The lane's standing reserve cell is charged like any other now.
    res_ok = cfg_i.sched[tclass];
    for (int unsigned p = 0; p < N_PORTS; p++) begin
      if (dec.dest[p] && !res_room_i[p][tclass]) begin
        res_ok = 1'b0;
      end
    end
    if ((reason == DROP_NONE) && rec.lane_charged) begin
      if (res_ok) begin
        res_add = 1'b1;
      end else if (pool_room_i) begin
        pool_add = 1'b1;
      end else begin
        reason = DROP_CONGESTION;
      end
    end

    // queue entries per copy
    reason_before_queues = reason;
    pool_room = (pool_left >= count_t'(N_PORTS)) ? 4'(N_PORTS) : 4'(pool_left);
    for (int unsigned p = 0; p < N_PORTS; p++) begin
      limit_ok[p] = dec.dest[p] &&
          (queue_entries_i[p][tclass] < cfg_i.entry_limit[tclass]) &&
          ((queue_cells_i[p][tclass] + count_t'(rec.cells)) <= cfg_i.cell_limit[tclass]);
      res_entry[p] = limit_ok[p] && cfg_i.sched[tclass] &&
          (res_entries_i[p][tclass] < cfg_i.entry_reserve[tclass]);
      pool_wish[p] = limit_ok[p] && !res_entry[p];
    end

    // The pool entries go to the lowest ports that want one. Every port
    // counts the wishes below it on its own, to avoid a carry chain across
    // the ports.
    for (int unsigned p = 0; p < N_PORTS; p++) begin
      below = '0;
      for (int unsigned q = 0; q < p; q++) begin
        below = below + 4'(pool_wish[q]);
      end
      pool_entry[p] = pool_wish[p] && (below < pool_room);
    end
    pool_wishes  = '0;
    accept_count = '0;
    for (int unsigned p = 0; p < N_PORTS; p++) begin
      pool_wishes  = pool_wishes + 4'(pool_wish[p]);
      accept_count = accept_count + 4'(res_entry[p]);
    end
    pool_count = (pool_wishes < pool_room) ? pool_wishes : pool_room;
    accept_count = accept_count + pool_count;

    accept = res_entry | pool_entry;
    no_entry = (res_entry == '0) && ((pool_wish == '0) || (pool_room == '0));
    if ((reason == DROP_NONE) && no_entry) begin
      reason = DROP_CONGESTION;
    end
  end

  assign dropped = (reason != DROP_NONE);
  assign refused = (reason_before_queues == DROP_NONE) ? dec.dest[N_PORTS-1:0] & ~accept : '0;

  always_comb begin
    refused_count = '0;
    for (int unsigned p = 0; p < N_PORTS; p++) begin
      refused_count = refused_count + 4'(refused[p]);
    end
  end

  assign copies  = dropped ? '0 : accept_count;

  assign c1_keep = c1_move && !dropped;

  logic unused_fields;
  assign unused_fields = ^{cfg_i.cell_pool, cfg_i.cell_reserve, rec.complete, rec.has_dec};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
      c1_fresh_q <= 1'b0;
      c1_lane_q  <= '0;
      c1_rec_q   <= '0;
      c1_dec_q   <= '0;
    end else begin
      c1_fresh_q <= select;
      if (c1_fresh_q) begin
        c1_dec_q <= dec_rdata;
      end
      if (select) begin
        c1_valid_q <= 1'b1;
        c1_lane_q  <= select_lane;
        c1_rec_q   <= rec_i[select_lane];
      end else if (c1_move) begin
        c1_valid_q <= 1'b0;
      end
    end
  end

  assign ft_next_o = c1_move;

  // CHARGES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_valid_o <= 1'b0;
      charge_o       <= '0;
    end else begin
      charge_valid_o          <= c1_move;
      charge_o.tclass         <= tclass;
      charge_o.dest           <= dec.dest;
      charge_o.accept         <= dropped ? '0 : port_mask_t'(accept);
      charge_o.entry_res      <= dropped ? '0 : port_mask_t'(res_entry);
      charge_o.cells          <= rec.cells;
      charge_o.res_cells      <= rec.res_cells;
      charge_o.res_add        <= !dropped && res_add;
      charge_o.pool_add       <= !dropped && pool_add;
      charge_o.pool_sub       <= dropped ? rec.pool_cells : '0;
      charge_o.entry_pool_add <= dropped ? '0 : pool_count;
    end
  end

  // STAGE 2: RESULTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ft_we_o             <= 1'b0;
      ft_head_o           <= '0;
      ft_entry_o          <= '0;
      drop_splice_valid_o <= 1'b0;
      drop_splice_o       <= '0;
      done_valid_o        <= 1'b0;
      done_cells_o        <= '0;
      learn_valid_o       <= 1'b0;
      learn_o             <= '0;
      sev_valid_o         <= 1'b0;
      sev_o               <= '0;
      tsev_valid_o        <= 1'b0;
      tsev_o              <= '0;
      drop_valid_o        <= 1'b0;
      drop_port_o         <= '0;
      drop_counter_o      <= DROP_CNT_RX_ERROR;
      refused_o           <= '0;
    end else begin
      ft_we_o                <= c1_keep;
      ft_head_o              <= rec.head;
      ft_entry_o.tail        <= rec.tail;
      ft_entry_o.cells       <= rec.cells;
      ft_entry_o.res_cells   <= rec.res_cells + frame_cells_t'(res_add);
      ft_entry_o.pool_cells  <= rec.pool_cells + frame_cells_t'(pool_add);
      ft_entry_o.refs        <= copies;
      ft_entry_o.entry_res   <= port_mask_t'(res_entry);
      ft_entry_o.src_port    <= port_of_lane(c1_lane_q);

      drop_splice_valid_o    <= c1_move && dropped;
      drop_splice_o.head     <= rec.head;
      drop_splice_o.tail     <= rec.tail;
      drop_splice_o.cells    <= rec.cells;
      drop_splice_o.src_port <= port_of_lane(c1_lane_q);

      done_valid_o           <= c1_move;
      done_cells_o           <= rec.cells;

      learn_valid_o          <= c1_keep && dec.learn;
      learn_o.mac            <= dec.src_mac;
      learn_o.vid            <= dec.vid;
      learn_o.port           <= port_of_lane(c1_lane_q);

      sev_valid_o            <= c1_move;
      sev_o.kind             <= STAT_INGRESS;
      sev_o.reason           <= reason;
      sev_o.port             <= port_of_lane(c1_lane_q);
      sev_o.stream_valid     <= dec.stream_valid;
      sev_o.stream           <= dec.stream;
      sev_o.copies           <= copies;
      sev_o.refused          <= refused_count;
      sev_o.ingress_ts       <= '0;
      sev_o.egress_ts        <= '0;

      tsev_valid_o           <= c1_keep && dec.ptp_event;
      tsev_o.egress          <= 1'b0;
      tsev_o.port            <= port_of_lane(c1_lane_q);
      tsev_o.host_tagged     <= 1'b0;
      tsev_o.msg_type        <= dec.ptp_msg_type;
      tsev_o.seq_id_or_tag   <= dec.ptp_seq_id;
      tsev_o.ts              <= rec.ts;

      drop_valid_o           <= c1_move && dropped;
      drop_port_o            <= port_of_lane(c1_lane_q);
      refused_o              <= c1_move ? refused_count : '0;
      case (reason)
        DROP_RX_ERROR:   drop_counter_o <= DROP_CNT_RX_ERROR;
        DROP_PORT_RESET: drop_counter_o <= DROP_CNT_PORT_RESET;
        DROP_NO_DEST:    drop_counter_o <= DROP_CNT_NO_DEST;
        DROP_FILTER:     drop_counter_o <= DROP_CNT_FILTER;
        default:         drop_counter_o <= DROP_CNT_CONGESTION;
      endcase
    end
  end

  // STAGE 3: ENQUEUE, ONE COPY PER CYCLE
  pending_t c1_pending;

  assign c1_pending = '{
          dec: dec,
          head: rec.head,
          length: rec.length,
          ts: rec.ts,
          src_port: port_of_lane(c1_lane_q),
          mask: port_mask_t'(accept)
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_valid_q <= 1'b0;
      c2_q       <= '0;
      e_valid_q  <= 1'b0;
      e_q        <= '0;
    end else begin
      if (c1_keep) begin
        c2_valid_q <= 1'b1;
        c2_q       <= c1_pending;
      end else if (c2_move) begin
        c2_valid_q <= 1'b0;
      end
      if (c2_move) begin
        e_valid_q <= 1'b1;
        e_q       <= c2_q;
      end else if (e_valid_q) begin
        e_valid_q <= !e_last;
        e_q.mask  <= e_q.mask & (e_q.mask - 1'b1);
      end
    end
  end

  port_t    enq_port;
  vlan_op_e vlan_op;
  logic     untag;
  logic     host_copy;

  always_comb begin
    enq_port = '0;
    for (int p = N_PORTS - 1; p >= 0; p--) begin
      if (e_q.mask[p]) begin
        enq_port = port_t'(p);
      end
    end
  end

  assign untag     = e_q.dec.untag_mask[enq_port];
  assign host_copy = (enq_port == port_t'(N_LINE_PORTS));

  always_comb begin
    vlan_op = VLAN_KEEP;
    if (host_copy) begin
      vlan_op = VLAN_KEEP;
    end else if (untag && (e_q.dec.vlan_tagged || e_q.dec.priority_tagged)) begin
      vlan_op = VLAN_STRIP;
    end else if (!untag && !e_q.dec.vlan_tagged && !e_q.dec.priority_tagged) begin
      vlan_op = VLAN_INSERT;
    end else if (!untag && e_q.dec.priority_tagged) begin
      vlan_op = VLAN_REWRITE;
    end
  end

  always_comb begin
    enq_o                  = '0;
    enq_o.port             = enq_port;
    enq_o.tclass           = e_q.dec.tclass;
    enq_o.copy.head        = e_q.head;
    enq_o.copy.wire_length = e_q.length;
    if (vlan_op == VLAN_INSERT) begin
      enq_o.copy.wire_length = e_q.length + len_t'(4);
    end else if (vlan_op == VLAN_STRIP) begin
      enq_o.copy.wire_length = e_q.length - len_t'(4);
    end
    enq_o.copy.edit.vlan_op  = vlan_op;
    enq_o.copy.edit.vid      = e_q.dec.vid;
    enq_o.copy.edit.pcp      = e_q.dec.pcp;
    enq_o.copy.edit.dei      = e_q.dec.dei;
    enq_o.copy.edit.rtag_op  = RTAG_KEEP;
    enq_o.copy.edit.rtag_seq = e_q.dec.rtag_seq;
    enq_o.copy.edit.length   = e_q.length;
    enq_o.copy.stream_valid  = e_q.dec.stream_valid;
    enq_o.copy.stream        = e_q.dec.stream;
    enq_o.copy.ingress_ts    = e_q.ts;
    enq_o.copy.src_port      = e_q.src_port;
    enq_o.copy.host_reason   = e_q.dec.host_reason;
    enq_o.copy.ts_req        = e_q.dec.ts_req;
    enq_o.copy.ts_tag        = e_q.dec.ts_tag;
  end

  assign enq_valid_o = e_valid_q;

  // ASSERTIONS
  `MTN_ASSERT_NEVER(EnqueueEmptyMask, e_valid_q && (e_q.mask == '0), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(PopNotReady, |(rec_pop_o & ~rec_ready_i), clk_i, rst_ni)
  `MTN_ASSERT(SelectEveryOtherCycle, select |=> !select, clk_i, rst_ni)
  `MTN_ASSERT(DecisionOfFrame, c1_valid_q |-> (dec.head == rec.head), clk_i, rst_ni)
  `MTN_ASSERT(CopiesCounted, c1_valid_q && !dropped |-> (copies == 4'($countones(accept))), clk_i,
              rst_ni)
  `MTN_ASSERT(PoolEntriesCounted, c1_valid_q |-> (pool_count == 4'($countones(pool_entry))), clk_i,
              rst_ni)
  `MTN_ASSERT(AcceptInsideDest, c1_valid_q |-> ((accept & ~dec.dest[N_PORTS-1:0]) == '0), clk_i,
              rst_ni)

endmodule
