// Gate list engine with its admin and oper lists, changes and time steps.

`include "mtn_assert.svh"

module mtn_gate_list #(
    parameter  int unsigned N_GATES         = 8,
    parameter  int unsigned EXTRA_W         = 2,
    parameter  int unsigned DEPTH           = 256,
    parameter  bit          HOLD_OPS        = 1'b1,
    parameter  int unsigned LOOKAHEAD       = 8,
    parameter  bit          REMAIN          = 1'b1,
    parameter  int unsigned MIN_INTERVAL_NS = 32,
    parameter  int unsigned ACCEPT_CYCLES   = 300,
    localparam int unsigned INDEX_W         = $clog2(DEPTH),
    localparam int unsigned LENGTH_W        = $clog2(DEPTH + 1),
    localparam int unsigned REMAIN_W        = mtn_pkg::GATE_REMAIN_W,
    localparam int unsigned RUN_W           = mtn_pkg::GATE_RUN_W
) (
    input  logic                                                  clk_i,
    // The assertion macros sample the reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  mtn_pkg::time_bcast_t                                  time_bcast_i,
    input  mtn_gate_pkg::gate_clock_t                             clock_i,
    input  mtn_gate_pkg::gate_time_t                              now_margin_i,  // now + MARGIN_NS
    input  mtn_gate_pkg::gate_time_t                              now_accept_i,  // now + ACCEPT_NS
    input  logic                                                  enable_i,
    input  logic                     [ N_GATES-1:0]               admin_gates_i,
    input  logic                     [ EXTRA_W-1:0]               admin_extra_i,
    input  mtn_gate_pkg::gate_time_t                              admin_base_i,
    input  logic                     [        31:0]               admin_cycle_i,
    input  logic                     [        31:0]               admin_extension_i,
    input  logic                     [LENGTH_W-1:0]               admin_length_i,
    input  logic                     [        31:0]               hold_advance_i,
    input  logic                     [ N_GATES-1:0]               admin_close_i,  // open until admin_left_i
    input  logic                     [REMAIN_W-1:0]               admin_left_i,
    input  logic                                                  change_i,
    output logic                     [         1:0]               change_errors_o,
    output logic                                                  pending_o,
    output mtn_gate_pkg::gate_time_t                              change_time_o,
    output logic                                                  changed_o,
    output logic                                                  running_o,
    output mtn_gate_pkg::gate_time_t                              oper_base_o,
    output logic                     [        31:0]               oper_cycle_o,
    output logic                     [        31:0]               oper_extension_o,
    output logic                     [LENGTH_W-1:0]               oper_length_o,
    output logic                     [ INDEX_W-1:0]               entry_o,
    // table access
    input  logic                                                  tbl_valid_i,
    input  logic                                                  tbl_write_i,
    input  logic                                                  tbl_oper_i,
    input  logic                     [ INDEX_W-1:0]               tbl_entry_i,
    input  logic                     [ N_GATES-1:0]               tbl_gates_i,
    input  logic                     [ EXTRA_W-1:0]               tbl_extra_i,
    input  logic                     [        31:0]               tbl_interval_i,
    output logic                                                  tbl_done_o,
    output logic                                                  tbl_refused_o,
    output logic                     [ N_GATES-1:0]               tbl_gates_o,
    output logic                     [ EXTRA_W-1:0]               tbl_extra_o,
    output logic                     [        31:0]               tbl_interval_o,
    output logic                     [        31:0]               tbl_offset_o,
    output logic                                                  init_done_o,
    // gate state
    output logic                                                  accepted_o,
    output logic                     [ N_GATES-1:0]               open_o,
    output logic                     [ N_GATES-1:0][REMAIN_W-1:0] remain_o,
    output logic                                                  hold_o,
    output logic                     [ EXTRA_W-1:0]               extra_o,
    // run tables
    output logic                     [REMAIN_W-1:0]               hold_remain_o,
    output logic                                                  hold_limited_o,
    output logic                                                  windows_known_o,
    output logic                     [ N_GATES-1:0][   RUN_W-1:0] window_o,
    output logic                     [ N_GATES-1:0][   RUN_W-1:0] free_window_o
);

  import mtn_gate_pkg::*;

  if (DEPTH + 8 > ACCEPT_CYCLES - 2) begin : g_depth_check
    $error("the copy of a full list must end before the change is accepted");
  end

  localparam int unsigned ADMIN_W = N_GATES + EXTRA_W + 32;
  localparam int unsigned ENTRY_W = N_GATES + EXTRA_W + 32 + 32 + 2;

  `include "mtn_gate_list_types.svh"

  // RAM SWEEP
  logic               sweeping_q;
  logic [INDEX_W-1:0] sweep_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweeping_q    <= 1'b1;
      sweep_index_q <= '0;
    end else if (sweeping_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (32'(sweep_index_q) == DEPTH - 1) sweeping_q <= 1'b0;
    end
  end

  assign init_done_o = !sweeping_q;

  // SLOTS AND TIMELINE
  slot_t      [                 1:0]               slot_q;
  logic                                            oper_slot;
  logic                                            pend_slot;
  logic                                            pending_q;
  logic                                            known_q;
  gate_time_t                                      change_time_q;
  gate_time_t                                      accept_time_q;
  gate_time_t                                      accept_floor_q;  // earliest change time
  logic       [         N_GATES-1:0]               first_gates_q;
  logic                                            accept_q;
  logic                                            switched;

  logic                                            step_armed;
  logic       [mtn_pkg::EPOCH_W-1:0]               step_epoch_q;
  logic                                            step_slot_q;
  gate_time_t                                      step_start_q;
  logic       [         INDEX_W-1:0]               step_low_q;
  logic       [         N_GATES-1:0]               step_gates_q;
  logic       [         EXTRA_W-1:0]               step_extra_q;
  logic                                            step_level_q;
  logic                                            step_taken;
  logic                                            rise_valid;
  gate_time_t                                      rise_start;
  logic       [                32:0]               rise_lead;
  logic       [$clog2(LOOKAHEAD)-1:0]              rise_place;

  logic                                            walk_read;
  logic                                            walk_slot;
  logic       [         INDEX_W-1:0]               walk_index;
  logic                                            walk_grant;
  logic       [         ENTRY_W-1:0]               walk_entry;

  logic       [                 1:0][        31:0] slot_cycle;
  logic       [                 1:0][        32:0] slot_span;
  logic       [                 1:0][LENGTH_W-1:0] slot_inside;
  logic       [                 1:0][ N_GATES-1:0] slot_open;
  logic       [                 1:0]               slot_wrap;

  for (genvar s = 0; s < 2; s++) begin : g_slot
    assign slot_cycle[s]  = slot_q[s].cycle;
    assign slot_span[s]   = slot_q[s].span;
    assign slot_inside[s] = slot_q[s].in_cycle;
    assign slot_open[s]   = slot_q[s].always_open;
    assign slot_wrap[s]   = slot_q[s].wrap;
  end

  assign pend_slot = !oper_slot;

  gate_time_t         head_start;
  logic               restart;
  logic [N_GATES-1:0] open_next;
  logic               hold_next;

  mtn_gate_timeline #(
      .N_GATES  (N_GATES),
      .EXTRA_W  (EXTRA_W),
      .DEPTH    (DEPTH),
      .HOLD_OPS (HOLD_OPS),
      .LOOKAHEAD(LOOKAHEAD)
  ) u_timeline (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .time_bcast_i      (time_bcast_i),
      .clock_i           (clock_i),
      .enable_i          (enable_i && init_done_o),
      .admin_gates_i     (admin_gates_i),
      .admin_extra_i     (admin_extra_i),
      .hold_advance_i    (hold_advance_i),
      .slot_cycle_i      (slot_cycle),
      .slot_span_i       (slot_span),
      .slot_length_i     (slot_inside),
      .slot_wrap_i       (slot_wrap),
      .change_known_i    (known_q),
      .change_time_i     (change_time_q),
      .accept_time_i     (accept_time_q),
      .accept_i          (accept_q),
      .step_armed_i      (step_armed),
      .step_epoch_i      (step_epoch_q),
      .step_slot_i       (step_slot_q),
      .step_cycle_start_i(step_start_q),
      .step_index_i      (step_low_q),
      .step_gates_i      (step_gates_q),
      .step_extra_i      (step_extra_q),
      .step_level_i      (step_level_q),
      .step_rise_valid_i (rise_valid),
      .step_rise_start_i (rise_start),
      .step_rise_lead_i  (rise_lead),
      .step_rise_place_i (rise_place),
      .step_taken_o      (step_taken),
      .read_valid_o      (walk_read),
      .read_slot_o       (walk_slot),
      .read_index_o      (walk_index),
      .read_grant_i      (walk_grant),
      .read_entry_i      (walk_entry),
      .running_o         (running_o),
      .oper_slot_o       (oper_slot),
      .switched_o        (switched),
      .entry_o           (entry_o),
      .open_o            (open_o),
      .hold_o            (hold_o),
      .head_start_o      (head_start),
      .restart_o         (restart),
      .open_next_o       (open_next),
      .hold_next_o       (hold_next),
      .extra_o           (extra_o)
  );

  assign changed_o = switched;
  assign accepted_o = accept_q;
  assign pending_o = pending_q;
  assign change_time_o = change_time_q;
  assign oper_base_o = slot_q[oper_slot].base;
  assign oper_cycle_o = running_o ? slot_q[oper_slot].cycle : '0;
  assign oper_extension_o = running_o ? slot_q[oper_slot].extension : '0;
  assign oper_length_o = running_o ? slot_q[oper_slot].length : '0;

  // MODULO UNIT
  logic              modulo_start;
  logic              modulo_factor_only;
  logic       [31:0] modulo_divisor;
  logic       [31:0] modulo_factor;
  gate_time_t        modulo_span;
  logic              modulo_busy;
  logic              modulo_done;
  logic       [31:0] modulo_remainder;

  mtn_gate_modulo u_modulo (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (modulo_start),
      .factor_only_i(modulo_factor_only),
      .divisor_i    (modulo_divisor),
      .factor_i     (modulo_factor),
      .sec_i        (modulo_span.sec),
      .ns_i         (modulo_span.ns),
      .busy_o       (modulo_busy),
      .done_o       (modulo_done),
      .remainder_o  (modulo_remainder)
  );

  // CHANGE PREPARATION
  logic                      change_ok;
  logic                      prep_idle;
  logic                      prep_divide;
  logic                      prep_abort;
  gate_time_t                prep_span;
  logic                      pass_active_q;
  logic       [LENGTH_W-1:0] pass_index_q;
  logic       [LENGTH_W-1:0] pass_length_q;
  logic                      pass_data_q;
  logic       [ INDEX_W-1:0] pass_entry_q;
  entry_t                    pass_entry;
  logic                      pass_inside;
  logic                      pass_end;
  logic                      step_busy;
  admin_entry_t              admin_rdata;

  mtn_gate_prepare #(
      .N_GATES        (N_GATES),
      .EXTRA_W        (EXTRA_W),
      .DEPTH          (DEPTH),
      .HOLD_OPS       (HOLD_OPS),
      .MIN_INTERVAL_NS(MIN_INTERVAL_NS),
      .ACCEPT_CYCLES  (ACCEPT_CYCLES)
  ) u_prepare (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .time_bcast_i      (time_bcast_i),
      .now_margin_i      (now_margin_i),
      .now_accept_i      (now_accept_i),
      .enable_i          (enable_i),
      .init_done_i       (init_done_o),
      .admin_base_i      (admin_base_i),
      .admin_cycle_i     (admin_cycle_i),
      .admin_extension_i (admin_extension_i),
      .admin_length_i    (admin_length_i),
      .change_i          (change_i),
      .change_errors_o   (change_errors_o),
      .pend_slot_i       (pend_slot),
      .switched_i        (switched),
      .step_busy_i       (step_busy),
      .step_taken_i      (step_taken),
      .modulo_busy_i     (modulo_busy),
      .modulo_done_i     (modulo_done),
      .modulo_remainder_i(modulo_remainder),
      .change_ok_o       (change_ok),
      .prep_idle_o       (prep_idle),
      .prep_divide_o     (prep_divide),
      .prep_abort_o      (prep_abort),
      .prep_span_o       (prep_span),
      .admin_rdata_i     (admin_rdata),
      .pass_active_o     (pass_active_q),
      .pass_index_o      (pass_index_q),
      .pass_length_o     (pass_length_q),
      .pass_data_o       (pass_data_q),
      .pass_entry_index_o(pass_entry_q),
      .pass_entry_o      (pass_entry),
      .pass_inside_o     (pass_inside),
      .pass_end_o        (pass_end),
      .slot_o            (slot_q),
      .pending_o         (pending_q),
      .known_o           (known_q),
      .change_time_o     (change_time_q),
      .accept_time_o     (accept_time_q),
      .accept_floor_o    (accept_floor_q),
      .first_gates_o     (first_gates_q),
      .accept_o          (accept_q)
  );

  // admin RAM
  logic                                    admin_en;
  logic                                    admin_we;
  logic         [INDEX_W-1:0]              admin_addr;
  admin_entry_t                            admin_wdata;

  // bank RAMs
  logic         [        1:0]              bank_en;
  logic         [        1:0]              bank_we;
  logic         [        1:0][INDEX_W-1:0] bank_addr;
  entry_t       [        1:0]              bank_wdata;
  entry_t       [        1:0]              bank_rdata;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    mtn_ram_sp #(
        .WIDTH(ENTRY_W),
        .DEPTH(DEPTH)
    ) u_bank (
        .clk_i  (clk_i),
        .en_i   (bank_en[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(bank_wdata[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  mtn_ram_sp #(
      .WIDTH(ADMIN_W),
      .DEPTH(DEPTH)
  ) u_admin (
      .clk_i  (clk_i),
      .en_i   (admin_en),
      .we_i   (admin_we),
      .addr_i (admin_addr),
      .wdata_i(admin_wdata),
      .rdata_o(admin_rdata)
  );

  // RUN TABLES
  // The copy of a new list is the first pass. The backward walk then reads
  // the same bank, giving way only to a step search.
  logic                runs_read;
  logic [INDEX_W-1:0]  runs_index;
  logic                runs_grant;
  logic                runs_slot_q;
  logic                runs_start;
  logic                runs_pass_end;

  assign runs_start = prep_idle && change_i && change_ok;
  assign runs_pass_end = pass_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) runs_slot_q <= 1'b0;
    else if (runs_start) runs_slot_q <= pend_slot;
  end

  if (REMAIN) begin : g_runs
    logic                                   row_slot;
    logic [INDEX_W-1:0]                     row_index;
    logic [31:0]                            row_end;
    logic [N_GATES-1:0][RUN_W-1:0]          row_after;
    logic [RUN_W-1:0]                       row_hold_after;
    logic [1:0]                             runs_valid;
    logic [1:0]                             hold_none;
    logic [1:0][N_GATES-1:0][RUN_W-1:0]     first_run;
    // The walk needs the offset, the gates and the hold level of an entry.
    /* verilator lint_off UNUSEDSIGNAL */
    entry_t                                 runs_entry;
    /* verilator lint_on UNUSEDSIGNAL */

    assign runs_entry = bank_rdata[runs_slot_q];

    mtn_gate_runs #(
        .N_GATES(N_GATES),
        .DEPTH  (DEPTH)
    ) u_runs (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .enable_i        (enable_i),
        .start_i         (runs_start),
        .slot_i          (pend_slot),
        .pass_valid_i    (pass_data_q && pass_inside),
        .pass_offset_i   (pass_entry.offset),
        .pass_gates_i    (pass_entry.gates),
        .pass_explicit_i (pass_entry.explicit_level),
        .pass_level_i    (pass_entry.level),
        .pass_end_i      (runs_pass_end),
        .abort_i         (prep_abort || !enable_i),
        .cycle_i         (slot_q[runs_slot_q].cycle),
        .inside_i        (slot_q[runs_slot_q].in_cycle),
        .wrap_i          (slot_q[runs_slot_q].wrap),
        .hold_advance_i  (hold_advance_i),
        .read_valid_o    (runs_read),
        .read_index_o    (runs_index),
        .read_grant_i    (runs_grant),
        .read_offset_i   (runs_entry.offset),
        .read_gates_i    (runs_entry.gates),
        .read_level_i    (runs_entry.explicit_level ? runs_entry.level : slot_q[runs_slot_q].wrap),
        .row_slot_i      (row_slot),
        .row_index_i     (row_index),
        .row_end_o       (row_end),
        .row_after_o     (row_after),
        .row_hold_after_o(row_hold_after),
        .valid_o         (runs_valid),
        .hold_none_o     (hold_none),
        .first_run_o     (first_run),
        .running_i       (running_o),
        .oper_slot_i     (oper_slot),
        .pending_i       (pending_q),
        .windows_known_o (windows_known_o),
        .window_o        (window_o),
        .free_window_o   (free_window_o)
    );

    mtn_gate_remain #(
        .N_GATES(N_GATES),
        .DEPTH  (DEPTH)
    ) u_remain (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .time_bcast_i    (time_bcast_i),
        .clock_i         (clock_i),
        .enable_i        (enable_i && init_done_o),
        .running_i       (running_o),
        .head_slot_i     (oper_slot),
        .head_index_i    (entry_o),
        .head_start_i    (head_start),
        .restart_i       (restart),
        .open_next_i     (open_next),
        .hold_next_i     (hold_next),
        .slot_cycle_i    (slot_cycle),
        .slot_span_i     (slot_span),
        .slot_open_i     (slot_open),
        .row_slot_o      (row_slot),
        .row_index_o     (row_index),
        .row_end_i       (row_end),
        .row_after_i     (row_after),
        .row_hold_after_i(row_hold_after),
        .valid_i         (runs_valid),
        .hold_none_i     (hold_none),
        .first_run_i     (first_run),
        .pending_i       (pending_q),
        .change_known_i  (known_q),
        .change_time_i   (change_time_q),
        .change_gates_i  (first_gates_q),
        .change_floor_i  (accept_floor_q),
        .accept_time_i   (accept_time_q),
        .hold_advance_i  (hold_advance_i),
        .admin_close_i   (admin_close_i),
        .admin_left_i    (admin_left_i),
        .remain_o        (remain_o),
        .hold_remain_o   (hold_remain_o),
        .hold_limited_o  (hold_limited_o)
    );
  end else begin : g_no_runs
    assign runs_read       = 1'b0;
    assign runs_index      = '0;
    assign remain_o        = '1;
    assign hold_remain_o   = '1;
    assign hold_limited_o  = 1'b0;
    assign windows_known_o = 1'b0;
    assign window_o        = '0;
    assign free_window_o   = '0;

    logic unused_terms;
    assign unused_terms = ^{first_gates_q, slot_open, head_start, restart, open_next, hold_next,
        accept_floor_q, runs_grant, runs_slot_q, runs_pass_end, pass_inside, admin_close_i,
        admin_left_i};
  end

  // STEP PREPARATION
  logic               step_read;
  logic               step_read_slot;
  logic [INDEX_W-1:0] step_read_index;
  logic               step_divide;
  gate_time_t         step_span;

  mtn_gate_step #(
      .N_GATES  (N_GATES),
      .EXTRA_W  (EXTRA_W),
      .DEPTH    (DEPTH),
      .LOOKAHEAD(LOOKAHEAD)
  ) u_step (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .time_bcast_i      (time_bcast_i),
      .clock_i           (clock_i),
      .enable_i          (enable_i),
      .init_done_i       (init_done_o),
      .running_i         (running_o),
      .oper_slot_i       (oper_slot),
      .change_known_i    (known_q),
      .change_time_i     (change_time_q),
      .slot_origin_i     ({slot_q[1].origin, slot_q[0].origin}),
      .slot_cycle_i      (slot_cycle),
      .slot_extension_i  ({slot_q[1].extension, slot_q[0].extension}),
      .slot_span_i       (slot_span),
      .slot_inside_i     (slot_inside),
      .slot_wrap_i       (slot_wrap),
      .divide_o          (step_divide),
      .span_o            (step_span),
      .modulo_busy_i     (modulo_busy),
      .modulo_done_i     (modulo_done),
      .modulo_remainder_i(modulo_remainder),
      .read_valid_o      (step_read),
      .read_slot_o       (step_read_slot),
      .read_index_o      (step_read_index),
      .read_offset_i     (bank_rdata[step_read_slot].offset),
      .read_gates_i      (bank_rdata[step_read_slot].gates),
      .read_extra_i      (bank_rdata[step_read_slot].extra),
      .read_explicit_i   (bank_rdata[step_read_slot].explicit_level),
      .read_level_i      (bank_rdata[step_read_slot].level),
      .step_taken_i      (step_taken),
      .step_busy_o       (step_busy),
      .step_armed_o      (step_armed),
      .step_epoch_o      (step_epoch_q),
      .step_slot_o       (step_slot_q),
      .step_start_o      (step_start_q),
      .step_index_o      (step_low_q),
      .step_gates_o      (step_gates_q),
      .step_extra_o      (step_extra_q),
      .step_level_o      (step_level_q),
      .rise_valid_o      (rise_valid),
      .rise_start_o      (rise_start),
      .rise_lead_o       (rise_lead),
      .rise_place_o      (rise_place)
  );

  // MODULO REQUESTS
  always_comb begin
    modulo_start = 1'b0;
    modulo_factor_only = 1'b0;
    modulo_divisor = slot_q[pend_slot].cycle;
    modulo_factor = slot_q[pend_slot].factor;
    modulo_span = prep_span;
    if (step_divide) begin
      modulo_start = !modulo_busy;
      modulo_divisor = slot_q[step_slot_q].cycle;
      modulo_factor = slot_q[step_slot_q].factor;
      modulo_span = step_span;
    end else if (!prep_abort && !modulo_busy) begin
      if (prep_idle && change_i && change_ok) begin
        modulo_start = 1'b1;
        modulo_factor_only = 1'b1;
        modulo_divisor = admin_cycle_i;
      end else if (prep_divide) begin
        modulo_start = 1'b1;
      end
    end
  end

  // TABLE REQUESTS
  typedef enum logic [1:0] {
    TABLE_IDLE,
    TABLE_READ,
    TABLE_DONE
  } table_e;

  table_e table_q;
  logic   table_from_bank_q;
  logic   table_bank_q;
  logic   table_issue;
  logic   table_wait;
  logic   table_bank_read;

  // The admin RAM serves the pass first, and an oper read waits for a
  // cycle in which the step search leaves its bank free.
  assign table_wait = sweeping_q || (!tbl_oper_i && (pass_active_q || pass_data_q)) ||
      (tbl_oper_i && !tbl_write_i && step_read && (step_read_slot == oper_slot)) ||
      (tbl_oper_i && !tbl_write_i && runs_read && (runs_slot_q == oper_slot));
  assign table_issue = tbl_valid_i && (table_q == TABLE_IDLE) && !table_wait;
  assign table_bank_read = table_issue && tbl_oper_i && !tbl_write_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q           <= TABLE_IDLE;
      table_from_bank_q <= 1'b0;
      table_bank_q      <= 1'b0;
      tbl_done_o        <= 1'b0;
      tbl_refused_o     <= 1'b0;
      tbl_gates_o       <= '0;
      tbl_extra_o       <= '0;
      tbl_interval_o    <= '0;
      tbl_offset_o      <= '0;
    end else begin
      tbl_done_o    <= 1'b0;
      tbl_refused_o <= 1'b0;
      unique case (table_q)
        TABLE_IDLE: begin
          if (table_issue) begin
            table_from_bank_q <= tbl_oper_i;
            table_bank_q      <= oper_slot;
            if (tbl_write_i) begin
              tbl_done_o    <= 1'b1;
              tbl_refused_o <= tbl_oper_i;
              table_q       <= TABLE_DONE;
            end else begin
              table_q <= TABLE_READ;
            end
          end
        end
        TABLE_READ: begin
          tbl_done_o <= 1'b1;
          if (table_from_bank_q) begin
            tbl_gates_o    <= bank_rdata[table_bank_q].gates;
            tbl_extra_o    <= bank_rdata[table_bank_q].extra;
            tbl_interval_o <= bank_rdata[table_bank_q].interval;
            tbl_offset_o   <= bank_rdata[table_bank_q].offset;
          end else begin
            tbl_gates_o    <= admin_rdata.gates;
            tbl_extra_o    <= admin_rdata.extra;
            tbl_interval_o <= admin_rdata.interval;
            tbl_offset_o   <= '0;
          end
          table_q <= TABLE_DONE;
        end
        // One idle cycle lets the requester drop its valid.
        TABLE_DONE: table_q <= TABLE_IDLE;
        default: table_q <= TABLE_IDLE;
      endcase
    end
  end

  // RAM PORTS
  always_comb begin
    admin_en    = 1'b0;
    admin_we    = 1'b0;
    admin_addr  = tbl_entry_i;
    admin_wdata = '{interval: tbl_interval_i, extra: tbl_extra_i, gates: tbl_gates_i};
    if (sweeping_q) begin
      admin_en    = 1'b1;
      admin_we    = 1'b1;
      admin_addr  = sweep_index_q;
      admin_wdata = '0;
    end else if (pass_active_q) begin
      admin_en   = pass_index_q < pass_length_q;
      admin_addr = INDEX_W'(pass_index_q);
    end else if (table_issue && !tbl_oper_i) begin
      admin_en = 1'b1;
      admin_we = tbl_write_i;
    end
  end

  logic walk_slot_q;
  assign walk_entry = bank_rdata[walk_slot_q];

  always_comb begin
    walk_grant = 1'b0;
    runs_grant = 1'b0;
    for (int unsigned b = 0; b < 2; b++) begin
      bank_en[b]    = 1'b0;
      bank_we[b]    = 1'b0;
      bank_addr[b]  = walk_index;
      bank_wdata[b] = pass_entry;
      if (sweeping_q) begin
        bank_en[b]    = 1'b1;
        bank_we[b]    = 1'b1;
        bank_addr[b]  = sweep_index_q;
        bank_wdata[b] = '0;
      end else if (pass_data_q && (pend_slot == 1'(b))) begin
        bank_en[b]   = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = pass_entry_q;
      end else if (step_read && (step_read_slot == 1'(b))) begin
        bank_en[b]   = 1'b1;
        bank_addr[b] = step_read_index;
      end else if (runs_read && (runs_slot_q == 1'(b))) begin
        bank_en[b]   = 1'b1;
        bank_addr[b] = runs_index;
        runs_grant   = 1'b1;
      end else if (table_bank_read && (oper_slot == 1'(b))) begin
        bank_en[b]   = 1'b1;
        bank_addr[b] = tbl_entry_i;
      end else if (walk_read && (walk_slot == 1'(b))) begin
        bank_en[b] = 1'b1;
        walk_grant = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_slot_q <= 1'b0;
    end else if (walk_grant) begin
      walk_slot_q <= walk_slot;
    end
  end

  // CHECKS
  `MTN_ASSERT_NEVER(PassIntoRunningBank, pass_data_q && running_o && (pend_slot == oper_slot),
                    clk_i, rst_ni)
  `MTN_ASSERT_NEVER(WalkIntoPassBank, walk_grant && pass_data_q && (walk_slot == pend_slot), clk_i,
                    rst_ni)
  `MTN_ASSERT_HANDSHAKE(TableHeld, tbl_valid_i, tbl_done_o, {tbl_write_i, tbl_oper_i, tbl_entry_i},
                        clk_i, rst_ni)
  `MTN_COVER(ChangeAccepted, accept_q, clk_i, rst_ni)
  `MTN_COVER(StepArmed, step_armed, clk_i, rst_ni)

endmodule
