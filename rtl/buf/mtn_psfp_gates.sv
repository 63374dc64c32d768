// Stream gates: one gate list engine per gate, interval octet limits and error closes.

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

    // frame check, one cycle after the request
    input  logic                check_valid_i,
    input  logic   [GATE_W-1:0] check_gate_i,
    input  logic   [ LEN_W-1:0] check_sdu_i,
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

  localparam int unsigned EXTRA_W = 4 + OCTETS_W;

  // The filters need the current entry only and no time to the next close,
  // so a short queue of upcoming entries is enough.
  localparam int unsigned GATE_LOOKAHEAD = 2;
  localparam int unsigned LENGTH_W = $clog2(GATE_ENTRIES + 1);

  typedef struct packed {
    logic                ipv_valid;
    class_t              ipv;
    logic [OCTETS_W-1:0] octet_max;
  } extra_t;

  typedef struct packed {
    logic                enable;
    logic                admin_open;
    logic                admin_ipv_valid;
    class_t              admin_ipv;
    logic                invalid_rx_enable;
    logic                octets_enable;
    logic [LENGTH_W-1:0] admin_length;
    logic [31:0]         cycle;
    logic [31:0]         extension;
    psfp_time_t          base;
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

  // GATE ENGINES
  gate_cfg_t  [N_STREAM_GATES-1:0]              cfg_q;
  logic       [N_STREAM_GATES-1:0]              change;
  logic       [N_STREAM_GATES-1:0]              change_error;
  logic       [N_STREAM_GATES-1:0]              pending;
  logic       [N_STREAM_GATES-1:0]              running;
  logic       [N_STREAM_GATES-1:0]              changed;
  logic       [N_STREAM_GATES-1:0]              sched_open;
  extra_t     [N_STREAM_GATES-1:0]              extra;
  logic       [N_STREAM_GATES-1:0][ENTRY_W-1:0] entry;
  psfp_time_t [N_STREAM_GATES-1:0]              change_time;
  logic       [N_STREAM_GATES-1:0]              engine_init_done;
  logic       [N_STREAM_GATES-1:0]              engine_tbl_valid;
  logic       [N_STREAM_GATES-1:0]              engine_tbl_done;
  logic       [N_STREAM_GATES-1:0]              engine_tbl_open;
  extra_t     [N_STREAM_GATES-1:0]              engine_tbl_extra;
  logic       [N_STREAM_GATES-1:0][       31:0] engine_tbl_interval;
  logic       [N_STREAM_GATES-1:0][       31:0] engine_tbl_offset;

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

  for (genvar g = 0; g < N_STREAM_GATES; g++) begin : g_gate
    extra_t admin_extra;
    logic [0:0] open_bits;
    logic [0:0] tbl_gates_read;
    logic [0:0][GATE_REMAIN_W-1:0] remain;
    logic hold;
    logic [GATE_REMAIN_W-1:0] hold_remain;
    logic hold_limited;
    logic windows_known;
    logic [0:0][mtn_pkg::GATE_RUN_W-1:0] window;
    logic [0:0][mtn_pkg::GATE_RUN_W-1:0] free_window;
    psfp_time_t oper_base;
    logic [31:0] oper_cycle;
    logic [31:0] oper_extension;
    logic [LENGTH_W-1:0] oper_length;
    logic refused;

    assign admin_extra = '{
            ipv_valid: cfg_q[g].admin_ipv_valid,
            ipv: cfg_q[g].admin_ipv,
            octet_max: '0
        };
    assign engine_tbl_valid[g] = tbl_valid_i && (tbl_gate_i == GATE_W'(g));

    mtn_gate_list #(
        .N_GATES  (1),
        .EXTRA_W  (EXTRA_W),
        .DEPTH    (GATE_ENTRIES),
        .HOLD_OPS (1'b0),
        .LOOKAHEAD(GATE_LOOKAHEAD),
        .REMAIN   (1'b0)
    ) u_list (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .time_bcast_i     (time_bcast_i),
        .clock_i          (gate_clock),
        .now_margin_i     (now_margin),
        .now_accept_i     (now_accept),
        .enable_i         (cfg_q[g].enable),
        .admin_gates_i    (cfg_q[g].admin_open),
        .admin_extra_i    (admin_extra),
        .admin_base_i     (cfg_q[g].base),
        .admin_cycle_i    (cfg_q[g].cycle),
        .admin_extension_i(cfg_q[g].extension),
        .admin_length_i   (cfg_q[g].admin_length),
        .hold_advance_i   (32'd0),
        .change_i         (change[g]),
        .change_error_o   (change_error[g]),
        .pending_o        (pending[g]),
        .change_time_o    (change_time[g]),
        .changed_o        (changed[g]),
        .running_o        (running[g]),
        .oper_base_o      (oper_base),
        .oper_cycle_o     (oper_cycle),
        .oper_extension_o (oper_extension),
        .oper_length_o    (oper_length),
        .entry_o          (entry[g]),
        .tbl_valid_i      (engine_tbl_valid[g]),
        .tbl_write_i      (tbl_write_i),
        .tbl_oper_i       (tbl_oper_i),
        .tbl_entry_i      (ENTRY_W'(tbl_entry_i)),
        .tbl_gates_i      (tbl_data_i[0]),
        .tbl_extra_i      (extra_t'({tbl_data_i[1], tbl_data_i[6:4], tbl_data_i[64+:OCTETS_W]})),
        .tbl_interval_i   (tbl_data_i[63:32]),
        .tbl_done_o       (engine_tbl_done[g]),
        .tbl_refused_o    (refused),
        .tbl_gates_o      (tbl_gates_read),
        .tbl_extra_o      (engine_tbl_extra[g]),
        .tbl_interval_o   (engine_tbl_interval[g]),
        .tbl_offset_o     (engine_tbl_offset[g]),
        .init_done_o      (engine_init_done[g]),
        /* verilator lint_off PINCONNECTEMPTY */
        .accepted_o       (),
        /* verilator lint_on PINCONNECTEMPTY */
        .open_o           (open_bits),
        .remain_o         (remain),
        .hold_o           (hold),
        .extra_o          (extra[g]),
        .hold_remain_o    (hold_remain),
        .hold_limited_o   (hold_limited),
        .windows_known_o  (windows_known),
        .window_o         (window),
        .free_window_o    (free_window)
    );

    assign sched_open[g] = open_bits[0];
    assign engine_tbl_open[g] = tbl_gates_read[0];

    // The oper copies and the time left are not needed by the filters, and
    // writes to an oper list are refused before they reach the engine.
    logic unused_outputs;
    assign unused_outputs = ^{remain, hold, oper_base, oper_cycle, oper_extension, oper_length,
        refused, hold_remain, hold_limited, windows_known, window, free_window};
  end

  assign init_done_o = &engine_init_done;

  // TABLE RESPONSE
  // Word 0: bit 0 open, bit 1 IPV valid, bits 6:4 IPV. Word 1: interval.
  // Word 2: interval octet maximum. Word 3: start offset of an oper entry.
  always_comb begin
    tbl_done_o               = |engine_tbl_done;
    tbl_data_o               = '0;
    tbl_data_o[0]            = engine_tbl_open[tbl_gate_i];
    tbl_data_o[1]            = engine_tbl_extra[tbl_gate_i].ipv_valid;
    tbl_data_o[6:4]          = engine_tbl_extra[tbl_gate_i].ipv;
    tbl_data_o[63:32]        = engine_tbl_interval[tbl_gate_i];
    tbl_data_o[64+:OCTETS_W] = engine_tbl_extra[tbl_gate_i].octet_max;
    tbl_data_o[127:96]       = engine_tbl_offset[tbl_gate_i];
  end

  // OCTET ACCOUNTING AND ERROR CLOSES
  // The count restarts in the first cycle of every entry, seen as a new entry
  // index or a configuration change, before a frame of that cycle is charged.
  // A time step can land in the entry of the same index in another cycle, so
  // the count also restarts in the step cycle and the next, which covers the
  // engine's registered outputs.
  logic [EPOCH_W-1:0] epoch_q;
  logic               step_seen;
  logic               step_seen_q;

  assign step_seen = (time_bcast_i.now.epoch != epoch_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q     <= '0;
      step_seen_q <= 1'b0;
    end else begin
      epoch_q     <= time_bcast_i.now.epoch;
      step_seen_q <= step_seen;
    end
  end

  logic [N_STREAM_GATES-1:0][ ENTRY_W-1:0] entry_seen_q;
  logic [N_STREAM_GATES-1:0]               running_seen_q;
  logic [N_STREAM_GATES-1:0][OCTETS_W-1:0] left_q;
  logic [N_STREAM_GATES-1:0]               closed_invalid_q;
  logic [N_STREAM_GATES-1:0]               closed_octets_q;
  logic [N_STREAM_GATES-1:0][OCTETS_W-1:0] left;

  for (genvar g = 0; g < N_STREAM_GATES; g++) begin : g_left
    logic entry_start;
    assign entry_start = changed[g] || (entry[g] != entry_seen_q[g]) ||
        (running[g] != running_seen_q[g]) || step_seen || step_seen_q;
    assign left[g] = entry_start ? extra[g].octet_max : left_q[g];
  end

  logic                check_enabled;
  logic                check_open;
  logic                check_limited;
  logic [OCTETS_W-1:0] check_left;
  logic                check_over;
  logic                set_invalid;
  logic                set_octets;

  assign check_enabled = cfg_q[check_gate_i].enable;
  assign check_open = sched_open[check_gate_i] || !check_enabled;
  assign check_limited = check_enabled && (extra[check_gate_i].octet_max != '0);
  assign check_left = left[check_gate_i];
  assign check_over = check_limited && (OCTETS_W'(check_sdu_i) > check_left);

  assign check_fail_o = !check_open || closed_invalid_q[check_gate_i] ||
      closed_octets_q[check_gate_i] || check_over;
  assign check_ipv_valid_o = check_enabled && extra[check_gate_i].ipv_valid;
  assign check_ipv_o = extra[check_gate_i].ipv;

  assign set_invalid = check_valid_i && !check_open && cfg_q[check_gate_i].invalid_rx_enable &&
      !closed_invalid_q[check_gate_i];
  assign set_octets = check_valid_i && check_open && !closed_invalid_q[check_gate_i] &&
      !closed_octets_q[check_gate_i] && check_over && cfg_q[check_gate_i].octets_enable;

  // REGISTER WRITES
  logic reg_write;
  logic [N_STREAM_GATES-1:0] clear_invalid;
  logic [N_STREAM_GATES-1:0] clear_octets;

  assign reg_write = reg_access_i && reg_write_i && reg_in_gates && (reg_addr_i[1:0] == 2'b00);

  always_comb begin
    change        = '0;
    clear_invalid = '0;
    clear_octets  = '0;
    if (reg_write && (reg_field == GATE_COMMAND)) begin
      change[reg_gate]        = reg_wdata_i[0];
      clear_invalid[reg_gate] = reg_wdata_i[1];
      clear_octets[reg_gate]  = reg_wdata_i[2];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q            <= '0;
      entry_seen_q     <= '0;
      running_seen_q   <= '0;
      left_q           <= '0;
      closed_invalid_q <= '0;
      closed_octets_q  <= '0;
    end else begin
      entry_seen_q   <= entry;
      running_seen_q <= running;
      left_q         <= left;
      if (check_valid_i && !check_fail_o && check_limited) begin
        left_q[check_gate_i] <= check_left - OCTETS_W'(check_sdu_i);
      end
      closed_invalid_q <= (closed_invalid_q | (set_invalid ? (N_STREAM_GATES'(1) << check_gate_i) : '0))
          & ~clear_invalid;
      closed_octets_q <= (closed_octets_q | (set_octets ? (N_STREAM_GATES'(1) << check_gate_i) : '0))
          & ~clear_octets;

      if (reg_write) begin
        unique case (reg_field)
          GATE_CONTROL: begin
            cfg_q[reg_gate].enable            <= reg_wdata_i[0];
            cfg_q[reg_gate].admin_open        <= reg_wdata_i[1];
            cfg_q[reg_gate].admin_ipv_valid   <= reg_wdata_i[2];
            cfg_q[reg_gate].admin_ipv         <= reg_wdata_i[6:4];
            cfg_q[reg_gate].invalid_rx_enable <= reg_wdata_i[8];
            cfg_q[reg_gate].octets_enable     <= reg_wdata_i[9];
            cfg_q[reg_gate].admin_length      <= LENGTH_W'(reg_wdata_i[19:16]);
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
        reg_rdata_o[2]     = sched_open[reg_gate] || !cfg_q[reg_gate].enable;
        reg_rdata_o[3]     = cfg_q[reg_gate].enable && extra[reg_gate].ipv_valid;
        reg_rdata_o[6:4]   = extra[reg_gate].ipv;
        reg_rdata_o[8]     = closed_invalid_q[reg_gate];
        reg_rdata_o[9]     = closed_octets_q[reg_gate];
        reg_rdata_o[19:16] = 4'(entry[reg_gate]);
      end
      GATE_CHANGE_NS: begin
        reg_read_only_o = 1'b1;
        reg_rdata_o     = 32'(change_time[reg_gate].ns);
      end
      GATE_CHANGE_SEC_LO: begin
        reg_read_only_o = 1'b1;
        reg_rdata_o     = change_time[reg_gate].sec[31:0];
      end
      GATE_CHANGE_SEC_HI: begin
        reg_read_only_o = 1'b1;
        reg_rdata_o     = 32'(change_time[reg_gate].sec[47:32]);
      end
      default:          reg_hit_o = 1'b0;
    endcase
  end

  // EVENTS
  assign event_invalid_rx_o = set_invalid;
  assign event_octets_o     = set_octets;
  assign event_error_o      = |change_error;

  logic unused_bits;
  assign unused_bits = ^{tbl_entry_i[3], tbl_data_i[127:88], tbl_data_i[31:7], tbl_data_i[3:2]};

  `MTN_COVER(OctetLimitHit, check_valid_i && check_over, clk_i, rst_ni)
  `MTN_COVER(InvalidRxClose, set_invalid, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(TableToMissingGate, tbl_valid_i && (32'(tbl_gate_i) >= N_STREAM_GATES), clk_i,
                    rst_ni)
  `MTN_ASSERT(OneTableDone, tbl_valid_i |-> $onehot0(engine_tbl_done), clk_i, rst_ni)

endmodule
