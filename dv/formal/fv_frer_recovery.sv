// Proof harness of sequence recovery: a number is passed at most once while it is in the history.

`include "mtn_assert.svh"

module fv_frer_recovery
  import mtn_pkg::*;
  import mtn_store_pkg::*;
#(
    parameter  int unsigned DEPTH    = 2,
    parameter  int unsigned OFFSET_W = 3,  // numbers used: base .. base + 2^OFFSET_W - 1
    localparam int unsigned INDEX_W  = $clog2(DEPTH)
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic [     DEPTH-1:0][15:0] base_i,             // held constant for the whole run
    // wishes of the commit stage, carried out only where legal
    input logic                        frame_next_i,
    input logic                        frame_i,
    input logic [   INDEX_W-1:0]       frame_index_i,
    input logic                        frame_seq_valid_i,
    input logic [  OFFSET_W-1:0]       frame_offset_i,
    input logic                        frame_enable_i,
    input logic                        tick_i,
    input logic                        tbl_i,
    input logic                        tbl_write_i,
    input logic                        tbl_counters_i,
    input logic [   INDEX_W-1:0]       tbl_index_i,
    input logic [TBL_DATA_W-1:0]       tbl_data_i
);

  localparam int unsigned NUM_OFFSETS = 2 ** OFFSET_W;

  logic                  frame_valid;
  logic                  frame_pass;
  logic [    TICK_W-1:0] now_tick_q;
  logic                  latent_error;
  logic [   INDEX_W-1:0] latent_index;
  logic                  tbl_valid;
  logic                  tbl_done;
  logic [TBL_DATA_W-1:0] tbl_data;
  logic                  init_done;

  mtn_frer_recovery #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .frame_valid_i    (frame_valid),
      .frame_index_i    (frame_index_i),
      .frame_seq_valid_i(frame_seq_valid_i),
      .frame_seq_i      (base_i[frame_index_i] + 16'(frame_offset_i)),
      .frame_enable_i   (frame_enable_i),
      .frame_pass_o     (frame_pass),
      .frame_next_i     (frame_next_i),
      .tick_i           (tick_i),
      .now_tick_i       (now_tick_q),
      .latent_error_o   (latent_error),
      .latent_index_o   (latent_index),
      .tbl_valid_i      (tbl_valid),
      .tbl_write_i      (tbl_write_i),
      .tbl_counters_i   (tbl_counters_i),
      .tbl_index_i      (tbl_index_i),
      .tbl_data_i       (tbl_data_i),
      .tbl_done_o       (tbl_done),
      .tbl_data_o       (tbl_data),
      .init_done_o      (init_done)
  );

  // ENVIRONMENT
  // A frame enters only after the init sweep, one cycle after frame_next_i
  // and never in two cycles in a row. One table command is out at a time.
  // The unit takes a command in a free slot of its own choice, and the model
  // follows that choice so that it orders a configuration write among the
  // frames exactly as the unit does.
  logic                  next_q;
  logic                  tbl_pending_q;
  logic                  tbl_config_q;
  logic [   INDEX_W-1:0] tbl_index_q;
  logic [TBL_DATA_W-1:0] tbl_data_q;
  logic                  stage1_valid_q;
  logic [   INDEX_W-1:0] stage1_index_q;
  logic                  stage1_seq_valid_q;
  logic [  OFFSET_W-1:0] stage1_offset_q;
  logic                  stage2_valid_q;
  logic [   INDEX_W-1:0] stage2_index_q;
  logic                  stage2_seq_valid_q;
  logic [  OFFSET_W-1:0] stage2_offset_q;
  logic                  config1_q;
  logic                  config2_q;
  logic                  config_write;

  assign frame_valid = frame_i && init_done && next_q && !stage1_valid_q;
  assign tbl_valid   = tbl_i && init_done && !tbl_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q             <= 1'b0;
      tbl_pending_q      <= 1'b0;
      tbl_config_q       <= 1'b0;
      tbl_index_q        <= '0;
      tbl_data_q         <= '0;
      stage1_valid_q     <= 1'b0;
      stage1_index_q     <= '0;
      stage1_seq_valid_q <= 1'b0;
      stage1_offset_q    <= '0;
      stage2_valid_q     <= 1'b0;
      stage2_index_q     <= '0;
      stage2_seq_valid_q <= 1'b0;
      stage2_offset_q    <= '0;
      config1_q          <= 1'b0;
      config2_q          <= 1'b0;
      now_tick_q         <= '0;
    end else begin
      next_q <= frame_next_i;
      if (tbl_valid) begin
        tbl_pending_q <= 1'b1;
        tbl_config_q  <= tbl_write_i && !tbl_counters_i;
        tbl_index_q   <= tbl_index_i;
        tbl_data_q    <= tbl_data_i;
      end else if (tbl_done) begin
        tbl_pending_q <= 1'b0;
      end
      stage1_valid_q     <= frame_valid;
      stage1_index_q     <= frame_index_i;
      stage1_seq_valid_q <= frame_seq_valid_i;
      stage1_offset_q    <= frame_offset_i;
      stage2_valid_q     <= stage1_valid_q;
      stage2_index_q     <= stage1_index_q;
      stage2_seq_valid_q <= stage1_seq_valid_q;
      stage2_offset_q    <= stage1_offset_q;
      config1_q          <= u_dut.take_table && tbl_config_q;
      config2_q          <= config1_q;
      if (tick_i) begin
        now_tick_q <= now_tick_q + TICK_W'(1);
      end
    end
  end

  assign config_write = config2_q;

  // MODEL
  // Per function: the configuration last written, the offsets passed since
  // the function last restarted and the newest of them in the sense of its
  // algorithm. A function may restart by its reset timeout once the time
  // since its last pass reaches one tick less than the timeout, so the model
  // forgets what was passed from then on.
  logic [DEPTH-1:0]                  model_match_q;
  logic [DEPTH-1:0][            5:0] model_length_q;
  logic [DEPTH-1:0][           11:0] model_timeout_q;
  logic [DEPTH-1:0][NUM_OFFSETS-1:0] passed_q;
  logic [DEPTH-1:0][   OFFSET_W-1:0] newest_q;
  logic [DEPTH-1:0][     TICK_W-1:0] pass_tick_q;
  logic [DEPTH-1:0]                  may_restart;
  logic                              pass_seen;

  assign pass_seen = stage2_valid_q && stage2_seq_valid_q && frame_pass;

  always_comb begin
    for (int f = 0; f < DEPTH; f++) begin
      logic [TICK_W-1:0] elapsed;
      elapsed = now_tick_q - pass_tick_q[f];
      may_restart[f] = (model_timeout_q[f] != '0) && (32'(elapsed) + 1 >= 32'(model_timeout_q[f]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_match_q   <= '0;
      model_length_q  <= '0;
      model_timeout_q <= '0;
      passed_q        <= '0;
      newest_q        <= '0;
      pass_tick_q     <= '0;
    end else begin
      for (int f = 0; f < DEPTH; f++) begin
        if (may_restart[f]) begin
          passed_q[f] <= '0;
        end
        if (pass_seen && (32'(stage2_index_q) == f)) begin
          passed_q[f][stage2_offset_q] <= 1'b1;
          pass_tick_q[f]               <= now_tick_q;
          if (model_match_q[f] || (passed_q[f] == '0) || (stage2_offset_q > newest_q[f])) begin
            newest_q[f] <= stage2_offset_q;
          end
        end
        if (config_write && (32'(tbl_index_q) == f)) begin
          model_match_q[f]   <= tbl_data_q[0];
          model_length_q[f]  <= (tbl_data_q[13:8] > 6'd32) ? 6'd32 : tbl_data_q[13:8];
          model_timeout_q[f] <= tbl_data_q[43:32];
          passed_q[f]        <= '0;
        end
      end
    end
  end

  // PROPERTIES
  // A number passed since the last restart is passed again only once it
  // has left the history: for the vector algorithm once the newest number
  // is history length or more ahead of it, for the match algorithm once
  // another number has passed.
  logic [OFFSET_W-1:0] offset;
  logic [ INDEX_W-1:0] function_index;
  logic                in_history;
  logic                passed_once;

  assign offset = stage2_offset_q;
  assign function_index = stage2_index_q;

  always_comb begin
    if (model_match_q[function_index]) begin
      in_history = (offset == newest_q[function_index]);
    end else begin
      in_history = (offset <= newest_q[function_index]) &&
          (6'(newest_q[function_index] - offset) < model_length_q[function_index]);
    end
  end

  assign passed_once = !pass_seen || !passed_q[function_index][offset] || !in_history ||
      may_restart[function_index];

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Start in reset and stay out of it, since the model restarts with the
  // unit. The bases stay constant.
  always_comb begin
    assume (rst_ni == started_q);
  end

  always_ff @(posedge clk_i) begin
    if (started_q) begin
      assume (base_i == $past(base_i));
    end
  end

  always_comb begin
    if (rst_ni && started_q) begin
      assert (passed_once);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      cover (pass_seen && !model_match_q[function_index] && (newest_q[function_index] > offset) &&
             (model_length_q[function_index] > 6'd1));
      cover (stage2_valid_q && stage2_seq_valid_q && !frame_pass && passed_q[function_index][offset]
             && in_history && !model_match_q[function_index]);
      cover (stage2_valid_q && stage2_seq_valid_q && !frame_pass && passed_q[function_index][offset]
             && in_history && model_match_q[function_index]);
    end
  end
`else
  `MTN_ASSERT(PassedOnce, passed_once, clk_i, rst_ni)
`endif

endmodule
