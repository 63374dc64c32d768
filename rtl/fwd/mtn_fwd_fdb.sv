// MAC address table with learning, aging and table commands.

`include "mtn_assert.svh"

module mtn_fwd_fdb #(
    parameter int unsigned N_LINE_PORTS = 10,
    parameter int unsigned LEARN_DEPTH  = 8
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    output logic                         init_done_o,
    // destination lookup (stage 2 in, stage 5 out)
    input  logic                         lookup_valid_i,
    input  mtn_pkg::vid_t                lookup_vid_i,
    input  mtn_pkg::mac_t                lookup_mac_i,
    output logic                         result_hit_o,
    output mtn_pkg::port_mask_t          result_mask_o,
    // learning requests
    input  logic                         learn_valid_i,
    input  mtn_pkg::learn_req_t          learn_i,
    // table commands
    input  logic                         cmd_start_i,
    input  mtn_fwd_pkg::fwd_cmd_t        cmd_i,
    output mtn_pkg::tbl_rsp_t            rsp_o,
    // configuration and events
    input  logic                  [31:0] age_time_i,
    output logic                         age_pass_done_o,
    output logic                         learn_queue_drop_o,
    output logic                         learn_full_drop_o,
    output logic                  [12:0] entries_o
);

  import mtn_pkg::*;
  import mtn_fwd_pkg::*;

  localparam int unsigned SET_W = $clog2(FDB_SETS);
  localparam int unsigned PAYLOAD_W = $bits(fdb_payload_t);
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam port_mask_t VALID_PORTS = port_mask_t'((1 << (N_LINE_PORTS + 1)) - 1);

  typedef struct packed {
    logic         valid;
    key_t         key;
    fdb_payload_t payload;
  } entry_t;

  function automatic port_mask_t port_bit(port_t port);
    return port_mask_t'(1) << port;
  endfunction

  function automatic logic [TBL_DATA_W-1:0] entry_data(entry_t entry);
    logic [TBL_DATA_W-1:0] data;
    data         = '0;
    data[59:0]   = entry.key;
    data[106:96] = entry.payload.mask;
    data[125]    = entry.payload.hit;
    data[126]    = entry.payload.is_static;
    data[127]    = entry.valid;
    return data;
  endfunction

  // A table uses the low bits of the hash.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SET_W-1:0] set_of(key_t key);
    logic [15:0] hash;
    hash = set_hash(key);
    return hash[SET_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // STORAGE
  logic               access_valid;
  logic               access_ready;
  logic               access_write;
  logic   [SET_W-1:0] access_set;
  key_t               access_key;
  logic   [ WAYS-1:0] access_wen;
  entry_t [ WAYS-1:0] access_wdata;
  logic               result_lookup;
  logic               result_access;
  logic   [ WAYS-1:0] result_hit;
  entry_t [ WAYS-1:0] result_entry;
  key_t               lookup_key;

  assign lookup_key = key_of(lookup_vid_i, lookup_mac_i);

  mtn_fwd_ways #(
      .N_SETS   (FDB_SETS),
      .PAYLOAD_W(PAYLOAD_W)
  ) u_ways (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_o    (init_done_o),
      .lookup_valid_i (lookup_valid_i),
      .lookup_set_i   (set_of(lookup_key)),
      .lookup_key_i   (lookup_key),
      .access_valid_i (access_valid),
      .access_ready_o (access_ready),
      .access_write_i (access_write),
      .access_set_i   (access_set),
      .access_key_i   (access_key),
      .access_wen_i   (access_wen),
      .access_wdata_i (access_wdata),
      .result_lookup_o(result_lookup),
      .result_access_o(result_access),
      .result_hit_o   (result_hit),
      .result_entry_o (result_entry)
  );

  // LOOKUP SELECT
  port_mask_t hit_mask;

  always_comb begin
    hit_mask = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (result_hit[way]) hit_mask = result_entry[way].payload.mask;
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_lookup) begin
      result_hit_o  <= |result_hit;
      result_mask_o <= hit_mask;
    end
  end

  // LEARN QUEUE
  logic                               learn_ready;
  logic                               learn_pending;
  learn_req_t                         learn_head;
  logic                               learn_pop;
  logic       [$clog2(LEARN_DEPTH):0] learn_count;

  mtn_sync_fifo #(
      .WIDTH($bits(learn_req_t)),
      .DEPTH(LEARN_DEPTH)
  ) u_learn_queue (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (1'b0),
      .wr_valid_i(learn_valid_i),
      .wr_data_i (learn_i),
      .wr_ready_o(learn_ready),
      .rd_valid_o(learn_pending),
      .rd_data_o (learn_head),
      .rd_ready_i(learn_pop),
      .count_o   (learn_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) learn_queue_drop_o <= 1'b0;
    else learn_queue_drop_o <= learn_valid_i && !learn_ready;
  end

  // AGE TIMER
  logic [AGE_UNIT_W-1:0] age_prescale_q;
  logic [          31:0] age_units_q;
  logic                  age_request_q;
  logic                  age_active_q;
  logic [     SET_W-1:0] age_set_q;
  logic                  age_step_done;
  logic                  age_start;

  assign age_start = age_request_q && !age_active_q;

  logic age_tick;
  logic age_expire;

  assign age_tick   = (age_time_i != '0) && (age_prescale_q == '1);
  assign age_expire = age_tick && (age_units_q + 32'd1 >= age_time_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_prescale_q <= '0;
      age_units_q    <= '0;
    end else if (age_time_i == '0) begin
      age_prescale_q <= '0;
      age_units_q    <= '0;
    end else begin
      age_prescale_q <= age_prescale_q + 1'b1;
      if (age_expire) age_units_q <= '0;
      else if (age_tick) age_units_q <= age_units_q + 32'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) age_request_q <= 1'b0;
    else if (age_expire) age_request_q <= 1'b1;
    else if (age_start) age_request_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_active_q    <= 1'b0;
      age_set_q       <= '0;
      age_pass_done_o <= 1'b0;
    end else begin
      age_pass_done_o <= 1'b0;
      if (age_start) begin
        age_active_q <= 1'b1;
        age_set_q    <= '0;
      end else if (age_step_done) begin
        age_set_q <= age_set_q + 1'b1;
        if (age_set_q == SET_W'(FDB_SETS - 1)) begin
          age_active_q    <= 1'b0;
          age_pass_done_o <= 1'b1;
        end
      end
    end
  end

  // ENGINE
  typedef enum logic [1:0] {
    OP_CMD,
    OP_LEARN,
    OP_AGE
  } op_e;

  typedef enum logic [1:0] {
    ENG_IDLE,
    ENG_READ,
    ENG_WAIT,
    ENG_WRITE
  } engine_e;

  engine_e                 engine_q;
  op_e                     op_q;
  logic                    cmd_pending_q;
  fwd_cmd_t                cmd_q;
  port_t                   learn_port_q;
  logic        [SET_W-1:0] set_q;
  key_t                    key_q;
  logic        [ WAYS-1:0] wen_q;
  entry_t      [ WAYS-1:0] wdata_q;
  tbl_rsp_t                rsp_q;
  logic                    respond_q;
  logic        [     12:0] entries_q;
  logic signed [      3:0] entries_delta_q;
  logic                    learn_full_q;

  // Command decode
  key_t                    cmd_key;
  logic                    cmd_by_index;
  logic                    cmd_supported;
  logic                    cmd_index_ok;
  logic        [WAY_W-1:0] cmd_way;

  assign cmd_key = cmd_q.data[KEY_W-1:0];
  assign cmd_by_index = (cmd_q.op == TBL_OP_READ) || (cmd_q.op == TBL_OP_WRITE);
  assign cmd_supported = cmd_q.op inside {TBL_OP_WRITE, TBL_OP_READ, TBL_OP_INSERT,
                                          TBL_OP_DELETE, TBL_OP_LOOKUP};
  assign cmd_index_ok = !cmd_by_index || (cmd_q.index[15:SET_W+WAY_W] == '0);
  assign cmd_way = cmd_q.index[SET_W+:WAY_W];

  // Result decode
  logic             any_hit;
  logic [WAY_W-1:0] hit_way;
  logic             any_free;
  logic [WAY_W-1:0] free_way;

  always_comb begin
    any_hit  = |result_hit;
    hit_way  = '0;
    any_free = 1'b0;
    free_way = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (result_hit[way]) hit_way = WAY_W'(way);
      if (!result_entry[way].valid) begin
        any_free = 1'b1;
        free_way = WAY_W'(way);
      end
    end
  end

  // Outcome of one operation from the set read
  logic     [WAYS-1:0] next_wen;
  entry_t   [WAYS-1:0] next_wdata;
  tbl_rsp_t            next_rsp;
  logic                next_learn_full;
  entry_t              new_entry;

  always_comb begin
    next_wen        = '0;
    next_wdata      = result_entry;
    next_rsp        = '0;
    next_rsp.done   = 1'b1;
    next_rsp.status = TBL_OK;
    next_rsp.index  = cmd_q.index;
    next_learn_full = 1'b0;
    new_entry       = '0;

    unique case (op_q)
      OP_CMD: begin
        unique case (cmd_q.op)
          TBL_OP_WRITE: begin
            new_entry.valid             = cmd_q.data[127];
            new_entry.key               = cmd_key;
            new_entry.payload.is_static = cmd_q.data[126];
            new_entry.payload.hit       = cmd_q.data[125];
            new_entry.payload.mask      = cmd_q.data[106:96] & VALID_PORTS;
            next_wen[cmd_way]           = 1'b1;
            next_wdata[cmd_way]         = new_entry;
          end
          TBL_OP_READ: begin
            next_rsp.data = entry_data(result_entry[cmd_way]);
          end
          TBL_OP_INSERT: begin
            new_entry.valid             = 1'b1;
            new_entry.key               = key_q;
            new_entry.payload.is_static = cmd_q.data[126];
            new_entry.payload.hit       = 1'b1;
            new_entry.payload.mask      = cmd_q.data[106:96] & VALID_PORTS;
            if (any_hit) begin
              next_wen[hit_way]   = 1'b1;
              next_wdata[hit_way] = new_entry;
              next_rsp.index      = 16'({hit_way, set_q});
            end else if (any_free) begin
              next_wen[free_way]   = 1'b1;
              next_wdata[free_way] = new_entry;
              next_rsp.index       = 16'({free_way, set_q});
            end else begin
              next_rsp.status = TBL_FULL;
              next_rsp.index  = 16'(set_q);
            end
          end
          TBL_OP_DELETE: begin
            if (any_hit) begin
              next_wen[hit_way]   = 1'b1;
              next_wdata[hit_way] = '0;
              next_rsp.index      = 16'({hit_way, set_q});
            end else begin
              next_rsp.status = TBL_NOT_FOUND;
            end
          end
          default: begin
            if (any_hit) begin
              next_rsp.index = 16'({hit_way, set_q});
              next_rsp.data  = entry_data(result_entry[hit_way]);
            end else begin
              next_rsp.status = TBL_NOT_FOUND;
            end
          end
        endcase
      end
      OP_LEARN: begin
        new_entry.valid             = 1'b1;
        new_entry.key               = key_q;
        new_entry.payload.is_static = 1'b0;
        new_entry.payload.hit       = 1'b1;
        new_entry.payload.mask      = port_bit(learn_port_q);
        if (any_hit) begin
          if (!result_entry[hit_way].payload.is_static && (result_entry[hit_way] != new_entry))
          begin
            next_wen[hit_way]   = 1'b1;
            next_wdata[hit_way] = new_entry;
          end
        end else if (any_free) begin
          next_wen[free_way]   = 1'b1;
          next_wdata[free_way] = new_entry;
        end else begin
          next_learn_full = 1'b1;
        end
      end
      default: begin
        for (int way = 0; way < WAYS; way++) begin
          if (result_entry[way].valid && !result_entry[way].payload.is_static) begin
            next_wen[way] = 1'b1;
            if (result_entry[way].payload.hit) next_wdata[way].payload.hit = 1'b0;
            else next_wdata[way] = '0;
          end
        end
      end
    endcase
  end

  // Change of the valid-entry count
  logic signed [3:0] next_delta;

  always_comb begin
    next_delta = '0;
    for (int way = 0; way < WAYS; way++) begin
      if (next_wen[way]) begin
        next_delta = next_delta + 4'(signed'({1'b0, next_wdata[way].valid}))
                                - 4'(signed'({1'b0, result_entry[way].valid}));
      end
    end
  end

  // Operation sequencing
  logic access_grant;

  assign access_grant = access_valid && access_ready;
  assign learn_pop = (engine_q == ENG_IDLE) && !cmd_pending_q && learn_pending;
  assign age_step_done = (op_q == OP_AGE) &&
      (((engine_q == ENG_WAIT) && result_access && (next_wen == '0)) ||
       ((engine_q == ENG_WRITE) && access_grant));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_q        <= ENG_IDLE;
      op_q            <= OP_CMD;
      cmd_pending_q   <= 1'b0;
      respond_q       <= 1'b0;
      entries_q       <= '0;
      entries_delta_q <= '0;
      learn_full_q    <= 1'b0;
    end else begin
      respond_q    <= 1'b0;
      learn_full_q <= 1'b0;
      if (cmd_start_i) cmd_pending_q <= 1'b1;
      entries_q       <= 13'(signed'(entries_q) + entries_delta_q);
      entries_delta_q <= '0;

      unique case (engine_q)
        ENG_IDLE: begin
          if (cmd_pending_q) begin
            op_q          <= OP_CMD;
            cmd_pending_q <= 1'b0;
            if (!cmd_supported || !cmd_index_ok) begin
              respond_q <= 1'b1;
            end else begin
              engine_q <= ENG_READ;
            end
          end else if (learn_pending) begin
            op_q     <= OP_LEARN;
            engine_q <= ENG_READ;
          end else if (age_active_q) begin
            op_q     <= OP_AGE;
            engine_q <= ENG_READ;
          end
        end
        ENG_READ: begin
          if (access_grant) engine_q <= ENG_WAIT;
        end
        ENG_WAIT: begin
          if (result_access) begin
            entries_delta_q <= next_delta;
            learn_full_q    <= next_learn_full;
            if (next_wen != '0) begin
              engine_q <= ENG_WRITE;
            end else begin
              engine_q  <= ENG_IDLE;
              respond_q <= (op_q == OP_CMD);
            end
          end
        end
        default: begin
          if (access_grant) begin
            engine_q  <= ENG_IDLE;
            respond_q <= (op_q == OP_CMD);
          end
        end
      endcase
    end
  end

  // Operation data
  always_ff @(posedge clk_i) begin
    if (cmd_start_i) cmd_q <= cmd_i;

    if (engine_q == ENG_IDLE) begin
      if (cmd_pending_q) begin
        key_q <= cmd_key;
        set_q <= cmd_by_index ? cmd_q.index[SET_W-1:0] : set_of(cmd_key);
        rsp_q <= '{done: 1'b1, status: TBL_BAD_INDEX, index: cmd_q.index, data: '0};
      end else if (learn_pending) begin
        learn_port_q <= learn_head.port;
        key_q <= key_of(learn_head.vid, learn_head.mac);
        set_q <= set_of(key_of(learn_head.vid, learn_head.mac));
      end else begin
        set_q <= age_set_q;
      end
    end

    if ((engine_q == ENG_WAIT) && result_access) begin
      wen_q   <= next_wen;
      wdata_q <= next_wdata;
      rsp_q   <= next_rsp;
    end
  end

  assign access_valid = (engine_q == ENG_READ) || (engine_q == ENG_WRITE);
  assign access_write = (engine_q == ENG_WRITE);
  assign access_set   = set_q;
  assign access_key   = key_q;
  assign access_wen   = wen_q;
  assign access_wdata = wdata_q;

  always_comb begin
    rsp_o      = rsp_q;
    rsp_o.done = respond_q;
  end

  assign learn_full_drop_o = learn_full_q;
  assign entries_o         = entries_q;

  `MTN_ASSERT(LearnPortInRange, learn_valid_i |-> (32'(learn_i.port) <= N_LINE_PORTS), clk_i,
              rst_ni)
  `MTN_ASSERT_NEVER(CommandWhileBusy,
                    cmd_start_i && (cmd_pending_q || (engine_q != ENG_IDLE && op_q == OP_CMD)),
                    clk_i, rst_ni)
  `MTN_ASSERT_NEVER(LearnQueueOverflow, 32'(learn_count) > LEARN_DEPTH, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(EntriesOverflow, entries_q > 13'(WAYS * FDB_SETS), clk_i, rst_ni)

endmodule
