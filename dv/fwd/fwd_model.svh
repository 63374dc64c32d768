// Reference model of the forwarding tables and decision rules.

// The including module gives N_LINE_PORTS, N_STREAMS and N_STREAM_SETS.
import mtn_pkg::*;

localparam int unsigned M_PORTS = N_LINE_PORTS + 1;
localparam int unsigned M_FDB_SETS = 1024;
localparam int unsigned M_CAM = 32;
localparam bit [10:0] M_VALID_PORTS = 11'((1 << M_PORTS) - 1);
localparam bit [10:0] M_HOST_BIT = 11'(1 << N_LINE_PORTS);
localparam bit [10:0] M_LINE_PORTS = 11'((1 << N_LINE_PORTS) - 1);

typedef struct {
  bit        valid;
  bit        is_static;
  bit        hit;
  bit [10:0] mask;
  bit [59:0] key;
} m_fdb_t;

typedef struct {
  bit        valid;
  bit [59:0] key;
  bit [9:0]  handle;
} m_sid_t;

typedef struct {
  bit        valid;
  bit        source;
  bit [59:0] key;
  bit [9:0]  handle;
} m_cam_t;

typedef struct {
  bit [11:0] pvid;
  bit [2:0]  default_pcp;
  bit [1:0]  frame_types;
  bit        ingress_filter;
  bit        learn;
} m_port_t;

// Frame as offered to the pipeline
typedef struct {
  bit [7:0]      bytes[64];
  int            nbytes;
  int            port;
  bit            preempt;
  bit [11:0]     head;
  host_tx_meta_t host;
} m_frame_t;

// Model state
m_fdb_t m_fdb[M_FDB_SETS][4];
m_sid_t m_sid[2][N_STREAM_SETS][4];
m_cam_t m_cam[M_CAM];
bit [10:0] m_member[4096];
bit [10:0] m_untag[4096];
bit m_cfg_class_valid[N_STREAMS];
bit [2:0] m_cfg_class[N_STREAMS];
m_port_t m_port[M_PORTS];
bit [2:0] m_pcp_map[M_PORTS][8];
bit [15:0] m_s_tpid;
bit [15:0] m_trap;
bit [10:0] m_uc_flood;
bit [10:0] m_mc_flood;
bit [10:0] m_bc;

// Set hash: CRC-16, polynomial x^16 + x^12 + x^5 + 1, zero start, key bit 59 first
function automatic int m_hash(bit [59:0] key, int sets);
  bit [15:0] crc = 16'h0000;
  for (int i = 59; i >= 0; i--) begin
    bit msb = crc[15];
    crc = crc << 1;
    if (msb != key[i]) crc = crc ^ 16'h1021;
  end
  return int'(crc) % sets;
endfunction

function automatic bit [59:0] m_key(bit [11:0] vid, bit [47:0] mac);
  return {vid, mac};
endfunction

function automatic void m_reset();
  foreach (m_fdb[s, w]) m_fdb[s][w] = '{default: 0};
  foreach (m_sid[t, s, w]) m_sid[t][s][w] = '{default: 0};
  foreach (m_cam[e]) m_cam[e] = '{default: 0};
  foreach (m_member[v]) begin
    m_member[v] = (v == 1) ? M_VALID_PORTS : '0;
    m_untag[v]  = (v == 1) ? M_VALID_PORTS : '0;
  end
  foreach (m_cfg_class[h]) begin
    m_cfg_class_valid[h] = 0;
    m_cfg_class[h] = 0;
  end
  foreach (m_port[p]) begin
    m_port[p] = '{pvid: 1, default_pcp: 0, frame_types: 0, ingress_filter: 0, learn: 1};
    for (int i = 0; i < 8; i++) m_pcp_map[p][i] = 3'(i);
  end
  m_s_tpid = 16'h88A8;
  m_trap = '0;
  m_uc_flood = M_LINE_PORTS;
  m_mc_flood = M_LINE_PORTS;
  m_bc = M_LINE_PORTS;
endfunction

