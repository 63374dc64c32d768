// mPacket kinds and checks shared by the MAC merge transmit framers.

package mtn_mm_tx_pkg;

  // mPacket kinds at the framer
  typedef enum logic [2:0] {
    KIND_EXPRESS  = 3'd0,  // SFD, also preemptable frames while preemption is off
    KIND_START    = 3'd1,  // SMD-S, first or only fragment
    KIND_CONTINUE = 3'd2,  // SMD-C and fragment count
    KIND_VERIFY   = 3'd3,
    KIND_RESPOND  = 3'd4
  } kind_e;

  // Data bytes a fragment must carry before it may end: 64 x (1 + n) with
  // the mCRC
  function automatic logic [8:0] min_fragment_data(logic [1:0] add_frag_size);
    return {{1'b0, add_frag_size} + 3'd1, 6'd0} - 9'd4;
  endfunction

  // Latest start check: seconds compare modulo 4, a difference of 1 or 2
  // meaning after. The fraction and the upper seconds are not needed. A copy
  // selected before the port's last gate change is late whatever its bound.
  // A copy whose generation is ahead of the tx domain's was selected after a
  // change that has not crossed yet, and its bound already holds.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_late(mtn_pkg::latest_start_t latest, mtn_pkg::ptp_time_t now,
                                   mtn_pkg::gate_gen_t generation);
    logic [1:0] seconds;
    mtn_pkg::gate_gen_t behind;
    behind = generation - latest.gen;
    if ((behind != '0) && !behind[mtn_pkg::GATE_GEN_W-1]) return 1'b1;
    if (!latest.valid) return 1'b0;
    if (now.epoch != latest.epoch) return 1'b1;
    seconds = now.sec[1:0] - latest.sec;
    unique case (seconds)
      2'd0: return now.ns > latest.ns;
      2'd3: return 1'b0;
      default: return 1'b1;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
