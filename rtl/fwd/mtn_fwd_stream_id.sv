// Stream identification by destination or source address and VID.

`include "mtn_assert.svh"

module mtn_fwd_stream_id #(
    parameter int unsigned N_STREAMS     = 1024,
    parameter int unsigned N_STREAM_SETS = 1024
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    output logic                        init_done_o,
    // lookup (stage 2 in, stage 5 out)
    input  logic                        lookup_valid_i,
    input  mtn_pkg::vid_t               lookup_vid_i,
    input  mtn_pkg::mac_t               lookup_dst_mac_i,
    input  mtn_pkg::mac_t               lookup_src_mac_i,
    output logic                        stream_valid_o,
    output mtn_pkg::stream_t            stream_o,
    // table commands
    input  logic                        cmd_start_i,
    input  mtn_fwd_pkg::fwd_cmd_t       cmd_i,
    output mtn_pkg::tbl_rsp_t           rsp_o,
    output logic                  [5:0] cam_entries_o
);

  import mtn_pkg::*;
  import mtn_fwd_pkg::*;

  localparam int unsigned SET_W = $clog2(N_STREAM_SETS);
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned NUM_TABLES = 2;  // 0 destination key, 1 source key

  typedef struct packed {
    logic    valid;
    key_t    key;
    stream_t handle;
  } entry_t;

  typedef struct packed {
    logic    source;
    key_t    key;
    stream_t handle;
  } cam_entry_t;

  // A table uses the low bits of the hash.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SET_W-1:0] set_of(key_t key);
    logic [15:0] hash;
    hash = set_hash(key);
    return hash[SET_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [TBL_DATA_W-1:0] entry_data(logic valid, logic source, key_t key,
                                                       stream_t handle);
    logic [TBL_DATA_W-1:0] data;
    data         = '0;
    data[59:0]   = key;
    data[64]     = source;
    data[105:96] = handle;
    data[127]    = valid;
    return data;
  endfunction

  // TABLES
  key_t   [NUM_TABLES-1:0]           lookup_key;
  logic   [NUM_TABLES-1:0]           table_init_done;
  logic   [NUM_TABLES-1:0]           access_valid;
  logic   [NUM_TABLES-1:0]           access_ready;
  logic                              access_write;
  logic   [     SET_W-1:0]           access_set;
  key_t                              access_key;
  logic   [      WAYS-1:0]           access_wen;
  entry_t [      WAYS-1:0]           access_wdata;
  logic   [NUM_TABLES-1:0]           result_lookup;
  logic   [NUM_TABLES-1:0]           result_access;
  logic   [NUM_TABLES-1:0][WAYS-1:0] result_hit;
  entry_t [NUM_TABLES-1:0][WAYS-1:0] result_entry;

  assign lookup_key[0] = key_of(lookup_vid_i, lookup_dst_mac_i);
  assign lookup_key[1] = key_of(lookup_vid_i, lookup_src_mac_i);

  for (genvar t = 0; t < NUM_TABLES; t++) begin : g_table
    mtn_fwd_ways #(
        .N_SETS   (N_STREAM_SETS),
        .PAYLOAD_W(STREAM_W)
    ) u_ways (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .init_done_o    (table_init_done[t]),
        .lookup_valid_i (lookup_valid_i),
        .lookup_set_i   (set_of(lookup_key[t])),
        .lookup_key_i   (lookup_key[t]),
        .access_valid_i (access_valid[t]),
        .access_ready_o (access_ready[t]),
        .access_write_i (access_write),
        .access_set_i   (access_set),
        .access_key_i   (access_key),
        .access_wen_i   (access_wen),
        .access_wdata_i (access_wdata),
        .result_lookup_o(result_lookup[t]),
        .result_access_o(result_access[t]),
        .result_hit_o   (result_hit[t]),
        .result_entry_o (result_entry[t])
    );
  end

  assign init_done_o = &table_init_done;

  // OVERFLOW CAM
  logic       [CAM_ENTRIES-1:0]                  cam_valid_q;
  cam_entry_t [CAM_ENTRIES-1:0]                  cam_q;
  key_t       [ NUM_TABLES-1:0]                  cam_key_q;
  logic                                          cam_compare_q;
  logic       [ NUM_TABLES-1:0][CAM_ENTRIES-1:0] cam_match;
  logic       [ NUM_TABLES-1:0][CAM_ENTRIES-1:0] cam_match_q;
  logic                                          engine_read_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cam_compare_q <= 1'b0;
    else cam_compare_q <= lookup_valid_i || engine_read_grant;
  end

  always_ff @(posedge clk_i) begin
    if (lookup_valid_i) begin
      cam_key_q <= lookup_key;
    end else if (engine_read_grant) begin
      cam_key_q <= {access_key, access_key};
    end
  end

  for (genvar t = 0; t < NUM_TABLES; t++) begin : g_cam_port
    for (genvar entry = 0; entry < CAM_ENTRIES; entry++) begin : g_cam_entry
      assign cam_match[t][entry] = cam_valid_q[entry] && (cam_q[entry].source == 1'(t)) &&
          (cam_q[entry].key == cam_key_q[t]);
    end
  end

  // Compare and select are a cycle apart to meet the clock with 60-bit keys.
  always_ff @(posedge clk_i) begin
    if (cam_compare_q) cam_match_q <= cam_match;
  end

  // LOOKUP SELECT
  logic    select_valid;
  stream_t select_handle;

  always_comb begin
    select_valid  = 1'b0;
    select_handle = '0;
    for (int t = NUM_TABLES - 1; t >= 0; t--) begin
      for (int entry = CAM_ENTRIES - 1; entry >= 0; entry--) begin
        if (cam_match_q[t][entry]) begin
          select_valid  = 1'b1;
          select_handle = cam_q[entry].handle;
        end
      end
      for (int way = WAYS - 1; way >= 0; way--) begin
        if (result_hit[t][way]) begin
          select_valid  = 1'b1;
          select_handle = result_entry[t][way].handle;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (|result_lookup) begin
      stream_valid_o <= select_valid;
      stream_o       <= select_handle;
    end
  end

  // ENGINE
  typedef enum logic [1:0] {
    ENG_IDLE,
    ENG_READ,
    ENG_WAIT,
    ENG_WRITE
  } engine_e;

  engine_e              engine_q;
  logic                 cmd_pending_q;
  fwd_cmd_t             cmd_q;
  logic                 source_q;
  logic     [SET_W-1:0] set_q;
  key_t                 key_q;
  logic     [ WAYS-1:0] wen_q;
  entry_t   [ WAYS-1:0] wdata_q;
  tbl_rsp_t             rsp_q;
  logic                 respond_q;

  // Command decode
  logic                 cmd_source;
  key_t                 cmd_key;
  stream_t              cmd_handle;
  logic                 cmd_in_cam;
  logic     [WAY_W-1:0] cmd_way;
  logic     [CAM_W-1:0] cmd_cam_entry;
  logic                 cmd_ok;
  logic                 cmd_direct;

  assign cmd_source    = (cmd_q.op == TBL_OP_READ) ? cmd_q.index[13] : cmd_q.data[64];
  assign cmd_key       = cmd_q.data[KEY_W-1:0];
  assign cmd_handle    = cmd_q.data[105:96];
  assign cmd_in_cam    = cmd_q.index[12];
  assign cmd_way       = cmd_q.index[10+:WAY_W];
  assign cmd_cam_entry = cmd_q.index[CAM_W-1:0];

  always_comb begin
    unique case (cmd_q.op)
      TBL_OP_READ: begin
        if (cmd_in_cam) cmd_ok = (cmd_q.index[15:14] == '0) && (cmd_q.index[11:CAM_W] == '0);
        else cmd_ok = (cmd_q.index[15:14] == '0) && (32'(cmd_q.index[9:0]) < N_STREAM_SETS);
      end
      TBL_OP_INSERT: cmd_ok = (32'(cmd_handle) < N_STREAMS);
      TBL_OP_DELETE, TBL_OP_LOOKUP: cmd_ok = 1'b1;
      default: cmd_ok = 1'b0;
    endcase
  end

  assign cmd_direct = !cmd_ok || ((cmd_q.op == TBL_OP_READ) && cmd_in_cam);

  // Result decode for the table of the command
  logic   [       WAYS-1:0] way_hit;
  entry_t [       WAYS-1:0] way_entry;
  logic   [CAM_ENTRIES-1:0] cam_hit;
  logic                     any_hit;
  logic   [      WAY_W-1:0] hit_way;
  logic                     any_cam_hit;
  logic   [      CAM_W-1:0] cam_hit_entry;
  logic                     any_free;
  logic   [      WAY_W-1:0] free_way;
  logic                     any_cam_free;
  logic   [      CAM_W-1:0] cam_free_entry;

  assign way_hit   = result_hit[source_q];
  assign way_entry = result_entry[source_q];
  assign cam_hit   = cam_match_q[source_q];

  always_comb begin
    any_hit        = |way_hit;
    hit_way        = '0;
    any_free       = 1'b0;
    free_way       = '0;
    any_cam_hit    = |cam_hit;
    cam_hit_entry  = '0;
    any_cam_free   = 1'b0;
    cam_free_entry = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (way_hit[way]) hit_way = WAY_W'(way);
      if (!way_entry[way].valid) begin
        any_free = 1'b1;
        free_way = WAY_W'(way);
      end
    end
    for (int entry = CAM_ENTRIES - 1; entry >= 0; entry--) begin
      if (cam_hit[entry]) cam_hit_entry = CAM_W'(entry);
      if (!cam_valid_q[entry]) begin
        any_cam_free   = 1'b1;
        cam_free_entry = CAM_W'(entry);
      end
    end
  end

  function automatic logic [15:0] way_index(logic source, logic [WAY_W-1:0] way,
                                            logic [SET_W-1:0] set);
    return {2'b00, source, 1'b0, way, 10'(set)};
  endfunction

  function automatic logic [15:0] cam_index(logic source, logic [CAM_W-1:0] entry);
    return {2'b00, source, 1'b1, 12'(entry)};
  endfunction

  // Outcome of one command from the set read and the CAM compare
  logic     [ WAYS-1:0] next_wen;
  entry_t   [ WAYS-1:0] next_wdata;
  tbl_rsp_t             next_rsp;
  logic                 cam_write;
  logic                 cam_clear;
  logic     [CAM_W-1:0] cam_target;
  entry_t               new_entry;

  assign new_entry = '{valid: 1'b1, key: key_q, handle: cmd_handle};

  always_comb begin
    next_wen        = '0;
    next_wdata      = way_entry;
    next_rsp        = '0;
    next_rsp.done   = 1'b1;
    next_rsp.status = TBL_OK;
    next_rsp.index  = cmd_q.index;
    cam_write       = 1'b0;
    cam_clear       = 1'b0;
    cam_target      = cam_hit_entry;

    unique case (cmd_q.op)
      TBL_OP_INSERT: begin
        if (any_hit) begin
          next_rsp.status = TBL_EXISTS;
          next_rsp.index  = way_index(source_q, hit_way, set_q);
        end else if (any_cam_hit) begin
          next_rsp.status = TBL_EXISTS;
          next_rsp.index  = cam_index(source_q, cam_hit_entry);
        end else if (any_free) begin
          next_wen[free_way]   = 1'b1;
          next_wdata[free_way] = new_entry;
          next_rsp.index       = way_index(source_q, free_way, set_q);
        end else if (any_cam_free) begin
          cam_write      = 1'b1;
          cam_target     = cam_free_entry;
          next_rsp.index = cam_index(source_q, cam_free_entry);
        end else begin
          next_rsp.status = TBL_FULL;
          next_rsp.index  = way_index(source_q, '0, set_q);
        end
      end
      TBL_OP_DELETE: begin
        if (any_hit) begin
          next_wen[hit_way]   = 1'b1;
          next_wdata[hit_way] = '0;
          next_rsp.index      = way_index(source_q, hit_way, set_q);
        end else if (any_cam_hit) begin
          cam_clear      = 1'b1;
          next_rsp.index = cam_index(source_q, cam_hit_entry);
        end else begin
          next_rsp.status = TBL_NOT_FOUND;
        end
      end
      TBL_OP_LOOKUP: begin
        if (any_hit) begin
          next_rsp.index = way_index(source_q, hit_way, set_q);
          next_rsp.data =
              entry_data(1'b1, source_q, way_entry[hit_way].key, way_entry[hit_way].handle);
        end else if (any_cam_hit) begin
          next_rsp.index = cam_index(source_q, cam_hit_entry);
          next_rsp.data =
              entry_data(1'b1, source_q, cam_q[cam_hit_entry].key, cam_q[cam_hit_entry].handle);
        end else begin
          next_rsp.status = TBL_NOT_FOUND;
        end
      end
      default: begin
        next_rsp.data = entry_data(way_entry[cmd_way].valid, source_q, way_entry[cmd_way].key,
                                   way_entry[cmd_way].handle);
      end
    endcase
  end

  // Sequencing
  logic result_ready;
  logic access_grant;

  assign result_ready      = result_access[source_q];
  assign access_grant      = access_valid[source_q] && access_ready[source_q];
  assign engine_read_grant = (engine_q == ENG_READ) && access_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_q      <= ENG_IDLE;
      cmd_pending_q <= 1'b0;
      respond_q     <= 1'b0;
    end else begin
      respond_q <= 1'b0;
      if (cmd_start_i) cmd_pending_q <= 1'b1;
      unique case (engine_q)
        ENG_IDLE: begin
          if (cmd_pending_q) begin
            cmd_pending_q <= 1'b0;
            if (cmd_direct) respond_q <= 1'b1;
            else engine_q <= ENG_READ;
          end
        end
        ENG_READ: begin
          if (access_grant) engine_q <= ENG_WAIT;
        end
        ENG_WAIT: begin
          if (result_ready) begin
            if (next_wen != '0) begin
              engine_q <= ENG_WRITE;
            end else begin
              engine_q  <= ENG_IDLE;
              respond_q <= 1'b1;
            end
          end
        end
        default: begin
          if (access_grant) begin
            engine_q  <= ENG_IDLE;
            respond_q <= 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_start_i) cmd_q <= cmd_i;

    if ((engine_q == ENG_IDLE) && cmd_pending_q) begin
      source_q <= cmd_source;
      key_q <= cmd_key;
      set_q <= (cmd_q.op == TBL_OP_READ) ? cmd_q.index[SET_W-1:0] : set_of(cmd_key);
      rsp_q <= '{
          done: 1'b1,
          status: cmd_ok ? TBL_OK : TBL_BAD_INDEX,
          index: cmd_q.index,
          data: '0
      };
      if (cmd_ok) begin
        rsp_q.data <= entry_data(
            cam_valid_q[cmd_cam_entry] && (cam_q[cmd_cam_entry].source == cmd_source),
            cmd_source,
            cam_q[cmd_cam_entry].key,
            cam_q[cmd_cam_entry].handle
        );
      end
    end

    if ((engine_q == ENG_WAIT) && result_ready) begin
      wen_q   <= next_wen;
      wdata_q <= next_wdata;
      rsp_q   <= next_rsp;
    end
  end

  // CAM entries and their count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cam_valid_q <= '0;
    end else if ((engine_q == ENG_WAIT) && result_ready) begin
      if (cam_write) cam_valid_q[cam_target] <= 1'b1;
      if (cam_clear) cam_valid_q[cam_target] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((engine_q == ENG_WAIT) && result_ready && cam_write) begin
      cam_q[cam_target].source <= source_q;
      cam_q[cam_target].key    <= key_q;
      cam_q[cam_target].handle <= cmd_handle;
    end
  end

  logic [5:0] cam_count;

  always_comb begin
    cam_count = '0;
    for (int entry = 0; entry < CAM_ENTRIES; entry++) begin
      cam_count = cam_count + 6'(cam_valid_q[entry]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cam_entries_o <= '0;
    else cam_entries_o <= cam_count;
  end

  for (genvar t = 0; t < NUM_TABLES; t++) begin : g_access
    assign access_valid[t] = (source_q == 1'(t)) &&
        ((engine_q == ENG_READ) || (engine_q == ENG_WRITE));
  end

  assign access_write = (engine_q == ENG_WRITE);
  assign access_set   = set_q;
  assign access_key   = key_q;
  assign access_wen   = wen_q;
  assign access_wdata = wdata_q;

  always_comb begin
    rsp_o      = rsp_q;
    rsp_o.done = respond_q;
  end

  `MTN_ASSERT_NEVER(CommandWhileBusy, cmd_start_i && (cmd_pending_q || (engine_q != ENG_IDLE)),
                    clk_i, rst_ni)
  `MTN_ASSERT_NEVER(DuplicateKey, result_lookup[0] && ($countones(result_hit[0]) + $countones
                    (cam_match_q[0]) > 1), clk_i, rst_ni)
  `MTN_ASSERT(StreamHandleInRange,
              result_lookup[0] && select_valid |-> (32'(select_handle) < N_STREAMS), clk_i, rst_ni)

endmodule
