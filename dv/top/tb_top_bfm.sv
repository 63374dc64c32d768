// Link partners looped back on themselves: framing, FCS, XGMII start lanes, clock drift and line rate.

module tb_top_bfm;
  timeunit 1ns; timeprecision 1ps;
  import tb_top_pkg::*;

  tb_harness #(.LOOPBACK(1'b1)) u_h ();

  localparam int FRAMES = 60;
  tb_frame sent[int unsigned];
  int received[N_LINE];
  int errors;
  real first_end_ns[N_LINE];
  real last_end_ns[N_LINE];
  int lane4_starts;

  initial begin
    tb_frame frame;
    u_h.check_egress = 1'b0;
    u_h.egress_tap   = new();
    u_h.open_captures("tb_top_bfm");
    u_h.release_all_resets();

    // Back-to-back frames of mixed sizes, 64-byte runs at the end
    for (int p = 0; p < N_LINE; p++) begin
      for (int i = 0; i < FRAMES; i++) begin
        automatic int length = i < FRAMES / 2 ? 60 + int'($urandom_range(1454)) : 60;
        frame = make_frame(
            48'h0200_0000_0001 + p,
            48'h0200_0000_0100 + p,
            length,
            u_h.new_id(),
            i % 3 == 0,
            12'(i),
            3'(i)
        );
        if (is_xgmii(p) && i < FRAMES / 2 && i % 5 == 1) frame.start_lane = 4;
        sent[frame.id] = frame.clone();
        u_h.send(p, frame);
      end
    end

    fork
      u_h.wait_sent();
      check_loop();
    join_any
    #2us;

    // Received frames
    for (int p = 0; p < N_LINE; p++) begin
      if (received[p] != FRAMES) begin
        errors++;
        $error("port %0d: %0d of %0d frames came back", p, received[p], FRAMES);
      end
    end

    // Clock drift, from the last 28 intervals of back-to-back 60-byte frames
    // (84 byte times each)
    for (int p = 0; p < N_LINE; p++) begin
      automatic real byte_ns = line_period_ps(p) / 1000.0 / (is_xgmii(p) ? 8.0 : 1.0);
      automatic real expected_ns = 28.0 * 84.0 * byte_ns;
      automatic real measured_ns = last_end_ns[p] - first_end_ns[p];
      automatic real ppm = (expected_ns / measured_ns - 1.0) * 1.0e6;
      $display("port %0d: 64-byte frames every %0.2f ns (line rate %0.2f ns), %0.0f ppm", p,
               measured_ns / 28.0, 84.0 * byte_ns, ppm);
      if (ppm > 100.0 || ppm < -100.0 || (ppm < 1.0 && ppm > -1.0 && p != 0)) begin
        errors++;
        $error("port %0d does not send at line rate", p);
      end
    end
    if (lane4_starts == 0) begin
      errors++;
      $error("no XGMII frame started on lane 4");
    end
    u_h.close_captures();
    if (errors == 0) $display("PASS tb_top_bfm");
    $finish;
  end

  task automatic check_loop();
    tb_frame frame;
    forever begin
      u_h.egress_tap.get(frame);
      if (!sent.exists(int'(frame.trailer_id()))) begin
        errors++;
        $error("port %0d: unknown frame %s", frame.port, frame.describe());
        continue;
      end
      if (frame.fcs_error || frame.framing_error || !frame.same_bytes(
              sent[frame.trailer_id()]
          )) begin
        errors++;
        $error("port %0d: frame %0d damaged (fcs %0d framing %0d %s)", frame.port,
               frame.trailer_id(), frame.fcs_error, frame.framing_error, frame.diff(
               sent[frame.trailer_id()]));
      end
      if (received[frame.port] == FRAMES / 2 + 1) first_end_ns[frame.port] = frame.end_ps / 1000.0;
      last_end_ns[frame.port] = frame.end_ps / 1000.0;
      received[frame.port]++;
      if (sent[frame.trailer_id()].start_lane == 4) lane4_starts++;
    end
  endtask
endmodule
