// Admission of committed frames: reserve and pool charges, queue entries, results and one enqueue per copy.

`include "mtn_assert.svh"

module mtn_commit_admit
  import mtn_pkg::*;
  import mtn_store_pkg::*;
#(
    parameter  int unsigned N_LINE_PORTS = 10,
    localparam int unsigned N_PORTS      = N_LINE_PORTS + 1
) (
    input logic       clk_i,
    input logic       rst_ni,
    input store_cfg_t cfg_i,

    // frame of admission, held until it moves
    input  logic                            a_valid_i,
    input  staged_frame_t                   a_i,
    input  logic          [            3:0] a_planned_i,  // copy count D
    input  logic          [            3:0] a_kept_i,  // copies left by recovery
    input  logic          [            3:0] a_removed_i,  // copies removed by recovery
    input  logic                            a_fast_i,  // the frame came from an express lane of a 10G port
    input  logic                            a_express_i,  // the frame came from an express lane of a 1G port
    input  logic          [NUM_CLASSES-1:0] a_class_i,  // one-hot
    input  logic                            a_sched_i,
    input  logic          [      COUNT_W:0] a_cell_room_i,  // CELL_LIMIT less the frame's cells, signed
    input  count_t                          a_entry_limit_i,
    input  count_t                          a_entry_reserve_i,
    output logic                            a_move_o,
    output logic                            express_room_o,  // a frame of a 1G express lane may be loaded
    output logic                            other_room_o,  // a frame of another lane may be loaded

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

  typedef struct packed {
    decision_t  dec;
    cell_t      head;
    len_t       length;
    ts_t        ts;
    port_t      src_port;
    port_mask_t mask;
    logic       yellow;
    port_mask_t rtag_insert;
    port_mask_t rtag_strip;
  } pending_t;

  staged_frame_t a;
  logic          a_valid;
  logic          a_move;
  logic          fast_valid_q;  // 10G express frame whose copies are enqueued
  pending_t      fast_q;
  logic          express_valid_q;  // 1G express frame whose copies are enqueued
  pending_t      express_q;
  logic          other_valid_q;  // frame of another lane whose copies are enqueued
  pending_t      other_q;
  logic          fast_last;
  logic          express_last;
  logic          other_last;
  logic          fast_free;
  logic          express_free;
  logic          other_free;
  pending_t      copy_frame;  // frame of the copy enqueued in this cycle

  assign a        = a_i;
  assign a_valid  = a_valid_i;
  assign a_move_o = a_move;

  // EXPRESS COPIES FIRST
  // The register of 10G express frames sends a copy in every cycle in which
  // it holds a frame, the register of 1G express frames in the cycles it
  // leaves, and the other register in the cycles both leave. Each is free for
  // the next frame in the cycle its last copy leaves.
  assign fast_last = fast_valid_q && ((fast_q.mask & (fast_q.mask - 1'b1)) == '0);
  assign express_last = express_valid_q && ((express_q.mask & (express_q.mask - 1'b1)) == '0);
  assign other_last = other_valid_q && ((other_q.mask & (other_q.mask - 1'b1)) == '0);
  assign fast_free = !fast_valid_q || fast_last;
  assign express_free = !express_valid_q || (express_last && !fast_valid_q);
  assign other_free = !other_valid_q || (other_last && !fast_valid_q && !express_valid_q);

  always_comb begin
    if (fast_valid_q) begin
      copy_frame = fast_q;
    end else if (express_valid_q) begin
      copy_frame = express_q;
    end else begin
      copy_frame = other_q;
    end
  end

  // The charges of a frame reach the counters one cycle after it moves on, so
  // the next frame waits for them. This is the two-cycle loop of admission.
  logic register_free;

  always_comb begin
    if (a_fast_i) begin
      register_free = fast_free;
    end else if (a_express_i) begin
      register_free = express_free;
    end else begin
      register_free = other_free;
    end
  end

  assign a_move = a_valid && register_free && !charge_valid_o;

  // ADMISSION
  decision_t                  dec;
  frame_rec_t                 rec;
  class_t                     tclass;
  drop_reason_e               reason;
  drop_reason_e               reason_before_queues;
  logic                       res_move;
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
  logic         [        3:0] res_count;
  logic         [        3:0] accept_count;
  logic         [        3:0] over_count;
  logic         [        3:0] unserved;
  logic         [  N_PORTS:0] pool_left_ports;  // bit k set: room for more than k entries
  logic                       dropped;
  logic                       counted;
  count_t       [N_PORTS-1:0] class_cells;
  count_t       [N_PORTS-1:0] class_entries;
  count_t       [N_PORTS-1:0] class_res_entries;

  assign dec = a.dec;
  assign rec = a.rec;
  assign tclass = dec.tclass;
  assign pool_left = (cfg_i.entry_pool > entry_pool_used_i) ?
      cfg_i.entry_pool - entry_pool_used_i : '0;

  // Ones of a port mask, summed as a tree to keep the adders short
  function automatic logic [3:0] count_ports(input logic [N_PORTS-1:0] bits);
    logic [N_PORTS-1:0][3:0] sums;
    for (int unsigned p = 0; p < N_PORTS; p++) begin
      sums[p] = 4'(bits[p]);
    end
    for (int unsigned step = 1; step < N_PORTS; step = 2 * step) begin
      for (int unsigned p = 0; p + step < N_PORTS; p = p + 2 * step) begin
        sums[p] = sums[p] + sums[p+step];
      end
    end
    return sums[0];
  endfunction

  // Counts of the frame's class, selected by the one-hot class
  always_comb begin
    class_cells       = '0;
    class_entries     = '0;
    class_res_entries = '0;
    for (int unsigned p = 0; p < N_PORTS; p++) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        if (a_class_i[c]) begin
          class_cells[p]       = class_cells[p] | queue_cells_i[p][c];
          class_entries[p]     = class_entries[p] | queue_entries_i[p][c];
          class_res_entries[p] = class_res_entries[p] | res_entries_i[p][c];
        end
      end
    end
  end

  // Reserve cells taken during reception move to the pool when the frame may
  // no longer use them: it is yellow, policing changed its class, or
  // replication added ports that were never charged.
  assign res_move = (rec.res_cells != '0) && (a.yellow || (tclass != a.res_class) ||
      ((dec.dest[N_PORTS-1:0] & ~a.res_dest[N_PORTS-1:0]) != '0));

  always_comb begin
    logic       res_ok;
    logic       no_entry;
    reason   = a.reason;
    res_add  = 1'b0;
    pool_add = 1'b0;

    // The lane's standing reserve cell is charged like any other now.
    res_ok = a_sched_i && !a.yellow && !res_move;
    for (int unsigned p = 0; p < N_PORTS; p++) begin
      if (dec.dest[p] && ((res_room_i[p] & a_class_i) == '0)) begin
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
      limit_ok[p] = dec.dest[p] && (class_entries[p] < a_entry_limit_i) &&
          ($signed({1'b0, class_cells[p]}) <= $signed(a_cell_room_i));
      res_entry[p] = limit_ok[p] && a_sched_i && !a.yellow &&
          (class_res_entries[p] < a_entry_reserve_i);
      pool_wish[p] = limit_ok[p] && !res_entry[p];
    end

    // The pool entries go to the lowest ports that want one. The room is
    // kept as a thermometer that each wishing port shifts down by one, so no
    // port waits for a count of the ports below it.
    for (int unsigned k = 0; k <= N_PORTS; k++) begin
      pool_left_ports[k] = (pool_room > 4'(k));
    end
    for (int unsigned p = 0; p < N_PORTS; p++) begin
      pool_entry[p] = pool_wish[p] && pool_left_ports[0];
      if (pool_wish[p]) begin
        pool_left_ports = pool_left_ports >> 1;
      end
    end
    pool_wishes  = count_ports(pool_wish);
    res_count    = count_ports(res_entry);
    pool_count   = (pool_wishes < pool_room) ? pool_wishes : pool_room;
    accept_count = res_count + pool_count;

    accept = res_entry | pool_entry;
    no_entry = (res_entry == '0) && ((pool_wish == '0) || (pool_room == '0));
    if ((reason == DROP_NONE) && no_entry) begin
      reason = DROP_CONGESTION;
    end
  end

  assign dropped = (reason != DROP_NONE);
  assign refused = (reason_before_queues == DROP_NONE) ? dec.dest[N_PORTS-1:0] & ~accept : '0;
  assign counted = (reason == DROP_RX_ERROR) || (reason == DROP_PORT_RESET) ||
      (reason == DROP_NO_DEST) || (reason == DROP_FILTER) || (reason == DROP_CONGESTION);

  // The refused copies are those over a queue limit and the pool wishes
  // past the room, counted beside the accept mask and not after it.
  assign over_count    = count_ports(dec.dest[N_PORTS-1:0] & ~limit_ok);
  assign unserved      = (pool_wishes > pool_room) ? pool_wishes - pool_room : '0;
  assign refused_count = (reason_before_queues == DROP_NONE) ? over_count + unserved : '0;

  assign copies  = dropped ? '0 : accept_count;

  // STATISTICS COPY COUNTS
  // A frame dropped before admission counts every copy under its reason.
  // Admission counts each copy that recovery left and it did not enqueue
  // as refused, also when the whole frame drops for want of a cell.
  logic       whole_drop;
  logic [3:0] stat_dropped;
  logic [3:0] stat_refused;
  logic [3:0] stat_removed;

  assign whole_drop   = a.reason != DROP_NONE;
  assign stat_dropped = whole_drop ? a_planned_i : '0;
  assign stat_removed = whole_drop ? '0 : a_removed_i;
  assign stat_refused = whole_drop ? '0 : (dropped ? a_kept_i : refused_count);

  logic a_keep;
  assign a_keep = a_move && !dropped;

  // A frame that leaves admission in this cycle for the same register frees
  // it in time for the next admission only with at most two copies and no
  // register ahead of it busy. The loaded frame would otherwise wait in the
  // admission register and hold back an express frame of a 10G port. The
  // copies left by recovery bound the copies kept, and they come from flops,
  // so the room stays off the admission path.
  logic express_soon;
  logic other_soon;

  assign express_soon = !(a_move && a_express_i && ((a_kept_i > 4'd2) || fast_valid_q));
  assign other_soon = !(a_move && !a_fast_i && !a_express_i &&
                        ((a_kept_i > 4'd2) || fast_valid_q || express_valid_q));
  assign express_room_o = express_free && express_soon;
  assign other_room_o = other_free && other_soon;

  logic unused_fields;
  assign unused_fields = ^{cfg_i.cell_pool, cfg_i.cell_reserve, cfg_i.sched, cfg_i.cell_limit,
                           cfg_i.entry_limit, cfg_i.entry_reserve, rec.complete, rec.has_dec,
                           rec.flushed, rec.eop_error, rec.truncated};

  assign ft_next_o = a_move;

  // CHARGES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_valid_o <= 1'b0;
      charge_o       <= '0;
    end else begin
      charge_valid_o          <= a_move;
      charge_o.tclass         <= tclass;
      charge_o.dest           <= a.res_dest;
      charge_o.accept         <= dropped ? '0 : port_mask_t'(accept);
      charge_o.entry_res      <= dropped ? '0 : port_mask_t'(res_entry);
      charge_o.cells          <= rec.cells;
      charge_o.res_cells      <= rec.res_cells;
      charge_o.res_add        <= !dropped && res_add;
      charge_o.pool_add       <= !dropped && pool_add;
      charge_o.pool_sub       <= dropped ? rec.pool_cells : '0;
      charge_o.entry_pool_add <= dropped ? '0 : pool_count;
      charge_o.res_move       <= !dropped && res_move;
      charge_o.res_class      <= a.res_class;
    end
  end

  // RESULTS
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
      ft_we_o                <= a_keep;
      ft_head_o              <= rec.head;
      ft_entry_o.tail        <= rec.tail;
      ft_entry_o.cells       <= rec.cells;
      ft_entry_o.res_cells   <= res_move ? '0 : rec.res_cells + frame_cells_t'(res_add);
      ft_entry_o.pool_cells  <= rec.pool_cells + frame_cells_t'(pool_add) +
          (res_move ? rec.res_cells : '0);
      ft_entry_o.refs        <= copies;
      ft_entry_o.entry_res   <= port_mask_t'(res_entry);
      ft_entry_o.src_port    <= a.src_port;

      drop_splice_valid_o    <= a_move && dropped;
      drop_splice_o.head     <= rec.head;
      drop_splice_o.tail     <= rec.tail;
      drop_splice_o.cells    <= rec.cells;
      drop_splice_o.src_port <= a.src_port;

      done_valid_o           <= a_move;
      done_cells_o           <= rec.cells;

      learn_valid_o          <= a_keep && dec.learn;
      learn_o.mac            <= dec.src_mac;
      learn_o.vid            <= dec.vid;
      learn_o.port           <= a.src_port;

      sev_valid_o            <= a_move;
      sev_o.kind             <= STAT_INGRESS;
      sev_o.reason           <= reason;
      sev_o.port             <= a.src_port;
      sev_o.stream_valid     <= dec.stream_valid;
      sev_o.stream           <= dec.stream;
      sev_o.copies           <= copies;
      sev_o.dropped          <= stat_dropped;
      sev_o.refused          <= stat_refused;
      sev_o.removed          <= stat_removed;
      sev_o.ingress_ts       <= '0;
      sev_o.egress_ts        <= '0;

      tsev_valid_o           <= a_keep && dec.ptp_event;
      tsev_o.egress          <= 1'b0;
      tsev_o.port            <= a.src_port;
      tsev_o.host_tagged     <= 1'b0;
      tsev_o.msg_type        <= dec.ptp_msg_type;
      tsev_o.seq_id_or_tag   <= dec.ptp_seq_id;
      tsev_o.ts              <= rec.ts;

      // Policing and replication drops are counted by their own units.
      drop_valid_o           <= a_move && dropped && counted;
      drop_port_o            <= a.src_port;
      refused_o              <= a_move ? refused_count : '0;
      case (reason)
        DROP_RX_ERROR:   drop_counter_o <= DROP_CNT_RX_ERROR;
        DROP_PORT_RESET: drop_counter_o <= DROP_CNT_PORT_RESET;
        DROP_NO_DEST:    drop_counter_o <= DROP_CNT_NO_DEST;
        DROP_FILTER:     drop_counter_o <= DROP_CNT_FILTER;
        default:         drop_counter_o <= DROP_CNT_CONGESTION;
      endcase
    end
  end

  // ENQUEUE, ONE COPY PER CYCLE
  pending_t a_pending;

  assign a_pending = '{
          dec: dec,
          head: rec.head,
          length: rec.length,
          ts: rec.ts,
          src_port: a.src_port,
          mask: port_mask_t'(accept),
          yellow: a.yellow,
          rtag_insert: a.rtag_insert,
          rtag_strip: a.rtag_strip
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fast_valid_q    <= 1'b0;
      fast_q          <= '0;
      express_valid_q <= 1'b0;
      express_q       <= '0;
      other_valid_q   <= 1'b0;
      other_q         <= '0;
    end else begin
      if (a_keep && a_fast_i) begin
        fast_valid_q <= 1'b1;
        fast_q       <= a_pending;
      end else if (fast_valid_q) begin
        fast_valid_q <= !fast_last;
        fast_q.mask  <= fast_q.mask & (fast_q.mask - 1'b1);
      end
      if (a_keep && a_express_i) begin
        express_valid_q <= 1'b1;
        express_q       <= a_pending;
      end else if (express_valid_q && !fast_valid_q) begin
        express_valid_q <= !express_last;
        express_q.mask  <= express_q.mask & (express_q.mask - 1'b1);
      end
      if (a_keep && !a_fast_i && !a_express_i) begin
        other_valid_q <= 1'b1;
        other_q       <= a_pending;
      end else if (other_valid_q && !fast_valid_q && !express_valid_q) begin
        other_valid_q <= !other_last;
        other_q.mask  <= other_q.mask & (other_q.mask - 1'b1);
      end
    end
  end

  port_t    enq_port;
  vlan_op_e vlan_op;
  rtag_op_e rtag_op;
  logic     untag;
  logic     host_copy;
  logic     has_tag;

  always_comb begin
    enq_port = '0;
    for (int p = N_PORTS - 1; p >= 0; p--) begin
      if (copy_frame.mask[p]) begin
        enq_port = port_t'(p);
      end
    end
  end

  assign untag     = copy_frame.dec.untag_mask[enq_port];
  assign host_copy = (enq_port == port_t'(N_LINE_PORTS));
  assign has_tag   = copy_frame.dec.vlan_tagged || copy_frame.dec.priority_tagged;

  // A yellow copy that keeps its tag has the tag rewritten to set DEI.
  always_comb begin
    vlan_op = VLAN_KEEP;
    if (host_copy) begin
      vlan_op = VLAN_KEEP;
    end else if (untag && has_tag) begin
      vlan_op = VLAN_STRIP;
    end else if (!untag && !has_tag) begin
      vlan_op = VLAN_INSERT;
    end else if (!untag && copy_frame.dec.priority_tagged) begin
      vlan_op = VLAN_REWRITE;
    end else if (!untag && copy_frame.yellow) begin
      vlan_op = VLAN_REWRITE;
    end
  end

  always_comb begin
    rtag_op = RTAG_KEEP;
    if (copy_frame.rtag_insert[enq_port]) begin
      rtag_op = RTAG_INSERT;
    end else if (copy_frame.rtag_strip[enq_port] && copy_frame.dec.rtag_valid) begin
      rtag_op = RTAG_STRIP;
    end
  end

  always_comb begin
    len_t length;
    length = copy_frame.length;
    if (vlan_op == VLAN_INSERT) begin
      length = length + len_t'(4);
    end else if (vlan_op == VLAN_STRIP) begin
      length = length - len_t'(4);
    end
    if ((rtag_op == RTAG_INSERT) && !copy_frame.dec.rtag_valid) begin
      length = length + len_t'(6);
    end else if (rtag_op == RTAG_STRIP) begin
      length = length - len_t'(6);
    end
    enq_o                    = '0;
    enq_o.port               = enq_port;
    enq_o.tclass             = copy_frame.dec.tclass;
    enq_o.copy.head          = copy_frame.head;
    enq_o.copy.wire_length   = length;
    enq_o.copy.edit.vlan_op  = vlan_op;
    enq_o.copy.edit.vid      = copy_frame.dec.vid;
    enq_o.copy.edit.pcp      = copy_frame.dec.pcp;
    enq_o.copy.edit.dei      = copy_frame.dec.dei || copy_frame.yellow;
    enq_o.copy.edit.rtag_op  = rtag_op;
    enq_o.copy.edit.rtag_seq = copy_frame.dec.rtag_seq;
    enq_o.copy.edit.length   = copy_frame.length;
    enq_o.copy.stream_valid  = copy_frame.dec.stream_valid;
    enq_o.copy.stream        = copy_frame.dec.stream;
    enq_o.copy.ingress_ts    = copy_frame.ts;
    enq_o.copy.src_port      = copy_frame.src_port;
    enq_o.copy.host_reason   = copy_frame.dec.host_reason;
    enq_o.copy.ts_req        = copy_frame.dec.ts_req;
    enq_o.copy.ts_tag        = copy_frame.dec.ts_tag;
  end

  assign enq_valid_o = fast_valid_q || express_valid_q || other_valid_q;

  // ASSERTIONS
  `MTN_ASSERT_NEVER(EnqueueEmptyMask, enq_valid_o && (copy_frame.mask == '0), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(KeptIntoBusyRegister, a_keep && !register_free, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(FrameOfTwoKinds, a_valid && a_fast_i && a_express_i, clk_i, rst_ni)
  `MTN_ASSERT(CopiesCounted, a_valid && !dropped |-> (copies == 4'($countones(accept))), clk_i,
              rst_ni)
  `MTN_ASSERT(PoolEntriesCounted, a_valid |-> (pool_count == 4'($countones(pool_entry))), clk_i,
              rst_ni)
  `MTN_ASSERT(AcceptInsideDest, a_valid |-> ((accept & ~dec.dest[N_PORTS-1:0]) == '0), clk_i,
              rst_ni)
  `MTN_ASSERT_HANDSHAKE(FrameHeld, a_valid_i, a_move_o, a_i, clk_i, rst_ni)
  `MTN_ASSERT(EveryCopyCounted, a_valid && !whole_drop |->
              (a_planned_i == a_kept_i + a_removed_i) &&
              (a_kept_i == 4'($countones(dec.dest[N_PORTS-1:0]))), clk_i, rst_ni)
  `MTN_ASSERT(RefusedCounted, a_valid |-> (refused_count == 4'($countones(refused))), clk_i,
              rst_ni)
  `MTN_ASSERT(ClassOneHot, a_valid |-> $onehot(a_class_i), clk_i, rst_ni)

  // The cell limit is compared against the room left by the frame, which is
  // the same as adding its cells to the queue's only while that sum fits.
  for (genvar p = 0; p < N_PORTS; p++) begin : g_cells_fit
    `MTN_ASSERT_NEVER(QueueCellsFit, a_valid && dec.dest[p] &&
                      (class_cells[p] > count_t'('1) - count_t'(rec.cells)), clk_i, rst_ni)
  end

  `MTN_ASSERT(EventAddsUp, a_move |->
              (5'(copies) + 5'(stat_dropped) + 5'(stat_refused) + 5'(stat_removed) ==
               5'(a_planned_i)), clk_i, rst_ni)

endmodule
