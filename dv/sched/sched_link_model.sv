// Tx side of one line port for the scheduler testbench: lane FIFOs, a MAC
// with preemption, hold and the latest start check, and the wire checks.

module sched_link_model #(
    parameter int unsigned PORT = 0,
    parameter real BYTES_PER_CYCLE = 0.34722,  // 1 Gb/s at 360 MHz
    parameter int unsigned VISIBLE_DELAY = 6  // core cycles until the MAC sees a word
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                [1:0]      txl_valid_i,
    input  mtn_pkg::lane_word_t [1:0]      txl_word_i,
    output logic                [1:0]      txl_ready_o,
    output logic                [1:0][5:0] txl_space_o,
    output logic                           txrec_valid_o,
    output mtn_pkg::tx_record_t            txrec_o,
    input  logic                           txrec_ready_i,
    input  logic                           preempt_active_i,
    input  logic                           hold_i,
    input  int unsigned                    force_late_percent_i,
    input  mtn_pkg::gate_gen_t             gate_generation_i
);

  import mtn_pkg::*;
  import sched_model_pkg::*;
  import sched_tb_pkg::*;

  localparam int unsigned LAST_FRAGMENT = 64;  // shortest last fragment with its FCS
  localparam int unsigned HOLD_DELAY = 6;  // core cycles of the hold synchronizer
  localparam int unsigned GENERATION_DELAY = 36;  // crossing of the gate generation, 100 ns
  localparam longint REQUEST_BLIND_CYCLES = 1300;  // preemptable path bound and the read
  localparam longint REMAIN_BOUND_NS = 9;  // remain counts the request from cycle 3 after t0
  localparam int unsigned PREAMBLE = 8;
  localparam int unsigned IFG = 12;

  typedef struct {
    lane_word_t word;
    longint     visible;
  } entry_t;

  typedef enum {
    WIRE_IDLE,
    WIRE_EXPRESS,
    WIRE_FRAGMENT,
    WIRE_GAP
  } wire_e;

  entry_t fifo[2][$];
  logic [HOLD_DELAY-1:0] hold_sync;
  gate_gen_t generation_sync[GENERATION_DELAY];
  gate_gen_t generation;  // the port's gate generation as MAC tx holds it
  longint generation_ns = -NEVER;  // the DUT's generation last changed
  logic hold;
  tx_record_t records[$];

  // lane words as they are pushed
  int unsigned push_id[2];
  int unsigned push_index[2];

  // per lane: copy being sent or discarded
  int unsigned current[2];
  bit busy[2];  // a copy of the lane is started and not finished
  bit discarding[2];  // dropping the words of a late copy
  int unsigned words_taken[2];
  int unsigned words_total[2];
  real frame_bytes[2];  // bytes of the frame from SFD to the end of the FCS
  real bytes_sent[2];
  ts_t sfd_stamp[2];

  wire_e line_state;
  real gap_left;
  real fragment_sent;
  int unsigned fragments;

  longint forced_at[NUM_CLASSES];  // time of the last forced late return
  longint forced_latest[NUM_CLASSES];  // its latest start
  longint chain_start[NUM_CLASSES];  // first return of the chain
  longint class_return_ns[NUM_CLASSES];  // last record of the class

  // The MAC finds a copy late for its generation only when the generation
  // is behind the tx domain's, modulo 2^15 (MAC specification, latest start).
  function automatic bit generation_behind(gate_gen_t copy_gen, gate_gen_t tx_gen);
    gate_gen_t behind;
    behind = tx_gen - copy_gen;
    return (behind != '0) && !behind[GATE_GEN_W-1];
  endfunction

  // MAC tx compares the seconds of a latest start modulo 4, a difference of
  // 1 or 2 meaning after
  function automatic bit after_latest(latest_start_t latest, longint t);
    logic [1:0] seconds;
    seconds = 2'(t / NS_PER_S) - latest.sec;
    if (seconds == 2'd0) return longint'(t % NS_PER_S) > longint'(latest.ns);
    return seconds != 2'd3;
  endfunction

  function automatic bit visible_head(int l);
    return fifo[l].size() != 0 && fifo[l][0].visible <= cycle;
  endfunction

  // Take the words that the bytes sent so far need.
  function automatic void take_words(int l);
    int unsigned needed;
    needed = (int'(bytes_sent[l]) / 16) + 1;
    if (needed > words_total[l]) needed = words_total[l];
    while (words_taken[l] < needed) begin
      if (!visible_head(l)) begin
        fail($sformatf(
             "port %0d lane %0d copy %0d: tx FIFO ran dry at word %0d",
             PORT,
             l,
             current[l],
             words_taken[l]
             ));
        words_taken[l] = needed;
        break;
      end
      void'(fifo[l].pop_front());
      words_taken[l]++;
    end
  endfunction

  // Checks and bookkeeping when the MAC picks a copy for the wire. Returns 1
  // when the copy is sent, 0 when it is late.
  function automatic bit start_copy(int l);
    lane_word_t word;
    tx_edit_t edit;
    int unsigned id;
    longint sfd_ns;
    bit late;
    bit forced;
    bit chained;
    word = fifo[l][0].word;
    edit = tx_edit_t'(word.side[$bits(tx_edit_t)-1:0]);
    id = copy_id_of(edit);
    current[l] = id;
    words_taken[l] = 0;
    if (!word.sof) fail($sformatf("port %0d lane %0d: frame does not start with sof", PORT, l));
    if (!copies.exists(id)) begin
      fail($sformatf("port %0d lane %0d: unknown copy %0d", PORT, l, id));
      discarding[l] = 1'b1;
      return 1'b0;
    end
    words_total[l] = (copies[id].length + 15) / 16;
    // The MAC compares the latest start with its time at the pick, 8 byte
    // times before the first data byte.
    sfd_ns = master_ns + longint'(real'(PREAMBLE) * byte_ns[PORT]);
    late = generation_behind(copies[id].latest.gen, generation) || (copies[id].latest.valid &&
        ((copies[id].latest.epoch != epoch) || after_latest(copies[id].latest, master_ns)));
    // A forced late copy stands for a MAC that found its time past the
    // latest start. Later copies of the class selected before the scheduler
    // took the return (their words may reach the lane up to a path bound
    // after it) carry that latest start or an earlier one, so they are late
    // as well.
    chained = copies[id].lane_ns <= forced_at[copies[id].tclass] + 1000 &&
        copies[id].latest_ns <= forced_latest[copies[id].tclass] &&
        copies[id].returned_ns < chain_start[copies[id].tclass];
    forced = !late && copies[id].latest.valid &&
        (chained || ($urandom_range(0, 99) < force_late_percent_i));
    if (!late && copies[id].force_late != 0) begin
      copies[id].force_late--;
      forced = 1'b1;
    end else if (forced && !chained) begin
      forced_latest[copies[id].tclass] = copies[id].latest_ns;
      chain_start[copies[id].tclass]   = master_ns;
    end
    if (forced) forced_at[copies[id].tclass] = master_ns;
    if (PORT == trace_port)
      $display(
          "port %0d lane %0d: pick copy %0d class %0d (%0d bytes) at %0d, on the lane at %0d, latest %0d, hold %0b",
          PORT,
          l,
          id,
          copies[id].tclass,
          copies[id].wire_length,
          master_ns,
          copies[id].lane_ns,
          copies[id].latest_ns,
          hold
      );
    if (id == trace_id)
      $display(
          "copy %0d: at the MAC at %0d, latest %0d (valid %0b) late %0b forced %0b",
          id,
          sfd_ns,
          copies[id].latest_ns,
          copies[id].latest.valid,
          late,
          forced
      );
    if (late || forced) begin
      tx_record_t record;
      record = '{preempt: 1'(l), sent: 1'b0, late: 1'b1, egress_ts: '0, frag_end: '0};
      records.push_back(record);
      copies[id].state = COPY_QUEUED;
      copies[id].returned_ns = master_ns;
      class_return_ns[copies[id].tclass] = master_ns;
      in_flight[PORT][copies[id].tclass]--;
      copies[id].late_returns++;
      late_returns_of[PORT]++;
      if (forced) begin
        copies[id].forced_late++;
        forced_late_count++;
      end else begin
        late_count++;
        if (!step_window && cycle > change_write_cycle[PORT] + 3 * REQUEST_BLIND_CYCLES)
          loop_returns[id] = loop_returns.exists(id) ? loop_returns[id] + 1 : 1;
        // a copy behind another of its queue may take that one's latest start
        if (l == 0 && !step_window && copies[id].latest.epoch == epoch && !copies[id].behind) begin
          express_late++;
          $display(
              "port %0d: express copy %0d class %0d (%0d bytes) late: on the lane at %0d, picked at %0d, latest start %0d",
              PORT, id, copies[id].tclass, copies[id].wire_length, copies[id].lane_ns, master_ns,
              copies[id].latest_ns);
        end
      end
      discarding[l] = 1'b1;
      return 1'b0;
    end

    // a closed class never starts a frame
    check_order(id);
    leave_order(id);
    if (!gates[PORT].gates[copies[id].tclass] && !step_window)
      fail($sformatf(
           "port %0d: copy %0d of class %0d starts at %0d with its gate closed (closed at %0d)",
           PORT,
           id,
           copies[id].tclass,
           sfd_ns,
           gates[PORT].last_close[copies[id].tclass]
           ));
    copies[id].state = COPY_WIRE;
    copies[id].start_ns = master_ns;
    copies[id].fragments = 1;
    sfd_stamp[l] = '{epoch: epoch, sec: 16'(sfd_ns / NS_PER_S), ns: 30'(sfd_ns % NS_PER_S)};
    busy[l] = 1'b1;
    bytes_sent[l] = 0.0;
    frame_bytes[l] = real'(((copies[id].wire_length < 60) ? 60 : copies[id].wire_length) + 4);
    return 1'b1;
  endfunction

  // Part of the copy that must end before its gate closes: all of it, or
  // the first fragment of a preemptable copy with preemption active.
  function automatic void check_end(int l, real ns_needed);
    int unsigned id;
    int unsigned tclass;
    longint close;
    longint end_ns;
    real margin;
    id = current[l];
    tclass = copies[id].tclass;
    end_ns = copies[id].start_ns + longint'(ns_needed);
    close = gates[PORT].last_close[tclass];
    end_checks++;
    if (step_window || last_step_ns > copies[id].start_ns - 100) return;
    // A copy selected before a change was accepted and started before the
    // new gate generation reached MAC tx (1,200 ns after the request at the
    // latest) may run into the close that the new list brings.
    if (copies[id].start_ns < change_write_ns[PORT] + 1_200 + 100 &&
        close > change_write_ns[PORT])
      return;
    if (close <= copies[id].start_ns) begin
      // still open: margin to the next close
      longint next;
      next = gates[PORT].next_close(tclass, master_ns, 64'd1_000_000);
      if (next != NEVER) begin
        margin = real'(next - end_ns);
        if (margin < worst_end_margin) worst_end_margin = margin;
      end
    end else begin
      margin = real'(close - end_ns);
      if (margin < worst_end_margin) worst_end_margin = margin;
      if (margin < -(CORE_PERIOD_NS + byte_ns[PORT]))
        fail($sformatf(
             "port %0d: copy %0d class %0d (%0d bytes, lane %0d) on the wire from %0d to %0d, its gate closed at %0d",
             PORT,
             id,
             tclass,
             copies[id].wire_length,
             l,
             copies[id].start_ns,
             end_ns,
             close
             ));
    end
  endfunction

  function automatic void finish_copy(int l);
    int unsigned id;
    tx_record_t  record;
    id = current[l];
    record = '{preempt: 1'(l), sent: 1'b1, late: 1'b0, egress_ts: sfd_stamp[l], frag_end: '0};
    // a copy sent in fragments gives the stamp of its last FCS byte
    if (l == 1 && copies[id].fragments > 1) begin
      longint last_byte_ns;
      last_byte_ns = master_ns - longint'(byte_ns[PORT] + 0.5);
      record.frag_end = '{
          valid: 1'b1,
          epoch: epoch,
          sec: 2'(last_byte_ns / NS_PER_S),
          ns: NS_W'(last_byte_ns % NS_PER_S)
      };
    end
    records.push_back(record);
    if (l == 1 && preempt_active_i) begin
      if (fragments == 1 && copies[id].preempt_mode)
        check_end(l, first_fragment_ns(PORT, copies[id].wire_length));
    end else if (l == 0 || !copies[id].preempt_mode) begin
      check_end(l, frame_ns(PORT, copies[id].wire_length));
    end
    copies[id].state = COPY_SENT;
    in_flight[PORT][copies[id].tclass]--;
    class_return_ns[copies[id].tclass] = master_ns;
    copies[id].end_ns = master_ns;
    sent_count++;
    busy[l] = 1'b0;
  endfunction

  // Latest start of a copy selected with remain all ones, after its selection
  function automatic longint saturated_latest(int unsigned id, int l);
    longint slack;
    slack = longint'((1 << GATE_REMAIN_W) - 1) + ((byte_ns[PORT] > 1.0) ? 96 : 9) -
        bytes_ns(PORT, need_bytes(PORT, copies[id].wire_length, l == 1, preempt_active_i)) - 8;
    return (slack < 0) ? 0 : slack;
  endfunction

  // Lane words: copy ids and latest start values
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int l = 0; l < 2; l++) begin
        if (txl_valid_i[l] && txl_ready_o[l]) begin
          lane_word_t word;
          word = txl_word_i[l];
          if (word.sof) begin
            tx_edit_t edit;
            edit = tx_edit_t'(word.side[$bits(tx_edit_t)-1:0]);
            push_id[l] = copy_id_of(edit);
            push_index[l] = 0;
            if (push_id[l] == trace_id)
              $display(
                  "copy %0d: first word on lane %0d of port %0d at %0d, gates %b pending %0b change %0d last close %0d next close %0d",
                  push_id[l],
                  l,
                  PORT,
                  master_ns,
                  gates[PORT].gates,
                  gates[PORT].pending,
                  gates[PORT].change_time,
                  gates[PORT].last_close[copies[push_id[l]].tclass],
                  gates[PORT].next_close(
                      copies[push_id[l]].tclass, master_ns, 64'd20_000_000
                  )
              );
            if (copies.exists(push_id[l])) begin
              copies[push_id[l]].state = COPY_LANE;
              copies[push_id[l]].selected = 1'b0;
              copies[push_id[l]].lane_ns = master_ns;
              copies[push_id[l]].preempt_mode = preempt_active_i;
              copies[push_id[l]].behind =
                  (in_flight[PORT][copies[push_id[l]].tclass] != 0) ||
                  (master_ns < class_return_ns[copies[push_id[l]].tclass] + 1000);
              in_flight[PORT][copies[push_id[l]].tclass]++;
              if (copies[push_id[l]].preempt != l[0] || copies[push_id[l]].port != PORT)
                fail($sformatf(
                     "copy %0d of port %0d class %0d on lane %0d of port %0d",
                     push_id[l],
                     copies[push_id[l]].port,
                     copies[push_id[l]].tclass,
                     l,
                     PORT
                     ));
            end
          end else begin
            push_index[l]++;
          end
          if (push_index[l] == 1 && copies.exists(push_id[l])) begin
            latest_start_t latest;
            int unsigned   id;
            id = push_id[l];
            latest = latest_start_t'(word.side[$bits(latest_start_t)-1:0]);
            if ((word.side >> $bits(latest_start_t)) != '0)
              fail($sformatf("copy %0d: side bits above the latest start", id));
            copies[id].latest = latest;
            copies[id].latest_ns = latest.valid ? latest_to_ns(latest) : NEVER;
            // every copy on a port with gates carries a latest start, at
            // most the saturated bound after its selection
            if (gates[PORT].enabled && !latest.valid)
              fail($sformatf("port %0d copy %0d class %0d: no latest start", PORT, id,
                             copies[id].tclass));
            if (latest.valid && latest.epoch == epoch && !step_window &&
                !(l == 1 && preempt_toggled[PORT]) &&
                copies[id].latest_ns > master_ns + saturated_latest(id, l))
              fail($sformatf(
                   "port %0d copy %0d class %0d: latest start %0d more than the saturated bound after %0d",
                   PORT, id, copies[id].tclass, copies[id].latest_ns, master_ns));
            // A copy selected while a change is pending takes the list in force
            // at its start. Copies selected before a step and read after it,
            // behind a hold, carry the old epoch and are late at the MAC, and
            // copies selected before a request know only the old list. Such a
            // copy can wait behind others of its lane for any time, so the
            // check also needs a selection after the request: after a read
            // that came later, or with the generation the request brought.
            if (latest.valid && !step_window && latest.epoch == epoch &&
                cycle > change_write_cycle[PORT] + REQUEST_BLIND_CYCLES &&
                (copies[id].selected_after_ns > change_taken_ns[PORT] + REMAIN_BOUND_NS ||
                 (latest.gen == gate_generation_i && generation_ns > change_taken_ns[PORT])) &&
                !(l == 1 && preempt_toggled[PORT])) begin
              longint close;
              real need;
              latest_checks++;
              close = close_for(PORT, copies[id].tclass);
              need = (l == 1 && preempt_active_i) ? first_fragment_ns(
                  PORT, copies[id].wire_length) : frame_ns(PORT, copies[id].wire_length);
              // in whole ns, as a real loses them at 1.7e18 ns
              if (close != NEVER && copies[id].latest_ns + longint'(need) >
                                    close + longint'(CORE_PERIOD_NS + byte_ns[PORT] + 0.5))
                fail($sformatf(
                     "port %0d copy %0d class %0d (%0d bytes): latest start %0d ends at %0d, after the close at %0d",
                     PORT,
                     id,
                     copies[id].tclass,
                     copies[id].wire_length,
                     copies[id].latest_ns,
                     copies[id].latest_ns + longint'(need),
                     close
                     ));
            end
          end else if (push_index[l] > 1 && word.side != '0) begin
            fail($sformatf("copy %0d word %0d: side %h", push_id[l], push_index[l], word.side));
          end
        end
      end
    end
  end

  // MAC
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      txrec_valid_o <= 1'b0;
      txrec_o <= '0;
      txl_ready_o <= '0;
      txl_space_o <= {6'(TX_DEPTH), 6'(TX_DEPTH)};
      fifo[0].delete();
      fifo[1].delete();
      records.delete();
      busy = '{1'b0, 1'b0};
      discarding = '{1'b0, 1'b0};
      line_state = WIRE_IDLE;
      gap_left = 0.0;
      hold_sync = '0;
      hold = 1'b0;
      foreach (generation_sync[k]) generation_sync[k] = '0;
      generation = '0;
      generation_ns = -NEVER;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        forced_at[c] = -NEVER;
        forced_latest[c] = -NEVER;
        chain_start[c] = -NEVER;
        class_return_ns[c] = -NEVER;
      end
    end else begin
      hold_sync = {hold_sync[HOLD_DELAY-2:0], hold_i};
      generation = generation_sync[GENERATION_DELAY-1];
      for (int k = GENERATION_DELAY - 1; k > 0; k--) generation_sync[k] = generation_sync[k-1];
      if (gate_generation_i != generation_sync[0]) generation_ns = master_ns;
      generation_sync[0] = gate_generation_i;
      hold = hold_sync[HOLD_DELAY-1] && preempt_active_i;
      // pushes
      for (int l = 0; l < 2; l++) begin
        if (txl_valid_i[l] && txl_ready_o[l]) begin
          entry_t entry;
          entry.word = txl_word_i[l];
          entry.visible = cycle + VISIBLE_DELAY;
          fifo[l].push_back(entry);
        end
      end
      if (txrec_valid_o && txrec_ready_i) void'(records.pop_front());

      // words of late copies
      for (int l = 0; l < 2; l++) begin
        while (discarding[l] && visible_head(
            l
        )) begin
          entry_t entry;
          entry = fifo[l].pop_front();
          if (entry.word.eof) discarding[l] = 1'b0;
        end
      end

      // wire
      case (line_state)
        WIRE_IDLE: begin
          if (master_ns < pause_until[PORT]) begin
            // a received pause holds back every start
          end else if (!busy[0] && !discarding[0] && visible_head(0)) begin
            if (start_copy(0)) begin
              line_state = WIRE_EXPRESS;
              bytes_sent[0] = -real'(PREAMBLE);
            end
          end else if (busy[1] && !hold) begin
            // next fragment of a preempted copy
            line_state = WIRE_FRAGMENT;
            fragment_sent = -real'(PREAMBLE);
            fragments++;
            copies[current[1]].fragments = fragments;
          end else if (!busy[1] && !discarding[1] && visible_head(1) && !hold) begin
            if (start_copy(1)) begin
              line_state = WIRE_FRAGMENT;
              fragment_sent = -real'(PREAMBLE);
              bytes_sent[1] = 0.0;
              fragments = 1;
            end
          end
        end

        WIRE_EXPRESS: begin
          bytes_sent[0] += BYTES_PER_CYCLE;
          if (bytes_sent[0] >= 0.0) take_words(0);
          if (bytes_sent[0] >= frame_bytes[0]) begin
            finish_copy(0);
            line_state = WIRE_GAP;
            gap_left   = real'(IFG);
          end
        end

        WIRE_FRAGMENT: begin
          fragment_sent += BYTES_PER_CYCLE;
          if (fragment_sent > 0.0) begin
            bytes_sent[1] += BYTES_PER_CYCLE;
            take_words(1);
          end
          if (bytes_sent[1] >= frame_bytes[1]) begin
            finish_copy(1);
            line_state = WIRE_GAP;
            gap_left   = real'(IFG);
          end else if (preempt_active_i && (visible_head(
                  0
              ) || hold) && fragment_sent >= real'(min_fragment(PORT) - 4) &&
                  frame_bytes[1] - bytes_sent[1] >= real'(LAST_FRAGMENT)) begin
            // preempted: the fragment ends with its mCRC
            if (fragments == 1 && copies[current[1]].preempt_mode)
              check_end(1, first_fragment_ns(PORT, copies[current[1]].wire_length));
            line_state = WIRE_GAP;
            gap_left   = real'(4 + IFG);
          end
        end

        default: begin
          gap_left -= BYTES_PER_CYCLE;
          if (gap_left <= 0.0) line_state = WIRE_IDLE;
        end
      endcase

      txrec_valid_o <= (records.size() != 0);
      txrec_o <= (records.size() != 0) ? records[0] : '0;
      for (int l = 0; l < 2; l++) begin
        txl_ready_o[l] <= (fifo[l].size() < TX_DEPTH - 1);
        txl_space_o[l] <= 6'(TX_DEPTH - fifo[l].size());
      end
    end
  end

endmodule
