// Per-stream filtering and policing against a model of SDU filters, stream gates and flow meters.

`timescale 1ns / 1ps

module tb_psfp #(
    parameter string       NAME      = "tb_psfp",
    parameter int unsigned N_STREAMS = 64,
    parameter int unsigned N_GATES   = 32,
    parameter int unsigned N_METERS  = 16,
    parameter int unsigned AGE_W     = 18,         // idle time counts up to 2^17 cycles
    parameter bit          STEP_ENDS = 1'b0        // run the step-before-entry-end case alone
);
  import mtn_pkg::*;

  localparam realtime PERIOD = 2.7778ns;
  localparam longint unsigned AGE_LIMIT = 64'd1 << (AGE_W - 1);
  localparam int unsigned FRAC = 20;  // token fraction bits
  localparam int unsigned LATENCY = 4;

  // Tables and registers, as specified
  localparam logic [7:0] TABLE_FILTER = 8'h18;
  localparam logic [7:0] TABLE_METER = 8'h19;
  localparam logic [7:0] TABLE_GATE = 8'h1A;
  localparam logic [11:0] STATUS = 12'h000;
  localparam logic [11:0] GEOMETRY = 12'h004;
  localparam logic [11:0] EVENTS = 12'h008;
  localparam logic [11:0] METERS = 12'h00C;
  localparam logic [11:0] GATE_BASE = 12'h100;
  localparam logic [11:0] GATE_STRIDE = 12'h040;
  localparam logic [11:0] G_CONTROL = 12'h00;
  localparam logic [11:0] G_CYCLE = 12'h04;
  localparam logic [11:0] G_EXTENSION = 12'h08;
  localparam logic [11:0] G_BASE_NS = 12'h0C;
  localparam logic [11:0] G_BASE_SEC_LO = 12'h10;
  localparam logic [11:0] G_BASE_SEC_HI = 12'h14;
  localparam logic [11:0] G_COMMAND = 12'h18;
  localparam logic [11:0] G_STATUS = 12'h1C;

  logic        clk;
  logic        rst_n;
  time_bcast_t bcast;
  reg_req_t    reg_req;
  reg_rsp_t    reg_rsp;
  tbl_req_t    tbl_req;
  tbl_rsp_t    tbl_rsp;
  logic        init_done;
  logic        req_valid;
  psfp_req_t   req;
  logic        res_valid;
  psfp_res_t   res;
  logic        irq;
  int unsigned errors;
  int unsigned checked;

  mtn_psfp #(
      .N_LINE_PORTS  (10),
      .N_STREAMS     (N_STREAMS),
      .N_STREAM_GATES(N_GATES),
      .N_METERS      (N_METERS),
      .METER_AGE_W   (AGE_W)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .time_bcast_i(bcast),
      .reg_req_i   (reg_req),
      .reg_rsp_o   (reg_rsp),
      .tbl_req_i   (tbl_req),
      .tbl_rsp_o   (tbl_rsp),
      .init_done_o (init_done),
      .req_valid_i (req_valid),
      .req_i       (req),
      .res_valid_o (res_valid),
      .res_o       (res),
      .irq_o       (irq)
  );

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = !clk;
  end

  initial begin
    #50ms;
    $fatal(1, "watchdog: test did not finish");
  end

  // PTP TIME
  // Master time in ns and 2^-32 ns, one 360 MHz period per cycle.
  localparam longint unsigned INCR_NS = 2;
  localparam logic [31:0] INCR_FRAC = 32'hC71C71C7;
  longint unsigned time_ns;
  logic [31:0] time_frac;
  longint unsigned cycle;

  // A step is applied at the first edge whose result reaches step_at, as the
  // time unit does, and advances the epoch.
  bit step_pending;
  bit step_negative;
  longint unsigned step_at_ns;
  longint unsigned step_offset_ns;
  logic [EPOCH_W-1:0] epoch;

  always @(posedge clk) begin
    longint unsigned next;
    logic [32:0] frac;
    frac = 33'(time_frac) + 33'(INCR_FRAC);
    next = time_ns + INCR_NS + longint'(frac[32]);
    if (step_pending && (next >= step_at_ns)) begin
      for (int unsigned g = 0; g < N_GATES; g++) begin
        before_step[g] = gate_at(g, time_ns);
        before_step_earlier[g] = gate_earlier(g, before_step[g], before_step_change[g]);
      end
      generation++;
      stepped = 1'b1;
      step_point = step_negative ? step_at_ns - step_offset_ns : step_at_ns + step_offset_ns;
      next = step_negative ? next - step_offset_ns : next + step_offset_ns;
      epoch <= epoch + 1'b1;
      step_pending <= 1'b0;
    end
    time_ns <= next;
    time_frac <= frac[31:0];
    cycle <= cycle + 1;
  end

  always_comb begin
    bcast = '0;
    bcast.now.epoch = epoch;
    bcast.now.sec = SEC_W'(time_ns / 1_000_000_000);
    bcast.now.ns = NS_W'(time_ns % 1_000_000_000);
    bcast.now.frac = time_frac;
    bcast.step_pending = step_pending;
    bcast.step_at_sec = SEC_W'(step_at_ns / 1_000_000_000);
    bcast.step_at_ns = NS_W'(step_at_ns % 1_000_000_000);
    bcast.step_negative = step_negative;
    bcast.step_sec = SEC_W'(step_offset_ns / 1_000_000_000);
    bcast.step_ns = NS_W'(step_offset_ns % 1_000_000_000);
  end

  // MODEL
  typedef struct {
    longint unsigned c;
    longint unsigned e;
    bit mark_red;
    longint unsigned last;
    longint unsigned cir;
    longint unsigned eir;
    longint unsigned cbs;
    longint unsigned ebs;
    bit coupled;
    bit aware;
    bit drop_yellow;
    bit mark_red_enable;
  } meter_model_t;

  typedef struct {
    int unsigned max_sdu;
    bit block_enable;
    bit blocked;
    int unsigned gate;
    bit meter_enable;
    int unsigned meter;
    int unsigned matching;
    int unsigned passing;
    int unsigned sdu_fail;
    int unsigned gate_fail;
    int unsigned red;
  } filter_model_t;

  typedef struct {
    bit open;
    bit ipv_valid;
    int unsigned ipv;
    longint unsigned octet_max;
    longint unsigned interval;
  } gate_entry_t;

  typedef struct {
    bit enable;
    bit admin_open;
    bit admin_ipv_valid;
    int unsigned admin_ipv;
    bit invalid_rx_enable;
    bit octets_enable;
    bit running;
    longint unsigned origin;  // change time, ns
    longint unsigned cycle_ns;
    int unsigned length;
    gate_entry_t list[8];
    bit closed_invalid;
    bit closed_octets;
  } gate_model_t;

  // Gate state at one instant
  typedef struct {
    bit open;
    bit ipv_valid;
    int unsigned ipv;
    bit limited;
    longint occurrence;
    longint unsigned octet_max;
    longint unsigned margin;  // ns to the nearest change of state
    int entry;
    longint unsigned start;  // start of the entry, the gate's last change
    longint unsigned finish;  // the next change
    longint key;  // entry occurrence and step generation, which own the octets left
  } gate_view_t;

  meter_model_t  meters [ N_METERS];
  filter_model_t filters[N_STREAMS];
  gate_model_t   gates  [  N_GATES];
  longint unsigned octets_left[N_GATES][longint];

  // Every time step is a change of every gate, taken at the step point, and
  // restarts the octets left.
  bit stepped;
  longint unsigned step_point;
  longint generation;
  gate_view_t before_step[N_GATES];
  gate_view_t before_step_earlier[N_GATES];  // the state before the last change ahead of the step
  longint unsigned before_step_change[N_GATES];

  // The state of a gate at time t (ns) by the rules of the gate control list
  function automatic gate_view_t gate_at(int unsigned g, longint unsigned t);
    gate_view_t view;
    longint unsigned position;
    longint unsigned start;
    longint unsigned stop;
    view = '{
        open: 1'b1,
        ipv_valid: 1'b0,
        ipv: 0,
        limited: 1'b0,
        occurrence: -1,
        octet_max: 0,
        margin: 64'd1 << 40,
        entry: -1,
        start: 0,
        finish: 64'd1 << 62,
        key: -1
    };
    if (!gates[g].enable) return view;
    view.open = gates[g].admin_open;
    view.ipv_valid = gates[g].admin_ipv_valid;
    view.ipv = gates[g].admin_ipv;
    if (!gates[g].running) return view;
    if (t < gates[g].origin) begin
      view.margin = gates[g].origin - t;
      view.finish = gates[g].origin;
      return view;
    end
    position = (t - gates[g].origin) % gates[g].cycle_ns;
    start = 0;
    for (int unsigned k = 0; k < gates[g].length; k++) begin
      stop = start + gates[g].list[k].interval;
      if ((k == gates[g].length - 1) || (stop > gates[g].cycle_ns)) stop = gates[g].cycle_ns;
      if (position < stop) begin
        view.open = gates[g].list[k].open;
        view.ipv_valid = gates[g].list[k].ipv_valid;
        view.ipv = gates[g].list[k].ipv;
        view.octet_max = gates[g].list[k].octet_max;
        view.limited = (view.octet_max != 0);
        view.occurrence = ((t - gates[g].origin) / gates[g].cycle_ns) * 16 + k;
        view.margin = ((position - start) < (stop - position)) ? position - start : stop - position;
        view.entry = k;
        view.start = t - position + start;
        view.finish = t - position + stop;
        view.key = (generation <<< 58) + view.occurrence;
        return view;
      end
      start = stop;
    end
    return view;
  endfunction

  // The state before the change that started the current state, and the
  // time of that change
  function automatic gate_view_t gate_earlier(int unsigned g, gate_view_t current,
                                              output longint unsigned last_change);
    gate_view_t earlier;
    last_change = current.start;
    if (stepped && (step_point >= current.start)) begin
      last_change = step_point;
      earlier = before_step[g];
    end else if (current.start == gates[g].origin) begin
      earlier = current;
      earlier.open = gates[g].admin_open;
      earlier.ipv_valid = gates[g].admin_ipv_valid;
      earlier.ipv = gates[g].admin_ipv;
      earlier.octet_max = 0;
      earlier.limited = 1'b0;
      earlier.key = -1;
    end else begin
      earlier = gate_at(g, current.start - 1);
    end
    return earlier;
  endfunction

  // The state that judges a frame checked at t_check whose SFD was at ts.
  // An SFD of another step epoch is judged on the time before the step, by
  // the state at the step edge or, when it came before the last change
  // ahead of the step, by the state before that change. Otherwise the SFD
  // is judged by the state before the gate's last change when it came
  // before it, and by the current state after it.
  function automatic gate_view_t gate_judged(int unsigned g, longint unsigned t_check,
                                             longint unsigned ts, logic [EPOCH_W-1:0] ts_epoch);
    gate_view_t current;
    gate_view_t earlier;
    longint unsigned last_change;
    current = gate_at(g, t_check);
    if (!gates[g].enable || !gates[g].running || (t_check < gates[g].origin)) return current;
    if (stepped && (ts_epoch != epoch)) begin
      if (before_step[g].entry >= 0 && ts < before_step_change[g]) return before_step_earlier[g];
      return before_step[g];
    end
    earlier = gate_earlier(g, current, last_change);
    if ((ts_epoch != epoch) || (ts < last_change)) return earlier;
    return current;
  endfunction

  typedef struct {
    longint unsigned due;
    psfp_res_t res;
    int unsigned stream;
    bit collect;  // result kept for a later check instead of compared
    longint unsigned check_ns;
    longint unsigned sfd_ns;
    logic [EPOCH_W-1:0] sfd_epoch;
  } expect_t;

  expect_t expected[$];
  psfp_res_t observed[$];
  bit collect;
  int unsigned outcomes[4];  // passed green, passed yellow, dropped before the meter, meter drops

  // Refill of a meter by the standard's rules over dt cycles
  function automatic void refill(int unsigned m, longint unsigned dt);
    longint unsigned c_fill;
    longint unsigned overflow;
    longint unsigned e_fill;
    c_fill   = meters[m].c + meters[m].cir * dt;
    overflow = 0;
    if (c_fill > (meters[m].cbs << FRAC)) begin
      overflow = c_fill - (meters[m].cbs << FRAC);
      c_fill   = meters[m].cbs << FRAC;
    end
    meters[m].c = c_fill;
    e_fill = meters[m].e + meters[m].eir * dt + (meters[m].coupled ? overflow : 0);
    if (e_fill > (meters[m].ebs << FRAC)) e_fill = meters[m].ebs << FRAC;
    meters[m].e = e_fill;
  endfunction

  function automatic psfp_res_t model(int unsigned stream, int unsigned length, bit dei,
                                      longint unsigned at, longint unsigned at_ns,
                                      longint unsigned ts, logic [EPOCH_W-1:0] ts_epoch);
    psfp_res_t result;
    int unsigned sdu;
    int unsigned g;
    bit pass;
    gate_view_t view;
    bit over;
    result = '0;
    result.drop = DROP_NONE;
    sdu = length - 12;
    g = filters[stream].gate;
    view = gate_judged(g, at_ns, ts, ts_epoch);
    if (view.limited && !octets_left[g].exists(view.key)) octets_left[g][view.key] = view.octet_max;
    over = view.limited && (sdu > octets_left[g][view.key]);
    filters[stream].matching++;
    pass = 1'b0;
    if (filters[stream].blocked ||
        ((filters[stream].max_sdu != 0) && (sdu > filters[stream].max_sdu))) begin
      if (filters[stream].block_enable) filters[stream].blocked = 1'b1;
      filters[stream].sdu_fail++;
      result.drop = DROP_SDU;
    end else if (!view.open || gates[g].closed_invalid || gates[g].closed_octets || over) begin
      if (!view.open && gates[g].invalid_rx_enable) gates[g].closed_invalid = 1'b1;
      if (view.open && over && gates[g].octets_enable && !gates[g].closed_invalid) begin
        gates[g].closed_octets = 1'b1;
      end
      filters[stream].gate_fail++;
      result.drop = DROP_STREAM_GATE;
    end else begin
      filters[stream].passing++;
      if (view.limited) octets_left[g][view.key] -= sdu;
      pass = 1'b1;
      result.ipv_valid = view.ipv_valid;
      result.ipv = class_t'(view.ipv);
    end
    if (filters[stream].meter_enable) begin
      int unsigned m;
      longint unsigned dt;
      longint unsigned tokens;
      m  = filters[stream].meter;
      dt = at - meters[m].last;
      if (dt > AGE_LIMIT) dt = AGE_LIMIT;
      meters[m].last = at;
      refill(m, dt);
      tokens = longint'(length + 4) << FRAC;
      if (pass) begin
        if (meters[m].mark_red) begin
          result.drop = DROP_METER;
        end else if (!(meters[m].aware && dei) && (meters[m].c >= tokens)) begin
          meters[m].c -= tokens;
        end else if (meters[m].e >= tokens) begin
          meters[m].e -= tokens;
          if (meters[m].drop_yellow) result.drop = DROP_METER;
          else result.drop_eligible = 1'b1;
        end else begin
          result.drop = DROP_METER;
          if (meters[m].mark_red_enable) meters[m].mark_red = 1'b1;
        end
        if (result.drop == DROP_METER) begin
          filters[stream].red++;
          result.ipv_valid = 1'b0;
        end
      end
    end
    if (!result.ipv_valid) result.ipv = '0;
    return result;
  endfunction

  // DRIVERS
  // Accesses wait for their answer without a limit
  localparam longint unsigned REG_ANSWER_LIMIT = 64'hFFFF_FFFF_FFFF_FFFF;
  localparam longint unsigned TABLE_ANSWER_LIMIT = 64'hFFFF_FFFF_FFFF_FFFF;

  function automatic logic [3:0] access_strobe();
    return 4'hF;
  endfunction

  task automatic table_slot();
    @(negedge clk);
  endtask

  task automatic end_table_request();
    tbl_req.valid = 1'b0;
  endtask

`include "reg_table_access.svh"

  task automatic write_filter(input int unsigned stream, input bit clear);
    logic [255:0] data;
    tbl_rsp_t rsp;
    data = '0;
    data[15:0] = 16'(filters[stream].max_sdu);
    data[16] = filters[stream].block_enable;
    data[17] = filters[stream].blocked;
    data[31] = clear;
    data[39:32] = 8'(filters[stream].gate);
    data[47:40] = 8'(filters[stream].meter);
    data[48] = filters[stream].meter_enable;
    table_cmd(TABLE_FILTER, TBL_OP_WRITE, stream, data, rsp);
    if (rsp.status != TBL_OK) begin
      $error("filter %0d write status %0d", stream, rsp.status);
      errors++;
    end
    if (clear) begin
      filters[stream].matching = 0;
      filters[stream].passing = 0;
      filters[stream].sdu_fail = 0;
      filters[stream].gate_fail = 0;
      filters[stream].red = 0;
    end
  endtask

  task automatic write_meter(input int unsigned m);
    logic [255:0] data;
    tbl_rsp_t rsp;
    data = '0;
    data[23:0] = 24'(meters[m].cir);
    data[55:32] = 24'(meters[m].eir);
    data[83:64] = 20'(meters[m].cbs);
    data[115:96] = 20'(meters[m].ebs);
    data[128] = meters[m].coupled;
    data[129] = meters[m].aware;
    data[130] = meters[m].drop_yellow;
    data[131] = meters[m].mark_red_enable;
    data[132] = meters[m].mark_red;
    table_cmd(TABLE_METER, TBL_OP_WRITE, m, data, rsp);
    if (rsp.status != TBL_OK) begin
      $error("meter %0d write status %0d", m, rsp.status);
      errors++;
    end
    // a write fills both buckets
    meters[m].c = meters[m].cbs << FRAC;
    meters[m].e = meters[m].ebs << FRAC;
    meters[m].last = cycle;
  endtask

  task automatic check_filter(input int unsigned stream);
    tbl_rsp_t rsp;
    table_cmd(TABLE_FILTER, TBL_OP_READ, stream, '0, rsp);
    if ((rsp.status != TBL_OK) || (rsp.data[15:0] != 16'(filters[stream].max_sdu)) ||
        (rsp.data[17] != filters[stream].blocked) ||
        (rsp.data[95:64] != filters[stream].matching) ||
        (rsp.data[127:96] != filters[stream].passing) ||
        (rsp.data[159:128] != filters[stream].sdu_fail) ||
        (rsp.data[191:160] != filters[stream].gate_fail) ||
        (rsp.data[223:192] != filters[stream].red)) begin
      $error(
          "filter %0d read: status %0d blocked %0b counts %0d %0d %0d %0d %0d, expected %0b %0d %0d %0d %0d %0d",
          stream, rsp.status, rsp.data[17], rsp.data[95:64], rsp.data[127:96], rsp.data[159:128],
          rsp.data[191:160], rsp.data[223:192], filters[stream].blocked, filters[stream].matching,
          filters[stream].passing, filters[stream].sdu_fail, filters[stream].gate_fail,
          filters[stream].red);
      errors++;
    end
  endtask

  // Tokens read back in bytes with 12 fraction bits
  task automatic check_meter(input int unsigned m);
    tbl_rsp_t rsp;
    table_cmd(TABLE_METER, TBL_OP_READ, m, '0, rsp);
    if ((rsp.status != TBL_OK) || (rsp.data[23:0] != 24'(meters[m].cir)) ||
        (rsp.data[132] != meters[m].mark_red) ||
        (rsp.data[191:160] != 32'(meters[m].c >> (FRAC - 12))) ||
        (rsp.data[223:192] != 32'(meters[m].e >> (FRAC - 12)))) begin
      $error("meter %0d read: mark red %0b tokens %0d %0d, expected %0b %0d %0d", m, rsp.data[132],
             rsp.data[191:160], rsp.data[223:192], meters[m].mark_red, meters[m].c >> (FRAC - 12),
             meters[m].e >> (FRAC - 12));
      errors++;
    end
  endtask

  // Master time k cycles after the present one
  function automatic longint unsigned time_ahead(int unsigned k);
    return time_ns + INCR_NS * k + ((longint'(time_frac) + longint'(INCR_FRAC) * k) >> 32);
  endfunction

  // Time at which the gate is checked, two cycles after the request, which
  // is presented in the next cycle
  function automatic longint unsigned check_ns();
    return time_ahead(3);
  endfunction

  // MASTER TIME OF PAST CYCLES
  // A frame's SFD time is the master time of the cycle in which its SFD
  // crossed the wire, in the epoch of that cycle.
  localparam int unsigned HISTORY = 16384;  // cycles, beyond the longest frame and commit wait
  longint unsigned history_ns[HISTORY];
  logic [EPOCH_W-1:0] history_epoch[HISTORY];

  always @(negedge clk) begin
    history_ns[cycle%HISTORY] = time_ns;
    history_epoch[cycle%HISTORY] = epoch;
  end

  // Wire time from the SFD to the last byte at 1 or 10 Gb/s, with the FCS
  // and the preamble of the next frame, plus the wait for a write slot and
  // commit, up to the 6.5 us that the shortest stream gate interval allows
  function automatic longint unsigned sfd_lead_ns(int unsigned length);
    longint unsigned wire_ns;
    longint unsigned wait_ns;
    wire_ns = ($urandom_range(3) == 0) ? (longint'(length) + 12) * 8 / 10 : (longint'(length) + 12) * 8;
    wait_ns = ($urandom_range(2) == 0) ? $urandom_range(6500, 400) : $urandom_range(400, 40);
    return wire_ns + wait_ns;
  endfunction

  int unsigned sfd_cycles_seen[4];  // SFD lead in cycles: below 1,000, 3,000, 6,000 and above

  // One request in the coming cycle with an SFD time in the past
  task automatic send(input int unsigned stream, input int unsigned length, input bit dei);
    longint unsigned lead;
    lead = sfd_lead_ns(length) * 9 / 25 + 2;
    if (lead >= cycle) lead = cycle - 1;
    if (lead < 1000) sfd_cycles_seen[0]++;
    else if (lead < 3000) sfd_cycles_seen[1]++;
    else if (lead < 6000) sfd_cycles_seen[2]++;
    else sfd_cycles_seen[3]++;
    send_sfd(stream, length, dei, history_ns[(cycle+1-lead)%HISTORY],
             history_epoch[(cycle+1-lead)%HISTORY]);
  endtask

  // One request in the coming cycle with the given SFD time. The model runs
  // at once, in request order.
  task automatic send_sfd(input int unsigned stream, input int unsigned length, input bit dei,
                          input longint unsigned sfd_ns, input logic [EPOCH_W-1:0] sfd_epoch);
    expect_t item;
    @(negedge clk);
    req_valid = 1'b1;
    req = '0;
    req.stream = stream_t'(stream);
    req.src_port = port_t'($urandom_range(9));
    req.length = len_t'(length);
    req.tclass = class_t'($urandom_range(7));
    req.dei = dei;
    req.ts.epoch = sfd_epoch;
    req.ts.sec = 16'(sfd_ns / 1_000_000_000);
    req.ts.ns = NS_W'(sfd_ns % 1_000_000_000);
    item.due = cycle + LATENCY;
    item.stream = stream;
    item.collect = collect;
    item.check_ns = time_ahead(2);
    item.sfd_ns = sfd_ns;
    item.sfd_epoch = sfd_epoch;
    item.res = collect ? '0 : model(stream, length, dei, cycle, time_ahead(2), sfd_ns, sfd_epoch);
    expected.push_back(item);
    @(negedge clk);
    req_valid = 1'b0;
  endtask

  task automatic idle(input longint unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic drain();
    while (expected.size() != 0) @(negedge clk);
    idle(2);
  endtask

  // INTERRUPT PULSES
  int unsigned irq_pulses;
  always @(negedge clk) begin
    if (rst_n && irq) irq_pulses++;
  end

  // RESULT CHECK
  always @(negedge clk) begin
    if (rst_n) begin
      if (expected.size() != 0 && expected[0].due == cycle) begin
        expect_t item;
        item = expected.pop_front();
        checked++;
        if (!res_valid) begin
          $error("no result for stream %0d at cycle %0d", item.stream, cycle);
          errors++;
        end else if (item.collect) begin
          observed.push_back(res);
        end else if (res !== item.res) begin
          $error(
              "stream %0d (gate %0d), SFD %0d ns epoch %0d, checked at %0d ns: result drop %0d ipv %0b/%0d yellow %0b, expected drop %0d ipv %0b/%0d yellow %0b",
              item.stream, filters[item.stream].gate, item.sfd_ns, item.sfd_epoch, item.check_ns, res.drop, res.ipv_valid, res.ipv, res.drop_eligible, item.res.drop,
              item.res.ipv_valid, item.res.ipv, item.res.drop_eligible);
          errors++;
        end else begin
          if (res.drop == DROP_METER) outcomes[3]++;
          else if (res.drop != DROP_NONE) outcomes[2]++;
          else if (res.drop_eligible) outcomes[1]++;
          else outcomes[0]++;
        end
      end else if (res_valid) begin
        $error("result without a request at cycle %0d", cycle);
        errors++;
      end
    end
  end

  // SETUP HELPERS
  function automatic longint unsigned log_uniform(int unsigned bits_low, int unsigned bits_high);
    int unsigned bits;
    bits = $urandom_range(bits_high, bits_low);
    return ({$urandom, $urandom} & ((64'd1 << bits) - 1)) | (64'd1 << (bits - 1));
  endfunction

  function automatic void clear_meter(int unsigned m);
    meters[m] = '{
        c: 0,
        e: 0,
        mark_red: 0,
        last: 0,
        cir: 0,
        eir: 0,
        cbs: 0,
        ebs: 0,
        coupled: 0,
        aware: 0,
        drop_yellow: 0,
        mark_red_enable: 0
    };
  endfunction

  function automatic void clear_filter(int unsigned s);
    filters[s] = '{
        max_sdu: 0,
        block_enable: 0,
        blocked: 0,
        gate: 0,
        meter_enable: 0,
        meter: 0,
        matching: 0,
        passing: 0,
        sdu_fail: 0,
        gate_fail: 0,
        red: 0
    };
  endfunction

  function automatic void clear_gate(int unsigned g);
    gates[g].enable = 1'b0;
    gates[g].admin_open = 1'b0;
    gates[g].admin_ipv_valid = 1'b0;
    gates[g].admin_ipv = 0;
    gates[g].invalid_rx_enable = 1'b0;
    gates[g].octets_enable = 1'b0;
    gates[g].running = 1'b0;
    gates[g].origin = 0;
    gates[g].cycle_ns = 0;
    gates[g].length = 0;
    gates[g].closed_invalid = 1'b0;
    gates[g].closed_octets = 1'b0;
    octets_left[g].delete();
    for (int unsigned k = 0; k < 8; k++) gates[g].list[k] = '{0, 0, 0, 0, 0};
  endfunction

  function automatic int unsigned random_length();
    int unsigned pick;
    pick = $urandom_range(9);
    if (pick < 4) return 60 + $urandom_range(40);
    if (pick < 7) return 60 + $urandom_range(1462);
    return 1400 + $urandom_range(600);
  endfunction

  // DIRECTED: SDU FILTER AND BLOCKING
  task automatic test_sdu();
    logic [31:0] value;
    int unsigned pulses;
    $display("sdu filter and blocking");
    clear_filter(1);
    filters[1].max_sdu = 500;
    write_filter(1, 1'b1);
    clear_filter(2);
    filters[2].max_sdu = 200;
    filters[2].block_enable = 1'b1;
    write_filter(2, 1'b1);
    reg_write(EVENTS, 32'hF);
    pulses = irq_pulses;
    send(1, 512, 1'b0);  // SDU 500: passes
    send(1, 513, 1'b0);  // SDU 501: dropped, no block
    send(1, 60, 1'b0);
    send(2, 212, 1'b0);  // at the limit
    send(2, 213, 1'b0);  // over: dropped and blocks
    send(2, 60, 1'b0);  // blocked
    send(2, 60, 1'b0);
    drain();
    check_filter(1);
    check_filter(2);
    reg_read(EVENTS, value);
    if ((value[0] !== 1'b1) || (irq_pulses != pulses + 1)) begin
      $error("stream block raised event %0b and %0d interrupt pulses", value[0],
             irq_pulses - pulses);
      errors++;
    end
    // software clears the block
    filters[2].blocked = 1'b0;
    write_filter(2, 1'b0);
    send(2, 100, 1'b0);
    drain();
    check_filter(2);
  endtask

  // DIRECTED: EVENT CLEARING
  // No traffic runs here, and only the bits written as ones may clear.
  task automatic test_event_clear();
    logic [31:0] kept;
    logic [31:0] value;
    $display("event clearing");
    reg_read(EVENTS, kept);
    for (int unsigned mask = 0; mask < 16; mask++) begin
      reg_write(EVENTS, 32'(mask));
      reg_read(EVENTS, value);
      if (value !== (kept & ~32'(mask))) begin
        $error("EVENTS 0x%0h after writing 0x%0h to 0x%0h", value, mask, kept);
        errors++;
      end
      kept = value;
    end
    if (kept !== 0) begin
      $error("EVENTS 0x%0h after clearing every bit", kept);
      errors++;
    end
  endtask

  // DIRECTED: TOKEN ARITHMETIC AT EXACT THRESHOLDS
  // One byte of CIR per 8 cycles. The bucket holds exactly one 100-byte
  // frame (SDU 84 plus addresses and FCS), so the next frame fits after
  // exactly 800 cycles and not one cycle earlier.
  task automatic test_thresholds();
    $display("token thresholds");
    clear_meter(1);
    meters[1].cir = 64'd1 << (FRAC - 3);
    meters[1].cbs = 100;
    write_meter(1);
    clear_filter(3);
    filters[3].meter_enable = 1'b1;
    filters[3].meter = 1;
    write_filter(3, 1'b1);
    idle(20);
    send(3, 96, 1'b0);  // 100 bytes metered: green, bucket empty
    idle(797);
    send(3, 96, 1'b0);  // 799 cycles later: red
    idle(798);
    send(3, 96, 1'b0);  // red frames take nothing, so this one is green
    idle(100);
    send(3, 60, 1'b0);
    drain();
    check_filter(3);
    check_meter(1);
  endtask

  // DIRECTED: METER WRITE AMONG FRAMES OF THE METER
  // The frames must split at one point into a run on the old state and a
  // run on the restarted meter. Every split point is tried on the model.
  task automatic test_meter_write_race(input int unsigned trials);
    int unsigned splits[14];
    $display("meter writes among frames of the meter");
    splits = '{default: 0};
    clear_meter(5);
    meters[5].cir = 64'd1 << (FRAC - 4);
    meters[5].eir = 64'd1 << (FRAC - 5);
    meters[5].cbs = 3000;
    meters[5].ebs = 2000;
    for (int unsigned s = 30; s < 33; s++) begin
      clear_filter(s);
      filters[s].meter_enable = 1'b1;
      filters[s].meter = 5;
      write_filter(s, 1'b1);
    end
    for (int unsigned trial = 0; trial < trials; trial++) begin
      meter_model_t meter_start;

      filter_model_t filters_before[3];
      int unsigned streams[12];
      int unsigned lengths[12];
      longint unsigned cycles[12];
      int unsigned found;
      tbl_rsp_t read_back;
      meters[5].coupled = $urandom_range(1);
      write_meter(5);
      idle(10);
      for (int unsigned n = 0; n < 6; n++) begin
        send(30 + $urandom_range(2), 60 + $urandom_range(1400), 1'b0);
        idle($urandom_range(300));
      end
      drain();
      meter_start = meters[5];
      for (int unsigned s = 0; s < 3; s++) filters_before[s] = filters[30+s];
      collect = 1'b1;
      observed.delete();
      fork
        begin
          for (int unsigned n = 0; n < 12; n++) begin
            streams[n] = 30 + $urandom_range(2);
            lengths[n] = 60 + $urandom_range(700);
            cycles[n]  = cycle + 1;
            send(streams[n], lengths[n], 1'b0);
            idle($urandom_range(1));
          end
        end
        begin
          tbl_rsp_t rsp;
          logic [255:0] data;
          idle($urandom_range(24));
          data = '0;
          data[23:0] = 24'(meters[5].cir);
          data[55:32] = 24'(meters[5].eir);
          data[83:64] = 20'(meters[5].cbs);
          data[115:96] = 20'(meters[5].ebs);
          data[128] = meters[5].coupled;
          table_cmd(TABLE_METER, TBL_OP_WRITE, 5, data, rsp);
        end
      join
      drain();
      collect = 1'b0;
      // the split must explain the results and the tokens left
      table_cmd(TABLE_METER, TBL_OP_READ, 5, '0, read_back);
      found = 13;
      for (int unsigned k = 0; (k <= 12) && (found == 13); k++) begin
        bit match;
        match = 1'b1;
        meters[5] = meter_start;
        for (int unsigned s = 0; s < 3; s++) filters[30+s] = filters_before[s];
        for (int unsigned n = 0; n < 12; n++) begin
          psfp_res_t predicted;
          if (n == k) begin
            meters[5].c = meters[5].cbs << FRAC;
            meters[5].e = meters[5].ebs << FRAC;
            meters[5].mark_red = 1'b0;
          end
          predicted = model(streams[n], lengths[n], 1'b0, cycles[n], 0, 0, epoch);
          if (predicted !== observed[n]) match = 1'b0;
        end
        if (k == 12) begin
          meters[5].c = meters[5].cbs << FRAC;
          meters[5].e = meters[5].ebs << FRAC;
          meters[5].mark_red = 1'b0;
        end
        if ((read_back.data[191:160] != 32'(meters[5].c >> (FRAC - 12))) ||
            (read_back.data[223:192] != 32'(meters[5].e >> (FRAC - 12)))) begin
          match = 1'b0;
        end
        if (match) found = k;
      end
      if (found == 13) begin
        $error("meter write trial %0d: no split of the frames explains the results", trial);
        errors++;
      end
      splits[found]++;
    end
    for (int unsigned s = 30; s < 33; s++) check_filter(s);
    $display("split points seen: %p", splits);
  endtask

  // DIRECTED: COUNTER CLEAR AMONG FRAMES OF THE STREAM
  // The counters must hold exactly the frames from one point of the run on.
  task automatic test_counter_clear(input int unsigned trials);
    $display("counter clears among frames of the stream");
    gates[2].enable = 1'b0;
    write_gate_control(2);
    clear_filter(50);
    filters[50].max_sdu = 500;
    filters[50].gate = 2;
    write_filter(50, 1'b1);
    for (int unsigned trial = 0; trial < trials; trial++) begin
      int unsigned lengths[16];
      bit over[16];
      tbl_rsp_t rsp;
      int unsigned found;
      fork
        begin
          for (int unsigned n = 0; n < 16; n++) begin
            lengths[n] = 60 + $urandom_range(900);
            over[n] = (lengths[n] - 12) > 500;
            send(50, lengths[n], 1'b0);
            idle($urandom_range(1));
          end
        end
        begin
          logic [255:0] data;
          idle($urandom_range(30));
          data = '0;
          data[15:0] = 16'd500;
          data[34:32] = 3'd2;
          data[31] = 1'b1;
          table_cmd(TABLE_FILTER, TBL_OP_WRITE, 50, data, rsp);
        end
      join
      drain();
      table_cmd(TABLE_FILTER, TBL_OP_READ, 50, '0, rsp);
      found = 17;
      for (int unsigned k = 0; k <= 16; k++) begin
        int unsigned passing;
        int unsigned sdu_fail;
        passing  = 0;
        sdu_fail = 0;
        for (int unsigned n = k; n < 16; n++) begin
          if (over[n]) sdu_fail++;
          else passing++;
        end
        if ((rsp.data[95:64] == 16 - k) && (rsp.data[127:96] == passing) &&
            (rsp.data[159:128] == sdu_fail) && (rsp.data[191:160] == 0) &&
            (rsp.data[223:192] == 0)) begin
          found = k;
        end
      end
      if (found == 17) begin
        $error("counter clear trial %0d: counts %0d %0d %0d fit no split", trial, rsp.data[95:64],
               rsp.data[127:96], rsp.data[159:128]);
        errors++;
      end
    end
  endtask

  // DIRECTED: MARK ALL FRAMES RED
  task automatic test_mark_red();
    $display("mark all frames red");
    clear_meter(2);
    meters[2].cir = 64'd1 << (FRAC - 6);
    meters[2].cbs = 200;
    meters[2].mark_red_enable = 1'b1;
    write_meter(2);
    clear_filter(4);
    filters[4].meter_enable = 1'b1;
    filters[4].meter = 2;
    write_filter(4, 1'b1);
    idle(10);
    send(4, 150, 1'b0);
    send(4, 150, 1'b0);  // red, sets MarkAllFramesRed
    idle(20000);
    send(4, 60, 1'b0);  // still red
    drain();
    check_meter(2);
    meters[2].mark_red = 1'b0;
    write_meter(2);
    idle(10);
    send(4, 60, 1'b0);
    drain();
    check_meter(2);
    check_filter(4);
  endtask

  // RANDOM TRAFFIC
  // Meters with random rates, sizes and modes, shared by random streams.
  // Frames come in bursts every second cycle, often of one meter from
  // several streams, with gaps from two cycles to beyond the age limit.
  task automatic test_random(input int unsigned frames);
    int unsigned shared[$];
    $display("random traffic, %0d frames", frames);
    for (int unsigned m = 0; m < N_METERS; m++) begin
      clear_meter(m);
      meters[m].cir = log_uniform(1, 24);
      meters[m].eir = ($urandom_range(3) == 0) ? 0 : log_uniform(1, 24);
      meters[m].cbs = ($urandom_range(7) == 0) ? $urandom_range(100) : log_uniform(8, 20);
      meters[m].ebs = ($urandom_range(7) == 0) ? 0 : log_uniform(8, 20);
      meters[m].coupled = $urandom_range(1);
      meters[m].aware = $urandom_range(1);
      meters[m].drop_yellow = ($urandom_range(3) == 0);
      meters[m].mark_red_enable = ($urandom_range(7) == 0);
      write_meter(m);
    end
    for (int unsigned s = 0; s < N_STREAMS; s++) begin
      clear_filter(s);
      filters[s].max_sdu = ($urandom_range(3) == 0) ? 100 + $urandom_range(1400) : 0;
      filters[s].block_enable = ($urandom_range(15) == 0);
      filters[s].gate = $urandom_range(N_GATES - 1);
      filters[s].meter_enable = ($urandom_range(4) != 0);
      filters[s].meter = $urandom_range(N_METERS - 1);
      write_filter(s, 1'b1);
      if (filters[s].meter_enable && (filters[s].meter < 3)) shared.push_back(s);
    end
    for (int unsigned n = 0; n < frames; n++) begin
      int unsigned stream;
      int unsigned gap;
      int unsigned pick;
      if ((shared.size() != 0) && ($urandom_range(2) == 0)) begin
        stream = shared[$urandom_range(shared.size()-1)];
      end else begin
        stream = $urandom_range(N_STREAMS - 1);
      end
      send_clear(stream, random_length(), $urandom_range(1));
      pick = $urandom_range(999);
      if (pick < 600) gap = 0;
      else if (pick < 800) gap = 1;
      else if (pick < 990) gap = $urandom_range(200);
      else if (pick < 998) gap = $urandom_range(20000);
      else gap = $urandom_range(300000);
      idle(gap);
      // software now and then lifts a block
      if ($urandom_range(499) == 0) begin
        drain();
        for (int unsigned s = 0; s < N_STREAMS; s++) begin
          if (filters[s].blocked) begin
            filters[s].blocked = 1'b0;
            write_filter(s, 1'b0);
          end
        end
      end
    end
    drain();
    for (int unsigned s = 0; s < N_STREAMS; s++) check_filter(s);
    for (int unsigned m = 0; m < N_METERS; m++) check_meter(m);
  endtask


  // STREAM GATES
  function automatic logic [11:0] gate_reg(int unsigned g, logic [11:0] field);
    return GATE_BASE + 12'(g) * GATE_STRIDE + field;
  endfunction

  function automatic longint unsigned now_ns();
    return time_ns;
  endfunction

  task automatic write_gate_control(input int unsigned g);
    logic [31:0] value;
    value = '0;
    value[0] = gates[g].enable;
    value[1] = gates[g].admin_open;
    value[2] = gates[g].admin_ipv_valid;
    value[6:4] = 3'(gates[g].admin_ipv);
    value[8] = gates[g].invalid_rx_enable;
    value[9] = gates[g].octets_enable;
    value[19:16] = 4'(gates[g].length);
    reg_write(gate_reg(g, G_CONTROL), value);
  endtask

  task automatic write_gate_list(input int unsigned g);
    logic [255:0] data;
    tbl_rsp_t rsp;
    for (int unsigned k = 0; k < gates[g].length; k++) begin
      data = '0;
      data[0] = gates[g].list[k].open;
      data[1] = gates[g].list[k].ipv_valid;
      data[6:4] = 3'(gates[g].list[k].ipv);
      data[63:32] = 32'(gates[g].list[k].interval);
      data[87:64] = 24'(gates[g].list[k].octet_max);
      table_cmd(TABLE_GATE, TBL_OP_WRITE, (g << 5) | k, data, rsp);
      if (rsp.status != TBL_OK) begin
        $error("gate %0d entry %0d write status %0d", g, k, rsp.status);
        errors++;
      end
    end
    // the oper list is read-only
    table_cmd(TABLE_GATE, TBL_OP_WRITE, (g << 5) | 16, data, rsp);
    if (rsp.status == TBL_OK) begin
      $error("write to an oper list accepted");
      errors++;
    end
  endtask

  // Start the admin list with a base time in the past, and take the change
  // time that the unit reports once it checks against base and cycle.
  task automatic start_gate(input int unsigned g, input longint unsigned base);
    logic [31:0] status;
    logic [31:0] change_ns;
    logic [31:0] change_sec;
    logic [31:0] change_sec_hi;
    longint unsigned asked;
    longint unsigned origin;
    int unsigned polls;
    reg_write(gate_reg(g, G_CYCLE), 32'(gates[g].cycle_ns));
    reg_write(gate_reg(g, G_EXTENSION), 32'd0);
    reg_write(gate_reg(g, G_BASE_NS), 32'(base % 1_000_000_000));
    reg_write(gate_reg(g, G_BASE_SEC_LO), 32'(base / 1_000_000_000));
    reg_write(gate_reg(g, G_BASE_SEC_HI), 32'd0);
    asked = now_ns();
    reg_write(gate_reg(g, G_COMMAND), 32'h1);
    polls = 0;
    do begin
      reg_read(gate_reg(g, G_STATUS), status);
      polls++;
    end while (!status[0] && (polls < 2000 + 2 * gates[g].cycle_ns / 5));
    reg_read(gate_reg(g, 12'h20), change_ns);
    reg_read(gate_reg(g, 12'h24), change_sec);
    reg_read(gate_reg(g, 12'h28), change_sec_hi);
    origin = ((longint'(change_sec_hi) << 32) + longint'(change_sec)) * 1_000_000_000 +
        longint'(change_ns);
    if (!status[0] || (origin < asked) || (((origin - base) % gates[g].cycle_ns) != 0) ||
        (origin > asked + gates[g].cycle_ns + 20_000)) begin
      $error("gate %0d change: running %0b at %0d, asked at %0d, base %0d", g, status[0], origin,
             asked, base);
      errors++;
    end
    gates[g].running = 1'b1;
    gates[g].origin = origin;
    octets_left[g].delete();
  endtask

  // Send a frame only where the gate state is at least GUARD_NS from a change
  localparam longint unsigned GUARD_NS = 12;

  task automatic send_clear(input int unsigned stream, input int unsigned length, input bit dei);
    while (gate_at(filters[stream].gate, check_ns()).margin < GUARD_NS) @(negedge clk);
    send(stream, length, dei);
  endtask

  task automatic gate_traffic(input int unsigned frames, input int unsigned streams[$],
                              input int unsigned max_gap, input int unsigned max_length);
    for (int unsigned n = 0; n < frames; n++) begin
      send_clear(streams[$urandom_range(streams.size()-1)], 60 + $urandom_range(max_length - 60),
                 1'b0);
      idle($urandom_range(max_gap));
    end
  endtask

  task automatic test_gate_schedule();
    int unsigned streams[$];
    logic [31:0] status;
    tbl_rsp_t rsp;
    $display("stream gate schedule, IPV and octet limits");
    clear_gate(1);
    gates[1].enable = 1'b1;
    gates[1].admin_open = 1'b0;
    gates[1].admin_ipv_valid = 1'b1;
    gates[1].admin_ipv = 3;
    gates[1].length = 4;
    gates[1].cycle_ns = 10_000;
    gates[1].list[0] = '{open: 1, ipv_valid: 1, ipv: 5, octet_max: 0, interval: 2000};
    gates[1].list[1] = '{open: 0, ipv_valid: 0, ipv: 0, octet_max: 0, interval: 1000};
    gates[1].list[2] = '{open: 1, ipv_valid: 0, ipv: 0, octet_max: 600, interval: 3000};
    gates[1].list[3] = '{open: 1, ipv_valid: 1, ipv: 2, octet_max: 0, interval: 1500};
    for (int unsigned s = 10; s < 13; s++) begin
      clear_filter(s);
      filters[s].gate = 1;
      write_filter(s, 1'b1);
      streams.push_back(s);
    end
    write_gate_list(1);
    write_gate_control(1);
    // enabled with no list: the admin state, closed
    send(10, 100, 1'b0);
    send(11, 100, 1'b0);
    drain();
    gates[1].admin_open = 1'b1;
    write_gate_control(1);
    send(10, 100, 1'b0);
    drain();
    start_gate(1, now_ns() - 1_234_567);
    gate_traffic(800, streams, 1500, 400);
    drain();
    table_cmd(TABLE_GATE, TBL_OP_READ, (1 << 5) | 16 | 2, '0, rsp);
    if ((rsp.status != TBL_OK) || (rsp.data[0] != 1'b1) || (rsp.data[63:32] != 3000) ||
        (rsp.data[87:64] != 600) || (rsp.data[127:96] != 3000)) begin
      $error("oper entry 2 of gate 1 read back wrong: %0h", rsp.data[127:0]);
      errors++;
    end
    reg_read(gate_reg(1, G_STATUS), status);
    if (status[1:0] !== 2'b01) begin
      $error("gate 1 status 0x%0h", status);
      errors++;
    end
    for (int unsigned s = 10; s < 13; s++) check_filter(s);
  endtask

  // Entries near the engine's minimum interval
  // Ask for a change of gate g and wait past its acceptance, for a change
  // that must be refused
  task automatic refused_change(input int unsigned g, input string what);
    logic [31:0] value;
    reg_write(EVENTS, 32'hF);
    write_gate_list(g);
    write_gate_control(g);
    reg_write(gate_reg(g, G_CYCLE), 32'(gates[g].cycle_ns));
    reg_write(gate_reg(g, G_EXTENSION), 32'd0);
    reg_write(gate_reg(g, G_BASE_NS), 32'(now_ns() % 1_000_000_000));
    reg_write(gate_reg(g, G_BASE_SEC_LO), 32'(now_ns() / 1_000_000_000));
    reg_write(gate_reg(g, G_BASE_SEC_HI), 32'd0);
    reg_write(gate_reg(g, G_COMMAND), 32'h1);
    idle(400);
    reg_read(gate_reg(g, G_STATUS), value);
    if (value[1:0] !== 2'b00) begin
      $error("gate %0d with %s: STATUS 0x%0h, change not refused", g, what, value);
      errors++;
    end
    reg_read(EVENTS, value);
    if (value[3] !== 1'b1) begin
      $error("gate %0d with %s: refused change raised no event, EVENTS 0x%0h", g, what, value);
      errors++;
    end
  endtask

  // cycles from a table command to its answer, with refills on every gate
  localparam longint unsigned TABLE_UNDER_REFILLS = 40;

  // SHORTEST ENTRIES
  // Entries below 128 ns are refused, the last one counted to the end of its
  // cycle, and entries of 128 ns run.
  task automatic test_gate_short();
    int unsigned streams[$];
    $display("shortest stream gate entries");
    clear_gate(0);
    gates[0].enable   = 1'b1;
    gates[0].length   = 3;
    gates[0].cycle_ns = 600;
    gates[0].list[0]  = '{open: 1, ipv_valid: 1, ipv: 6, octet_max: 0, interval: 200};
    gates[0].list[1]  = '{open: 0, ipv_valid: 0, ipv: 0, octet_max: 0, interval: 127};
    gates[0].list[2]  = '{open: 1, ipv_valid: 0, ipv: 0, octet_max: 0, interval: 273};
    refused_change(0, "a 127 ns entry");
    gates[0].list[1].interval = 200;
    gates[0].cycle_ns = 527;
    refused_change(0, "a last entry cut to 127 ns");
    gates[0].cycle_ns = 127;
    gates[0].length = 1;
    refused_change(0, "a 127 ns cycle");

    clear_gate(0);
    gates[0].enable   = 1'b1;
    gates[0].length   = 5;
    gates[0].cycle_ns = 660;
    gates[0].list[0]  = '{open: 1, ipv_valid: 1, ipv: 6, octet_max: 0, interval: 128};
    gates[0].list[1]  = '{open: 0, ipv_valid: 0, ipv: 0, octet_max: 0, interval: 130};
    gates[0].list[2]  = '{open: 1, ipv_valid: 1, ipv: 1, octet_max: 150, interval: 140};
    gates[0].list[3]  = '{open: 1, ipv_valid: 0, ipv: 0, octet_max: 0, interval: 128};
    gates[0].list[4]  = '{open: 0, ipv_valid: 0, ipv: 0, octet_max: 0, interval: 200};
    for (int unsigned s = 40; s < 42; s++) begin
      clear_filter(s);
      filters[s].gate = 0;
      write_filter(s, 1'b1);
      streams.push_back(s);
    end
    write_gate_list(0);
    write_gate_control(0);
    start_gate(0, now_ns() - 5_000);
    gate_traffic(400, streams, 30, 120);
    drain();
    for (int unsigned s = 40; s < 42; s++) check_filter(s);
  endtask

  // Results collected since collect was set, against the state at each SFD
  task automatic expect_collected(input bit open[$], input int unsigned ipv[$], input string what);
    drain();
    collect = 1'b0;
    if (observed.size() != open.size()) begin
      $error("%s: %0d results for %0d frames", what, observed.size(), open.size());
      errors++;
    end
    foreach (observed[i]) begin
      if (i >= open.size()) break;
      if (open[i] ? ((observed[i].drop != DROP_NONE) || !observed[i].ipv_valid ||
                     (observed[i].ipv != class_t'(ipv[i]))) :
                    (observed[i].drop != DROP_STREAM_GATE)) begin
        $error("%s: frame %0d drop %0d ipv %0b/%0d, the state at its SFD is %s", what, i,
               observed[i].drop, observed[i].ipv_valid, observed[i].ipv,
               open[i] ? $sformatf("open with IPV %0d", ipv[i]) : "closed");
        errors++;
      end
    end
    observed.delete();
  endtask

  // CHANGE THAT CUTS AN ENTRY
  // Two entries of entry_ns, and a change into_ns into the closed one. That
  // entry is skipped when into_ns is below the shortest stream gate interval
  // of 23 us, so frames whose SFD falls in the open entry before it, or in
  // the time that it would have run, are judged open, even when their
  // request comes after the change.
  task automatic test_gate_cut(input int unsigned entry_ns, input int unsigned into_ns);
    localparam int unsigned G = 6;
    localparam int unsigned STREAM = 50;
    longint unsigned closed_start;
    longint unsigned change;
    longint unsigned sfd[$];
    bit open[$];
    int unsigned ipv[$];
    logic [31:0] value;
    $display("a change %0d ns into a %0d ns entry", into_ns, entry_ns);
    clear_gate(G);
    write_gate_control(G);
    reg_write(gate_reg(G, G_COMMAND), 32'h6);
    gates[G].enable = 1'b1;
    gates[G].length = 2;
    gates[G].cycle_ns = 2 * entry_ns;
    gates[G].list[0] = '{open: 1, ipv_valid: 1, ipv: 3, octet_max: 0, interval: entry_ns};
    gates[G].list[1] = '{open: 0, ipv_valid: 0, ipv: 0, octet_max: 0, interval: entry_ns};
    write_gate_list(G);
    write_gate_control(G);
    clear_filter(STREAM);
    filters[STREAM].gate = G;
    write_filter(STREAM, 1'b1);
    start_gate(G, now_ns() - 1_000);
    closed_start = gates[G].origin + entry_ns;
    while (closed_start < now_ns() + 30_000) closed_start += 2 * entry_ns;
    change = closed_start + into_ns;

    // the new list from the change time on
    gates[G].list[0] = '{open: 0, ipv_valid: 0, ipv: 0, octet_max: 0, interval: 25_000};
    gates[G].list[1] = '{open: 1, ipv_valid: 1, ipv: 5, octet_max: 0, interval: 25_000};
    write_gate_list(G);
    reg_write(gate_reg(G, G_CYCLE), 32'd50_000);
    reg_write(gate_reg(G, G_BASE_NS), 32'(change % 1_000_000_000));
    reg_write(gate_reg(G, G_BASE_SEC_LO), 32'(change / 1_000_000_000));
    reg_write(gate_reg(G, G_BASE_SEC_HI), 32'd0);
    reg_write(gate_reg(G, G_COMMAND), 32'h1);

    // SFDs in the open entry and in the skipped one
    sfd = '{closed_start - 2_000, closed_start - 100, closed_start + 50, closed_start + 4_000};
    drain();
    observed.delete();
    collect = 1'b1;
    while (now_ns() < closed_start + 2_000) @(negedge clk);
    reg_read(gate_reg(G, G_STATUS), value);
    if (value[2] !== 1'b1) begin
      $error("gate %0d closed 2 us after the start of an entry that the change skips", G);
      errors++;
    end
    send_sfd(STREAM, 64, 1'b0, sfd[0], epoch);
    open.push_back(1'b1);
    ipv.push_back(3);
    while (now_ns() < change + 300) @(negedge clk);
    foreach (sfd[i]) begin
      send_sfd(STREAM, 2000, 1'b0, sfd[i], epoch);
      open.push_back(1'b1);
      ipv.push_back(3);
    end
    while (now_ns() < change + 3_500) @(negedge clk);
    foreach (sfd[i]) begin
      send_sfd(STREAM, 1500, 1'b0, sfd[i], epoch);
      open.push_back(1'b1);
      ipv.push_back(3);
    end
    send_sfd(STREAM, 64, 1'b0, change + 100, epoch);
    open.push_back(1'b0);
    ipv.push_back(0);
    expect_collected(open, ipv, $sformatf("change %0d ns into a %0d ns entry", into_ns, entry_ns));
    clear_gate(G);
    write_gate_control(G);
  endtask

  // STEP BEFORE AN ENTRY END
  // Entries of 25 us. A step from the open entry places the gate 300 ns
  // before the end of the closed one, so a second change follows at once.
  // Frames of the old epoch are still judged by the state at their SFD.
  task automatic test_gate_step_edge();
    localparam int unsigned G = 7;
    localparam int unsigned STREAM = 51;
    longint unsigned position;
    longint unsigned sfd[$];
    logic [EPOCH_W-1:0] old_epoch;
    bit open[$];
    int unsigned ipv[$];
    $display("a step to 300 ns before an entry end");
    clear_gate(G);
    write_gate_control(G);
    reg_write(gate_reg(G, G_COMMAND), 32'h6);
    gates[G].enable = 1'b1;
    gates[G].length = 2;
    gates[G].cycle_ns = 50_000;
    gates[G].list[0] = '{open: 1, ipv_valid: 1, ipv: 2, octet_max: 0, interval: 25_000};
    gates[G].list[1] = '{open: 0, ipv_valid: 0, ipv: 0, octet_max: 0, interval: 25_000};
    write_gate_list(G);
    write_gate_control(G);
    clear_filter(STREAM);
    filters[STREAM].gate = G;
    write_filter(STREAM, 1'b1);
    start_gate(G, now_ns() - 1_000);
    for (int unsigned round = 0; round < 2; round++) begin
      while (gate_at(G, now_ns()).entry != 0 || (now_ns() - gate_at(G, now_ns()).start) < 4_000 ||
             (gate_at(G, now_ns()).finish < now_ns() + 6_000)) begin
        @(negedge clk);
      end
      sfd = '{now_ns() - 3_000, now_ns() - 500};
      old_epoch = epoch;
      @(negedge clk);
      step_at_ns = now_ns() + 1000;
      position = (step_at_ns - gates[G].origin) % 50_000;
      step_negative = 1'b0;
      step_offset_ns = (50_000 + 49_700 - position) % 50_000 + 100_000 * (round + 1);
      step_pending = 1'b1;
      while (step_pending) @(negedge clk);
      drain();
      observed.delete();
      collect = 1'b1;
      while (now_ns() < step_point + 1_000) @(negedge clk);
      foreach (sfd[i]) begin
        send_sfd(STREAM, 64, 1'b0, sfd[i], old_epoch);
        open.push_back(1'b1);
        ipv.push_back(2);
      end
      idle(2000);
      foreach (sfd[i]) begin
        send_sfd(STREAM, 64, 1'b0, sfd[i], old_epoch);
        open.push_back(1'b1);
        ipv.push_back(2);
      end
      expect_collected(open, ipv, "old epoch after a step before an entry end");
      open.delete();
      ipv.delete();
    end
    clear_gate(G);
    write_gate_control(G);
  endtask

  // STEP AFTER AN ENTRY START
  // Entries of 23 us, the shortest stream gate interval. The step comes
  // 4 to 5 us into the second entry, and frames of the old epoch whose SFD fell
  // 1 us before that entry are judged after the step by the first entry.
  // The first round runs closed to open, the second open to closed.
  task automatic test_gate_step_old_entry();
    localparam int unsigned G = 7;
    localparam int unsigned STREAM = 51;
    longint unsigned entry_start;
    longint unsigned sfd[$];
    logic [EPOCH_W-1:0] old_epoch;
    bit open[$];
    int unsigned ipv[$];
    $display("old epoch frames from the entry before the one at the step");
    for (int unsigned round = 0; round < 2; round++) begin
      clear_gate(G);
      write_gate_control(G);
      reg_write(gate_reg(G, G_COMMAND), 32'h6);
      gates[G].enable = 1'b1;
      gates[G].length = 2;
      gates[G].cycle_ns = 46_000;
      gates[G].list[0] = '{open: round, ipv_valid: 1, ipv: 2, octet_max: 0, interval: 23_000};
      gates[G].list[1] = '{open: !round, ipv_valid: 1, ipv: 3, octet_max: 0, interval: 23_000};
      write_gate_list(G);
      write_gate_control(G);
      clear_filter(STREAM);
      filters[STREAM].gate = G;
      write_filter(STREAM, 1'b1);
      start_gate(G, now_ns() - 1_000);
      while (gate_at(G, now_ns()).entry != 1 || (now_ns() - gate_at(G, now_ns()).start) < 3_000 ||
             (now_ns() - gate_at(G, now_ns()).start) > 4_000) begin
        @(negedge clk);
      end
      entry_start = gate_at(G, now_ns()).start;
      sfd = '{entry_start - 1_000, entry_start + 500, entry_start - 22_000};
      old_epoch = epoch;
      @(negedge clk);
      step_at_ns = now_ns() + 1000;
      step_negative = 1'b0;
      step_offset_ns = 100_000 * (round + 1) + 10_000;
      step_pending = 1'b1;
      while (step_pending) @(negedge clk);
      drain();
      observed.delete();
      collect = 1'b1;
      while (now_ns() < step_point + 6_000) @(negedge clk);
      repeat (2) begin
        foreach (sfd[i]) begin
          send_sfd(STREAM, 2000, 1'b0, sfd[i], old_epoch);
          open.push_back((i == 1) ? !round : round);
          ipv.push_back((i == 1) ? 3 : 2);
        end
        idle(2000);
      end
      expect_collected(open, ipv, "old epoch frame from the entry before the step's");
      open.delete();
      ipv.delete();
    end
    clear_gate(G);
    write_gate_control(G);
  endtask

  // Changes on four gates without a running list, due at the Tc given
  task automatic pending_changes(input int unsigned first, input longint unsigned due,
                                 input longint unsigned spread);
    logic [31:0] value;
    for (int unsigned i = 0; i < 4; i++) begin
      int unsigned g;
      longint unsigned change;
      g = first + i;
      clear_gate(g);
      write_gate_control(g);
      reg_write(gate_reg(g, G_COMMAND), 32'h6);
      gates[g].enable = 1'b1;
      gates[g].admin_open = i[0];
      gates[g].length = 3;
      gates[g].cycle_ns = 3_000 + 1_000 * i;
      gates[g].list[0] = '{open: 1, ipv_valid: 1, ipv: i, octet_max: 0, interval: 1_000};
      gates[g].list[1] = '{open: 0, ipv_valid: 0, ipv: 0, octet_max: 0, interval: 1_200};
      gates[g].list[2] = '{open: 1, ipv_valid: 0, ipv: 0, octet_max: 0, interval: 5_000};
      write_gate_list(g);
      write_gate_control(g);
      change = due + spread * i;
      reg_write(gate_reg(g, G_CYCLE), 32'(gates[g].cycle_ns));
      reg_write(gate_reg(g, G_EXTENSION), 32'd0);
      reg_write(gate_reg(g, G_BASE_NS), 32'(change % 1_000_000_000));
      reg_write(gate_reg(g, G_BASE_SEC_LO), 32'(change / 1_000_000_000));
      reg_write(gate_reg(g, G_BASE_SEC_HI), 32'd0);
      reg_write(gate_reg(g, G_COMMAND), 32'h1);
      idle(310);
      gates[g].running = 1'b1;
      gates[g].origin = change;
    end
    for (int unsigned g = first; g < first + 4; g++) begin
      reg_read(gate_reg(g, G_STATUS), value);
      if (value[1:0] !== 2'b10) begin
        $error("gate %0d: STATUS 0x%0h with its change pending", g, value);
        errors++;
      end
    end
  endtask

  // STEPS WITH CHANGES PENDING
  // A step forward past the change times of four gates places each in its
  // new list, and after a step back the changes land at their times.
  task automatic test_gate_pending_steps();
    int unsigned watched[$];
    int unsigned streams[$];
    $display("time steps with changes pending on four stream gates");
    for (int unsigned i = 0; i < 4; i++) begin
      watched.push_back(N_GATES - 4 + i);
      clear_filter(52 + i);
      filters[52+i].gate = N_GATES - 4 + i;
      write_filter(52 + i, 1'b1);
      streams.push_back(52 + i);
    end
    pending_changes(N_GATES - 4, now_ns() + 300_000, 1_777);
    gate_traffic(40, streams, 200, 300);
    step_watched(watched, 1'b0, 600_000);
    gate_traffic(100, streams, 100, 300);
    watch_changes(watched, 100);

    pending_changes(N_GATES - 4, now_ns() + 300_000, 2_333);
    step_watched(watched, 1'b1, 150_000);
    gate_traffic(40, streams, 200, 300);
    while (now_ns() + 20_000 < gates[N_GATES-4].origin) @(negedge clk);
    watch_changes(watched, 150);
    gate_traffic(100, streams, 100, 300);
    drain();
    for (int unsigned s = 52; s < 56; s++) check_filter(s);
    for (int unsigned g = N_GATES - 4; g < N_GATES; g++) begin
      clear_gate(g);
      write_gate_control(g);
    end
  endtask

  // Every gate at 128 ns entries, all changing in the same cycle. The error
  // closes are cleared too, because disabling a gate keeps them.
  task automatic test_gate_busy();
    int unsigned watched[$];
    longint unsigned base;
    longint unsigned longest;
    tbl_rsp_t rsp;
    logic [31:0] value;
    $display("every stream gate at 128 ns entries");
    for (int unsigned g = 0; g < N_GATES; g++) begin
      clear_gate(g);
      write_gate_control(g);
      reg_write(gate_reg(g, G_COMMAND), 32'h6);
      gates[g].enable = 1'b1;
      gates[g].length = 8;
      gates[g].cycle_ns = 1024;
      for (int unsigned k = 0; k < 8; k++) begin
        gates[g].list[k] = '{open: (k + g) % 2, ipv_valid: 1, ipv: k, octet_max: 0, interval: 128};
      end
      write_gate_list(g);
      write_gate_control(g);
      watched.push_back(g);
    end
    base = now_ns() + longint'(N_GATES) * 900 + 10_000;
    base = base - (base % 1024);
    for (int unsigned g = 0; g < N_GATES; g++) begin
      reg_write(gate_reg(g, G_CYCLE), 32'(gates[g].cycle_ns));
      reg_write(gate_reg(g, G_EXTENSION), 32'd0);
      reg_write(gate_reg(g, G_BASE_NS), 32'(base % 1_000_000_000));
      reg_write(gate_reg(g, G_BASE_SEC_LO), 32'(base / 1_000_000_000));
      reg_write(gate_reg(g, G_BASE_SEC_HI), 32'd0);
      reg_write(gate_reg(g, G_COMMAND), 32'h1);
      idle(310);
    end
    for (int unsigned g = 0; g < N_GATES; g++) begin
      reg_read(gate_reg(g, G_STATUS), value);
      if (value[1:0] !== 2'b10) begin
        $error("gate %0d at 128 ns entries: STATUS 0x%0h before the change time", g, value);
        errors++;
      end
      gates[g].running = 1'b1;
      gates[g].origin = base;
    end
    while (time_ns < base + 2_000) @(negedge clk);
    watch_changes(watched, 200);

    // an oper read of every gate, and a change accepted, while all refill
    longest = 0;
    for (int unsigned g = 0; g < N_GATES; g++) begin
      longint unsigned asked;
      asked = cycle;
      table_cmd(TABLE_GATE, TBL_OP_READ, (g << 5) | 16 | (g % 8), '0, rsp);
      if (cycle - asked > longest) longest = cycle - asked;
      if ((rsp.status != TBL_OK) || (rsp.data[63:32] != 128) ||
          (rsp.data[127:96] != 32'(128 * (g % 8)))) begin
        $error("gate %0d oper entry %0d under refills: status %0d interval %0d start %0d", g,
               g % 8, rsp.status, rsp.data[63:32], rsp.data[127:96]);
        errors++;
      end
    end
    $display("oper reads under refills answered in at most %0d cycles", longest);
    if (longest > TABLE_UNDER_REFILLS) begin
      $error("an oper read under refills took %0d cycles", longest);
      errors++;
    end
    clear_gate(N_GATES - 1);
    write_gate_control(N_GATES - 1);
    gates[N_GATES-1].enable = 1'b1;
    gates[N_GATES-1].cycle_ns = 1024;
    gates[N_GATES-1].length = 7;
    gates[N_GATES-1].list[0] = '{open: 1, ipv_valid: 0, ipv: 0, octet_max: 0, interval: 256};
    for (int unsigned k = 1; k < 7; k++) begin
      gates[N_GATES-1].list[k] = '{open: k % 2, ipv_valid: 1, ipv: k, octet_max: 0, interval: 128};
    end
    write_gate_list(N_GATES - 1);
    write_gate_control(N_GATES - 1);
    start_gate(N_GATES - 1, base);
    watch_changes(watched, 200);

    // a step placed inside its lead while every gate refills
    step_watched(watched, 1'b0, 1_000_037);
    step_watched(watched, 1'b1, 777_001);
    for (int unsigned g = 0; g < N_GATES; g++) begin
      clear_gate(g);
      write_gate_control(g);
    end
  endtask

  task automatic test_gate_errors();
    int unsigned streams[$];
    logic [31:0] value;
    $display("stream gate error closes");
    // gate 2 closes for good on a frame in a closed interval
    clear_gate(2);
    gates[2].enable = 1'b1;
    gates[2].invalid_rx_enable = 1'b1;
    gates[2].length = 2;
    gates[2].cycle_ns = 5000;
    gates[2].list[0] = '{open: 1, ipv_valid: 0, ipv: 0, octet_max: 0, interval: 3000};
    gates[2].list[1] = '{open: 0, ipv_valid: 0, ipv: 0, octet_max: 0, interval: 2000};
    // gate 3 closes for good when a frame exceeds the interval octets
    clear_gate(3);
    gates[3].enable = 1'b1;
    gates[3].admin_open = 1'b1;
    gates[3].octets_enable = 1'b1;
    gates[3].length = 2;
    gates[3].cycle_ns = 5000;
    gates[3].list[0] = '{open: 1, ipv_valid: 0, ipv: 0, octet_max: 500, interval: 3000};
    gates[3].list[1] = '{open: 1, ipv_valid: 1, ipv: 7, octet_max: 0, interval: 2000};
    clear_filter(20);
    filters[20].gate = 2;
    write_filter(20, 1'b1);
    clear_filter(21);
    filters[21].gate = 3;
    write_filter(21, 1'b1);
    write_gate_list(2);
    write_gate_list(3);
    write_gate_control(2);
    write_gate_control(3);
    reg_write(EVENTS, 32'hF);
    start_gate(2, now_ns() - 77_777);
    start_gate(3, now_ns() + 3_000);
    streams = '{20};
    gate_traffic(60, streams, 900, 300);
    streams = '{21};
    gate_traffic(60, streams, 900, 300);
    drain();
    reg_read(gate_reg(2, G_STATUS), value);
    if (value[8] !== gates[2].closed_invalid) begin
      $error("gate 2 GateClosedDueToInvalidRx %0b", value[8]);
      errors++;
    end
    reg_read(gate_reg(3, G_STATUS), value);
    if (value[9] !== gates[3].closed_octets) begin
      $error("gate 3 GateClosedDueToOctetsExceeded %0b", value[9]);
      errors++;
    end
    reg_read(EVENTS, value);
    if (value[2:1] !== {gates[3].closed_octets, gates[2].closed_invalid}) begin
      $error("EVENTS 0x%0h", value);
      errors++;
    end
    // software reopens both
    reg_write(gate_reg(2, G_COMMAND), 32'h2);
    reg_write(gate_reg(3, G_COMMAND), 32'h4);
    gates[2].closed_invalid = 1'b0;
    gates[3].closed_octets = 1'b0;
    gates[2].invalid_rx_enable = 1'b0;
    write_gate_control(2);
    streams = '{20, 21};
    gate_traffic(100, streams, 900, 300);
    drain();
    check_filter(20);
    check_filter(21);
    // a change of an empty admin list is refused and the running list stays
    reg_write(EVENTS, 32'hF);
    reg_write(gate_reg(3, G_CONTROL), 32'h0000_0203);
    reg_write(gate_reg(3, G_COMMAND), 32'h1);
    idle(20);
    reg_read(EVENTS, value);
    if (value[3] !== 1'b1) begin
      $error("refused change raised no event: EVENTS 0x%0h", value);
      errors++;
    end
    write_gate_control(3);
    reg_read(gate_reg(3, G_STATUS), value);
    if (value[1:0] !== 2'b01) begin
      $error("gate 3 status 0x%0h after a refused change", value);
      errors++;
    end
  endtask

  // GATE STATE TO THE CYCLE
  // STATUS shows the gate's state in the cycle in which the read is
  // presented. A read is presented at a negedge and answered one cycle later.
  int unsigned status_samples;
  int unsigned change_samples[2];  // reads in the last cycle before a change and the first after

  task automatic sample_status(input int unsigned g);
    logic [31:0] value;
    longint unsigned at;
    logic [31:0] at_frac;
    gate_view_t view;
    // The unit takes no access in the cycle of an answer, so a read that
    // would meet one is presented a cycle later and timed from there.
    if (reg_rsp.ready) @(negedge clk);
    at = time_ns;
    at_frac = time_frac;
    reg_req = '{valid: 1'b1, write: 1'b0, addr: {4'd0, gate_reg(g, G_STATUS)}, wdata: '0, wstrb: 4'hF};
    do @(negedge clk); while (!reg_rsp.ready);
    value = reg_rsp.rdata;
    reg_req = '0;
    view = gate_at(g, at);
    status_samples++;
    if ((value[2] !== view.open) || (value[3] !== view.ipv_valid) ||
        (view.ipv_valid && (value[6:4] !== 3'(view.ipv))) ||
        (gates[g].running && (at >= gates[g].origin) && (value[19:16] !== 4'(view.entry)))) begin
      $error(
          "gate %0d STATUS 0x%0h at %0d ns + 0x%08h / 2^32, model open %0b ipv %0b/%0d entry %0d from %0d ns to %0d ns",
          g, value, at, at_frac, view.open, view.ipv_valid, view.ipv, view.entry, view.start,
          view.finish);
      errors++;
    end
  endtask

  function automatic longint unsigned next_ns();
    return time_ahead(1);
  endfunction

  // Reads around the next changes of the gates given: each read falls in the
  // last cycle before a change or the first cycle at or after it, on one of
  // the gates, so that over many changes both sides of every gate's changes
  // are read. A change less than 128 ns after a step point is passed over,
  // since it may land late.
  task automatic watch_changes(input int unsigned watched[$], input int unsigned changes);
    for (int unsigned n = 0; n < changes; n++) begin
      int unsigned g;
      longint unsigned change;
      bit after;
      g = watched[$urandom_range(watched.size() - 1)];
      @(negedge clk);
      change = gate_at(g, next_ns() + 2).finish;
      if (stepped && (change < step_point + 128) && (change >= step_point)) continue;
      if (change > time_ns + 2_000_000) return;
      after = $urandom_range(1);
      if (after) begin
        while (time_ns < change) @(negedge clk);
      end else begin
        while (next_ns() < change) @(negedge clk);
      end
      change_samples[after]++;
      sample_status(g);
    end
  endtask

  // FRAMES AT A WINDOW EDGE
  // Entries of at least the shortest stream gate interval. Frames whose SFD
  // or last byte falls just before and just after each change are sent once
  // soon after their last byte and once after the longest wait for commit,
  // among frames of other gates, and every one must be judged by the state
  // at its SFD.
  typedef struct {
    longint unsigned request;
    longint unsigned sfd;
    int unsigned stream;
    int unsigned length;
  } edge_frame_t;

  task automatic test_gate_edges(input int unsigned changes);
    int unsigned g;
    int unsigned others[$];
    int unsigned judged[2];
    edge_frame_t plan[$];
    $display("frames with their SFD next to a stream gate change");
    g = N_GATES - 1;
    clear_gate(g);
    gates[g].enable = 1'b1;
    gates[g].length = 4;
    gates[g].cycle_ns = 90_000;
    gates[g].list[0] = '{open: 1, ipv_valid: 1, ipv: 4, octet_max: 0, interval: 22_000};
    gates[g].list[1] = '{open: 0, ipv_valid: 0, ipv: 0, octet_max: 0, interval: 20_000};
    gates[g].list[2] = '{open: 1, ipv_valid: 0, ipv: 0, octet_max: 20_000, interval: 27_000};
    gates[g].list[3] = '{open: 1, ipv_valid: 1, ipv: 1, octet_max: 0, interval: 21_000};
    write_gate_list(g);
    write_gate_control(g);
    for (int unsigned s = 44; s < 46; s++) begin
      clear_filter(s);
      filters[s].gate = g;
      write_filter(s, 1'b1);
    end
    for (int unsigned s = 46; s < 48; s++) begin
      clear_filter(s);
      filters[s].gate = g - 1;
      write_filter(s, 1'b1);
      others.push_back(s);
    end
    start_gate(g, now_ns() - 33_333);
    judged = '{0, 0};
    for (int unsigned n = 0; n < changes; n++) begin
      longint unsigned change;
      change = gate_at(g, now_ns() + 1000).finish;
      plan.delete();
      for (int d = -3; d <= 3; d++) begin
        int unsigned length;
        longint unsigned sfd;
        longint unsigned wire_ns;
        sfd = longint'(change) + longint'(d);
        length = (d == 0) ? 2000 : 60 + $urandom_range(1400);
        wire_ns = (longint'(length) + 12) * 8;
        plan.push_back('{request: sfd + wire_ns + 40 + $urandom_range(60), sfd: sfd,
                         stream: 44 + $urandom_range(1), length: length});
        plan.push_back('{request: sfd + wire_ns + 3_400 + $urandom_range(100), sfd: sfd,
                         stream: 44 + $urandom_range(1), length: length});
        // a frame whose last byte ends next to the change
        length = 60 + $urandom_range(1900);
        wire_ns = (longint'(length) + 12) * 8;
        sfd = longint'(change) + longint'(d) - longint'(wire_ns);
        plan.push_back('{request: sfd + wire_ns + 40 + $urandom_range(60), sfd: sfd,
                         stream: 44 + $urandom_range(1), length: length});
        plan.push_back('{request: sfd + wire_ns + 3_400 + $urandom_range(100), sfd: sfd,
                         stream: 44 + $urandom_range(1), length: length});
      end
      for (int unsigned k = 0; k < 12; k++) begin
        plan.push_back('{request: change - 2_000 + $urandom_range(24_000), sfd: 0,
                         stream: others[$urandom_range(1)], length: 60 + $urandom_range(200)});
      end
      plan.sort(x) with (x.request);
      foreach (plan[i]) begin
        while (now_ns() + 3 < plan[i].request) @(negedge clk);
        if (plan[i].sfd == 0) begin
          send_clear(plan[i].stream, plan[i].length, 1'b0);
        end else begin
          gate_view_t at_sfd;
          gate_view_t view;
          at_sfd = gate_at(g, plan[i].sfd);
          view = gate_judged(g, check_ns(), plan[i].sfd, epoch);
          if ((view.open != at_sfd.open) || (view.ipv_valid != at_sfd.ipv_valid) ||
              (view.entry != at_sfd.entry)) begin
            $error("bench: gate %0d frame with SFD at %0d ns not judged by its state there", g,
                   plan[i].sfd);
            errors++;
          end
          judged[plan[i].sfd >= change]++;
          send_sfd(plan[i].stream, plan[i].length, 1'b0, plan[i].sfd, epoch);
        end
      end
    end
    drain();
    for (int unsigned s = 44; s < 48; s++) check_filter(s);
    $display("edge frames: %0d with the SFD before a change, %0d at or after it", judged[0],
             judged[1]);
  endtask

  // ALL GATES AT ONCE
  // Every gate runs the same list from one base time, so that all change in
  // the same cycle. The changes are requested one after another, 310 cycles
  // apart, and are all pending together until the base time.
  task automatic test_gate_all();
    int unsigned watched[$];
    int unsigned streams[$];
    longint unsigned base;
    logic [31:0] value;
    $display("all %0d stream gates changing in the same cycle", N_GATES);
    for (int unsigned g = 0; g < N_GATES; g++) begin
      clear_gate(g);
      gates[g].enable = 1'b1;
      gates[g].admin_open = g[0];
      gates[g].length = 3;
      gates[g].cycle_ns = 520;
      gates[g].list[0] = '{open: 1, ipv_valid: 1, ipv: g % 8, octet_max: 0, interval: 200};
      gates[g].list[1] = '{open: 0, ipv_valid: 0, ipv: 0, octet_max: 0, interval: 150};
      gates[g].list[2] = '{open: 1, ipv_valid: 0, ipv: 0, octet_max: 0, interval: 170};
      write_gate_list(g);
      write_gate_control(g);
      watched.push_back(g);
    end
    for (int unsigned s = 56; s < 64; s++) begin
      clear_filter(s);
      filters[s].gate = (s * 5) % N_GATES;
      write_filter(s, 1'b1);
      streams.push_back(s);
    end
    base = now_ns() + longint'(N_GATES) * 900 + 10_000;
    base = base - (base % 1000);
    for (int unsigned g = 0; g < N_GATES; g++) begin
      reg_write(gate_reg(g, G_CYCLE), 32'(gates[g].cycle_ns));
      reg_write(gate_reg(g, G_EXTENSION), 32'd0);
      reg_write(gate_reg(g, G_BASE_NS), 32'(base % 1_000_000_000));
      reg_write(gate_reg(g, G_BASE_SEC_LO), 32'(base / 1_000_000_000));
      reg_write(gate_reg(g, G_BASE_SEC_HI), 32'd0);
      reg_write(gate_reg(g, G_COMMAND), 32'h1);
      idle(310);
    end
    // all pending, each with the change time asked for
    for (int unsigned g = 0; g < N_GATES; g++) begin
      logic [31:0] change_ns;
      logic [31:0] change_sec;
      reg_read(gate_reg(g, G_STATUS), value);
      reg_read(gate_reg(g, 12'h20), change_ns);
      reg_read(gate_reg(g, 12'h24), change_sec);
      if ((value[1:0] !== 2'b10) ||
          (longint'(change_sec) * 1_000_000_000 + longint'(change_ns) != base)) begin
        $error("gate %0d: STATUS 0x%0h, change at %0d s %0d ns, asked %0d ns", g, value,
               change_sec, change_ns, base);
        errors++;
      end
      gates[g].running = 1'b1;
      gates[g].origin = base;
    end
    if (now_ns() + 200 > base) begin
      $error("changes of all gates not pending before their change time");
      errors++;
    end
    // the first entry lands on every gate in the same cycle
    while (next_ns() < base) begin
      if (next_ns() + 60 < base) send_clear(streams[$urandom_range(streams.size() - 1)], 64, 1'b0);
      else @(negedge clk);
    end
    sample_status(N_GATES - 1);
    while (time_ns < base) @(negedge clk);
    sample_status(0);
    sample_status(N_GATES / 2);
    // idle, then with frames of the gates' streams
    watch_changes(watched, 200);
    fork
      watch_changes(watched, 300);
      gate_traffic(300, streams, 6, 200);
    join
    // steps forward and back while every gate runs
    step_watched(watched, 1'b0, 2_000_333);
    step_watched(watched, 1'b1, 777_001);
    step_watched(watched, 1'b0, 64'd3 * 1_000_000_000 + 41);
    step_watched(watched, 1'b1, 64'd2 * 1_000_000_000 + 1_000_013);
    drain();
    for (int unsigned s = 56; s < 64; s++) check_filter(s);
    $display("gate STATUS reads: %0d, %0d in the last cycle before a change, %0d in the first after",
             status_samples, change_samples[0], change_samples[1]);
    // leave every gate disabled, which drops its list
    for (int unsigned g = 0; g < N_GATES; g++) begin
      clear_gate(g);
      write_gate_control(g);
    end
  endtask

  // STEP JUST BEFORE AN ENTRY END ON EVERY GATE
  // Every gate runs entries of 5 us, with its origin between 10 and 120 ns
  // after a common base, and each step point falls on that base in the
  // cycle. Every gate then changes within 128 ns of the step point, and each
  // round reads a quarter of the gates in the first cycle at or after their
  // change.
  task automatic run_all();
    test_registers();
    test_sdu();
    test_event_clear();
    test_thresholds();
    test_mark_red();
    test_meter_write_race(40);
    test_gate_all();
    test_gate_edges(12);
    test_gate_schedule();
    test_gate_errors();
    test_gate_short();
    test_gate_steps();
    test_random(3000);
    test_counter_clear(30);
    test_gate_cut(30_000, 10_000);
    test_gate_cut(25_000, 21_500);
    test_gate_step_edge();
    test_gate_step_old_entry();
    test_gate_busy();
    test_gate_pending_steps();
    test_reset();
  endtask

  task automatic test_gate_step_ends();
    longint unsigned base;
    longint unsigned offset[N_GATES];
    logic [31:0] value;
    $display("a step just before an entry end on every stream gate");
    base = now_ns() + longint'(N_GATES) * 900 + 20_000;
    base = base - (base % 10_000);
    for (int unsigned g = 0; g < N_GATES; g++) begin
      clear_gate(g);
      gates[g].enable = 1'b1;
      gates[g].length = 2;
      gates[g].cycle_ns = 10_000;
      gates[g].list[0] = '{open: 1, ipv_valid: 1, ipv: g % 8, octet_max: 0, interval: 5_000};
      gates[g].list[1] = '{open: 0, ipv_valid: 0, ipv: 0, octet_max: 0, interval: 5_000};
      write_gate_list(g);
      write_gate_control(g);
      offset[g] = 10 + (110 * g) / (N_GATES - 1);
    end
    for (int unsigned g = 0; g < N_GATES; g++) begin
      reg_write(gate_reg(g, G_CYCLE), 32'(gates[g].cycle_ns));
      reg_write(gate_reg(g, G_EXTENSION), 32'd0);
      reg_write(gate_reg(g, G_BASE_NS), 32'((base + offset[g]) % 1_000_000_000));
      reg_write(gate_reg(g, G_BASE_SEC_LO), 32'((base + offset[g]) / 1_000_000_000));
      reg_write(gate_reg(g, G_BASE_SEC_HI), 32'd0);
      reg_write(gate_reg(g, G_COMMAND), 32'h1);
      idle(310);
      gates[g].running = 1'b1;
      gates[g].origin = base + offset[g];
    end
    while (now_ns() < base + 1_000) @(negedge clk);
    for (int unsigned g = 0; g < N_GATES; g++) begin
      reg_read(gate_reg(g, G_STATUS), value);
      if (value[0] !== 1'b1) begin
        $error("gate %0d: no list runs after its change time", g);
        errors++;
      end
    end
    for (int unsigned round = 0; round < 4; round++) begin
      longint unsigned point;
      @(negedge clk);
      step_at_ns = now_ns() + 1000;
      step_negative = round[0];
      // a step point on the base in the cycle, 1 ms on
      if (round[0]) step_offset_ns = (step_at_ns - base) % 10_000 + 1_000_000;
      else step_offset_ns = (10_000 - (step_at_ns - base) % 10_000) % 10_000 + 1_000_000;
      step_pending = 1'b1;
      while (step_pending) @(negedge clk);
      point = step_point;
      for (int unsigned g = round; g < N_GATES; g += 4) begin
        while (time_ns < point + offset[g]) @(negedge clk);
        sample_status(g);
      end
      idle(4000);
    end
    for (int unsigned g = 0; g < N_GATES; g++) begin
      clear_gate(g);
      write_gate_control(g);
    end
  endtask

  // A step with reads of the gates during its lead, in the first cycle after
  // it and around the changes that follow
  task automatic step_watched(input int unsigned watched[$], input bit negative,
                              input longint unsigned offset);
    int unsigned streams[$];
    streams = '{56, 57, 58, 59};
    @(negedge clk);
    step_at_ns = now_ns() + 1000;
    step_negative = negative;
    step_offset_ns = offset;
    step_pending = 1'b1;
    while (now_ns() + 150 < step_at_ns) begin
      if ($urandom_range(1)) send_clear(streams[$urandom_range(3)], 60 + $urandom_range(100), 1'b0);
      else sample_status(watched[$urandom_range(watched.size() - 1)]);
    end
    while (step_pending) @(negedge clk);
    begin
      int unsigned g;
      g = watched[$urandom_range(watched.size() - 1)];
      if (gate_at(g, step_point).finish >= step_point + 128) sample_status(g);
    end
    after_step();
    // frames whose SFD came before the step, in the old epoch
    for (int unsigned n = 0; n < 6; n++) send_clear(streams[$urandom_range(3)], 64, 1'b0);
    watch_changes(watched, 60);
  endtask

  // TIME STEPS
  // The list keeps its place on the new time across steps forward and back,
  // small and large. No frame is checked within 100 ns of a step.
  task automatic time_step(input bit negative, input longint unsigned offset);
    int unsigned streams[$];
    streams = '{10, 11, 12};
    @(negedge clk);
    step_at_ns = now_ns() + 1000;
    step_negative = negative;
    step_offset_ns = offset;
    step_pending = 1'b1;
    while (now_ns() + 120 < step_at_ns) begin
      send_clear(streams[$urandom_range(2)], 60 + $urandom_range(200), 1'b0);
      idle($urandom_range(40));
    end
    while (step_pending) @(negedge clk);
    after_step();
  endtask

  // A change less than 128 ns after the step point may land late by the
  // refills of every gate, so no frame is checked until that time is over.
  task automatic after_step();
    $display("step point %0d ns, taken at %0d ns", step_point, time_ns);
    idle(40);
    while (now_ns() < step_point + 128 + 3 * (N_GATES + 8)) @(negedge clk);
  endtask

  task automatic test_gate_steps();
    int unsigned streams[$];
    $display("time steps during a stream gate list");
    streams = '{10, 11, 12};
    time_step(1'b0, 3_333_333);
    gate_traffic(100, streams, 1500, 400);
    time_step(1'b1, 1_234_567);
    gate_traffic(100, streams, 1500, 400);
    time_step(1'b0, 64'd1_700_000_000 * 1_000_000_000 + 250);
    gate_traffic(100, streams, 1500, 400);
    time_step(1'b1, 64'd999_999_999);
    gate_traffic(100, streams, 1500, 400);
    drain();
    for (int unsigned s = 10; s < 13; s++) check_filter(s);
  endtask

  // CORE RESET IN MID-TRAFFIC
  // Frames in flight are lost, and the unit comes back with every table
  // cleared. A register access presented in the first cycle after reset is
  // served while the sweep runs.
  task automatic test_reset();
    logic [31:0] value;
    $display("core reset in mid-traffic");
    fork
      begin : traffic
        forever begin
          send_clear($urandom_range(N_STREAMS - 1), random_length(), $urandom_range(1));
          idle($urandom_range(3));
        end
      end
      begin
        idle(200 + $urandom_range(20));
      end
    join_any
    disable fork;
    @(negedge clk);
    rst_n = 1'b0;
    req_valid = 1'b0;
    expected.delete();
    idle(3);
    rst_n   = 1'b1;
    reg_req = '{valid: 1'b1, write: 1'b0, addr: {4'd0, STATUS}, wdata: '0, wstrb: 4'hF};
    do @(negedge clk); while (!reg_rsp.ready);
    value = reg_rsp.rdata;
    if (reg_rsp.error || (value[0] !== 1'b0)) begin
      $error("first access after reset: error %0b STATUS 0x%0h", reg_rsp.error, value);
      errors++;
    end
    reg_req = '0;
    // a command issued during the sweep is answered after it
    begin
      tbl_rsp_t rsp;
      table_cmd(TABLE_FILTER, TBL_OP_READ, 5, '0, rsp);
      if (!init_done || (rsp.status != TBL_OK) || (rsp.data != '0)) begin
        $error("command during the sweep: init %0b status %0d", init_done, rsp.status);
        errors++;
      end
    end
    while (!init_done) @(negedge clk);
    for (int unsigned m = 0; m < N_METERS; m++) clear_meter(m);
    for (int unsigned s = 0; s < N_STREAMS; s++) clear_filter(s);
    for (int unsigned g = 0; g < N_GATES; g++) clear_gate(g);
    for (int unsigned s = 0; s < N_STREAMS; s += 7) check_filter(s);
    for (int unsigned m = 0; m < N_METERS; m += 3) check_meter(m);
    for (int unsigned g = 0; g < N_GATES; g++) begin
      reg_read(gate_reg(g, G_STATUS), value);
      if (value !== 32'h4) begin
        $error("gate %0d STATUS 0x%0h after reset", g, value);
        errors++;
      end
    end
    reg_read(EVENTS, value);
    if (value !== 0) begin
      $error("EVENTS 0x%0h after reset", value);
      errors++;
    end
    for (int unsigned n = 0; n < 40; n++) begin
      send($urandom_range(N_STREAMS - 1), random_length(), $urandom_range(1));
    end
    drain();
  endtask

  // REGISTERS
  task automatic test_registers();
    logic [31:0] value;
    logic [31:0] kept;
    bit error;
    $display("registers");
    reg_read(STATUS, value);
    if (value[0] !== 1'b1) begin
      $error("STATUS shows init not done");
      errors++;
    end
    reg_read(GEOMETRY, value);
    if (value !== {8'd0, 8'(N_GATES), 16'(N_STREAMS)}) begin
      $error("GEOMETRY 0x%0h", value);
      errors++;
    end
    reg_read(METERS, value);
    if (value !== N_METERS) begin
      $error("METERS %0d", value);
      errors++;
    end
    reg_access(1'b1, GEOMETRY, 32'h1, value, error);
    if (!error) begin
      $error("write to GEOMETRY not refused");
      errors++;
    end
    reg_access(1'b0, 12'hFFC, '0, value, error);
    if (!error) begin
      $error("unmapped offset not refused");
      errors++;
    end
    // the gate after the last is not decoded, and a write there changes no gate
    reg_read(gate_reg(0, G_CONTROL), kept);
    reg_access(1'b0, gate_reg(N_GATES, G_CONTROL), '0, value, error);
    if (!error) begin
      $error("read of missing gate %0d not refused", N_GATES);
      errors++;
    end
    reg_access(1'b1, gate_reg(N_GATES, G_CONTROL), ~kept, value, error);
    if (!error) begin
      $error("write to missing gate %0d not refused", N_GATES);
      errors++;
    end
    reg_read(gate_reg(0, G_CONTROL), value);
    if (value !== kept) begin
      $error("gate 0 CONTROL 0x%0h after a write beyond the gates, was 0x%0h", value, kept);
      errors++;
    end
    test_table_errors();
  endtask

  // Refused commands change nothing
  task automatic test_table_errors();
    tbl_rsp_t rsp;
    logic [255:0] data;
    $display("refused table commands");
    table_cmd(8'h1B, TBL_OP_READ, 0, '0, rsp);
    expect_status(rsp, TBL_BAD_TABLE, "unknown table");
    table_cmd(TABLE_FILTER, TBL_OP_INSERT, 0, '0, rsp);
    expect_status(rsp, TBL_BAD_INDEX, "filter insert");
    table_cmd(TABLE_FILTER, TBL_OP_READ, N_STREAMS, '0, rsp);
    expect_status(rsp, TBL_BAD_INDEX, "filter beyond the streams");
    data = '0;
    data[39:32] = 8'(N_GATES);
    data[15:0] = 16'd77;
    table_cmd(TABLE_FILTER, TBL_OP_WRITE, 0, data, rsp);
    expect_status(rsp, TBL_BAD_INDEX, "filter naming a missing gate");
    data = '0;
    data[48] = 1'b1;
    data[47:40] = 8'(N_METERS);
    table_cmd(TABLE_FILTER, TBL_OP_WRITE, 0, data, rsp);
    expect_status(rsp, TBL_BAD_INDEX, "filter naming a missing meter");
    check_filter(0);
    table_cmd(TABLE_METER, TBL_OP_READ, N_METERS, '0, rsp);
    expect_status(rsp, TBL_BAD_INDEX, "meter beyond the meters");
    table_cmd(TABLE_GATE, TBL_OP_READ, (1 << 5) | 8, '0, rsp);
    expect_status(rsp, TBL_BAD_INDEX, "gate entry 8");
    table_cmd(TABLE_GATE, TBL_OP_READ, N_GATES << 5, '0, rsp);
    expect_status(rsp, TBL_BAD_INDEX, "missing gate");
  endtask

  task automatic expect_status(input tbl_rsp_t rsp, input tbl_status_e status, input string what);
    if ((rsp.status != status) || (rsp.data != '0)) begin
      $error("%s: status %0d, expected %0d", what, rsp.status, status);
      errors++;
    end
  endtask

  // MAIN
  initial begin
    logic [31:0] value;
    rst_n = 1'b0;
    reg_req = '0;
    tbl_req = '0;
    req_valid = 1'b0;
    req = '0;
    errors = 0;
    checked = 0;
    collect = 1'b0;
    outcomes = '{0, 0, 0, 0};
    irq_pulses = 0;
    time_ns = 64'd10_000_000_000;
    time_frac = '0;
    cycle = 0;
    epoch = '0;
    step_pending = 1'b0;
    step_negative = 1'b0;
    step_at_ns = 0;
    step_offset_ns = 0;
    stepped = 1'b0;
    step_point = 0;
    generation = 0;
    status_samples = 0;
    change_samples = '{0, 0};
    sfd_cycles_seen = '{0, 0, 0, 0};
    for (int unsigned g = 0; g < N_GATES; g++) clear_gate(g);
    for (int unsigned m = 0; m < N_METERS; m++) clear_meter(m);
    for (int unsigned s = 0; s < N_STREAMS; s++) clear_filter(s);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(negedge clk);

    if (STEP_ENDS) begin
      test_gate_step_ends();
    end else begin
      run_all();
    end

    $display(
        "%0d results checked: %0d green, %0d yellow, %0d dropped before the meter, %0d meter drops",
        checked, outcomes[0], outcomes[1], outcomes[2], outcomes[3]);
    $display("SFD leads in cycles: %0d below 1,000, %0d below 3,000, %0d below 6,000, %0d above",
             sfd_cycles_seen[0], sfd_cycles_seen[1], sfd_cycles_seen[2], sfd_cycles_seen[3]);
    if (errors == 0 && (STEP_ENDS ? status_samples > 0 : checked > 0)) $display("PASS %s", NAME);
    else $fatal(1, "FAIL %s: %0d errors", NAME, errors);
    $finish;
  end

endmodule
