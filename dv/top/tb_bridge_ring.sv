// Three drive bridges on a ring, with motion streams replicated both ways and a break.

module tb_bridge_ring;
  timeunit 1ns; timeprecision 1ps;

  localparam string TB_NAME = "tb_bridge_ring";
  localparam int N_NODES = 3;
  localparam real CORE_PERIOD_NS = 2.778;
  localparam int FRAMES = 120;
  localparam int HEALTHY = 40;  // frames before the first break
  localparam realtime FRAME_PERIOD = 3us;
  localparam int TICK_CYCLES = 36_000;  // 100 us
  localparam int LATENT_PERIOD = 1;
  localparam int FRAME_BYTES = 64;

  typedef byte unsigned bytes_t[$];

  logic clk = 1'b0;
  logic rst_n;
  always #(CORE_PERIOD_NS / 2.0) clk = !clk;

  // The reset falls at time 0, so that registers with an asynchronous reset
  // take it even when the simulator starts them from a random state.
  initial begin
    rst_n = 1'b1;
    #0.1ns;
    rst_n = 1'b0;
  end

  // RING WIRING
  // Link i joins port 1 of node i to port 0 of node i + 1, both ways, and
  // carries the sender's transmit clock. A cut link carries idle. A cut or a
  // repair takes effect only while the sender is idle, so that every copy
  // arrives whole or not at all and the statistics model stays exact.
  logic [N_NODES-1:0] tx_clk;
  logic [N_NODES-1:0][1:0] rx_clk;
  logic [N_NODES-1:0][1:0][7:0] txd;
  logic [N_NODES-1:0][1:0] tx_en;
  logic [N_NODES-1:0][1:0] tx_er;
  logic [N_NODES-1:0][1:0][7:0] rxd;
  logic [N_NODES-1:0][1:0] rx_dv;
  logic [N_NODES-1:0][1:0] rx_er;
  logic [N_NODES-1:0] cut = '0;

  for (genvar i = 0; i < N_NODES; i++) begin : g_link
    localparam int NEXT = (i + 1) % N_NODES;
    assign rx_clk[NEXT][0] = tx_clk[i];
    assign rx_clk[i][1] = tx_clk[NEXT];
    bit east_cut = 1'b0;
    bit west_cut = 1'b0;
    always @(negedge tx_clk[i]) begin
      if (!tx_en[i][1]) east_cut = cut[i];
      rxd[NEXT][0]   <= east_cut ? 8'h00 : txd[i][1];
      rx_dv[NEXT][0] <= east_cut ? 1'b0 : tx_en[i][1];
      rx_er[NEXT][0] <= east_cut ? 1'b0 : tx_er[i][1];
    end
    always @(negedge tx_clk[NEXT]) begin
      if (!tx_en[NEXT][0]) west_cut = cut[i];
      rxd[i][1]   <= west_cut ? 8'h00 : txd[NEXT][0];
      rx_dv[i][1] <= west_cut ? 1'b0 : tx_en[NEXT][0];
      rx_er[i][1] <= west_cut ? 1'b0 : tx_er[NEXT][0];
    end
  end

  // Transmit clocks 100 ppm apart
  tb_ring_node #(
      .NODE        (0),
      .TX_PERIOD_NS(8.0)
  ) node0 (
      .clk   (clk),
      .rst_n (rst_n),
      .rx_clk(rx_clk[0]),
      .rxd   (rxd[0]),
      .rx_dv (rx_dv[0]),
      .rx_er (rx_er[0]),
      .tx_clk(tx_clk[0]),
      .txd   (txd[0]),
      .tx_en (tx_en[0]),
      .tx_er (tx_er[0])
  );

  tb_ring_node #(
      .NODE        (1),
      .TX_PERIOD_NS(8.0008)
  ) node1 (
      .clk   (clk),
      .rst_n (rst_n),
      .rx_clk(rx_clk[1]),
      .rxd   (rxd[1]),
      .rx_dv (rx_dv[1]),
      .rx_er (rx_er[1]),
      .tx_clk(tx_clk[1]),
      .txd   (txd[1]),
      .tx_en (tx_en[1]),
      .tx_er (tx_er[1])
  );

  tb_ring_node #(
      .NODE        (2),
      .TX_PERIOD_NS(7.9992)
  ) node2 (
      .clk   (clk),
      .rst_n (rst_n),
      .rx_clk(rx_clk[2]),
      .rxd   (rxd[2]),
      .rx_dv (rx_dv[2]),
      .rx_er (rx_er[2]),
      .tx_clk(tx_clk[2]),
      .txd   (txd[2]),
      .tx_en (tx_en[2]),
      .tx_er (tx_er[2])
  );

  int errors = 0;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  initial begin
    #20ms;
    $fatal(1, "watchdog: test did not finish");
  end

  // FRAMES
  // The payload starts with the stream and the talker's frame number.
  function automatic bytes_t motion_frame(int k, int n);
    bytes_t frame;
    logic [47:0] destination;
    logic [47:0] source;
    destination = node0.stream_address(k);
    source = node0.station(k);
    for (int i = 5; i >= 0; i--) frame.push_back(destination[8*i+:8]);
    for (int i = 5; i >= 0; i--) frame.push_back(source[8*i+:8]);
    frame.push_back(8'h81);
    frame.push_back(8'h00);
    frame.push_back(8'({3'd6, 1'b0, 4'(node0.VID >> 8)}));
    frame.push_back(8'(node0.VID));
    frame.push_back(8'h88);
    frame.push_back(8'hB5);
    frame.push_back(8'(k));
    frame.push_back(8'(n >> 8));
    frame.push_back(8'(n));
    while (frame.size() < FRAME_BYTES) frame.push_back(8'(frame.size() * 5 + n));
    return frame;
  endfunction

  task automatic send_round(int n);
    node0.to_send.push_back(motion_frame(0, n));
    node1.to_send.push_back(motion_frame(1, n));
    node2.to_send.push_back(motion_frame(2, n));
  endtask

  // Frames an end station got, by stream and number; an R-tag, when the
  // copy still carries one, must hold the talker's number.
  int delivered[N_NODES][N_NODES][int];
  int strays[N_NODES];
  int tagged_copies;

  task automatic collect(input int node, ref bytes_t frames[$]);
    while (frames.size() != 0) begin
      bytes_t frame;
      int at;
      int k;
      int n;
      frame = frames.pop_front();
      at = 12;
      if (frame.size() > at + 4 && frame[at] == 8'h81 && frame[at+1] == 8'h00) at += 4;
      if (frame.size() > at + 6 && frame[at] == 8'hF1 && frame[at+1] == 8'hC1) begin
        int rtag;
        tagged_copies++;
        rtag = {frame[at+4], frame[at+5]};
        at += 6;
        k = frame[at+2];
        n = {frame[at+3], frame[at+4]};
        if (rtag != n)
          fail($sformatf("node %0d: stream %0d frame %0d with R-tag number %0d", node, k, n, rtag));
      end
      if (frame.size() < at + 5 || frame[at] != 8'h88 || frame[at+1] != 8'hB5) begin
        strays[node]++;
        continue;
      end
      k = frame[at+2];
      n = {frame[at+3], frame[at+4]};
      if (k >= N_NODES) begin
        strays[node]++;
        continue;
      end
      if (delivered[node][k].exists(n)) delivered[node][k][n]++;
      else delivered[node][k][n] = 1;
    end
  endtask

  task automatic collect_all();
    collect(0, node0.received);
    collect(1, node1.received);
    collect(2, node2.received);
  endtask

  // Every number up to count delivered exactly once to the listener, and
  // nothing of the stream anywhere else.
  task automatic check_delivery(input int count, input string when);
    collect_all();
    for (int node = 0; node < N_NODES; node++) begin
      for (int k = 0; k < N_NODES; k++) begin
        int listener;
        listener = node0.listener_of(k);
        for (int n = 0; n < count; n++) begin
          int times;
          times = delivered[node][k].exists(n) ? delivered[node][k][n] : 0;
          if (node == listener && times != 1)
            fail($sformatf(
                 "%s: listener node %0d got stream %0d frame %0d %0d times", when, node, k, n, times
                 ));
          if (node != listener && times != 0)
            fail($sformatf(
                 "%s: node %0d, not the listener, got stream %0d frame %0d", when, node, k, n));
        end
      end
      if (strays[node] != 0)
        fail($sformatf("%s: node %0d got %0d other frames", when, node, strays[node]));
    end
  endtask

  task automatic read_frer(input int node, input logic [19:0] offset, output logic [31:0] value);
    case (node)
      0: node0.rd(node0.FRER + offset, value, "FRER register");
      1: node1.rd(node1.FRER + offset, value, "FRER register");
      default: node2.rd(node2.FRER + offset, value, "FRER register");
    endcase
  endtask

  // Returning copies dropped at each talker, and latent errors at each listener
  task automatic check_frer(input int returns_low, input int returns_high, input bit latent,
                            input string when);
    for (int node = 0; node < N_NODES; node++) begin
      logic [31:0] loops[2];
      logic [31:0] discards[2];
      logic [31:0] latent_errors;
      logic [31:0] latent_last;
      read_frer(node, 'h100, loops[0]);
      read_frer(node, 'h104, loops[1]);
      read_frer(node, 'h180, discards[0]);
      read_frer(node, 'h184, discards[1]);
      read_frer(node, 'h014, latent_errors);
      read_frer(node, 'h018, latent_last);
      if (discards[0] != 0 || discards[1] != 0)
        fail($sformatf(
             "%s: node %0d dropped %0d and %0d frames in recovery, which must leave the relay copy",
             when,
             node,
             discards[0],
             discards[1]
             ));
      if (latent && latent_last !== 32'h8000_0000 + 32'((node + 1) % N_NODES))
        fail($sformatf(
             "%s: node %0d names record %08h in LATENT_LAST, expected sequence record %0d",
             when,
             node,
             latent_last,
             (node + 1) % N_NODES
             ));
      $display("%s: node %0d dropped %0d and %0d returning copies, %0d latent errors", when, node,
               loops[0], loops[1], latent_errors);
      if (loops[0] + loops[1] < returns_low || loops[0] + loops[1] > returns_high)
        fail($sformatf(
             "%s: node %0d dropped %0d returning copies, expected %0d to %0d",
             when,
             node,
             loops[0] + loops[1],
             returns_low,
             returns_high
             ));
      if (latent && latent_errors == 0)
        fail($sformatf("%s: node %0d found no latent error with a path down", when, node));
      if (!latent && latent_errors != 0)
        fail($sformatf(
             "%s: node %0d found %0d latent errors on a healthy ring", when, node, latent_errors));
    end
  endtask

  // Both individual records of a listener pass every number, so that
  // sequence recovery sees both paths.
  task automatic check_paths(input int count, input string when);
    for (int k = 0; k < N_NODES; k++) begin
      logic [31:0] counters[3][8];
      int handle;
      handle = node0.HANDLE_BASE + k;
      case (node0.listener_of(
          k
      ))
        0: begin
          node0.recovery_counters(node0.TABLE_FRER_IND, 2 * handle, counters[0]);
          node0.recovery_counters(node0.TABLE_FRER_IND, 2 * handle + 1, counters[1]);
          node0.recovery_counters(node0.TABLE_FRER_SEQ, k, counters[2]);
        end
        1: begin
          node1.recovery_counters(node1.TABLE_FRER_IND, 2 * handle, counters[0]);
          node1.recovery_counters(node1.TABLE_FRER_IND, 2 * handle + 1, counters[1]);
          node1.recovery_counters(node1.TABLE_FRER_SEQ, k, counters[2]);
        end
        default: begin
          node2.recovery_counters(node2.TABLE_FRER_IND, 2 * handle, counters[0]);
          node2.recovery_counters(node2.TABLE_FRER_IND, 2 * handle + 1, counters[1]);
          node2.recovery_counters(node2.TABLE_FRER_SEQ, k, counters[2]);
        end
      endcase
      $display("%s: stream %0d passed %0d on port 0, %0d on port 1, %0d in sequence, %0d discarded",
               when, k, counters[0][2], counters[1][2], counters[2][2], counters[2][3]);
      if (counters[0][2] != count || counters[1][2] != count || counters[2][2] != count ||
          counters[2][3] != count)
        fail($sformatf(
             "%s: stream %0d recovery counts %0d %0d %0d %0d, expected %0d each",
             when,
             k,
             counters[0][2],
             counters[1][2],
             counters[2][2],
             counters[2][3],
             count
             ));
    end
  endtask

  // A talker's own address stays on its host port.
  task automatic check_talker_entries();
    logic [10:0] ports;
    bit found;
    for (int node = 0; node < N_NODES; node++) begin
      case (node)
        0: node0.fdb_ports(node0.station(0), ports, found);
        1: node1.fdb_ports(node1.station(1), ports, found);
        default: node2.fdb_ports(node2.station(2), ports, found);
      endcase
      $display("node %0d: own station %s, ports %b", node, found ? "learned" : "not learned",
               ports);
      if (found && ports != 11'b100)
        fail($sformatf("node %0d: own station learned on ports %b", node, ports));
    end
  endtask

  // RING MONITORS
  // Every copy that reaches a ring port, decoded at the receive pins after
  // the cut, by node, stream and number.
  int arrived[N_NODES][N_NODES][int];
  int arrived_other[N_NODES];

  function automatic void note_arrival(input int node, input bytes_t octets);
    int at;
    int k;
    int n;
    at = 0;
    while (at < octets.size() && octets[at] == 8'h55) at++;
    if (at >= octets.size() || octets[at] != 8'hD5) begin
      $display("node %0d: %0d octets without a delimiter at %0t", node, octets.size(), $realtime);
      arrived_other[node]++;
      return;
    end
    at += 13;
    if (octets.size() > at + 4 && octets[at] == 8'h81 && octets[at+1] == 8'h00) at += 4;
    if (octets.size() > at + 6 && octets[at] == 8'hF1 && octets[at+1] == 8'hC1) at += 6;
    if (octets.size() < at + 9 || octets[at] != 8'h88 || octets[at+1] != 8'hB5 || octets[at+2] >= N_NODES)
    begin
      $display("node %0d: frame of %0d octets that is no motion copy at %0t: %p", node,
               octets.size(), $realtime, octets[0:(octets.size() > 40 ? 40 : octets.size() - 1)]);
      arrived_other[node]++;
      return;
    end
    k = octets[at+2];
    n = {octets[at+3], octets[at+4]};
    if (arrived[node][k].exists(n)) arrived[node][k][n]++;
    else arrived[node][k][n] = 1;
  endfunction

  for (genvar node = 0; node < N_NODES; node++) begin : g_monitor
    for (genvar port = 0; port < 2; port++) begin : g_port
      bytes_t octets;
      // Pins that start from a random state may blip before the reset ends
      always @(posedge rx_clk[node][port]) begin
        if (rst_n !== 1'b1) begin
          octets.delete();
        end else if (rx_dv[node][port] === 1'b1) begin
          octets.push_back(rxd[node][port]);
        end else if (octets.size() != 0) begin
          note_arrival(node, octets);
          octets.delete();
        end
      end
    end
  end

  // STATISTICS MODEL
  // Stream k has a record only at its talker and its listener, as stream
  // HANDLE_BASE + k. The talker takes every frame of its station with copy
  // count 2 (split onto both ring ports) and drops every copy that returns
  // round the ring as an FRER discard, with copy count 1 (the stream's ring
  // ports less the ingress port). The listener takes every arriving copy
  // with copy count 2 (the other ring port and its station), sends the first
  // copy of each number to its station and discards the other from it.
  localparam logic [19:0] STATS = 20'h06000;
  localparam int DROP_FRER = 6;

  typedef struct {
    longint received;
    longint forwarded;
    longint transmitted;
    longint dropped[11];
    longint copies;  // sum of the copy counts
  } stream_stats_t;

  function automatic stream_stats_t expected_stats(input int node, input int k, input int frames);
    stream_stats_t want;
    int copies;
    int numbers;
    int seen[int];
    want = '{default: 0};
    copies = 0;
    numbers = 0;
    seen = arrived[node][k];
    foreach (seen[n]) begin
      copies += seen[n];
      numbers++;
    end
    if (node == node0.talker_of(k)) begin
      want.received = frames + copies;
      want.forwarded = frames;
      want.transmitted = 2 * frames;
      want.dropped[DROP_FRER] = copies;
      want.copies = 2 * frames + copies;
    end else if (node == node0.listener_of(k)) begin
      want.received = copies;
      want.forwarded = copies;
      want.transmitted = copies + numbers;
      want.dropped[DROP_FRER] = copies - numbers;
      want.copies = 2 * copies;
    end
    return want;
  endfunction

  task automatic node_wr(input int node, input logic [19:0] addr, input logic [31:0] data,
                         input string what);
    case (node)
      0: node0.wr(addr, data, what);
      1: node1.wr(addr, data, what);
      default: node2.wr(addr, data, what);
    endcase
  endtask

  task automatic node_rd(input int node, input logic [19:0] addr, output logic [31:0] data,
                         input string what);
    case (node)
      0: node0.rd(addr, data, what);
      1: node1.rd(addr, data, what);
      default: node2.rd(addr, data, what);
    endcase
  endtask

  task automatic read_counter(input int node, input logic [11:0] offset, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    node_rd(node, STATS + 20'(offset), low, "statistics low word");
    node_rd(node, STATS + 20'(offset) + 20'h4, high, "statistics high word");
    value = {high, low};
  endtask

  // A snapshot of every node, then each stream record against the model and
  // against the invariant: copy counts equal copies sent plus copies dropped.
  task automatic check_statistics(input int frames, input string when);
    for (int node = 0; node < N_NODES; node++) begin
      logic [31:0] status;
      int polls;
      node_wr(node, STATS + 20'h008, 32'h2, "statistics STATUS");
      node_wr(node, STATS + 20'h004, 32'h1, "statistics COMMAND");
      polls = 0;
      do node_rd(node, STATS + 20'h008, status, "statistics STATUS");
      while (status[1] !== 1'b1 && ++polls < 1000);
      if (status[1] !== 1'b1) fail($sformatf("%s: node %0d snapshot not done", when, node));
      for (int k = 0; k < N_NODES; k++) begin
        stream_stats_t want;
        stream_stats_t seen;
        longint lat_count;
        longint lat_skipped;
        longint lat_min;
        longint lat_max;
        longint out;
        want = expected_stats(node, k, frames);
        seen = '{default: 0};
        node_wr(node, STATS + 20'h020, 32'(node0.HANDLE_BASE + k), "statistics SELECT");
        read_counter(node, 12'h100, seen.received);
        read_counter(node, 12'h108, seen.forwarded);
        read_counter(node, 12'h110, seen.transmitted);
        for (int r = 1; r <= 10; r++) read_counter(node, 12'(12'h180 + 8 * r), seen.dropped[r]);
        read_counter(node, 12'h118, lat_count);
        read_counter(node, 12'h120, lat_skipped);
        read_counter(node, 12'h128, lat_min);
        read_counter(node, 12'h130, lat_max);
        $display("%s: node %0d stream %0d received %0d forwarded %0d transmitted %0d FRER drops %0d",
                 when, node, k, seen.received, seen.forwarded, seen.transmitted,
                 seen.dropped[DROP_FRER]);
        if (seen.received != want.received || seen.forwarded != want.forwarded ||
            seen.transmitted != want.transmitted)
          fail($sformatf(
               "%s: node %0d stream %0d received %0d forwarded %0d transmitted %0d, expected %0d %0d %0d",
               when, node, k, seen.received, seen.forwarded, seen.transmitted, want.received,
               want.forwarded, want.transmitted));
        out = seen.transmitted;
        for (int r = 1; r <= 10; r++) begin
          out += seen.dropped[r];
          if (seen.dropped[r] != want.dropped[r])
            fail($sformatf("%s: node %0d stream %0d dropped[%0d] %0d, expected %0d", when, node, k,
                           r, seen.dropped[r], want.dropped[r]));
        end
        if (out != want.copies)
          fail($sformatf("%s: node %0d stream %0d sent plus dropped %0d, copy counts sum to %0d",
                         when, node, k, out, want.copies));
        if (lat_count != seen.transmitted || lat_skipped != 0)
          fail($sformatf("%s: node %0d stream %0d latency count %0d skipped %0d, sent %0d", when,
                         node, k, lat_count, lat_skipped, seen.transmitted));
        if (lat_count != 0 && (lat_min == 0 || lat_min > lat_max))
          fail($sformatf("%s: node %0d stream %0d latency min %0d max %0d", when, node, k,
                         lat_min, lat_max));
      end
      if (arrived_other[node] != 0)
        fail($sformatf("%s: node %0d received %0d frames that are no motion copies", when, node,
                       arrived_other[node]));
    end
  endtask

  // MAIN
  initial begin
    #1ns;
    repeat (30) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    fork
      node0.configure(TICK_CYCLES, LATENT_PERIOD);
      node1.configure(TICK_CYCLES, LATENT_PERIOD);
      node2.configure(TICK_CYCLES, LATENT_PERIOD);
    join

    // healthy ring
    for (int n = 0; n < HEALTHY; n++) begin
      send_round(n);
      #(FRAME_PERIOD);
    end
    #(TICK_CYCLES * CORE_PERIOD_NS * 1ns);
    check_delivery(HEALTHY, "healthy ring");
    check_paths(HEALTHY, "healthy ring");
    check_frer(2 * HEALTHY, 2 * HEALTHY, 1'b0, "healthy ring");
    check_statistics(HEALTHY, "healthy ring");
    check_talker_entries();

    // link 1 broken, then restored; later link 0 broken for a short time
    for (int n = HEALTHY; n < FRAMES; n++) begin
      if (n == HEALTHY + 3) cut[1] = 1'b1;
      if (n == HEALTHY + 40) cut[1] = 1'b0;
      if (n == HEALTHY + 60) cut[0] = 1'b1;
      if (n == HEALTHY + 66) cut[0] = 1'b0;
      send_round(n);
      #(FRAME_PERIOD);
    end
    #(TICK_CYCLES * CORE_PERIOD_NS * 1ns);
    check_delivery(FRAMES, "after the breaks");
    check_frer(2 * (FRAMES - 40 - 6 - 4), 2 * FRAMES, 1'b1, "after the breaks");
    check_statistics(FRAMES, "after the breaks");
    check_talker_entries();
    $display("%0d copies reached an end station with their R-tag", tagged_copies);

    $display("%0d errors", errors + node0.errors + node1.errors + node2.errors);
    if (errors + node0.errors + node1.errors + node2.errors == 0) $display("PASS %s", TB_NAME);
    else $fatal(1, "FAIL %s", TB_NAME);
    $finish;
  end

endmodule
