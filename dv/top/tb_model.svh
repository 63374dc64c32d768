// REFERENCE MODEL

typedef logic [N_PORTS-1:0] mask_t;
typedef logic [59:0] mac_key_t;  // {vid, mac}

localparam logic [47:0] BROADCAST = 48'hFFFF_FFFF_FFFF;
localparam logic [47:0] GPTP_DST = 48'h0180_C200_000E;
localparam int NUM_REASONS = 11;

// Drop codes of the specification, ordering section
localparam int DROP_NONE = 0;
localparam int DROP_RX_ERROR = 1;
localparam int DROP_PORT_RESET = 2;
localparam int DROP_CONGESTION = 7;
localparam int DROP_NO_DEST = 8;
localparam int DROP_FILTER = 10;

// Host reasons of the receive metadata
localparam int HOST_FORWARD = 0;
localparam int HOST_PTP = 1;
localparam int HOST_LLDP = 2;
localparam int HOST_LINK_LOCAL = 3;
localparam int HOST_UNKNOWN = 4;

function automatic mac_key_t key_of(logic [11:0] vid, logic [47:0] mac);
  return {vid, mac};
endfunction

function automatic int popcount(mask_t mask);
  int n = 0;
  foreach (mask[i]) n += mask[i];
  return n;
endfunction

// Metadata the host puts ahead of a frame
class tb_host_meta;
  bit use_mask;
  mask_t mask;
  bit class_valid;
  int tclass;
  bit ts_req;
  logic [7:0] ts_tag;
endclass

// Header beat ahead of a frame from the host
function automatic bytes_t host_meta_bytes(tb_host_meta meta);
  bytes_t bytes;
  logic [63:0] beat = '0;
  beat[10:0] = meta.mask;
  beat[15] = meta.use_mask;
  beat[18:16] = 3'(meta.tclass);
  beat[19] = meta.class_valid;
  beat[31:24] = meta.ts_tag;
  beat[32] = meta.ts_req;
  for (int i = 0; i < 8; i++) bytes.push_back(beat[8*i+:8]);
  return bytes;
endfunction

// What the model expects of one ingress frame
class tb_decision;
  tb_frame frame;
  int in_port;
  int vid;
  int pcp;
  int tclass;
  int stream = -1;
  int drop = DROP_NONE;
  int host_reason = HOST_FORWARD;
  mask_t dest;
  int copy_count = 1;  // D of the statistics, fixed at the decision
  tb_frame copies[int];  // expected content per egress port
endclass

class tb_latency;
  longint min_ns = -1;
  longint max_ns;
  longint count;
  longint sum_ns;
  longint skipped;
  longint unknown;  // copies sent whose stamps were not both seen

  function void add(longint ns);
    if (min_ns < 0 || ns < min_ns) min_ns = ns;
    if (ns > max_ns) max_ns = ns;
    count++;
    sum_ns += ns;
  endfunction
endclass

