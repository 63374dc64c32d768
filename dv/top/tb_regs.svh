// REGISTER MAP
// Region bases and the register offsets that the top-level tests use.

localparam logic [19:0] GLOBAL_BASE = 20'h0_0000;
localparam logic [19:0] TIME_BASE = 20'h0_1000;
localparam logic [19:0] TSFIFO_BASE = 20'h0_2000;
localparam logic [19:0] FWD_BASE = 20'h0_3000;
localparam logic [19:0] STORE_BASE = 20'h0_4000;
localparam logic [19:0] EGRESS_BASE = 20'h0_5000;
localparam logic [19:0] STATS_BASE = 20'h0_6000;

function automatic logic [19:0] port_base(int port);
  return 20'h1_0000 + 20'(port) * 20'h1000;
endfunction

// Table numbers and commands
localparam int TABLE_FDB = 8'h01;
localparam int TABLE_VLAN = 8'h02;
localparam int TABLE_STREAM_ID = 8'h03;
localparam int TABLE_STREAM_CFG = 8'h04;
localparam int OP_WRITE = 0;
localparam int OP_READ = 1;
localparam int OP_INSERT = 2;
localparam int OP_DELETE = 3;
localparam int OP_LOOKUP = 4;
localparam int STATUS_OK = 0;
localparam int STATUS_FULL = 1;
localparam int STATUS_NOT_FOUND = 2;
localparam int STATUS_EXISTS = 3;

typedef logic [255:0] entry_t;

// Global region
localparam logic [11:0] REG_ID = 12'h000;
localparam logic [11:0] REG_VARIANT = 12'h008;
localparam logic [11:0] REG_CORE_STATUS = 12'h00C;  // bit 0: core ready
localparam logic [11:0] REG_SCRATCH = 12'h010;
localparam logic [11:0] REG_IRQ_STATUS = 12'h020;
localparam logic [11:0] REG_TBL_DATA = 12'h100;  // eight words, word i holds bits 32i+31:32i
localparam logic [11:0] REG_TBL_TABLE = 12'h120;
localparam logic [11:0] REG_TBL_INDEX = 12'h124;
localparam logic [11:0] REG_TBL_COMMAND = 12'h128;
localparam logic [11:0] REG_TBL_STATUS = 12'h12C;  // busy, done, status, index
localparam logic [11:0] REG_TBL_RESULT = 12'h140;
localparam logic [31:0] ID_VALUE = 32'h4D54_4E53;

// Entry layouts
function automatic entry_t fdb_entry(logic [47:0] mac, logic [11:0] vid, mask_t ports,
                                     bit is_static);
  entry_t entry = '0;
  entry[47:0] = mac;
  entry[59:48] = vid;
  entry[106:96] = ports;
  entry[126] = is_static;
  return entry;
endfunction

function automatic entry_t vlan_entry(mask_t members, mask_t untagged);
  entry_t entry = '0;
  entry[10:0]  = members;
  entry[26:16] = untagged;
  return entry;
endfunction

function automatic entry_t stream_entry(logic [47:0] mac, logic [11:0] vid, int handle,
                                        bit by_source);
  entry_t entry = '0;
  entry[47:0] = mac;
  entry[59:48] = vid;
  entry[64] = by_source;
  entry[105:96] = 10'(handle);
  return entry;
endfunction

// Stream table index: bit 12 marks a CAM entry
function automatic bit stream_index_in_cam(int index);
  return index[12];
endfunction

// Forwarding region
localparam logic [11:0] REG_FWD_LINK_LOCAL_TRAP = 12'h008;
localparam logic [11:0] REG_FWD_UC_FLOOD_MASK = 12'h010;
localparam logic [11:0] REG_FWD_MC_FLOOD_MASK = 12'h014;
localparam logic [11:0] REG_FWD_BC_MASK = 12'h018;
localparam logic [11:0] REG_FWD_AGE_TIME = 12'h020;  // units of 4,096 core cycles
localparam logic [11:0] REG_FWD_STREAM_CAM_ENTRIES = 12'h034;
localparam logic [11:0] REG_FWD_PORT_CFG = 12'h100;  // per port
localparam logic [31:0] PORT_CFG_RESET = 32'h0008_0001;

// Statistics region. Records are streams first, then one per port.
localparam int STATS_PORT_RECORD = 1024;
localparam logic [11:0] REG_STATS_COMMAND = 12'h004;
localparam logic [11:0] REG_STATS_STATUS = 12'h008;  // busy, done (W1C), init done
localparam logic [11:0] REG_STATS_SELECT = 12'h020;
localparam logic [11:0] REG_STATS_RX = 12'h100;  // each field: low word, high word 4 above
localparam logic [11:0] REG_STATS_FWD = 12'h108;
localparam logic [11:0] REG_STATS_TX = 12'h110;
localparam logic [11:0] REG_STATS_LAT_COUNT = 12'h118;
localparam logic [11:0] REG_STATS_LAT_SKIPPED = 12'h120;
localparam logic [11:0] REG_STATS_LAT_MIN = 12'h128;
localparam logic [11:0] REG_STATS_LAT_MAX = 12'h130;
localparam logic [11:0] REG_STATS_LAT_SUM = 12'h138;
localparam logic [11:0] REG_STATS_LAT_AVG = 12'h140;
localparam logic [11:0] REG_STATS_DROP = 12'h180;  // reason r at 0x180 + 8r

