// Configuration and counter registers of the forwarding pipeline.

`include "mtn_assert.svh"

module mtn_fwd_regs #(
    parameter  int unsigned N_LINE_PORTS = 10,
    localparam int unsigned N_PORTS      = N_LINE_PORTS + 1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Registers are written as whole words, so the byte strobes are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtn_pkg::reg_req_t                    reg_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output mtn_pkg::reg_rsp_t                    reg_rsp_o,
    // configuration
    output logic                   [       15:0] s_tpid_o,
    output logic                   [       15:0] link_local_trap_o,
    output mtn_pkg::port_mask_t                  uc_flood_mask_o,
    output mtn_pkg::port_mask_t                  mc_flood_mask_o,
    output mtn_pkg::port_mask_t                  bc_mask_o,
    output logic                   [       31:0] age_time_o,
    output mtn_fwd_pkg::port_cfg_t [N_PORTS-1:0] port_cfg_o,
    output mtn_fwd_pkg::pcp_map_t  [N_PORTS-1:0] pcp_map_o,
    // status and events
    input  logic                                 init_done_i,
    input  logic                                 age_pass_done_i,
    input  logic                                 learn_queue_drop_i,
    input  logic                                 learn_full_drop_i,
    input  logic                   [       12:0] fdb_entries_i,
    input  logic                   [        5:0] cam_entries_i
);

  import mtn_pkg::*;
  import mtn_fwd_pkg::*;

  localparam port_mask_t LINE_PORTS = port_mask_t'((1 << N_LINE_PORTS) - 1);
  localparam port_cfg_t DEFAULT_PORT_CFG = '{
      learn: 1'b1,
      ingress_filter: 1'b0,
      frame_types: FRAMES_ALL,
      default_pcp: 3'd0,
      pvid: 12'd1
  };

  logic [31:0] age_passes_q;
  logic [31:0] learn_queue_drops_q;
  logic [31:0] learn_full_drops_q;

  function automatic logic [31:0] port_cfg_word(port_cfg_t cfg);
    return {12'd0, cfg.learn, cfg.ingress_filter, cfg.frame_types, 1'b0, cfg.default_pcp, cfg.pvid};
  endfunction

  // Register arrays padded to every port number for reads
  port_cfg_t [2**PORT_W-1:0] port_cfg_all;
  pcp_map_t  [2**PORT_W-1:0] pcp_map_all;

  always_comb begin
    port_cfg_all              = '0;
    pcp_map_all               = '0;
    port_cfg_all[N_PORTS-1:0] = port_cfg_o;
    pcp_map_all[N_PORTS-1:0]  = pcp_map_o;
  end

  // ACCESS DECODE
  logic         access;
  logic         access_write;
  logic  [11:0] offset;
  logic  [31:0] wdata;
  logic         port_block;
  logic         map_block;
  port_t        port_index;
  logic         port_ok;
  logic         mapped;
  logic         read_only;

  assign access = reg_req_i.valid && !reg_rsp_o.ready;
  assign access_write = access && reg_req_i.write && mapped && !read_only;
  assign offset = reg_req_i.addr[11:0];
  assign wdata = reg_req_i.wdata;
  assign port_index = offset[2+:PORT_W];
  assign port_ok      = (32'(offset[7:2]) < N_PORTS) && (offset[1:0] == 2'b00) &&
      (reg_req_i.addr[15:12] == '0);
  assign port_block = (offset[11:8] == REG_PORT_CFG[11:8]) && port_ok;
  assign map_block = (offset[11:8] == REG_PCP_MAP[11:8]) && port_ok;

  logic [31:0] rdata;

  always_comb begin
    mapped    = (reg_req_i.addr[15:12] == '0);
    read_only = 1'b0;
    rdata     = '0;
    unique case (offset)
      REG_STATUS: begin
        rdata[0]  = init_done_i;
        read_only = 1'b1;
      end
      REG_S_TPID:            rdata[15:0] = s_tpid_o;
      REG_LINK_LOCAL_TRAP:   rdata[15:0] = link_local_trap_o;
      REG_UC_FLOOD_MASK:     rdata[N_PORTS-1:0] = uc_flood_mask_o[N_PORTS-1:0];
      REG_MC_FLOOD_MASK:     rdata[N_PORTS-1:0] = mc_flood_mask_o[N_PORTS-1:0];
      REG_BC_MASK:           rdata[N_PORTS-1:0] = bc_mask_o[N_PORTS-1:0];
      REG_AGE_TIME:          rdata = age_time_o;
      REG_AGE_PASSES:        rdata = age_passes_q;
      REG_LEARN_QUEUE_DROPS: rdata = learn_queue_drops_q;
      REG_LEARN_FULL_DROPS:  rdata = learn_full_drops_q;
      REG_FDB_ENTRIES: begin
        rdata[12:0] = fdb_entries_i;
        read_only   = 1'b1;
      end
      REG_STREAM_CAM_ENTRIES: begin
        rdata[5:0] = cam_entries_i;
        read_only  = 1'b1;
      end
      default: begin
        if (port_block) rdata = port_cfg_word(port_cfg_all[port_index]);
        else if (map_block) rdata[23:0] = pcp_map_all[port_index];
        else mapped = 1'b0;
      end
    endcase
  end

  // RESPONSE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rsp_o <= '0;
    end else begin
      reg_rsp_o.ready <= access;
      reg_rsp_o.error <= access && (!mapped || (reg_req_i.write && read_only));
      reg_rsp_o.rdata <= (access && mapped && !reg_req_i.write) ? rdata : '0;
    end
  end

  // CONFIGURATION
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_tpid_o          <= DEFAULT_S_TPID;
      link_local_trap_o <= '0;
      uc_flood_mask_o   <= LINE_PORTS;
      mc_flood_mask_o   <= LINE_PORTS;
      bc_mask_o         <= LINE_PORTS;
      age_time_o        <= DEFAULT_AGE_TIME;
      for (int port = 0; port < N_PORTS; port++) begin
        port_cfg_o[port] <= DEFAULT_PORT_CFG;
        pcp_map_o[port]  <= IDENTITY_PCP_MAP;
      end
    end else if (access_write) begin
      unique case (offset)
        REG_S_TPID:          s_tpid_o <= wdata[15:0];
        REG_LINK_LOCAL_TRAP: link_local_trap_o <= wdata[15:0];
        REG_UC_FLOOD_MASK:   uc_flood_mask_o <= port_mask_t'(wdata[N_PORTS-1:0]);
        REG_MC_FLOOD_MASK:   mc_flood_mask_o <= port_mask_t'(wdata[N_PORTS-1:0]);
        REG_BC_MASK:         bc_mask_o <= port_mask_t'(wdata[N_PORTS-1:0]);
        REG_AGE_TIME:        age_time_o <= wdata;
        default: begin
          if (port_block) begin
            port_cfg_o[port_index].pvid           <= wdata[11:0];
            port_cfg_o[port_index].default_pcp    <= wdata[14:12];
            port_cfg_o[port_index].frame_types    <= frame_types_e'(wdata[17:16]);
            port_cfg_o[port_index].ingress_filter <= wdata[18];
            port_cfg_o[port_index].learn          <= wdata[19];
          end else if (map_block) pcp_map_o[port_index] <= pcp_map_t'(wdata[23:0]);
        end
      endcase
    end
  end

  // COUNTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_passes_q        <= '0;
      learn_queue_drops_q <= '0;
      learn_full_drops_q  <= '0;
    end else begin
      if (access_write && (offset == REG_AGE_PASSES)) age_passes_q <= '0;
      else if (age_pass_done_i) age_passes_q <= age_passes_q + 32'd1;

      if (access_write && (offset == REG_LEARN_QUEUE_DROPS)) learn_queue_drops_q <= '0;
      else if (learn_queue_drop_i) learn_queue_drops_q <= learn_queue_drops_q + 32'd1;

      if (access_write && (offset == REG_LEARN_FULL_DROPS)) learn_full_drops_q <= '0;
      else if (learn_full_drop_i) learn_full_drops_q <= learn_full_drops_q + 32'd1;
    end
  end

  `MTN_ASSERT(OneResponsePerAccess, reg_rsp_o.ready |-> !$past(reg_rsp_o.ready), clk_i, rst_ni)

endmodule
