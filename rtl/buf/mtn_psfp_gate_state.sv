// Per-gate state of the stream gates: current, prefetched and previous entry, taken on time.

`include "mtn_assert.svh"

module mtn_psfp_gate_state
  import mtn_pkg::*;
  import mtn_psfp_pkg::*;
#(
    parameter  int unsigned N_STREAM_GATES = 32,
    localparam int unsigned GATE_W         = (N_STREAM_GATES > 1) ? $clog2(N_STREAM_GATES) : 1
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    // Only the predicted time and the step point are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input mtn_gate_pkg::gate_clock_t clock_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      second_tick_i,  // the master seconds moved on
    input logic                      step_take_i,    // this edge is the step edge
    input logic                      placing_i,      // placements of this step are taken

    // configuration
    input logic        [N_STREAM_GATES-1:0] enable_i,
    input gate_state_t [N_STREAM_GATES-1:0] admin_i,

    // change sequencer
    input logic              change_start_i,
    input logic              change_stop_i,
    input logic [GATE_W-1:0] change_gate_i,

    // engine results
    input logic                      load_valid_i,
    input logic        [ GATE_W-1:0] load_gate_i,
    input gate_state_t               load_state_i,
    input logic        [ENTRY_W-1:0] load_index_i,
    input psfp_time_t                load_time_i,
    input logic                      load_first_new_i,
    input logic                      load_long_i,
    input logic                      accept_valid_i,
    input logic        [ GATE_W-1:0] accept_gate_i,
    input logic                      place_valid_i,
    input logic        [ GATE_W-1:0] place_gate_i,
    input gate_state_t               place_state_i,
    input logic        [ENTRY_W-1:0] place_index_i,
    input logic                      place_first_new_i,

    // octets charged by a frame, in the cycle of its check
    input logic                charge_valid_i,
    input logic [  GATE_W-1:0] charge_gate_i,
    input logic                charge_previous_i,
    input logic                charge_step_i,
    input logic                charge_step_previous_i,
    input logic [OCTETS_W-1:0] charge_octets_i,

    output logic          [N_STREAM_GATES-1:0]               running_o,
    output logic          [N_STREAM_GATES-1:0]               pending_o,
    output logic          [N_STREAM_GATES-1:0]               accepted_o,
    output logic          [N_STREAM_GATES-1:0]               bank_o,
    output logic          [N_STREAM_GATES-1:0]               next_valid_o,
    output psfp_time_t    [N_STREAM_GATES-1:0]               next_time_o,
    output logic          [N_STREAM_GATES-1:0]               next_long_o,
    output logic          [N_STREAM_GATES-1:0]               refill_o,
    output logic          [N_STREAM_GATES-1:0]               from_place_o,
    output logic          [N_STREAM_GATES-1:0]               placed_o,
    output gate_state_t   [N_STREAM_GATES-1:0]               shown_o,
    output logic          [N_STREAM_GATES-1:0][ ENTRY_W-1:0] index_o,
    output gate_state_t   [N_STREAM_GATES-1:0]               previous_o,
    output logic          [N_STREAM_GATES-1:0]               previous_valid_o,
    output gate_instant_t [N_STREAM_GATES-1:0]               last_change_o,
    output logic          [N_STREAM_GATES-1:0][OCTETS_W-1:0] left_o,
    output logic          [N_STREAM_GATES-1:0][OCTETS_W-1:0] previous_left_o,
    output logic          [N_STREAM_GATES-1:0]               stepped_o,
    output gate_state_t   [N_STREAM_GATES-1:0]               step_state_o,
    output logic          [N_STREAM_GATES-1:0][OCTETS_W-1:0] step_left_o,
    output gate_instant_t [N_STREAM_GATES-1:0]               step_last_o,
    output gate_state_t   [N_STREAM_GATES-1:0]               step_previous_o,
    output logic          [N_STREAM_GATES-1:0]               step_previous_valid_o,
    output logic          [N_STREAM_GATES-1:0][OCTETS_W-1:0] step_previous_left_o
);

  localparam int unsigned AGE_W = 2;
  localparam logic [AGE_W-1:0] AGE_FORGOTTEN = 2'd2;

  gate_instant_t step_instant;
  assign step_instant = '{
          sec: clock_i.step_point.sec[LAST_CHANGE_SEC_W-1:0],
          ns: clock_i.step_point.ns
      };

  for (genvar g = 0; g < N_STREAM_GATES; g++) begin : g_gate
    logic                         running_q;
    logic                         pending_q;
    logic                         accepted_q;
    logic                         bank_q;
    logic                         next_valid_q;
    logic                         next_new_q;
    logic                         next_long_q;
    logic                         stepped_q;  // the state at the last step edge is kept
    gate_state_t                  step_state_q;
    logic          [OCTETS_W-1:0] step_left_q;
    gate_instant_t                step_last_q;  // the last change ahead of the step
    gate_state_t                  step_previous_q;
    logic                         step_previous_valid_q;
    logic          [OCTETS_W-1:0] step_previous_left_q;
    gate_state_t                  next_q;
    logic          [ ENTRY_W-1:0] next_index_q;
    psfp_time_t                   next_time_q;
    gate_state_t                  current_q;
    logic          [ ENTRY_W-1:0] index_q;
    gate_state_t                  previous_q;
    gate_instant_t                last_q;
    logic          [   AGE_W-1:0] age_q;
    logic          [OCTETS_W-1:0] left_q;
    logic          [OCTETS_W-1:0] previous_left_q;
    logic                         shadow_valid_q;
    logic                         shadow_new_q;
    gate_state_t                  shadow_q;
    logic          [ ENTRY_W-1:0] shadow_index_q;
    logic                         from_place_q;

    gate_state_t                  shown;
    logic                         fire;
    logic          [OCTETS_W-1:0] left_charged;
    logic          [OCTETS_W-1:0] previous_charged;
    logic          [OCTETS_W-1:0] step_charged;
    logic          [OCTETS_W-1:0] step_previous_charged;
    logic                         charged;

    assign shown = running_q ? current_q : '{
            open: admin_i[g].open,
            ipv_valid: admin_i[g].ipv_valid,
            ipv: admin_i[g].ipv,
            octet_max: '0
        };

    // Every gate compares its prefetched entry with the time of the next
    // cycle. The step edge takes the placed entry instead, so no entry is
    // taken on the time before the step.
    assign fire = enable_i[g] && next_valid_q && !step_take_i && mtn_gate_pkg::time_ge(
        clock_i.pred, next_time_q
    );

    assign charged = charge_valid_i && (charge_gate_i == GATE_W'(g));
    assign left_charged = (charged && !charge_previous_i && !charge_step_i) ?
        left_q - charge_octets_i : left_q;
    assign previous_charged = (charged && charge_previous_i) ? previous_left_q - charge_octets_i :
        previous_left_q;
    assign step_charged = (charged && charge_step_i && !charge_step_previous_i) ?
        step_left_q - charge_octets_i : step_left_q;
    assign step_previous_charged = (charged && charge_step_i && charge_step_previous_i) ?
        step_previous_left_q - charge_octets_i : step_previous_left_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        running_q             <= 1'b0;
        pending_q             <= 1'b0;
        accepted_q            <= 1'b0;
        bank_q                <= 1'b0;
        next_valid_q          <= 1'b0;
        next_new_q            <= 1'b0;
        next_long_q           <= 1'b0;
        stepped_q             <= 1'b0;
        step_state_q          <= '0;
        step_left_q           <= '0;
        step_last_q           <= '0;
        step_previous_q       <= '0;
        step_previous_valid_q <= 1'b0;
        step_previous_left_q  <= '0;
        next_q                <= '0;
        next_index_q          <= '0;
        next_time_q           <= '0;
        current_q             <= '0;
        index_q               <= '0;
        previous_q            <= '0;
        last_q                <= '0;
        age_q                 <= AGE_FORGOTTEN;
        left_q                <= '0;
        previous_left_q       <= '0;
        shadow_valid_q        <= 1'b0;
        shadow_new_q          <= 1'b0;
        shadow_q              <= '0;
        shadow_index_q        <= '0;
        from_place_q          <= 1'b0;
      end else begin
        left_q               <= left_charged;
        previous_left_q      <= previous_charged;
        step_left_q          <= step_charged;
        step_previous_left_q <= step_previous_charged;
        if (second_tick_i && (age_q != AGE_FORGOTTEN)) age_q <= age_q + 1'b1;

        if (!enable_i[g]) begin
          running_q      <= 1'b0;
          pending_q      <= 1'b0;
          accepted_q     <= 1'b0;
          next_valid_q   <= 1'b0;
          shadow_valid_q <= 1'b0;
          from_place_q   <= 1'b0;
          stepped_q      <= 1'b0;
        end else begin
          // CHANGE REQUESTS
          if (change_start_i && (change_gate_i == GATE_W'(g))) pending_q <= 1'b1;
          if (change_stop_i && (change_gate_i == GATE_W'(g))) pending_q <= 1'b0;

          // ENGINE RESULTS
          if (load_valid_i && (load_gate_i == GATE_W'(g))) begin
            next_valid_q <= 1'b1;
            next_new_q   <= load_first_new_i;
            next_long_q  <= load_long_i;
            next_q       <= load_state_i;
            next_index_q <= load_index_i;
            next_time_q  <= load_time_i;
            from_place_q <= 1'b0;
          end
          if (accept_valid_i && (accept_gate_i == GATE_W'(g)) && pending_q) accepted_q <= 1'b1;
          if (placing_i && place_valid_i && (place_gate_i == GATE_W'(g))) begin
            shadow_valid_q <= 1'b1;
            shadow_new_q   <= place_first_new_i;
            shadow_q       <= place_state_i;
            shadow_index_q <= place_index_i;
          end

          // ENTRY TAKEN AT ITS TIME
          if (fire) begin
            previous_q      <= shown;
            previous_left_q <= left_charged;
            current_q       <= next_q;
            index_q         <= next_index_q;
            left_q          <= next_q.octet_max;
            last_q          <= '{sec: next_time_q.sec[LAST_CHANGE_SEC_W-1:0], ns: next_time_q.ns};
            age_q           <= '0;
            next_valid_q    <= 1'b0;
            if (next_new_q) begin
              running_q  <= 1'b1;
              pending_q  <= 1'b0;
              accepted_q <= 1'b0;
              bank_q     <= !bank_q;
              next_new_q <= 1'b0;
            end
          end

          // STEP EDGE
          // Every enabled gate counts the step as a change, so frames from
          // before it are judged by the state that it left. The last change
          // ahead of the step is kept with the state before it, because a
          // frame of the old epoch can have its SFD before that change.
          if (step_take_i) begin
            previous_q            <= shown;
            previous_left_q       <= left_charged;
            stepped_q             <= 1'b1;
            step_state_q          <= shown;
            step_left_q           <= left_charged;
            step_last_q           <= last_q;
            step_previous_q       <= previous_q;
            step_previous_valid_q <= (age_q != AGE_FORGOTTEN);
            step_previous_left_q  <= previous_charged;
            last_q                <= step_instant;
            age_q                 <= '0;
            shadow_valid_q        <= 1'b0;
            left_q                <= shown.octet_max;
            if (shadow_valid_q) begin
              current_q    <= shadow_q;
              index_q      <= shadow_index_q;
              left_q       <= shadow_q.octet_max;
              next_valid_q <= 1'b0;
              from_place_q <= 1'b1;
              if (shadow_new_q) begin
                running_q  <= 1'b1;
                pending_q  <= 1'b0;
                accepted_q <= 1'b0;
                bank_q     <= !bank_q;
                next_new_q <= 1'b0;
              end
            end
          end
        end
      end
    end

    assign running_o[g]             = running_q;
    assign pending_o[g]             = pending_q;
    assign accepted_o[g]            = accepted_q;
    assign bank_o[g]                = bank_q;
    assign next_valid_o[g]          = next_valid_q;
    assign next_time_o[g]           = next_time_q;
    assign next_long_o[g]           = next_long_q;
    assign stepped_o[g]             = stepped_q;
    assign step_state_o[g]          = step_state_q;
    assign step_left_o[g]           = step_left_q;
    assign step_last_o[g]           = step_last_q;
    assign step_previous_o[g]       = step_previous_q;
    assign step_previous_valid_o[g] = step_previous_valid_q;
    assign step_previous_left_o[g]  = step_previous_left_q;
    assign refill_o[g]              = enable_i[g] && running_q && !next_valid_q;
    assign from_place_o[g]          = from_place_q;
    assign placed_o[g]              = shadow_valid_q;
    assign shown_o[g]               = shown;
    assign index_o[g]               = index_q;
    assign previous_o[g]            = previous_q;
    assign previous_valid_o[g]      = (age_q != AGE_FORGOTTEN);
    assign last_change_o[g]         = last_q;
    assign left_o[g]                = left_q;
    assign previous_left_o[g]       = previous_left_q;

    // The entry that a gate takes never lies before the cycle in which it
    // is taken, unless the engine loaded it late.
    logic loaded_late_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) loaded_late_q <= 1'b0;
      else if (load_valid_i && (load_gate_i == GATE_W'(g))) begin
        loaded_late_q <= mtn_gate_pkg::time_ge(clock_i.pred, load_time_i);
      end
    end

    `MTN_ASSERT(ChangeInItsCycle,
                (fire && !loaded_late_q && !$past(
                    step_take_i
                )) |-> !mtn_gate_pkg::time_ge(
                    $past(clock_i.pred), next_time_q
                ),
                clk_i, rst_ni)
    `MTN_ASSERT_NEVER(NewListWhileRunningNothingPending, fire && next_new_q && !pending_q, clk_i,
                      rst_ni)
    `MTN_ASSERT(EntryTakenOnlyWhenDue,
                $changed({current_q, index_q}) |-> $past(fire || step_take_i), clk_i, rst_ni)
    `MTN_ASSERT_NEVER(PlacedWithoutStep, shadow_valid_q && !enable_i[g], clk_i, rst_ni)
    `MTN_COVER(LoadedLate, load_valid_i && (load_gate_i == GATE_W'(g)) && mtn_gate_pkg::time_ge(
               clock_i.pred, load_time_i), clk_i, rst_ni)
  end

  `MTN_ASSERT_NEVER(LoadAndPlaceAtStep, step_take_i && load_valid_i, clk_i, rst_ni)

endmodule
