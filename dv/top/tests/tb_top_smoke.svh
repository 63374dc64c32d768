// One frame from port 0 to port 1 after programming.

if (1) begin : tb_top_smoke
  initial if (test_is("tb_top_smoke")) begin
    tb_frame frame;
    u_h.open_captures("tb_top_smoke");
    u_h.watchdog_cycles = 400_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.fdb_static(1, 48'h0200_0000_0001, mask_t'(1) << 1);

    frame = make_frame(48'h0200_0000_0001, 48'h0200_0000_0000, 64, u_h.new_id());
    u_h.send(0, frame);
    u_h.wait_drained(5000);
    if (u_h.egress_seen[1] != 1) u_h.fail($sformatf("%0d frames on port 1", u_h.egress_seen[1]));
    u_h.finish_test(1, 0);
  end
end
