// Runs the buffer manager proof harness under random takes, commits, splices and link reads.

`timescale 1ns / 1ps

module tb_fv_buffer_mgr;

  import mtn_pkg::*;

  localparam int unsigned CYCLES = 60000;
  localparam int unsigned NUM_MGRS = 2;

  logic                            clk;
  logic                            rst_n;
  logic        [NUM_MGRS-1:0]      take;
  port_t       [NUM_MGRS-1:0]      port;
  logic        [NUM_MGRS-1:0]      close;
  logic        [NUM_MGRS-1:0][1:0] release_slot;
  logic        [NUM_MGRS-1:0]      drop;
  logic        [NUM_MGRS-1:0]      read;
  int unsigned                     pops         [NUM_MGRS];
  int unsigned                     splices      [NUM_MGRS];
  int unsigned                     link_reads   [NUM_MGRS];
  int unsigned                     failures;
  int unsigned                     cycle;

  initial begin
    clk = 1'b0;
    forever #1.389ns clk = !clk;
  end

  fv_buffer_mgr #(
      .N_CELLS(8)
  ) u_small (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .take_i   (take[0]),
      .port_i   (port[0]),
      .close_i  (close[0]),
      .release_i(release_slot[0]),
      .drop_i   (drop[0]),
      .read_i   (read[0])
  );

  fv_buffer_mgr #(
      .N_CELLS(32)
  ) u_large (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .take_i   (take[1]),
      .port_i   (port[1]),
      .close_i  (close[1]),
      .release_i(release_slot[1]),
      .drop_i   (drop[1]),
      .read_i   (read[1])
  );

  // CHECKS
  // The harness asserts every property. They are counted here as well, with
  // the events that exercise them, so an idle run fails.
  function automatic logic all_right(input logic [5:0] properties);
    return &properties;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (!all_right(
              {u_small.head_in_range, u_small.head_not_owned, u_small.conserved,
                      u_small.reception_right, u_small.counters_right,
                      u_small.link_read_right}
          ) || !all_right(
              {u_large.head_in_range, u_large.head_not_owned, u_large.conserved,
                      u_large.reception_right, u_large.counters_right,
                      u_large.link_read_right}
          )) begin
        failures++;
      end
      pops[0] <= pops[0] + 32'(u_small.pop);
      pops[1] <= pops[1] + 32'(u_large.pop);
      splices[0] <= splices[0] + 32'(u_small.splice_go[0]) + 32'(u_small.splice_go[1]);
      splices[1] <= splices[1] + 32'(u_large.splice_go[0]) + 32'(u_large.splice_go[1]);
      link_reads[0] <= link_reads[0] + 32'(u_small.rd_req);
      link_reads[1] <= link_reads[1] + 32'(u_large.rd_req);
    end
  end

  // STIMULUS
  // Frames are long or short, and splices come in bursts or trickle, as the
  // rates change every 1000 cycles.
  initial begin
    int unsigned take_percent;
    int unsigned close_percent;
    int unsigned release_percent;
    pops = '{default: 0};
    splices = '{default: 0};
    link_reads = '{default: 0};
    failures = 0;
    rst_n = 1'b0;
    take = '0;
    port = '0;
    close = '0;
    release_slot = '0;
    drop = '0;
    read = '0;
    repeat (3) @(posedge clk);
    #0.2ns rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 1000 == 0) begin
        take_percent    = $urandom_range(20, 100);
        close_percent   = $urandom_range(5, 60);
        release_percent = $urandom_range(5, 80);
      end
      @(posedge clk);
      #0.2ns;
      for (int unsigned m = 0; m < NUM_MGRS; m++) begin
        take[m] = ($urandom_range(0, 99) < take_percent);
        port[m] = port_t'($urandom_range(0, 1));
        close[m] = ($urandom_range(0, 99) < close_percent);
        release_slot[m] = {
          $urandom_range(0, 99) < release_percent, $urandom_range(0, 99) < release_percent
        };
        drop[m] = $urandom_range(0, 1);
        read[m] = ($urandom_range(0, 99) < 50);
      end
      if ($urandom_range(0, 9999) == 0) begin
        #0.3ns rst_n = 1'b0;
        repeat (2) @(posedge clk);
        #0.2ns rst_n = 1'b1;
      end
    end

    for (int unsigned m = 0; m < NUM_MGRS; m++) begin
      $display("manager %0d: %0d cells taken, %0d splices, %0d link reads", m, pops[m], splices[m],
               link_reads[m]);
      if ((pops[m] < 1000) || (splices[m] < 100) || (link_reads[m] < 100)) begin
        $error("manager %0d was barely exercised", m);
      end
    end
    if (failures == 0) begin
      $display("PASS tb_fv_buffer_mgr");
    end else begin
      $error("%0d cycles with a property false", failures);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(CYCLES * 2 * 2.778ns);
    $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

endmodule
