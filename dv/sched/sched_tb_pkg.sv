// Shared state of the scheduler testbench: time, gate models, copies and checks.

package sched_tb_pkg;

  import mtn_pkg::*;
  import sched_model_pkg::*;

  localparam int unsigned MAX_LINE = 10;
  localparam int unsigned TX_DEPTH = 32;
  localparam real CORE_PERIOD_NS = 1000.0 / 360.0;

  int unsigned errors = 0;
  int unsigned trace_id = 0;  // copy whose path is printed
  int trace_port = -1;  // port whose picks are printed

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // TIME
  longint master_ns = 0;  // master time of this cycle
  logic [EPOCH_W-1:0] epoch = '0;
  longint cycle = 0;
  bit step_window = 1'b0;  // a step is pending or was applied lately
  longint last_step_ns = -NEVER;  // master time just after the last step
  longint time_boost_ns = 0;  // added to the master time in every cycle, with no step

  // GATES
  gate_model gates[MAX_LINE];
  longint last_request_cycle[MAX_LINE];  // cycle of the last list change request
  longint change_write_cycle[MAX_LINE] = '{default: -100_000};  // CONFIG_CHANGE written
  longint change_write_ns[MAX_LINE] = '{default: -NEVER};
  longint change_taken_ns[MAX_LINE] = '{default: -NEVER};  // t0, the write's ready
  longint change_taken_cycle[MAX_LINE] = '{default: -100_000};
  int unsigned late_returns_of[MAX_LINE];
  int unsigned in_flight[MAX_LINE][NUM_CLASSES];  // copies on a lane or the wire
  bit preempt_toggled[MAX_LINE];
  int unsigned too_long_of[MAX_LINE];
  longint hold_advance[MAX_LINE];
  longint hold_quiet_until[MAX_LINE];  // no hold samples until this cycle
  int unsigned frag_k[MAX_LINE];  // addFragSize of ADMIT and of the link model
  longint pause_until[MAX_LINE];  // the MAC starts nothing before this time, as under a pause

  // Speed of each port: wire byte time in ns
  real byte_ns[MAX_LINE];

  // COPIES
  typedef enum {
    COPY_QUEUED,
    COPY_LANE,    // first word seen on the lane
    COPY_WIRE,    // on the wire
    COPY_SENT,
    COPY_DONE
  } copy_state_e;

  typedef struct {
    int unsigned   port;
    int unsigned   tclass;
    bit            preempt;       // on the preemptable lane
    int unsigned   length;        // stored length
    int unsigned   wire_length;
    copy_t         copy;
    copy_state_e   state;
    int unsigned   late_returns;
    int unsigned   forced_late;
    int unsigned   force_late;    // picks that the MAC is to return late whatever the time
    bit            selected;      // selected and not yet read, seen from a later copy's drop
    bit            preempt_mode;  // preemption was active when its first word came
    bit            behind;        // an earlier copy of its queue was in flight then
    longint        enqueued_ns;
    latest_start_t latest;
    longint        latest_ns;     // NEVER when not valid
    longint        lane_ns;       // first word seen on the lane
    longint        returned_ns;   // last late return
    longint        start_ns;      // picked for the wire
    longint        end_ns;
    int unsigned   fragments;     // fragments it was sent in
    longint        offered_cycle;
    longint        dropped_cycle;  // cycle of its too-long drop event
    longint        selected_after_ns;  // its last selection came later than this
  } copy_info_t;

  copy_info_t copies[int unsigned];
  int unsigned loop_returns[int unsigned];  // late returns away from steps and changes
  int unsigned next_copy_id = 1;

  // A copy is named by the R-tag sequence number and the VID of its edits,
  // which the egress side passes on unchanged under VLAN_KEEP.
  localparam int unsigned COPY_ID_LIMIT = 1 << (16 + $bits(vid_t));

  function automatic int unsigned copy_id_of(tx_edit_t edit);
    return {edit.vid, edit.rtag_seq};
  endfunction
  int unsigned order[MAX_LINE][NUM_CLASSES][$];  // enqueue order of copies not yet done
  int unsigned outstanding = 0;
  int unsigned head_copy[int unsigned];  // head cell to the copy that holds it
  longint lane_read_ns[2*MAX_LINE];  // last read request of each line lane

  // statistics of the run
  int unsigned sent_count = 0;
  int unsigned late_count = 0;
  int unsigned forced_late_count = 0;
  int unsigned too_long_count = 0;
  int unsigned express_late = 0;  // late express copies with nothing to delay them
  int unsigned gate_changes_seen = 0;
  int worst_gate_error = 0;  // core cycles
  real worst_end_margin = 1.0e18;  // ns from a frame end to its close, smallest seen
  int unsigned end_checks = 0;
  int unsigned latest_checks = 0;
  int unsigned remain_checks = 0;

  // Time from the pick of a copy (the start of its preamble) to the end of
  // its FCS, or with preemption active to the end of the first fragment that
  // the MAC may cut (60 data bytes and the mCRC, frames of 120 data bytes
  // and more).
  function automatic real frame_ns(int unsigned port, int unsigned wire_length);
    int unsigned length;
    length = (wire_length < 60) ? 60 : wire_length;
    return real'(8 + length + 4) * byte_ns[port];
  endfunction

  // Bytes of the smallest fragment that is not the last, with its mCRC
  function automatic int unsigned min_fragment(int unsigned port);
    return 64 * (1 + frag_k[port]);
  endfunction

  function automatic real first_fragment_ns(int unsigned port, int unsigned wire_length);
    if (wire_length + 4 < min_fragment(port) + 60) return frame_ns(port, wire_length);
    return real'(8 + min_fragment(port)) * byte_ns[port];
  endfunction

  // Admission figures of the egress document: wire time of b bytes, the
  // bytes a copy needs and the path bound (reset values of PATH)
  function automatic longint bytes_ns(int unsigned port, int unsigned bytes);
    if (byte_ns[port] > 1.0) return 8 * longint'(bytes);
    return (205 * longint'(bytes) + 255) / 256;
  endfunction

  function automatic longint path_ns(int unsigned port, bit preempt_lane);
    if (byte_ns[port] > 1.0) return preempt_lane ? 3359 : 815;
    return preempt_lane ? 3348 : 137;
  endfunction

  function automatic int unsigned need_bytes(int unsigned port, int unsigned wire_length,
                                             bit preempt_lane, bit preempt_active);
    if (preempt_lane && preempt_active && wire_length >= min_fragment(port) + 60)
      return min_fragment(port) + 20;
    return ((wire_length < 60) ? 60 : wire_length) + 24;
  endfunction

  function automatic longint admission_ns(int unsigned port, int unsigned wire_length,
                                          bit preempt_lane, bit preempt_active);
    return bytes_ns(port, need_bytes(port, wire_length, preempt_lane, preempt_active)) +
        path_ns(port, preempt_lane) + 8;
  endfunction

  // USABLE WINDOWS
  // Longest window of a class in a list that a copy can use: the open run,
  // or with preemption active on its lane the open run up to the next hold
  // less the hold advance and the time by which hold may rise early
  localparam longint HOLD_EARLY = 6;

  function automatic longint list_window(gate_config_t list, int unsigned port, int unsigned tclass,
                                         bit preempt_lane, bit preempt_active,
                                         longint advance = -1);
    if (preempt_lane && preempt_active)
      return longest_free(list, tclass, ((advance < 0) ? hold_advance[port] : advance) + HOLD_EARLY);
    return longest_open(list, tclass);
  endfunction

  // Slack of a copy in the best usable window of its class, the window less
  // what admission needs from an empty port. NEVER for a class that never
  // closes. The pending list counts only when asked.
  function automatic longint window_slack(int unsigned port, int unsigned tclass,
                                          int unsigned wire_length, bit preempt_lane,
                                          bit preempt_active, bit with_pending);
    longint best;
    longint need;
    longint window;
    gate_model model;
    model = gates[port];
    need = admission_ns(port, wire_length, preempt_lane, preempt_active);
    if (!model.enabled) return NEVER;
    if (!model.running) begin
      best = model.gates[tclass] ? NEVER : -need;
    end else begin
      window = list_window(model.oper, port, tclass, preempt_lane, preempt_active);
      best = (window == NEVER) ? NEVER : window - need;
    end
    if (with_pending && model.pending && best != NEVER) begin
      window = list_window(model.next, port, tclass, preempt_lane, preempt_active);
      if (window == NEVER) best = NEVER;
      else if (window - need > best) best = window - need;
    end
    return best;
  endfunction

  // Full time of a latest start, its seconds taken nearest to now
  function automatic longint latest_to_ns(latest_start_t latest);
    longint now_sec;
    longint best;
    now_sec = master_ns / NS_PER_S;
    best = NEVER;
    for (longint s = now_sec - 2; s <= now_sec + 3; s++) begin
      if (s >= 0 && 2'(s) == latest.sec) begin
        longint candidate;
        candidate = s * NS_PER_S + longint'(latest.ns);
        if (best == NEVER ||
            ((candidate > master_ns) ? candidate - master_ns : master_ns - candidate) <
            ((best > master_ns) ? best - master_ns : master_ns - best))
          best = candidate;
      end
    end
    return best;
  endfunction

  // Close of class c that bounds a copy selected up to now: the next close
  // while the class is open, else the close that ended its last window.
  function automatic longint close_for(int unsigned port, int unsigned tclass);
    if (gates[port].gates[tclass]) return gates[port].next_close(tclass, master_ns, 64'd20_000_000);
    return gates[port].last_close[tclass];
  endfunction

  // SELECTION TIME
  // The bench sees no selection, only a bound below it. A lane selects its
  // next copy only once it holds no active copy, so the copy whose head cell
  // is read was selected after every earlier read of its lane, and after
  // its enqueue or its last late return.
  function automatic void note_offer(int unsigned id, int unsigned head);
    head_copy[head] = id;
    copies[id].selected_after_ns = master_ns;
  endfunction

  function automatic void note_read(int unsigned lane, int unsigned read_cell);
    if (lane >= 2 * MAX_LINE) return;
    if (head_copy.exists(read_cell) && copies.exists(head_copy[read_cell])) begin
      int unsigned id;
      longint after;
      id = head_copy[read_cell];
      if (copies[id].state == COPY_QUEUED && int'(copies[id].copy.head) == read_cell) begin
        after = copies[id].enqueued_ns;
        if (copies[id].returned_ns > after) after = copies[id].returned_ns;
        if (lane_read_ns[lane] > after) after = lane_read_ns[lane];
        copies[id].selected_after_ns = after;
      end
    end
    lane_read_ns[lane] = master_ns;
  endfunction

  // The copy the wire must take next from a class: the oldest one not done
  function automatic void check_order(int unsigned id);
    copy_info_t info;
    info = copies[id];
    if (order[info.port][info.tclass].size() == 0) begin
      fail($sformatf(
           "copy %0d of port %0d class %0d sent with none queued", id, info.port, info.tclass));
    end else if (order[info.port][info.tclass][0] != id) begin
      fail($sformatf(
           "port %0d class %0d: copy %0d left before copy %0d, out of order",
           info.port,
           info.tclass,
           id,
           order[info.port][info.tclass][0]
           ));
    end
  endfunction

  function automatic void leave_order(int unsigned id);
    copy_info_t info;
    info = copies[id];
    for (int i = 0; i < order[info.port][info.tclass].size(); i++) begin
      if (order[info.port][info.tclass][i] == id) begin
        order[info.port][info.tclass].delete(i);
        break;
      end
    end
  endfunction

endpackage
