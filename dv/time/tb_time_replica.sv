// Two replicas on drifting line clocks against the master, through rate changes, steps and resets.

`timescale 1ns / 1ps

module tb_time_replica;
  import mtn_pkg::*;

  localparam realtime CORE_PERIOD = 2.7778ns;
  localparam int unsigned NUM = 2;
  localparam real NOMINAL[NUM] = '{8.0, 6.4};

  localparam logic [11:0] INCR_NS = 12'h010;
  localparam logic [11:0] INCR_FRAC = 12'h014;
  localparam logic [11:0] SET_NS = 12'h020;
  localparam logic [11:0] SET_SEC_LO = 12'h024;
  localparam logic [11:0] SET_SEC_HI = 12'h028;
  localparam logic [11:0] STEP_NS = 12'h030;
  localparam logic [11:0] STEP_SEC_LO = 12'h034;
  localparam logic [11:0] STEP_SEC_HI = 12'h038;
  localparam logic [11:0] COMMAND = 12'h040;
  localparam logic [11:0] STATUS = 12'h044;

  logic                  clk;
  logic                  rst_n;
  reg_req_t              reg_req;
  reg_rsp_t              reg_rsp;
  ptp_time_t             now;
  time_bcast_t           bcast;
  logic        [NUM-1:0] line_clk;
  logic        [NUM-1:0] line_rst_n;
  ptp_time_t   [NUM-1:0] replica_time;
  logic        [NUM-1:0] replica_valid;
  int unsigned           errors;

  mtn_time_unit dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .reg_req_i    (reg_req),
      .reg_rsp_o    (reg_rsp),
      .now_o        (now),
      .bcast_o      (bcast),
      .pps_o        (),
      .capture_i    (2'b00),
      .irq_capture_o(),
      .irq_pps_o    ()
  );

  mtn_time_replica #(
      .PERIOD_NS_Q16(32'd524288)
  ) u_replica_gmii (
      .core_clk_i (clk),
      .core_rst_ni(rst_n),
      .bcast_i    (bcast),
      .line_clk_i (line_clk[0]),
      .line_rst_ni(line_rst_n[0]),
      .time_o     (replica_time[0]),
      .valid_o    (replica_valid[0])
  );

  mtn_time_replica #(
      .PERIOD_NS_Q16(32'd419430)
  ) u_replica_xgmii (
      .core_clk_i (clk),
      .core_rst_ni(rst_n),
      .bcast_i    (bcast),
      .line_clk_i (line_clk[1]),
      .line_rst_ni(line_rst_n[1]),
      .time_o     (replica_time[1]),
      .valid_o    (replica_valid[1])
  );

  `include "time_bus.svh"

  // CLOCKS
  // The line clocks sweep between +100 and -100 ppm in opposite directions.
  real ppm[NUM];

  initial begin
    clk = 1'b0;
    forever #(CORE_PERIOD / 2) clk = !clk;
  end

  for (genvar i = 0; i < NUM; i++) begin : g_line_clock
    initial begin
      line_clk[i] = 1'b0;
      #($urandom_range(1, 8000) * 1ps);
      forever begin
        #(NOMINAL[i] / (1.0 + ppm[i] * 1e-6) / 2.0 * 1ns);
        line_clk[i] = !line_clk[i];
      end
    end
  end

  initial begin
    #5ms;
    $fatal(1, "watchdog: test did not finish");
  end

  // MASTER REFERENCE
  // The master time at any instant is interpolated from its last edge. Step
  // offsets are collected per epoch, so that master and replicas are compared
  // on the unstepped scale even when they sit on different sides of a step.
  real     offset_of_epoch[int];
  real     incr_ns;
  real     last_master;
  int      last_epoch;
  realtime last_edge;
  real     step_at;
  bit      step_known;
  bit      master_running;

  function automatic real to_ns(ptp_time_t t);
    return real'(t.sec) * 1e9 + real'(t.ns) + real'(t.frac) / 4294967296.0;
  endfunction

  always @(posedge clk) begin
    #0.01ns;
    if (!rst_n) begin
      master_running = 1'b0;
      offset_of_epoch.delete();
      offset_of_epoch[0] = 0.0;
    end else begin
      if (master_running && now.epoch != last_epoch) begin
        real observed;
        observed = offset_of_epoch[last_epoch] + (to_ns(now) - last_master - incr_ns);
        if (observed - offset_of_epoch[now.epoch] > 0.01 ||
            observed - offset_of_epoch[now.epoch] < -0.01) begin
          $error("master stepped by %f ns, broadcast offset %f ns", observed,
                 offset_of_epoch[now.epoch]);
          errors++;
        end
      end
      // The offset of the next epoch is known from the broadcast, because a
      // replica may step slightly before the master does.
      if (bcast.step_pending) begin
        real offset;
        step_at = real'(bcast.step_at_sec) * 1e9 + real'(bcast.step_at_ns);
        offset = real'(bcast.step_sec) * 1e9 + real'(bcast.step_ns);
        offset_of_epoch[EPOCH_W'(now.epoch + 1'b1)] = offset_of_epoch[now.epoch] +
            (bcast.step_negative ? -offset : offset);
        step_known = 1'b1;
      end
      last_master = to_ns(now);
      last_epoch = now.epoch;
      last_edge = $realtime - 0.01ns;
      master_running = 1'b1;
    end
  end

  function automatic real master_unstepped(realtime instant);
    return last_master + (instant - last_edge) / CORE_PERIOD * incr_ns -
        offset_of_epoch[last_epoch];
  endfunction

  // REPLICA CHECKS
  real         worst       [NUM];
  realtime     worst_time  [NUM];
  real         error_sum   [NUM];
  int unsigned samples     [NUM];
  int unsigned steps_seen  [NUM];
  real         step_master [NUM] [$];
  bit          checking    [NUM];
  realtime     quiet_until;

  for (genvar i = 0; i < NUM; i++) begin : g_check
    ptp_time_t previous;
    bit        previous_valid;

    always @(posedge line_clk[i]) begin
      real replica_ns;
      real error;
      realtime instant;
      instant = $realtime;
      #0.01ns;
      if (line_rst_n[i] && replica_valid[i] && master_running && $realtime > quiet_until &&
          offset_of_epoch.exists(
              replica_time[i].epoch
          )) begin
        replica_ns = to_ns(replica_time[i]) - offset_of_epoch[replica_time[i].epoch];
        error = replica_ns - master_unstepped(instant);
        error_sum[i] += error;
        samples[i]++;
        if ((error < 0 ? -error : error) > worst[i]) begin
          worst[i] = (error < 0 ? -error : error);
          worst_time[i] = instant;
        end
        if ((error < 0 ? -error : error) > NOMINAL[i]) begin
          $error("replica %0d off by %f ns at %t", i, error, instant);
          errors++;
        end
        if (previous_valid && replica_time[i].epoch == previous.epoch && to_ns(
                replica_time[i]
            ) <= to_ns(
                previous
            )) begin
          $error("replica %0d went backwards", i);
          errors++;
        end
        // A step lands on the edge at which the replica's own unstepped time
        // first reaches step_at. The master's distance from step_at there is
        // kept for the report.
        if (previous_valid && replica_time[i].epoch == previous.epoch + 1'b1 && step_known) begin
          real unstepped;
          unstepped = to_ns(replica_time[i]) - offset_of_epoch[replica_time[i].epoch] +
              offset_of_epoch[previous.epoch];
          steps_seen[i]++;
          step_master[i].push_back(master_unstepped(instant
                                   ) + offset_of_epoch[previous.epoch] - step_at);
          if (!(to_ns(previous) < step_at && unstepped >= step_at)) begin
            $error("replica %0d stepped at %f with step_at %f (previous %f)", i, unstepped,
                   step_at, to_ns(previous));
            errors++;
          end
        end
      end
      previous = replica_time[i];
      previous_valid = line_rst_n[i] && replica_valid[i];
    end
  end

  // COMMANDS
  task automatic step_and_wait(input bit negative, input longint unsigned sec,
                               input longint unsigned ns);
    logic [31:0] status;
    reg_write(STEP_NS, 32'(ns));
    reg_write(STEP_SEC_LO, sec[31:0]);
    reg_write(STEP_SEC_HI, {negative, 15'd0, sec[47:32]});
    reg_write(COMMAND, 32'd2);
    do reg_read(STATUS, status); while (status[0]);
    #2us;
    step_known = 1'b0;
  endtask

  task automatic set_and_wait(input longint unsigned sec, input longint unsigned ns);
    logic [31:0] status;
    reg_write(SET_NS, 32'(ns));
    reg_write(SET_SEC_LO, sec[31:0]);
    reg_write(SET_SEC_HI, 32'(sec[47:32]));
    reg_write(COMMAND, 32'd1);
    do reg_read(STATUS, status); while (status[0]);
    #2us;
    step_known = 1'b0;
  endtask

  task automatic set_rate(input logic [31:0] frac);
    reg_write(INCR_FRAC, frac);
    reg_write(INCR_NS, 32'd2);
    incr_ns = 2.0 + real'(frac) / 4294967296.0;
  endtask

  initial begin
    errors = 0;
    reg_req = '0;
    incr_ns = 2.0 + real'(32'hC71C_71C7) / 4294967296.0;
    step_known = 1'b0;
    quiet_until = 0;
    offset_of_epoch[0] = 0.0;
    for (int i = 0; i < NUM; i++) begin
      worst[i] = 0;
      error_sum[i] = 0;
      samples[i] = 0;
      steps_seen[i] = 0;
    end
    ppm[0] = 100.0;
    ppm[1] = -100.0;
    rst_n = 1'b0;
    line_rst_n = '0;
    #40ns;
    rst_n = 1'b1;
    #13ns;
    line_rst_n = '1;

    // Drift while running at the nominal rate
    fork
      begin
        for (int k = 0; k <= 200; k++) begin
          ppm[0] = 100.0 - real'(k);
          ppm[1] = -100.0 + real'(k);
          #150ns;
        end
      end
      #10us;
    join

    // Rate change of +200 ppm, then steps forward and back
    set_rate(32'hC73B_ED1A);
    #5us;
    step_and_wait(1'b0, 1, 500);
    step_and_wait(1'b1, 0, 400_000_123);
    set_and_wait(1000, 999_999_000);
    #3us;

    // Line reset of one replica alone, in mid-run
    @(posedge line_clk[0]);
    #1ns;
    line_rst_n[0] = 1'b0;
    #20ns;
    line_rst_n[0] = 1'b1;
    #1ns;
    if (replica_valid[0]) begin
      $error("replica valid right after its line reset");
      errors++;
    end
    #300ns;
    if (!replica_valid[0]) begin
      $error("replica not valid 300 ns after its line reset");
      errors++;
    end

    // Rate change of -150 ppm and another step under drift
    set_rate(32'hC70B_3C4D);
    fork
      begin
        for (int k = 0; k <= 100; k++) begin
          ppm[0] = -100.0 + 2.0 * real'(k);
          ppm[1] = 100.0 - 2.0 * real'(k);
          #100ns;
        end
      end
      step_and_wait(1'b1, 2, 5);
    join
    #3us;

    // Core reset alone: the master restarts and the replicas follow it
    @(posedge clk);
    #1ns;
    rst_n = 1'b0;
    incr_ns = 2.0 + real'(32'hC71C_71C7) / 4294967296.0;
    quiet_until = $realtime + 400ns;
    #30ns;
    rst_n = 1'b1;
    #5us;
    if (replica_time[0].sec != 0 || replica_time[1].sec != 0 || !(&replica_valid)) begin
      $error("replicas did not follow the restarted master");
      errors++;
    end

    for (int i = 0; i < NUM; i++) begin
      $display("replica %0d: %0d samples, worst %f ns at %t, mean %f ns, %0d steps", i, samples[i],
               worst[i], worst_time[i], error_sum[i] / samples[i], steps_seen[i]);
      if (steps_seen[i] != 4) begin
        $error("replica %0d applied %0d steps, 4 issued", i, steps_seen[i]);
        errors++;
      end
      foreach (step_master[i][k]) begin
        $display("replica %0d step %0d: master %f ns past step_at", i, k, step_master[i][k]);
      end
      if (samples[i] < 3000) begin
        $error("replica %0d: only %0d samples checked", i, samples[i]);
        errors++;
      end
    end
    if (errors == 0) $display("PASS tb_time_replica");
    $finish;
  end

endmodule
