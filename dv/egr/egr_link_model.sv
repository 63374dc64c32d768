// Tx side of one line port as the egress testbench sees it: two lane FIFOs,
// a transmitter at line rate that checks every frame, and tx records.

module egr_link_model #(
    parameter int unsigned PORT = 0,
    parameter real BYTES_PER_CYCLE = 0.3472,  // 1 Gb/s at 360 MHz
    parameter int unsigned VISIBLE_DELAY = 6  // core cycles until the MAC sees a word
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                [1:0]      txl_valid_i,
    input  mtn_pkg::lane_word_t [1:0]      txl_word_i,
    output logic                [1:0]      txl_ready_o,
    output logic                [1:0][5:0] txl_space_o,
    output logic                           tx_active_o,
    output logic                           tx_flush_o,
    output logic                           txrec_valid_o,
    output mtn_pkg::tx_record_t            txrec_o,
    input  logic                           txrec_ready_i,
    input  logic                           reset_request_i,    // start a tx reset
    input  int unsigned                    reset_cycles_i,
    input  int unsigned                    discard_percent_i,  // records with sent=0
    input  logic                           record_hold_i,      // keep records back
    input  longint unsigned                cycle_i
);

  import mtn_pkg::*;
  import egr_tb_pkg::*;

  typedef struct {
    lane_word_t word;
    longint unsigned visible;
  } entry_t;

  entry_t fifo[2][$];
  tx_record_t records[$];

  logic active;
  int unsigned reset_left;
  logic flush_pulse;

  // transmitter
  logic sending;
  int unsigned lane;
  int unsigned id;
  int unsigned head;
  int unsigned words;
  int unsigned next_word;
  real position;
  real frame_end;
  real idle_until;
  longint unsigned sfd_cycle;

  int unsigned frames_sent = 0;
  int unsigned underruns = 0;
  int minimum_level[2];
  int unsigned level_samples[2];

  assign tx_active_o = active;
  assign tx_flush_o  = flush_pulse;

  function automatic int visible_words(int l);
    int count = 0;
    for (int i = 0; i < fifo[l].size(); i++) begin
      if (fifo[l][i].visible <= cycle_i) count++;
    end
    return count;
  endfunction

  function automatic void check_word(lane_word_t word, int unsigned index);
    logic [127:0] expected;
    int unsigned length;
    length   = copies[id].copy.edit.length;
    expected = copies[id].words[index];
    if (word.sof != (index == 0))
      fail($sformatf("port %0d copy %0d word %0d: sof %0b", PORT, id, index, word.sof));
    if (word.eof != (index == words - 1))
      fail($sformatf("port %0d copy %0d word %0d: eof %0b", PORT, id, index, word.eof));
    if (word.eof && (word.last_bytes != 4'((length - 1) % 16)))
      fail($sformatf(
           "port %0d copy %0d: last_bytes %0d for length %0d", PORT, id, word.last_bytes, length));
    for (int b = 0; b < 16; b++) begin
      if (index * 16 + b < length) begin
        if (word.data[8*b+:8] != expected[8*b+:8]) begin
          fail($sformatf(
               "port %0d copy %0d word %0d byte %0d: %h expected %h",
               PORT,
               id,
               index,
               b,
               word.data[8*b+:8],
               expected[8*b+:8]
               ));
          break;
        end
      end
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      txrec_valid_o <= 1'b0;
      txrec_o <= '0;
      txl_ready_o <= '0;
      active <= 1'b1;
      reset_left <= 0;
      flush_pulse <= 1'b0;
      txl_space_o <= {6'(TX_DEPTH), 6'(TX_DEPTH)};
      sending <= 1'b0;
      position   = 0.0;
      idle_until = 0.0;
      fifo[0].delete();
      fifo[1].delete();
      records.delete();
      minimum_level[0] = TX_DEPTH;
      minimum_level[1] = TX_DEPTH;
      level_samples[0] = 0;
      level_samples[1] = 0;
    end else begin
      flush_pulse <= 1'b0;
      position = position + BYTES_PER_CYCLE;

      // pushes
      for (int l = 0; l < 2; l++) begin
        if (txl_valid_i[l] && txl_ready_o[l]) begin
          entry_t entry;
          entry.word = txl_word_i[l];
          entry.visible = cycle_i + VISIBLE_DELAY;
          fifo[l].push_back(entry);
        end
        txl_space_o[l] <= active ? 6'(TX_DEPTH - fifo[l].size()) : '0;
      end
      if (txrec_valid_o && txrec_ready_i) begin
        void'(records.pop_front());
      end

      // tx reset
      if (reset_request_i && active) begin
        active <= 1'b0;
        reset_left <= reset_cycles_i;
        fifo[0].delete();
        fifo[1].delete();
        records.delete();
        sending <= 1'b0;
      end else if (!active) begin
        fifo[0].delete();
        fifo[1].delete();
        if (reset_left <= 1) begin
          flush_pulse <= 1'b1;
          active <= 1'b1;
          idle_until = position;
        end else begin
          reset_left <= reset_left - 1;
        end
      end else if (!sending) begin
        // start of frame, express first
        if (position >= idle_until) begin
          int l;
          l = (visible_words(0) != 0) ? 0 : ((visible_words(1) != 0) ? 1 : -1);
          if (l >= 0) begin
            lane_word_t word;
            tx_edit_t edit;
            entry_t entry;
            entry = fifo[l].pop_front();
            word = entry.word;
            edit = tx_edit_t'(word.side[$bits(tx_edit_t)-1:0]);
            id = int'(edit.rtag_seq);
            if (!copies.exists(id)) begin
              fail($sformatf("port %0d: unknown copy %0d", PORT, id));
            end else begin
              head  = copies[id].copy.head;
              words = copies[id].words.size();
              if (copies[id].port != PORT) fail($sformatf("copy %0d on port %0d", id, PORT));
              if (copies[id].preempt != l[0])
                fail($sformatf("copy %0d on lane %0d of port %0d", id, l, PORT));
              if (word.side[$bits(tx_edit_t)-1:0] != copies[id].copy.edit)
                fail($sformatf("copy %0d: edit differs", id));
              if (word.side[63:$bits(tx_edit_t)] != '0)
                fail($sformatf("copy %0d: side bits above the edit", id));
              check_word(word, 0);
              lane <= l;
              sending <= 1'b1;
              next_word <= 1;
              sfd_cycle <= cycle_i;
              position  = 0.0;
              frame_end = 8.0 + real'(wire_bytes(copies[id].copy) - 8 - 12);
            end
          end
        end
      end else begin
        // words of the frame: word k is taken when word k-1 starts on the wire
        if ((next_word < words) && (position >= 8.0 + 16.0 * real'(next_word - 1))) begin
          if (visible_words(lane) == 0) begin
            underruns++;
            fail($sformatf(
                 "port %0d lane %0d copy %0d: tx FIFO ran dry at word %0d of %0d",
                 PORT,
                 lane,
                 id,
                 next_word,
                 words
                 ));
            sending <= 1'b0;
          end else begin
            entry_t entry;
            entry = fifo[lane].pop_front();
            check_word(entry.word, next_word);
            next_word <= next_word + 1;
          end
        end
        // lowest level in the body of a frame, while more than a cell is left to read
        if (sending && minimum_level[lane] > visible_words(
                lane
            ) && next_word >= 8 && next_word + 16 < words) begin
          minimum_level[lane] = visible_words(lane);
        end
        if ((next_word >= words) && (position >= frame_end)) begin
          tx_record_t record;
          record.preempt = lane[0];
          record.sent = ($urandom_range(0, 99) >= discard_percent_i);
          record.egress_ts = '{epoch: '0, sec: 16'(PORT), ns: 30'(sfd_cycle)};
          records.push_back(record);
          copies[id].sent = record.sent;
          copies[id].egress_ts = record.egress_ts;
          frames_sent++;
          sending <= 1'b0;
          idle_until = position + 12.0;
        end
      end
      txrec_valid_o <= (records.size() != 0) && !record_hold_i;
      txrec_o <= (records.size() != 0) ? records[0] : '0;
      for (int l = 0; l < 2; l++) begin
        txl_ready_o[l] <= active && (fifo[l].size() < TX_DEPTH - 1);
      end
    end
  end

endmodule
