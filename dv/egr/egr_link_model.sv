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
    output logic                [1:0][3:0] tx_written_o,
    output logic                [1:0][7:0] tx_sent_o,  // sent bits of the last records, bit 0 newest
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

  logic discarding;  // dropping the words of a late copy
  int unsigned record_ids[$];
  int unsigned frames_late = 0;
  int unsigned gate_checks = 0;
  int unsigned overruns_min = 0;  // copies that end clearly after their close
  int unsigned overruns_max = 0;  // and those that may
  longint unsigned start_sfd_ns;
  int unsigned last_started[8];  // per class, copy ids rise in queue order
  int unsigned frames_sent = 0;
  int unsigned records_lost = 0;
  int unsigned late_starts = 0;  // frames that waited for their first word past the gap
  real late_bytes = 0.0;
  logic count_late = 1'b0;  // set by the bench while the port has a backlog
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

  // Latest start check at the start of the preamble, then the gate check of
  // a copy that starts: it must begin with its class open and end before the
  // close, or for a preemptable copy with preemption active, its first
  // fragment must.
  function automatic bit is_late(int l, lane_word_t second);
    latest_start_t latest;
    longint unsigned start_ns;
    longint unsigned sfd_ns;
    longint unsigned close;
    real end_ns;
    int unsigned bytes;
    latest = latest_start_t'(second.side[$bits(latest_start_t)-1:0]);
    if ((second.side >> $bits(latest_start_t)) != '0)
      fail($sformatf("port %0d copy %0d: side bits above the latest start", PORT, id));
    start_ns = ns_at(cycle_i);
    sfd_ns = start_ns + longint'(8.0 * byte_ns(PORT));
    start_sfd_ns = sfd_ns;
    if (latest.valid && (start_ns > absolute_ns(latest, start_ns))) return 1'b1;
    if (id <= last_started[copies[id].tclass])
      fail($sformatf(
           "port %0d class %0d: copy %0d starts after copy %0d",
           PORT,
           copies[id].tclass,
           id,
           last_started[copies[id].tclass]
           ));
    last_started[copies[id].tclass] = id;
    close = close_at(PORT, copies[id].tclass, start_ns);
    bytes = wire_bytes(copies[id].copy) - 12;
    if (l == 1 && preempt_on[PORT] &&
        (copies[id].copy.wire_length >= 64 * (add_frag_size + 1) + 60))
      bytes = 64 * (add_frag_size + 1) + 8;
    end_ns = real'(start_ns) + real'(bytes) * byte_ns(PORT);
    gate_checks++;
    if (close == 0)
      fail($sformatf(
           "port %0d copy %0d class %0d starts at %0d ns with its gate closed",
           PORT,
           id,
           copies[id].tclass,
           start_ns
           ));
    else if (end_ns > real'(close))
      fail($sformatf(
           "port %0d copy %0d class %0d ends at %0.1f ns after its close at %0d ns",
           PORT,
           id,
           copies[id].tclass,
           end_ns,
           close
           ));
    if (close != 0 && !gate_always[PORT][copies[id].tclass]) begin
      real full_end;
      full_end = real'(sfd_ns) + real'(wire_bytes(copies[id].copy) - 20) * byte_ns(PORT);
      if (full_end > real'(close) + 4.0) overruns_min++;
      if (full_end > real'(close) - 4.0) overruns_max++;
    end
    return 1'b0;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      txrec_valid_o <= 1'b0;
      txrec_o <= '0;
      tx_written_o <= '0;
      tx_sent_o <= '0;
      txl_ready_o <= '0;
      active <= 1'b1;
      reset_left <= 0;
      flush_pulse <= 1'b0;
      txl_space_o <= {6'(TX_DEPTH), 6'(TX_DEPTH)};
      sending <= 1'b0;
      discarding <= 1'b0;
      record_ids.delete();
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
      // the record counts restart once the flush has passed them on
      if (flush_pulse) tx_written_o <= '0;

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
        tx_record_t  taken;
        int unsigned taken_id;
        taken = records.pop_front();
        taken_id = record_ids.pop_front();
        if (taken.late) begin
          int unsigned queue;
          queue = int'(copies[taken_id].port) * 8 + int'(copies[taken_id].tclass);
          // A returned copy that is late again keeps its place at the front.
          if (returned[queue].size() == 0 || returned[queue][0] != taken_id)
            returned[queue].push_back(taken_id);
          late_ids.push_back(taken_id);
          late_records++;
        end
      end

      // tx reset
      if (reset_request_i && active) begin
        active <= 1'b0;
        reset_left <= reset_cycles_i;
        fifo[0].delete();
        fifo[1].delete();
        // Records the core has not taken are lost with the reset.
        foreach (record_ids[i]) begin
          copies[record_ids[i]].record_lost = 1'b1;
          records_lost++;
        end
        records.delete();
        record_ids.delete();
        sending <= 1'b0;
        discarding <= 1'b0;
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
      end else if (discarding) begin
        // a late copy: its words are read and dropped, and its record says so
        if (next_word < words) begin
          if (visible_words(lane) != 0) begin
            entry_t entry;
            entry = fifo[lane].pop_front();
            check_word(entry.word, next_word);
            next_word <= next_word + 1;
          end
        end else begin
          tx_record_t record;
          record = '0;
          record.preempt = lane[0];
          record.late = 1'b1;
          records.push_back(record);
          record_ids.push_back(id);
          tx_written_o[lane] <= tx_written_o[lane] + 1'b1;
          tx_sent_o[lane] <= {tx_sent_o[lane][6:0], 1'b0};
          frames_late++;
          discarding <= 1'b0;
        end
      end else if (!sending) begin
        // start of frame, express first
        if (position >= idle_until && cycle_i >= pause_until[PORT]) begin
          int l;
          l = (visible_words(0) >= 2) ? 0 : ((visible_words(1) >= 2) ? 1 : -1);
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
              next_word <= 1;
              if (is_late(l, fifo[l][0].word)) begin
                discarding <= 1'b1;
              end else begin
                sending   <= 1'b1;
                sfd_cycle <= cycle_i;
                // The wire is continuous: a start that the cycle grid put
                // behind the end of the gap keeps its excess.
                if (position - idle_until < BYTES_PER_CYCLE) begin
                  position = position - idle_until;
                end else begin
                  if (count_late) begin
                    late_starts++;
                    late_bytes += position - idle_until;
                  end
                  position = 0.0;
                end
                frame_end = 8.0 + real'(wire_bytes(copies[id].copy) - 8 - 12);
              end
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
          record = '0;
          record.preempt = lane[0];
          record.sent = ($urandom_range(0, 99) >= discard_percent_i);
          record.egress_ts = real_egress_ts ?
          '{
              epoch: '0,
              sec: 16'(start_sfd_ns / 1_000_000_000),
              ns: 30'(start_sfd_ns % 1_000_000_000)
          }
          :
          '{epoch: '0, sec: 16'(PORT), ns: 30'(sfd_cycle)};
          records.push_back(record);
          record_ids.push_back(id);
          tx_written_o[lane] <= tx_written_o[lane] + 1'b1;
          tx_sent_o[lane] <= {tx_sent_o[lane][6:0], record.sent};
          copies[id].sent = record.sent;
          copies[id].egress_ts = record.egress_ts;
          frames_sent++;
          sending <= 1'b0;
          idle_until = frame_end + 12.0;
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