class tb_switch_model;
  // CONFIGURATION, mirrored from what the tests program
  mask_t vlan_members[int];
  mask_t vlan_untagged[int];
  int pvid[N_PORTS];
  bit ingress_filter[N_PORTS];
  bit port_learning[N_PORTS];
  int default_pcp[N_PORTS];
  int frame_types[N_PORTS];  // 0 and 3 all, 1 tagged only, 2 untagged only
  int max_length[N_PORTS];  // MAX_LENGTH of each line port, bytes with FCS
  mask_t uc_flood_mask = {1'b0, {N_LINE{1'b1}}};
  mask_t mc_flood_mask = {1'b0, {N_LINE{1'b1}}};
  mask_t bc_mask = {1'b0, {N_LINE{1'b1}}};
  logic [15:0] link_local_trap = '0;
  longint aging_ps = 0;  // shortest time after which an idle entry is gone, 0: no aging
  int pcp_class[N_PORTS][8];
  int stream_by_dst[mac_key_t];
  int stream_by_src[mac_key_t];
  mask_t talker_mask[int];  // streams with generation enabled, by handle
  mask_t split_mask[int];

  // FDB, keyed by VID and address
  int fdb_port[mac_key_t];
  mask_t fdb_mask[mac_key_t];  // static multicast entries
  bit fdb_static[mac_key_t];
  longint fdb_seen_ps[mac_key_t];

  // COUNTERS
  longint port_rx[N_PORTS];
  longint port_tx[N_PORTS];
  longint port_drop[N_PORTS][NUM_REASONS];
  longint stream_rx[int];
  longint stream_fwd[int];
  longint stream_tx[int];
  longint stream_copies[int];  // copies planned at commit
  int stream_frames[int][int unsigned];  // per stream and frame id: the copy count D
  longint stream_drop[int][NUM_REASONS];
  tb_latency latency[int];
  int covered[string];  // cover points hit, by name
  tb_time_model ptp;  // set by tests that step the clock, for the step cover point

  function void hit(string name);
    covered[name] = covered.exists(name) ? covered[name] + 1 : 1;
  endfunction

  function void hit_count(string name, int count);
    if (count > 0) covered[name] = covered.exists(name) ? covered[name] + count : count;
  endfunction

  // State after reset: VLAN 1 holds every port, untagged
  function new();
    foreach (pvid[p]) pvid[p] = 1;
    foreach (max_length[p]) max_length[p] = 1522;
    foreach (port_learning[p]) port_learning[p] = 1'b1;
    foreach (pcp_class[p, c]) pcp_class[p][c] = c;
    set_vlan(1, '1, '1);
  endfunction

  function void set_vlan(int vid, mask_t members, mask_t untagged);
    vlan_members[vid]  = members;
    vlan_untagged[vid] = untagged;
  endfunction

  function void add_static(int vid, logic [47:0] mac, mask_t ports);
    mac_key_t key = key_of(vid, mac);
    fdb_static[key] = 1'b1;
    if (mac[40] || popcount(ports) != 1) fdb_mask[key] = ports;
    else foreach (ports[p]) if (ports[p]) fdb_port[key] = p;
  endfunction

  function void add_stream(int handle, logic [47:0] mac, int vid, bit by_source = 0);
    if (by_source) stream_by_src[key_of(vid, mac)] = handle;
    else stream_by_dst[key_of(vid, mac)] = handle;
  endfunction

  // Replication entry of a stream with generation enabled
  function void set_generation(int handle, mask_t talkers, mask_t split);
    talker_mask[handle] = talkers;
    split_mask[handle]  = split;
  endfunction

  // Copy count D of the statistics: 1 for a frame without a destination,
  // else the ports of the decision's mask, with the split of a generated
  // frame. Later drops, recovery and refusals leave it unchanged.
  function int copies_of(tb_decision d);
    mask_t ports = d.dest;
    if (d.drop != DROP_NONE || d.dest == '0) return 1;
    if (d.stream >= 0 && talker_mask.exists(d.stream) && talker_mask[d.stream][d.in_port])
      ports |= split_mask[d.stream];
    return popcount(ports);
  endfunction

  function void age(longint now_ps);
    mac_key_t stale[$];
    if (aging_ps == 0) return;
    foreach (fdb_seen_ps[key])
    if (!fdb_static.exists(key) && now_ps - fdb_seen_ps[key] > aging_ps) stale.push_back(key);
    foreach (stale[i]) begin
      fdb_port.delete(stale[i]);
      fdb_seen_ps.delete(stale[i]);
    end
  endfunction

  function bit fdb_has(int vid, logic [47:0] mac);
    return fdb_port.exists(key_of(vid, mac));
  endfunction

  // Egress content of a frame classified to vid, with the edit of its port
  function tb_frame edited(tb_decision d, int port);
    tb_frame copy = d.frame.clone();
    bit untag = vlan_untagged.exists(d.vid) && vlan_untagged[d.vid][port];
    copy.port = port;
    copy.fcs_error = 0;
    if (port == HOST_PORT) return copy;  // the host gets the frame as stored
    if (copy.vlan_tagged()) begin
      if (untag) begin
        copy.strip_tag();
        hit("edit strip");
      end else begin
        hit(copy.tag_vid() == 0 ? "edit priority tag rewrite" : "edit keep tag");
        copy.data[14] = {3'(d.pcp), copy.data[14][4], 4'(d.vid >> 8)};
        copy.data[15] = 8'(d.vid);
      end
    end else if (!untag) begin
      copy.insert_tag(3'(d.pcp), 12'(d.vid));
      hit("edit insert");
    end else hit("edit keep untagged");
    copy.pad();
    return copy;
  endfunction

  // Decision for a frame from a line port or a host frame without a port
  // mask, made when its last byte arrives
  function tb_decision decide(tb_frame frame, int in_port, longint now_ps);
    tb_decision d = new();
    logic [47:0] dst = frame.dst_mac();
    logic [47:0] src = frame.src_mac();
    logic [15:0] ethertype = frame.ethertype();
    bit line = in_port != HOST_PORT;
    bit vlan_tagged = frame.vlan_tagged() && frame.tag_vid() != 0;
    bit forwarded = 1'b0;
    mask_t members;
    mask_t lookup;
    d.frame   = frame;
    d.in_port = in_port;
    age(now_ps);

    // An XGMII error character ends the frame, and the MAC writes nothing
    // of a frame that ends before 65 bytes, so the core never sees it
    if (frame.rx_error && is_xgmii(in_port) && frame.wire_bytes().size() / 2 < 65) begin
      hit("receive error before 65 bytes");
      return d;
    end

    // Classification
    d.vid = vlan_tagged ? frame.tag_vid() : pvid[in_port];
    d.pcp = frame.vlan_tagged() ? frame.tag_pcp() : default_pcp[in_port];
    d.tclass = pcp_class[in_port][d.pcp];
    if (stream_by_dst.exists(key_of(d.vid, dst))) d.stream = stream_by_dst[key_of(d.vid, dst)];
    else if (stream_by_src.exists(key_of(d.vid, src))) d.stream = stream_by_src[key_of(d.vid, src)];
    members = vlan_members.exists(d.vid) ? vlan_members[d.vid] : '0;

    // Rules in order
    if (line && ethertype == 16'h88F7) d.host_reason = HOST_PTP;
    else if (line && ethertype == 16'h88CC) d.host_reason = HOST_LLDP;
    else if (line && dst[47:4] == 44'h0180_C200_000) begin
      if (link_local_trap[dst[3:0]]) d.host_reason = HOST_LINK_LOCAL;
      else d.drop = DROP_FILTER;
    end else if (frame_types[in_port] == 1 && !vlan_tagged) d.drop = DROP_FILTER;
    else if (frame_types[in_port] == 2 && vlan_tagged) d.drop = DROP_FILTER;
    else if (ingress_filter[in_port] && !members[in_port]) d.drop = DROP_FILTER;
    else forwarded = 1'b1;

    // Cover the rule and the size
    if (d.host_reason == HOST_PTP) hit("rule gPTP");
    else if (d.host_reason == HOST_LLDP) hit("rule LLDP");
    else if (d.host_reason == HOST_LINK_LOCAL) hit("rule link-local trap");
    else if (d.drop == DROP_FILTER) hit("rule filter");
    else if (dst == BROADCAST) hit("rule broadcast");
    else if (fdb_mask.exists(key_of(d.vid, dst)) || fdb_port.exists(key_of(d.vid, dst)))
      hit("rule FDB hit");
    else hit(dst[40] ? "rule unknown multicast" : "rule unknown unicast");
    if (frame.length() == 60) hit("size 60");
    else if (frame.length() >= 1514) hit("size 1514 and up");
    else hit("size 61 to 1513");
    hit(frame.vlan_tagged() ? "tagged" : "untagged");

    // Destination
    if (d.host_reason != HOST_FORWARD) d.dest = mask_t'(1) << HOST_PORT;
    else if (forwarded) begin
      if (dst == BROADCAST) lookup = bc_mask;
      else if (fdb_mask.exists(key_of(d.vid, dst))) lookup = fdb_mask[key_of(d.vid, dst)];
      else if (fdb_port.exists(key_of(d.vid, dst)))
        lookup = mask_t'(1) << fdb_port[key_of(d.vid, dst)];
      else lookup = dst[40] ? mc_flood_mask : uc_flood_mask;
      d.dest = lookup & members;
      d.dest[in_port] = 1'b0;
      if (d.dest == '0) d.drop = DROP_NO_DEST;
      else if (d.dest[HOST_PORT])
        d.host_reason = dst != BROADCAST && (fdb_mask.exists(
            key_of(d.vid, dst)
        ) || fdb_port.exists(
            key_of(d.vid, dst)
        )) ? HOST_FORWARD : HOST_UNKNOWN;
    end
    // MAC rx cuts a frame over its port's length limit and marks it bad
    if (line && frame.length() + 4 > max_length[in_port]) hit("oversize frame");
    if (frame.fcs_error || frame.rx_error || (line && frame.length() + 4 > max_length[in_port])) begin
      d.drop = DROP_RX_ERROR;
      forwarded = 1'b0;
    end
    if (d.drop != DROP_NONE) d.dest = '0;

    // Learning, from good frames that rule 8 decided
    if (forwarded && port_learning[in_port] && !src[40] && src != '0 &&
        d.drop inside {DROP_NONE, DROP_NO_DEST}) begin
      mac_key_t key = key_of(d.vid, src);
      if (!fdb_static.exists(key)) begin
        if (!fdb_port.exists(key)) hit("learn new station");
        else if (fdb_port[key] != in_port) hit("learn station move");
        fdb_port[key] = in_port;
        fdb_seen_ps[key] = now_ps;
      end
    end

    foreach (d.dest[p]) if (d.dest[p]) d.copies[p] = edited(d, p);
    count_ingress(d);
    return d;
  endfunction

  // Decision for a frame the host sends
  function tb_decision decide_host(tb_frame frame, tb_host_meta meta, longint now_ps);
    tb_decision d;
    if (!meta.use_mask) begin
      d = decide(frame, HOST_PORT, now_ps);
      if (meta.class_valid) d.tclass = meta.tclass;
      return d;
    end
    d = new();
    d.frame = frame;
    d.in_port = HOST_PORT;
    d.vid = frame.vlan_tagged() ? frame.tag_vid() : pvid[HOST_PORT];
    d.pcp = frame.tag_pcp();
    d.tclass = meta.class_valid ? meta.tclass : pcp_class[HOST_PORT][d.pcp];
    d.host_reason = HOST_FORWARD;
    d.dest = meta.mask;
    d.dest[HOST_PORT] = 1'b0;
    hit("rule host port mask");
    if (d.dest == '0) d.drop = DROP_NO_DEST;
    foreach (d.dest[p]) begin
      if (d.dest[p]) begin
        d.copies[p] = frame.clone();
        d.copies[p].port = p;
      end
    end
    count_ingress(d);
    return d;
  endfunction

  function void count_ingress(tb_decision d);
    d.copy_count = copies_of(d);
    if (d.drop == DROP_NONE && d.copy_count > popcount(d.dest)) hit("replication split");
    port_rx[d.in_port]++;
    if (d.stream >= 0) begin
      if (!stream_rx.exists(d.stream)) begin
        stream_rx[d.stream] = 0;
        stream_fwd[d.stream] = 0;
        stream_tx[d.stream] = 0;
        stream_copies[d.stream] = 0;
        for (int r = 0; r < NUM_REASONS; r++) stream_drop[d.stream][r] = 0;
        latency[d.stream] = new();
      end
      stream_rx[d.stream]++;
      stream_frames[d.stream][d.frame.id] = d.copy_count;
      if (d.drop == DROP_NONE) begin
        stream_fwd[d.stream]++;
        stream_copies[d.stream] += popcount(d.dest);
      end else stream_drop[d.stream][d.drop] += d.copy_count;
    end else if (d.drop != DROP_NONE) port_drop[d.in_port][d.drop]++;
    if (d.drop != DROP_NONE) hit($sformatf("drop reason %0d", d.drop));
  endfunction

  // A frame that the model kept and that a later step of commit dropped
  // whole (truncation, policing, replication) adds its whole copy count
  // to the reason
  function void drop_decided(tb_decision d, int reason);
    if (d.drop != DROP_NONE) return;
    if (d.stream >= 0) begin
      stream_fwd[d.stream]--;
      stream_copies[d.stream] -= popcount(d.dest);
      stream_drop[d.stream][reason] += d.copy_count;
    end else port_drop[d.in_port][reason] += d.copy_count;
    d.drop = reason;
    d.dest = '0;
    d.copies.delete();
    hit($sformatf("drop reason %0d", reason));
  endfunction

  // A copy seen on the wire, with the ingress and egress stamps the switch
  // took. The sample is computed from the 16 low bits of the seconds,
  // modulo 2^48, and only within one epoch. A copy whose tx record a tx
  // reset lost is sent with neither a sample nor a skip.
  function void count_sent(tb_decision d, int port, tb_stamp_t in_stamp, tb_stamp_t out_stamp);
    longint sample;
    port_tx[port]++;
    if (d.stream < 0) return;
    stream_tx[d.stream]++;
    if (out_stamp.lost) begin
      hit("sent copy whose tx record a tx reset lost");
      return;
    end
    if (!in_stamp.valid || !out_stamp.valid) begin
      latency[d.stream].unknown++;
      return;
    end
    if (in_stamp.epoch != out_stamp.epoch) begin
      latency[d.stream].skipped++;
      hit("latency skipped across a step");
      return;
    end
    sample = ((out_stamp.sec - in_stamp.sec) & 64'hFFFF) * 1_000_000_000 + out_stamp.ns -
        in_stamp.ns;
    sample &= (64'd1 << 48) - 1;
    latency[d.stream].add(sample);
    if (out_stamp.preempt) hit("latency sample of a preemptable copy");
    if (next_to_step(in_stamp, out_stamp)) hit("latency sample next to a step");
  endfunction

  // A sample taken within STEP_NEIGHBOUR_NS of master time after a step, or
  // ending that close before one. Times are compared modulo 2^16 seconds, as
  // the stamps carry them.
  localparam longint STEP_NEIGHBOUR_NS = 2_000;
  localparam longint STAMP_WRAP_NS = 64'd65536 * 1_000_000_000;

  function bit next_to_step(tb_stamp_t in_stamp, tb_stamp_t out_stamp);
    longint in_ns = (in_stamp.sec & 64'hFFFF) * 1_000_000_000 + in_stamp.ns;
    longint out_ns = (out_stamp.sec & 64'hFFFF) * 1_000_000_000 + out_stamp.ns;
    if (ptp == null) return 1'b0;
    for (int s = 1; s < ptp.segment_epoch.size(); s++) begin
      int epoch = ptp.segment_epoch[s];
      longint cycle = ptp.segment_cycle[s];
      longint after_ns;
      longint before_ns;
      if (epoch == ptp.segment_epoch[s-1]) continue;
      after_ns = (ptp.segment_base[s] >>> 32) % STAMP_WRAP_NS;
      before_ns = (ptp.fixed_in_epoch(cycle - 1, epoch - 1) >>> 32) % STAMP_WRAP_NS;
      if ((in_stamp.epoch & 16'hFFFF) == (epoch & 16'hFFFF) &&
          (in_ns - after_ns + STAMP_WRAP_NS) % STAMP_WRAP_NS < STEP_NEIGHBOUR_NS)
        return 1'b1;
      if ((out_stamp.epoch & 16'hFFFF) == ((epoch - 1) & 16'hFFFF) &&
          (before_ns - out_ns + STAMP_WRAP_NS) % STAMP_WRAP_NS < STEP_NEIGHBOUR_NS)
        return 1'b1;
    end
    return 1'b0;
  endfunction
endclass
