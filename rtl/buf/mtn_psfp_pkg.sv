// Sizes, entries and codes of per-stream filtering and policing.

package mtn_psfp_pkg;

  import mtn_pkg::*;

  localparam int unsigned PSFP_LATENCY = 4;  // cycles from request to result

  // METERS
  // Tokens are bytes with TOKEN_FRAC_W fraction bits, and rates are tokens
  // per core cycle in the same unit.
  localparam int unsigned TOKEN_FRAC_W = 20;
  localparam int unsigned BURST_W = 20;  // bucket size in bytes
  localparam int unsigned TOKEN_W = BURST_W + TOKEN_FRAC_W;
  localparam int unsigned RATE_W = 24;  // up to 16 bytes per cycle
  localparam int unsigned ELAPSED_W = 32;  // meter clock, core cycles

  typedef logic [TOKEN_W-1:0] token_t;
  typedef logic [RATE_W-1:0] rate_t;
  typedef logic [BURST_W-1:0] burst_t;

  typedef struct packed {
    rate_t  cir;
    rate_t  eir;
    burst_t cbs;
    burst_t ebs;
    logic   coupled;
    logic   color_aware;
    logic   drop_yellow;
    logic   mark_red_enable;
  } meter_cfg_t;

  typedef struct packed {
    logic   mark_red;   // MarkAllFramesRed
    token_t committed;
    token_t excess;
  } meter_state_t;

  typedef enum logic [1:0] {
    COLOR_GREEN  = 2'd0,
    COLOR_YELLOW = 2'd1,
    COLOR_RED    = 2'd2
  } color_e;

  // STREAM FILTERS
  localparam int unsigned SDU_W = 16;
  localparam int unsigned GATE_ID_W = 8;
  localparam int unsigned METER_ID_W = 8;
  localparam int unsigned MAC_ADDR_BYTES = 12;  // destination and source, outside the SDU

  typedef struct packed {
    logic [SDU_W-1:0]      max_sdu;       // 0: no limit
    logic                  block_enable;
    logic [GATE_ID_W-1:0]  gate;
    logic                  meter_enable;
    logic [METER_ID_W-1:0] meter;
  } filter_cfg_t;

  typedef struct packed {
    logic [31:0] matching;
    logic [31:0] passing;
    logic [31:0] sdu_fail;
    logic [31:0] gate_fail;
    logic [31:0] red;
  } filter_counts_t;

  // STREAM GATES
  localparam int unsigned GATE_ENTRIES = 8;
  localparam int unsigned ENTRY_W = $clog2(GATE_ENTRIES);
  localparam int unsigned OCTETS_W = 24;  // interval octet maximum, 0: no limit
  localparam int unsigned INTERVAL_W = 30;  // ns

  typedef struct packed {
    logic                  open;
    logic                  ipv_valid;
    class_t                ipv;
    logic [OCTETS_W-1:0]   octet_max;
    logic [INTERVAL_W-1:0] interval;
  } gate_entry_t;

  // Same layout as the gate list engine's time
  typedef struct packed {
    logic [SEC_W-1:0] sec;
    logic [NS_W-1:0]  ns;
  } psfp_time_t;

  // SHARED GATE ENGINE
  localparam int unsigned GATE_LENGTH_W = $clog2(GATE_ENTRIES + 1);
  localparam int unsigned GATE_BANKS = 2;  // oper banks per gate
  localparam int unsigned GATE_MIN_NS = 128;  // shortest entry of a list
  localparam int unsigned GATE_SKIP_NS = 128;  // old entries cut shorter than this are skipped
  localparam int unsigned GATE_JUDGE_NS = 23_000;  // shortest interval for judging at the SFD
  localparam int unsigned GATE_REFILL_CYCLES = 7;  // from a change to its refilled entry
  localparam int unsigned GATE_RESERVE_CYCLES = 8;  // one engine cycle in these is not a refill's
  localparam int unsigned GATE_ACCEPT_CYCLES = 300;
  localparam int unsigned LAST_CHANGE_SEC_W = 3;  // seconds bits kept of the last change

  // What a gate shows: state, IPV and octet limit
  typedef struct packed {
    logic                open;
    logic                ipv_valid;
    class_t              ipv;
    logic [OCTETS_W-1:0] octet_max;
  } gate_state_t;

  typedef struct packed {
    gate_state_t state;
    logic [31:0] interval;
  } gate_admin_entry_t;

  // Offsets saturate at all ones, which no cycle time reaches.
  typedef struct packed {
    gate_state_t state;
    logic [31:0] interval;
    logic [31:0] offset;
  } gate_oper_entry_t;

  typedef gate_admin_entry_t [GATE_ENTRIES-1:0] gate_admin_row_t;
  typedef gate_oper_entry_t [GATE_ENTRIES-1:0] gate_oper_row_t;

  // One list of a gate, in the slot of its oper bank
  typedef struct packed {
    psfp_time_t               origin;
    logic [31:0]              cycle;
    logic [31:0]              extension;
    logic [GATE_LENGTH_W-1:0] length;
    logic [31:0]              factor;     // 10^9 mod cycle
  } gate_slot_t;

  // The accepted change that has not taken effect
  typedef struct packed {
    psfp_time_t  change;
    psfp_time_t  change_early;  // change less GATE_SKIP_NS
    psfp_time_t  change_far;    // change less GATE_JUDGE_NS
    psfp_time_t  accept;
    gate_state_t first;         // entry 0 of the new list
  } gate_pending_t;

  // The prefetched entry, or the current one once it has been taken
  typedef struct packed {
    psfp_time_t         start;         // start of its cycle
    logic [ENTRY_W-1:0] index;
    logic               after_accept;  // its cycle counts as starting after the acceptance
    logic               first_new;     // entry 0 of the pending list, at the change time
  } gate_position_t;

  // Position found for a time step
  typedef struct packed {
    psfp_time_t         start;
    logic [ENTRY_W-1:0] index;
    logic               first_new;  // the pending list takes effect at the step
  } gate_place_t;

  // Span from the origin of the list placed at a step to the step point
  typedef struct packed {
    logic        needed;       // a list runs or takes effect at the step
    logic        first_new;    // the pending list takes effect at the step
    logic        old_pending;  // the old list runs with a change pending
    logic        bank;         // oper bank of the list placed
    logic        behind;       // the step point lies before the origin
    psfp_time_t  span;
    logic [31:0] cycle;
    logic [31:0] factor;
  } gate_step_span_t;

  // Time of a change as kept for the frames: low seconds and nanoseconds
  typedef struct packed {
    logic [LAST_CHANGE_SEC_W-1:0] sec;
    logic [NS_W-1:0]              ns;
  } gate_instant_t;

  // Kind of an engine operation, in priority order
  typedef enum logic [2:0] {
    ENGINE_REFILL,
    ENGINE_STEP_LOAD,
    ENGINE_PLACE,
    ENGINE_ACCEPT,
    ENGINE_TABLE
  } engine_op_e;

  // REGISTER MAP
  localparam logic [11:0] REG_STATUS = 12'h000;
  localparam logic [11:0] REG_GEOMETRY = 12'h004;
  localparam logic [11:0] REG_EVENTS = 12'h008;
  localparam logic [11:0] REG_METERS = 12'h00C;
  localparam logic [11:0] REG_GATE_BASE = 12'h100;  // 0x40 per stream gate

  localparam logic [5:0] GATE_CONTROL = 6'h00;
  localparam logic [5:0] GATE_CYCLE = 6'h04;
  localparam logic [5:0] GATE_EXTENSION = 6'h08;
  localparam logic [5:0] GATE_BASE_NS = 6'h0C;
  localparam logic [5:0] GATE_BASE_SEC_LO = 6'h10;
  localparam logic [5:0] GATE_BASE_SEC_HI = 6'h14;
  localparam logic [5:0] GATE_COMMAND = 6'h18;
  localparam logic [5:0] GATE_STATUS = 6'h1C;
  localparam logic [5:0] GATE_CHANGE_NS = 6'h20;
  localparam logic [5:0] GATE_CHANGE_SEC_LO = 6'h24;
  localparam logic [5:0] GATE_CHANGE_SEC_HI = 6'h28;

endpackage
