// Time arithmetic shared by the gate list engines.

package mtn_gate_pkg;

  localparam int unsigned SEC_W = mtn_pkg::SEC_W;
  localparam int unsigned NS_W = mtn_pkg::NS_W;
  localparam int unsigned REMAIN_W = mtn_pkg::GATE_REMAIN_W;
  localparam logic [33:0] NS_PER_SEC = 34'd1_000_000_000;

  // Offsets added to a time stay below 2^33 ns, so a sum carries at most
  // nine seconds.
  localparam int unsigned MAX_CARRY = 9;

  typedef struct packed {
    logic [SEC_W-1:0] sec;
    logic [NS_W-1:0]  ns;
  } gate_time_t;

  // WIDE ADDER
  // Synthesis builds a plain adder as one ripple chain, so the carries are
  // formed by a parallel prefix of generate and propagate terms. Narrower
  // sums pass zero-extended operands, and a difference passes the inverted
  // operand with a carry in.
  localparam int unsigned ADD_W = SEC_W;

  function automatic logic [ADD_W-1:0] add_wide(logic [ADD_W-1:0] a, logic [ADD_W-1:0] b,
                                                logic carry_in);
    logic [ADD_W-1:0] propagate_bits;
    logic [ADD_W-1:0] group_generate;
    logic [ADD_W-1:0] group_propagate;
    propagate_bits = a ^ b;
    group_generate = a & b;
    group_propagate = propagate_bits;
    group_generate[0] = group_generate[0] | (propagate_bits[0] & carry_in);
    for (int unsigned distance = 1; distance < ADD_W; distance *= 2) begin
      group_generate  = group_generate | (group_propagate & (group_generate << distance));
      group_propagate = group_propagate & (group_propagate << distance);
    end
    return propagate_bits ^ {group_generate[ADD_W-2:0], carry_in};
  endfunction

  function automatic logic [ADD_W-1:0] sub_wide(logic [ADD_W-1:0] a, logic [ADD_W-1:0] b);
    return add_wide(a, ~b, 1'b1);
  endfunction

  // The carry out of a - b from a parallel prefix, since synthesis builds a
  // plain 78-bit compare as one ripple chain. The prefix works on whole
  // vectors, and a range that reaches bit 0 needs no propagate term.
  localparam int unsigned COMPARE_W = SEC_W + NS_W;

  function automatic logic time_ge(gate_time_t a, gate_time_t b);
    logic [COMPARE_W-1:0] group_generate;
    logic [COMPARE_W-1:0] group_propagate;
    group_generate = a & ~b;
    group_propagate = ~(a ^ b);
    group_generate[0] = group_generate[0] | group_propagate[0];
    for (int unsigned distance = 1; distance < COMPARE_W; distance *= 2) begin
      group_generate  = group_generate | (group_propagate & (group_generate << distance));
      group_propagate = group_propagate & (group_propagate << distance);
    end
    return group_generate[COMPARE_W-1];
  endfunction

  // SUM OF A TIME AND AN OFFSET
  // The offset is below 2^33 ns. Pipelined users add the nanoseconds in one
  // cycle and carry into the seconds in the next. The first cycle also
  // increments the seconds above bit 3, since a carry of at most nine can
  // reach them only by one.
  typedef struct packed {
    logic [SEC_W-1:0] sec;
    logic [SEC_W-5:0] upper_next;  // sec[47:4] + 1
    logic [34:0]      ns;          // not yet below 10^9
  } time_sum_t;

  function automatic time_sum_t time_sum(gate_time_t t, logic [32:0] offset);
    return '{
        sec: t.sec,
        upper_next: (SEC_W - 4)'(add_wide(ADD_W'(t.sec[SEC_W-1:4]), '0, 1'b1)),
        ns: 35'(add_wide(ADD_W'(t.ns), ADD_W'(offset), 1'b0))
    };
  endfunction

  // Every candidate remainder is formed at once, and the last one that is
  // not negative gives the carry, to keep one subtraction in the path.
  function automatic gate_time_t time_carry(time_sum_t sum);
    logic       [        3:0]       carry;
    logic       [MAX_CARRY:0][35:0] candidate;
    logic       [        4:0]       low;
    gate_time_t                     result;
    carry = '0;
    for (int unsigned k = 0; k <= MAX_CARRY; k++) begin
      candidate[k] = 36'(sub_wide(ADD_W'(sum.ns), ADD_W'(36'(k) * 36'(NS_PER_SEC))));
      if (k > 0 && !candidate[k][35]) carry = 4'(k);
    end
    low = {1'b0, sum.sec[3:0]} + {1'b0, carry};
    result.ns = NS_W'(candidate[carry]);
    result.sec = {low[4] ? sum.upper_next : sum.sec[SEC_W-1:4], low[3:0]};
    return result;
  endfunction

  function automatic gate_time_t time_add(gate_time_t t, logic [32:0] offset);
    return time_carry(time_sum(t, offset));
  endfunction

  // DIFFERENCE OF TWO TIMES
  // a must not be earlier than b. The raw difference keeps a signed
  // nanosecond part, and the borrow is taken from the seconds a cycle later.
  typedef struct packed {
    logic [SEC_W-1:0] sec;
    logic [NS_W:0]    ns;
  } time_diff_t;

  function automatic time_diff_t time_diff(gate_time_t a, gate_time_t b);
    return '{sec: sub_wide(a.sec, b.sec), ns: (NS_W + 1)'(sub_wide(ADD_W'(a.ns), ADD_W'(b.ns)))};
  endfunction

  function automatic gate_time_t time_borrow(time_diff_t d);
    gate_time_t result;
    result.sec = d.ns[NS_W] ? add_wide(d.sec, '1, 1'b0) : d.sec;
    result.ns = d.ns[NS_W] ? NS_W'(add_wide(ADD_W'(d.ns), ADD_W'(NS_PER_SEC), 1'b0)) :
        NS_W'(d.ns);
    return result;
  endfunction

  // Difference of two times known to be less than 2^33 ns apart, a not
  // earlier than b, from the raw difference.
  function automatic logic [32:0] time_span(time_diff_t d);
    return 33'(add_wide(ADD_W'(35'(d.sec[3:0]) * 35'(NS_PER_SEC)), ADD_W'($signed(d.ns)), 1'b0));
  endfunction

  // TIME EARLIER BY AN OFFSET
  // The offset is below 2^33 ns. Three stages: the nanosecond difference,
  // the seconds to borrow, then the result. upper_prev is t.sec[47:4] - 1.
  function automatic logic [35:0] back_diff(logic [NS_W-1:0] ns, logic [32:0] offset);
    return 36'(sub_wide(ADD_W'(ns), ADD_W'(offset)));
  endfunction

  function automatic logic [3:0] back_seconds(logic [35:0] diff);
    logic [3:0] seconds;
    seconds = '0;
    for (int unsigned k = 1; k <= MAX_CARRY; k++) begin
      if ($signed(diff) < -$signed(36'(k - 1) * 36'(NS_PER_SEC))) seconds = 4'(k);
    end
    return seconds;
  endfunction

  function automatic gate_time_t back_apply(logic [SEC_W-1:0] sec, logic [35:0] diff,
                                            logic [3:0] seconds, logic [SEC_W-5:0] upper_prev);
    logic       [4:0] low;
    gate_time_t       result;
    low = {1'b0, sec[3:0]} - {1'b0, seconds};
    result.ns = NS_W'(add_wide(ADD_W'(diff), ADD_W'(36'(seconds) * 36'(NS_PER_SEC)), 1'b0));
    result.sec = {low[4] ? upper_prev : sec[SEC_W-1:4], low[3:0]};
    return result;
  endfunction

  // Time from a predicted instant to a later time, rounded down and
  // saturated to the remain width. The instant has a fraction of a
  // nanosecond, so a nonzero fraction takes one more nanosecond off.
  // from_sec_next is from.sec + 1, registered with the instant, so the
  // seconds are told apart by equality and no wide subtraction is needed.
  function automatic logic [REMAIN_W-1:0] time_remain(gate_time_t later, gate_time_t from,
                                                      logic [SEC_W-1:0] from_sec_next,
                                                      logic from_fraction);
    logic signed [33:0] same_second;
    logic signed [33:0] next_second;
    logic signed [33:0] span;
    same_second = 34'(add_wide(ADD_W'(later.ns), ~ADD_W'(from.ns), !from_fraction));
    next_second = 34'(add_wide(ADD_W'(same_second), ADD_W'(NS_PER_SEC), 1'b0));
    if (later.sec == from.sec) begin
      span = same_second;
    end else if (later.sec == from_sec_next) begin
      span = next_second;
    end else begin
      return mtn_pkg::clock_at_or_after({later.sec, 62'd0}, {from.sec, 62'd0}) ? '1 : '0;
    end
    if (span < 0) return '0;
    if (span >= 34'(2 ** REMAIN_W - 1)) return '1;
    return REMAIN_W'(span);
  endfunction

  // SHARED TIME TERMS
  // Every engine of one wrapper works on the same master time, so the
  // predicted times, the step point and the change offsets of the current
  // time are formed once per wrapper and handed to its engines.
  localparam int unsigned MARGIN_NS = 4096;  // setup margin of a change
  localparam int unsigned ACCEPT_NS = 1000;  // acceptance time of a change

  // Nominal time between two core edges (2.777... ns), two to five times,
  // as ns and a 32-bit fraction
  localparam logic [39:0] TWO_EDGES = 40'h5_8E38E38E;
  localparam logic [39:0] THREE_EDGES = 40'h8_55555555;
  localparam logic [39:0] FOUR_EDGES = 40'hB_1C71C71C;
  localparam logic [39:0] FIVE_EDGES = 40'hD_E38E38E3;

  typedef struct packed {
    gate_time_t       pred;          // time of the next cycle
    gate_time_t       far_time;      // time of the cycle after the next one
    logic [SEC_W-1:0] far_sec_next;  // far_time.sec + 1
    logic             far_fraction;  // far_time has a nonzero fraction
    gate_time_t       later_time;      // time three cycles ahead
    logic [SEC_W-1:0] later_sec_next;  // later_time.sec + 1
    logic             later_fraction;  // later_time has a nonzero fraction
    gate_time_t       ahead_time;      // time four cycles ahead
    logic             ahead_fraction;  // ahead_time has a nonzero fraction
    gate_time_t       step_at;
    logic             step_due;      // pred at or after step_at
    time_diff_t       step_sum;      // step_at plus the offset, not yet normal
    logic             step_down;     // the offset is negative
    gate_time_t       step_point;    // step_at plus the offset
  } gate_clock_t;

  // The nanoseconds are summed for both carries from the fraction and with
  // and without the wrap of the second, all side by side, to keep the path
  // from the time unit short. The epoch of the time is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic gate_time_t time_ahead(mtn_pkg::ptp_time_t now, logic [39:0] edges,
                                            logic [SEC_W-1:0] sec_next, output logic wrap,
                                            output logic [31:0] fraction);
    logic [ADD_W-1:0] fraction_sum;
    logic [ADD_W-1:0] plain;
    logic [ADD_W-1:0] plus;
    logic [ADD_W-1:0] plain_wrapped;
    logic [ADD_W-1:0] plus_wrapped;
    logic [ADD_W-1:0] wrapped;
    gate_time_t       result;
    fraction_sum = add_wide(ADD_W'(now.frac), ADD_W'(edges[31:0]), 1'b0);
    plain = add_wide(ADD_W'(now.ns), ADD_W'(edges[39:32]), 1'b0);
    plus = add_wide(ADD_W'(now.ns), ADD_W'(edges[39:32]), 1'b1);
    plain_wrapped = add_wide(ADD_W'(now.ns), ADD_W'(edges[39:32]) - ADD_W'(NS_PER_SEC), 1'b0);
    plus_wrapped = add_wide(ADD_W'(now.ns), ADD_W'(edges[39:32]) - ADD_W'(NS_PER_SEC), 1'b1);
    fraction = fraction_sum[31:0];
    wrapped = fraction_sum[32] ? plus_wrapped : plain_wrapped;
    wrap = !wrapped[ADD_W-1];
    result.sec = wrap ? sec_next : now.sec;
    result.ns = NS_W'(wrap ? wrapped : fraction_sum[32] ? plus : plain);
    return result;
  endfunction

  // Next state of the shared terms. step_due compares the next pred with
  // the step_at taken a cycle before, which is stale only in the first two
  // cycles of a pending step. The step point takes two stages and holds
  // while the step is pending, since the time unit keeps the step fields.
  function automatic gate_clock_t clock_next(mtn_pkg::time_bcast_t bcast, gate_clock_t clock);
    gate_clock_t      next;
    logic [SEC_W-1:0] sec_next;
    logic             wrap;
    logic [31:0]      fraction;
    gate_time_t       at;
    gate_time_t       offset;
    next = clock;
    sec_next = add_wide(bcast.now.sec, '0, 1'b1);
    next.pred = time_ahead(bcast.now, TWO_EDGES, sec_next, wrap, fraction);
    next.step_due = time_ge(next.pred, clock.step_at);
    next.far_time = time_ahead(bcast.now, THREE_EDGES, sec_next, wrap, fraction);
    next.far_sec_next = wrap ? add_wide(bcast.now.sec, SEC_W'(1), 1'b1) : sec_next;
    next.far_fraction = (fraction != '0);
    next.later_time = time_ahead(bcast.now, FOUR_EDGES, sec_next, wrap, fraction);
    next.later_sec_next = wrap ? add_wide(bcast.now.sec, SEC_W'(1), 1'b1) : sec_next;
    next.later_fraction = (fraction != '0);
    next.ahead_time = time_ahead(bcast.now, FIVE_EDGES, sec_next, wrap, fraction);
    next.ahead_fraction = (fraction != '0);
    at = '{sec: bcast.step_at_sec, ns: bcast.step_at_ns};
    offset = '{sec: bcast.step_sec, ns: bcast.step_ns};
    next.step_at = at;
    next.step_down = bcast.step_negative;
    if (bcast.step_negative) begin
      next.step_sum = time_diff(at, offset);
    end else begin
      next.step_sum = '{
          sec: add_wide(at.sec, offset.sec, 1'b0),
          ns: (NS_W + 1)'(add_wide(ADD_W'(at.ns), ADD_W'(offset.ns), 1'b0))
      };
    end
    if (clock.step_down) begin
      next.step_point = time_borrow(clock.step_sum);
    end else if (clock.step_sum.ns >= (NS_W + 1)'(NS_PER_SEC)) begin
      next.step_point = '{
          sec: add_wide(clock.step_sum.sec, '0, 1'b1),
          ns: NS_W'(sub_wide(ADD_W'(clock.step_sum.ns), ADD_W'(NS_PER_SEC)))
      };
    end else begin
      next.step_point = '{sec: clock.step_sum.sec, ns: NS_W'(clock.step_sum.ns)};
    end
    return next;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
