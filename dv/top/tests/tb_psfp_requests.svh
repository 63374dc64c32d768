  // POLICING REGISTERS AND TABLES
  localparam logic [19:0] PSFP_BASE = 20'h0_9000;
  localparam int TABLE_FILTER = 8'h18;
  localparam int TABLE_METER = 8'h19;
  localparam int TABLE_GATE = 8'h1A;
  localparam int DROP_SDU = 3;
  localparam int DROP_STREAM_GATE = 4;
  localparam int DROP_METER = 5;

  // POLICING REQUESTS
  // Frames are matched to the requests seen at policing in the order sent,
  // per stream.
  int unsigned sent_ids[int][$];

  function automatic longint time_ns(mtn_pkg::ptp_time_t t);
    return longint'(t.sec) * 1_000_000_000 + longint'(t.ns);
  endfunction

  // The next request and its frame. A request of a stream with no frame
  // waiting is an error and is passed over.
  task automatic next_request(output psfp_event_t seen, output int handle, output int unsigned id);
    forever begin
      events.get(seen);
      handle = int'(seen.req.stream);
      if (sent_ids.exists(handle) && sent_ids[handle].size() != 0) break;
      u_h.fail($sformatf("policing request for stream %0d, which has no frame waiting", handle));
    end
    id = sent_ids[handle].pop_front();
  endtask

  // The model's decision of a frame, which it takes at the frame's last byte
  task automatic decision_of(input int unsigned id, output tb_decision decision, output bit found);
    for (int i = 0; i < 1000 && !u_h.scoreboard.decisions.exists(id); i++) u_h.wait_cycles(1);
    found = u_h.scoreboard.decisions.exists(id);
    if (!found) u_h.fail($sformatf("frame %0d reached policing before its last byte was seen", id));
    else decision = u_h.scoreboard.decisions[id];
  endtask

  task automatic check_all_requested();
    foreach (sent_ids[handle])
      if (sent_ids[handle].size() != 0)
        u_h.fail($sformatf("stream %0d: %0d frames never reached policing", handle,
                           sent_ids[handle].size()));
  endtask
