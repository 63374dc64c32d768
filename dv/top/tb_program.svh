// PROGRAMMING AND CHECKS, included in the harness

int check_errors;

function automatic void fail(string text);
  check_errors++;
  $error("%s", text);
endfunction

task automatic reg_write(logic [19:0] addr, logic [31:0] data);
  u_axil.write(addr, data);
endtask

task automatic reg_read(logic [19:0] addr, output logic [31:0] data);
  u_axil.read(addr, data);
endtask

longint not_ready_seen_ps;  // last poll that found the core not ready
longint ready_seen_ps;  // first poll that found it ready

task automatic wait_ready(int limit_cycles = 200_000);
  logic [31:0] status;
  for (int i = 0; i < limit_cycles; i += 16) begin
    reg_read(GLOBAL_BASE + REG_CORE_STATUS, status);
    if (status[0]) begin
      ready_seen_ps = longint'($realtime * 1000.0);
      return;
    end
    not_ready_seen_ps = longint'($realtime * 1000.0);
    wait_cycles(16);
  end
  fail("core never reported ready");
endtask

// Fills the shadow entry, issues one command and waits for its end
task automatic table_command(int table_id, int op, int index, entry_t data, output int status,
                             output int result_index, output entry_t result);
  logic [31:0] word;
  do reg_read(GLOBAL_BASE + REG_TBL_STATUS, word); while (word[0]);
  for (int w = 0; w < 8; w++) reg_write(GLOBAL_BASE + REG_TBL_DATA + 12'(4 * w), data[32*w+:32]);
  reg_write(GLOBAL_BASE + REG_TBL_TABLE, 32'(table_id));
  reg_write(GLOBAL_BASE + REG_TBL_INDEX, 32'(index));
  reg_write(GLOBAL_BASE + REG_TBL_COMMAND, 32'(op));
  do reg_read(GLOBAL_BASE + REG_TBL_STATUS, word); while (word[0] || !word[1]);
  status = int'(word[6:4]);
  result_index = int'(word[31:16]);
  for (int w = 0; w < 8; w++) begin
    reg_read(GLOBAL_BASE + REG_TBL_RESULT + 12'(4 * w), word);
    result[32*w+:32] = word;
  end
endtask

task automatic table_expect_ok(int table_id, int op, int index, entry_t data,
                               output int result_index);
  int status;
  entry_t result;
  table_command(table_id, op, index, data, status, result_index, result);
  if (status != STATUS_OK)
    fail($sformatf("table %0d op %0d index %0d: status %0d", table_id, op, index, status));
endtask

task automatic vlan_set(int vid, mask_t members, mask_t untagged);
  int index;
  model.set_vlan(vid, members, untagged);
  table_expect_ok(TABLE_VLAN, OP_WRITE, vid, vlan_entry(members, untagged), index);
endtask

task automatic fdb_static(int vid, logic [47:0] mac, mask_t ports);
  int index;
  model.add_static(vid, mac, ports);
  table_expect_ok(TABLE_FDB, OP_INSERT, 0, fdb_entry(mac, 12'(vid), ports, 1'b1), index);
endtask

task automatic stream_add(int handle, logic [47:0] mac, int vid, bit by_source,
                          output int status);
  int index;
  entry_t result;
  table_command(TABLE_STREAM_ID, OP_INSERT, 0, stream_entry(mac, 12'(vid), handle, by_source),
                status, index, result);
  if (status == STATUS_OK) model.add_stream(handle, mac, vid, by_source);
endtask

// Reserves for class 7 as a scheduled class, within the budgets of the
// admission rules
task automatic reserve_class7(int cells, int entries);
  reg_write(STORE_BASE + REG_STORE_CELL_POOL, 32'(4096 - 21 - 2 - 11 * cells));
  reg_write(STORE_BASE + REG_STORE_ENTRY_POOL, 32'(4096 - 11 * entries));
  reg_write(STORE_BASE + REG_STORE_CELL_RESERVE + 12'(4 * 7), 32'(cells));
  reg_write(STORE_BASE + REG_STORE_ENTRY_RESERVE + 12'(4 * 7), 32'(entries));
  reg_write(STORE_BASE + REG_STORE_SCHED, 32'h80);
endtask

// Every line port a member of VLAN 1, untagged, with PVID 1
task automatic open_switch();
  wait_ready();
  vlan_set(1, {1'b0, {N_LINE{1'b1}}}, '1);
endtask

// END OF TEST

// Runs the egress captures through the decoder, which fails when tshark is
// missing. Captures that pass are removed.
task automatic check_captures(int min_frames = 0);
  string files = "";
  int status;
  close_captures();
  for (int p = 0; p < N_LINE; p++)
    files = {files, $sformatf(" %s/%s.%s.egress%0d.pcap", capture_dir, test_name, capture_tag, p)};
  status = $system($sformatf("dv/scripts/pcap_check --min-frames %0d%s", min_frames, files));
  if (status != 0) fail($sformatf("egress captures failed the decoder (%0d)", status));
  else void'($system({"rm -f", files}));
endtask

// Every expected copy arrived, nothing else did, and the scoreboard ran
task automatic check_delivery(int min_checked = 1);
  int checked = 0;
  foreach (scoreboard.matched[p]) checked += scoreboard.matched[p];
  if (scoreboard.missing() != 0) begin
    scoreboard.report_missing();
    fail($sformatf("%0d expected copies never left the switch", scoreboard.missing()));
  end
  if (checked < min_checked)
    fail($sformatf("only %0d copies checked, at least %0d expected", checked, min_checked));
  if (scoreboard.errors != 0) fail($sformatf("%0d scoreboard errors", scoreboard.errors));
  if (u_axil.errors != 0) fail($sformatf("%0d register access errors", u_axil.errors));
endtask

// Copies sent per line port, counted by the egress side, against the wire
task automatic check_sent_counters();
  logic [31:0] value;
  for (int p = 0; p < N_LINE; p++) begin
    reg_read(EGRESS_BASE + REG_EGR_SENT + 12'(4 * p), value);
    if (value != 32'(egress_seen[p]))
      fail($sformatf("port %0d: %0d copies counted as sent, %0d seen", p, value, egress_seen[p]));
  end
endtask

// Every stream with traffic that the test did not check itself
task automatic check_all_streams();
  int handle;
  bit fresh = 1'b0;
  if (LOOPBACK || !model.stream_rx.first(handle)) return;
  do begin
    stats_record_t record;
    if (stream_checked.exists(handle)) continue;
    if (!fresh) snapshot();
    fresh = 1'b1;
    read_record(handle, record);
    check_invariant(handle, record);
    check_latency(handle, record);
  end while (model.stream_rx.next(handle));
endtask

// Ingress stamps of frames that no copy has checked yet
function automatic void check_ingress_stamps();
  int unsigned id;
  if (!ingress_stamp.first(id)) return;
  do
    if (!ingress_checked.exists(id) && scoreboard.decisions.exists(id) &&
        !scoreboard.tolerant.exists(id) &&
        scoreboard.decisions[id].in_port != HOST_PORT) begin
      check_stamp("ingress timestamp", scoreboard.decisions[id].in_port, ingress_stamp[id],
                  scoreboard.decisions[id].frame.sfd_cycle,
                  scoreboard.decisions[id].frame.sfd_extra_ns);
      ingress_checked[id] = 1'b1;
    end
  while (ingress_stamp.next(id));
endfunction

task automatic finish_test(int min_checked = 1, int min_frames = 0);
  check_ingress_stamps();
  check_delivery(min_checked);
  check_all_streams();
  for (int p = 0; p < N_LINE; p++) begin
    if (partner_merge[p].errors != 0)
      fail($sformatf("port %0d: %0d MAC merge errors at the partner", p, partner_merge[p].errors));
    model.hit_count("preemption express between fragments",
                    partner_merge[p].express_between_fragments);
    model.hit_count("preemption express directly behind an uncut frame",
                    partner_merge[p].express_behind_uncut);
  end
  if (check_sent) check_sent_counters();
  check_captures(min_frames);
  model.hit($sformatf("XGMII lane 4 starts %0d", xgmii_lane4_starts > 0));
  model.hit($sformatf("host tready low in a frame %0d", u_axis.ready_low_in_frame > 0));
  foreach (model.covered[name]) $display("cover %s: %0d", name, model.covered[name]);
  if (cut_frames > 0) $display("frames cut and marked bad in a loss window: %0d", cut_frames);
  if (check_errors == 0) $display("PASS %s", test_name);
  else $display("FAIL %s: %0d check errors", test_name, check_errors);
  $finish;
endtask

// TRAFFIC

function automatic logic [47:0] station(int port, int index = 0);
  return 48'h0200_0000_0000 | (48'(port) << 8) | 48'(index);
endfunction

function automatic int random_length(int min_length = 60, int max_length = 1514);
  case ($urandom_range(3))
    0: return min_length;
    1: return max_length;
    default: return int'($urandom_range(max_length, min_length));
  endcase
endfunction

// Sends n frames from port to the station of a random other port in list
task automatic send_unicast(int port, int n, int destinations[$], int vid = 1, bit with_tag = 0,
                            int pcp = 0, int min_length = 60, int max_length = 1514);
  for (int i = 0; i < n; i++) begin
    int to;
    tb_frame frame;
    do to = destinations[$urandom_range(destinations.size() - 1)]; while (to == port);
    frame = make_frame(station(to), station(port), random_length(min_length, max_length),
                       new_id(), with_tag, 12'(vid), 3'(pcp));
    if (is_xgmii(port)) frame.start_lane = int'($urandom_range(2)) * 4 - 4;
    send(port, frame);
  end
endtask

// Aging period in units of 4,096 core cycles, 0 stops aging. An idle entry
// is gone after one to two periods plus a pass, and the model removes it
// after one, so tests leave that window empty.
task automatic aging_set(int units);
  model.aging_ps = longint'(real'(units) * 4096.0 * CORE_PERIOD_PS);
  reg_write(FWD_BASE + REG_FWD_AGE_TIME, 32'(units));
endtask

logic [31:0] port_cfg[N_PORTS] = '{default: PORT_CFG_RESET};

task automatic port_cfg_write(int port);
  reg_write(FWD_BASE + REG_FWD_PORT_CFG + 12'(4 * port), port_cfg[port]);
endtask

// PVID and ingress filtering of a port
task automatic port_vlan(int port, int vid, bit filter);
  model.pvid[port] = vid;
  model.ingress_filter[port] = filter;
  port_cfg[port][11:0] = 12'(vid);
  port_cfg[port][18] = filter;
  port_cfg_write(port);
endtask

// Drops counted against a port (frames without a stream) for one reason
task automatic check_port_drops(int port, int reason, longint expected);
  stats_record_t record;
  read_record(STATS_PORT_RECORD + port, record);
  if (record.dropped[reason] != expected)
    fail($sformatf("port %0d drops for reason %0d: %0d, expected %0d", port, reason,
                   record.dropped[reason], expected));
  if (model.port_drop[port][reason] != expected)
    fail($sformatf("model counts %0d drops on port %0d for reason %0d, the test expects %0d",
                   model.port_drop[port][reason], port, reason, expected));
endtask

// Learning on every port, host included
task automatic learning_set(bit enable);
  for (int p = 0; p < N_PORTS; p++) begin
    model.port_learning[p] = enable;
    port_cfg[p][19] = enable;
    port_cfg_write(p);
  end
endtask

function automatic real worst_gmii_error();
  real worst = 0.0;
  for (int p = 0; p < N_GMII; p++) if (worst_ts_error_ns[p] > worst) worst = worst_ts_error_ns[p];
  return worst;
endfunction

function automatic real worst_xgmii_error();
  real worst = 0.0;
  for (int p = N_GMII; p < N_LINE; p++)
    if (worst_ts_error_ns[p] > worst) worst = worst_ts_error_ns[p];
  return worst;
endfunction

// One entry of the host timestamp FIFO; valid is 0 once it is empty
task automatic tsfifo_pop(output bit valid, output bit egress, output bit host_tagged,
                          output int port, output int tag, output longint ns);
  logic [31:0] word;
  logic [31:0] ns_word;
  logic [31:0] sec_word;
  reg_read(TSFIFO_BASE + REG_TSFIFO_POP, word);
  valid = word[31];
  egress = word[30];
  host_tagged = word[29];
  port = int'(word[27:24]);
  tag = int'(word[15:0]);
  if (!valid) return;
  reg_read(TSFIFO_BASE + REG_TSFIFO_NS, ns_word);
  reg_read(TSFIFO_BASE + REG_TSFIFO_SEC, sec_word);
  ns = longint'(sec_word[15:0]) * 1_000_000_000 + longint'(ns_word[29:0]);
endtask

task automatic stream_add_index(int handle, logic [47:0] mac, int vid, bit by_source,
                                output int status, output int index);
  entry_t result;
  table_command(TABLE_STREAM_ID, OP_INSERT, 0, stream_entry(mac, 12'(vid), handle, by_source),
                status, index, result);
  if (status == STATUS_OK) model.add_stream(handle, mac, vid, by_source);
endtask

// Counters and latency of one stream against the model. The latency
// figures follow exactly from the stamps that the ports took.
bit stream_checked[int];

task automatic check_stream(int handle);
  stats_record_t record;
  if (!model.stream_rx.exists(handle)) begin
    fail($sformatf("stream %0d saw no traffic in the model", handle));
    return;
  end
  read_record(handle, record);
  for (int r = 1; r < NUM_REASONS; r++)
    if (record.dropped[r] != model.stream_drop[handle][r])
      fail($sformatf("stream %0d reason %0d drops %0d, model %0d", handle, r, record.dropped[r],
                     model.stream_drop[handle][r]));
  if (record.received != model.stream_rx[handle])
    fail($sformatf("stream %0d received %0d, model %0d", handle, record.received,
                   model.stream_rx[handle]));
  if (record.transmitted != model.stream_tx[handle])
    fail($sformatf("stream %0d transmitted %0d, model %0d", handle, record.transmitted,
                   model.stream_tx[handle]));
  check_invariant(handle, record);
  check_latency(handle, record);
endtask

// Latency figures of one stream, exactly as the stamps give them
task automatic check_latency(int handle, stats_record_t record);
  tb_latency latency = model.latency[handle];
  longint expected_min;
  longint expected_sum;
  longint expected_avg;
  stream_checked[handle] = 1'b1;
  expected_min = latency.count > 0 ? latency.min_ns : 0;
  expected_sum = latency.sum_ns & ((64'd1 << 56) - 1);
  expected_avg = latency.count > 0 ? expected_sum / latency.count : 0;
  if (latency.unknown > 0)
    fail($sformatf("stream %0d: %0d copies sent without both of their stamps seen", handle,
                   latency.unknown));
  if (record.lat_count != latency.count || record.lat_skipped != latency.skipped)
    fail($sformatf("stream %0d latency count %0d skipped %0d, model %0d and %0d", handle,
                   record.lat_count, record.lat_skipped, latency.count, latency.skipped));
  if (record.lat_min != expected_min)
    fail($sformatf("stream %0d latency min %0d ns, model %0d", handle, record.lat_min,
                   expected_min));
  if (record.lat_max != latency.max_ns)
    fail($sformatf("stream %0d latency max %0d ns, model %0d", handle, record.lat_max,
                   latency.max_ns));
  if (record.lat_sum != expected_sum)
    fail($sformatf("stream %0d latency sum %0d ns, model %0d", handle, record.lat_sum,
                   expected_sum));
  if (record.lat_avg != expected_avg)
    fail($sformatf("stream %0d average %0d, model %0d", handle, record.lat_avg, expected_avg));
endtask

// A frame whose first words reached the core before a flush cut it
function automatic bit cut_in_lane(tb_frame frame);
  foreach (partial_frames[frame.port][k]) begin
    bit same = partial_frames[frame.port][k].size() >= 32;
    foreach (partial_frames[frame.port][k][i])
      if (i >= frame.data.size() || partial_frames[frame.port][k][i] != frame.data[i]) same = 1'b0;
    if (same) return 1'b1;
  end
  return 1'b0;
endfunction

// Frames in times copies equal frames out plus counted drops, exactly. A
// frame counts its copy count D from the model, whatever became of it.
// Frames that never reached the core (cut on the wire by a reset or too
// short to be written) are not in.
task automatic check_invariant(int handle, stats_record_t record);
  longint planned = 0;
  longint drops = 0;
  int outside = 0;
  int unsigned id;
  stream_checked[handle] = 1'b1;
  for (int r = 1; r < NUM_REASONS; r++) drops += record.dropped[r];
  if (model.stream_frames.exists(handle) && model.stream_frames[handle].first(id))
    do begin
      if (!LOOPBACK && scoreboard.decisions.exists(id) &&
          scoreboard.decisions[id].in_port != HOST_PORT && !core_frames.exists(id) &&
          !cut_in_lane(scoreboard.decisions[id].frame))
        outside++;
      else planned += model.stream_frames[handle][id];
    end while (model.stream_frames[handle].next(id));
  if (planned != record.transmitted + drops)
    fail($sformatf(
         "stream %0d: %0d copies in (%0d frames outside), %0d sent + %0d dropped (%0d congestion, %0d port reset)",
         handle, planned, outside, record.transmitted, drops, record.dropped[DROP_CONGESTION],
         record.dropped[DROP_PORT_RESET]));
endtask

function automatic longint now_ps();
  return longint'($realtime * 1000.0);
endfunction

// Per-stream invariant and the wire count of a stream whose frames may be
// dropped by the switch
task automatic check_stream_invariant(int handle, longint seen_on_wire);
  stats_record_t record;
  longint drops = 0;
  read_record(handle, record);
  for (int r = 1; r < NUM_REASONS; r++) drops += record.dropped[r];
  check_invariant(handle, record);
  check_latency(handle, record);
  if (record.transmitted != seen_on_wire)
    fail($sformatf("stream %0d: %0d counted as sent, %0d seen on the wire", handle,
                   record.transmitted, seen_on_wire));
  $display("stream %0d: %0d received, %0d forwarded, %0d sent, %0d dropped (%0d port reset, %0d congestion)",
           handle, record.received, record.forwarded, record.transmitted, drops,
           record.dropped[DROP_PORT_RESET], record.dropped[DROP_CONGESTION]);
endtask

// Frames a port's MAC dropped while the core or its rx lane was not ready
task automatic port_drop_count(int port, output longint count);
  logic [31:0] value;
  reg_read(port_base(port) + REG_PORT_RX_NOT_READY_DROPS, value);
  count = value;
endtask

// Opens the loss window, also for frames already decided
function automatic void open_tolerance(longint since_ps);
  tolerant_from_ps = since_ps < 0 ? 0 : since_ps;
  tolerant_to_ps = -1;
  foreach (scoreboard.decisions[id])
    if (scoreboard.decisions[id].frame.end_ps >= since_ps) scoreboard.tolerant[id] = 1'b1;
endfunction

// Classes of a line port that use its preemptable lane, bit c for class c
task automatic lane_map(int port, logic [7:0] preemptable);
  reg_write(EGRESS_BASE + REG_EGR_LANE_MAP + 12'(4 * port), 32'(preemptable));
endtask

// MAC merge of a line port with its partner. With verify set the partner
// answers the handshake, which must succeed; without it verification is
// disabled. Waits until the port reports preemption active.
task automatic merge_enable(int port, bit verify, int add_frag_size = 0);
  logic [31:0] status;
  partner_merge[port].add_frag_size = add_frag_size;
  reg_write(port_base(port) + REG_PORT_MM_CONTROL,
            32'(1 | (verify ? 0 : 2) | ((add_frag_size & 3) << 2)));
  for (int i = 0; i < 2000; i++) begin
    reg_read(port_base(port) + REG_PORT_MM_STATUS, status);
    if (status[3]) begin
      if (int'(status[2:0]) != (verify ? MM_VERIFY_SUCCEEDED : MM_VERIFY_DISABLED))
        fail($sformatf("port %0d: preemption active with verify status %0d", port, status[2:0]));
      return;
    end
    wait_cycles(64);
  end
  fail($sformatf("port %0d: preemption never active, status %08h", port, status));
endtask

// Fragments sent by a port and frames the partner reassembled from them
task automatic merge_counts(int port, output int fragments_sent, output int assembled);
  logic [31:0] value;
  reg_read(port_base(port) + REG_PORT_TX_MM_FRAGMENTS, value);
  fragments_sent = int'(value);
  assembled = partner_merge[port].preempted_frames;
  if (partner_merge[port].continuations != fragments_sent)
    fail($sformatf("port %0d: %0d continuation fragments counted, %0d seen by the partner", port,
                   fragments_sent, partner_merge[port].continuations));
endtask

// Holds of the preemptable MAC of a port (TX_MM_HOLDS)
task automatic merge_holds(int port, output longint holds);
  logic [31:0] value;
  reg_read(port_base(port) + REG_PORT_TX_MM_HOLDS, value);
  holds = value;
endtask

// Waits until the master time reaches t_ns, to the core cycle
task automatic wait_until_ns(longint t_ns);
  if (t_ns - ptp.ns_at(core_cycles) > 20) #((t_ns - ptp.ns_at(core_cycles) - 20) * 1ns);
  while (ptp.ns_at(core_cycles) < t_ns) @(posedge clk);
endtask

// Steps the PTP clock by a signed offset and tells the time model when it
// lands. The command cycle is known to a few cycles only, which the model
// covers with its ambiguity window around each step.
task automatic time_step(longint offset_ns);
  logic [31:0] status;
  longint command_cycle;
  longint magnitude = offset_ns < 0 ? -offset_ns : offset_ns;
  do reg_read(TIME_BASE + REG_TIME_STATUS, status); while (status[0]);
  reg_write(TIME_BASE + REG_TIME_STEP_NS, 32'(magnitude % 1_000_000_000));
  reg_write(TIME_BASE + REG_TIME_STEP_SEC_LO, 32'(magnitude / 1_000_000_000));
  reg_write(TIME_BASE + REG_TIME_STEP_SEC_HI, {offset_ns < 0, 31'd0});
  reg_write(TIME_BASE + REG_TIME_COMMAND, 32'd2);
  command_cycle = core_cycles - 2;
  ptp.step(ptp.edge_at(command_cycle, ptp.ns_at(command_cycle) + TIME_STEP_LEAD_NS),
           offset_ns);
endtask

// TALKERS

// Cyclic motion stream: one PCP 7 frame at the start of every period
task automatic motion_talker(int port, logic [47:0] dst, int vid, int period_ns, int cycles,
                             int length, ref int ids[$]);
  for (int c = 0; c < cycles; c++) begin
    tb_frame frame = make_frame(dst, station(port, 1), length, new_id(), 1'b1, 12'(vid), 7);
    ids.push_back(frame.id);
    send(port, frame);
    #(period_ns * 1ns);
  end
endtask

// Camera: bursts of full-size frames with a pause between bursts
task automatic camera(int port, logic [47:0] dst, int bursts, int burst_frames, int pause_ns);
  repeat (bursts) begin
    repeat (burst_frames) send(port, make_frame(dst, station(port, 2), 1514, new_id()));
    #(pause_ns * 1ns);
  end
endtask

// Grandmaster: a Sync and its Follow_Up every interval, from the capture
task automatic grandmaster(int port, tb_frame gptp[$], int interval_ns, int count);
  for (int i = 0; i < count; i++) begin
    tb_frame sync = gptp[(5 * i) % gptp.size()].clone();
    tb_frame follow_up = gptp[(5 * i + 1) % gptp.size()].clone();
    sync.stamp_trailer(new_id());
    follow_up.stamp_trailer(new_id());
    send(port, sync);
    send(port, follow_up);
    #(interval_ns * 1ns);
  end
endtask

// STATISTICS

bit snapshot_taken;

task automatic read_field(logic [11:0] offset, output longint value);
  logic [31:0] low;
  logic [31:0] high;
  reg_read(STATS_BASE + offset, low);
  reg_read(STATS_BASE + offset + 12'h4, high);
  value = longint'({high, low});
endtask

// Snapshot of every record; the tests take one once traffic has drained
task automatic snapshot();
  logic [31:0] status;
  reg_write(STATS_BASE + REG_STATS_STATUS, 32'h2);
  reg_write(STATS_BASE + REG_STATS_COMMAND, 32'h1);
  do reg_read(STATS_BASE + REG_STATS_STATUS, status); while (!status[1]);
  snapshot_taken = 1'b1;
endtask

task automatic read_record(int number, output stats_record_t record);
  if (!snapshot_taken) snapshot();
  reg_write(STATS_BASE + REG_STATS_SELECT, 32'(number));
  read_field(REG_STATS_RX, record.received);
  read_field(REG_STATS_FWD, record.forwarded);
  read_field(REG_STATS_TX, record.transmitted);
  for (int r = 1; r < NUM_REASONS; r++) read_field(REG_STATS_DROP + 12'(8 * r), record.dropped[r]);
  read_field(REG_STATS_LAT_COUNT, record.lat_count);
  read_field(REG_STATS_LAT_SKIPPED, record.lat_skipped);
  read_field(REG_STATS_LAT_MIN, record.lat_min);
  read_field(REG_STATS_LAT_MAX, record.lat_max);
  read_field(REG_STATS_LAT_SUM, record.lat_sum);
  read_field(REG_STATS_LAT_AVG, record.lat_avg);
endtask