// FDB
function automatic int m_fdb_find(bit [59:0] key, output int set);
  set = m_hash(key, M_FDB_SETS);
  for (int w = 0; w < 4; w++) if (m_fdb[set][w].valid && m_fdb[set][w].key == key) return w;
  return -1;
endfunction

function automatic int m_fdb_free(int set);
  for (int w = 0; w < 4; w++) if (!m_fdb[set][w].valid) return w;
  return -1;
endfunction

function automatic int m_fdb_count();
  int n = 0;
  foreach (m_fdb[s, w]) n += m_fdb[s][w].valid;
  return n;
endfunction

// Returns the status and the index of an insert
function automatic tbl_status_e m_fdb_insert(bit [59:0] key, bit is_static, bit [10:0] mask,
                                             output int index);
  int set;
  int way = m_fdb_find(key, set);
  if (way < 0) way = m_fdb_free(set);
  if (way < 0) begin
    index = set;
    return TBL_FULL;
  end
  m_fdb[set][way] = '{
      valid: 1,
      is_static: is_static,
      hit: 1,
      mask: mask & M_VALID_PORTS,
      key: key
  };
  index = way * 1024 + set;
  return TBL_OK;
endfunction

function automatic tbl_status_e m_fdb_delete(bit [59:0] key);
  int set;
  int way = m_fdb_find(key, set);
  if (way < 0) return TBL_NOT_FOUND;
  m_fdb[set][way] = '{default: 0};
  return TBL_OK;
endfunction

// Learning: returns 1 when the set is full
function automatic bit m_learn(bit [47:0] mac, bit [11:0] vid, int port);
  int set;
  bit [59:0] key = m_key(vid, mac);
  int way = m_fdb_find(key, set);
  if (way >= 0) begin
    if (!m_fdb[set][way].is_static) begin
      m_fdb[set][way].hit  = 1;
      m_fdb[set][way].mask = 11'(1 << port);
    end
    return 0;
  end
  way = m_fdb_free(set);
  if (way < 0) return 1;
  m_fdb[set][way] = '{valid: 1, is_static: 0, hit: 1, mask: 11'(1 << port), key: key};
  return 0;
endfunction

function automatic void m_age_pass();
  foreach (m_fdb[s, w]) begin
    if (m_fdb[s][w].valid && !m_fdb[s][w].is_static) begin
      if (m_fdb[s][w].hit) m_fdb[s][w].hit = 0;
      else m_fdb[s][w] = '{default: 0};
    end
  end
endfunction

// STREAM IDENTIFICATION
function automatic int m_cam_count();
  int n = 0;
  foreach (m_cam[e]) n += m_cam[e].valid;
  return n;
endfunction

// Finds a key: way >= 0 in the set, or cam >= 0
function automatic void m_sid_find(bit source, bit [59:0] key, output int set, output int way,
                                   output int cam);
  set = m_hash(key, N_STREAM_SETS);
  way = -1;
  cam = -1;
  for (int w = 0; w < 4; w++) begin
    if (way < 0 && m_sid[source][set][w].valid && m_sid[source][set][w].key == key) way = w;
  end
  for (int e = 0; e < M_CAM; e++) begin
    if (cam < 0 && m_cam[e].valid && m_cam[e].source == source && m_cam[e].key == key) cam = e;
  end
endfunction

