// Types private to the port MAC.

package mtn_mac_pkg;

  // Quasi-static settings sent from the port registers to the line domains
  typedef struct packed {
    logic [mtn_pkg::LEN_W-1:0] max_length;    // with FCS
    logic                      pause_enable;
  } rx_config_t;

  typedef struct packed {
    logic        pause_enable;
    logic [15:0] xoff_quanta;
    logic [47:0] source_mac;    // [47:40] is the first byte on the wire
  } tx_config_t;

  // RX EVENTS (one bit each, counted in the core domain)
  typedef enum int unsigned {
    RX_EV_GOOD      = 0,
    RX_EV_FCS       = 1,
    RX_EV_SYMBOL    = 2,
    RX_EV_RUNT      = 3,
    RX_EV_OVERSIZE  = 4,
    RX_EV_ALIGN     = 5,
    RX_EV_PAUSE     = 6,
    RX_EV_NOT_READY = 7,
    RX_EV_OVERFLOW  = 8
  } rx_event_e;

  localparam int unsigned RX_EVENTS = 9;

  // TX EVENTS
  typedef enum int unsigned {
    TX_EV_GOOD     = 0,
    TX_EV_PAUSE    = 1,
    TX_EV_UNDERRUN = 2
  } tx_event_e;

  localparam int unsigned TX_EVENTS = 3;

  // Edited frame word between the tag editor and the transmit framer
  typedef struct packed {
    logic         sof;
    logic         eof;
    logic [3:0]   last_bytes;  // valid bytes minus one, at eof
    logic [127:0] data;
    logic         preempt;     // lane of the copy
    logic         internal;    // PAUSE frame made by the MAC, no tx record
  } tx_word_t;

  // One frame finished on the transmit pins
  typedef struct packed {
    logic                      sent;       // 0: cut by an underrun
    logic                      flushed;    // started before a core-side flush, no record
    logic                      preempt;
    logic                      internal;
    logic [mtn_pkg::LEN_W-1:0] octets;     // with padding and FCS
    mtn_pkg::ts_t              egress_ts;
  } tx_done_t;

  localparam logic [47:0] PAUSE_ADDRESS = 48'h0180_C200_0001;
  localparam logic [15:0] MAC_CONTROL_TYPE = 16'h8808;
  localparam logic [15:0] PAUSE_OPCODE = 16'h0001;

  // Byte 0 of a field is the first on the wire and sits in bits [7:0]
  function automatic logic [47:0] wire_order48(logic [47:0] value);
    return {value[7:0], value[15:8], value[23:16], value[31:24], value[39:32], value[47:40]};
  endfunction

  function automatic logic [15:0] wire_order16(logic [15:0] value);
    return {value[7:0], value[15:8]};
  endfunction

  localparam int unsigned MIN_WIRE_BYTES = 64;  // with FCS
  localparam int unsigned PREAMBLE_BYTES = 7;
  localparam int unsigned MIN_GAP_BYTES = 12;

endpackage
