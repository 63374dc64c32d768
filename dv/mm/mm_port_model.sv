// Transaction-level model of a line port with its MAC merge sublayer, in place of mtn_port.

`timescale 1ns / 1ps

module mm_port
  import mtn_pkg::*;
  import mtn_mac_pkg::*;
  import mm_tb_pkg::*;
#(
    parameter bit XGMII = 1'b0,
    parameter int unsigned TX_FIFO_DEPTH = 32
) (
`include "mm_port_ports.svh"
);

  localparam realtime LINE_PERIOD = XGMII ? 6.4ns : 8.0ns;
  localparam int unsigned LANES_PER_CYCLE = XGMII ? 8 : 1;
  localparam int unsigned CUT_GRAIN = XGMII ? 8 : 1;  // octets between preemption points

  assign irq_error_o = 1'b0;
  assign rx_flush_o = 1'b0;
  assign tx_flush_o = 1'b0;
  assign tx_ready_o = 2'b11;
  assign tx_active_o = tx_rst_ni;
  assign tx_space_o[0] = ($clog2(TX_FIFO_DEPTH) + 1)'(TX_FIFO_DEPTH);
  assign tx_space_o[1] = ($clog2(TX_FIFO_DEPTH) + 1)'(TX_FIFO_DEPTH);

  // REGISTERS
  logic            preempt_enable = 0;
  logic            verify_disable = 0;
  int              add_frag_size = 0;
  int              verify_time_ms = 10;
  int              verify_limit = 3;
  int unsigned     frag_tx = 0;
  int unsigned     hold_count = 0;
  int unsigned     late_count = 0;
  int unsigned     tx_frames = 0;
  longint unsigned tx_octets = 0;
  int unsigned     rx_frames = 0;
  longint unsigned rx_octets = 0;
  verify_status_e  status = VERIFY_INITIAL;
  bit              active = 0;
  bit              restart_verify = 0;
  bit              verify_due = 0;
  bit              respond_due = 0;
  bit              respond_seen = 0;
  int              verify_sent = 0;
  realtime         verify_deadline;

  mm_assembler     assembler = new();

  function automatic logic [31:0] read_register(logic [15:0] address);
    case (address)
      MM_REG_CONTROL: return 32'({add_frag_size[1:0], verify_disable, preempt_enable});
      MM_REG_VERIFY_TIME: return 32'(verify_time_ms);
      MM_REG_VERIFY_LIMIT: return 32'(verify_limit);
      MM_REG_STATUS: return 32'({active, status});
      MM_REG_ASSEMBLY_ERRORS: return assembler.assembly_errors;
      MM_REG_SMD_ERRORS: return assembler.smd_errors;
      MM_REG_ASSEMBLY_OK: return assembler.assembly_ok;
      MM_REG_FRAG_RX: return assembler.frag_rx;
      MM_REG_FRAG_TX: return frag_tx;
      MM_REG_HOLDS: return hold_count;
      MM_REG_LATE: return late_count;
      MM_REG_TX_FRAMES: return tx_frames;
      MM_REG_TX_OCTETS: return tx_octets[31:0];
      MM_REG_RX_FRAMES: return rx_frames;
      MM_REG_RX_OCTETS: return rx_octets[31:0];
      default: return 32'h0;
    endcase
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rsp_o <= '0;
    end else if (reg_rsp_o.ready) begin
      reg_rsp_o <= '0;
    end else if (reg_req_i.valid) begin
      reg_rsp_o.ready <= 1'b1;
      reg_rsp_o.error <= 1'b0;
      reg_rsp_o.rdata <= reg_req_i.write ? 32'h0 : read_register(reg_req_i.addr);
      if (reg_req_i.write) begin
        case (reg_req_i.addr)
          MM_REG_CONTROL: begin
            preempt_enable = reg_req_i.wdata[0];
            verify_disable = reg_req_i.wdata[1];
            add_frag_size  = int'(reg_req_i.wdata[3:2]);
            restart_verify = 1;
          end
          MM_REG_VERIFY_TIME: begin
            verify_time_ms = int'(reg_req_i.wdata[7:0]);
            if (verify_time_ms == 0) verify_time_ms = 1;
            if (verify_time_ms > 128) verify_time_ms = 128;
            restart_verify = 1;
          end
          MM_REG_VERIFY_LIMIT: begin
            verify_limit = int'(reg_req_i.wdata[3:0]);
            if (verify_limit == 0) verify_limit = 1;
            restart_verify = 1;
          end
          MM_REG_COUNTER_CLEAR: begin
            if (reg_req_i.wdata[0]) begin
              assembler.clear_counters();
              frag_tx = 0;
              hold_count = 0;
              late_count = 0;
              tx_frames = 0;
              tx_octets = 0;
              rx_frames = 0;
              rx_octets = 0;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Status change interrupt
  verify_status_e status_seen = VERIFY_INITIAL;
  always @(posedge clk_i) begin
    irq_merge_o <= rst_ni && (status != status_seen);
    status_seen <= status;
    preempt_active_o <= active;
  end

  // TX LANES
  typedef struct {
    bytes_t        data;
    latest_start_t latest;
  } copy_t;

  copy_t         copies        [2] [$];
  bytes_t        partial       [2];
  int            words         [2];
  latest_start_t partial_latest[2];
  int unsigned   partial_length[2];

  always @(posedge clk_i) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (tx_valid_i[lane]) begin
        lane_word_t word;
        word = tx_word_i[lane];
        if (word.sof) begin
          tx_edit_t edit;
          edit = tx_edit_t'(word.side[$bits(tx_edit_t)-1:0]);
          partial[lane].delete();
          words[lane] = 0;
          partial_length[lane] = edit.length;
        end
        if (words[lane] == 1)
          partial_latest[lane] = latest_start_t'(word.side[$bits(latest_start_t)-1:0]);
        for (int index = 0; index < 16; index++) partial[lane].push_back(word.data[8*index+:8]);
        words[lane]++;
        if (word.eof) begin
          copy_t copy;
          copy.data = slice(partial[lane], 0, partial_length[lane]);
          while (copy.data.size() < 60) copy.data.push_back(8'h00);
          copy.latest = partial_latest[lane];
          copies[lane].push_back(copy);
        end
      end
    end
  end

  // TX RECORDS
  tx_record_t records[$];

  always @(posedge clk_i) begin
    if (txrec_valid_o && txrec_ready_i) void'(records.pop_front());
    txrec_valid_o <= records.size() > 0;
    if (records.size() > 0) txrec_o <= records[0];
  end

  function automatic ts_t stamp(realtime at);
    ts_t value;
    value = '0;
    value.epoch = time_bcast_i.now.epoch;
    value.ns = 30'(longint'(at / 1ns));
    return value;
  endfunction

  // Late when the epoch differs or the time has passed, seconds taken modulo 4
  function automatic bit is_late(latest_start_t latest);
    logic [1:0] seconds;
    if (!latest.valid) return 0;
    if (latest.epoch != time_bcast_i.now.epoch) return 1;
    seconds = time_bcast_i.now.sec[1:0] - latest.sec;
    if (seconds == 2'd1 || seconds == 2'd2) return 1;
    if (seconds == 2'd0) return time_bcast_i.now.ns > latest.ns;
    return 0;
  endfunction

  // VERIFY
  always @(posedge tx_clk_i) begin
    if (!tx_rst_ni || restart_verify) begin
      status = VERIFY_INITIAL;
      verify_due = 0;
      respond_seen = 0;
      restart_verify = 0;
    end else if (verify_disable) begin
      status = VERIFY_DISABLED;
    end else if (!preempt_enable) begin
      status = VERIFY_INITIAL;
    end else begin
      case (status)
        VERIFY_DISABLED, VERIFY_INITIAL: begin
          status = VERIFY_VERIFYING;
          verify_sent = 0;
          verify_due = 1;
          respond_seen = 0;
        end
        VERIFY_VERIFYING: begin
          if (respond_seen) status = VERIFY_SUCCEEDED;
          else if (!verify_due && verify_sent > 0 && $realtime >= verify_deadline) begin
            if (verify_sent >= verify_limit) status = VERIFY_FAILED;
            else verify_due = 1;
          end
        end
        default: ;
      endcase
    end
    active = preempt_enable && (verify_disable || status == VERIFY_SUCCEEDED);
  end

  // TX ENGINE
  // Builds the line octet by octet, so that a preemption point is taken at
  // the first octet where an express copy or a hold finds it legal.
  typedef enum {
    PACKET_NONE,
    PACKET_EXPRESS,
    PACKET_VERIFY,
    PACKET_RESPOND,
    PACKET_FRAGMENT
  } packet_e;

  packet_e            packet = PACKET_NONE;
  bytes_t             header;
  bytes_t             body;  // express frame or verify octets
  int unsigned        position;  // octets of the packet sent
  int unsigned        gap = 12;
  bit                 terminate_due = 0;
  logic        [31:0] trailer;
  int                 trailer_left = 0;
  realtime            first_stamp;

  // Preemptable frame in service
  bit                 pre_open = 0;
  bytes_t             pre_data;
  int unsigned        pre_sent;  // frame octets sent
  int unsigned        pre_first;  // frame offset of this fragment
  logic        [31:0] pre_state;
  int                 pre_frame_count = 0;
  int                 pre_frag = 0;
  bit                 pre_whole;  // sent as one express packet, preemption inactive
  realtime            pre_stamp;
  bit                 hold_seen = 0;

  function automatic void set_header(mp_kind_e kind, int frame_count, int frag_count);
    bytes_t empty;
    header = mpacket_wire(kind, frame_count, frag_count, empty, 32'h0);
    repeat (4) void'(header.pop_back());
  endfunction

  // Picks the next packet at a packet boundary, or none
  function automatic void choose_packet();
    packet   = PACKET_NONE;
    position = 0;
    if (respond_due) begin
      respond_due = 0;
      packet = PACKET_RESPOND;
      set_header(MP_RESPOND, 0, 0);
      body = verify_data();
      trailer = mcrc_of_state(crc_step(CRC_START, body));
      return;
    end
    while (copies[0].size() > 0) begin
      copy_t copy;
      copy = copies[0].pop_front();
      if (is_late(copy.latest)) begin
        records.push_back('{preempt: 1'b0, sent: 1'b0, late: 1'b1, egress_ts: '0, frag_end: '0});
        late_count++;
        continue;
      end
      packet = PACKET_EXPRESS;
      set_header(MP_EXPRESS, 0, 0);
      body = copy.data;
      trailer = fcs32(body);
      return;
    end
    if (verify_due && !pre_open) begin
      verify_due = 0;
      verify_sent++;
      verify_deadline = $realtime + verify_time_ms * 1ms;
      packet = PACKET_VERIFY;
      set_header(MP_VERIFY, 0, 0);
      body = verify_data();
      trailer = mcrc_of_state(crc_step(CRC_START, body));
      return;
    end
    if (active && mm_hold_i) return;
    if (pre_open) begin
      packet = PACKET_FRAGMENT;
      set_header(MP_CONTINUE, pre_frame_count, pre_frag);
      pre_frag  = (pre_frag + 1) % 4;
      pre_first = pre_sent;
      frag_tx++;
      return;
    end
    while (copies[1].size() > 0) begin
      copy_t copy;
      copy = copies[1].pop_front();
      if (is_late(copy.latest)) begin
        records.push_back('{preempt: 1'b1, sent: 1'b0, late: 1'b1, egress_ts: '0, frag_end: '0});
        late_count++;
        continue;
      end
      packet = PACKET_FRAGMENT;
      pre_open = 1;
      pre_data = copy.data;
      pre_sent = 0;
      pre_first = 0;
      pre_state = CRC_START;
      pre_frag = 0;
      pre_whole = !active;
      if (active) begin
        set_header(MP_START, pre_frame_count, 0);
      end else begin
        set_header(MP_EXPRESS, 0, 0);
      end
      return;
    end
  endfunction

  // Next octet of the line; control set for idle and terminate
  function automatic void next_octet(input int lane, input realtime at, output byte unsigned value,
                                     output bit control);
    value   = 8'h07;
    control = 1'b1;
    if (terminate_due) begin
      terminate_due = 0;
      value = 8'hFD;
      gap = 1;
      return;
    end
    if (packet == PACKET_NONE) begin
      if (gap < 12 || (XGMII && lane % 4 != 0)) begin
        gap++;
        return;
      end
      choose_packet();
      if (packet == PACKET_NONE) begin
        gap++;
        return;
      end
    end

    // Header, with an XGMII start in place of the first octet
    if (position < header.size()) begin
      value   = header[position];
      control = 1'b0;
      if (XGMII && position == 0) begin
        value   = 8'hFB;
        control = 1'b1;
      end
      position++;
      return;
    end
    if (position == header.size() && trailer_left == 0) begin
      first_stamp = at;
      if (packet == PACKET_FRAGMENT && pre_sent == 0) pre_stamp = at;
    end

    // Frame octets, ended early at a legal preemption point
    if (trailer_left == 0) begin
      if (packet == PACKET_FRAGMENT) begin
        bit want_cut;
        want_cut = !pre_whole && active && (copies[0].size() > 0 || mm_hold_i) &&
            cut_legal(pre_data.size(), pre_first, pre_sent, add_frag_size, CUT_GRAIN);
        if (want_cut) begin
          trailer = mcrc_of_state(pre_state);
          trailer_left = 4;
        end else if (pre_sent < pre_data.size()) begin
          value = pre_data[pre_sent];
          control = 1'b0;
          pre_state = crc_step(pre_state, '{value});
          pre_sent++;
          position++;
          if (pre_sent == pre_data.size()) begin
            trailer = fcs_of_state(pre_state);
            trailer_left = 4;
          end
          return;
        end
      end else begin
        if (position - header.size() < body.size()) begin
          value   = body[position-header.size()];
          control = 1'b0;
          position++;
          if (position - header.size() == body.size()) trailer_left = 4;
          return;
        end
      end
    end

    // Trailer, then the end of the packet
    value   = trailer[8*(4-trailer_left)+:8];
    control = 1'b0;
    trailer_left--;
    position++;
    if (trailer_left == 0) begin
      finish_packet();
      if (XGMII) terminate_due = 1;
      gap = 0;
    end
  endfunction

  function automatic void finish_packet();
    case (packet)
      PACKET_EXPRESS: begin
        records.push_back('{preempt: 1'b0, sent: 1'b1, late: 1'b0, egress_ts: stamp(first_stamp),
                          frag_end: '0});
        tx_frames++;
        tx_octets += body.size() + 4;
      end
      PACKET_FRAGMENT: begin
        if (pre_sent == pre_data.size()) begin
          records.push_back('{preempt: 1'b1, sent: 1'b1, late: 1'b0, egress_ts: stamp(pre_stamp),
                            frag_end: '0});
          tx_frames++;
          tx_octets += pre_data.size() + 4;
          pre_open = 0;
          if (!pre_whole) pre_frame_count = (pre_frame_count + 1) % 4;
        end
      end
      default: ;
    endcase
    packet = PACKET_NONE;
  endfunction

  always @(posedge tx_clk_i) begin
    if (!tx_rst_ni) begin
      packet = PACKET_NONE;
      pre_open = 0;
      pre_frame_count = 0;
      trailer_left = 0;
      terminate_due = 0;
      gap = 12;
      gmii_tx_en_o <= 1'b0;
      gmii_txd_o   <= '0;
      gmii_tx_er_o <= 1'b0;
      xgmii_txd_o  <= {8{8'h07}};
      xgmii_txc_o  <= 8'hFF;
    end else begin
      logic [63:0] data;
      logic [ 7:0] control;
      if (mm_hold_i && !hold_seen && active) hold_count++;
      hold_seen = mm_hold_i;
      for (int lane = 0; lane < LANES_PER_CYCLE; lane++) begin
        byte unsigned value;
        bit is_control;
        next_octet(lane, $realtime + ((XGMII && lane >= 4) ? LINE_PERIOD / 2 : 0), value,
                   is_control);
        data[8*lane+:8] = value;
        control[lane]   = is_control;
      end
      if (XGMII) begin
        xgmii_txd_o <= data;
        xgmii_txc_o <= control;
      end else begin
        gmii_txd_o   <= control[0] ? 8'h00 : data[7:0];
        gmii_tx_en_o <= !control[0];
        gmii_tx_er_o <= 1'b0;
      end
    end
  end

  // RECEIVE
  mm_line_monitor #(
      .XGMII      (XGMII),
      .LINE_PERIOD(LINE_PERIOD)
  ) u_rx_monitor (
      .clk_i    (rx_clk_i),
      .enable_i (rx_rst_ni),
      .gmii_d_i (gmii_rxd_i),
      .gmii_en_i(gmii_rx_dv_i),
      .gmii_er_i(gmii_rx_er_i),
      .xgmii_d_i(xgmii_rxd_i),
      .xgmii_c_i(xgmii_rxc_i)
  );

  lane_word_t rx_queue[2][$];
  realtime    start_stamp;

  function automatic void write_frame(int lane, bytes_t data, realtime at);
    int unsigned words_needed;
    rx_frames++;
    rx_octets += data.size() + 4;
    words_needed = (data.size() + 15) / 16;
    for (int word_index = 0; word_index < words_needed; word_index++) begin
      lane_word_t word;
      rx_status_t status_word;
      word = '0;
      word.sof = (word_index == 0);
      word.eof = (word_index == words_needed - 1);
      word.last_bytes = 4'(data.size() - 1);
      for (int index = 0; index < 16; index++)
      if (16 * word_index + index < data.size()) word.data[8*index+:8] = data[16*word_index+index];
      if (word.sof) word.side = 64'(stamp(at));
      if (word.eof) begin
        status_word = '0;
        status_word.length = LEN_W'(data.size());
        word.side = 64'(status_word);
      end
      rx_queue[lane].push_back(word);
    end
  endfunction

  always @(posedge rx_clk_i) begin
    if (!rx_rst_ni) assembler.reset();
    while (u_rx_monitor.packets.size() > 0) begin
      mpacket_t   packet;
      rx_result_e result;
      packet = u_rx_monitor.packets.pop_front();
      if (packet.kind == MP_START) start_stamp = packet.first_time + LINE_PERIOD;
      result = assembler.take(packet);
      case (result)
        RX_EXPRESS_GOOD: write_frame(0, assembler.delivered, packet.first_time + LINE_PERIOD);
        RX_PREEMPT_GOOD: write_frame(1, assembler.delivered, start_stamp);
        RX_VERIFY: if (preempt_enable) respond_due = 1;
        RX_RESPOND: if (status == VERIFY_VERIFYING) respond_seen = 1;
        default: ;
      endcase
    end
  end

  always @(posedge clk_i) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (rx_valid_o[lane] && rx_ready_i[lane]) void'(rx_queue[lane].pop_front());
      rx_valid_o[lane] <= rx_queue[lane].size() > 0;
      if (rx_queue[lane].size() > 0) rx_word_o[lane] <= rx_queue[lane][0];
    end
  end

endmodule
