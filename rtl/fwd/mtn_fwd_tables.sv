// VLAN table and per-stream configuration table.

`include "mtn_assert.svh"

module mtn_fwd_tables #(
    parameter int unsigned N_LINE_PORTS = 10,
    parameter int unsigned N_STREAMS    = 1024
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    output logic                     init_done_o,
    // VLAN lookup (stage 2 in, entry in stage 3)
    input  logic                     vlan_lookup_valid_i,
    input  mtn_pkg::vid_t            vlan_lookup_vid_i,
    output mtn_fwd_pkg::vlan_entry_t vlan_entry_o,
    // stream configuration lookup (stage 5 in, entry in stage 6)
    input  logic                     cfg_lookup_valid_i,
    // Handles at or above N_STREAMS never reach the table, so high bits may be unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtn_pkg::stream_t         cfg_lookup_stream_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output mtn_fwd_pkg::stream_cfg_t cfg_entry_o,
    // table commands
    input  logic                     cmd_start_i,
    input  logic                     cmd_vlan_i,
    input  mtn_fwd_pkg::fwd_cmd_t    cmd_i,
    output mtn_pkg::tbl_rsp_t        rsp_o
);

  import mtn_pkg::*;
  import mtn_fwd_pkg::*;

  localparam int unsigned VID_W = $bits(vid_t);
  localparam int unsigned HANDLE_W = $clog2(N_STREAMS);
  localparam port_mask_t ALL_PORTS = port_mask_t'((1 << (N_LINE_PORTS + 1)) - 1);
  localparam vlan_entry_t DEFAULT_VLAN = '{untag: ALL_PORTS, member: ALL_PORTS};
  localparam vid_t DEFAULT_VID = 12'd1;

  // INIT SWEEP
  logic             sweep_active_q;
  logic [VID_W-1:0] sweep_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_active_q <= 1'b1;
      sweep_index_q  <= '0;
    end else if (sweep_active_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == '1) sweep_active_q <= 1'b0;
    end
  end

  assign init_done_o = !sweep_active_q;

  // COMMANDS
  typedef enum logic [1:0] {
    CMD_IDLE,
    CMD_ACCESS,
    CMD_RESULT
  } cmd_state_e;

  cmd_state_e cmd_state_q;
  logic       cmd_pending_q;
  fwd_cmd_t   cmd_q;
  logic       cmd_vlan_q;
  logic       respond_q;
  tbl_rsp_t   rsp_q;
  logic       cmd_vlan;
  logic       cmd_write;
  logic       cmd_ok;
  logic       vlan_grant;
  logic       cfg_grant;
  logic       cmd_grant;

  assign cmd_vlan  = cmd_vlan_q;
  assign cmd_write = (cmd_q.op == TBL_OP_WRITE);

  always_comb begin
    cmd_ok = (cmd_q.op == TBL_OP_WRITE) || (cmd_q.op == TBL_OP_READ);
    if (cmd_vlan) cmd_ok = cmd_ok && (cmd_q.index[15:VID_W] == '0);
    else cmd_ok = cmd_ok && (32'(cmd_q.index) < N_STREAMS);
  end

  assign vlan_grant = (cmd_state_q == CMD_ACCESS) && cmd_vlan && !vlan_lookup_valid_i;
  assign cfg_grant = (cmd_state_q == CMD_ACCESS) && !cmd_vlan && (cmd_write || !cfg_lookup_valid_i);
  assign cmd_grant = vlan_grant || cfg_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_state_q   <= CMD_IDLE;
      cmd_pending_q <= 1'b0;
      respond_q     <= 1'b0;
    end else begin
      respond_q <= 1'b0;
      if (cmd_start_i) cmd_pending_q <= 1'b1;
      unique case (cmd_state_q)
        CMD_IDLE: begin
          if (cmd_pending_q && !sweep_active_q) begin
            cmd_pending_q <= 1'b0;
            if (cmd_ok) cmd_state_q <= CMD_ACCESS;
            else respond_q <= 1'b1;
          end
        end
        CMD_ACCESS: begin
          if (cmd_grant) begin
            if (cmd_write) begin
              cmd_state_q <= CMD_IDLE;
              respond_q   <= 1'b1;
            end else begin
              cmd_state_q <= CMD_RESULT;
            end
          end
        end
        default: begin
          cmd_state_q <= CMD_IDLE;
          respond_q   <= 1'b1;
        end
      endcase
    end
  end

  // VLAN RAM
  logic                    vlan_en;
  logic                    vlan_we;
  logic        [VID_W-1:0] vlan_addr;
  vlan_entry_t             vlan_wdata;
  vlan_entry_t             vlan_rdata;

  always_comb begin
    vlan_en = 1'b0;
    vlan_we = 1'b0;
    vlan_addr = vlan_lookup_vid_i;
    vlan_wdata = '{
        untag: cmd_q.data[16+:$bits(port_mask_t)] & ALL_PORTS,
        member: cmd_q.data[0+:$bits(port_mask_t)] & ALL_PORTS
    };
    if (sweep_active_q) begin
      vlan_en    = 1'b1;
      vlan_we    = 1'b1;
      vlan_addr  = sweep_index_q;
      vlan_wdata = (sweep_index_q == DEFAULT_VID) ? DEFAULT_VLAN : '0;
    end else if (vlan_lookup_valid_i) begin
      vlan_en = 1'b1;
    end else if (vlan_grant) begin
      vlan_en   = 1'b1;
      vlan_we   = cmd_write;
      vlan_addr = cmd_q.index[VID_W-1:0];
    end
  end

  mtn_ram_sp #(
      .WIDTH($bits(vlan_entry_t)),
      .DEPTH(NUM_VIDS)
  ) u_vlan_ram (
      .clk_i  (clk_i),
      .en_i   (vlan_en),
      .we_i   (vlan_we),
      .addr_i (vlan_addr),
      .wdata_i(vlan_wdata),
      .rdata_o(vlan_rdata)
  );

  assign vlan_entry_o = vlan_rdata;

  // STREAM CONFIGURATION RAM
  logic                       cfg_re;
  logic        [HANDLE_W-1:0] cfg_raddr;
  logic                       cfg_we;
  logic        [HANDLE_W-1:0] cfg_waddr;
  stream_cfg_t                cfg_wdata;
  stream_cfg_t                cfg_rdata;

  always_comb begin
    cfg_re    = cfg_lookup_valid_i;
    cfg_raddr = cfg_lookup_stream_i[HANDLE_W-1:0];
    if (cfg_grant && !cmd_write) begin
      cfg_re    = 1'b1;
      cfg_raddr = cmd_q.index[HANDLE_W-1:0];
    end
  end

  always_comb begin
    cfg_we    = cfg_grant && cmd_write;
    cfg_waddr = cmd_q.index[HANDLE_W-1:0];
    cfg_wdata = '{class_valid: cmd_q.data[0], tclass: cmd_q.data[6:4]};
    if (sweep_active_q) begin
      cfg_we    = (32'(sweep_index_q) < N_STREAMS);
      cfg_waddr = sweep_index_q[HANDLE_W-1:0];
      cfg_wdata = '0;
    end
  end

  mtn_ram_1r1w #(
      .WIDTH($bits(stream_cfg_t)),
      .DEPTH(N_STREAMS)
  ) u_cfg_ram (
      .clk_i  (clk_i),
      .re_i   (cfg_re),
      .raddr_i(cfg_raddr),
      .rdata_o(cfg_rdata),
      .we_i   (cfg_we),
      .waddr_i(cfg_waddr),
      .wdata_i(cfg_wdata)
  );

  assign cfg_entry_o = cfg_rdata;

  // RESPONSE
  always_ff @(posedge clk_i) begin
    if (cmd_start_i) begin
      cmd_q      <= cmd_i;
      cmd_vlan_q <= cmd_vlan_i;
    end
    if ((cmd_state_q == CMD_IDLE) && cmd_pending_q) begin
      rsp_q <= '{
          done: 1'b1,
          status: cmd_ok ? TBL_OK : TBL_BAD_INDEX,
          index: cmd_q.index,
          data: '0
      };
    end
    if (cmd_state_q == CMD_RESULT) begin
      if (cmd_vlan) begin
        rsp_q.data[0+:$bits(port_mask_t)]  <= vlan_rdata.member;
        rsp_q.data[16+:$bits(port_mask_t)] <= vlan_rdata.untag;
      end else begin
        rsp_q.data[0]   <= cfg_rdata.class_valid;
        rsp_q.data[6:4] <= cfg_rdata.tclass;
      end
    end
  end

  always_comb begin
    rsp_o      = rsp_q;
    rsp_o.done = respond_q;
  end

  `MTN_ASSERT_NEVER(LookupDuringSweep,
                    (vlan_lookup_valid_i || cfg_lookup_valid_i) && sweep_active_q, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(CommandWhileBusy, cmd_start_i && (cmd_pending_q || (cmd_state_q != CMD_IDLE)),
                    clk_i, rst_ni)

endmodule
