// Types private to the port MAC.

package mtn_mac_pkg;

  // Quasi-static settings sent from the port registers to the line domains
  typedef struct packed {
    logic [mtn_pkg::LEN_W-1:0] max_length;    // with FCS
    logic                      pause_enable;
  } rx_config_t;

  // MAC merge settings of a port (802.3br), used by both line domains
  typedef struct packed {
    logic       preempt_enable;  // pEnable
    logic       verify_disable;  // disableVerify
    logic [1:0] add_frag_size;   // minimum fragment of 64 x (1 + n) bytes
    logic [7:0] verify_time;     // verifyTime, milliseconds, 1 to 128
    logic [3:0] verify_limit;    // verify attempts before failing
  } mm_config_t;

  typedef struct packed {
    logic        pause_enable;
    logic [15:0] xoff_quanta;
    logic [47:0] source_mac;    // [47:40] is the first byte on the wire
    mm_config_t  merge;
  } tx_config_t;

  typedef enum logic [2:0] {
    VERIFY_DISABLED  = 3'd0,
    VERIFY_INITIAL   = 3'd1,
    VERIFY_VERIFYING = 3'd2,
    VERIFY_SUCCEEDED = 3'd3,
    VERIFY_FAILED    = 3'd4
  } verify_status_e;

  // MAC merge status, tx domain to core
  typedef struct packed {
    verify_status_e verify;
    logic           active;  // preemptable frames are fragmented
  } mm_status_t;

  // Verify and respond mPackets seen by rx, for the tx verify machine
  typedef struct packed {
    logic verify;   // SMD-V received, answer with SMD-R
    logic respond;  // SMD-R received
  } mm_rx_verify_t;

  // MAC MERGE DELIMITERS
  // SMD and frag count codes of IEEE 802.3 Table 99-1. Index n of SMD_START
  // and SMD_CONTINUE is the frame number, index n of FRAG_COUNT the count.
  localparam logic [7:0] SMD_EXPRESS = 8'hD5;
  localparam logic [7:0] SMD_VERIFY = 8'h07;
  localparam logic [7:0] SMD_RESPOND = 8'h19;
  localparam logic [3:0][7:0] SMD_START = {8'hB3, 8'h7F, 8'h4C, 8'hE6};
  localparam logic [3:0][7:0] SMD_CONTINUE = {8'h2A, 8'h9E, 8'h52, 8'h61};
  localparam logic [3:0][7:0] FRAG_COUNT = {8'hB3, 8'h7F, 8'h4C, 8'hE6};

  // CRC register left by a good mCRC, in the reflected form of mtn_crc32_d8.
  // The mCRC is the FCS of the bytes so far with its first two octets on the
  // wire complemented.
  localparam logic [31:0] MCRC_MASK = 32'h0000_FFFF;  // FCS as a little-endian word
  localparam logic [31:0] FCS_RESIDUE = 32'hDEBB_20E3;
  localparam logic [31:0] MCRC_RESIDUE = 32'hBE26_12FF;

  typedef enum logic [2:0] {
    MPACKET_EXPRESS  = 3'd0,
    MPACKET_START    = 3'd1,
    MPACKET_CONTINUE = 3'd2,
    MPACKET_VERIFY   = 3'd3,
    MPACKET_RESPOND  = 3'd4,
    MPACKET_UNKNOWN  = 3'd7
  } mpacket_e;

  // Delimiter of a received packet, valid with the decoder's start
  typedef struct packed {
    mpacket_e   kind;
    logic [1:0] frame;        // n of SMD-Sn or SMD-Cn
    logic       count_valid;  // continuation: frag count octet is a known code
    logic [1:0] count;        // continuation: frag count modulo 4
  } smd_t;

  function automatic smd_t smd_decode(logic [7:0] delimiter);
    smd_t smd;
    smd = '{kind: MPACKET_UNKNOWN, frame: 2'd0, count_valid: 1'b0, count: 2'd0};
    if (delimiter == SMD_EXPRESS) smd.kind = MPACKET_EXPRESS;
    if (delimiter == SMD_VERIFY) smd.kind = MPACKET_VERIFY;
    if (delimiter == SMD_RESPOND) smd.kind = MPACKET_RESPOND;
    for (int n = 0; n < 4; n++) begin
      if (delimiter == SMD_START[n]) begin
        smd.kind  = MPACKET_START;
        smd.frame = 2'(n);
      end
      if (delimiter == SMD_CONTINUE[n]) begin
        smd.kind  = MPACKET_CONTINUE;
        smd.frame = 2'(n);
      end
    end
    return smd;
  endfunction

  function automatic smd_t frag_decode(smd_t smd, logic [7:0] octet);
    smd_t result;
    result = smd;
    for (int n = 0; n < 4; n++) begin
      if (octet == FRAG_COUNT[n]) begin
        result.count_valid = 1'b1;
        result.count       = 2'(n);
      end
    end
    return result;
  endfunction

  // RX EVENTS (one bit each, counted in the core domain)
  typedef enum int unsigned {
    RX_EV_GOOD           = 0,
    RX_EV_FCS            = 1,
    RX_EV_SYMBOL         = 2,
    RX_EV_RUNT           = 3,
    RX_EV_OVERSIZE       = 4,
    RX_EV_ALIGN          = 5,
    RX_EV_PAUSE          = 6,
    RX_EV_NOT_READY      = 7,
    RX_EV_OVERFLOW       = 8,
    RX_EV_ASSEMBLY_ERROR = 9,   // aMACMergeFrameAssErrorCount
    RX_EV_SMD_ERROR      = 10,  // aMACMergeFrameSmdErrorCount
    RX_EV_ASSEMBLY_OK    = 11,  // aMACMergeFrameAssOkCount
    RX_EV_FRAGMENT       = 12   // aMACMergeFragCountRx
  } rx_event_e;

  localparam int unsigned RX_EVENTS = 13;

  // TX EVENTS
  typedef enum int unsigned {
    TX_EV_GOOD     = 0,
    TX_EV_PAUSE    = 1,
    TX_EV_UNDERRUN = 2,
    TX_EV_FRAGMENT = 3,  // aMACMergeFragCountTx
    TX_EV_HOLD     = 4,  // aMACMergeHoldCount
    TX_EV_LATE     = 5   // copy not sent, its latest start had passed
  } tx_event_e;

  localparam int unsigned TX_EVENTS = 6;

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
    mtn_pkg::frag_end_t        frag_end;
  } tx_done_t;

  function automatic mtn_pkg::frag_end_t frag_end_of(mtn_pkg::ptp_time_t t);
    mtn_pkg::ts_t stamp;
    stamp = mtn_pkg::ts_of(t);
    return '{valid: 1'b1, epoch: stamp.epoch, sec: stamp.sec[1:0], ns: stamp.ns};
  endfunction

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

  // RX LANE CROSSING
  // Lane word without its side field, as it crosses the rx clock boundary
  typedef struct packed {
    logic                       sof;
    logic                       eof;
    logic [3:0]                 last_bytes;
    logic [mtn_pkg::WORD_W-1:0] data;
  } rx_cross_word_t;

  localparam int unsigned RX_SIDE_W = 64;  // side field of a lane word
  localparam int unsigned EOF_COUNT_W = mtn_pkg::RX_LOST_W - 1;  // frames ended per rx lane

  // Entry of the core-side RAM: a word, or the side field of the word after it
  typedef struct packed {
    logic           side;  // data[RX_SIDE_W-1:0] holds a side field
    rx_cross_word_t word;
  } rx_ram_entry_t;

endpackage
