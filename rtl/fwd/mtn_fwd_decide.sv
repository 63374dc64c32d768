// Destination, filter, trap and class rules of the forwarding decision.

`include "mtn_assert.svh"

module mtn_fwd_decide #(
    parameter  int unsigned N_LINE_PORTS = 10,
    localparam int unsigned N_PORTS      = N_LINE_PORTS + 1
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // stage 5
    input  logic                                   valid_i,
    // The frame record is shared by every stage and the rules use part of it.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtn_fwd_pkg::frame_info_t               info_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mtn_fwd_pkg::vlan_entry_t               vlan_i,
    input  logic                                   fdb_hit_i,
    input  mtn_pkg::port_mask_t                    fdb_mask_i,
    input  logic                                   stream_valid_i,
    input  mtn_pkg::stream_t                       stream_i,
    // stage 6
    input  mtn_fwd_pkg::stream_cfg_t               stream_cfg_i,
    // configuration
    input  logic                     [       15:0] link_local_trap_i,
    input  mtn_pkg::port_mask_t                    uc_flood_mask_i,
    input  mtn_pkg::port_mask_t                    mc_flood_mask_i,
    input  mtn_pkg::port_mask_t                    bc_mask_i,
    // PVID and default PCP were applied in stage 1.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtn_fwd_pkg::port_cfg_t   [N_PORTS-1:0] port_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mtn_fwd_pkg::pcp_map_t    [N_PORTS-1:0] pcp_map_i,
    // stage 7
    output logic                                   dec_valid_o,
    output mtn_pkg::decision_t                     dec_o
);

  import mtn_pkg::*;
  import mtn_fwd_pkg::*;

  localparam port_mask_t VALID_PORTS = port_mask_t'((1 << N_PORTS) - 1);
  localparam port_mask_t HOST_BIT = port_mask_t'(1) << N_LINE_PORTS;
  localparam mac_t BROADCAST = '1;

  // STAGE 5: DESTINATION AND FILTERS
  /* verilator lint_off UNUSEDSIGNAL */
  parsed_t    parsed;
  port_cfg_t  port_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       line_frame;
  logic       use_mask;
  logic       vlan_tagged;
  logic       priority_tagged;
  logic       type_refused;
  logic       not_member;
  port_mask_t source_bit;
  port_mask_t lookup_mask;
  decision_t  dec;

  assign parsed = info_i.parsed;
  // Tables padded to every port number, so that no read passes their end
  port_cfg_t [2**PORT_W-1:0] port_cfg_all;
  pcp_map_t  [2**PORT_W-1:0] pcp_map_all;

  always_comb begin
    port_cfg_all              = '0;
    pcp_map_all               = '0;
    port_cfg_all[N_PORTS-1:0] = port_cfg_i;
    pcp_map_all[N_PORTS-1:0]  = pcp_map_i;
  end

  assign port_cfg        = port_cfg_all[info_i.port];
  assign line_frame      = !info_i.host_frame;
  assign use_mask        = info_i.host_frame && info_i.host.use_mask;
  assign vlan_tagged     = parsed.outer_tagged && (parsed.outer_vid != '0);
  assign priority_tagged = parsed.outer_tagged && (parsed.outer_vid == '0);
  assign source_bit      = port_mask_t'(1) << info_i.port;
  assign not_member      = ((vlan_i.member & source_bit) == '0);

  always_comb begin
    unique case (port_cfg.frame_types)
      FRAMES_TAGGED_ONLY:   type_refused = !vlan_tagged;
      FRAMES_UNTAGGED_ONLY: type_refused = vlan_tagged;
      default:              type_refused = 1'b0;
    endcase
  end

  always_comb begin
    if (parsed.dst_mac == BROADCAST) lookup_mask = bc_mask_i;
    else if (fdb_hit_i) lookup_mask = fdb_mask_i;
    else if (parsed.dst_mac[40]) lookup_mask = mc_flood_mask_i;
    else lookup_mask = uc_flood_mask_i;
  end

  always_comb begin
    dec = '0;
    dec.head = info_i.head;
    dec.port = info_i.port;
    dec.preempt = info_i.preempt;
    dec.stream_valid = stream_valid_i;
    dec.stream = stream_i;
    dec.vid = info_i.vid;
    dec.pcp = info_i.pcp;
    dec.dei = info_i.dei;
    dec.vlan_tagged = vlan_tagged;
    dec.priority_tagged = priority_tagged;
    dec.untag_mask = vlan_i.untag & VALID_PORTS;
    dec.rtag_valid = parsed.rtag_valid;
    dec.rtag_seq = parsed.rtag_valid ? parsed.rtag_seq : '0;
    dec.drop = DROP_NONE;
    dec.host_reason = HOST_REASON_FORWARD;
    dec.src_mac = parsed.src_mac;
    dec.ptp_event = line_frame && parsed.ptp && !parsed.malformed && (parsed.ptp_msg_type < 4'd4);
    dec.ptp_msg_type = parsed.ptp ? parsed.ptp_msg_type : '0;
    dec.ptp_seq_id = parsed.ptp ? parsed.ptp_seq_id : '0;
    dec.ts_req = info_i.host_frame && info_i.host.ts_req;
    dec.ts_tag = info_i.host_frame ? info_i.host.ts_tag : '0;

    if (use_mask) begin
      dec.dest       = info_i.host.mask & VALID_PORTS & ~HOST_BIT;
      dec.untag_mask = parsed.outer_tagged ? '0 : VALID_PORTS;
      // A priority tag must not be rewritten on a frame sent by port mask
      dec.vlan_tagged = parsed.outer_tagged;
      dec.priority_tagged = 1'b0;
    end else if (parsed.malformed) begin
      dec.drop = DROP_FILTER;
    end else if (line_frame && parsed.ptp) begin
      dec.dest        = HOST_BIT;
      dec.host_reason = HOST_REASON_PTP;
    end else if (line_frame && parsed.lldp) begin
      dec.dest        = HOST_BIT;
      dec.host_reason = HOST_REASON_LLDP;
    end else if (line_frame && parsed.link_local) begin
      if (link_local_trap_i[parsed.link_local_index]) begin
        dec.dest        = HOST_BIT;
        dec.host_reason = HOST_REASON_LINK_LOCAL;
      end else begin
        dec.drop = DROP_FILTER;
      end
    end else if (type_refused || (port_cfg.ingress_filter && not_member)) begin
      dec.drop = DROP_FILTER;
    end else begin
      dec.dest  = lookup_mask & vlan_i.member & VALID_PORTS & ~source_bit;
      dec.learn = port_cfg.learn && !parsed.src_mac[40] && (parsed.src_mac != '0);
      if (!fdb_hit_i || (parsed.dst_mac == BROADCAST)) dec.host_reason = HOST_REASON_UNKNOWN;
    end

    dec.to_host = dec.dest[N_LINE_PORTS];
    if (!dec.to_host) dec.host_reason = HOST_REASON_FORWARD;
    if ((dec.drop == DROP_NONE) && (dec.dest == '0)) dec.drop = DROP_NO_DEST;
  end

  // Class from the priority, unless the host gives one
  logic   host_class;
  class_t priority_class;

  assign host_class     = info_i.host_frame && info_i.host.class_valid;
  assign priority_class = host_class ? info_i.host.tclass : pcp_map_all[info_i.port][info_i.pcp];

  // STAGE 6: STREAM CLASS
  logic      valid_q;
  decision_t dec_q;
  logic      host_class_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= 1'b0;
    else valid_q <= valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      dec_q        <= dec;
      dec_q.tclass <= priority_class;
      host_class_q <= host_class;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) dec_valid_o <= 1'b0;
    else dec_valid_o <= valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (valid_q) begin
      dec_o <= dec_q;
      if (!host_class_q && dec_q.stream_valid && stream_cfg_i.class_valid) begin
        dec_o.tclass <= stream_cfg_i.tclass;
      end
    end
  end

  `MTN_ASSERT(PortInRange, valid_i |-> (32'(info_i.port) < N_PORTS), clk_i, rst_ni)
  `MTN_ASSERT(SourceNeverInDest, dec_valid_o |-> !dec_o.dest[dec_o.port], clk_i, rst_ni)
  `MTN_ASSERT(DropMeansNoDest, dec_valid_o && (dec_o.drop != DROP_NONE) |-> (dec_o.dest == '0),
              clk_i, rst_ni)
  `MTN_ASSERT_KNOWN(DecisionValidKnown, dec_valid_o, clk_i, rst_ni)

endmodule
