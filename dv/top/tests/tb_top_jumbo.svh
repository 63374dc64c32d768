// 9,000-byte frames into a GMII and an XGMII port under traffic: cut, counted as oversize and dropped, with the frames around them delivered.

if (1) begin : tb_top_jumbo
  localparam logic [11:0] REG_PORT_MAX_LENGTH = 12'h004;
  localparam logic [11:0] REG_PORT_RX_OVERSIZE = 12'h118;
  localparam int GMII_PORT = 2;
  localparam int XGMII_PORT = 8;
  localparam int JUMBO_PORTS[2] = '{GMII_PORT, XGMII_PORT};

  int oversize_sent[N_LINE];

  function automatic int partner_of(int port);
    if (port >= N_GMII) return (port == N_GMII) ? N_GMII + 1 : N_GMII;
    return (port + 3) % N_GMII;
  endfunction

  // Frames around each long one: normal ones before and after, and lengths
  // at the limit and just past it. The capture decoder takes frames of up to
  // 1,522 bytes, so a frame at the XGMII port's limit of 2,048 is not sent.
  task automatic jumbo_sequence(int port, int limit);
    int at_limit = (limit > 1522) ? 1514 : limit - 4;
    int lengths[$] = '{9000, at_limit, limit - 3, 9000, 60, 9000, at_limit, 9000};
    foreach (lengths[i]) begin
      repeat (3)
        u_h.send(port, make_frame(u_h.station(partner_of(port)), u_h.station(port),
                                  u_h.random_length(), u_h.new_id()));
      u_h.send(port, make_frame(u_h.station(partner_of(port)), u_h.station(port), lengths[i],
                                u_h.new_id()));
      if (lengths[i] + 4 > limit) oversize_sent[port]++;
    end
    repeat (3)
      u_h.send(port, make_frame(u_h.station(partner_of(port)), u_h.station(port),
                                u_h.random_length(), u_h.new_id()));
  endtask

  // Background on every other port
  task automatic background(int frames);
    for (int p = 0; p < N_LINE; p++)
      if (p != GMII_PORT && p != XGMII_PORT)
        repeat (is_xgmii(p) ? 10 * frames : frames)
          u_h.send(p, make_frame(u_h.station(partner_of(p)), u_h.station(p), u_h.random_length(),
                                 u_h.new_id()));
  endtask

  initial if (test_is("tb_top_jumbo")) begin
    int status;
    logic [31:0] value;
    u_h.open_captures("tb_top_jumbo");
    u_h.watchdog_cycles = 2_000_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.learning_set(1'b0);
    for (int p = 0; p < N_LINE; p++) begin
      u_h.fdb_static(1, u_h.station(p), mask_t'(1) << p);
      u_h.stream_add(p, u_h.station(partner_of(p)), 1, 1'b0, status);
      if (status != STATUS_OK) u_h.fail($sformatf("stream %0d refused", p));
    end

    // The XGMII port takes the largest limit, which a larger write sets
    u_h.reg_write(port_base(XGMII_PORT) + REG_PORT_MAX_LENGTH, 32'd9600);
    u_h.reg_read(port_base(XGMII_PORT) + REG_PORT_MAX_LENGTH, value);
    if (value[13:0] != 14'd2048)
      u_h.fail($sformatf("port %0d: MAX_LENGTH reads %0d after a write of 9,600", XGMII_PORT,
                         value[13:0]));
    u_h.model.max_length[XGMII_PORT] = 2048;

    fork
      background(12);
      jumbo_sequence(GMII_PORT, 1522);
      jumbo_sequence(XGMII_PORT, 2048);
    join
    u_h.wait_drained();

    foreach (JUMBO_PORTS[i]) begin
      automatic int port = JUMBO_PORTS[i];
      u_h.reg_read(port_base(port) + REG_PORT_RX_OVERSIZE, value);
      $display("port %0d: %0d frames over the limit sent, RX_OVERSIZE %0d", port,
               oversize_sent[port], value);
      if (value != 32'(oversize_sent[port]))
        u_h.fail($sformatf("port %0d: RX_OVERSIZE %0d, %0d frames over the limit sent", port, value,
                           oversize_sent[port]));
    end
    for (int p = 0; p < N_LINE; p++) u_h.check_stream(p);
    u_h.finish_test(N_LINE * 10);
  end
end
