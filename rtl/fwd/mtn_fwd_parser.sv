// Header parser: addresses, VLAN tags, R-tag, EtherType and gPTP fields.

`include "mtn_assert.svh"

module mtn_fwd_parser (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         valid_i,
    input  logic                 [mtn_pkg::HEADER_W-1:0] header_i,
    input  logic                 [                  6:0] header_bytes_i,
    input  logic                 [                 15:0] s_tpid_i,
    output mtn_fwd_pkg::parsed_t                         parsed_o
);

  import mtn_pkg::*;
  import mtn_fwd_pkg::*;

  localparam int unsigned PTP_FIELDS = 32;  // message type to sequence id

  // The parser reads only the bytes where its fields can be.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CELL_BYTES-1:0][7:0] octets;
  /* verilator lint_on UNUSEDSIGNAL */

  assign octets = header_i;

  // TAGS
  logic [15:0] type_outer;
  logic [15:0] type_inner;
  logic [15:0] type_third;
  logic [15:0] tci_outer;
  logic        outer_tagged;
  logic        inner_tagged;
  logic [15:0] type_after_tags;

  assign type_outer = {octets[12], octets[13]};
  assign tci_outer = {octets[14], octets[15]};
  assign type_inner = {octets[16], octets[17]};
  assign type_third = {octets[20], octets[21]};
  assign outer_tagged = (type_outer == TPID_C) || (type_outer == s_tpid_i);
  assign inner_tagged = outer_tagged && (type_inner == TPID_C);

  always_comb begin
    if (inner_tagged) type_after_tags = type_third;
    else if (outer_tagged) type_after_tags = type_inner;
    else type_after_tags = type_outer;
  end

  // R-TAG AND ETHERTYPE
  logic        rtag_valid;
  logic [15:0] rtag_seq;
  logic [15:0] type_after_rtag;

  assign rtag_valid = (type_after_tags == TPID_RTAG);

  always_comb begin
    if (inner_tagged) begin
      rtag_seq = {octets[24], octets[25]};
      type_after_rtag = {octets[26], octets[27]};
    end else if (outer_tagged) begin
      rtag_seq = {octets[20], octets[21]};
      type_after_rtag = {octets[22], octets[23]};
    end else begin
      rtag_seq = {octets[16], octets[17]};
      type_after_rtag = {octets[18], octets[19]};
    end
  end

  // PAYLOAD OFFSET
  logic [ 5:0] payload_offset;
  logic [ 3:0] ptp_first;
  logic [15:0] ptp_seq_id;
  logic [15:0] ethertype;

  assign ethertype = rtag_valid ? type_after_rtag : type_after_tags;

  always_comb begin
    payload_offset = 6'd14;
    if (outer_tagged) payload_offset = 6'd18;
    if (inner_tagged) payload_offset = 6'd22;
    if (rtag_valid) payload_offset = payload_offset + 6'd6;
  end

  always_comb begin
    unique case ({
      rtag_valid, inner_tagged, outer_tagged
    })
      3'b011: begin
        ptp_first  = octets[22][3:0];
        ptp_seq_id = {octets[52], octets[53]};
      end
      3'b001: begin
        ptp_first  = octets[18][3:0];
        ptp_seq_id = {octets[48], octets[49]};
      end
      3'b100: begin
        ptp_first  = octets[20][3:0];
        ptp_seq_id = {octets[50], octets[51]};
      end
      3'b101: begin
        ptp_first  = octets[24][3:0];
        ptp_seq_id = {octets[54], octets[55]};
      end
      3'b111: begin
        ptp_first  = octets[28][3:0];
        ptp_seq_id = {octets[58], octets[59]};
      end
      default: begin
        ptp_first  = octets[14][3:0];
        ptp_seq_id = {octets[44], octets[45]};
      end
    endcase
  end

  // LENGTH CHECK
  logic       ptp;
  logic [6:0] bytes_needed;

  assign ptp = (ethertype == ETYPE_PTP);

  always_comb begin
    bytes_needed = {1'b0, payload_offset};
    if (ptp) bytes_needed = bytes_needed + 7'(PTP_FIELDS);
  end

  // OUTPUT
  always_comb begin
    parsed_o = '0;
    parsed_o.dst_mac = {octets[0], octets[1], octets[2], octets[3], octets[4], octets[5]};
    parsed_o.src_mac = {octets[6], octets[7], octets[8], octets[9], octets[10], octets[11]};
    parsed_o.outer_tagged = outer_tagged;
    parsed_o.outer_pcp = tci_outer[15:13];
    parsed_o.outer_dei = tci_outer[12];
    parsed_o.outer_vid = tci_outer[11:0];
    parsed_o.inner_tagged = inner_tagged;
    parsed_o.rtag_valid = rtag_valid;
    parsed_o.rtag_seq = rtag_seq;
    parsed_o.ethertype = ethertype;
    parsed_o.ptp = ptp;
    parsed_o.ptp_msg_type = ptp_first;
    parsed_o.ptp_seq_id = ptp_seq_id;
    parsed_o.lldp = (ethertype == ETYPE_LLDP);
    parsed_o.link_local = (parsed_o.dst_mac[47:4] == LINK_LOCAL_PREFIX);
    parsed_o.link_local_index = parsed_o.dst_mac[3:0];
    parsed_o.malformed = (header_bytes_i < bytes_needed);
  end

  `MTN_ASSERT(HeaderBytesInRange,
              valid_i |-> (header_bytes_i != '0) && (header_bytes_i <= 7'(CELL_BYTES)), clk_i,
              rst_ni)

endmodule