function automatic int m_sid_index(bit source, bit in_cam, int way_or_entry, int set);
  if (in_cam) return (int'(source) << 13) | (1 << 12) | way_or_entry;
  return (int'(source) << 13) | (way_or_entry << 10) | set;
endfunction

function automatic tbl_status_e m_sid_insert(bit source, bit [59:0] key, bit [9:0] handle,
                                             output int index);
  int set, way, cam;
  m_sid_find(source, key, set, way, cam);
  if (way >= 0) begin
    index = m_sid_index(source, 0, way, set);
    return TBL_EXISTS;
  end
  if (cam >= 0) begin
    index = m_sid_index(source, 1, cam, set);
    return TBL_EXISTS;
  end
  for (int w = 0; w < 4; w++) begin
    if (!m_sid[source][set][w].valid) begin
      m_sid[source][set][w] = '{valid: 1, key: key, handle: handle};
      index = m_sid_index(source, 0, w, set);
      return TBL_OK;
    end
  end
  for (int e = 0; e < M_CAM; e++) begin
    if (!m_cam[e].valid) begin
      m_cam[e] = '{valid: 1, source: source, key: key, handle: handle};
      index = m_sid_index(source, 1, e, set);
      return TBL_OK;
    end
  end
  index = m_sid_index(source, 0, 0, set);
  return TBL_FULL;
endfunction

function automatic tbl_status_e m_sid_delete(bit source, bit [59:0] key, output int index);
  int set, way, cam;
  m_sid_find(source, key, set, way, cam);
  if (way >= 0) begin
    m_sid[source][set][way] = '{default: 0};
    index = m_sid_index(source, 0, way, set);
    return TBL_OK;
  end
  if (cam >= 0) begin
    m_cam[cam].valid = 0;
    index = m_sid_index(source, 1, cam, set);
    return TBL_OK;
  end
  return TBL_NOT_FOUND;
endfunction

function automatic bit m_sid_lookup(bit source, bit [59:0] key, output bit [9:0] handle);
  int set, way, cam;
  m_sid_find(source, key, set, way, cam);
  if (way >= 0) handle = m_sid[source][set][way].handle;
  else if (cam >= 0) handle = m_cam[cam].handle;
  return (way >= 0) || (cam >= 0);
endfunction

// DECISION
function automatic bit [7:0] m_byte(m_frame_t f, int i);
  return (i < f.nbytes) ? f.bytes[i] : 8'h00;
endfunction

function automatic bit [15:0] m_half(m_frame_t f, int i);
  return {m_byte(f, i), m_byte(f, i + 1)};
endfunction

function automatic decision_t m_decide(m_frame_t f);
  decision_t d = '0;
  bit [47:0] dmac, smac;
  bit [15:0] t, tci;
  bit outer = 0, rtag = 0, ptp, lldp, link_local, malformed, is_tagged, host_frame, use_mask;
  bit [15:0] rseq = 0;
  int pos, payload;
  bit [11:0] vid;
  bit [2:0] pcp;
  bit fdb_hit = 0;
  bit [10:0] fdb_mask = 0, lookup, dest = 0;
  bit [9:0] handle;
  bit stream_valid;
  bit class_set = 0;
  m_port_t pc = m_port[f.port];

  for (int i = 0; i < 6; i++) begin
    dmac = {dmac[39:0], m_byte(f, i)};
    smac = {smac[39:0], m_byte(f, 6 + i)};
  end

  // Parse
  pos = 12;
  t   = m_half(f, 12);
  if (t == 16'h8100 || t == m_s_tpid) begin
    outer = 1;
    tci = m_half(f, 14);
    pos = 16;
    t = m_half(f, 16);
    if (t == 16'h8100) begin
      pos = 20;
      t   = m_half(f, 20);
    end
  end
  if (t == 16'hF1C1) begin
    rtag = 1;
    rseq = m_half(f, pos + 4);
    pos += 6;
    t = m_half(f, pos);
  end
  payload = pos + 2;
  ptp = (t == 16'h88F7);
  lldp = (t == 16'h88CC);
  link_local = (dmac[47:4] == 44'h0180C200000);
  malformed = f.nbytes < payload + (ptp ? 32 : 0);
  is_tagged = outer && tci[11:0] != 0;
  host_frame = (f.port == N_LINE_PORTS);
  use_mask = host_frame && f.host.use_mask;

  vid = is_tagged ? tci[11:0] : pc.pvid;
  pcp = outer ? tci[15:13] : pc.default_pcp;

  // Lookups
  begin
    int set;
    int way = m_fdb_find(m_key(vid, dmac), set);
    if (way >= 0) begin
      fdb_hit  = 1;
      fdb_mask = m_fdb[set][way].mask;
    end
  end
  stream_valid = m_sid_lookup(0, m_key(vid, dmac), handle);
  if (!stream_valid) stream_valid = m_sid_lookup(1, m_key(vid, smac), handle);

  d.head = f.head;
  d.port = port_t'(f.port);
  d.preempt = f.preempt;
  d.stream_valid = stream_valid;
  d.stream = stream_valid ? handle : '0;
  d.vid = vid;
  d.pcp = pcp;
  d.dei = outer ? tci[12] : 1'b0;
  d.vlan_tagged = is_tagged;
  d.priority_tagged = outer && tci[11:0] == 0;
  d.untag_mask = m_untag[vid];
  d.rtag_valid = rtag;
  d.rtag_seq = rseq;
  d.src_mac = smac;
  d.ptp_msg_type = ptp ? 4'(m_byte(f, payload)) : 4'd0;
  d.ptp_seq_id = ptp ? m_half(f, payload + 30) : 16'd0;
  d.ptp_event = !host_frame && ptp && !malformed && d.ptp_msg_type <= 3;
  d.ts_req = host_frame && f.host.ts_req;
  d.ts_tag = host_frame ? f.host.ts_tag : '0;
  d.drop = DROP_NONE;
  d.host_reason = HOST_REASON_FORWARD;

  // Rules in order
  if (use_mask) begin
    dest = f.host.mask & M_VALID_PORTS & ~M_HOST_BIT;
    d.untag_mask = outer ? '0 : M_VALID_PORTS;
    d.vlan_tagged = outer;
    d.priority_tagged = 1'b0;
  end else if (malformed) begin
    d.drop = DROP_FILTER;
  end else if (!host_frame && ptp) begin
    dest = M_HOST_BIT;
    d.host_reason = HOST_REASON_PTP;
  end else if (!host_frame && lldp) begin
    dest = M_HOST_BIT;
    d.host_reason = HOST_REASON_LLDP;
  end else if (!host_frame && link_local) begin
    if (m_trap[dmac[3:0]]) begin
      dest = M_HOST_BIT;
      d.host_reason = HOST_REASON_LINK_LOCAL;
    end else begin
      d.drop = DROP_FILTER;
    end
  end else if ((pc.frame_types == 1 && !is_tagged) || (pc.frame_types == 2 && is_tagged) ||
               (pc.ingress_filter && !m_member[vid][f.port])) begin
    d.drop = DROP_FILTER;
  end else begin
    if (dmac == '1) lookup = m_bc;
    else if (fdb_hit) lookup = fdb_mask;
    else if (dmac[40]) lookup = m_mc_flood;
    else lookup = m_uc_flood;
    dest = lookup & m_member[vid] & M_VALID_PORTS & ~11'(1 << f.port);
    d.learn = pc.learn && !smac[40] && smac != 0;
    if (dest[N_LINE_PORTS]) begin
      d.host_reason = (fdb_hit && dmac != '1) ? HOST_REASON_FORWARD : HOST_REASON_UNKNOWN;
    end
  end
  d.dest = dest;
  d.to_host = dest[N_LINE_PORTS];
  if (d.drop == DROP_NONE && dest == 0) d.drop = DROP_NO_DEST;

  // Class
  if (host_frame && f.host.class_valid) d.tclass = f.host.tclass;
  else if (stream_valid && m_cfg_class_valid[handle]) d.tclass = m_cfg_class[handle];
  else d.tclass = m_pcp_map[f.port][pcp];
  return d;
endfunction

// Header request of a frame
function automatic hdr_req_t m_header(m_frame_t f);
  hdr_req_t h = '0;
  h.head = f.head;
  h.port = port_t'(f.port);
  h.preempt = f.preempt;
  for (int i = 0; i < 64; i++) h.header[8*i+:8] = (i < f.nbytes) ? f.bytes[i] : 8'($urandom);
  h.header_bytes = 7'(f.nbytes);
  h.ts = '{epoch: 16'($urandom), sec: 16'($urandom), ns: 30'($urandom)};
  h.host = f.host;
  return h;
endfunction

// Shadow data of table entries
function automatic logic [255:0] m_key_data(bit [59:0] key);
  logic [255:0] data = '0;
  data[59:0] = key;
  return data;
endfunction
