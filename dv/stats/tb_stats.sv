// Unit testbench of the statistics unit against a reference model of the specified counters.

`timescale 1ns / 1ps

module tb_stats
  import mtn_pkg::*;
#(
    parameter int unsigned N_LINE_PORTS = 10,
    parameter int unsigned N_STREAMS = 32,
    parameter string TEST_NAME = "tb_stats"
);

  localparam int unsigned N_RECORDS = N_STREAMS + N_LINE_PORTS + 1;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam longint unsigned MASK48 = (64'd1 << 48) - 1;
  localparam longint unsigned MASK56 = (64'd1 << 56) - 1;

  // REGISTER OFFSETS (from the specification)
  localparam logic [11:0] CONTROL = 12'h000;
  localparam logic [11:0] COMMAND = 12'h004;
  localparam logic [11:0] STATUS = 12'h008;
  localparam logic [11:0] SNAP_COUNT = 12'h00C;
  localparam logic [11:0] SNAP_NS = 12'h010;
  localparam logic [11:0] SNAP_SEC_LO = 12'h014;
  localparam logic [11:0] SNAP_SEC_HI = 12'h018;
  localparam logic [11:0] SELECT = 12'h020;
  localparam logic [11:0] GEOMETRY = 12'h024;
  localparam logic [11:0] RECEIVED = 12'h100;
  localparam logic [11:0] FORWARDED = 12'h108;
  localparam logic [11:0] TRANSMITTED = 12'h110;
  localparam logic [11:0] LAT_COUNT = 12'h118;
  localparam logic [11:0] LAT_SKIPPED = 12'h120;
  localparam logic [11:0] LAT_MIN = 12'h128;
  localparam logic [11:0] LAT_MAX = 12'h130;
  localparam logic [11:0] LAT_SUM = 12'h138;
  localparam logic [11:0] LAT_AVG = 12'h140;
  localparam logic [11:0] DROPPED = 12'h180;

  // CLOCK, RESET, TIME
  logic clk = 1'b0;
  logic rst_n;
  longint unsigned cycle = 0;
  ptp_time_t now;

  always #1.389 clk = !clk;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
  end

  // Time runs at 2.75 ns a cycle; the tests only need it monotonic and known.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
      now.sec <= 48'd7;
      now.ns <= 30'd999_000_000;
    end else if (now.ns + 30'd3 >= 30'(NS_PER_SEC)) begin
      now.ns  <= now.ns + 30'd3 - 30'(NS_PER_SEC);
      now.sec <= now.sec + 1;
    end else begin
      now.ns <= now.ns + 30'd3;
    end
  end

  // DUT
  logic iev_valid = 1'b0;
  stat_event_t iev = '0;
  logic eev_valid = 1'b0;
  stat_event_t eev = '0;
  logic eev_ready;
  tbl_req_t tbl_req = '0;
  tbl_rsp_t tbl_rsp;
  reg_req_t reg_req = '0;
  reg_rsp_t reg_rsp;
  logic irq_snapshot;
  logic init_done;

  mtn_stats #(
      .N_LINE_PORTS(N_LINE_PORTS),
      .N_STREAMS   (N_STREAMS)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .now_i         (now),
      .iev_valid_i   (iev_valid),
      .iev_i         (iev),
      .eev_valid_i   (eev_valid),
      .eev_i         (eev),
      .eev_ready_o   (eev_ready),
      .tbl_req_i     (tbl_req),
      .tbl_rsp_o     (tbl_rsp),
      .reg_req_i     (reg_req),
      .reg_rsp_o     (reg_rsp),
      .irq_snapshot_o(irq_snapshot),
      .init_done_o   (init_done)
  );

  // REFERENCE MODEL
  typedef struct {
    longint unsigned received;
    longint unsigned forwarded;
    longint unsigned transmitted;
    longint unsigned dropped[NUM_DROP_REASONS];
    longint unsigned lat_count;
    longint unsigned lat_skipped;
    longint unsigned lat_min;
    longint unsigned lat_max;
    longint unsigned lat_sum;
  } model_record_t;

  model_record_t live[N_RECORDS];
  model_record_t shadow[N_RECORDS];
  int errors = 0;

  function automatic void clear_record(ref model_record_t r);
    r.received = 0;
    r.forwarded = 0;
    r.transmitted = 0;
    foreach (r.dropped[i]) r.dropped[i] = 0;
    r.lat_count = 0;
    r.lat_skipped = 0;
    r.lat_min = 0;
    r.lat_max = 0;
    r.lat_sum = 0;
  endfunction

  function automatic int record_of(stat_event_t e);
    return e.stream_valid ? int'(e.stream) : int'(N_STREAMS) + int'(e.port);
  endfunction

  // Latency as specified: seconds difference modulo 2^16 times 1e9 plus
  // the nanosecond difference, taken modulo 2^48.
  function automatic longint unsigned latency_of(stat_event_t e);
    longint signed seconds;
    longint signed nanoseconds;
    seconds = longint'((e.egress_ts.sec - e.ingress_ts.sec) & 16'hFFFF);
    nanoseconds = longint'(e.egress_ts.ns) - longint'(e.ingress_ts.ns);
    return longint'(seconds * 1_000_000_000 + nanoseconds) & MASK48;
  endfunction

  function automatic void model_apply(stat_event_t e);
    int r;
    longint unsigned sample;
    r = record_of(e);
    unique case (e.kind)
      STAT_INGRESS: begin
        live[r].received++;
        if (e.reason == DROP_NONE && e.copies > 0) live[r].forwarded++;
        if (e.reason != DROP_NONE) live[r].dropped[e.reason] += e.dropped;
        live[r].dropped[DROP_CONGESTION] += e.refused;
        live[r].dropped[DROP_FRER] += e.removed;
      end
      STAT_SENT: begin
        live[r].transmitted++;
        if (e.reason == DROP_PORT_RESET) begin
          // egress time lost in a tx reset: no sample, not skipped
        end else if (e.ingress_ts.epoch == e.egress_ts.epoch) begin
          sample = latency_of(e);
          if (live[r].lat_count == 0 || sample < live[r].lat_min) live[r].lat_min = sample;
          if (live[r].lat_count == 0 || sample > live[r].lat_max) live[r].lat_max = sample;
          live[r].lat_count++;
          live[r].lat_sum = (live[r].lat_sum + sample) & MASK56;
        end else begin
          live[r].lat_skipped++;
        end
      end
      STAT_EGRESS_DROP: live[r].dropped[e.reason]++;
      default: $error("bad event kind in the testbench");
    endcase
  endfunction

  function automatic void model_snapshot(bit clear);
    for (int r = 0; r < N_RECORDS; r++) begin
      shadow[r] = live[r];
      if (clear) clear_record(live[r]);
    end
  endfunction

  // EVENT GENERATOR
  bit traffic_on = 1'b0;
  int burst_left = 0;
  int quiet_left = 0;
  logic [15:0] epoch_base = 16'h0100;
  int hot_streams[3] = '{3, 5, 6};

  function automatic stream_t pick_stream();
    if ($urandom_range(0, 9) < 7) return stream_t'(hot_streams[$urandom_range(0, 2)]);
    return stream_t'($urandom_range(0, N_STREAMS - 1));
  endfunction

  function automatic ts_t random_ts();
    ts_t t;
    t.epoch = epoch_base;
    t.sec = 16'($urandom());
    t.ns = 30'($urandom_range(0, NS_PER_SEC - 1));
    return t;
  endfunction

  function automatic void set_times(ref stat_event_t e);
    longint unsigned latency_ns;
    longint unsigned total;
    e.ingress_ts = random_ts();
    unique case ($urandom_range(
        0, 9
    ))
      0, 1, 2, 3, 4: latency_ns = $urandom_range(100, 100_000);
      5: latency_ns = NS_PER_SEC - 30'(e.ingress_ts.ns) + $urandom_range(0, 5000);  // next second
      6:
      latency_ns = longint'($urandom_range(0, 65535)) * NS_PER_SEC +
          $urandom_range(0, NS_PER_SEC - 1);
      7: latency_ns = 0;
      default: latency_ns = $urandom_range(0, 3_000_000);
    endcase
    total = longint'(e.ingress_ts.ns) + latency_ns;
    e.egress_ts.epoch = e.ingress_ts.epoch;
    e.egress_ts.sec = 16'(e.ingress_ts.sec + 16'(total / NS_PER_SEC));
    e.egress_ts.ns = 30'(total % NS_PER_SEC);
    // a few samples with the egress time before the ingress time
    if ($urandom_range(0, 49) == 0) begin
      e.egress_ts.sec = e.ingress_ts.sec;
      e.egress_ts.ns  = 30'($urandom_range(0, NS_PER_SEC - 1));
    end
    if ($urandom_range(0, 9) == 0)
      e.egress_ts.epoch = e.ingress_ts.epoch + 16'(1 + $urandom_range(0, 2));
  endfunction

  function automatic stat_event_t random_event(bit ingress);
    stat_event_t e;
    e = '0;
    e.stream_valid = $urandom_range(0, 9) != 0;
    e.stream = pick_stream();
    e.port = port_t'(($urandom_range(0, 3) == 0) ? $urandom_range(0, N_LINE_PORTS) : 1);
    if (ingress) begin
      e.kind = STAT_INGRESS;
      e.reason = ($urandom_range(0, 1) == 0) ? DROP_NONE : drop_reason_e'($urandom_range(1, 10));
      // A kept frame has enqueued, refused and removed copies. A frame
      // dropped whole counts its copies under its reason, and the counts of
      // up to 15 reach past the 11 copies that commit gives a frame.
      if (e.reason == DROP_NONE) begin
        e.copies = 4'($urandom_range(0, 11));
      end else begin
        e.dropped = ($urandom_range(0, 7) == 0) ? 4'd15 : 4'($urandom_range(1, 11));
      end
      e.refused = ($urandom_range(0, 3) == 0) ? 4'($urandom_range(0, 15)) : 4'd0;
      e.removed = ($urandom_range(0, 3) == 0) ? 4'($urandom_range(0, 15)) : 4'd0;
    end else if ($urandom_range(0, 3) == 0) begin
      e.kind   = STAT_EGRESS_DROP;
      e.reason = drop_reason_e'($urandom_range(1, 10));
    end else begin
      e.kind = STAT_SENT;
      set_times(e);
      // a copy whose tx record was lost, with either epoch
      if ($urandom_range(0, 15) == 0) e.reason = DROP_PORT_RESET;
    end
    return e;
  endfunction

  // Bursts at the full rate of both inputs, then gaps long enough to drain
  // them, so every distance between two events of one record occurs. With
  // long bursts the egress input fills and its ready falls.
  //
  // The egress sender behaves as the specification allows: it starts an
  // event only while ready is high, and an event started on the slow path
  // arrives two cycles later, ahead of the fast path in its cycle.
  bit long_bursts = 1'b0;
  logic slow_valid_q = 1'b0;
  stat_event_t slow_event_q;
  int unsigned ready_low_cycles = 0;
  int unsigned events_after_fall = 0;

  always_ff @(posedge clk) begin
    logic want_ingress;
    logic want_egress;
    logic slow_start;
    logic fast_start;
    want_ingress = 1'b0;
    want_egress  = 1'b0;
    if (traffic_on) begin
      if (burst_left > 0) begin
        burst_left <= burst_left - 1;
        want_egress  = 1'b1;
        want_ingress = !iev_valid;
      end else if (quiet_left > 0) begin
        quiet_left <= quiet_left - 1;
        want_egress  = $urandom_range(0, 7) == 0;
        want_ingress = !iev_valid && ($urandom_range(0, 7) == 0);
      end else begin
        burst_left <= long_bursts ? $urandom_range(50, 400) : $urandom_range(1, 12);
        quiet_left <= $urandom_range(16, 30);
      end
    end
    slow_start = want_egress && eev_ready && ($urandom_range(0, 3) == 0);
    fast_start = want_egress && eev_ready && !slow_valid_q && !slow_start;
    iev_valid <= want_ingress;
    iev <= want_ingress ? random_event(1'b1) : stat_event_t'('0);
    eev_valid <= slow_valid_q || fast_start;
    eev <= slow_valid_q ? slow_event_q : (fast_start ? random_event(1'b0) : stat_event_t'('0));
    slow_valid_q <= slow_start;
    slow_event_q <= slow_start ? random_event(1'b0) : stat_event_t'('0);
    if (rst_n && !eev_ready) ready_low_cycles++;
    if (rst_n && !eev_ready && eev_valid) events_after_fall++;
  end

  // MODEL UPDATE AND SNAPSHOT INSTANT
  // A command snapshot contains the events presented before the cycle in
  // which its write is answered. A timed snapshot contains those presented
  // up to the cycle after the first cycle with now at or past its time.
  bit pending_clear = 1'b0;
  bit timed_armed = 1'b0;
  bit timed_clear = 1'b0;
  ptp_time_t timed_at;
  bit timed_reached = 1'b0;
  bit timed_after_sweep = 1'b0;  // armed with its time past while a sweep runs
  int model_snapshots = 0;
  int irq_pulses = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (reg_rsp.ready && reg_req.write && reg_req.addr[11:0] == COMMAND && reg_req.wdata[0] &&
          !reg_rsp.error) begin
        model_snapshot(pending_clear);
        model_snapshots++;
      end
      if (iev_valid) model_apply(iev);
      if (eev_valid) model_apply(eev);
      if (timed_reached) begin
        model_snapshot(timed_clear);
        model_snapshots++;
        timed_reached = 1'b0;
        timed_armed   = 1'b0;
      end
      if (timed_armed && (timed_after_sweep ? irq_snapshot :
                          ({now.sec, now.ns} >= {timed_at.sec, timed_at.ns}))) begin
        timed_reached = 1'b1;
      end
      if (irq_snapshot) irq_pulses++;
    end
  end

  // REGISTER ACCESS
  task automatic reg_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    @(posedge clk);
    reg_req.valid <= 1'b1;
    reg_req.write <= write;
    reg_req.addr  <= {4'h0, addr};
    reg_req.wdata <= wdata;
    reg_req.wstrb <= 4'hF;
    do @(posedge clk); while (!reg_rsp.ready);
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
    reg_req.valid <= 1'b0;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] wdata,
                           input bit expect_error = 0);
    logic [31:0] unused;
    bit error;
    reg_access(1'b1, addr, wdata, unused, error);
    if (error != expect_error)
      $error("write 0x%03h: error %0d, expected %0d", addr, error, expect_error);
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] rdata,
                          input bit expect_error = 0);
    bit error;
    reg_access(1'b0, addr, 32'h0, rdata, error);
    if (error != expect_error)
      $error("read 0x%03h: error %0d, expected %0d", addr, error, expect_error);
  endtask

  task automatic read_field(input logic [11:0] addr, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(addr, low);
    reg_read(addr + 12'd4, high);
    value = {high, low};
  endtask

  task automatic check_value(input string what, input int r, input longint unsigned got,
                             input longint unsigned expected);
    if (got !== expected) begin
      errors++;
      $error("record %0d %s: read %0d, model %0d", r, what, got, expected);
    end
  endtask

  task automatic check_record(input int r);
    longint unsigned value;
    longint unsigned average;
    logic [31:0] low;
    logic [31:0] high;
    reg_write(SELECT, 32'(r));
    read_field(RECEIVED, value);
    check_value("received", r, value, shadow[r].received);
    read_field(FORWARDED, value);
    check_value("forwarded", r, value, shadow[r].forwarded);
    read_field(TRANSMITTED, value);
    check_value("transmitted", r, value, shadow[r].transmitted);
    for (int reason = 1; reason < NUM_DROP_REASONS; reason++) begin
      read_field(DROPPED + 12'(8 * reason), value);
      check_value($sformatf("dropped[%0d]", reason), r, value, shadow[r].dropped[reason]);
    end
    read_field(LAT_COUNT, value);
    check_value("latency count", r, value, shadow[r].lat_count);
    read_field(LAT_SKIPPED, value);
    check_value("latency skipped", r, value, shadow[r].lat_skipped);
    read_field(LAT_MIN, value);
    check_value("latency min", r, value, shadow[r].lat_min);
    read_field(LAT_MAX, value);
    check_value("latency max", r, value, shadow[r].lat_max);
    read_field(LAT_SUM, value);
    check_value("latency sum", r, value, shadow[r].lat_sum);
    reg_read(LAT_AVG, low);
    reg_read(LAT_AVG + 12'd4, high);
    average = (shadow[r].lat_count == 0) ? 0 : shadow[r].lat_sum / shadow[r].lat_count;
    check_value("latency average", r, {high, low}, average);
  endtask

  task automatic check_all_records();
    for (int r = 0; r < N_RECORDS; r++) check_record(r);
  endtask

  task automatic wait_snapshot_done();
    logic [31:0] status;
    do reg_read(STATUS, status); while (status[0] || !status[1]);
    reg_write(STATUS, 32'h2);
    reg_read(STATUS, status);
    if (status[1]) $error("snapshot done bit not cleared by W1C");
  endtask

  task automatic command_snapshot(input bit clear);
    logic [31:0] status;
    pending_clear = clear;
    reg_write(CONTROL, {30'd0, 1'b0, clear});
    reg_write(COMMAND, 32'h1);
    // a second command while the sweep runs is refused
    reg_write(COMMAND, 32'h1, 1'b1);
    reg_read(STATUS, status);
    if (!status[0]) $error("snapshot not busy just after its command");
    wait_snapshot_done();
  endtask

  // DIVIDER AGAINST EXACT DIVISION
  logic div_start = 1'b0;
  logic [55:0] div_dividend = '0;
  logic [47:0] div_divisor = '0;
  logic div_busy;
  logic div_done;
  logic [55:0] div_quotient;

  mtn_stats_divider u_divider (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .start_i   (div_start),
      .dividend_i(div_dividend),
      .divisor_i (div_divisor),
      .busy_o    (div_busy),
      .done_o    (div_done),
      .quotient_o(div_quotient)
  );

  task automatic check_division(input logic [55:0] dividend, input logic [47:0] divisor);
    longint unsigned expected;
    int waited;
    expected = (divisor == 0) ? 0 : longint'(dividend) / longint'(divisor);
    @(posedge clk);
    div_start <= 1'b1;
    div_dividend <= dividend;
    div_divisor <= divisor;
    @(posedge clk);
    div_start <= 1'b0;
    waited = 0;
    while (!div_done) begin
      @(posedge clk);
      waited++;
      if (waited > 120) $fatal(1, "divider did not finish");
    end
    if (longint'(div_quotient) != expected) begin
      errors++;
      $error("divide %0d / %0d: got %0d, expected %0d", dividend, divisor, div_quotient, expected);
    end
  endtask

  task automatic test_divider();
    logic [55:0] largest_sum;
    logic [47:0] largest_count;
    largest_sum   = '1;
    largest_count = '1;
    check_division(largest_sum, 48'd1);
    check_division(largest_sum, 48'd0);
    check_division(56'd0, 48'd0);
    check_division(56'd12345, 48'd0);
    check_division(56'd0, 48'd7);
    check_division(largest_sum, largest_count);
    check_division(largest_sum, 48'd2);
    check_division(largest_sum, 48'd3);
    check_division(56'd999, 48'd1000);
    check_division(56'd1000, 48'd1000);
    check_division(56'(largest_count), largest_count);
    check_division(56'(largest_count) - 1, largest_count);
    for (int i = 0; i < 300; i++) begin
      logic [55:0] dividend;
      logic [47:0] divisor;
      dividend = {$urandom(), $urandom()};
      divisor  = {$urandom(), $urandom()};
      unique case (i % 4)
        0: divisor = divisor >> $urandom_range(0, 47);
        1: dividend = dividend >> $urandom_range(0, 55);
        2: divisor = 48'($urandom_range(1, 1000));
        default: ;
      endcase
      check_division(dividend, divisor);
    end
  endtask

  // REGISTER CHECKS
  task automatic test_registers();
    logic [31:0] value;
    reg_read(CONTROL, value);
    if (value != 0) $error("CONTROL reset value 0x%08h", value);
    reg_read(SNAP_COUNT, value);
    if (value != 0) $error("SNAP_COUNT reset value 0x%08h", value);
    reg_read(SELECT, value);
    if (value != 0) $error("SELECT reset value 0x%08h", value);
    reg_read(SNAP_NS, value);
    if (value != 0) $error("SNAP_NS reset value 0x%08h", value);
    reg_read(GEOMETRY, value);
    if (value != {8'd0, 8'(N_LINE_PORTS + 1), 16'(N_STREAMS)}) $error("GEOMETRY 0x%08h", value);
    reg_write(SNAP_NS, 32'h3FFF_FFFF);
    reg_read(SNAP_NS, value);
    if (value != 32'h3FFF_FFFF) $error("SNAP_NS read back 0x%08h", value);
    reg_write(SNAP_SEC_HI, 32'hFFFF_FFFF);
    reg_read(SNAP_SEC_HI, value);
    if (value != 32'h0000_FFFF) $error("SNAP_SEC_HI read back 0x%08h", value);
    reg_write(SNAP_SEC_HI, 32'h0);
    reg_write(SNAP_NS, 32'h0);
    reg_read(12'h200, value, 1'b1);
    reg_read(DROPPED, value, 1'b1);
    reg_read(DROPPED + 12'd88, value, 1'b1);
    reg_read(12'h148, value, 1'b1);
    reg_write(GEOMETRY, 32'h1, 1'b1);
    reg_write(RECEIVED, 32'h1, 1'b1);
    reg_write(SELECT, 32'(N_RECORDS), 1'b1);
    reg_read(SELECT, value);
    if (value != 0) $error("refused SELECT changed the selection to %0d", value);
  endtask

  task automatic test_table();
    int waited;
    @(posedge clk);
    tbl_req.valid <= 1'b1;
    tbl_req.table_id <= tbl_id_e'(8'h30);
    tbl_req.op <= TBL_OP_READ;
    tbl_req.index <= 16'd5;
    @(posedge clk);
    tbl_req.valid <= 1'b0;
    waited = 0;
    while (!tbl_rsp.done) begin
      @(posedge clk);
      if (++waited > 100) $fatal(1, "no table answer");
    end
    if (tbl_rsp.status != TBL_BAD_TABLE) $error("table command status %0d", tbl_rsp.status);
  endtask

  // COVERAGE
  // Distance in cycles between updates of one record entering the read
  // stage, for 1 to 4 cycles, and the latency cases of the generator.
  int forward_near = 0;
  int forward_far = 0;
  int early_copies = 0;
  int distance_seen[1:4] = '{0, 0, 0, 0};
  int samples_next_second = 0;
  int samples_skipped = 0;
  logic [3:0] recent_valid = '0;
  logic [10:0] recent_index[4];

  always @(posedge clk) begin
    if (dut.u_update.upd_valid_i && !dut.u_update.upd_i.copy_op) begin
      for (int d = 1; d <= 4; d++) begin
        if (recent_valid[d-1] && recent_index[d-1] == dut.u_update.upd_i.index) begin
          distance_seen[d]++;
          break;
        end
      end
    end
    recent_valid <= {recent_valid[2:0], dut.u_update.upd_valid_i && !dut.u_update.upd_i.copy_op};
    recent_index[0] <= dut.u_update.upd_i.index;
    for (int d = 1; d < 4; d++) recent_index[d] <= recent_index[d-1];
    if (eev_valid && eev.kind == STAT_SENT) begin
      if (eev.egress_ts.epoch != eev.ingress_ts.epoch) samples_skipped++;
      else if (16'(eev.egress_ts.sec - eev.ingress_ts.sec) == 16'd1) samples_next_second++;
    end
  end

  always @(posedge clk) begin
    if (dut.u_update.b_valid_q && dut.u_update.b_hit_c_q) forward_near++;
    if (dut.u_update.b_valid_q && dut.u_update.b_hit_d_q && !dut.u_update.b_hit_c_q) forward_far++;
    if (dut.u_update.shadow_copy && !dut.u_update.b_q.copy_op) early_copies++;
  end

  // CORE RESET IN TRAFFIC
  // The reset lands while events are still queued and a sweep runs. Every
  // record must come back cleared, and the first access after the reset is
  // answered.
  task automatic reset_in_traffic();
    logic [31:0] value;
    traffic_on = 1'b1;
    repeat (400) @(posedge clk);
    reg_write(COMMAND, 32'h1);
    repeat ($urandom_range(0, 2 * N_RECORDS)) @(posedge clk);
    traffic_on = 1'b0;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    foreach (live[r]) clear_record(live[r]);
    model_snapshots = 0;
    irq_pulses = 0;
    rst_n <= 1'b1;
    reg_read(SNAP_COUNT, value);
    if (value != 0) $error("SNAP_COUNT 0x%08h after reset", value);
    reg_read(CONTROL, value);
    if (value != 0) $error("CONTROL 0x%08h after reset", value);
    wait (init_done);
    traffic_on = 1'b1;
    repeat (1500) @(posedge clk);
    command_snapshot(1'b1);
    check_all_records();
  endtask

  // SEQUENCE
  initial begin
    logic [31:0] value;
    ptp_time_t at;
    // a falling edge, so the asynchronous reset acts from any start state
    rst_n = 1'b1;
    #0.1 rst_n = 1'b0;
    foreach (live[r]) clear_record(live[r]);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // access in the first cycle after reset, answered during the init sweep
    reg_read(GEOMETRY, value);
    if (value[15:0] != 16'(N_STREAMS)) $error("GEOMETRY after reset 0x%08h", value);
    reg_read(STATUS, value);
    if (value[2] !== init_done) $error("STATUS init bit 0x%08h", value);
    reg_write(COMMAND, 32'h1, !init_done);
    wait (init_done);
    if (model_snapshots != 0) begin
      // the command above was accepted after init and counted in the model
      wait_snapshot_done();
    end
    test_registers();
    test_table();
    test_divider();

    // command snapshot mid-stream, no clear
    traffic_on = 1'b1;
    repeat (3000) @(posedge clk);
    command_snapshot(1'b0);
    check_all_records();

    // command snapshot mid-stream, clear on read
    repeat (3000) @(posedge clk);
    command_snapshot(1'b1);
    check_all_records();
    repeat (2000) @(posedge clk);
    command_snapshot(1'b1);
    check_all_records();

    // timed snapshot
    repeat (500) @(posedge clk);
    at = now;
    at.ns = at.ns + 30'd3000;
    if (at.ns >= 30'(NS_PER_SEC)) begin
      at.ns  = at.ns - 30'(NS_PER_SEC);
      at.sec = at.sec + 1;
    end
    reg_write(SNAP_NS, 32'(at.ns));
    reg_write(SNAP_SEC_LO, at.sec[31:0]);
    reg_write(SNAP_SEC_HI, 32'(at.sec[47:32]));
    timed_at = at;
    timed_clear = 1'b1;
    timed_armed = 1'b1;
    reg_write(CONTROL, 32'h3);
    reg_read(CONTROL, value);
    if (value[1] !== 1'b1) $error("time arm not set");
    wait_snapshot_done();
    if (timed_armed || timed_reached) $error("snapshot done before its time");
    reg_read(CONTROL, value);
    if (value[1] !== 1'b0) $error("time arm not cleared after the timed snapshot");
    check_all_records();

    // timed snapshot due while a command sweep runs: it starts after that sweep
    repeat (500) @(posedge clk);
    pending_clear = 1'b0;
    reg_write(CONTROL, 32'h0);
    reg_write(COMMAND, 32'h1);
    at = now;
    reg_write(SNAP_NS, 32'(at.ns));
    reg_write(SNAP_SEC_LO, at.sec[31:0]);
    reg_write(SNAP_SEC_HI, 32'(at.sec[47:32]));
    timed_clear = 1'b1;
    timed_after_sweep = 1'b1;
    timed_armed = 1'b1;
    reg_write(CONTROL, 32'h3);
    reg_read(STATUS, value);
    if (!value[0]) $error("sweep ended before the timed snapshot was armed");
    do
    reg_read(SNAP_COUNT, value);
    while (value != 32'(model_snapshots) || timed_armed || timed_reached);
    wait_snapshot_done();
    timed_after_sweep = 1'b0;
    check_all_records();

    // long egress bursts hold the egress ready low, and no event is lost
    long_bursts = 1'b1;
    repeat (6000) @(posedge clk);
    command_snapshot(1'b0);
    check_all_records();
    long_bursts = 1'b0;
    $display("egress ready low for %0d cycles, %0d events arrived while low", ready_low_cycles,
             events_after_fall);
    if (ready_low_cycles == 0 || events_after_fall == 0)
      $error("coverage: the egress ready never held the sender back");

    reset_in_traffic();

    // quiet end: the last snapshot holds the whole live state
    repeat (2000) @(posedge clk);
    traffic_on = 1'b0;
    repeat (50) @(posedge clk);
    command_snapshot(1'b0);
    check_all_records();

    reg_read(SNAP_COUNT, value);
    if (value != 32'(model_snapshots)) $error("SNAP_COUNT %0d, model %0d", value, model_snapshots);
    if (irq_pulses != model_snapshots)
      $error("%0d snapshot interrupts for %0d snapshots", irq_pulses, model_snapshots);
    foreach (distance_seen[d]) begin
      if (distance_seen[d] == 0)
        $error("coverage: no two updates of one record %0d cycles apart", d);
    end
    if (samples_next_second == 0 || samples_skipped == 0) begin
      $error("coverage: %0d samples across a second, %0d skipped", samples_next_second,
             samples_skipped);
    end
    if (forward_near == 0 || forward_far == 0 || early_copies == 0)
      $error(
          "coverage: forwarding %0d near, %0d far, %0d early copies",
          forward_near,
          forward_far,
          early_copies
      );
    $display("forwarding %0d near, %0d far, %0d early copies", forward_near, forward_far,
             early_copies);
    $display("same record at distance 1 to 4: %0d %0d %0d %0d", distance_seen[1], distance_seen[2],
             distance_seen[3], distance_seen[4]);
    if (errors == 0) $display("PASS %s", TEST_NAME);
    $finish;
  end

endmodule
