// Policing at the top level: motion streams at contract, misbehaving talkers, a stream gate.

if (1) begin : tb_top_psfp
  import tb_psfp_probe_pkg::*;

`include "tb_psfp_requests.svh"

  localparam logic [11:0] REG_PSFP_EVENTS = 12'h008;
  localparam int IRQ_PSFP = 12;

  function automatic logic [19:0] gate_reg(int gate, int offset);
    return PSFP_BASE + 20'h100 + 20'(gate) * 20'h40 + 20'(offset);
  endfunction

  // Rates are bytes per core cycle times 2^20
  function automatic int rate_field(real bytes_per_second);
    return int'(bytes_per_second / 360.0e6 * 1048576.0);
  endfunction

  // STREAMS
  localparam int VID = 10;
  localparam int MOTION_PERIOD_NS = 8000;
  localparam int MOTION_LENGTH = 128;
  localparam int N_MOTION = 3;
  localparam int MOTION_HANDLE[N_MOTION] = '{10, 11, 12};
  localparam int MOTION_FROM[N_MOTION] = '{0, 1, 8};
  localparam int MOTION_TO[N_MOTION] = '{4, 5, 9};
  localparam int RATE_HANDLE = 20;  // over its rate and its SDU
  localparam int RATE_FROM = 3;
  localparam int RATE_TO = 7;
  localparam int SHARED_HANDLE = 23;  // a second talker on the same meter, at 10G
  localparam int SHARED_FROM = 8;
  localparam int PAIR_HANDLE = 24;  // 24 and 25, two talkers on one meter
  localparam int PAIR_FROM[2] = '{4, 5};
  localparam int RATE_METER = 8;
  localparam int RED_METER = 9;
  localparam int GATED_METER = 10;
  localparam int PAIR_METER = 11;
  localparam int BLOCK_HANDLE = 21;  // blocked by an oversize frame
  localparam int BLOCK_FROM = 2;
  localparam int BLOCK_TO = 5;
  localparam int RED_HANDLE = 22;  // marks all frames red after the first red
  localparam int RED_FROM = 7;
  localparam int RED_TO = 3;
  localparam int GATED_HANDLE = 30;  // stream gate with windows and an IPV
  localparam int GATED_FROM = 9;
  localparam int GATED_TO = 6;
  localparam int GATE = 1;
  localparam int IPV_CLASS = 2;
  localparam int GATE_CYCLE_NS = 12_000;
  localparam int GATE_CYCLES = 30;
  localparam int EDGE_NS = 12;  // a check this close to an entry start may see either entry
  localparam int STAMP_NS = 10;  // an SFD time this close to a change may be stamped on either side

  // Stream gate list: open, closed, open with IPV, closed, open with an octet limit
  localparam int N_ENTRIES = 5;
  localparam bit ENTRY_OPEN[N_ENTRIES] = '{1, 0, 1, 0, 1};
  localparam bit ENTRY_IPV[N_ENTRIES] = '{0, 0, 1, 0, 0};
  localparam int ENTRY_NS[N_ENTRIES] = '{3000, 2000, 3000, 1000, 3000};
  localparam int ENTRY_OCTETS[N_ENTRIES] = '{0, 0, 0, 0, 200};

  // REFERENCE MODEL OF POLICING
  typedef struct packed {
    int drop;
    bit ipv_valid;
    int ipv;
    bit yellow;
    bit red;
    bit passed_gate;
  } outcome_t;

  class tb_psfp_model;
    // Filters, by stream handle
    int max_sdu[int];
    bit block_enable[int];
    bit blocked[int];
    int gate_of[int];
    int meter_of[int];  // -1: no meter
    longint counter[int][5];  // matching, passing, not passing SDU, not passing gate, red

    // Meters, tokens in bytes with 20 fraction bits
    longint cir[int];
    longint eir[int];
    longint cbs[int];
    longint ebs[int];
    bit coupling[int];
    bit aware[int];
    bit drop_yellow[int];
    bit red_enable[int];
    bit all_red[int];
    longint committed[int];
    longint excess[int];
    longint last_cycle[int];

    // Stream gates
    bit gate_enabled[int];
    longint origin_ns[int];  // -1 while no list runs
    longint octets_left[longint];  // by entry occurrence of the one stream gate

    int events_seen[int];

    function void filter(int handle, int sdu, bit block, int gate, int meter);
      max_sdu[handle] = sdu;
      block_enable[handle] = block;
      blocked[handle] = 1'b0;
      gate_of[handle] = gate;
      meter_of[handle] = meter;
      for (int i = 0; i < 5; i++) counter[handle][i] = 0;
      if (!events_seen.exists(handle)) events_seen[handle] = 0;
    endfunction

    function void meter(int index, int cir_field, int eir_field, int cbs_bytes, int ebs_bytes,
                        bit couple, bit color_aware, bit yellow_drop, bit red_all_enable,
                        bit red_all);
      cir[index] = cir_field;
      eir[index] = eir_field;
      cbs[index] = longint'(cbs_bytes) <<< 20;
      ebs[index] = longint'(ebs_bytes) <<< 20;
      coupling[index] = couple;
      aware[index] = color_aware;
      drop_yellow[index] = yellow_drop;
      red_enable[index] = red_all_enable;
      all_red[index] = red_all;
      committed[index] = cbs[index];
      excess[index] = ebs[index];
      last_cycle[index] = -1;
    endfunction

    // Entry occurrence in force at a time, as a cycle number and an entry,
    // and its start. Cycle -1 is the admin state before the list runs.
    function void occurrence_at(int gate, longint t_ns, output longint cycle_number,
                                output int entry, output longint start_ns);
      longint offset = 0;
      if (origin_ns[gate] < 0 || t_ns < origin_ns[gate]) begin
        cycle_number = -1;
        entry = 0;
        start_ns = -1;
        return;
      end
      entry = entry_at(t_ns, gate, cycle_number);
      for (int e = 0; e < entry; e++) offset += ENTRY_NS[e];
      start_ns = origin_ns[gate] + cycle_number * GATE_CYCLE_NS + offset;
    endfunction

    // The occurrences that may judge a frame checked at t_check whose SFD
    // was stamped at ts: the state before the gate's last change when the
    // SFD came before it, the current state otherwise. Next to the check's
    // edge or the change, both sides are kept.
    function void judging(int gate, longint t_check, longint ts, bit other_epoch,
                          ref longint keys[$]);
      keys.delete();
      for (int side = -1; side <= 1; side += 2) begin
        longint cycle_number;
        longint start_ns;
        int entry;
        occurrence_at(gate, t_check + side * EDGE_NS, cycle_number, entry, start_ns);
        if (cycle_number < 0) begin
          keys.push_back(-1);
          continue;
        end
        if (!other_epoch && ts >= start_ns - STAMP_NS) keys.push_back(cycle_number * 16 + entry);
        if (other_epoch || ts < start_ns + STAMP_NS) begin
          if (entry > 0) keys.push_back(cycle_number * 16 + entry - 1);
          else if (cycle_number > 0) keys.push_back((cycle_number - 1) * 16 + N_ENTRIES - 1);
          else keys.push_back(-1);
        end
      end
      keys = keys.unique();
    endfunction

    // Entry of a running gate at a time, and the cycle it is in
    function int entry_at(longint t_ns, int gate, output longint cycle_number);
      longint position;
      longint offset = 0;
      int entry = 0;
      cycle_number = (t_ns - origin_ns[gate]) / GATE_CYCLE_NS;
      position = (t_ns - origin_ns[gate]) % GATE_CYCLE_NS;
      for (int e = 0; e < N_ENTRIES; e++) begin
        if (offset <= position) entry = e;
        offset += ENTRY_NS[e];
      end
      return entry;
    endfunction

    // One request, judged by its gate's entry occurrence key (-1: the admin
    // state). State changes only when apply is set.
    function outcome_t evaluate(int handle, int length, bit dei, longint cycle, longint key,
                                bit apply);
      outcome_t outcome = '{default: 0};
      int sdu = length - 12;
      int gate = gate_of[handle];
      int index = meter_of[handle];
      bit meter_on = index >= 0;
      longint committed_next;
      longint excess_next;
      longint left_next;
      bit block_next = blocked[handle];
      bit red_next;

      // Refill, whatever the outcome
      if (meter_on) begin
        longint elapsed = last_cycle[index] < 0 ? (64'd1 << 31) : cycle - last_cycle[index];
        longint filled;
        longint overflow;
        if (elapsed > (64'd1 << 31)) elapsed = 64'd1 << 31;
        filled = committed[index] + cir[index] * elapsed;
        committed_next = filled < cbs[index] ? filled : cbs[index];
        overflow = filled - committed_next;
        excess_next = excess[index] + eir[index] * elapsed + (coupling[index] ? overflow : 0);
        if (excess_next > ebs[index]) excess_next = ebs[index];
        red_next = all_red[index];
      end

      // SDU filter
      if (blocked[handle]) outcome.drop = DROP_SDU;
      else if (max_sdu[handle] != 0 && sdu > max_sdu[handle]) begin
        outcome.drop = DROP_SDU;
        if (block_enable[handle]) block_next = 1'b1;
      end

      // Stream gate
      if (outcome.drop == 0 && gate_enabled[gate]) begin
        if (key < 0) outcome.drop = DROP_STREAM_GATE;
        else begin
          int entry = int'(key % 16);
          left_next = octets_left.exists(key) ? octets_left[key] : ENTRY_OCTETS[entry];
          if (!ENTRY_OPEN[entry]) outcome.drop = DROP_STREAM_GATE;
          else if (ENTRY_OCTETS[entry] != 0) begin
            if (sdu > left_next) outcome.drop = DROP_STREAM_GATE;
            else left_next -= sdu;
          end
          if (outcome.drop == 0 && ENTRY_IPV[entry]) begin
            outcome.ipv_valid = 1'b1;
            outcome.ipv = IPV_CLASS;
          end
        end
      end
      outcome.passed_gate = outcome.drop == 0;

      // Flow meter
      if (outcome.drop == 0 && meter_on) begin
        longint tokens = longint'(length + 4) <<< 20;
        if (all_red[index]) outcome.red = 1'b1;
        else if ((!aware[index] || !dei) && tokens <= committed_next)
          committed_next -= tokens;
        else if (tokens <= excess_next) begin
          excess_next -= tokens;
          outcome.yellow = 1'b1;
        end else outcome.red = 1'b1;
        if (outcome.red && red_enable[index]) red_next = 1'b1;
        if (outcome.red || (outcome.yellow && drop_yellow[index])) outcome.drop = DROP_METER;
      end
      if (outcome.drop != 0) begin
        outcome.ipv_valid = 1'b0;
        outcome.ipv = 0;
        outcome.yellow = outcome.yellow && outcome.drop == 0;
      end

      if (apply) begin
        counter[handle][0]++;
        if (outcome.passed_gate) counter[handle][1]++;
        if (outcome.drop == DROP_SDU) counter[handle][2]++;
        if (outcome.drop == DROP_STREAM_GATE) counter[handle][3]++;
        if (outcome.drop == DROP_METER) counter[handle][4]++;
        blocked[handle] = block_next;
        if (gate_enabled[gate] && key >= 0 && outcome.drop != DROP_SDU) octets_left[key] = left_next;
        if (meter_on) begin
          committed[index] = committed_next;
          excess[index] = excess_next;
          last_cycle[index] = cycle;
          all_red[index] = red_next;
        end
        events_seen[handle]++;
      end
      return outcome;
    endfunction
  endclass

  tb_psfp_model psfp = new();
  tb_frame sent_frames[int unsigned];
  int stream_of_id[int unsigned];
  bit expect_preemptable[int unsigned];
  int edge_requests;
  int judged_before;  // gated frames judged by the state before the gate's last change
  int ipv_frames_seen;
  int express_frames_seen;
  int yellow_frames;
  int dei_in_frames;
  int consumed[int];  // requests taken per stream
  longint meter_request[int];  // cycle of the last request per meter
  longint closest_meter_gap = -1;

  // STIMULUS AND CHECKS
  initial if (test_is("tb_top_psfp")) probe_on = 1'b1;

  initial if (test_is("tb_top_psfp")) begin
    u_h.open_captures("tb_top_psfp");
    u_h.watchdog_cycles = 4_000_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    u_h.vlan_set(VID, {1'b0, {N_LINE{1'b1}}}, '0);
    configure();
    u_h.merge_enable(GATED_TO, 1'b1);
    u_h.lane_map(GATED_TO, 8'(1 << IPV_CLASS));
    start_gate();
    u_h.egress_tap = new();

    fork
      follow_requests();
      watch_egress();
    join_none

    fork
      motion(0);
      motion(1);
      motion(2);
      over_rate();
      shared_rate();
      pairs();
      oversize_block();
      mark_red();
      gated();
    join
    u_h.wait_drained(30_000);
    check_all_requested();

    check_policing();
    u_h.finish_test(N_MOTION * 40);
  end

  // Filters, meters and the stream gate list
  task automatic configure();
    int motion_cir = rate_field(20.0e6);
    for (int m = 0; m < N_MOTION; m++) begin
      add_stream(MOTION_HANDLE[m], MOTION_TO[m]);
      write_meter(1 + m, motion_cir, 0, 1000, 0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0);
      write_filter(MOTION_HANDLE[m], 200, 1'b0, 0, 1 + m);
    end

    // Contract 20 MB/s committed, color-aware, with an excess bucket that
    // only the committed bucket's overflow fills
    add_stream(RATE_HANDLE, RATE_TO);
    write_meter(RATE_METER, motion_cir, 0, 600, 800, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0);
    write_filter(RATE_HANDLE, 200, 1'b0, 0, RATE_METER);
    add_stream(SHARED_HANDLE, RATE_TO);
    write_filter(SHARED_HANDLE, 200, 1'b0, 0, RATE_METER);

    write_meter(PAIR_METER, rate_field(15.0e6), rate_field(15.0e6), 300, 300, 1'b0, 1'b0, 1'b0,
                1'b0, 1'b0);
    for (int i = 0; i < 2; i++) begin
      add_stream(PAIR_HANDLE + i, RATE_TO);
      write_filter(PAIR_HANDLE + i, 0, 1'b0, 0, PAIR_METER);
    end

    add_stream(BLOCK_HANDLE, BLOCK_TO);
    write_filter(BLOCK_HANDLE, 300, 1'b1, 0, -1);

    add_stream(RED_HANDLE, RED_TO);
    write_meter(RED_METER, motion_cir, 0, 400, 0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0);
    write_filter(RED_HANDLE, 0, 1'b0, 0, RED_METER);

    add_stream(GATED_HANDLE, GATED_TO);
    write_meter(GATED_METER, rate_field(100.0e6), 0, 2000, 0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0);
    write_filter(GATED_HANDLE, 200, 1'b0, GATE, GATED_METER);
    for (int e = 0; e < N_ENTRIES; e++) begin
      entry_t data = '0;
      int index;
      data[0] = ENTRY_OPEN[e];
      data[1] = ENTRY_IPV[e];
      data[6:4] = ENTRY_IPV[e] ? 3'(IPV_CLASS) : 3'd0;
      data[63:32] = 32'(ENTRY_NS[e]);
      data[87:64] = 24'(ENTRY_OCTETS[e]);
      u_h.table_expect_ok(TABLE_GATE, OP_WRITE, GATE * 32 + e, data, index);
    end
  endtask

  task automatic add_stream(int handle, int to);
    int status;
    logic [47:0] station = u_h.station(to, 8'h40 + handle);
    u_h.fdb_static(VID, station, mask_t'(1) << to);
    u_h.stream_add(handle, station, VID, 1'b0, status);
    if (status != STATUS_OK) u_h.fail($sformatf("stream %0d refused (%0d)", handle, status));
    sent_ids[handle] = {};
    consumed[handle] = 0;
  endtask

  task automatic write_filter(int handle, int max_sdu, bit block, int gate, int meter);
    entry_t data = '0;
    int index;
    data[15:0] = 16'(max_sdu);
    data[16] = block;
    data[31] = 1'b1;
    data[39:32] = 8'(gate);
    data[47:40] = meter >= 0 ? 8'(meter) : 8'd0;
    data[48] = meter >= 0;
    u_h.table_expect_ok(TABLE_FILTER, OP_WRITE, handle, data, index);
    psfp.filter(handle, max_sdu, block, gate, meter);
  endtask

  task automatic write_meter(int meter, int cir, int eir, int cbs, int ebs, bit coupling,
                             bit aware, bit drop_yellow, bit red_enable, bit all_red);
    entry_t data = '0;
    int index;
    data[23:0] = 24'(cir);
    data[55:32] = 24'(eir);
    data[83:64] = 20'(cbs);
    data[115:96] = 20'(ebs);
    data[128] = coupling;
    data[129] = aware;
    data[130] = drop_yellow;
    data[131] = red_enable;
    data[132] = all_red;
    u_h.table_expect_ok(TABLE_METER, OP_WRITE, meter, data, index);
    psfp.meter(meter, cir, eir, cbs, ebs, coupling, aware, drop_yellow, red_enable, all_red);
  endtask

  // The stream gate starts at the next cycle boundary of a base time of 0,
  // closed until then
  task automatic start_gate();
    logic [31:0] status;
    logic [31:0] change_ns;
    logic [31:0] change_sec;
    psfp.gate_enabled[0] = 1'b0;
    psfp.gate_enabled[GATE] = 1'b1;
    psfp.origin_ns[GATE] = -1;
    u_h.reg_write(gate_reg(GATE, 'h00), 32'(1 | (N_ENTRIES << 16)));
    u_h.reg_write(gate_reg(GATE, 'h04), 32'(GATE_CYCLE_NS));
    u_h.reg_write(gate_reg(GATE, 'h08), 32'd0);
    u_h.reg_write(gate_reg(GATE, 'h0C), 32'd0);
    u_h.reg_write(gate_reg(GATE, 'h10), 32'd0);
    u_h.reg_write(gate_reg(GATE, 'h14), 32'd0);
    u_h.reg_write(gate_reg(GATE, 'h18), 32'd1);
    for (int i = 0; i < 200; i++) begin
      u_h.reg_read(gate_reg(GATE, 'h1C), status);
      if (status[0]) break;
      u_h.wait_cycles(100);
    end
    if (!status[0]) u_h.fail($sformatf("stream gate list never ran, status %08h", status));
    u_h.reg_read(gate_reg(GATE, 'h20), change_ns);
    u_h.reg_read(gate_reg(GATE, 'h24), change_sec);
    psfp.origin_ns[GATE] = longint'(change_sec) * 1_000_000_000 + longint'(change_ns[29:0]);
    if (psfp.origin_ns[GATE] % GATE_CYCLE_NS != 0)
      u_h.fail($sformatf("stream gate change at %0d ns, off the cycle grid of base time 0",
                         psfp.origin_ns[GATE]));
    $display("stream gate %0d runs from %0d ns", GATE, psfp.origin_ns[GATE]);
  endtask

  // TALKERS

  task automatic send_stream(int handle, int from, int to, int length, int pcp, bit dei = 0);
    tb_frame frame = make_frame(u_h.station(to, 8'h40 + handle), u_h.station(from, 1), length,
                                u_h.new_id(), 1'b1, 12'(VID), 3'(pcp));
    if (dei) begin
      frame.data[14][4] = 1'b1;
      dei_in_frames++;
    end
    sent_frames[frame.id] = frame;
    sent_ids[handle].push_back(frame.id);
    stream_of_id[frame.id] = handle;
    u_h.send(from, frame);
  endtask

  // Motion streams keep to their contract
  task automatic motion(int m);
    #(m * 700 * 1ns);
    repeat (GATE_CYCLES * GATE_CYCLE_NS / MOTION_PERIOD_NS) begin
      send_stream(MOTION_HANDLE[m], MOTION_FROM[m], MOTION_TO[m], MOTION_LENGTH, 7);
      #(MOTION_PERIOD_NS * 1ns);
    end
  endtask

  // Bursts at line rate with some oversize frames and some already yellow
  task automatic over_rate();
    repeat (12) begin
      repeat (8 + $urandom_range(16)) begin
        int length = $urandom_range(9) == 0 ? 600 : int'($urandom_range(200, 64));
        send_stream(RATE_HANDLE, RATE_FROM, RATE_TO, length, 0, $urandom_range(5) == 0);
      end
      wait_quiet(RATE_FROM);
      pause(2_000, 60_000);
    end
  endtask

  // Bursts of short frames on the meter of the talker above, so that
  // requests of one meter come close together from two ports
  task automatic shared_rate();
    repeat (12) begin
      pause(5_000, 30_000);
      repeat (4 + $urandom_range(8))
      send_stream(SHARED_HANDLE, SHARED_FROM, RATE_TO, int'($urandom_range(100, 64)), 0,
                  $urandom_range(7) == 0);
      wait_quiet(SHARED_FROM);
    end
  endtask

  // Two ports on one meter. A one-cell frame is ready for commit when its
  // decision arrives, a two-cell frame when its last cell is written, so the
  // end of the longer frame is swept in steps of 2 ns behind the shorter
  // one until both are ready together and their requests come two cycles
  // apart.
  task automatic pairs();
    for (int i = 0; i < 48; i++) begin
      int lead_ps = (128 - 64) * 8000 - i * 2000;
      fork
        send_stream(PAIR_HANDLE + 1, PAIR_FROM[1], RATE_TO, 128, 7);
        begin
          #(lead_ps * 1ps);
          send_stream(PAIR_HANDLE, PAIR_FROM[0], RATE_TO, 64, 7);
        end
      join
      pause(2000, 4000);
    end
  endtask

  // An oversize frame blocks the stream until software clears it
  task automatic oversize_block();
    for (int phase = 0; phase < 2; phase++) begin
      for (int i = 0; i < 12; i++) begin
        send_stream(BLOCK_HANDLE, BLOCK_FROM, BLOCK_TO, i == 4 ? 400 : 128, 5);
        #(5000 * 1ns);
      end
      wait_handled(BLOCK_HANDLE);
      if (!psfp.blocked[BLOCK_HANDLE]) u_h.fail("the oversize frame did not block its stream");
      write_filter(BLOCK_HANDLE, 300, 1'b1, 0, -1);
    end
  endtask

  // A red frame marks every later frame red until the meter is written again
  task automatic mark_red();
    for (int phase = 0; phase < 2; phase++) begin
      #(20_000 * 1ns);
      repeat (10) send_stream(RED_HANDLE, RED_FROM, RED_TO, 300, 1);
      wait_quiet(RED_FROM);
      #(40_000 * 1ns);
      repeat (4) send_stream(RED_HANDLE, RED_FROM, RED_TO, 100, 1);
      wait_handled(RED_HANDLE);
      if (!psfp.all_red[RED_METER]) u_h.fail("MarkAllFramesRed was never set");
      write_meter(RED_METER, rate_field(20.0e6), 0, 400, 0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0);
    end
    repeat (3) begin
      send_stream(RED_HANDLE, RED_FROM, RED_TO, 100, 1);
      #(10_000 * 1ns);
    end
  endtask

  // Frames at random points of the gate cycle, a few of them in bursts
  task automatic gated();
    longint until_ps = u_h.now_ps() + longint'(GATE_CYCLES) * GATE_CYCLE_NS * 1000;
    while (u_h.now_ps() < until_ps) begin
      int burst = $urandom_range(4) == 0 ? 3 : 1;
      repeat (burst) send_stream(GATED_HANDLE, GATED_FROM, GATED_TO, MOTION_LENGTH, 7);
      pause(300, 3500);
    end
  endtask

  task automatic pause(int low_ns, int high_ns);
    int delay_ns = int'($urandom_range(high_ns, low_ns));
    #(delay_ns * 1ns);
  endtask

  task automatic wait_quiet(int port);
    while (to_line[port].num() != 0 || line_busy[port] != 0) u_h.wait_cycles(16);
  endtask

  // Waits until every frame sent on the stream has had its answer
  task automatic wait_handled(int handle);
    int guard = 0;
    while (psfp.events_seen[handle] < sent_ids[handle].size() + consumed[handle] && guard < 20_000)
    begin
      u_h.wait_cycles(16);
      guard++;
    end
    if (guard >= 20_000) u_h.fail($sformatf("stream %0d: frames never reached policing", handle));
    u_h.wait_cycles(8);
  endtask

  // REQUESTS AGAINST THE MODEL

  task automatic follow_requests();
    psfp_event_t seen;
    forever begin
      int handle;
      int unsigned id;
      tb_frame frame;
      longint t_ns;
      outcome_t outcome;
      longint keys[$];
      longint key;
      longint sfd_ns;
      bit other_epoch;
      int matched;
      next_request(seen, handle, id);
      consumed[handle]++;
      frame = sent_frames[id];
      if (int'(seen.req.length) != frame.length() || int'(seen.req.src_port) != frame.port)
        u_h.fail($sformatf(
                 "stream %0d: request of %0d bytes from port %0d, frame %0d has %0d from %0d",
                 handle, seen.req.length, seen.req.src_port, id, frame.length(), frame.port));
      if (seen.req.dei != frame.data[14][4])
        u_h.fail($sformatf("stream %0d frame %0d: request DEI %0d", handle, id, seen.req.dei));

      // The gate judges by the state at the frame's SFD on the wire
      t_ns = time_ns(seen.now_gate);
      sfd_ns = u_h.ptp.ns_at(frame.sfd_cycle) + longint'(frame.sfd_extra_ns);
      other_epoch = u_h.ptp.epoch_at(frame.sfd_cycle) != int'(seen.now_gate.epoch);
      psfp.judging(psfp.gate_of[handle], t_ns, sfd_ns, other_epoch, keys);
      key = keys[0];
      matched = 0;
      if (keys.size() > 1) begin
        edge_requests++;
        foreach (keys[i])
          if (matched == 0 &&
              same_outcome(psfp.evaluate(handle, frame.length(), frame.data[14][4], seen.cycle,
                                         keys[i], 1'b0), seen.res)) begin
            key = keys[i];
            matched = 1;
          end
      end
      if (psfp.gate_of[handle] == GATE) begin
        if (keys.size() == 1 && keys[0] >= 0) begin
          longint cycle_number;
          longint start_ns;
          int entry;
          psfp.occurrence_at(GATE, t_ns, cycle_number, entry, start_ns);
          if (key != cycle_number * 16 + entry) judged_before++;
        end
      end
      outcome = psfp.evaluate(handle, frame.length(), frame.data[14][4], seen.cycle, key, 1'b1);
      if (!same_outcome(outcome, seen.res))
        u_h.fail($sformatf(
                 {"stream %0d frame %0d SFD at %0d ns, gate read at %0d ns: answer drop %0d",
                  " ipv %0d/%0d yellow %0d, model drop %0d ipv %0d/%0d yellow %0d (entry key %0d)"},
                 handle, id, sfd_ns, t_ns, seen.res.drop, seen.res.ipv_valid, seen.res.ipv,
                 seen.res.drop_eligible, outcome.drop, outcome.ipv_valid, outcome.ipv,
                 outcome.yellow, key));
      cover_outcome(handle, outcome);
      if (psfp.meter_of[handle] >= 0) begin
        int meter = psfp.meter_of[handle];
        if (meter_request.exists(meter) &&
            (closest_meter_gap < 0 || seen.cycle - meter_request[meter] < closest_meter_gap))
          closest_meter_gap = seen.cycle - meter_request[meter];
        if (meter_request.exists(meter) && seen.cycle - meter_request[meter] <= 2)
          u_h.model.hit("policing one meter two cycles apart");
        meter_request[meter] = seen.cycle;
      end
      apply_outcome(id, handle, outcome);
    end
  endtask

  function automatic bit same_outcome(outcome_t outcome, mtn_pkg::psfp_res_t res);
    return int'(res.drop) == outcome.drop && res.ipv_valid == outcome.ipv_valid &&
        int'(res.ipv) == outcome.ipv && res.drop_eligible == outcome.yellow;
  endfunction

  function automatic void cover_outcome(int handle, outcome_t outcome);
    if (outcome.drop != 0) u_h.model.hit($sformatf("policing drop reason %0d", outcome.drop));
    else if (outcome.yellow) u_h.model.hit("policing yellow passes");
    else u_h.model.hit("policing passes");
    if (outcome.ipv_valid) u_h.model.hit("policing IPV");
    if (handle == BLOCK_HANDLE && psfp.blocked[handle]) u_h.model.hit("policing blocked stream");
    if (handle == RED_HANDLE && psfp.all_red[RED_METER]) u_h.model.hit("policing all frames red");
  endfunction

  // The model's outcome changes what the harness expects of the frame
  task automatic apply_outcome(int unsigned id, int handle, outcome_t outcome);
    tb_decision decision;
    bit found;
    decision_of(id, decision, found);
    if (!found) return;
    if (decision.stream != handle)
      u_h.fail($sformatf("frame %0d: stream %0d in the model, %0d at policing", id,
                         decision.stream, handle));
    if (decision.drop != DROP_NONE) return;
    if (outcome.drop != 0) begin
      foreach (decision.copies[p]) u_h.scoreboard.expected[p].delete(id);
      u_h.model.drop_decided(decision, outcome.drop);
      return;
    end
    if (outcome.ipv_valid) begin
      decision.tclass = outcome.ipv;
      expect_preemptable[id] = 1'b1;
    end
    if (outcome.yellow) begin
      yellow_frames++;
      foreach (decision.copies[p]) decision.copies[p].data[14][4] = 1'b1;
    end
  endtask

  // Frames of the gated stream leave on the lane of their class
  task automatic watch_egress();
    tb_frame frame;
    forever begin
      longint id;
      u_h.egress_tap.get(frame);
      id = frame.trailer_id();
      if (id < 0 || frame.port != GATED_TO || !stream_of_id.exists(int'(id))) continue;
      if (stream_of_id[int'(id)] != GATED_HANDLE) continue;
      if (expect_preemptable.exists(int'(id))) begin
        ipv_frames_seen++;
        if (frame.fragments == 0)
          u_h.fail($sformatf("frame %0d of IPV class %0d left on the express lane", id,
                             IPV_CLASS));
      end else begin
        express_frames_seen++;
        if (frame.fragments != 0)
          u_h.fail($sformatf("frame %0d of class 7 left on the preemptable lane", id));
      end
    end
  endtask

  // END OF RUN
  task automatic check_policing();
    logic [31:0] events_word;
    logic [31:0] irq_word;
    int handles[$] = '{RATE_HANDLE, SHARED_HANDLE, PAIR_HANDLE, PAIR_HANDLE + 1, BLOCK_HANDLE,
                       RED_HANDLE, GATED_HANDLE};
    for (int m = 0; m < N_MOTION; m++) handles.push_back(MOTION_HANDLE[m]);

    // Statistics: received, sent, drops by reason, the invariant and latency
    foreach (handles[i]) u_h.check_stream(handles[i]);

    // Only the streams that break their contract lose frames
    for (int m = 0; m < N_MOTION; m++)
      for (int r = 1; r < NUM_REASONS; r++)
        if (u_h.model.stream_drop[MOTION_HANDLE[m]][r] != 0)
          u_h.fail($sformatf("motion stream %0d lost %0d frames with reason %0d",
                             MOTION_HANDLE[m], u_h.model.stream_drop[MOTION_HANDLE[m]][r], r));
    expect_drops(RATE_HANDLE, DROP_SDU);
    expect_drops(RATE_HANDLE, DROP_METER);
    expect_drops(BLOCK_HANDLE, DROP_SDU);
    expect_drops(RED_HANDLE, DROP_METER);
    expect_drops(GATED_HANDLE, DROP_STREAM_GATE);
    if (u_h.model.stream_drop[GATED_HANDLE][DROP_SDU] != 0 ||
        u_h.model.stream_drop[GATED_HANDLE][DROP_METER] != 0)
      u_h.fail("the gated stream lost frames to its filter or meter");
    if (yellow_frames == 0) u_h.fail("no frame passed yellow");
    if (ipv_frames_seen == 0 || express_frames_seen == 0)
      u_h.fail($sformatf("gated stream: %0d frames of the IPV class and %0d of class 7 seen",
                         ipv_frames_seen, express_frames_seen));

    // Filter counters and meter tokens
    foreach (handles[i]) check_filter(handles[i]);
    for (int m = 1; m <= PAIR_METER; m++) if (psfp.cir.exists(m)) check_meter(m);

    // Events and the interrupt
    u_h.reg_read(PSFP_BASE + REG_PSFP_EVENTS, events_word);
    if (!events_word[0]) u_h.fail($sformatf("policing events %08h without the blocked event",
                                            events_word));
    u_h.reg_read(GLOBAL_BASE + REG_IRQ_STATUS, irq_word);
    if (!irq_word[IRQ_PSFP]) u_h.fail("no policing interrupt after a stream was blocked");
    if (protocol_errors != 0) u_h.fail($sformatf("%0d policing handshake errors", protocol_errors));
    $display("policing: %0d requests, %0d yellow frames passed, %0d checks next to a gate edge",
             requests, yellow_frames, edge_requests);
    $display("gated stream: %0d frames judged by the state before the last change", judged_before);
    if (judged_before == 0) u_h.fail("no gated frame was judged by the state before a change");
    $display("closest requests of one meter: %0d cycles apart", closest_meter_gap);
    $display("gated stream: %0d frames on the IPV class, %0d on class 7", ipv_frames_seen,
             express_frames_seen);
    $display("frames sent with DEI set: %0d", dei_in_frames);
  endtask

  function automatic void expect_drops(int handle, int reason);
    if (u_h.model.stream_drop[handle][reason] == 0)
      u_h.fail($sformatf("stream %0d: no drop with reason %0d in the run", handle, reason));
  endfunction

  task automatic check_filter(int handle);
    int status;
    int index;
    entry_t result;
    string names[5] = '{"matching", "passing", "not passing SDU", "not passing gate", "red"};
    u_h.table_command(TABLE_FILTER, OP_READ, handle, '0, status, index, result);
    if (status != STATUS_OK) begin
      u_h.fail($sformatf("filter %0d read: status %0d", handle, status));
      return;
    end
    for (int i = 0; i < 5; i++)
      if (longint'(result[64+32*i+:32]) != psfp.counter[handle][i])
        u_h.fail($sformatf("filter %0d %s: %0d, model %0d", handle, names[i],
                           result[64+32*i+:32], psfp.counter[handle][i]));
  endtask

  // Tokens read back in bytes with 12 fraction bits, as the last frame left them
  task automatic check_meter(int meter);
    int status;
    int index;
    entry_t result;
    u_h.table_command(TABLE_METER, OP_READ, meter, '0, status, index, result);
    if (status != STATUS_OK) begin
      u_h.fail($sformatf("meter %0d read: status %0d", meter, status));
      return;
    end
    if (result[191:160] != 32'(psfp.committed[meter] >>> 8) ||
        result[223:192] != 32'(psfp.excess[meter] >>> 8))
      u_h.fail($sformatf("meter %0d tokens %0d and %0d, model %0d and %0d", meter,
                         result[191:160], result[223:192], psfp.committed[meter] >>> 8,
                         psfp.excess[meter] >>> 8));
  endtask
end
