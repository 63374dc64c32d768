// Stream gates: per-gate state on one shared list engine, judged at each frame's ingress SFD time.

`include "mtn_assert.svh"

module mtn_psfp_gates
  import mtn_pkg::*;
  import mtn_psfp_pkg::*;
#(
    parameter  int unsigned N_STREAM_GATES = 32,
    localparam int unsigned GATE_W         = (N_STREAM_GATES > 1) ? $clog2(N_STREAM_GATES) : 1
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  time_bcast_t time_bcast_i,
    output logic        init_done_o,

    // frame check, two cycles after the request
    input  logic                check_valid_i,
    input  logic   [GATE_W-1:0] check_gate_i,
    input  logic   [ LEN_W-1:0] check_sdu_i,
    input  ts_t                 check_ts_i,
    output logic                check_fail_o,
    output logic                check_ipv_valid_o,
    output class_t              check_ipv_o,

    // one-cycle events
    output logic event_invalid_rx_o,
    output logic event_octets_o,
    output logic event_error_o,

    // registers, decoded by the caller's access cycle
    input  logic        reg_access_i,
    input  logic        reg_write_i,
    input  logic [11:0] reg_addr_i,
    input  logic [31:0] reg_wdata_i,
    output logic        reg_hit_o,
    output logic        reg_read_only_o,
    output logic [31:0] reg_rdata_o,

    // table requests, held until done
    input  logic              tbl_valid_i,
    input  logic              tbl_write_i,
    input  logic              tbl_oper_i,
    input  logic [GATE_W-1:0] tbl_gate_i,
    input  logic [       3:0] tbl_entry_i,
    input  logic [     127:0] tbl_data_i,
    output logic              tbl_done_o,
    output logic [     127:0] tbl_data_o
);

  localparam int unsigned N_UNITS = (N_STREAM_GATES + 1) / 2;
  localparam int unsigned UNIT_W = (N_UNITS > 1) ? $clog2(N_UNITS) : 1;
  localparam int unsigned ROW_W = $clog2(N_STREAM_GATES * GATE_BANKS);
  localparam int unsigned STEP_SETTLE = 3;  // cycles until the step point is formed

  typedef struct packed {
    logic                     enable;
    logic                     admin_open;
    logic                     admin_ipv_valid;
    class_t                   admin_ipv;
    logic                     invalid_rx_enable;
    logic                     octets_enable;
    logic [GATE_LENGTH_W-1:0] admin_length;
    logic [31:0]              cycle;
    logic [31:0]              extension;
    psfp_time_t               base;
  } gate_cfg_t;

  // REGISTER DECODE
  logic [11:0] gate_offset;
  logic [GATE_W-1:0] reg_gate;
  logic [5:0] reg_field;
  logic reg_in_gates;

  assign gate_offset  = reg_addr_i - REG_GATE_BASE;
  assign reg_gate     = GATE_W'(gate_offset[11:6]);
  assign reg_field    = gate_offset[5:0];
  assign reg_in_gates = (reg_addr_i >= REG_GATE_BASE) && (32'(gate_offset[11:6]) < N_STREAM_GATES);

  gate_cfg_t   [N_STREAM_GATES-1:0] cfg_q;
  logic        [N_STREAM_GATES-1:0] enable;
  gate_state_t [N_STREAM_GATES-1:0] admin;

  for (genvar g = 0; g < N_STREAM_GATES; g++) begin : g_cfg
    assign enable[g] = cfg_q[g].enable;
    assign admin[g] = '{
            open: cfg_q[g].admin_open,
            ipv_valid: cfg_q[g].admin_ipv_valid,
            ipv: cfg_q[g].admin_ipv,
            octet_max: '0
        };
  end

  // SHARED TIME TERMS
  mtn_gate_pkg::gate_clock_t gate_clock;
  mtn_gate_pkg::gate_time_t  now_margin;
  mtn_gate_pkg::gate_time_t  now_accept;

  mtn_gate_clock u_clock (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .time_bcast_i(time_bcast_i),
      .clock_o     (gate_clock),
      .now_margin_o(now_margin),
      .now_accept_o(now_accept)
  );

  logic second_q;
  logic second_tick;
  assign second_tick = (time_bcast_i.now.sec[0] != second_q);

  // RAM SWEEP
  logic             sweep_active_q;
  logic [ROW_W-1:0] sweep_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_active_q <= 1'b1;
      sweep_index_q  <= '0;
      second_q       <= 1'b0;
    end else begin
      second_q <= time_bcast_i.now.sec[0];
      if (sweep_active_q) begin
        sweep_index_q <= sweep_index_q + 1'b1;
        if (32'(sweep_index_q) == N_STREAM_GATES * GATE_BANKS - 1) sweep_active_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !sweep_active_q;

  // TIME STEPS
  // Placement starts once the step point is formed, and the placed entries
  // are taken at the step edge. An edge missed because the time ran off its
  // nominal increment is caught one cycle late by the new epoch.
  logic                             step_pending_q;
  logic                             step_active_q;
  logic [$clog2(STEP_SETTLE+1)-1:0] step_settle_q;
  logic                             step_armed_q;
  logic [              EPOCH_W-1:0] step_epoch_q;
  logic                             place_start;
  logic                             step_take;
  logic [              N_UNITS-1:0] unit_busy;

  assign place_start = step_active_q && !step_armed_q && (step_settle_q == '0);
  assign step_take = step_armed_q &&
      ((time_bcast_i.step_pending && gate_clock.step_due) || (time_bcast_i.now.epoch != step_epoch_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_pending_q <= 1'b0;
      step_active_q  <= 1'b0;
      step_settle_q  <= '0;
      step_armed_q   <= 1'b0;
      step_epoch_q   <= '0;
    end else begin
      step_pending_q <= time_bcast_i.step_pending;
      if (step_settle_q != '0) step_settle_q <= step_settle_q - 1'b1;
      if (place_start) step_armed_q <= 1'b1;
      if (time_bcast_i.step_pending && !step_pending_q && !step_active_q) begin
        step_active_q <= 1'b1;
        step_settle_q <= ($clog2(STEP_SETTLE + 1))'(STEP_SETTLE);
        step_epoch_q  <= time_bcast_i.now.epoch;
      end
      if (step_take) begin
        step_active_q <= 1'b0;
        step_armed_q  <= 1'b0;
      end
    end
  end

  // PER-GATE STATE
  logic                                             change_request;
  logic                                             change_start;
  logic                                             change_stop;
  logic          [        GATE_W-1:0]               change_gate;
  logic                                             change_time_valid;
  psfp_time_t                                       change_time;
  logic                                             change_error;

  logic                                             load_valid;
  logic          [        GATE_W-1:0]               load_gate;
  gate_state_t                                      load_state;
  logic          [       ENTRY_W-1:0]               load_index;
  psfp_time_t                                       load_time;
  logic                                             load_first_new;
  logic                                             load_long;
  logic                                             accept_done;
  logic          [        GATE_W-1:0]               accept_gate;
  logic                                             place_valid;
  logic          [        GATE_W-1:0]               place_gate;
  gate_state_t                                      place_state;
  logic          [       ENTRY_W-1:0]               place_index;
  logic                                             place_first_new;

  logic                                             charge_valid;
  logic                                             charge_previous;
  logic                                             charge_step;
  logic                                             charge_step_previous;

  logic          [N_STREAM_GATES-1:0]               running;
  logic          [N_STREAM_GATES-1:0]               pending;
  logic          [N_STREAM_GATES-1:0]               accepted;
  logic          [N_STREAM_GATES-1:0]               bank;
  logic          [N_STREAM_GATES-1:0]               next_valid;
  psfp_time_t    [N_STREAM_GATES-1:0]               next_time;
  logic          [N_STREAM_GATES-1:0]               next_long;
  logic          [N_STREAM_GATES-1:0]               stepped;
  gate_state_t   [N_STREAM_GATES-1:0]               step_state;
  logic          [N_STREAM_GATES-1:0][OCTETS_W-1:0] step_left;
  gate_instant_t [N_STREAM_GATES-1:0]               step_last;
  gate_state_t   [N_STREAM_GATES-1:0]               step_previous;
  logic          [N_STREAM_GATES-1:0]               step_previous_valid;
  logic          [N_STREAM_GATES-1:0][OCTETS_W-1:0] step_previous_left;
  logic          [N_STREAM_GATES-1:0]               refill;
  logic          [N_STREAM_GATES-1:0]               from_place;
  logic          [N_STREAM_GATES-1:0]               placed;
  gate_state_t   [N_STREAM_GATES-1:0]               shown;
  logic          [N_STREAM_GATES-1:0][ ENTRY_W-1:0] index;
  gate_state_t   [N_STREAM_GATES-1:0]               previous;
  logic          [N_STREAM_GATES-1:0]               previous_valid;
  gate_instant_t [N_STREAM_GATES-1:0]               last_change;
  logic          [N_STREAM_GATES-1:0][OCTETS_W-1:0] left;
  logic          [N_STREAM_GATES-1:0][OCTETS_W-1:0] previous_left;

  mtn_psfp_gate_state #(
      .N_STREAM_GATES(N_STREAM_GATES)
  ) u_state (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .clock_i               (gate_clock),
      .second_tick_i         (second_tick),
      .step_take_i           (step_take),
      .placing_i             (step_armed_q),
      .enable_i              (enable),
      .admin_i               (admin),
      .change_start_i        (change_start),
      .change_stop_i         (change_stop),
      .change_gate_i         (change_gate),
      .load_valid_i          (load_valid),
      .load_gate_i           (load_gate),
      .load_state_i          (load_state),
      .load_index_i          (load_index),
      .load_time_i           (load_time),
      .load_first_new_i      (load_first_new),
      .load_long_i           (load_long),
      .accept_valid_i        (accept_done),
      .accept_gate_i         (accept_gate),
      .place_valid_i         (place_valid),
      .place_gate_i          (place_gate),
      .place_state_i         (place_state),
      .place_index_i         (place_index),
      .place_first_new_i     (place_first_new),
      .charge_valid_i        (charge_valid),
      .charge_gate_i         (check_gate_i),
      .charge_previous_i     (charge_previous),
      .charge_step_i         (charge_step),
      .charge_step_previous_i(charge_step_previous),
      .charge_octets_i       (OCTETS_W'(check_sdu_i)),
      .running_o             (running),
      .pending_o             (pending),
      .accepted_o            (accepted),
      .bank_o                (bank),
      .next_valid_o          (next_valid),
      .next_time_o           (next_time),
      .next_long_o           (next_long),
      .refill_o              (refill),
      .from_place_o          (from_place),
      .placed_o              (placed),
      .shown_o               (shown),
      .index_o               (index),
      .previous_o            (previous),
      .previous_valid_o      (previous_valid),
      .last_change_o         (last_change),
      .left_o                (left),
      .previous_left_o       (previous_left),
      .stepped_o             (stepped),
      .step_state_o          (step_state),
      .step_left_o           (step_left),
      .step_last_o           (step_last),
      .step_previous_o       (step_previous),
      .step_previous_valid_o (step_previous_valid),
      .step_previous_left_o  (step_previous_left)
  );

  // CONFIGURATION CHANGES
  logic                         admin_change_re;
  logic            [GATE_W-1:0] admin_change_raddr;
  gate_admin_row_t              admin_rdata;
  logic                         oper_we;
  logic            [ ROW_W-1:0] oper_waddr;
  gate_oper_row_t               oper_wdata;
  logic                         change_oper_we;
  logic            [ ROW_W-1:0] change_oper_waddr;
  gate_oper_row_t               change_oper_wdata;
  logic                         slot_we;
  logic            [ ROW_W-1:0] slot_waddr;
  gate_slot_t                   slot_wdata;
  logic                         pending_we;
  logic            [GATE_W-1:0] pending_waddr;
  gate_pending_t                pending_wdata;
  logic                         accept_valid;
  logic            [GATE_W-1:0] accept_request_gate;
  gate_pending_t                accept_pending;
  logic                         accept_grant;

  mtn_psfp_gate_change #(
      .N_STREAM_GATES(N_STREAM_GATES)
  ) u_change (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .request_i          (change_request),
      .request_gate_i     (reg_gate),
      .admin_cycle_i      (cfg_q[reg_gate].cycle),
      .admin_extension_i  (cfg_q[reg_gate].extension),
      .admin_length_i     (cfg_q[reg_gate].admin_length),
      .admin_base_i       (cfg_q[reg_gate].base),
      .now_margin_i       (now_margin),
      .now_accept_i       (now_accept),
      .enable_i           (enable),
      .pending_i          (pending),
      .bank_i             (bank),
      .step_busy_i        (time_bcast_i.step_pending || step_active_q),
      .init_done_i        (init_done_o),
      .admin_re_o         (admin_change_re),
      .admin_raddr_o      (admin_change_raddr),
      .admin_rdata_i      (admin_rdata),
      .oper_we_o          (change_oper_we),
      .oper_waddr_o       (change_oper_waddr),
      .oper_wdata_o       (change_oper_wdata),
      .slot_we_o          (slot_we),
      .slot_waddr_o       (slot_waddr),
      .slot_wdata_o       (slot_wdata),
      .pending_we_o       (pending_we),
      .pending_waddr_o    (pending_waddr),
      .pending_wdata_o    (pending_wdata),
      .accept_valid_o     (accept_valid),
      .accept_gate_o      (accept_request_gate),
      .accept_pending_o   (accept_pending),
      .accept_grant_i     (accept_grant),
      .start_o            (change_start),
      .stop_o             (change_stop),
      .gate_o             (change_gate),
      .change_time_valid_o(change_time_valid),
      .change_time_o      (change_time),
      .error_o            (change_error)
  );

  assign oper_we    = sweep_active_q || change_oper_we;
  assign oper_waddr = sweep_active_q ? sweep_index_q : change_oper_waddr;
  assign oper_wdata = sweep_active_q ? '0 : change_oper_wdata;

  // STEP PLACEMENT UNITS
  logic            [       N_UNITS-1:0]             unit_valid;
  engine_op_e      [       N_UNITS-1:0]             unit_op;
  logic            [       N_UNITS-1:0][GATE_W-1:0] unit_gate;
  logic            [       N_UNITS-1:0]             unit_bank;
  logic            [       N_UNITS-1:0][      32:0] unit_position;
  logic            [       N_UNITS-1:0]             unit_first_new;
  logic            [       N_UNITS-1:0]             unit_old_pending;
  logic            [       N_UNITS-1:0]             unit_grant;
  logic                                             span_valid;
  logic            [        UNIT_W-1:0]             span_unit;
  gate_step_span_t                                  span;
  psfp_time_t      [N_STREAM_GATES-1:0]             change_time_q;

  for (genvar u = 0; u < N_UNITS; u++) begin : g_unit
    localparam int unsigned FIRST = 2 * u;
    localparam int unsigned OWN = (FIRST + 2 <= N_STREAM_GATES) ? 2 : 1;

    mtn_psfp_gate_place #(
        .N_STREAM_GATES(N_STREAM_GATES),
        .FIRST_GATE    (FIRST),
        .N_OWN         (OWN)
    ) u_place (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .start_i          (place_start),
        .enable_i         (enable[FIRST+:OWN]),
        .req_valid_o      (unit_valid[u]),
        .req_op_o         (unit_op[u]),
        .req_gate_o       (unit_gate[u]),
        .req_bank_o       (unit_bank[u]),
        .req_position_o   (unit_position[u]),
        .req_first_new_o  (unit_first_new[u]),
        .req_old_pending_o(unit_old_pending[u]),
        .grant_i          (unit_grant[u]),
        .span_valid_i     (span_valid && (span_unit == UNIT_W'(u))),
        .span_i           (span),
        .busy_o           (unit_busy[u])
    );
  end

  // LIST ENGINE
  logic             tbl_oper_valid;
  logic             tbl_oper_done;
  gate_oper_entry_t tbl_oper_entry;

  mtn_psfp_gate_engine #(
      .N_STREAM_GATES(N_STREAM_GATES),
      .N_UNITS       (N_UNITS)
  ) u_engine (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (step_take),
      .step_point_i      (gate_clock.step_point),
      .step_at_i         (gate_clock.step_at),
      .refill_i          (refill),
      .from_place_i      (from_place),
      .running_i         (running),
      .accepted_i        (accepted),
      .bank_i            (bank),
      .next_valid_i      (next_valid),
      .next_time_i       (next_time),
      .next_long_i       (next_long),
      .unit_valid_i      (unit_valid),
      .unit_op_i         (unit_op),
      .unit_gate_i       (unit_gate),
      .unit_bank_i       (unit_bank),
      .unit_position_i   (unit_position),
      .unit_first_new_i  (unit_first_new),
      .unit_old_pending_i(unit_old_pending),
      .unit_grant_o      (unit_grant),
      .span_valid_o      (span_valid),
      .span_unit_o       (span_unit),
      .span_o            (span),
      .accept_valid_i    (accept_valid),
      .accept_gate_i     (accept_request_gate),
      .accept_pending_i  (accept_pending),
      .accept_grant_o    (accept_grant),
      .tbl_valid_i       (tbl_oper_valid),
      .tbl_gate_i        (tbl_gate_i),
      .tbl_entry_i       (tbl_entry_i[ENTRY_W-1:0]),
      .tbl_done_o        (tbl_oper_done),
      .tbl_entry_o       (tbl_oper_entry),
      .oper_we_i         (oper_we),
      .oper_waddr_i      (oper_waddr),
      .oper_wdata_i      (oper_wdata),
      .slot_we_i         (slot_we),
      .slot_waddr_i      (slot_waddr),
      .slot_wdata_i      (slot_wdata),
      .pending_we_i      (pending_we),
      .pending_waddr_i   (pending_waddr),
      .pending_wdata_i   (pending_wdata),
      .load_valid_o      (load_valid),
      .load_gate_o       (load_gate),
      .load_state_o      (load_state),
      .load_index_o      (load_index),
      .load_time_o       (load_time),
      .load_first_new_o  (load_first_new),
      .load_long_o       (load_long),
      .accept_done_o     (accept_done),
      .accept_gate_o     (accept_gate),
      .place_valid_o     (place_valid),
      .place_gate_o      (place_gate),
      .place_state_o     (place_state),
      .place_index_o     (place_index),
      .place_first_new_o (place_first_new)
  );

  // ADMIN LISTS
  // A change reads its admin list first, and a table access waits a cycle.
  logic                           admin_re;
  logic              [GATE_W-1:0] admin_raddr;
  logic                           admin_we;
  logic              [GATE_W-1:0] admin_waddr;
  gate_admin_row_t                admin_wdata;
  logic                           tbl_admin_read_q;  // the table's read is out
  gate_admin_row_t                admin_merged;
  gate_admin_entry_t              tbl_written;

  assign tbl_oper_valid = tbl_valid_i && tbl_oper_i && !tbl_write_i;
  assign admin_re = admin_change_re ||
      (tbl_valid_i && !tbl_oper_i && !tbl_admin_read_q && !sweep_active_q);
  assign admin_raddr = admin_change_re ? admin_change_raddr : tbl_gate_i;

  assign tbl_written = '{
          state: '{
              open: tbl_data_i[0],
              ipv_valid: tbl_data_i[1],
              ipv: tbl_data_i[6:4],
              octet_max: tbl_data_i[64+:OCTETS_W]
          },
          interval: tbl_data_i[63:32]
      };

  always_comb begin
    admin_merged = admin_rdata;
    admin_merged[tbl_entry_i[ENTRY_W-1:0]] = tbl_written;
  end

  assign admin_we    = sweep_active_q || (tbl_admin_read_q && tbl_write_i);
  assign admin_waddr = sweep_active_q ? GATE_W'(sweep_index_q) : tbl_gate_i;
  assign admin_wdata = sweep_active_q ? '0 : admin_merged;

  mtn_ram_1r1w #(
      .WIDTH($bits(gate_admin_row_t)),
      .DEPTH(N_STREAM_GATES)
  ) u_admin_ram (
      .clk_i  (clk_i),
      .re_i   (admin_re),
      .raddr_i(admin_raddr),
      .rdata_o(admin_rdata),
      .we_i   (admin_we),
      .waddr_i(admin_waddr),
      .wdata_i(admin_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tbl_admin_read_q <= 1'b0;
    else tbl_admin_read_q <= admin_re && !admin_change_re;
  end

  // TABLE RESPONSE
  // Word 0: bit 0 open, bit 1 IPV valid, bits 6:4 IPV. Word 1: interval.
  // Word 2: interval octet maximum. Word 3: start offset of an oper entry.
  gate_oper_entry_t tbl_entry;

  always_comb begin
    if (tbl_oper_done) begin
      tbl_entry = tbl_oper_entry;
    end else begin
      tbl_entry = '{
          state: admin_rdata[tbl_entry_i[ENTRY_W-1:0]].state,
          interval: admin_rdata[tbl_entry_i[ENTRY_W-1:0]].interval,
          offset: '0
      };
    end
    tbl_done_o               = tbl_oper_done || tbl_admin_read_q;
    tbl_data_o               = '0;
    tbl_data_o[0]            = tbl_entry.state.open;
    tbl_data_o[1]            = tbl_entry.state.ipv_valid;
    tbl_data_o[6:4]          = tbl_entry.state.ipv;
    tbl_data_o[63:32]        = tbl_entry.interval;
    tbl_data_o[64+:OCTETS_W] = tbl_entry.state.octet_max;
    tbl_data_o[127:96]       = tbl_entry.offset;
  end

  // JUDGING A FRAME
  // The frame's SFD time is compared with the gate's last change on the
  // nanoseconds and the low seconds, which is exact while the two are less
  // than half that span apart. The previous state is forgotten long before.
  gate_instant_t check_last;
  logic [LAST_CHANGE_SEC_W-1:0] check_seconds;
  logic check_earlier;
  logic check_other_epoch;
  logic check_before;
  logic check_enabled;
  logic check_previous;
  logic check_step;
  gate_instant_t check_step_last;
  logic [LAST_CHANGE_SEC_W-1:0] check_step_seconds;
  logic check_step_earlier;
  logic check_step_previous;
  gate_state_t check_state;
  logic check_limited;
  logic check_over;
  logic check_open;
  logic set_invalid;
  logic set_octets;
  logic [N_STREAM_GATES-1:0] closed_invalid_q;
  logic [N_STREAM_GATES-1:0] closed_octets_q;

  assign check_last = last_change[check_gate_i];
  assign check_seconds = check_ts_i.sec[LAST_CHANGE_SEC_W-1:0] - check_last.sec;
  assign check_earlier = (check_seconds == '0) ? (check_ts_i.ns < check_last.ns) :
      check_seconds[LAST_CHANGE_SEC_W-1];
  assign check_other_epoch = (check_ts_i.epoch != time_bcast_i.now.epoch);
  assign check_before = previous_valid[check_gate_i] && (check_other_epoch || check_earlier);
  assign check_enabled = enable[check_gate_i];
  assign check_step = check_enabled && running[check_gate_i] && stepped[check_gate_i] &&
      check_other_epoch;
  assign check_previous = check_enabled && running[check_gate_i] && check_before && !check_step;

  // An SFD of the old epoch is compared with the last change ahead of the
  // step, on the time before the step.
  assign check_step_last = step_last[check_gate_i];
  assign check_step_seconds = check_ts_i.sec[LAST_CHANGE_SEC_W-1:0] - check_step_last.sec;
  assign check_step_earlier = (check_step_seconds == '0) ? (check_ts_i.ns < check_step_last.ns) :
      check_step_seconds[LAST_CHANGE_SEC_W-1];
  assign check_step_previous = check_step && step_previous_valid[check_gate_i] &&
      check_step_earlier;

  always_comb begin
    if (check_step_previous) check_state = step_previous[check_gate_i];
    else if (check_step) check_state = step_state[check_gate_i];
    else if (check_previous) check_state = previous[check_gate_i];
    else check_state = shown[check_gate_i];
  end
  assign check_open = check_state.open || !check_enabled;
  assign check_limited = check_enabled && (check_state.octet_max != '0);
  // Both octet compares are formed ahead of the choice of entry.
  assign check_over = check_limited &&
      (check_step_previous ? (OCTETS_W'(check_sdu_i) > step_previous_left[check_gate_i]) :
       check_step ? (OCTETS_W'(check_sdu_i) > step_left[check_gate_i]) :
       check_previous ? (OCTETS_W'(check_sdu_i) > previous_left[check_gate_i]) :
                        (OCTETS_W'(check_sdu_i) > left[check_gate_i]));

  assign check_fail_o = !check_open || closed_invalid_q[check_gate_i] ||
      closed_octets_q[check_gate_i] || check_over;
  assign check_ipv_valid_o = check_enabled && check_state.ipv_valid;
  assign check_ipv_o = check_state.ipv;

  assign charge_valid = check_valid_i && !check_fail_o && check_limited;
  assign charge_previous = check_previous;
  assign charge_step = check_step;
  assign charge_step_previous = check_step_previous;

  assign set_invalid = check_valid_i && !check_open && cfg_q[check_gate_i].invalid_rx_enable &&
      !closed_invalid_q[check_gate_i];
  assign set_octets = check_valid_i && check_open && !closed_invalid_q[check_gate_i] &&
      !closed_octets_q[check_gate_i] && check_over && cfg_q[check_gate_i].octets_enable;

  // REGISTER WRITES
  logic reg_write;
  logic [N_STREAM_GATES-1:0] clear_invalid;
  logic [N_STREAM_GATES-1:0] clear_octets;

  assign reg_write = reg_access_i && reg_write_i && reg_in_gates && (reg_addr_i[1:0] == 2'b00);
  assign change_request = reg_write && (reg_field == GATE_COMMAND) && reg_wdata_i[0];

  always_comb begin
    clear_invalid = '0;
    clear_octets  = '0;
    if (reg_write && (reg_field == GATE_COMMAND)) begin
      clear_invalid[reg_gate] = reg_wdata_i[1];
      clear_octets[reg_gate]  = reg_wdata_i[2];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q            <= '0;
      closed_invalid_q <= '0;
      closed_octets_q  <= '0;
      change_time_q    <= '0;
    end else begin
      closed_invalid_q <= (closed_invalid_q | (set_invalid ? (N_STREAM_GATES'(1) << check_gate_i) : '0))
          & ~clear_invalid;
      closed_octets_q <= (closed_octets_q | (set_octets ? (N_STREAM_GATES'(1) << check_gate_i) : '0))
          & ~clear_octets;
      if (change_time_valid) change_time_q[change_gate] <= change_time;

      if (reg_write) begin
        unique case (reg_field)
          GATE_CONTROL: begin
            cfg_q[reg_gate].enable            <= reg_wdata_i[0];
            cfg_q[reg_gate].admin_open        <= reg_wdata_i[1];
            cfg_q[reg_gate].admin_ipv_valid   <= reg_wdata_i[2];
            cfg_q[reg_gate].admin_ipv         <= reg_wdata_i[6:4];
            cfg_q[reg_gate].invalid_rx_enable <= reg_wdata_i[8];
            cfg_q[reg_gate].octets_enable     <= reg_wdata_i[9];
            cfg_q[reg_gate].admin_length      <= GATE_LENGTH_W'(reg_wdata_i[19:16]);
          end
          GATE_CYCLE:       cfg_q[reg_gate].cycle <= reg_wdata_i;
          GATE_EXTENSION:   cfg_q[reg_gate].extension <= reg_wdata_i;
          GATE_BASE_NS:     cfg_q[reg_gate].base.ns <= reg_wdata_i[29:0];
          GATE_BASE_SEC_LO: cfg_q[reg_gate].base.sec[31:0] <= reg_wdata_i;
          GATE_BASE_SEC_HI: cfg_q[reg_gate].base.sec[47:32] <= reg_wdata_i[15:0];
          default:          ;
        endcase
      end
    end
  end

  // REGISTER READS
  always_comb begin
    reg_hit_o       = reg_in_gates;
    reg_read_only_o = 1'b0;
    reg_rdata_o     = '0;
    unique case (reg_field)
      GATE_CONTROL: begin
        reg_rdata_o[0]     = cfg_q[reg_gate].enable;
        reg_rdata_o[1]     = cfg_q[reg_gate].admin_open;
        reg_rdata_o[2]     = cfg_q[reg_gate].admin_ipv_valid;
        reg_rdata_o[6:4]   = cfg_q[reg_gate].admin_ipv;
        reg_rdata_o[8]     = cfg_q[reg_gate].invalid_rx_enable;
        reg_rdata_o[9]     = cfg_q[reg_gate].octets_enable;
        reg_rdata_o[19:16] = 4'(cfg_q[reg_gate].admin_length);
      end
      GATE_CYCLE:       reg_rdata_o = cfg_q[reg_gate].cycle;
      GATE_EXTENSION:   reg_rdata_o = cfg_q[reg_gate].extension;
      GATE_BASE_NS:     reg_rdata_o = 32'(cfg_q[reg_gate].base.ns);
      GATE_BASE_SEC_LO: reg_rdata_o = cfg_q[reg_gate].base.sec[31:0];
      GATE_BASE_SEC_HI: reg_rdata_o = 32'(cfg_q[reg_gate].base.sec[47:32]);
      GATE_COMMAND:     reg_rdata_o = '0;
      GATE_STATUS: begin
        reg_read_only_o    = 1'b1;
        reg_rdata_o[0]     = running[reg_gate];
        reg_rdata_o[1]     = pending[reg_gate];
        reg_rdata_o[2]     = shown[reg_gate].open || !enable[reg_gate];
        reg_rdata_o[3]     = enable[reg_gate] && shown[reg_gate].ipv_valid;
        reg_rdata_o[6:4]   = shown[reg_gate].ipv;
        reg_rdata_o[8]     = closed_invalid_q[reg_gate];
        reg_rdata_o[9]     = closed_octets_q[reg_gate];
        reg_rdata_o[19:16] = 4'(index[reg_gate]);
      end
      GATE_CHANGE_NS: begin
        reg_read_only_o = 1'b1;
        reg_rdata_o     = 32'(change_time_q[reg_gate].ns);
      end
      GATE_CHANGE_SEC_LO: begin
        reg_read_only_o = 1'b1;
        reg_rdata_o     = change_time_q[reg_gate].sec[31:0];
      end
      GATE_CHANGE_SEC_HI: begin
        reg_read_only_o = 1'b1;
        reg_rdata_o     = 32'(change_time_q[reg_gate].sec[47:32]);
      end
      default:          reg_hit_o = 1'b0;
    endcase
  end

  // EVENTS
  assign event_invalid_rx_o = set_invalid;
  assign event_octets_o     = set_octets;
  assign event_error_o      = change_error;

  logic unused_bits;
  assign unused_bits = ^{tbl_entry_i[3], tbl_data_i[127:88], tbl_data_i[31:7], tbl_data_i[3:2],
      check_ts_i.sec[15:LAST_CHANGE_SEC_W], gate_clock.far_time, gate_clock.far_sec_next,
      gate_clock.far_fraction, gate_clock.later_time, gate_clock.later_fraction,
      gate_clock.step_sum, gate_clock.step_down};

  // INVARIANTS
  // Outside the step lead a running gate always holds its prefetched entry,
  // but for the refills that the engine serves after each change.
  localparam int unsigned REFILL_BOUND = N_STREAM_GATES + GATE_REFILL_CYCLES +
      (N_STREAM_GATES + GATE_RESERVE_CYCLES - 2) / (GATE_RESERVE_CYCLES - 1);

  for (genvar g = 0; g < N_STREAM_GATES; g++) begin : g_check
    `MTN_ASSERT(PrefetchRefilled,
                (enable[g] && running[g] && !next_valid[g] && !step_active_q)
                |-> ##[0:REFILL_BOUND] (next_valid[g] || !enable[g] || step_active_q),
                clk_i, rst_ni)
  end

  // Only a running gate must be placed. A step pending as reset ends can
  // come at once, while the units still walk gates that are all disabled.
  `MTN_ASSERT_NEVER(StepBeforePlaced, step_take && (|(enable & running & ~placed)), clk_i, rst_ni)
  `MTN_COVER(StepWhileWalking, step_take && (|unit_busy), clk_i, rst_ni)
  `MTN_ASSERT_NEVER(TableToMissingGate, tbl_valid_i && (32'(tbl_gate_i) >= N_STREAM_GATES), clk_i,
                    rst_ni)
  `MTN_ASSERT_NEVER(OperWriteFromTable, tbl_valid_i && tbl_oper_i && tbl_write_i, clk_i, rst_ni)
  `MTN_COVER(OctetLimitHit, check_valid_i && check_over, clk_i, rst_ni)
  `MTN_COVER(InvalidRxClose, set_invalid, clk_i, rst_ni)
  `MTN_COVER(JudgedByPrevious, check_valid_i && check_previous, clk_i, rst_ni)
  `MTN_COVER(JudgedByStep, check_valid_i && check_step, clk_i, rst_ni)

endmodule
