// Forwarding pipeline: one header per cycle in, one decision per header out.

`include "mtn_assert.svh"

module mtn_fwd_pipeline #(
    parameter int unsigned N_LINE_PORTS  = 10,
    parameter int unsigned N_STREAMS     = 1024,
    parameter int unsigned N_STREAM_SETS = 1024
) (
    input  logic                clk_i,
    // Assertions read rst_ni in their disable condition; flops use it only as an
    // asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                hdr_valid_i,
    // The ingress timestamp stays with the frame in the store.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtn_pkg::hdr_req_t   hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                dec_valid_o,
    output mtn_pkg::decision_t  dec_o,
    input  logic                learn_valid_i,
    input  mtn_pkg::learn_req_t learn_i,
    input  mtn_pkg::tbl_req_t   tbl_req_i,
    output mtn_pkg::tbl_rsp_t   tbl_rsp_o,
    input  mtn_pkg::reg_req_t   reg_req_i,
    output mtn_pkg::reg_rsp_t   reg_rsp_o,
    output logic                init_done_o,
    output logic                irq_learn_drop_o
);

  import mtn_pkg::*;
  import mtn_fwd_pkg::*;

  localparam int unsigned N_PORTS = N_LINE_PORTS + 1;
  localparam int unsigned FWD_LATENCY = 7;  // header in to decision out, cycles

  // REGISTERS
  logic       [       15:0] s_tpid;
  logic       [       15:0] link_local_trap;
  port_mask_t               uc_flood_mask;
  port_mask_t               mc_flood_mask;
  port_mask_t               bc_mask;
  logic       [       31:0] age_time;
  port_cfg_t  [N_PORTS-1:0] port_cfg;
  pcp_map_t   [N_PORTS-1:0] pcp_map;
  logic                     age_pass_done;
  logic                     learn_queue_drop;
  logic                     learn_full_drop;
  logic       [       12:0] fdb_entries;
  logic       [        5:0] cam_entries;

  mtn_fwd_regs #(
      .N_LINE_PORTS(N_LINE_PORTS)
  ) u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .reg_req_i         (reg_req_i),
      .reg_rsp_o         (reg_rsp_o),
      .s_tpid_o          (s_tpid),
      .link_local_trap_o (link_local_trap),
      .uc_flood_mask_o   (uc_flood_mask),
      .mc_flood_mask_o   (mc_flood_mask),
      .bc_mask_o         (bc_mask),
      .age_time_o        (age_time),
      .port_cfg_o        (port_cfg),
      .pcp_map_o         (pcp_map),
      .init_done_i       (init_done_o),
      .age_pass_done_i   (age_pass_done),
      .learn_queue_drop_i(learn_queue_drop),
      .learn_full_drop_i (learn_full_drop),
      .fdb_entries_i     (fdb_entries),
      .cam_entries_i     (cam_entries)
  );

  // STAGE 1: PARSE AND CLASSIFY THE VID
  logic                         s1_valid_q;
  cell_t                        s1_head_q;
  port_t                        s1_port_q;
  logic                         s1_preempt_q;
  logic          [HEADER_W-1:0] s1_header_q;
  logic          [         6:0] s1_header_bytes_q;
  host_tx_meta_t                s1_host_q;
  parsed_t                      s1_parsed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s1_valid_q <= 1'b0;
    else s1_valid_q <= hdr_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (hdr_valid_i) begin
      s1_head_q         <= hdr_i.head;
      s1_port_q         <= hdr_i.port;
      s1_preempt_q      <= hdr_i.preempt;
      s1_header_q       <= hdr_i.header;
      s1_header_bytes_q <= hdr_i.header_bytes;
      s1_host_q         <= hdr_i.host;
    end
  end

  // Bytes past the frame end may be unknown, so they are cleared before parsing.
  logic [HEADER_W-1:0] s1_header;

  always_comb begin
    for (int index = 0; index < CELL_BYTES; index++) begin
      s1_header[8*index+:8] = (7'(index) < s1_header_bytes_q) ? s1_header_q[8*index+:8] : 8'h00;
    end
  end

  mtn_fwd_parser u_parser (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (s1_valid_q),
      .header_i      (s1_header),
      .header_bytes_i(s1_header_bytes_q),
      .s_tpid_i      (s_tpid),
      .parsed_o      (s1_parsed)
  );

  frame_info_t                 s1_info;
  vid_t                        s1_pvid;
  logic        [          2:0] s1_default_pcp;

  port_cfg_t   [2**PORT_W-1:0] s1_port_cfg_all;  // padded to every port number

  always_comb begin
    s1_port_cfg_all              = '0;
    s1_port_cfg_all[N_PORTS-1:0] = port_cfg;
  end

  assign s1_pvid        = s1_port_cfg_all[s1_port_q].pvid;
  assign s1_default_pcp = s1_port_cfg_all[s1_port_q].default_pcp;

  always_comb begin
    s1_info            = '0;
    s1_info.head       = s1_head_q;
    s1_info.port       = s1_port_q;
    s1_info.preempt    = s1_preempt_q;
    s1_info.host_frame = (32'(s1_port_q) == N_LINE_PORTS);
    s1_info.host       = s1_info.host_frame ? s1_host_q : '0;
    s1_info.parsed     = s1_parsed;
    if (s1_parsed.outer_tagged && (s1_parsed.outer_vid != '0)) s1_info.vid = s1_parsed.outer_vid;
    else s1_info.vid = s1_pvid;
    if (s1_parsed.outer_tagged) begin
      s1_info.pcp = s1_parsed.outer_pcp;
      s1_info.dei = s1_parsed.outer_dei;
    end else begin
      s1_info.pcp = s1_default_pcp;
    end
  end

  // STAGES 2 TO 5: TABLE LOOKUPS
  logic        [5:2] stage_valid_q;
  frame_info_t [5:2] stage_info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage_valid_q <= '0;
    else stage_valid_q <= {stage_valid_q[4:2], s1_valid_q};
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) stage_info_q[2] <= s1_info;
    for (int stage = 3; stage <= 5; stage++) begin
      if (stage_valid_q[stage-1]) stage_info_q[stage] <= stage_info_q[stage-1];
    end
  end

  // Table commands
  logic     cmd_pending_q;
  logic     cmd_started_q;
  tbl_id_e  cmd_table_q;
  fwd_cmd_t cmd_q;
  logic     cmd_start;
  logic     start_fdb;
  logic     start_stream;
  logic     start_tables;
  logic     start_bad;
  tbl_rsp_t fdb_rsp;
  tbl_rsp_t stream_rsp;
  tbl_rsp_t tables_rsp;
  logic     fdb_init_done;
  logic     stream_init_done;
  logic     tables_init_done;

  assign cmd_start    = cmd_pending_q && !cmd_started_q && init_done_o;
  assign start_fdb    = cmd_start && (cmd_table_q == TBL_FDB);
  assign start_stream = cmd_start && (cmd_table_q == TBL_STREAM_ID);
  assign start_tables = cmd_start && (cmd_table_q inside {TBL_VLAN, TBL_STREAM_CFG});
  assign start_bad    = cmd_start && !start_fdb && !start_stream && !start_tables;

  // FDB
  logic       fdb_hit;
  port_mask_t fdb_mask;

  mtn_fwd_fdb #(
      .N_LINE_PORTS(N_LINE_PORTS)
  ) u_fdb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_o       (fdb_init_done),
      .lookup_valid_i    (stage_valid_q[2]),
      .lookup_vid_i      (stage_info_q[2].vid),
      .lookup_mac_i      (stage_info_q[2].parsed.dst_mac),
      .result_hit_o      (fdb_hit),
      .result_mask_o     (fdb_mask),
      .learn_valid_i     (learn_valid_i),
      .learn_i           (learn_i),
      .cmd_start_i       (start_fdb),
      .cmd_i             (cmd_q),
      .rsp_o             (fdb_rsp),
      .age_time_i        (age_time),
      .age_pass_done_o   (age_pass_done),
      .learn_queue_drop_o(learn_queue_drop),
      .learn_full_drop_o (learn_full_drop),
      .entries_o         (fdb_entries)
  );

  // Stream identification
  logic    stream_valid;
  stream_t stream;

  mtn_fwd_stream_id #(
      .N_STREAMS    (N_STREAMS),
      .N_STREAM_SETS(N_STREAM_SETS)
  ) u_stream_id (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_o     (stream_init_done),
      .lookup_valid_i  (stage_valid_q[2]),
      .lookup_vid_i    (stage_info_q[2].vid),
      .lookup_dst_mac_i(stage_info_q[2].parsed.dst_mac),
      .lookup_src_mac_i(stage_info_q[2].parsed.src_mac),
      .stream_valid_o  (stream_valid),
      .stream_o        (stream),
      .cmd_start_i     (start_stream),
      .cmd_i           (cmd_q),
      .rsp_o           (stream_rsp),
      .cam_entries_o   (cam_entries)
  );

  // VLAN and stream configuration tables
  vlan_entry_t vlan_entry;
  vlan_entry_t s4_vlan_q;
  vlan_entry_t s5_vlan_q;
  stream_cfg_t stream_cfg;

  mtn_fwd_tables #(
      .N_LINE_PORTS(N_LINE_PORTS),
      .N_STREAMS   (N_STREAMS)
  ) u_tables (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_o        (tables_init_done),
      .vlan_lookup_valid_i(stage_valid_q[2]),
      .vlan_lookup_vid_i  (stage_info_q[2].vid),
      .vlan_entry_o       (vlan_entry),
      .cfg_lookup_valid_i (stage_valid_q[5]),
      .cfg_lookup_stream_i(stream),
      .cfg_entry_o        (stream_cfg),
      .cmd_start_i        (start_tables),
      .cmd_vlan_i         (cmd_table_q == TBL_VLAN),
      .cmd_i              (cmd_q),
      .rsp_o              (tables_rsp)
  );

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[3]) s4_vlan_q <= vlan_entry;
    if (stage_valid_q[4]) s5_vlan_q <= s4_vlan_q;
  end

  // STAGES 5 TO 7: DECISION
  mtn_fwd_decide #(
      .N_LINE_PORTS(N_LINE_PORTS)
  ) u_decide (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .valid_i          (stage_valid_q[5]),
      .info_i           (stage_info_q[5]),
      .vlan_i           (s5_vlan_q),
      .fdb_hit_i        (fdb_hit),
      .fdb_mask_i       (fdb_mask),
      .stream_valid_i   (stream_valid),
      .stream_i         (stream),
      .stream_cfg_i     (stream_cfg),
      .link_local_trap_i(link_local_trap),
      .uc_flood_mask_i  (uc_flood_mask),
      .mc_flood_mask_i  (mc_flood_mask),
      .bc_mask_i        (bc_mask),
      .port_cfg_i       (port_cfg),
      .pcp_map_i        (pcp_map),
      .dec_valid_o      (dec_valid_o),
      .dec_o            (dec_o)
  );

  // COMMAND DISPATCH
  logic     bad_done_q;
  tbl_rsp_t rsp_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_pending_q <= 1'b0;
      cmd_started_q <= 1'b0;
      bad_done_q    <= 1'b0;
    end else begin
      bad_done_q <= start_bad;
      if (tbl_req_i.valid) begin
        cmd_pending_q <= 1'b1;
        cmd_started_q <= 1'b0;
      end else if (rsp_d.done) begin
        cmd_pending_q <= 1'b0;
        cmd_started_q <= 1'b0;
      end else if (cmd_start) begin
        cmd_started_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tbl_req_i.valid) begin
      cmd_table_q <= tbl_req_i.table_id;
      cmd_q       <= '{op: tbl_req_i.op, index: tbl_req_i.index, data: tbl_req_i.data};
    end
  end

  always_comb begin
    rsp_d = '0;
    if (fdb_rsp.done) rsp_d = fdb_rsp;
    else if (stream_rsp.done) rsp_d = stream_rsp;
    else if (tables_rsp.done) rsp_d = tables_rsp;
    else if (bad_done_q)
      rsp_d = '{done: 1'b1, status: TBL_BAD_TABLE, index: cmd_q.index, data: '0};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tbl_rsp_o <= '0;
    else tbl_rsp_o <= rsp_d;
  end

  // READINESS AND INTERRUPT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_o      <= 1'b0;
      irq_learn_drop_o <= 1'b0;
    end else begin
      init_done_o      <= fdb_init_done && stream_init_done && tables_init_done;
      irq_learn_drop_o <= learn_queue_drop || learn_full_drop;
    end
  end

  `MTN_ASSERT_NEVER(HeaderBeforeInit, hdr_valid_i && !init_done_o, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(CommandWhilePending, tbl_req_i.valid && cmd_pending_q, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(TwoResponses, $countones
                    ({fdb_rsp.done, stream_rsp.done, tables_rsp.done, bad_done_q}) > 1, clk_i,
                    rst_ni)
  `MTN_ASSERT(DecisionLatency, hdr_valid_i |-> ##FWD_LATENCY dec_valid_o, clk_i, rst_ni)
  `MTN_ASSERT(DecisionKnown, dec_valid_o |-> !$isunknown(dec_o), clk_i, rst_ni)
  `MTN_ASSERT(HeaderKnown, hdr_valid_i |-> !$isunknown({hdr_i.port, hdr_i.head, hdr_i.header_bytes}
                                                          ), clk_i, rst_ni)

endmodule
