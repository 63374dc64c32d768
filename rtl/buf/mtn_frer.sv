// Frame replication and elimination in commit: generation, splitting, individual and sequence recovery.

`include "mtn_assert.svh"

module mtn_frer
  import mtn_pkg::*;
  import mtn_store_pkg::*;
#(
    parameter  int unsigned N_LINE_PORTS = 10,
    parameter  int unsigned N_STREAMS    = 1024,
    localparam int unsigned N_PORTS      = N_LINE_PORTS + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // frame enters, in the cycle of its policing request
    input logic              frame_valid_i,
    input stream_t           frame_stream_i,
    input port_t             frame_port_i,
    input logic              frame_rtag_valid_i,
    input logic       [15:0] frame_rtag_seq_i,
    input port_mask_t        frame_dest_i,

    // four cycles after entry: the frame passed policing
    input logic frame_alive_i,

    // eight cycles after entry
    output logic              out_valid_o,
    output logic              out_drop_o,     // every copy discarded, or a returning copy
    output logic              out_loop_o,     // generated stream arriving off its talker ports
    output port_mask_t        out_dest_o,
    output port_mask_t        out_insert_o,
    output port_mask_t        out_strip_o,
    output logic       [15:0] out_seq_o,

    input  tbl_req_t tbl_req_i,
    output tbl_rsp_t tbl_rsp_o,
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,
    output logic     init_done_o,
    output logic     irq_latent_o
);

  localparam int unsigned STREAM_IDX_W = $clog2(N_STREAMS);
  localparam int unsigned IND_DEPTH = 2 * N_STREAMS;
  localparam int unsigned IND_IDX_W = $clog2(IND_DEPTH);

  typedef struct packed {
    logic       valid;
    stream_t    stream;
    port_t      port;
    logic       rtag_valid;
    logic [15:0] rtag_seq;
    port_mask_t dest;
  } entry_t;

  typedef struct packed {
    logic                    valid;
    logic                    alive;
    logic                    generated;
    logic                    loop;
    logic                    recover;
    logic                    use_ind;
    logic                    use_seq;
    stream_t                 stream;
    port_t                   port;
    logic [IND_IDX_W-1:0]    ind_index;
    logic [STREAM_IDX_W-1:0] seq_index;
    logic                    rtag_valid;
    logic [15:0]             rtag_seq;
    port_mask_t              dest;
    port_mask_t              recovery;
    port_mask_t              insert;
    port_mask_t              strip;
  } work_t;

  // INITIALIZATION
  logic [STREAM_IDX_W:0] init_index_q;
  logic                  init_own_q;
  logic                  ind_init_done;
  logic                  seq_init_done;
  logic                  init_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_index_q <= '0;
      init_own_q   <= 1'b0;
    end else if (!init_own_q) begin
      init_index_q <= init_index_q + 1'b1;
      init_own_q   <= (init_index_q == (STREAM_IDX_W + 1)'(N_STREAMS - 1));
    end
  end

  assign init_done   = init_own_q && ind_init_done && seq_init_done;
  assign init_done_o = init_done;

  // TABLE COMMAND DECODE
  typedef enum logic [2:0] {
    ST_IDLE,
    ST_STREAM_READ,    // waiting for a free read port of the stream table
    ST_GENERATION,    // waiting for the generation record
    ST_RECOVERY,      // waiting for a recovery engine
    ST_ANSWER
  } tbl_state_e;

  tbl_state_e            tbl_state_q;
  tbl_req_t              tbl_q;
  tbl_status_e           tbl_status_q;
  logic [TBL_DATA_W-1:0] tbl_result_q;
  logic                  tbl_kick_q;  // engine command, or stream read, in the previous cycle
  logic                  gen_tbl_issue;
  logic                  gen_tbl_done;
  logic [          47:0] gen_tbl_record;
  logic                  ind_tbl_valid;
  logic                  seq_tbl_valid;
  logic                  ind_tbl_done;
  logic                  seq_tbl_done;
  logic [TBL_DATA_W-1:0] ind_tbl_data;
  logic [TBL_DATA_W-1:0] seq_tbl_data;

  // STREAM CONFIGURATION
  logic                           cfg_re;
  logic [STREAM_IDX_W-1:0]        cfg_raddr;
  frer_stream_cfg_t               cfg_rdata;
  logic                           cfg_we;
  logic [STREAM_IDX_W-1:0]        cfg_waddr;
  frer_stream_cfg_t               cfg_wdata;
  logic                           tbl_cfg_read;

  function automatic frer_stream_cfg_t cfg_of(logic [127:0] data);
    logic [3:0][31:0] words;
    frer_stream_cfg_t cfg;
    words            = data;
    cfg              = '0;
    cfg.gen_enable   = words[0][16];
    cfg.seq_enable   = words[0][17];
    cfg.ind_enable   = words[0][18];
    cfg.talker       = port_mask_t'(words[0][10:0]);
    cfg.split        = port_mask_t'(words[1][10:0]);
    cfg.recovery     = port_mask_t'(words[1][26:16]);
    cfg.rtag_insert  = port_mask_t'(words[2][10:0]);
    cfg.rtag_strip   = port_mask_t'(words[2][26:16]);
    cfg.compound     = stream_t'(words[3][9:0]);
    cfg.ind_port_1   = port_t'(words[3][19:16]);
    return cfg;
  endfunction

  function automatic logic [TBL_DATA_W-1:0] stream_data(frer_stream_cfg_t cfg, logic [47:0] gen);
    logic [7:0][31:0] words;
    words    = '0;
    words[0] = {13'd0, cfg.ind_enable, cfg.seq_enable, cfg.gen_enable, 5'd0, 11'(cfg.talker)};
    words[1] = {5'd0, 11'(cfg.recovery), 5'd0, 11'(cfg.split)};
    words[2] = {5'd0, 11'(cfg.rtag_strip), 5'd0, 11'(cfg.rtag_insert)};
    words[3] = {12'd0, cfg.ind_port_1, 6'd0, cfg.compound};
    words[4] = 32'(gen[15:0]);
    words[5] = gen[47:16];
    return words;
  endfunction

  // Commands wait until every sweep after reset is over, the recovery
  // sweeps included, as the other FRER tables do.
  assign tbl_cfg_read = (tbl_state_q == ST_STREAM_READ) && !frame_valid_i && init_done;
  assign cfg_re       = frame_valid_i || tbl_cfg_read;
  assign cfg_raddr    = frame_valid_i ? STREAM_IDX_W'(frame_stream_i) :
      STREAM_IDX_W'(tbl_q.index);
  assign cfg_we       = !init_own_q || ((tbl_state_q == ST_STREAM_READ) && tbl_cfg_read &&
      (tbl_q.op == TBL_OP_WRITE));
  assign cfg_waddr    = init_own_q ? STREAM_IDX_W'(tbl_q.index) :
      init_index_q[STREAM_IDX_W-1:0];
  assign cfg_wdata    = init_own_q ? cfg_of(tbl_q.data[127:0]) : '0;

  mtn_ram_1r1w #(
      .WIDTH($bits(frer_stream_cfg_t)),
      .DEPTH(N_STREAMS)
  ) u_stream_cfg (
      .clk_i  (clk_i),
      .re_i   (cfg_re),
      .raddr_i(cfg_raddr),
      .rdata_o(cfg_rdata),
      .we_i   (cfg_we),
      .waddr_i(cfg_waddr),
      .wdata_i(cfg_wdata)
  );

  // FRAME PIPELINE
  entry_t f1_q;
  work_t  f2_q;
  work_t  f3_q;
  work_t  f4_q;
  work_t  f5_q;
  work_t  f6_q;
  work_t  f7_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_q <= '0;
    end else begin
      f1_q <= '{
          valid: frame_valid_i,
          stream: frame_stream_i,
          port: frame_port_i,
          rtag_valid: frame_rtag_valid_i,
          rtag_seq: frame_rtag_seq_i,
          dest: frame_dest_i
      };
    end
  end

  // configuration applied
  work_t f1_work;

  always_comb begin
    logic       talker;
    port_mask_t dest;
    talker            = cfg_rdata.talker[f1_q.port];
    dest              = f1_q.dest;
    f1_work           = '0;
    f1_work.valid     = f1_q.valid;
    f1_work.generated = cfg_rdata.gen_enable && talker;
    f1_work.loop      = cfg_rdata.gen_enable && !talker;
    if (f1_work.generated) begin
      dest = dest | cfg_rdata.split;
    end
    f1_work.dest       = dest;
    f1_work.recovery   = cfg_rdata.recovery;
    f1_work.recover    = !cfg_rdata.gen_enable && ((dest & cfg_rdata.recovery) != '0) &&
        (cfg_rdata.ind_enable || cfg_rdata.seq_enable);
    f1_work.use_ind    = cfg_rdata.ind_enable;
    f1_work.use_seq    = cfg_rdata.seq_enable;
    f1_work.stream     = f1_q.stream;
    f1_work.port       = f1_q.port;
    f1_work.ind_index  = IND_IDX_W'({STREAM_IDX_W'(f1_q.stream), f1_q.port == cfg_rdata.ind_port_1});
    f1_work.seq_index  = STREAM_IDX_W'(cfg_rdata.compound);
    f1_work.rtag_valid = f1_q.rtag_valid;
    f1_work.rtag_seq   = f1_q.rtag_seq;
    f1_work.insert     = cfg_rdata.rtag_insert;
    f1_work.strip      = cfg_rdata.rtag_strip;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_q <= '0;
      f3_q <= '0;
      f4_q <= '0;
      f5_q <= '0;
      f6_q <= '0;
      f7_q <= '0;
    end else begin
      f2_q <= f1_work;
      f3_q <= f2_q;
      f4_q <= f3_q;
      f5_q <= f4_q;
      f5_q.alive <= f4_q.valid && frame_alive_i;
      f6_q <= f5_q;
      f7_q <= f6_q;
    end
  end

  // GENERATION LOOP
  // GenSeqNum and the generation resets per stream, updated one cycle after
  // the read, with the two writes in flight forwarded.
  typedef struct packed {
    logic [31:0] resets;
    logic [15:0] seq;
  } gen_rec_t;

  logic                    gen_frame;
  logic                    gen_re;
  logic [STREAM_IDX_W-1:0] gen_raddr;
  gen_rec_t                gen_rdata;
  logic                    g1_frame_q;
  logic                    g1_table_q;
  logic [STREAM_IDX_W-1:0] g1_index_q;
  logic                    gw_valid_q;
  logic [STREAM_IDX_W-1:0] gw_index_q;
  gen_rec_t                gw_rec_q;
  logic                    gw2_valid_q;
  logic [STREAM_IDX_W-1:0] gw2_index_q;
  gen_rec_t                gw2_rec_q;
  gen_rec_t                gen_now;
  gen_rec_t                gen_next;
  logic                    gen_changed;
  logic [            15:0] gen_seq_q;
  logic [            15:0] gen_seq_late_q;
  logic [            15:0] gen_seq;

  assign gen_frame     = f4_q.valid && frame_alive_i && f4_q.generated;
  logic gen_sent_q;

  assign gen_tbl_issue = (tbl_state_q == ST_GENERATION) && !gen_sent_q && !gen_frame;
  assign gen_re        = gen_frame || gen_tbl_issue;
  assign gen_raddr     = gen_frame ? STREAM_IDX_W'(f4_q.stream) :
      STREAM_IDX_W'(tbl_q.index);

  mtn_ram_1r1w #(
      .WIDTH($bits(gen_rec_t)),
      .DEPTH(N_STREAMS)
  ) u_generation (
      .clk_i  (clk_i),
      .re_i   (gen_re),
      .raddr_i(gen_raddr),
      .rdata_o(gen_rdata),
      .we_i   (!init_own_q || gw_valid_q),
      .waddr_i(init_own_q ? gw_index_q : init_index_q[STREAM_IDX_W-1:0]),
      .wdata_i(init_own_q ? gw_rec_q : '0)
  );

  always_comb begin
    logic [1:0] command;
    command = tbl_q.data[129:128];
    if (gw_valid_q && (gw_index_q == g1_index_q)) begin
      gen_now = gw_rec_q;
    end else if (gw2_valid_q && (gw2_index_q == g1_index_q)) begin
      gen_now = gw2_rec_q;
    end else begin
      gen_now = gen_rdata;
    end
    gen_next    = gen_now;
    gen_changed = 1'b0;
    if (g1_frame_q) begin
      gen_next.seq = gen_now.seq + 16'd1;
      gen_changed  = 1'b1;
    end
    if (g1_table_q && (tbl_q.op == TBL_OP_WRITE)) begin
      // word 4: bit 0 resets the generator, bit 1 clears its reset count
      if (command[1]) begin
        gen_next.resets = '0;
      end
      if (command[0]) begin
        gen_next.seq    = '0;
        gen_next.resets = gen_next.resets + 32'd1;
      end
      gen_changed = command != '0;
    end
  end

  assign gen_seq        = gen_now.seq;
  assign gen_tbl_done   = g1_table_q;
  assign gen_tbl_record = gen_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g1_frame_q  <= 1'b0;
      g1_table_q  <= 1'b0;
      g1_index_q  <= '0;
      gw_valid_q  <= 1'b0;
      gw_index_q  <= '0;
      gw_rec_q    <= '0;
      gw2_valid_q <= 1'b0;
      gw2_index_q <= '0;
      gw2_rec_q   <= '0;
      gen_seq_q   <= '0;
      gen_seq_late_q <= '0;
      gen_sent_q  <= 1'b0;
    end else begin
      gen_sent_q  <= (tbl_state_q == ST_GENERATION) && (gen_sent_q || gen_tbl_issue);
      g1_frame_q  <= gen_frame;
      g1_table_q  <= gen_tbl_issue;
      g1_index_q  <= gen_raddr;
      gw_valid_q  <= gen_changed;
      gw_index_q  <= g1_index_q;
      gw_rec_q    <= gen_next;
      gw2_valid_q <= gw_valid_q;
      gw2_index_q <= gw_index_q;
      gw2_rec_q   <= gw_rec_q;
      if (g1_frame_q) begin
        gen_seq_q <= gen_seq;
      end
      gen_seq_late_q <= gen_seq_q;
    end
  end

  // RECOVERY
  logic                    tick;
  logic [      TICK_W-1:0] now_tick;
  logic                    ind_frame;
  logic                    ind_pass;
  logic                    ind_ok_q;
  logic                    seq_frame;
  logic                    seq_pass;
  logic                    ind_latent;
  logic [   IND_IDX_W-1:0] ind_latent_index;
  logic                    seq_latent;
  logic [STREAM_IDX_W-1:0] seq_latent_index;

  // Individual recovery reads its record once policing has passed the frame,
  // and sequence recovery one cycle later. Each updates its record two cycles
  // after the read, sequence recovery only when individual recovery passed
  // the frame.
  assign ind_frame = f4_q.valid && frame_alive_i && f4_q.recover && f4_q.use_ind;
  assign seq_frame = f5_q.alive && f5_q.recover && f5_q.use_seq;

  mtn_frer_recovery #(
      .DEPTH(IND_DEPTH)
  ) u_individual (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .frame_valid_i    (ind_frame),
      .frame_index_i    (f4_q.ind_index),
      .frame_seq_valid_i(f4_q.rtag_valid),
      .frame_seq_i      (f4_q.rtag_seq),
      .frame_enable_i   (1'b1),
      .frame_pass_o     (ind_pass),
      .frame_next_i     (f3_q.valid && f3_q.recover && f3_q.use_ind),
      .tick_i           (tick),
      .now_tick_i       (now_tick),
      .latent_error_o   (ind_latent),
      .latent_index_o   (ind_latent_index),
      .tbl_valid_i      (ind_tbl_valid),
      .tbl_write_i      (tbl_q.op == TBL_OP_WRITE),
      .tbl_counters_i   (tbl_q.index[15]),
      .tbl_index_i      (IND_IDX_W'(tbl_q.index[14:0])),
      .tbl_data_i       (tbl_q.data),
      .tbl_done_o       (ind_tbl_done),
      .tbl_data_o       (ind_tbl_data),
      .init_done_o      (ind_init_done)
  );

  mtn_frer_recovery #(
      .DEPTH(N_STREAMS)
  ) u_sequence (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .frame_valid_i    (seq_frame),
      .frame_index_i    (f5_q.seq_index),
      .frame_seq_valid_i(f5_q.rtag_valid),
      .frame_seq_i      (f5_q.rtag_seq),
      .frame_enable_i   (ind_ok_q),
      .frame_pass_o     (seq_pass),
      .frame_next_i     (f4_q.valid && f4_q.recover && f4_q.use_seq),
      .tick_i           (tick),
      .now_tick_i       (now_tick),
      .latent_error_o   (seq_latent),
      .latent_index_o   (seq_latent_index),
      .tbl_valid_i      (seq_tbl_valid),
      .tbl_write_i      (tbl_q.op == TBL_OP_WRITE),
      .tbl_counters_i   (tbl_q.index[15]),
      .tbl_index_i      (STREAM_IDX_W'(tbl_q.index[14:0])),
      .tbl_data_i       (tbl_q.data),
      .tbl_done_o       (seq_tbl_done),
      .tbl_data_o       (seq_tbl_data),
      .init_done_o      (seq_init_done)
  );

  logic [1:0] ind_frame_q;
  logic [1:0] seq_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ind_frame_q <= '0;
      ind_ok_q    <= 1'b0;
      seq_frame_q <= '0;
    end else begin
      ind_frame_q <= {ind_frame_q[0], ind_frame};
      ind_ok_q    <= !ind_frame_q[1] || ind_pass;
      seq_frame_q <= {seq_frame_q[0], seq_frame};
    end
  end

  // OUTCOME
  logic       discard;
  port_mask_t kept;
  logic       seq_ok;
  logic       loop;
  port_t      out_port_q;

  assign seq_ok  = !seq_frame_q[1] || seq_pass;
  assign discard = f7_q.alive && f7_q.recover && !(ind_ok_q && seq_ok);
  assign kept    = discard ? (f7_q.dest & ~f7_q.recovery) : f7_q.dest;
  assign loop    = f7_q.alive && f7_q.loop;

  // The generated number was registered one cycle after the generation read
  // and waits one more cycle for recovery.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o  <= 1'b0;
      out_drop_o   <= 1'b0;
      out_loop_o   <= 1'b0;
      out_dest_o   <= '0;
      out_insert_o <= '0;
      out_strip_o  <= '0;
      out_seq_o    <= '0;
      out_port_q   <= '0;
    end else begin
      out_valid_o  <= f7_q.valid;
      out_loop_o   <= loop;
      out_drop_o   <= loop || (discard && (kept[N_PORTS-1:0] == '0));
      out_dest_o   <= kept;
      out_insert_o <= f7_q.insert;
      out_strip_o  <= f7_q.strip;
      out_seq_o    <= (f7_q.alive && f7_q.generated) ? gen_seq_late_q : f7_q.rtag_seq;
      out_port_q   <= f7_q.port;
    end
  end

  // TICKS AND REGISTERS
  mtn_frer_regs #(
      .N_LINE_PORTS(N_LINE_PORTS),
      .IND_IDX_W   (IND_IDX_W),
      .SEQ_IDX_W   (STREAM_IDX_W)
  ) u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .reg_req_i         (reg_req_i),
      .reg_rsp_o         (reg_rsp_o),
      .init_done_i       (init_done),
      .tick_o            (tick),
      .now_tick_o        (now_tick),
      .ind_latent_i      (ind_latent),
      .ind_latent_index_i(ind_latent_index),
      .seq_latent_i      (seq_latent),
      .seq_latent_index_i(seq_latent_index),
      .drop_valid_i      (out_valid_o && out_drop_o),
      .drop_loop_i       (out_loop_o),
      .drop_port_i       (out_port_q)
  );

  assign irq_latent_o = ind_latent || seq_latent;

  logic unused_bits;
  assign unused_bits = ^{tbl_q.valid, f7_q.use_ind, f7_q.use_seq, f7_q.stream,
                         f7_q.ind_index, f7_q.seq_index, f7_q.loop, f7_q.valid, f7_q.rtag_valid};

  // TABLES
  logic                  tbl_accept;
  logic [15:0]           record_limit;
  logic                  tbl_stream_id;
  logic                  tbl_seq_id;
  logic                  tbl_ind_id;
  logic                  tbl_op_ok;
  frer_stream_cfg_t      tbl_cfg_q;

  assign tbl_accept    = tbl_req_i.valid && (tbl_state_q == ST_IDLE);
  assign tbl_stream_id = tbl_req_i.table_id == TBL_FRER_STREAM;
  assign tbl_seq_id    = tbl_req_i.table_id == TBL_FRER_SEQ;
  assign tbl_ind_id    = tbl_req_i.table_id == TBL_FRER_IND;
  assign tbl_op_ok     = (tbl_req_i.op == TBL_OP_READ) || (tbl_req_i.op == TBL_OP_WRITE);
  assign record_limit  = tbl_ind_id ? 16'(IND_DEPTH) : 16'(N_STREAMS);
  assign ind_tbl_valid = (tbl_state_q == ST_RECOVERY) && tbl_kick_q && (tbl_q.table_id == TBL_FRER_IND);
  assign seq_tbl_valid = (tbl_state_q == ST_RECOVERY) && tbl_kick_q && (tbl_q.table_id == TBL_FRER_SEQ);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_state_q    <= ST_IDLE;
      tbl_q          <= '0;
      tbl_status_q   <= TBL_OK;
      tbl_result_q   <= '0;
      tbl_kick_q <= 1'b0;
      tbl_cfg_q      <= '0;
      tbl_rsp_o      <= '0;
    end else begin
      tbl_rsp_o.done <= 1'b0;
      tbl_kick_q <= 1'b0;
      case (tbl_state_q)
        ST_IDLE: begin
          if (tbl_accept) begin
            tbl_q <= tbl_req_i;
            if (!(tbl_stream_id || tbl_seq_id || tbl_ind_id) || !tbl_op_ok) begin
              tbl_status_q <= TBL_BAD_TABLE;
              tbl_state_q  <= ST_ANSWER;
            end else if ({1'b0, tbl_req_i.index[14:0]} >= record_limit) begin
              tbl_status_q <= TBL_BAD_INDEX;
              tbl_state_q  <= ST_ANSWER;
            end else if (tbl_stream_id && tbl_req_i.index[15]) begin
              tbl_status_q <= TBL_BAD_INDEX;
              tbl_state_q  <= ST_ANSWER;
            end else begin
              tbl_status_q <= TBL_OK;
              tbl_state_q  <= tbl_stream_id ? ST_STREAM_READ : ST_RECOVERY;
              // the engines take the command in the next cycle
              tbl_kick_q <= !tbl_stream_id;
            end
          end
        end
        ST_STREAM_READ: begin
          if (tbl_cfg_read) begin
            tbl_kick_q  <= 1'b1;
            tbl_state_q <= ST_GENERATION;
          end
        end
        ST_GENERATION: begin
          // the configuration read of the previous cycle is in cfg_rdata now
          if (tbl_kick_q) begin
            tbl_cfg_q <= cfg_rdata;
          end
          if (gen_tbl_done) begin
            tbl_result_q <= stream_data((tbl_q.op == TBL_OP_WRITE) ? cfg_of(tbl_q.data[127:0]) : tbl_cfg_q,
                                        gen_tbl_record);
            tbl_state_q <= ST_ANSWER;
          end
        end
        ST_RECOVERY: begin
          if (ind_tbl_done || seq_tbl_done) begin
            tbl_result_q <= ind_tbl_done ? ind_tbl_data : seq_tbl_data;
            tbl_state_q  <= ST_ANSWER;
          end
        end
        default: begin
          tbl_rsp_o.done   <= 1'b1;
          tbl_rsp_o.status <= tbl_status_q;
          tbl_rsp_o.index  <= tbl_q.index;
          tbl_rsp_o.data   <= (tbl_status_q == TBL_OK) ? tbl_result_q : '0;
          tbl_result_q     <= '0;
          tbl_state_q      <= ST_IDLE;
        end
      endcase
    end
  end

  // ASSERTIONS
  `MTN_ASSERT_NEVER(FrameBeforeInit, frame_valid_i && !init_done, clk_i, rst_ni)
  `MTN_ASSERT(FramesTwoCyclesApart, frame_valid_i |=> !frame_valid_i, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(CommandLost, tbl_req_i.valid && (tbl_state_q != ST_IDLE), clk_i, rst_ni)
  `MTN_ASSERT(GenerationForwarded, g1_frame_q |-> !g1_table_q, clk_i, rst_ni)

endmodule
