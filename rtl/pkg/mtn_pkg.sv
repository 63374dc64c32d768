// Widths, records and codes shared by the units of the switch.

package mtn_pkg;

  // SIZES (cell switch; the drive bridge uses the low part of each range)
  localparam int unsigned MAX_LINE_PORTS = 10;
  localparam int unsigned MAX_PORTS = MAX_LINE_PORTS + 1;  // line ports and host
  localparam int unsigned PORT_W = 4;
  localparam int unsigned MAX_LANES = 2 * MAX_LINE_PORTS + 1;
  localparam int unsigned LANE_W = 5;
  localparam int unsigned NUM_CLASSES = 8;
  localparam int unsigned CLASS_W = 3;
  localparam int unsigned MAX_CELLS = 4096;
  localparam int unsigned CELL_W = 12;
  localparam int unsigned MAX_STREAMS = 1024;
  localparam int unsigned STREAM_W = 10;
  localparam int unsigned MAX_QENTRIES = 4096;
  localparam int unsigned QENTRY_W = 12;

  localparam int unsigned WORD_W = 128;
  localparam int unsigned WORD_BYTES = WORD_W / 8;
  localparam int unsigned CELL_BYTES = 64;
  localparam int unsigned WORDS_PER_CELL = CELL_BYTES / WORD_BYTES;
  localparam int unsigned HEADER_W = 8 * CELL_BYTES;
  localparam int unsigned LEN_W = 14;  // frame length in bytes, FCS excluded
  localparam int unsigned RX_LOST_W = 5;  // ended frames an rx reset flushed from a port's lanes
  localparam int unsigned MAX_FRAME_BYTES = 2000;  // stored bytes of a host frame, tags included
  localparam int unsigned MAX_LENGTH_LIMIT = 2048;  // MAC maximum length with FCS, 32 cells
  localparam int unsigned MAX_STORED_BYTES = MAX_LENGTH_LIMIT - 4;  // frame from a line port
  localparam int unsigned MIN_FRAME_BYTES = 60;  // stored bytes of a minimum frame

  // Cell switch and drive bridge size sets
  localparam int unsigned CS_GMII = 8;
  localparam int unsigned CS_XGMII = 2;
  localparam int unsigned CS_CELLS = 4096;
  localparam int unsigned CS_STREAMS = 1024;
  localparam int unsigned CS_STREAM_SETS = 1024;
  localparam int unsigned DB_GMII = 2;
  localparam int unsigned DB_XGMII = 0;
  localparam int unsigned DB_CELLS = 512;
  localparam int unsigned DB_STREAMS = 128;
  localparam int unsigned DB_STREAM_SETS = 64;

  typedef logic [PORT_W-1:0] port_t;
  typedef logic [MAX_PORTS-1:0] port_mask_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [CLASS_W-1:0] class_t;
  typedef logic [CELL_W-1:0] cell_t;
  typedef logic [STREAM_W-1:0] stream_t;
  typedef logic [QENTRY_W-1:0] qentry_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [11:0] vid_t;
  typedef logic [47:0] mac_t;

  // Lane numbering: lane 2p is the express lane of line port p, 2p+1 its
  // preemptable lane, and lane 2*NUM_LINE_PORTS the host lane.
  function automatic lane_t lane_of(port_t port, logic preempt);
    return lane_t'({port, preempt});
  endfunction

  // TIME
  localparam int unsigned SEC_W = 48;
  localparam int unsigned NS_W = 30;
  localparam int unsigned FRAC_W = 32;
  localparam int unsigned EPOCH_W = 16;
  localparam int unsigned NS_PER_SEC = 1_000_000_000;

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [SEC_W-1:0]   sec;
    logic [NS_W-1:0]    ns;
    logic [FRAC_W-1:0]  frac;
  } ptp_time_t;

  // Timestamp carried with a frame: the low 16 bits of the seconds suffice,
  // because no frame stays in the switch for anything near 18 hours.
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [15:0]        sec;
    logic [NS_W-1:0]    ns;
  } ts_t;

  localparam int unsigned TS_W = $bits(ts_t);

  // The fraction and the upper seconds are dropped on purpose.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ts_t ts_of(ptp_time_t t);
    return '{epoch: t.epoch, sec: t.sec[15:0], ns: t.ns};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Seconds, nanoseconds and fraction of two times compared, the epoch left
  // out. Synthesis builds a plain 110-bit compare as one ripple chain, so
  // chunks of 16 bits are compared side by side and merged in order.
  localparam int unsigned CLOCK_W = SEC_W + NS_W + FRAC_W;
  localparam int unsigned CLOCK_CHUNK_W = 16;
  localparam int unsigned CLOCK_CHUNKS = (CLOCK_W + CLOCK_CHUNK_W - 1) / CLOCK_CHUNK_W;

  function automatic logic clock_at_or_after(logic [CLOCK_W-1:0] a, logic [CLOCK_W-1:0] b);
    logic [CLOCK_CHUNKS*CLOCK_CHUNK_W-1:0] a_wide;
    logic [CLOCK_CHUNKS*CLOCK_CHUNK_W-1:0] b_wide;
    logic result;
    a_wide = (CLOCK_CHUNKS * CLOCK_CHUNK_W)'(a);
    b_wide = (CLOCK_CHUNKS * CLOCK_CHUNK_W)'(b);
    result = 1'b1;
    for (int unsigned k = 0; k < CLOCK_CHUNKS; k++) begin
      result = (a_wide[k*CLOCK_CHUNK_W+:CLOCK_CHUNK_W] > b_wide[k*CLOCK_CHUNK_W+:CLOCK_CHUNK_W]) ||
          ((a_wide[k*CLOCK_CHUNK_W+:CLOCK_CHUNK_W] == b_wide[k*CLOCK_CHUNK_W+:CLOCK_CHUNK_W]) &&
           result);
    end
    return result;
  endfunction

  // Master state sent to every replica. A pending step is applied by the
  // master and every replica when its own time reaches step_at.
  typedef struct packed {
    ptp_time_t          now;
    logic               step_pending;
    logic [SEC_W-1:0]   step_at_sec;
    logic [NS_W-1:0]    step_at_ns;
    logic               step_negative;
    logic [SEC_W-1:0]   step_sec;
    logic [NS_W-1:0]    step_ns;
  } time_bcast_t;

  // LANE WORDS (line clock FIFOs and core datapath)
  typedef struct packed {
    logic              eop_error;  // rx only: receive error at end of frame
    logic [LEN_W-1:0]  length;     // frame length, FCS excluded
  } rx_status_t;

  typedef enum logic [1:0] {
    VLAN_KEEP    = 2'd0,
    VLAN_STRIP   = 2'd1,
    VLAN_INSERT  = 2'd2,
    VLAN_REWRITE = 2'd3   // replace VID and PCP in the outer tag
  } vlan_op_e;

  typedef enum logic [1:0] {
    RTAG_KEEP   = 2'd0,
    RTAG_STRIP  = 2'd1,
    RTAG_INSERT = 2'd2
  } rtag_op_e;

  // Tag edits and length of one copy, applied by MAC tx
  typedef struct packed {
    vlan_op_e          vlan_op;
    vid_t              vid;
    logic [2:0]        pcp;
    logic              dei;
    rtag_op_e          rtag_op;
    logic [15:0]       rtag_seq;
    logic [LEN_W-1:0]  length;     // stored length before edits
  } tx_edit_t;

  // One 128-bit word of a frame in a lane. Byte i of the word is data[8i+7:8i]
  // and is earlier on the wire than byte i+1. side holds the ingress timestamp
  // (rx, sof), the rx status (rx, eof) or the copy's tx_edit_t (tx, sof).
  typedef struct packed {
    logic              sof;
    logic              eof;
    logic [3:0]        last_bytes;  // valid bytes minus one, meaningful at eof
    logic [WORD_W-1:0] data;
    logic [63:0]       side;
  } lane_word_t;

  localparam int unsigned LANE_WORD_W = $bits(lane_word_t);

  // Change generation of a port's gate engine, advanced by each accepted
  // change. It takes a value again no sooner than 27 ms later, past the
  // reach of any latest start.
  localparam int unsigned GATE_GEN_W = 15;
  typedef logic [GATE_GEN_W-1:0] gate_gen_t;

  // Latest start of a copy on the wire, in the side field of the copy's
  // second word. The copy is late when its generation is not the port's, or
  // when the tx replica's time has passed it or the replica's epoch differs.
  // Copies are never selected a second or more ahead of their latest start,
  // so two bits of seconds tell the order.
  typedef struct packed {
    gate_gen_t          gen;  // gate generation at the selection
    logic               valid;  // 0: no limit
    logic [EPOCH_W-1:0] epoch;
    logic [1:0]         sec;
    logic [NS_W-1:0]    ns;
  } latest_start_t;

  // Tx lane word as the port keeps it, and the sideband that goes once per
  // copy beside the words
  typedef struct packed {
    logic              sof;
    logic              eof;
    logic [3:0]        last_bytes;
    logic [WORD_W-1:0] data;
  } tx_lane_word_t;

  typedef struct packed {
    tx_edit_t      edit;
    latest_start_t latest;
  } tx_side_t;

  // Stamp taken as MAC tx ends a copy that it sent in two or more
  // fragments, cut like latest_start_t
  typedef struct packed {
    logic               valid;  // 0: sent whole, late or cut
    logic [EPOCH_W-1:0] epoch;
    logic [1:0]         sec;
    logic [NS_W-1:0]    ns;
  } frag_end_t;

  // Tx record of one copy, returned by MAC tx in lane order
  typedef struct packed {
    logic      preempt;  // lane of the copy
    logic      sent;     // 0: the copy was discarded by the MAC
    logic      late;     // not sent because its latest start had passed
    ts_t       egress_ts;
    frag_end_t frag_end;
  } tx_record_t;

  // GATES
  // State of one port's gates as the scheduler sees it. remain is the time
  // until the class closes or may close (a pending list change or time step
  // counts), zero for a closed class, and all ones when no close is within
  // the horizon.
  localparam int unsigned GATE_REMAIN_W = 24;  // ns, about 16.7 ms

  typedef struct packed {
    logic [NUM_CLASSES-1:0]                    open;
    logic [NUM_CLASSES-1:0][GATE_REMAIN_W-1:0] remain;
    logic                                      hold;  // MAC hold request
  } gate_status_t;

  // Window figures and hold time from the run tables of one port's gate list
  localparam int unsigned GATE_RUN_W = 20;  // ns, saturating at about 1 ms

  typedef struct packed {
    logic                                   windows_known;
    logic [NUM_CLASSES-1:0][GATE_RUN_W-1:0] window;       // longest open run
    logic [NUM_CLASSES-1:0][GATE_RUN_W-1:0] free_window;  // longest run clear of the hold
    logic                                   hold_limited;
    logic [GATE_REMAIN_W-1:0]               hold_remain;  // ns until the hold may rise
  } gate_runs_t;

  typedef enum logic [1:0] {
    GATE_OP_SET     = 2'd0,  // SetGateStates
    GATE_OP_HOLD    = 2'd1,  // Set-And-Hold-MAC
    GATE_OP_RELEASE = 2'd2   // Set-And-Release-MAC
  } gate_op_e;


  // HOST PORT
  typedef enum logic [3:0] {
    HOST_REASON_FORWARD = 4'd0,  // normal forwarding chose the host port
    HOST_REASON_PTP     = 4'd1,
    HOST_REASON_LLDP    = 4'd2,
    HOST_REASON_LINK_LOCAL = 4'd3,
    HOST_REASON_UNKNOWN = 4'd4   // flood or unknown destination reached the host
  } host_reason_e;

  // Metadata sent by the host ahead of a frame
  typedef struct packed {
    logic        use_mask;     // 1: port mask, 0: normal forwarding
    port_mask_t  mask;
    logic        class_valid;
    class_t      tclass;
    logic        ts_req;
    logic [7:0]  ts_tag;
  } host_tx_meta_t;

  // FORWARDING DECISION
  typedef enum logic [3:0] {
    DROP_NONE        = 4'd0,
    DROP_RX_ERROR    = 4'd1,
    DROP_PORT_RESET  = 4'd2,
    DROP_SDU         = 4'd3,
    DROP_STREAM_GATE = 4'd4,
    DROP_METER       = 4'd5,
    DROP_FRER        = 4'd6,
    DROP_CONGESTION  = 4'd7,
    DROP_NO_DEST     = 4'd8,
    DROP_TOO_LONG    = 4'd9,
    DROP_FILTER      = 4'd10  // VLAN ingress filter, frame type, link-local
  } drop_reason_e;

  localparam int unsigned NUM_DROP_REASONS = 11;

  // Header of a frame's first cell, sent to the forwarding pipeline
  typedef struct packed {
    cell_t                 head;         // head cell, which names the frame
    port_t                 port;
    logic                  preempt;
    logic [HEADER_W-1:0]   header;       // byte i in [8i+7:8i]
    logic [6:0]            header_bytes; // 1..64
    ts_t                   ts;
    host_tx_meta_t         host;         // host lane only
  } hdr_req_t;

  typedef struct packed {
    cell_t         head;
    port_t         port;
    logic          preempt;
    port_mask_t    dest;          // source port and non-members removed
    class_t        tclass;
    logic          stream_valid;
    stream_t       stream;
    vid_t          vid;           // classified VID
    logic [2:0]    pcp;
    logic          dei;
    logic          vlan_tagged;   // arrived with a VLAN tag of non-zero VID
    logic          priority_tagged;
    port_mask_t    untag_mask;    // egress ports that send the frame untagged
    logic          rtag_valid;
    logic [15:0]   rtag_seq;
    drop_reason_e  drop;          // DROP_NONE, DROP_NO_DEST or DROP_FILTER
    logic          to_host;
    host_reason_e  host_reason;
    logic          learn;         // source address may be learned if good
    mac_t          src_mac;
    logic          ptp_event;     // gPTP event message
    logic [3:0]    ptp_msg_type;
    logic [15:0]   ptp_seq_id;
    logic          ts_req;        // host lane: copy timestamp requested
    logic [7:0]    ts_tag;
  } decision_t;

  typedef struct packed {
    mac_t   mac;
    vid_t   vid;
    port_t  port;
  } learn_req_t;

  // EGRESS COPIES
  typedef struct packed {
    cell_t         head;
    len_t          wire_length;   // after tag edits, FCS and padding excluded
    tx_edit_t      edit;
    logic          stream_valid;
    stream_t       stream;
    ts_t           ingress_ts;
    port_t         src_port;
    host_reason_e  host_reason;   // host copies only
    logic          ts_req;
    logic [7:0]    ts_tag;
  } copy_t;

  typedef struct packed {
    port_t   port;
    class_t  tclass;
    copy_t   copy;
  } enqueue_t;

  // Copy finished reading: releases its cell and queue-entry charges and one
  // reference of the frame.
  typedef struct packed {
    cell_t   head;
    port_t   port;
    class_t  tclass;
  } release_t;

  // STATISTICS EVENTS
  // Commit sends one ingress event per frame. The egress side sends one
  // event per copy that left on the wire or was dropped after enqueue.
  typedef enum logic [1:0] {
    STAT_INGRESS     = 2'd0,
    STAT_SENT        = 2'd1,
    STAT_EGRESS_DROP = 2'd2
  } stat_kind_e;

  typedef struct packed {
    stat_kind_e    kind;
    drop_reason_e  reason;        // ingress: DROP_NONE when forwarded
    port_t         port;          // ingress port, or egress port of a copy
    logic          stream_valid;
    stream_t       stream;
    logic [3:0]    copies;        // ingress: copies enqueued
    logic [3:0]    dropped;       // ingress: copies of a whole-frame drop, counted under reason
    logic [3:0]    refused;       // ingress: copies left by recovery and not enqueued
    logic [3:0]    removed;       // ingress: copies removed by recovery
    ts_t           ingress_ts;    // sent copies only
    ts_t           egress_ts;
  } stat_event_t;

  // gPTP event timestamps and tagged tx records for the host
  typedef struct packed {
    logic          egress;        // 0: received, 1: transmitted
    port_t         port;
    logic          host_tagged;   // 1: host tag, 0: message type and sequence
    logic [3:0]    msg_type;
    logic [15:0]   seq_id_or_tag;
    ts_t           ts;
  } ts_event_t;

  // PER-STREAM FILTERING AND POLICING (commit stage)
  // One request per frame that has a stream and no earlier drop. The answer
  // comes a fixed number of cycles later, in request order.
  typedef struct packed {
    stream_t  stream;
    port_t    src_port;
    len_t     length;       // stored length, FCS excluded
    class_t   tclass;
    logic     dei;
    ts_t      ts;           // ingress SFD time
  } psfp_req_t;

  typedef struct packed {
    drop_reason_e  drop;           // DROP_NONE, DROP_SDU, DROP_STREAM_GATE or DROP_METER
    logic          ipv_valid;      // stream gate sets the class
    class_t        ipv;
    logic          drop_eligible;  // yellow frame
  } psfp_res_t;

  // REGISTER BUS (core domain)
  // A request stays valid until ready. Each unit decodes its own region.
  typedef struct packed {
    logic          valid;
    logic          write;
    logic [15:0]   addr;          // byte address inside the unit's region
    logic [31:0]   wdata;
    logic [3:0]    wstrb;
  } reg_req_t;

  typedef struct packed {
    logic          ready;         // one cycle, ends the access
    logic          error;         // unmapped address or refused access
    logic [31:0]   rdata;
  } reg_rsp_t;

  // Region of the 20-bit AXI4-Lite address space, one per unit
  typedef enum logic [3:0] {
    REGION_GLOBAL = 4'd0,   // 0x00000: identity, status, interrupts, table interface
    REGION_TIME   = 4'd1,   // 0x01000
    REGION_TSFIFO = 4'd2,   // 0x02000
    REGION_FWD    = 4'd3,   // 0x03000
    REGION_BUF    = 4'd4,   // 0x04000
    REGION_EGR    = 4'd5,   // 0x05000
    REGION_STATS  = 4'd6,   // 0x06000
    REGION_GATE   = 4'd7,   // 0x07000: port gates, 0x100 per port
    REGION_FRER   = 4'd8,   // 0x08000
    REGION_PSFP   = 4'd9    // 0x09000
  } region_e;

  localparam int unsigned NUM_REGIONS = 10;

  localparam logic [19:0] PORT_REGION_BASE = 20'h10000;  // port p at base + p * 0x1000

  // TABLE COMMANDS
  typedef enum logic [2:0] {
    TBL_OP_WRITE  = 3'd0,   // write entry at index
    TBL_OP_READ   = 3'd1,   // read entry at index
    TBL_OP_INSERT = 3'd2,   // insert by key, hardware picks the place
    TBL_OP_DELETE = 3'd3,   // delete by key
    TBL_OP_LOOKUP = 3'd4    // find by key, return entry and index
  } tbl_op_e;

  // Table numbers 0x00-0x0f belong to the forwarding pipeline, 0x10-0x1f
  // to the store, 0x20-0x2f to the egress side and 0x30-0x3f to statistics.
  typedef enum logic [7:0] {
    TBL_FDB        = 8'h01,
    TBL_VLAN       = 8'h02,
    TBL_STREAM_ID  = 8'h03,
    TBL_STREAM_CFG = 8'h04,
    TBL_FRER_STREAM = 8'h10,  // per stream: generation, split, recovery ports
    TBL_FRER_SEQ    = 8'h11,  // per compound stream: sequence recovery
    TBL_FRER_IND    = 8'h12,  // per stream and ingress port: individual recovery
    TBL_PSFP_FILTER = 8'h18,
    TBL_PSFP_METER  = 8'h19,
    TBL_PSFP_GATE   = 8'h1a,  // stream gate lists
    TBL_GATE_LIST   = 8'h20   // port gate control lists
  } tbl_id_e;

  typedef enum logic [1:0] {
    TBL_UNIT_FWD   = 2'd0,
    TBL_UNIT_STORE = 2'd1,
    TBL_UNIT_EGR   = 2'd2,
    TBL_UNIT_STATS = 2'd3
  } tbl_unit_e;

  localparam int unsigned NUM_TBL_UNITS = 4;

  typedef enum logic [2:0] {
    TBL_OK        = 3'd0,
    TBL_FULL      = 3'd1,
    TBL_NOT_FOUND = 3'd2,
    TBL_EXISTS    = 3'd3,
    TBL_BAD_TABLE = 3'd4,
    TBL_BAD_INDEX = 3'd5
  } tbl_status_e;

  localparam int unsigned TBL_DATA_W = 256;

  typedef struct packed {
    logic                   valid;   // one-cycle command strobe
    tbl_id_e                table_id;
    tbl_op_e                op;
    logic [15:0]            index;
    logic [TBL_DATA_W-1:0]  data;
  } tbl_req_t;

  typedef struct packed {
    logic                   done;    // one-cycle completion strobe
    tbl_status_e            status;
    logic [15:0]            index;
    logic [TBL_DATA_W-1:0]  data;
  } tbl_rsp_t;

  // INTERRUPT SOURCES (bit of the global status register)
  typedef enum int unsigned {
    IRQ_TABLE_DONE    = 0,
    IRQ_TSFIFO        = 1,   // host timestamp FIFO not empty
    IRQ_TSFIFO_OVF    = 2,
    IRQ_CAPTURE0      = 3,
    IRQ_CAPTURE1      = 4,
    IRQ_PPS           = 5,
    IRQ_SNAPSHOT_DONE = 6,
    IRQ_LEARN_DROP    = 7,
    IRQ_CORE_READY    = 8,
    IRQ_PORT_ERROR    = 9,   // any MAC error counter advanced
    IRQ_GATE_CHANGE   = 10,  // a port gate configuration change took effect
    IRQ_FRER_LATENT   = 11,  // latent error detected
    IRQ_PSFP          = 12,  // stream blocked or stream gate closed by an error
    IRQ_MAC_MERGE     = 13   // verify status of a port changed
  } irq_e;

  localparam int unsigned NUM_IRQ = 16;

endpackage