// One statistics record as read through the window
typedef struct {
  longint received;
  longint forwarded;
  longint transmitted;
  longint dropped[NUM_REASONS];
  longint lat_count;
  longint lat_skipped;
  longint lat_min;
  longint lat_max;
  longint lat_sum;
  longint lat_avg;
} stats_record_t;

// Metadata header ahead of a frame sent to the host
localparam int HOST_META_BYTES = 16;

typedef struct {
  int port;
  int reason;
  bit stream_valid;
  int stream;
  int length;
  logic [15:0] epoch;
  longint ns;  // seconds (low 16 bits) and nanoseconds, as nanoseconds
} host_rx_meta_t;

function automatic host_rx_meta_t parse_host_meta(const ref bytes_t meta);
  host_rx_meta_t parsed;
  logic [127:0] bits = '0;
  foreach (meta[i]) if (i < 16) bits[8*i+:8] = meta[i];
  parsed.port = int'(bits[3:0]);
  parsed.reason = int'(bits[7:4]);
  parsed.stream_valid = bits[8];
  parsed.stream = int'(bits[25:16]);
  parsed.length = int'(bits[45:32]);
  parsed.ns = longint'(bits[111:96]) * 1_000_000_000 + longint'(bits[93:64]);
  parsed.epoch = bits[127:112];
  return parsed;
endfunction

// Host timestamp FIFO region
localparam logic [11:0] REG_TSFIFO_STATUS = 12'h000;  // not empty, overflow, entries
localparam logic [11:0] REG_TSFIFO_POP = 12'h010;  // read pops the oldest entry
localparam logic [11:0] REG_TSFIFO_NS = 12'h014;
localparam logic [11:0] REG_TSFIFO_SEC = 12'h018;  // epoch, low 16 bits of the seconds


// Store region
localparam logic [11:0] REG_STORE_STATUS = 12'h000;
localparam logic [11:0] REG_STORE_CELL_POOL = 12'h014;
localparam logic [11:0] REG_STORE_ENTRY_POOL = 12'h01C;
localparam logic [11:0] REG_STORE_SCHED = 12'h024;
localparam logic [11:0] REG_STORE_CELL_RESERVE = 12'h040;  // per class
localparam logic [11:0] REG_STORE_ENTRY_RESERVE = 12'h080;  // per class

// Line port regions
localparam logic [11:0] REG_PORT_STATUS = 12'h01C;
localparam logic [11:0] REG_PORT_RX_FRAMES = 12'h100;
localparam logic [11:0] REG_PORT_RX_FCS_ERRORS = 12'h10C;
localparam logic [11:0] REG_PORT_RX_NOT_READY_DROPS = 12'h124;
localparam logic [11:0] REG_PORT_TX_FRAMES = 12'h180;
localparam logic [11:0] REG_PORT_MM_CONTROL = 12'h024;  // enable, verify off, ADD_FRAG_SIZE
localparam logic [11:0] REG_PORT_MM_STATUS = 12'h030;  // bits 2:0 verify, bit 3 active
localparam logic [11:0] REG_PORT_RX_MM_ASSEMBLY_ERRORS = 12'h12C;
localparam logic [11:0] REG_PORT_RX_MM_ASSEMBLY_OK = 12'h134;
localparam logic [11:0] REG_PORT_TX_MM_FRAGMENTS = 12'h194;
localparam logic [11:0] REG_PORT_TX_MM_HOLDS = 12'h198;
localparam int MM_VERIFY_DISABLED = 0;
localparam int MM_VERIFY_SUCCEEDED = 3;

// Egress region
localparam logic [11:0] REG_EGR_LANE_MAP = 12'h000;  // per port: bit c set for a preemptable class
localparam logic [11:0] REG_EGR_SENT = 12'h0C0;  // per port
localparam logic [11:0] REG_EGR_DROPPED = 12'h100;  // per port
localparam logic [11:0] REG_EGR_FREE_ENTRIES = 12'h144;

// Time unit region
localparam logic [11:0] REG_TIME_NS = 12'h000;
localparam logic [11:0] REG_TIME_STEP_NS = 12'h030;
localparam logic [11:0] REG_TIME_STEP_SEC_LO = 12'h034;
localparam logic [11:0] REG_TIME_STEP_SEC_HI = 12'h038;  // bit 31: negative
localparam logic [11:0] REG_TIME_COMMAND = 12'h040;  // 1 set, 2 step
localparam logic [11:0] REG_TIME_STATUS = 12'h044;  // bit 0: step pending
localparam longint TIME_STEP_LEAD_NS = 1000;
