// Types, register offsets and the set hash of the forwarding pipeline.

package mtn_fwd_pkg;

  import mtn_pkg::*;

  localparam int unsigned WAYS = 4;
  localparam int unsigned KEY_W = 60;  // {vid, mac}
  localparam int unsigned FDB_SETS = 1024;
  localparam int unsigned NUM_VIDS = 4096;
  localparam int unsigned CAM_ENTRIES = 32;
  localparam int unsigned CAM_W = $clog2(CAM_ENTRIES);

  typedef logic [KEY_W-1:0] key_t;

  function automatic key_t key_of(vid_t vid, mac_t mac);
    return {vid, mac};
  endfunction

  // CRC-16 with polynomial 0x1021, initial value zero, fed with key bit 59
  // first. A table of 2^n sets uses the low n bits.
  function automatic logic [15:0] set_hash(key_t key);
    logic [15:0] crc;
    logic feedback;
    crc = '0;
    for (int i = KEY_W - 1; i >= 0; i--) begin
      feedback = crc[15] ^ key[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ 16'h1021;
    end
    return crc;
  endfunction

  // PARSER OUTPUT
  typedef struct packed {
    mac_t        dst_mac;
    mac_t        src_mac;
    logic        outer_tagged;
    logic [2:0]  outer_pcp;
    logic        outer_dei;
    vid_t        outer_vid;
    logic        inner_tagged;
    logic        rtag_valid;
    logic [15:0] rtag_seq;
    logic [15:0] ethertype;
    logic        ptp;
    logic [3:0]  ptp_msg_type;
    logic [15:0] ptp_seq_id;
    logic        lldp;
    logic        link_local;
    logic [3:0]  link_local_index;
    logic        malformed;
  } parsed_t;

  // Frame state carried down the pipeline
  typedef struct packed {
    cell_t         head;
    port_t         port;
    logic          preempt;
    logic          host_frame;
    host_tx_meta_t host;
    parsed_t       parsed;
    vid_t          vid;         // classified VID
    logic [2:0]    pcp;         // outer tag PCP or the port default
    logic          dei;
  } frame_info_t;

  // Per-port configuration
  typedef enum logic [1:0] {
    FRAMES_ALL           = 2'd0,
    FRAMES_TAGGED_ONLY   = 2'd1,
    FRAMES_UNTAGGED_ONLY = 2'd2,  // untagged and priority-tagged
    FRAMES_RESERVED      = 2'd3   // treated as FRAMES_ALL
  } frame_types_e;

  typedef struct packed {
    logic         learn;
    logic         ingress_filter;
    frame_types_e frame_types;
    logic [2:0]   default_pcp;
    vid_t         pvid;
  } port_cfg_t;

  typedef logic [NUM_CLASSES-1:0][CLASS_W-1:0] pcp_map_t;

  // VLAN table entry
  typedef struct packed {
    port_mask_t untag;
    port_mask_t member;
  } vlan_entry_t;

  // Per-stream configuration entry
  typedef struct packed {
    logic   class_valid;
    class_t tclass;
  } stream_cfg_t;

  // FDB payload, stored after the key
  typedef struct packed {
    logic       is_static;
    logic       hit;
    port_mask_t mask;
  } fdb_payload_t;

  // Table command handed to one owner
  typedef struct packed {
    tbl_op_e               op;
    logic [15:0]           index;
    logic [TBL_DATA_W-1:0] data;
  } fwd_cmd_t;

  // REGISTERS (byte offsets in the region)
  localparam logic [11:0] REG_STATUS = 12'h000;
  localparam logic [11:0] REG_S_TPID = 12'h004;
  localparam logic [11:0] REG_LINK_LOCAL_TRAP = 12'h008;
  localparam logic [11:0] REG_UC_FLOOD_MASK = 12'h010;
  localparam logic [11:0] REG_MC_FLOOD_MASK = 12'h014;
  localparam logic [11:0] REG_BC_MASK = 12'h018;
  localparam logic [11:0] REG_AGE_TIME = 12'h020;
  localparam logic [11:0] REG_AGE_PASSES = 12'h024;
  localparam logic [11:0] REG_LEARN_QUEUE_DROPS = 12'h028;
  localparam logic [11:0] REG_LEARN_FULL_DROPS = 12'h02C;
  localparam logic [11:0] REG_FDB_ENTRIES = 12'h030;
  localparam logic [11:0] REG_STREAM_CAM_ENTRIES = 12'h034;
  localparam logic [11:0] REG_PORT_CFG = 12'h100;  // + 4 * port
  localparam logic [11:0] REG_PCP_MAP = 12'h200;  // + 4 * port

  localparam logic [15:0] DEFAULT_S_TPID = 16'h88A8;
  localparam logic [31:0] DEFAULT_AGE_TIME = 32'd26_367_188;  // 300 s of 4,096-cycle units
  localparam int unsigned AGE_UNIT_W = 12;  // age time unit is 2^12 core cycles

  localparam pcp_map_t IDENTITY_PCP_MAP = {3'd7, 3'd6, 3'd5, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0};

  // ETHERNET CONSTANTS
  localparam logic [15:0] TPID_C = 16'h8100;
  localparam logic [15:0] TPID_RTAG = 16'hF1C1;
  localparam logic [15:0] ETYPE_PTP = 16'h88F7;
  localparam logic [15:0] ETYPE_LLDP = 16'h88CC;
  localparam logic [43:0] LINK_LOCAL_PREFIX = 44'h0180C20000_0;  // 01-80-C2-00-00-0x

endpackage
