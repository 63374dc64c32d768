// VLAN membership, PVID, ingress filtering, and tagging and untagging at egress.

if (1) begin : tb_top_vlan
  localparam mask_t MEMBERS_10 = 11'b000_0000_0111 | 11'b001_0000_0000;  // ports 0, 1, 2, 8
  localparam mask_t UNTAGGED_10 = 11'b000_0000_0001;  // port 0
  localparam mask_t MEMBERS_20 = 11'b010_0011_0000;  // ports 4, 5, 9
  localparam mask_t UNTAGGED_20 = 11'b000_0010_0000;  // port 5

  initial if (test_is("tb_top_vlan")) begin
    u_h.open_captures("tb_top_vlan");
    u_h.watchdog_cycles = 2_000_000;
    u_h.release_all_resets();
    u_h.open_switch();
    u_h.vlan_set(10, MEMBERS_10, UNTAGGED_10);
    u_h.vlan_set(20, MEMBERS_20, UNTAGGED_20);
    u_h.port_vlan(0, 10, 1'b1);
    u_h.port_vlan(5, 20, 1'b1);
    u_h.port_vlan(1, 1, 1'b1);
    u_h.port_vlan(9, 1, 1'b0);

    // Untagged from port 0 floods VLAN 10, tagged on 1, 2 and 8
    repeat (4) u_h.send(0, make_frame(BROADCAST, u_h.station(0), random_length(), u_h.new_id()));

    // Tagged VID 10 from port 8 leaves port 0 untagged and ports 1 and 2 tagged
    repeat (4)
    u_h.send(
        8, make_frame(
        BROADCAST, u_h.station(8), random_length(64), u_h.new_id(), 1'b1, 10, 3'(u_h.new_id() % 8)
        ));

    // Priority-tagged from port 5 is classified to its PVID 20
    repeat (3)
    u_h.send(5, make_frame(BROADCAST, u_h.station(5), random_length(64), u_h.new_id(), 1'b1, 0, 5));

    // Port 1 is not a member of VLAN 20 and filters on ingress
    repeat (3) u_h.send(1, make_frame(BROADCAST, u_h.station(1), 80, u_h.new_id(), 1'b1, 20, 1));

    // VID 30 has no members at all
    repeat (2) u_h.send(9, make_frame(BROADCAST, u_h.station(9), 80, u_h.new_id(), 1'b1, 30, 1));

    u_h.wait_drained();
    u_h.check_port_drops(1, DROP_FILTER, 3);
    u_h.finish_test(4 * 3 + 4 * 3 + 3 * 2);
  end

  function automatic int random_length(int min_length = 60);
    return u_h.random_length(min_length, 1514);
  endfunction
end
