// Reference models for the port MAC testbenches, written from the standards.

package mac_tb_pkg;
  import mtn_pkg::*;

  typedef byte unsigned bytes_t[$];

  // CRC-32 of IEEE 802.3, one bit at a time, FCS value as sent
  function automatic logic [31:0] crc32(bytes_t data);
    logic [31:0] crc;
    crc = '1;
    foreach (data[index]) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (crc[0] ^ data[index][bit_index]) crc = (crc >> 1) ^ 32'hEDB8_8320;
        else crc = crc >> 1;
      end
    end
    return ~crc;
  endfunction

  // Frame followed by its FCS, least significant byte first
  function automatic bytes_t with_fcs(bytes_t data);
    bytes_t        result;
    logic   [31:0] fcs;
    result = data;
    fcs    = crc32(data);
    for (int index = 0; index < 4; index++) result.push_back(fcs[8*index+:8]);
    return result;
  endfunction

  function automatic bit fcs_ok(bytes_t frame);
    bytes_t data;
    if (frame.size() < 5) return 1'b0;
    data = frame[0:frame.size()-5];
    return with_fcs(data) == frame;
  endfunction

  function automatic bytes_t random_bytes(int unsigned count);
    bytes_t result;
    repeat (count) result.push_back(8'($urandom));
    return result;
  endfunction

  // Frame with a unicast destination and the given EtherType
  function automatic bytes_t make_frame(int unsigned length, logic [15:0] ethertype);
    bytes_t result;
    result = random_bytes(length);
    result[0] = result[0] & 8'hFE;
    result[12] = ethertype[15:8];
    result[13] = ethertype[7:0];
    return result;
  endfunction

  function automatic bytes_t insert_bytes(bytes_t data, int unsigned position, bytes_t extra);
    bytes_t result;
    for (int index = 0; index < position; index++) result.push_back(data[index]);
    foreach (extra[index]) result.push_back(extra[index]);
    for (int index = position; index < data.size(); index++) result.push_back(data[index]);
    return result;
  endfunction

  function automatic bytes_t remove_bytes(bytes_t data, int unsigned position, int unsigned count);
    bytes_t result;
    foreach (data[index])
    if (index < position || index >= position + count) result.push_back(data[index]);
    return result;
  endfunction

  // Tag edits of one copy as the interface specification describes them
  function automatic bytes_t edit_frame(bytes_t data, tx_edit_t edit);
    bytes_t        result;
    bit            is_tagged;
    bit            has_rtag;
    int            rtag_position;
    bytes_t        rtag;
    logic   [15:0] tci;

    result = data;
    is_tagged = ({data[12], data[13]} == 16'h8100) || ({data[12], data[13]} == 16'h88A8);
    rtag_position = is_tagged ? 16 : 12;
    has_rtag = ({data[rtag_position], data[rtag_position+1]} == 16'hF1C1);
    tci = {edit.pcp, edit.dei, edit.vid};

    // R-tag first, so VLAN positions stay valid
    if (has_rtag && edit.rtag_op != RTAG_KEEP) result = remove_bytes(result, rtag_position, 6);
    if (is_tagged && edit.vlan_op == VLAN_STRIP) result = remove_bytes(result, 12, 4);
    if (is_tagged && edit.vlan_op == VLAN_REWRITE) begin
      result[14] = tci[15:8];
      result[15] = tci[7:0];
    end
    if (edit.vlan_op == VLAN_INSERT)
      result = insert_bytes(result, 12, '{8'h81, 8'h00, tci[15:8], tci[7:0]});
    if (edit.rtag_op == RTAG_INSERT) begin
      rtag = '{8'hF1, 8'hC1, 8'h00, 8'h00, edit.rtag_seq[15:8], edit.rtag_seq[7:0]};
      result = insert_bytes(
          result,
          12 + ((edit.vlan_op == VLAN_INSERT) ? 4 : 0)
                            + ((is_tagged && edit.vlan_op != VLAN_STRIP) ? 4 : 0),
          rtag
      );
    end
    return result;
  endfunction

  function automatic bytes_t pad60(bytes_t data);
    bytes_t result;
    result = data;
    while (result.size() < 60) result.push_back(8'h00);
    return result;
  endfunction

  function automatic bytes_t pause_frame(logic [47:0] source, logic [15:0] quanta);
    bytes_t result;
    result = '{8'h01, 8'h80, 8'hC2, 8'h00, 8'h00, 8'h01};
    for (int index = 5; index >= 0; index--) result.push_back(source[8*index+:8]);
    result.push_back(8'h88);
    result.push_back(8'h08);
    result.push_back(8'h00);
    result.push_back(8'h01);
    result.push_back(quanta[15:8]);
    result.push_back(quanta[7:0]);
    return pad60(result);
  endfunction

endpackage
