// Yellow frames of a scheduled class are refused reserve cells when the shared pool is empty.

if (1) begin : tb_top_psfp_yellow
  import tb_psfp_probe_pkg::*;

`include "tb_psfp_requests.svh"

  localparam logic [11:0] REG_STORE_FREE_CELLS = 12'h004;
  localparam logic [11:0] REG_STORE_CELL_POOL_USED = 12'h018;
  localparam logic [11:0] REG_STORE_DROPS = 12'h100;
  localparam int STORE_DROPS_CONGESTION = 4;

  localparam int VID = 10;
  localparam int N_STREAMS = 2;
  localparam int HANDLE[N_STREAMS] = '{50, 51};
  localparam int FROM[N_STREAMS] = '{0, 8};
  localparam int TO[N_STREAMS] = '{4, 5};
  localparam int METER[N_STREAMS] = '{12, 13};
  localparam int FRAMES = 60;

  bit sent_dei[int unsigned];
  int green[N_STREAMS];
  int yellow[N_STREAMS];
  int answer_errors;

  initial if (test_is("tb_top_psfp_yellow")) probe_on = 1'b1;

  initial if (test_is("tb_top_psfp_yellow")) begin
    logic [31:0] free_before;
    logic [31:0] value;
    u_h.open_captures("tb_top_psfp_yellow");
    u_h.watchdog_cycles = 1_000_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    u_h.vlan_set(VID, {1'b0, {N_LINE{1'b1}}}, '0);

    // Class 7 has its reserves and the shared pool is empty, so only the
    // reserves hold cells
    u_h.reserve_class7(24, 32);
    u_h.reg_write(STORE_BASE + REG_STORE_CELL_POOL, 32'd0);
    for (int s = 0; s < N_STREAMS; s++) configure(s);
    u_h.reg_read(STORE_BASE + REG_STORE_FREE_CELLS, free_before);

    fork
      follow_requests();
    join_none
    fork
      talker(0);
      talker(1);
    join
    u_h.wait_drained();
    u_h.wait_cycles(100);

    // Every yellow frame dropped as congestion and counted once per frame
    for (int s = 0; s < N_STREAMS; s++) begin
      u_h.check_stream(HANDLE[s]);
      u_h.reg_read(STORE_BASE + REG_STORE_DROPS + 12'(32 * FROM[s] + 4 * STORE_DROPS_CONGESTION),
                   value);
      if (value != 32'(yellow[s]))
        u_h.fail($sformatf("port %0d: DROPS congestion %0d, %0d yellow frames", FROM[s], value,
                           yellow[s]));
      if (green[s] == 0 || yellow[s] == 0)
        u_h.fail($sformatf("stream %0d: %0d green and %0d yellow frames", HANDLE[s], green[s],
                           yellow[s]));
      $display("stream %0d: %0d green frames delivered, %0d yellow frames refused", HANDLE[s],
               green[s], yellow[s]);
    end
    u_h.reg_read(STORE_BASE + REG_STORE_CELL_POOL_USED, value);
    if (value != 0) u_h.fail($sformatf("%0d cells charged to the pool after the run", value));
    u_h.reg_read(STORE_BASE + REG_STORE_FREE_CELLS, value);
    if (value != free_before)
      u_h.fail($sformatf("%0d free cells after the run, %0d before", value, free_before));
    if (answer_errors != 0) u_h.fail($sformatf("%0d policing answers not as expected", answer_errors));
    if (protocol_errors != 0) u_h.fail($sformatf("%0d policing handshake errors", protocol_errors));
    u_h.finish_test(FRAMES / 4);
  end

  // A color-aware meter with room to spare, so that a frame is yellow
  // exactly when it arrives with DEI set
  task automatic configure(int s);
    int status;
    int index;
    entry_t data = '0;
    logic [47:0] station = u_h.station(TO[s], 8'h58 + s);
    u_h.fdb_static(VID, station, mask_t'(1) << TO[s]);
    u_h.stream_add(HANDLE[s], station, VID, 1'b0, status);
    if (status != STATUS_OK) u_h.fail($sformatf("stream %0d refused (%0d)", HANDLE[s], status));
    data[23:0] = 24'(int'(400.0e6 / 360.0e6 * 1048576.0));
    data[55:32] = data[23:0];
    data[83:64] = 20'd60000;
    data[115:96] = 20'd60000;
    data[129] = 1'b1;
    u_h.table_expect_ok(TABLE_METER, OP_WRITE, METER[s], data, index);
    data = '0;
    data[31] = 1'b1;
    data[47:40] = 8'(METER[s]);
    data[48] = 1'b1;
    u_h.table_expect_ok(TABLE_FILTER, OP_WRITE, HANDLE[s], data, index);
    sent_ids[HANDLE[s]] = {};
  endtask

  task automatic talker(int s);
    repeat (FRAMES) begin
      tb_frame frame = make_frame(u_h.station(TO[s], 8'h58 + s), u_h.station(FROM[s], 1),
                                  u_h.random_length(64, 400), u_h.new_id(), 1'b1, 12'(VID), 3'd7);
      bit dei = $urandom_range(2) == 0;
      frame.data[14][4] = dei;
      sent_dei[frame.id] = dei;
      sent_ids[HANDLE[s]].push_back(frame.id);
      u_h.send(FROM[s], frame);
      #($urandom_range(6000, 3000) * 1ns);
    end
  endtask

  // A yellow answer makes the frame a congestion drop of its whole copy count
  task automatic follow_requests();
    psfp_event_t seen;
    forever begin
      int handle;
      int unsigned id;
      int s;
      tb_decision decision;
      bit found;
      next_request(seen, handle, id);
      s = handle == HANDLE[0] ? 0 : 1;
      if (int'(seen.res.drop) != 0 || seen.res.ipv_valid || seen.res.drop_eligible != sent_dei[id])
      begin
        answer_errors++;
        $error("frame %0d with DEI %0d: answer drop %0d yellow %0d", id, sent_dei[id],
               seen.res.drop, seen.res.drop_eligible);
      end
      decision_of(id, decision, found);
      if (!found) continue;
      if (sent_dei[id]) begin
        yellow[s]++;
        foreach (decision.copies[p]) u_h.scoreboard.expected[p].delete(id);
        u_h.model.drop_decided(decision, DROP_CONGESTION);
        u_h.model.hit("policing yellow frame refused reserve cells");
      end else green[s]++;
    end
  endtask
end
