// Records passed between the units of the store.

package mtn_store_pkg;

  import mtn_pkg::*;

  localparam int unsigned LANE_FRAMES = 4;  // frames per lane between first cell and commit
  localparam int unsigned LANE_FRAME_W = $clog2(LANE_FRAMES);
  localparam int unsigned STAGE_DEPTH = 8;  // staging words per lane
  localparam int unsigned RESET_LOST_W = RX_LOST_W + 1;  // port-reset drops of a port in one cycle
  localparam int unsigned FRAME_CELLS_W = 6;  // up to 32 cells per frame
  localparam int unsigned COUNT_W = CELL_W + 1;  // buffer-wide cell and entry counts
  localparam int unsigned NUM_DROP_COUNTERS = 6;

  typedef logic [FRAME_CELLS_W-1:0] frame_cells_t;
  typedef logic [COUNT_W-1:0] count_t;

  // Where the charge for one cell goes
  typedef enum logic [1:0] {
    CHARGE_NONE    = 2'd0,
    CHARGE_POOL    = 2'd1,
    CHARGE_RESERVE = 2'd2,
    CHARGE_LANE    = 2'd3
  } charge_e;

  // Per-port drop counters
  typedef enum logic [2:0] {
    DROP_CNT_RX_ERROR   = 3'd0,
    DROP_CNT_PORT_RESET = 3'd1,
    DROP_CNT_NO_DEST    = 3'd2,
    DROP_CNT_FILTER     = 3'd3,
    DROP_CNT_CONGESTION = 3'd4,
    DROP_CNT_REFUSED    = 3'd5
  } drop_counter_e;

  // Frame from its first cell to commit, kept by its lane
  typedef struct packed {
    logic         complete;
    logic         has_dec;
    logic         flushed;
    logic         eop_error;
    logic         truncated;
    logic         lane_charged;
    cell_t        head;
    cell_t        tail;
    frame_cells_t cells;
    frame_cells_t res_cells;
    frame_cells_t pool_cells;
    len_t         length;
    ts_t          ts;
  } frame_rec_t;

  // Frame table entry of a committed frame, indexed by head cell
  typedef struct packed {
    cell_t        tail;
    frame_cells_t cells;
    frame_cells_t res_cells;
    frame_cells_t pool_cells;
    logic [3:0]   refs;
    port_mask_t   entry_res;   // copies whose queue entry came from a reserve
    port_t        src_port;
  } frame_entry_t;

  // Chain returned to the free list
  typedef struct packed {
    cell_t        head;
    cell_t        tail;
    frame_cells_t cells;
    port_t        src_port;
  } splice_t;

  // Frame of commit between replication and admission
  typedef struct packed {
    port_t        src_port;
    frame_rec_t   rec;
    decision_t    dec;
    drop_reason_e reason;       // drop found before admission
    logic         yellow;       // drop eligible, from policing
    class_t       res_class;    // class of the decision, charged during reception
    port_mask_t   res_dest;     // ports charged during reception
    port_mask_t   rtag_insert;
    port_mask_t   rtag_strip;
  } staged_frame_t;

  // Charges moved by one commit
  typedef struct packed {
    class_t       tclass;
    port_mask_t   dest;            // ports charged with reserve cells during reception
    port_mask_t   accept;          // copies enqueued
    port_mask_t   entry_res;       // accepted copies whose entry came from a reserve
    frame_cells_t cells;
    frame_cells_t res_cells;       // reserve cells charged at every port of dest
    logic         res_add;         // one more reserve cell at every accepted port
    logic         pool_add;        // one more pool cell
    frame_cells_t pool_sub;        // pool cells of a dropped frame
    logic [3:0]   entry_pool_add;
    logic         res_move;        // reserve cells of the frame move to the pool
    class_t       res_class;       // class whose reserves the frame was charged to
  } commit_charge_t;

  // Charges returned by one release
  typedef struct packed {
    port_t        port;
    class_t       tclass;
    frame_cells_t cells;
    frame_cells_t res_cells;
    logic         entry_res;
    frame_cells_t pool_sub;   // non-zero on the last reference
  } release_charge_t;

  // Configuration from the registers
  typedef struct packed {
    logic [NUM_CLASSES-1:0]              sched;
    count_t                              cell_pool;
    count_t                              entry_pool;
    logic [NUM_CLASSES-1:0][COUNT_W-1:0] cell_reserve;
    logic [NUM_CLASSES-1:0][COUNT_W-1:0] cell_limit;
    logic [NUM_CLASSES-1:0][COUNT_W-1:0] entry_reserve;
    logic [NUM_CLASSES-1:0][COUNT_W-1:0] entry_limit;
  } store_cfg_t;

  // FRAME REPLICATION AND ELIMINATION
  localparam int unsigned RCVY_COUNTERS = 8;
  localparam int unsigned TICK_W = 16;

  // Recovery counters, in table word order
  typedef enum logic [2:0] {
    RCVY_OUT_OF_ORDER = 3'd0,
    RCVY_ROGUE        = 3'd1,
    RCVY_PASSED       = 3'd2,
    RCVY_DISCARDED    = 3'd3,
    RCVY_LOST         = 3'd4,
    RCVY_TAGLESS      = 3'd5,
    RCVY_RESETS       = 3'd6,
    RCVY_LATENT_RESETS = 3'd7
  } rcvy_counter_e;

  // Per stream
  typedef struct packed {
    logic       gen_enable;
    logic       seq_enable;
    logic       ind_enable;
    port_mask_t talker;
    port_mask_t split;
    port_mask_t recovery;
    port_mask_t rtag_insert;
    port_mask_t rtag_strip;
    stream_t    compound;
    port_t      ind_port_1;  // ingress port of individual record 1, record 0 for any other
  } frer_stream_cfg_t;

  // One recovery function: configuration and state
  typedef struct packed {
    logic                match;        // 0: vector algorithm
    logic [5:0]          history_len;
    logic [11:0]         reset_ticks;  // 0: no timeout
    logic                take_no_seq;
    logic                latent_enable;
    logic [3:0]          latent_paths;
    logic [15:0]         latent_difference;
    logic                synced;       // 0: TakeAny
    logic [15:0]         recov_seq;
    logic [31:0]         history;      // bit d: RecovSeqNum - d seen
    logic [TICK_W-1:0]   pass_tick;
    logic [15:0]         latent_passed;
    logic [15:0]         latent_discarded;
    logic [15:0]         latent_test_period;   // ticks, 0: no test
    logic [15:0]         latent_reset_period;  // ticks, 0: no reset
    logic [TICK_W-1:0]   latent_test_tick;
    logic [TICK_W-1:0]   latent_reset_tick;
  } rcvy_rec_t;

  typedef logic [RCVY_COUNTERS-1:0][31:0] rcvy_counters_t;
  typedef logic [RCVY_COUNTERS-1:0][5:0] rcvy_increments_t;

  // Operation in the recovery pipelines
  typedef enum logic [1:0] {
    RCVY_OP_NONE  = 2'd0,
    RCVY_OP_FRAME = 2'd1,
    RCVY_OP_SWEEP = 2'd2,
    RCVY_OP_TABLE = 2'd3
  } rcvy_op_e;

endpackage
