// Read-modify-write pipeline, record RAMs, init sweep and snapshot sweep of the statistics unit.

`include "mtn_assert.svh"

module mtn_stats_update
  import mtn_pkg::*;
  import mtn_stats_pkg::*;
#(
    parameter int unsigned N_RECORDS = MAX_STREAMS + MAX_PORTS,
    localparam int unsigned ADDR_W = $clog2(N_RECORDS)
) (
    input  logic                 clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // The snapshot time compares seconds and nanoseconds only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ptp_time_t            now_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // updates from the front
    input  logic                 upd_valid_i,
    input  stat_update_t         upd_i,
    output logic                 cur_gen_o,
    input  logic                 drained_i,
    output logic                 copy_valid_o,
    output record_index_t        copy_index_o,
    input  logic                 copy_ready_i,
    // snapshot control
    input  logic                 snap_cmd_i,
    input  logic                 clear_on_read_i,
    input  logic                 time_arm_i,
    input  logic          [47:0] snap_at_sec_i,
    input  logic          [29:0] snap_at_ns_i,
    output logic                 time_fired_o,
    output logic                 busy_o,
    output logic                 done_o,
    output logic                 init_done_o,
    // shadow record window
    input  logic                 window_req_i,
    input  record_index_t        window_index_i,
    output logic                 window_valid_o,
    output stat_record_t         window_o
);

  // Copy ops accepted by the front reach the shadow write four cycles later.
  localparam int unsigned COPY_LATENCY = 4;
  localparam int unsigned FLUSH_W = $clog2(COPY_LATENCY + 1);

  typedef enum logic [1:0] {
    SNAP_IDLE,
    SNAP_DRAIN,
    SNAP_SWEEP,
    SNAP_FLUSH
  } snap_state_e;

  // INIT SWEEP
  logic init_done_q;
  record_index_t init_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q  <= 1'b0;
      init_index_q <= '0;
    end else if (!init_done_q) begin
      init_index_q <= init_index_q + 1'b1;
      if (32'(init_index_q) == N_RECORDS - 1) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // SNAPSHOT CONTROL
  snap_state_e state_q;
  logic cur_gen_q;
  logic clear_q;
  logic time_reached_q;
  logic start;
  record_index_t sweep_index_q;
  logic [FLUSH_W-1:0] flush_count_q;
  logic sweep_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_reached_q <= 1'b0;
    end else begin
      time_reached_q <= {now_i.sec, now_i.ns} >= {snap_at_sec_i, snap_at_ns_i};
    end
  end

  assign time_fired_o = init_done_q && (state_q == SNAP_IDLE) && !snap_cmd_i && time_arm_i &&
      time_reached_q;
  assign start = init_done_q && (state_q == SNAP_IDLE) && (snap_cmd_i || time_fired_o);
  assign sweep_last = 32'(sweep_index_q) == N_RECORDS - 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= SNAP_IDLE;
      cur_gen_q     <= 1'b0;
      clear_q       <= 1'b0;
      sweep_index_q <= '0;
      flush_count_q <= '0;
    end else begin
      unique case (state_q)
        SNAP_IDLE: begin
          if (start) begin
            state_q   <= SNAP_DRAIN;
            cur_gen_q <= !cur_gen_q;
            clear_q   <= clear_on_read_i;
          end
        end
        SNAP_DRAIN: begin
          sweep_index_q <= '0;
          if (drained_i) begin
            state_q <= SNAP_SWEEP;
          end
        end
        SNAP_SWEEP: begin
          if (copy_ready_i) begin
            sweep_index_q <= sweep_index_q + 1'b1;
            if (sweep_last) begin
              state_q       <= SNAP_FLUSH;
              flush_count_q <= FLUSH_W'(COPY_LATENCY);
            end
          end
        end
        SNAP_FLUSH: begin
          flush_count_q <= flush_count_q - 1'b1;
          if (flush_count_q == '0) begin
            state_q <= SNAP_IDLE;
          end
        end
        default: state_q <= SNAP_IDLE;
      endcase
    end
  end

  assign cur_gen_o = cur_gen_q;
  assign copy_valid_o = state_q == SNAP_SWEEP;
  assign copy_index_o = sweep_index_q;
  assign busy_o = state_q != SNAP_IDLE;
  assign done_o = (state_q == SNAP_FLUSH) && (flush_count_q == '0);

  // STAGE A: LIVE READ AND HAZARD DETECTION
  logic b_valid_q;
  stat_update_t b_q;
  logic b_hit_c_q;
  logic b_hit_d_q;
  logic c_valid_q;
  record_index_t c_index_q;
  stat_record_t c_record_q;
  stat_record_t d_record_q;
  stat_record_t live_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_hit_c_q <= 1'b0;
      b_hit_d_q <= 1'b0;
    end else begin
      b_valid_q <= upd_valid_i;
      b_hit_c_q <= upd_valid_i && b_valid_q && (b_q.index == upd_i.index);
      b_hit_d_q <= upd_valid_i && c_valid_q && (c_index_q == upd_i.index);
    end
  end

  always_ff @(posedge clk_i) begin
    b_q <= upd_i;
  end

  // STAGE B: OPERAND, SNAPSHOT COPY AND UPDATE
  // The record one ahead is still in stage C and the one two ahead was
  // written in the cycle of this read, which returns old data, so both are
  // forwarded, the nearer first.
  stat_record_t operand;
  stat_record_t base;
  stat_record_t updated;
  logic need_copy;

  // The update's copy flag and index steer the pipeline, not the counters.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic stat_record_t apply(input stat_record_t record, input stat_update_t update);
    stat_record_t result;
    logic first_sample;
    result = record;
    first_sample = record.lat_count == '0;
    result.gen = update.gen;
    result.received = record.received + CNT_W'(update.inc_received);
    result.forwarded = record.forwarded + CNT_W'(update.inc_forwarded);
    result.transmitted = record.transmitted + CNT_W'(update.inc_transmitted);
    for (int unsigned r = 1; r < NUM_DROP_REASONS; r++) begin
      result.dropped[r] = record.dropped[r] + CNT_W'(update.inc_dropped[r]);
    end
    result.lat_skipped = record.lat_skipped + CNT_W'(update.sample_skipped);
    if (update.sample_valid) begin
      result.lat_count = record.lat_count + 1'b1;
      result.lat_sum   = record.lat_sum + SUM_W'(update.sample);
      if (first_sample || (update.sample < record.lat_min)) begin
        result.lat_min = update.sample;
      end
      if (first_sample || (update.sample > record.lat_max)) begin
        result.lat_max = update.sample;
      end
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    if (b_hit_c_q) begin
      operand = c_record_q;
    end else if (b_hit_d_q) begin
      operand = d_record_q;
    end else begin
      operand = live_rdata;
    end
    need_copy = operand.gen != b_q.gen;
    base = (need_copy && clear_q) ? '0 : operand;
    updated = apply(base, b_q);
  end

  // STAGE C: LIVE WRITE, STAGE D: HOLD FOR FORWARDING
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= b_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    c_index_q  <= b_q.index;
    c_record_q <= updated;
    d_record_q <= c_record_q;
  end

  // LIVE RECORDS
  logic live_we;
  logic [ADDR_W-1:0] live_waddr;
  stat_record_t live_wdata;

  always_comb begin
    if (!init_done_q) begin
      live_we    = 1'b1;
      live_waddr = init_index_q[ADDR_W-1:0];
      live_wdata = '0;
    end else begin
      live_we    = c_valid_q;
      live_waddr = c_index_q[ADDR_W-1:0];
      live_wdata = c_record_q;
    end
  end

  mtn_ram_1r1w #(
      .WIDTH(RECORD_W),
      .DEPTH(N_RECORDS)
  ) u_live (
      .clk_i  (clk_i),
      .re_i   (upd_valid_i),
      .raddr_i(upd_i.index[ADDR_W-1:0]),
      .rdata_o(live_rdata),
      .we_i   (live_we),
      .waddr_i(live_waddr),
      .wdata_i(live_wdata)
  );

  // SHADOW RECORDS
  logic shadow_copy;
  logic shadow_en;
  logic shadow_we;
  logic [ADDR_W-1:0] shadow_addr;
  stat_record_t shadow_wdata;
  logic window_pending_q;

  assign shadow_copy = b_valid_q && need_copy;

  always_comb begin
    shadow_en    = 1'b1;
    shadow_we    = 1'b1;
    shadow_addr  = init_index_q[ADDR_W-1:0];
    shadow_wdata = '0;
    if (init_done_q) begin
      shadow_en    = shadow_copy || window_req_i;
      shadow_we    = shadow_copy;
      shadow_addr  = shadow_copy ? b_q.index[ADDR_W-1:0] : window_index_i[ADDR_W-1:0];
      shadow_wdata = operand;
    end
  end

  mtn_ram_sp #(
      .WIDTH(RECORD_W),
      .DEPTH(N_RECORDS)
  ) u_shadow (
      .clk_i  (clk_i),
      .en_i   (shadow_en),
      .we_i   (shadow_we),
      .addr_i (shadow_addr),
      .wdata_i(shadow_wdata),
      .rdata_o(window_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_pending_q <= 1'b0;
    end else begin
      window_pending_q <= window_req_i && init_done_q && !shadow_copy;
    end
  end

  assign window_valid_o = window_pending_q;

  // ASSERTIONS
  `MTN_ASSERT_NEVER(a_update_before_init, upd_valid_i && !init_done_q, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(a_index_range, upd_valid_i && (32'(upd_i.index) >= N_RECORDS), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(a_window_range, window_req_i && (32'(window_index_i) >= N_RECORDS), clk_i,
                    rst_ni)
  `MTN_ASSERT_NEVER(a_window_during_sweep, window_req_i && (busy_o || !init_done_q), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(a_copy_when_idle, shadow_copy && (state_q == SNAP_IDLE), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(a_copy_op_never_updates,
                    b_valid_q && b_q.copy_op && (b_q.inc_received || b_q.sample_valid), clk_i,
                    rst_ni)
  `MTN_ASSERT(a_sweep_after_drain, (state_q == SNAP_SWEEP) |-> drained_i, clk_i, rst_ni)
  `MTN_COVER(c_forward_c, b_valid_q && b_hit_c_q, clk_i, rst_ni)
  `MTN_COVER(c_forward_d, b_valid_q && b_hit_d_q && !b_hit_c_q, clk_i, rst_ni)
  `MTN_COVER(c_event_copies_first, shadow_copy && !b_q.copy_op, clk_i, rst_ni)

endmodule
