// Per-stream filtering and policing: SDU filters, stream gates and flow meters.

`include "mtn_assert.svh"

module mtn_psfp
  import mtn_pkg::*;
  import mtn_psfp_pkg::*;
#(
    parameter int unsigned N_LINE_PORTS   = 10,
    parameter int unsigned N_STREAMS      = 1024,
    parameter int unsigned N_STREAM_GATES = 32,
    parameter int unsigned N_METERS       = 256,
    parameter int unsigned METER_AGE_W    = ELAPSED_W  // smaller only in unit tests
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  time_bcast_t time_bcast_i,
    input  reg_req_t    reg_req_i,
    output reg_rsp_t    reg_rsp_o,
    input  tbl_req_t    tbl_req_i,
    output tbl_rsp_t    tbl_rsp_o,
    output logic        init_done_o,
    input  logic        req_valid_i,
    input  psfp_req_t   req_i,
    output logic        res_valid_o,
    output psfp_res_t   res_o,
    output logic        irq_o
);

  localparam int unsigned HANDLE_W = (N_STREAMS > 1) ? $clog2(N_STREAMS) : 1;
  localparam int unsigned METER_W = (N_METERS > 1) ? $clog2(N_METERS) : 1;
  localparam int unsigned GATE_W = (N_STREAM_GATES > 1) ? $clog2(N_STREAM_GATES) : 1;

  // METER CLOCK
  logic [ELAPSED_W-1:0] cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cycle_q <= '0;
    else cycle_q <= cycle_q + 1'b1;
  end

  // INIT SWEEP
  logic                sweep_active_q;
  logic [HANDLE_W-1:0] sweep_index_q;
  logic                meter_init_done;
  logic                gate_init_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_active_q <= 1'b1;
      sweep_index_q  <= '0;
    end else if (sweep_active_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (32'(sweep_index_q) == N_STREAMS - 1) sweep_active_q <= 1'b0;
    end
  end

  assign init_done_o = !sweep_active_q && meter_init_done && gate_init_done;

  // TABLE COMMANDS
  typedef enum logic [3:0] {
    TBL_IDLE,
    TBL_CHECK,
    TBL_FILTER_CFG,    // filter read: configuration RAM
    TBL_FILTER_HOLD,
    TBL_FILTER_COUNT,  // filter read: counter RAM
    TBL_FILTER_WRITE,
    TBL_METER_READ,
    TBL_METER_WRITE,
    TBL_GATE
  } tbl_state_e;

  tbl_state_e  tbl_state_q;
  tbl_req_t    cmd_q;
  tbl_rsp_t    rsp_q;
  logic        respond_q;
  logic        cmd_read;
  logic        cmd_filter;
  logic        cmd_meter;
  logic        cmd_gate;
  logic        cmd_index_ok;
  logic        cmd_data_ok;

  filter_cfg_t cmd_filter_cfg;
  meter_cfg_t  cmd_meter_cfg;

  assign cmd_read   = (cmd_q.op == TBL_OP_READ);
  assign cmd_filter = (cmd_q.table_id == TBL_PSFP_FILTER);
  assign cmd_meter  = (cmd_q.table_id == TBL_PSFP_METER);
  assign cmd_gate   = (cmd_q.table_id == TBL_PSFP_GATE);

  always_comb begin
    cmd_filter_cfg = '{
        max_sdu: cmd_q.data[0+:SDU_W],
        block_enable: cmd_q.data[16],
        gate: cmd_q.data[32+:GATE_ID_W],
        meter_enable: cmd_q.data[48],
        meter: cmd_q.data[40+:METER_ID_W]
    };
    cmd_meter_cfg = '{
        cir: cmd_q.data[0+:RATE_W],
        eir: cmd_q.data[32+:RATE_W],
        cbs: cmd_q.data[64+:BURST_W],
        ebs: cmd_q.data[96+:BURST_W],
        coupled: cmd_q.data[128],
        color_aware: cmd_q.data[129],
        drop_yellow: cmd_q.data[130],
        mark_red_enable: cmd_q.data[131]
    };
  end

  // Gate list index: bits 3:0 entry, bit 4 oper list, bits 12:5 gate
  always_comb begin
    cmd_index_ok = 1'b0;
    if (cmd_filter) cmd_index_ok = (32'(cmd_q.index) < N_STREAMS);
    if (cmd_meter) cmd_index_ok = (32'(cmd_q.index) < N_METERS);
    if (cmd_gate) begin
      cmd_index_ok = (32'(cmd_q.index[15:5]) < N_STREAM_GATES) &&
          (32'(cmd_q.index[3:0]) < GATE_ENTRIES);
    end
    cmd_data_ok = 1'b1;
    if (cmd_filter && !cmd_read) begin
      cmd_data_ok = (32'(cmd_filter_cfg.gate) < N_STREAM_GATES) &&
          (!cmd_filter_cfg.meter_enable || (32'(cmd_filter_cfg.meter) < N_METERS));
    end
    if (cmd_gate && !cmd_read) cmd_data_ok = !cmd_q.index[4];
  end

  // REGISTER ACCESS
  logic         access;
  logic         gate_access;
  logic         gate_hit;
  logic         gate_read_only;
  logic [ 31:0] gate_rdata;
  logic         gate_tbl_done;
  logic [127:0] gate_tbl_data;

  // DATAPATH STAGES
  typedef struct packed {
    stream_t stream;
    len_t    length;
    logic    dei;
    ts_t     ts;
  } frame_t;

  logic                        c1_valid_q;
  frame_t                      c1_q;
  logic        [ELAPSED_W-1:0] c1_time_q;

  logic                        c2_valid_q;
  logic        [ HANDLE_W-1:0] c2_stream_q;
  logic                        c2_sdu_fail_q;
  logic                        c2_meter_q;
  logic        [   GATE_W-1:0] c2_gate_q;
  logic        [    LEN_W-1:0] c2_sdu_q;
  ts_t                         c2_ts_q;

  logic                        c3_valid_q;
  logic        [ HANDLE_W-1:0] c3_stream_q;
  logic                        c3_sdu_fail_q;
  logic                        c3_gate_fail_q;
  logic                        c3_meter_q;
  logic                        c3_ipv_valid_q;
  class_t                      c3_ipv_q;

  logic                        c4_valid_q;
  logic        [ HANDLE_W-1:0] c4_stream_q;
  logic                        c4_sdu_fail_q;
  logic                        c4_gate_fail_q;
  logic                        c4_meter_q;
  logic                        c4_ipv_valid_q;
  class_t                      c4_ipv_q;
  logic                        c4_cleared_q;

  // FILTER CONFIGURATION RAM
  logic                        tbl_filter_write;
  logic                        filter_re;
  logic        [ HANDLE_W-1:0] filter_raddr;
  logic                        filter_we;
  logic        [ HANDLE_W-1:0] filter_waddr;
  filter_cfg_t                 filter_wdata;
  filter_cfg_t                 filter_rdata;

  assign filter_re    = req_valid_i || ((tbl_state_q == TBL_FILTER_CFG) && !req_valid_i);
  assign filter_raddr = req_valid_i ? req_i.stream[HANDLE_W-1:0] : cmd_q.index[HANDLE_W-1:0];
  assign filter_we    = sweep_active_q || tbl_filter_write;
  assign filter_waddr = sweep_active_q ? sweep_index_q : cmd_q.index[HANDLE_W-1:0];
  assign filter_wdata = sweep_active_q ? '0 : cmd_filter_cfg;

  mtn_ram_1r1w #(
      .WIDTH($bits(filter_cfg_t)),
      .DEPTH(N_STREAMS)
  ) u_filter_ram (
      .clk_i  (clk_i),
      .re_i   (filter_re),
      .raddr_i(filter_raddr),
      .rdata_o(filter_rdata),
      .we_i   (filter_we),
      .waddr_i(filter_waddr),
      .wdata_i(filter_wdata)
  );

  // STAGE 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
    end else begin
      c1_valid_q <= req_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    c1_q      <= '{stream: req_i.stream, length: req_i.length, dei: req_i.dei, ts: req_i.ts};
    c1_time_q <= cycle_q;
  end

  // STAGE 1: SDU filter
  // The SDU is the frame without its addresses and FCS, tags included.
  logic   [N_STREAMS-1:0] blocked_q;
  logic                   c1_blocked;
  logic   [    LEN_W-1:0] c1_sdu;
  logic                   c1_oversize;
  logic                   c1_sdu_fail;
  logic   [   GATE_W-1:0] c1_gate;
  logic                   c2_gate_fail;
  logic                   c2_ipv_valid;
  class_t                 c2_ipv;
  logic                   c1_meter;
  logic                   event_blocked;
  logic                   event_invalid_rx;
  logic                   event_octets;
  logic                   event_change_error;

  assign c1_blocked    = blocked_q[c1_q.stream[HANDLE_W-1:0]];
  assign c1_sdu        = c1_q.length - LEN_W'(MAC_ADDR_BYTES);
  assign c1_oversize   = (filter_rdata.max_sdu != '0) && (SDU_W'(c1_sdu) > filter_rdata.max_sdu);
  assign c1_sdu_fail   = c1_blocked || c1_oversize;
  assign c1_gate       = GATE_W'(filter_rdata.gate);
  assign c1_meter      = c1_valid_q && filter_rdata.meter_enable;
  assign event_blocked = c1_valid_q && c1_oversize && !c1_blocked && filter_rdata.block_enable;

  // STAGE 2: stream gate, judged at the frame's SFD time
  mtn_psfp_gates #(
      .N_STREAM_GATES(N_STREAM_GATES)
  ) u_gates (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .time_bcast_i      (time_bcast_i),
      .init_done_o       (gate_init_done),
      .check_valid_i     (c2_valid_q && !c2_sdu_fail_q),
      .check_gate_i      (c2_gate_q),
      .check_sdu_i       (c2_sdu_q),
      .check_ts_i        (c2_ts_q),
      .check_fail_o      (c2_gate_fail),
      .check_ipv_valid_o (c2_ipv_valid),
      .check_ipv_o       (c2_ipv),
      .event_invalid_rx_o(event_invalid_rx),
      .event_octets_o    (event_octets),
      .event_error_o     (event_change_error),
      .reg_access_i      (gate_access),
      .reg_write_i       (reg_req_i.write),
      .reg_addr_i        (reg_req_i.addr[11:0]),
      .reg_wdata_i       (reg_req_i.wdata),
      .reg_hit_o         (gate_hit),
      .reg_read_only_o   (gate_read_only),
      .reg_rdata_o       (gate_rdata),
      .tbl_valid_i       (tbl_state_q == TBL_GATE),
      .tbl_write_i       (!cmd_read),
      .tbl_oper_i        (cmd_q.index[4]),
      .tbl_gate_i        (GATE_W'(cmd_q.index[15:5])),
      .tbl_entry_i       (cmd_q.index[3:0]),
      .tbl_data_i        (cmd_q.data[127:0]),
      .tbl_done_o        (gate_tbl_done),
      .tbl_data_o        (gate_tbl_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_q <= '0;
    end else begin
      if (event_blocked) blocked_q[c1_q.stream[HANDLE_W-1:0]] <= 1'b1;
      if (tbl_filter_write) blocked_q[cmd_q.index[HANDLE_W-1:0]] <= cmd_q.data[17];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_valid_q <= 1'b0;
      c3_valid_q <= 1'b0;
      c4_valid_q <= 1'b0;
    end else begin
      c2_valid_q <= c1_valid_q;
      c3_valid_q <= c2_valid_q;
      c4_valid_q <= c3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    c2_stream_q    <= c1_q.stream[HANDLE_W-1:0];
    c2_sdu_fail_q  <= c1_sdu_fail;
    c2_meter_q     <= filter_rdata.meter_enable;
    c2_gate_q      <= c1_gate;
    c2_sdu_q       <= c1_sdu;
    c2_ts_q        <= c1_q.ts;

    c3_stream_q    <= c2_stream_q;
    c3_sdu_fail_q  <= c2_sdu_fail_q;
    c3_gate_fail_q <= !c2_sdu_fail_q && c2_gate_fail;
    c3_meter_q     <= c2_meter_q;
    c3_ipv_valid_q <= c2_ipv_valid;
    c3_ipv_q       <= c2_ipv;

    c4_stream_q    <= c3_stream_q;
    c4_sdu_fail_q  <= c3_sdu_fail_q;
    c4_gate_fail_q <= c3_gate_fail_q;
    c4_meter_q     <= c3_meter_q;
    c4_ipv_valid_q <= c3_ipv_valid_q;
    c4_ipv_q       <= c3_ipv_q;
  end

  // FLOW METERS
  color_e       meter_color;
  logic         meter_drop;
  logic         meter_write_ready;
  logic         meter_read_ready;
  meter_cfg_t   meter_cfg_read;
  meter_state_t meter_state_read;

  mtn_psfp_meter #(
      .N_METERS(N_METERS),
      .AGE_W   (METER_AGE_W)
  ) u_meter (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_done_o      (meter_init_done),
      .c1_valid_i       (c1_meter),
      .c1_meter_i       (METER_W'(filter_rdata.meter)),
      .c1_time_i        (c1_time_q),
      .c1_length_i      ((LEN_W + 1)'(c1_q.length) + (LEN_W + 1)'(4)),
      .c1_dei_i         (c1_q.dei),
      .c2_consume_i     (!c2_sdu_fail_q && !c2_gate_fail),
      .res_color_o      (meter_color),
      .res_drop_o       (meter_drop),
      .tbl_write_i      (tbl_state_q == TBL_METER_WRITE && meter_write_ready),
      .tbl_read_i       (tbl_state_q == TBL_METER_READ && meter_read_ready),
      .tbl_meter_i      (METER_W'(cmd_q.index)),
      .tbl_cfg_i        (cmd_meter_cfg),
      .tbl_mark_red_i   (cmd_q.data[132]),
      .tbl_time_i       (cycle_q),
      .tbl_write_ready_o(meter_write_ready),
      .tbl_read_ready_o (meter_read_ready),
      .tbl_cfg_o        (meter_cfg_read),
      .tbl_state_o      (meter_state_read)
  );

  // RESULT
  logic c4_red;
  logic c4_passed;

  assign c4_red    = !c4_sdu_fail_q && !c4_gate_fail_q && c4_meter_q && meter_drop;
  assign c4_passed = !c4_sdu_fail_q && !c4_gate_fail_q && !c4_red;

  always_comb begin
    res_valid_o = c4_valid_q;
    res_o.drop  = DROP_NONE;
    if (c4_sdu_fail_q) res_o.drop = DROP_SDU;
    else if (c4_gate_fail_q) res_o.drop = DROP_STREAM_GATE;
    else if (c4_red) res_o.drop = DROP_METER;
    res_o.ipv_valid     = c4_passed && c4_ipv_valid_q;
    res_o.ipv           = res_o.ipv_valid ? c4_ipv_q : '0;
    res_o.drop_eligible = c4_passed && c4_meter_q && (meter_color == COLOR_YELLOW);
  end

  // FILTER COUNTERS
  // Read three cycles after the request and written back in the next cycle,
  // so the next frame of the stream always reads the updated record.
  logic                          tbl_count_read;
  logic                          tbl_count_clear;
  logic                          count_re;
  logic           [HANDLE_W-1:0] count_raddr;
  logic                          count_we;
  logic           [HANDLE_W-1:0] count_waddr;
  filter_counts_t                count_wdata;
  filter_counts_t                count_rdata;
  filter_counts_t                count_base;

  assign tbl_count_read  = (tbl_state_q == TBL_FILTER_COUNT) && !c3_valid_q;
  assign count_re        = c3_valid_q || tbl_count_read;
  assign count_raddr     = c3_valid_q ? c3_stream_q : cmd_q.index[HANDLE_W-1:0];
  assign tbl_count_clear = tbl_filter_write && cmd_q.data[31];

  always_comb begin
    count_base = c4_cleared_q ? '0 : count_rdata;
    count_wdata = count_base;
    count_wdata.matching = count_base.matching + 32'd1;
    if (c4_sdu_fail_q) count_wdata.sdu_fail = count_base.sdu_fail + 32'd1;
    else if (c4_gate_fail_q) count_wdata.gate_fail = count_base.gate_fail + 32'd1;
    else count_wdata.passing = count_base.passing + 32'd1;
    if (c4_red) count_wdata.red = count_base.red + 32'd1;
    count_we    = c4_valid_q;
    count_waddr = c4_stream_q;
    if (sweep_active_q || tbl_count_clear) begin
      count_we    = 1'b1;
      count_waddr = sweep_active_q ? sweep_index_q : cmd_q.index[HANDLE_W-1:0];
      count_wdata = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    c4_cleared_q <= tbl_count_clear && c3_valid_q && (c3_stream_q == cmd_q.index[HANDLE_W-1:0]);
  end

  mtn_ram_1r1w #(
      .WIDTH($bits(filter_counts_t)),
      .DEPTH(N_STREAMS)
  ) u_count_ram (
      .clk_i  (clk_i),
      .re_i   (count_re),
      .raddr_i(count_raddr),
      .rdata_o(count_rdata),
      .we_i   (count_we),
      .waddr_i(count_waddr),
      .wdata_i(count_wdata)
  );

  // TABLE SEQUENCE
  assign tbl_filter_write = (tbl_state_q == TBL_FILTER_WRITE) && !c4_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_state_q <= TBL_IDLE;
      respond_q   <= 1'b0;
      cmd_q       <= '0;
      rsp_q       <= '0;
    end else begin
      respond_q <= 1'b0;
      unique case (tbl_state_q)
        TBL_IDLE: begin
          if (tbl_req_i.valid) begin
            cmd_q       <= tbl_req_i;
            tbl_state_q <= TBL_CHECK;
          end
        end
        TBL_CHECK: begin
          rsp_q <= '{done: 1'b0, status: TBL_OK, index: cmd_q.index, data: '0};
          if (!init_done_o) begin
            tbl_state_q <= TBL_CHECK;
          end else if (!cmd_filter && !cmd_meter && !cmd_gate) begin
            rsp_q.status <= TBL_BAD_TABLE;
            respond_q    <= 1'b1;
            tbl_state_q  <= TBL_IDLE;
          end else if (!((cmd_q.op == TBL_OP_READ) || (cmd_q.op == TBL_OP_WRITE)) ||
                       !cmd_index_ok || !cmd_data_ok) begin
            rsp_q.status <= TBL_BAD_INDEX;
            respond_q    <= 1'b1;
            tbl_state_q  <= TBL_IDLE;
          end else if (cmd_gate) begin
            tbl_state_q <= TBL_GATE;
          end else if (cmd_filter) begin
            tbl_state_q <= cmd_read ? TBL_FILTER_CFG : TBL_FILTER_WRITE;
          end else begin
            tbl_state_q <= cmd_read ? TBL_METER_READ : TBL_METER_WRITE;
          end
        end
        TBL_FILTER_CFG: begin
          if (!req_valid_i) tbl_state_q <= TBL_FILTER_HOLD;
        end
        TBL_FILTER_HOLD: begin
          rsp_q.data[0+:SDU_W]       <= filter_rdata.max_sdu;
          rsp_q.data[16]             <= filter_rdata.block_enable;
          rsp_q.data[32+:GATE_ID_W]  <= filter_rdata.gate;
          rsp_q.data[40+:METER_ID_W] <= filter_rdata.meter;
          rsp_q.data[48]             <= filter_rdata.meter_enable;
          tbl_state_q                <= TBL_FILTER_COUNT;
        end
        TBL_FILTER_COUNT: begin
          if (tbl_count_read) begin
            rsp_q.data[17] <= blocked_q[cmd_q.index[HANDLE_W-1:0]];
            tbl_state_q    <= TBL_IDLE;
            respond_q      <= 1'b1;
          end
        end
        TBL_FILTER_WRITE: begin
          if (tbl_filter_write) begin
            tbl_state_q <= TBL_IDLE;
            respond_q   <= 1'b1;
          end
        end
        TBL_METER_READ: begin
          if (meter_read_ready) begin
            tbl_state_q <= TBL_IDLE;
            respond_q   <= 1'b1;
          end
        end
        TBL_METER_WRITE: begin
          if (meter_write_ready) begin
            tbl_state_q <= TBL_IDLE;
            respond_q   <= 1'b1;
          end
        end
        TBL_GATE: begin
          if (gate_tbl_done) begin
            rsp_q.data[127:0] <= gate_tbl_data;
            tbl_state_q       <= TBL_IDLE;
            respond_q         <= 1'b1;
          end
        end
        default: tbl_state_q <= TBL_IDLE;
      endcase
    end
  end

  // The filter read holds its configuration word until the counters arrive,
  // and a meter read returns its RAM words in the cycle of the response.
  logic meter_read_q;
  logic count_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meter_read_q <= 1'b0;
      count_read_q <= 1'b0;
    end else begin
      meter_read_q <= (tbl_state_q == TBL_METER_READ) && meter_read_ready;
      count_read_q <= tbl_count_read;
    end
  end

  always_comb begin
    tbl_rsp_o      = rsp_q;
    tbl_rsp_o.done = respond_q;
    if (count_read_q) begin
      tbl_rsp_o.data[64+:32]  = count_rdata.matching;
      tbl_rsp_o.data[96+:32]  = count_rdata.passing;
      tbl_rsp_o.data[128+:32] = count_rdata.sdu_fail;
      tbl_rsp_o.data[160+:32] = count_rdata.gate_fail;
      tbl_rsp_o.data[192+:32] = count_rdata.red;
    end
    if (meter_read_q) begin
      tbl_rsp_o.data[0+:RATE_W]   = meter_cfg_read.cir;
      tbl_rsp_o.data[32+:RATE_W]  = meter_cfg_read.eir;
      tbl_rsp_o.data[64+:BURST_W] = meter_cfg_read.cbs;
      tbl_rsp_o.data[96+:BURST_W] = meter_cfg_read.ebs;
      tbl_rsp_o.data[128]         = meter_cfg_read.coupled;
      tbl_rsp_o.data[129]         = meter_cfg_read.color_aware;
      tbl_rsp_o.data[130]         = meter_cfg_read.drop_yellow;
      tbl_rsp_o.data[131]         = meter_cfg_read.mark_red_enable;
      tbl_rsp_o.data[132]         = meter_state_read.mark_red;
      tbl_rsp_o.data[160+:32]     = 32'(meter_state_read.committed >> (TOKEN_FRAC_W - 12));
      tbl_rsp_o.data[192+:32]     = 32'(meter_state_read.excess >> (TOKEN_FRAC_W - 12));
    end
  end

  // REGISTERS
  logic [11:0] addr;
  logic        ready_q;
  logic        error_q;
  logic [31:0] rdata_q;
  logic        hit;
  logic        read_only;
  logic [31:0] rdata;
  logic [ 3:0] events_q;
  logic [ 3:0] event_now;

  assign access      = reg_req_i.valid && !ready_q;
  assign addr        = reg_req_i.addr[11:0];
  assign gate_access = access && (reg_req_i.addr[15:12] == 4'd0);
  assign event_now   = {event_change_error, event_octets, event_invalid_rx, event_blocked};

  always_comb begin
    hit       = 1'b1;
    read_only = 1'b0;
    rdata     = '0;
    if (addr == REG_STATUS) begin
      rdata     = {31'd0, init_done_o};
      read_only = 1'b1;
    end else if (addr == REG_GEOMETRY) begin
      rdata     = {8'd0, 8'(N_STREAM_GATES), 16'(N_STREAMS)};
      read_only = 1'b1;
    end else if (addr == REG_METERS) begin
      rdata     = 32'(N_METERS);
      read_only = 1'b1;
    end else if (addr == REG_EVENTS) begin
      rdata = 32'(events_q);
    end else if (gate_hit) begin
      rdata     = gate_rdata;
      read_only = gate_read_only;
    end else begin
      hit = 1'b0;
    end
    if ((addr[1:0] != 2'b00) || (reg_req_i.addr[15:12] != 4'd0)) hit = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q  <= 1'b0;
      error_q  <= 1'b0;
      rdata_q  <= '0;
      events_q <= '0;
      irq_o    <= 1'b0;
    end else begin
      ready_q <= access;
      error_q <= access && (!hit || (reg_req_i.write && read_only));
      rdata_q <= (access && !reg_req_i.write && hit) ? rdata : '0;
      if (access && reg_req_i.write && hit && (addr == REG_EVENTS)) begin
        events_q <= (events_q & ~reg_req_i.wdata[3:0]) | event_now;
      end else begin
        events_q <= events_q | event_now;
      end
      irq_o <= |event_now;
    end
  end

  assign reg_rsp_o.ready = ready_q;
  assign reg_rsp_o.error = error_q;
  assign reg_rsp_o.rdata = rdata_q;

  // Only the low bits of a handle reach the RAMs, and strobes are ignored.
  logic unused_bits;
  assign unused_bits = ^{reg_req_i.wstrb, req_i.src_port, req_i.tclass,
      cmd_q.valid, cmd_q.data[255:133]};

  `MTN_ASSERT_NEVER(RequestDuringInit, req_valid_i && !init_done_o, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(RequestsTooClose, req_valid_i && c1_valid_q, clk_i, rst_ni)
  `MTN_ASSERT(PortInRange, req_valid_i |-> (32'(req_i.src_port) <= N_LINE_PORTS), clk_i, rst_ni)
  `MTN_ASSERT(StreamInRange, req_valid_i |-> (32'(req_i.stream) < N_STREAMS), clk_i, rst_ni)
  `MTN_ASSERT(ResultLatency, req_valid_i |-> ##PSFP_LATENCY res_valid_o, clk_i, rst_ni)
  `MTN_ASSERT(ResultAsked, res_valid_o |-> $past(req_valid_i, PSFP_LATENCY), clk_i, rst_ni)
  `MTN_ASSERT(OneTableResponse, tbl_rsp_o.done |=> !tbl_rsp_o.done, clk_i, rst_ni)
  `MTN_COVER(StreamBlocked, event_blocked, clk_i, rst_ni)
  `MTN_COVER(YellowPassed, res_valid_o && res_o.drop_eligible, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(CommandWhileBusy, tbl_req_i.valid && (tbl_state_q != TBL_IDLE), clk_i, rst_ni)
  `MTN_ASSERT(OneResponse, ready_q |=> !ready_q, clk_i, rst_ni)
  `MTN_ASSERT_KNOWN(ResultKnown, res_valid_o ? res_o : '0, clk_i, rst_ni)

endmodule
