// Flow meters at the extremes of rates, idle times and bucket sizes, against a token model.

`timescale 1ns / 1ps

module tb_psfp_meter_extremes #(
    parameter string       NAME      = "tb_psfp_meter_extremes",
    parameter int unsigned AGE_W     = 32,       // meter clock width of the DUT
    parameter int unsigned LONG_IDLE = 1 << 21   // longest idle time run, cycles
);
  import mtn_pkg::*;

  localparam realtime PERIOD = 2.7778ns;
  localparam int unsigned N_STREAMS = 256;
  localparam int unsigned N_GATES = 8;
  localparam int unsigned N_METERS = 256;
  localparam int unsigned LATENCY = 4;
  localparam int unsigned FRAC = 20;
  localparam longint unsigned AGE_LIMIT = 64'd1 << (AGE_W - 1);
  localparam longint unsigned RATE_MAX = 64'hFF_FFFF;
  localparam longint unsigned BURST_MAX = 64'hF_FFFF;
  localparam longint unsigned TOKEN_LIMIT = 64'd1 << 40;  // bucket width in tokens
  localparam logic [7:0] TABLE_FILTER = 8'h18;
  localparam logic [7:0] TABLE_METER = 8'h19;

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
    #400ms;
    $fatal(1, "watchdog: test did not finish");
  end

  // CORE CYCLES AND MASTER TIME
  // The stream gates stay disabled, so the time only has to advance.
  longint unsigned cycle;

  always @(posedge clk) cycle <= cycle + 1;

  always_comb begin
    bcast = '0;
    bcast.now.sec = SEC_W'(20 + cycle / 360_000_000);
    bcast.now.ns = NS_W'((cycle % 360_000_000) * 25 / 9);
  end

  // CHECK CATEGORIES
  typedef enum int unsigned {
    CAT_RATES,
    CAT_IDLE,
    CAT_SATURATION,
    CAT_WIDE_PRODUCT,
    CAT_BUCKETS,
    CAT_COUPLING,
    CAT_COLOR,
    CAT_THRESHOLD,
    CAT_BACK_TO_BACK,
    CAT_WRITE_RACE,
    CAT_READ_RACE,
    CAT_RANDOM,
    CAT_TABLE_READ,
    CAT_COUNT
  } category_e;

  string category_names[CAT_COUNT] = '{
      "rates 0, 1, max and wide",
      "idle times",
      "elapsed count saturation",
      "refill product past the bucket width",
      "bucket sizes 0, small and max",
      "coupling overflow",
      "color modes",
      "exact thresholds",
      "back-to-back and interleaved",
      "meter write among frames",
      "meter read among frames",
      "random mix",
      "bucket level reads"
  };
  int unsigned category_min[CAT_COUNT];
  int unsigned checks[CAT_COUNT];
  category_e category;

  // MODEL
  typedef struct {
    longint unsigned cir;
    longint unsigned eir;
    longint unsigned cbs;
    longint unsigned ebs;
    bit coupled;
    bit aware;
    bit drop_yellow;
    bit red_enable;
    bit mark_red;
  } meter_cfg_t;

  typedef struct {
    meter_cfg_t cfg;
    longint unsigned c;
    longint unsigned e;
    bit mark_red;
    longint unsigned last;
    bit written;
  } meter_t;

  typedef struct {
    int unsigned max_sdu;
    bit meter_enable;
    int unsigned meter;
    int unsigned red;
  } filter_t;

  meter_t meters[N_METERS];
  filter_t filters[N_STREAMS];

  // Elapsed time, refill and color of one frame on meter state m
  function automatic psfp_res_t meter_frame(inout meter_t m, input int unsigned length,
                                            input bit dei, input longint unsigned at,
                                            input bit passed, output bit wide);
    psfp_res_t result;
    longint unsigned dt;
    longint unsigned c_fill;
    longint unsigned e_fill;
    longint unsigned overflow;
    longint unsigned tokens;
    result = '0;
    result.drop = DROP_NONE;
    dt = (at >= m.last) ? at - m.last : 0;
    if (dt > AGE_LIMIT) dt = AGE_LIMIT;
    m.last = at;
    wide = (m.cfg.cir * dt >= TOKEN_LIMIT) || (m.cfg.eir * dt >= TOKEN_LIMIT);

    c_fill = m.c + m.cfg.cir * dt;
    overflow = 0;
    if (c_fill > (m.cfg.cbs << FRAC)) begin
      overflow = c_fill - (m.cfg.cbs << FRAC);
      c_fill = m.cfg.cbs << FRAC;
    end
    e_fill = m.e + m.cfg.eir * dt + (m.cfg.coupled ? overflow : 0);
    if (e_fill > (m.cfg.ebs << FRAC)) e_fill = m.cfg.ebs << FRAC;
    m.c = c_fill;
    m.e = e_fill;
    if (!passed) return result;

    tokens = longint'(length + 4) << FRAC;
    if (m.mark_red) begin
      result.drop = DROP_METER;
    end else if ((!m.cfg.aware || !dei) && (tokens <= m.c)) begin
      m.c -= tokens;
    end else if (tokens <= m.e) begin
      m.e -= tokens;
      if (m.cfg.drop_yellow) result.drop = DROP_METER;
      else result.drop_eligible = 1'b1;
    end else begin
      result.drop = DROP_METER;
      if (m.cfg.red_enable) m.mark_red = 1'b1;
    end
    return result;
  endfunction

  function automatic psfp_res_t model(input int unsigned stream, input int unsigned length,
                                      input bit dei, input longint unsigned at, output bit wide);
    psfp_res_t result;
    bit passed;
    result = '0;
    result.drop = DROP_NONE;
    wide = 1'b0;
    passed = (filters[stream].max_sdu == 0) || (length - 12 <= filters[stream].max_sdu);
    if (!passed) result.drop = DROP_SDU;
    if (filters[stream].meter_enable) begin
      psfp_res_t metered;
      metered = meter_frame(meters[filters[stream].meter], length, dei, at, passed, wide);
      if (passed) result = metered;
      if (result.drop == DROP_METER) filters[stream].red++;
    end
    return result;
  endfunction

  function automatic void restart(inout meter_t m, input meter_cfg_t cfg);
    m.cfg = cfg;
    m.c = cfg.cbs << FRAC;
    m.e = cfg.ebs << FRAC;
    m.mark_red = cfg.mark_red;
    m.written = 1'b1;
  endfunction

  // DRIVERS
  localparam longint unsigned REG_ANSWER_LIMIT = 1000;
  localparam longint unsigned TABLE_ANSWER_LIMIT = 1000;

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

  function automatic logic [255:0] meter_data(meter_cfg_t cfg);
    logic [255:0] data;
    data = '0;
    data[23:0] = 24'(cfg.cir);
    data[55:32] = 24'(cfg.eir);
    data[83:64] = 20'(cfg.cbs);
    data[115:96] = 20'(cfg.ebs);
    data[128] = cfg.coupled;
    data[129] = cfg.aware;
    data[130] = cfg.drop_yellow;
    data[131] = cfg.red_enable;
    data[132] = cfg.mark_red;
    return data;
  endfunction

  task automatic write_meter(input int unsigned m, input meter_cfg_t cfg);
    tbl_rsp_t rsp;
    table_cmd(TABLE_METER, TBL_OP_WRITE, m, meter_data(cfg), rsp);
    if (rsp.status != TBL_OK) begin
      $error("meter %0d write status %0d", m, rsp.status);
      errors++;
    end
    restart(meters[m], cfg);
  endtask

  task automatic write_filter(input int unsigned s, input int unsigned max_sdu,
                              input bit meter_enable, input int unsigned m);
    logic [255:0] data;
    tbl_rsp_t rsp;
    data = '0;
    data[15:0] = 16'(max_sdu);
    data[31] = 1'b1;
    data[47:40] = 8'(m);
    data[48] = meter_enable;
    table_cmd(TABLE_FILTER, TBL_OP_WRITE, s, data, rsp);
    if (rsp.status != TBL_OK) begin
      $error("filter %0d write status %0d", s, rsp.status);
      errors++;
    end
    filters[s] = '{max_sdu: max_sdu, meter_enable: meter_enable, meter: m, red: 0};
  endtask

  function automatic bit meter_read_matches(tbl_rsp_t rsp, meter_t m);
    return (rsp.status == TBL_OK) && (rsp.data[23:0] == 24'(m.cfg.cir)) &&
        (rsp.data[55:32] == 24'(m.cfg.eir)) && (rsp.data[83:64] == 20'(m.cfg.cbs)) &&
        (rsp.data[115:96] == 20'(m.cfg.ebs)) &&
        (rsp.data[131:128] == {m.cfg.red_enable, m.cfg.drop_yellow, m.cfg.aware, m.cfg.coupled}) &&
        (rsp.data[132] == m.mark_red) && (rsp.data[191:160] == 32'(m.c >> (FRAC - 12))) &&
        (rsp.data[223:192] == 32'(m.e >> (FRAC - 12)));
  endfunction

  // Tokens read back in bytes with 12 fraction bits, the low 8 of the 20 cut
  task automatic check_meter(input int unsigned m);
    tbl_rsp_t rsp;
    table_cmd(TABLE_METER, TBL_OP_READ, m, '0, rsp);
    checks[CAT_TABLE_READ]++;
    if (!meter_read_matches(rsp, meters[m])) begin
      $error(
          "meter %0d read: cir %0d eir %0d cbs %0d ebs %0d flags %b tokens %0d %0d, expected %0d %0d %0d %0d %b %0d %0d",
          m, rsp.data[23:0], rsp.data[55:32], rsp.data[83:64], rsp.data[115:96],
          rsp.data[132:128], rsp.data[191:160], rsp.data[223:192], meters[m].cfg.cir,
          meters[m].cfg.eir, meters[m].cfg.cbs, meters[m].cfg.ebs,
          {meters[m].mark_red, meters[m].cfg.red_enable, meters[m].cfg.drop_yellow,
           meters[m].cfg.aware, meters[m].cfg.coupled}, meters[m].c >> (FRAC - 12),
          meters[m].e >> (FRAC - 12));
      errors++;
    end
  endtask

  task automatic check_red(input int unsigned s);
    tbl_rsp_t rsp;
    table_cmd(TABLE_FILTER, TBL_OP_READ, s, '0, rsp);
    if ((rsp.status != TBL_OK) || (rsp.data[223:192] != filters[s].red)) begin
      $error("filter %0d red count %0d, expected %0d", s, rsp.data[223:192], filters[s].red);
      errors++;
    end
  endtask

  // REQUESTS
  // Each request is modeled at once, in request order, unless its result is
  // collected for a later search over the split of a meter write.
  typedef struct {
    longint unsigned due;
    int unsigned stream;
    int unsigned length;
    bit dei;
    longint unsigned at;
    bit collect;
    category_e category;
    bit wide;
    psfp_res_t res;
  } expect_t;

  expect_t expected[$];
  psfp_res_t observed[$];
  longint unsigned last_request;

  // One request in the coming cycle
  task automatic send(input int unsigned stream, input int unsigned length, input bit dei,
                      input bit collect = 1'b0);
    expect_t item;
    @(negedge clk);
    if (cycle < last_request + 2) begin
      $error("requests in cycles %0d and %0d", last_request, cycle);
      errors++;
    end
    last_request = cycle;
    req_valid = 1'b1;
    req = '0;
    req.stream = stream_t'(stream);
    req.src_port = port_t'($urandom_range(9));
    req.length = len_t'(length);
    req.tclass = class_t'($urandom_range(7));
    req.dei = dei;
    req.ts.sec = bcast.now.sec;
    req.ts.ns = bcast.now.ns;
    item.due = cycle + LATENCY;
    item.stream = stream;
    item.length = length;
    item.dei = dei;
    item.at = cycle;
    item.collect = collect;
    item.category = category;
    item.wide = 1'b0;
    item.res = '0;
    if (!collect) item.res = model(stream, length, dei, cycle, item.wide);
    expected.push_back(item);
    @(negedge clk);
    req_valid = 1'b0;
  endtask

  // Request at a given cycle, at least two after the last one
  task automatic send_at(input longint unsigned at, input int unsigned stream,
                         input int unsigned length, input bit dei);
    while (cycle + 1 < at) @(negedge clk);
    send(stream, length, dei);
    if (last_request != at) begin
      $error("request placed at cycle %0d, wanted %0d", last_request, at);
      errors++;
    end
  endtask

  // The wanted cycle, or the first one still open for a request
  function automatic longint unsigned earliest(input longint unsigned at);
    if (at < cycle + 1) at = cycle + 1;
    if (at < last_request + 2) at = last_request + 2;
    return at;
  endfunction

  task automatic idle(input longint unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic drain();
    while (expected.size() != 0) @(negedge clk);
    idle(4);
  endtask

  // RESULT CHECK
  int unsigned colors[3];  // green, yellow passed, meter drops

  always @(negedge clk) begin
    if (rst_n) begin
      if (expected.size() != 0 && expected[0].due == cycle) begin
        expect_t item;
        item = expected.pop_front();
        if (!res_valid) begin
          $error("no result for stream %0d at cycle %0d", item.stream, cycle);
          errors++;
        end else if (item.collect) begin
          observed.push_back(res);
        end else begin
          checks[item.category]++;
          if (item.wide) checks[CAT_WIDE_PRODUCT]++;
          if (res !== item.res) begin
            $error(
                "stream %0d meter %0d length %0d dei %0b requested at cycle %0d: drop %0d yellow %0b ipv %0b/%0d, expected drop %0d yellow %0b",
                item.stream, filters[item.stream].meter, item.length, item.dei, item.at, res.drop,
                res.drop_eligible, res.ipv_valid, res.ipv, item.res.drop, item.res.drop_eligible);
            errors++;
          end
          if (res.drop == DROP_METER) colors[2]++;
          else if (res.drop_eligible) colors[1]++;
          else if (res.drop == DROP_NONE) colors[0]++;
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

  function automatic longint unsigned pick_rate();
    case ($urandom_range(5))
      0: return 0;
      1: return 1;
      2: return RATE_MAX;
      3: return RATE_MAX - $urandom_range(15);
      default: return log_uniform(1, 24);
    endcase
  endfunction

  function automatic longint unsigned pick_burst();
    case ($urandom_range(6))
      0: return 0;
      1: return $urandom_range(64, 1);
      2: return BURST_MAX;
      3: return BURST_MAX - $urandom_range(2100);
      4: return 64 + $urandom_range(2000);
      default: return log_uniform(6, 20);
    endcase
  endfunction

  function automatic meter_cfg_t random_cfg();
    meter_cfg_t cfg;
    cfg.cir = pick_rate();
    cfg.eir = pick_rate();
    cfg.cbs = pick_burst();
    cfg.ebs = pick_burst();
    cfg.coupled = $urandom_range(1);
    cfg.aware = $urandom_range(1);
    cfg.drop_yellow = ($urandom_range(3) == 0);
    cfg.red_enable = ($urandom_range(5) == 0);
    cfg.mark_red = 1'b0;
    return cfg;
  endfunction

  function automatic meter_cfg_t plain_cfg(longint unsigned cir, longint unsigned eir,
                                           longint unsigned cbs, longint unsigned ebs);
    meter_cfg_t cfg;
    cfg = '{cir: cir, eir: eir, cbs: cbs, ebs: ebs, coupled: 0, aware: 0, drop_yellow: 0,
            red_enable: 0, mark_red: 0};
    return cfg;
  endfunction

  function automatic int unsigned random_length();
    case ($urandom_range(3))
      0: return 60;
      1: return 2044;
      default: return 60 + $urandom_range(1984);
    endcase
  endfunction

  // Stream s meters on meter s, with no SDU limit, unless a test says otherwise
  task automatic bind_streams();
    for (int unsigned s = 0; s < N_STREAMS; s++) write_filter(s, 0, 1'b1, s % N_METERS);
  endtask

  // DIRECTED: RATES AT 0, 1, THE MAXIMUM AND WIDE VALUES
  // Every pair of the rates below as CIR and EIR, on small and large
  // buckets, with gaps from 0 to a few thousand cycles.
  task automatic test_rates();
    longint unsigned rates[8];
    $display("rates at the extremes");
    category = CAT_RATES;
    rates = '{0, 1, 2, RATE_MAX, RATE_MAX - 1, 64'h80_0000, 64'h7F_FFFF, 64'hAA_AAAA};
    for (int unsigned k = 0; k < 8; k++) begin
      for (int unsigned j = 0; j < 3; j++) begin
        meter_cfg_t cfg;
        int unsigned m;
        m = 8 * j + k;
        cfg = plain_cfg(rates[k], rates[(k+j+3)%8], 1 << (4 + 5 * j), 2048 << j);
        cfg.coupled = j[0];
        write_meter(m, cfg);
        for (int unsigned n = 0; n < 24; n++) begin
          send(m, random_length(), $urandom_range(1));
          idle((n % 4 == 0) ? 0 : $urandom_range(1 << (n % 13)));
        end
      end
    end
    drain();
    for (int unsigned m = 0; m < 24; m++) check_meter(m);
  endtask

  // DIRECTED: IDLE TIMES UP TO THE LONGEST RUN
  // Gaps double from 2 cycles to LONG_IDLE, with slow and maximum rates, so
  // that the refill product passes the 40-bit bucket width at the longer gaps.
  task automatic test_idle();
    $display("idle times up to %0d cycles", LONG_IDLE);
    category = CAT_IDLE;
    write_meter(30, plain_cfg(1, 3, BURST_MAX, BURST_MAX));
    write_meter(31, plain_cfg(RATE_MAX, RATE_MAX, BURST_MAX, BURST_MAX));
    write_meter(32, plain_cfg(RATE_MAX, 1, 2000, BURST_MAX));
    meters[32].cfg.coupled = 1'b1;
    write_meter(32, meters[32].cfg);
    write_meter(33, plain_cfg(37, RATE_MAX, 0, 100));
    write_meter(34, plain_cfg(RATE_MAX, RATE_MAX, 100, BURST_MAX));
    meters[34].cfg.coupled = 1'b1;
    write_meter(34, meters[34].cfg);
    for (int unsigned m = 30; m < 35; m++) begin
      // empty both buckets
      repeat (2 * (BURST_MAX / 2048) + 4) send(m, 2044, 1'b0);
    end
    drain();
    for (int unsigned m = 30; m < 35; m++) check_meter(m);
    for (longint unsigned gap = 2; gap <= LONG_IDLE; gap = gap * 2) begin
      for (int unsigned m = 30; m < 35; m++) begin
        send_at(earliest(meters[m].last + gap + $urandom_range(1)), m, random_length(), 1'b0);
      end
      for (int unsigned m = 30; m < 35; m++) send(m, 2044, 1'b0);
      if (gap >= 1024) begin
        drain();
        for (int unsigned m = 30; m < 35; m++) check_meter(m);
      end
    end

    // random rates and gaps whose products stay below the bucket size
    for (int unsigned round = 0; round < 12; round++) begin
      longint unsigned gap;
      for (int unsigned m = 35; m < 39; m++) begin
        meter_cfg_t cfg;
        cfg = plain_cfg(log_uniform(8, 19), log_uniform(8, 19), BURST_MAX, BURST_MAX);
        cfg.coupled = $urandom_range(1);
        write_meter(m, cfg);
        repeat (2 * (BURST_MAX / 2048) + 4) send(m, 2044, 1'b0);
      end
      gap = log_uniform(10, $clog2(LONG_IDLE));
      for (int unsigned m = 35; m < 39; m++) begin
        send_at(earliest(meters[m].last + gap + $urandom_range(1023)), m, random_length(), 1'b0);
      end
      drain();
      for (int unsigned m = 35; m < 39; m++) check_meter(m);
    end
  endtask

  // Random rates and gaps on 64 meters at once, each gap up to LONG_IDLE
  task automatic test_products(input int unsigned rounds);
    $display("random products on 64 meters");
    category = CAT_IDLE;
    for (int unsigned round = 0; round < rounds; round++) begin
      longint unsigned order[$];
      for (int unsigned m = 170; m < 234; m++) begin
        meter_cfg_t cfg;
        cfg = plain_cfg(log_uniform(1, 24), log_uniform(1, 24), BURST_MAX - $urandom_range(1000),
                        BURST_MAX - $urandom_range(1000));
        cfg.coupled = $urandom_range(1);
        write_meter(m, cfg);
      end
      for (int unsigned m = 170; m < 234; m++) begin
        repeat (2 * (BURST_MAX / 2048) + 4) send(m, 2044, 1'b0);
      end
      for (int unsigned m = 170; m < 234; m++) begin
        order.push_back(((meters[m].last + log_uniform(1, $clog2(LONG_IDLE))) << 8) | m);
      end
      order.sort();
      foreach (order[k]) send_at(earliest(order[k] >> 8), order[k] & 8'hFF, random_length(), 1'b0);
      drain();
      for (int unsigned m = 170; m < 234; m++) check_meter(m);
    end
  endtask

  // DIRECTED: SATURATION OF THE ELAPSED COUNT
  // Gaps around AGE_LIMIT and past the counter width. A CIR of 256 shows a
  // single cycle in the tokens read back, and the maximum rate passes the
  // bucket width.
  task automatic test_saturation();
    longint unsigned gaps[8];
    $display("elapsed count saturation at %0d cycles", AGE_LIMIT);
    category = CAT_SATURATION;
    gaps = '{AGE_LIMIT - 1, AGE_LIMIT, AGE_LIMIT + 1, AGE_LIMIT + 2, 2 * AGE_LIMIT + 3,
             4 * AGE_LIMIT - 1, 4 * AGE_LIMIT + 5, 8 * AGE_LIMIT + 1};
    write_meter(40, plain_cfg(64'd1 << 8, 64'd1 << 7, BURST_MAX, BURST_MAX));
    write_meter(41, plain_cfg(RATE_MAX, RATE_MAX, BURST_MAX, BURST_MAX));
    write_meter(42, plain_cfg(3, 5, BURST_MAX, BURST_MAX));
    meters[42].cfg.coupled = 1'b1;
    write_meter(42, meters[42].cfg);
    for (int unsigned k = 0; k < 8; k++) begin
      for (int unsigned m = 40; m < 43; m++) begin
        // drain to a known low level, then wait
        while (meters[m].c >= (64'd2048 << FRAC) || meters[m].e >= (64'd2048 << FRAC)) begin
          send(m, 2044, 1'b0);
        end
        drain();
        send_at(last_request + gaps[k], m, 60 + $urandom_range(30), 1'b0);
        drain();
        check_meter(m);
      end
    end
  endtask

  // DIRECTED: BUCKET SIZES AT 0, SMALL AND THE MAXIMUM
  task automatic test_buckets();
    longint unsigned sizes[6];
    $display("bucket sizes");
    category = CAT_BUCKETS;
    sizes = '{0, 1, 63, 64, 2048, BURST_MAX};
    for (int unsigned i = 0; i < 6; i++) begin
      for (int unsigned j = 0; j < 6; j++) begin
        meter_cfg_t cfg;
        int unsigned m;
        m = 50 + 6 * i + j;
        cfg = plain_cfg(($urandom_range(1) != 0) ? RATE_MAX : log_uniform(10, 20),
                        ($urandom_range(1) != 0) ? 0 : log_uniform(10, 24), sizes[i], sizes[j]);
        cfg.coupled = $urandom_range(1);
        write_meter(m, cfg);
        check_meter(m);
        for (int unsigned n = 0; n < 8; n++) begin
          send(m, (n < 2) ? 60 : random_length(), 1'b0);
          idle($urandom_range(3) == 0 ? $urandom_range(5000) : 0);
        end
      end
    end
    drain();
    for (int unsigned m = 50; m < 86; m++) check_meter(m);
  endtask

  // DIRECTED: OVERFLOW OF THE COMMITTED BUCKET INTO THE EXCESS BUCKET
  // Large buckets (CBS + EBS up to 2 MiB) with the excess rate mostly at 0,
  // so that the excess bucket fills through the overflow when coupled.
  task automatic test_coupling();
    $display("coupling");
    category = CAT_COUPLING;
    for (int unsigned k = 0; k < 16; k++) begin
      meter_cfg_t cfg;
      int unsigned m;
      m = 90 + k;
      cfg = plain_cfg(k < 8 ? RATE_MAX : log_uniform(12, 24), (k % 4 == 3) ? 1 : 0,
                      k < 4 ? BURST_MAX : log_uniform(7, 20),
                      k % 2 == 0 ? BURST_MAX : log_uniform(7, 20));
      cfg.coupled = (k % 8) < 6;
      write_meter(m, cfg);
      // empty both, then refill over growing gaps
      repeat (2 * (BURST_MAX / 2048) + 4) send(m, 2044, 1'b0);
      for (int unsigned n = 0; n < 24; n++) begin
        idle(n < 12 ? $urandom_range(20) : $urandom_range(1 << (n - 6)));
        send(m, random_length(), 1'b0);
      end
      drain();
      check_meter(m);
    end
  endtask

  // DIRECTED: COLOR-AWARE AND COLOR-BLIND, DROP YELLOW, MARK RED
  task automatic test_color();
    $display("color modes");
    category = CAT_COLOR;
    for (int unsigned k = 0; k < 16; k++) begin
      meter_cfg_t cfg;
      int unsigned m;
      m = 110 + k;
      cfg = plain_cfg(log_uniform(10, 16), log_uniform(10, 16), 3000, 3000);
      cfg.aware = k[0];
      cfg.drop_yellow = k[1];
      cfg.red_enable = k[2];
      cfg.coupled = k[3];
      write_meter(m, cfg);
      for (int unsigned n = 0; n < 30; n++) begin
        send(m, random_length(), $urandom_range(1));
        idle($urandom_range(3) == 0 ? $urandom_range(3000) : $urandom_range(4));
      end
      drain();
      check_meter(m);
      check_red(m);
      // a write clears MarkAllFramesRed, or sets it as written
      cfg.mark_red = (k % 5 == 1);
      write_meter(m, cfg);
      check_meter(m);
      repeat (4) send(m, random_length(), $urandom_range(1));
      drain();
      check_meter(m);
      check_red(m);
    end
  endtask

  // DIRECTED: EXACT THRESHOLDS
  // The frame comes in the first cycle in which the committed or excess
  // bucket holds its length, or in the cycle before, at slow and odd rates.
  task automatic test_threshold();
    $display("exact thresholds");
    category = CAT_THRESHOLD;
    for (int unsigned k = 0; k < 40; k++) begin
      meter_cfg_t cfg;
      int unsigned m;
      int unsigned length;
      longint unsigned need;
      longint unsigned rate;
      longint unsigned gap;
      bit use_excess;
      m = 130 + k % 8;
      use_excess = k[3];
      cfg = plain_cfg(use_excess ? 0 : log_uniform(15, 22), use_excess ? log_uniform(15, 22) : 0,
                      use_excess ? 0 : 3000, use_excess ? 3000 : 0);
      if (k % 4 == 1) cfg.cir = use_excess ? 0 : 64'h1_0001 + $urandom_range(100);
      write_meter(m, cfg);
      repeat (2) send(m, 1400, 1'b0);  // leave under one frame of tokens
      length = 60 + $urandom_range(1400);
      rate = use_excess ? cfg.eir : cfg.cir;
      need = (longint'(length + 4) << FRAC);
      need = (need > (use_excess ? meters[m].e : meters[m].c)) ?
          need - (use_excess ? meters[m].e : meters[m].c) : 0;
      gap = (need + rate - 1) / rate;
      if (gap < 2) gap = 2;
      if (gap > 100_000) begin
        drain();
        continue;
      end
      send_at(last_request + gap - (k[1] ? 1 : 0) + (gap < 3 ? 1 : 0), m, length, 1'b0);
      drain();
      check_meter(m);
    end
  endtask

  // DIRECTED: BACK-TO-BACK FRAMES, INTERLEAVED WITH OTHER METERS
  // Requests every second cycle, the most the interface takes, on one meter
  // alone and alternating with others.
  task automatic test_back_to_back();
    $display("back-to-back frames");
    category = CAT_BACK_TO_BACK;
    for (int unsigned m = 140; m < 148; m++) write_meter(m, random_cfg());
    for (int unsigned burst = 0; burst < 24; burst++) begin
      int unsigned m;
      m = 140 + $urandom_range(7);
      for (int unsigned n = 0; n < 16; n++) begin
        case (burst % 3)
          0: send(m, random_length(), $urandom_range(1));
          1: send((n % 2 == 0) ? m : 140 + $urandom_range(7), random_length(), $urandom_range(1));
          default: begin
            send(m, random_length(), $urandom_range(1));
            idle($urandom_range(1));
          end
        endcase
      end
      idle($urandom_range(200));
    end
    drain();
    for (int unsigned m = 140; m < 148; m++) check_meter(m);
  endtask

  // DIRECTED: METER WRITE AMONG FRAMES OF THE METER
  // The frames of the meter must split at one point into a run on the old
  // configuration and state and a run on the restarted meter, and the tokens
  // read afterwards must be the new run's. Old and new runs differ in their
  // colors, so every split point is visible. Frames of other meters in the
  // same cycles are checked as usual.
  task automatic test_write_race(input int unsigned trials);
    int unsigned splits[13];
    $display("meter writes among frames of the meter");
    category = CAT_WRITE_RACE;
    splits = '{default: 0};
    for (int unsigned trial = 0; trial < trials; trial++) begin
      meter_t start;
      meter_cfg_t old_cfg;
      meter_cfg_t new_cfg;
      int unsigned lengths[12];
      bit deis[12];
      longint unsigned ats[12];
      int unsigned found;
      int unsigned red_before;
      tbl_rsp_t read_back;
      old_cfg = random_cfg();
      new_cfg = random_cfg();
      // old run red throughout, new run green, or the other way round
      if (trial % 2 == 0) begin
        old_cfg.mark_red = 1'b1;
        new_cfg.cbs = BURST_MAX;
        new_cfg.aware = 1'b0;
      end else begin
        old_cfg.cbs = BURST_MAX;
        old_cfg.aware = 1'b0;
        new_cfg.mark_red = 1'b1;
      end
      write_meter(150, old_cfg);
      write_meter(151, random_cfg());
      idle($urandom_range(50));
      send(150, random_length(), 1'b0);
      drain();
      start = meters[150];
      red_before = filters[150].red;
      observed.delete();
      fork
        begin
          for (int unsigned n = 0; n < 12; n++) begin
            lengths[n] = random_length();
            deis[n] = $urandom_range(1);
            send(150, lengths[n], deis[n], 1'b1);
            ats[n] = last_request;
            if ($urandom_range(2) == 0) send(151, random_length(), $urandom_range(1));
          end
        end
        begin
          tbl_rsp_t rsp;
          idle($urandom_range(30));
          table_cmd(TABLE_METER, TBL_OP_WRITE, 150, meter_data(new_cfg), rsp);
          if (rsp.status != TBL_OK) begin
            $error("meter 150 write status %0d", rsp.status);
            errors++;
          end
        end
      join
      drain();
      table_cmd(TABLE_METER, TBL_OP_READ, 150, '0, read_back);

      found = 13;
      for (int unsigned k = 0; (k <= 12) && (found == 13); k++) begin
        bit match;
        match = 1'b1;
        meters[150] = start;
        filters[150].red = red_before;
        for (int unsigned n = 0; n < 12; n++) begin
          psfp_res_t predicted;
          bit wide;
          if (n == k) restart(meters[150], new_cfg);
          predicted = model(150, lengths[n], deis[n], ats[n], wide);
          if (predicted !== observed[n]) match = 1'b0;
        end
        if (k == 12) restart(meters[150], new_cfg);
        if (!meter_read_matches(read_back, meters[150])) match = 1'b0;
        if (match) found = k;
      end
      checks[CAT_WRITE_RACE] += 12;
      if (found == 13) begin
        $error("meter write trial %0d: no split of the frames explains the results %p", trial,
               observed);
        errors++;
        meters[150] = start;
        restart(meters[150], new_cfg);
        meters[150].mark_red = read_back.data[132];
      end
      splits[found]++;
      check_red(150);
      check_meter(151);
    end
    $display("split points seen: %p", splits);
  endtask

  // DIRECTED: METER READ AMONG FRAMES OF THE METER
  // A read may miss the latest frames, so it must show the meter after some
  // prefix of the run.
  task automatic test_read_race(input int unsigned trials);
    int unsigned after[17];
    $display("meter reads among frames of the meter");
    category = CAT_BACK_TO_BACK;
    after = '{default: 0};
    for (int unsigned trial = 0; trial < trials; trial++) begin
      meter_t snapshots[$];
      tbl_rsp_t read_back;
      int unsigned m;
      int found;
      m = 160 + trial % 4;
      write_meter(m, random_cfg());
      snapshots.push_back(meters[m]);
      fork
        for (int unsigned n = 0; n < 16; n++) begin
          send(m, random_length(), $urandom_range(1));
          snapshots.push_back(meters[m]);
        end
        begin
          idle($urandom_range(28));
          table_cmd(TABLE_METER, TBL_OP_READ, m, '0, read_back);
        end
      join
      drain();
      found = -1;
      for (int k = 16; (k >= 0) && (found < 0); k--) begin
        if (meter_read_matches(read_back, snapshots[k])) found = k;
      end
      checks[CAT_READ_RACE]++;
      if (found < 0) begin
        $error("meter %0d read among frames: tokens %0d %0d match no prefix of the run", m,
               read_back.data[191:160], read_back.data[223:192]);
        errors++;
      end else begin
        after[16-found]++;
      end
      check_meter(m);
    end
    $display("frames after each read: %p", after);
  endtask

  // RANDOM MIX OVER EVERY METER
  task automatic test_random(input int unsigned frames);
    $display("random mix of %0d frames", frames);
    category = CAT_RANDOM;
    for (int unsigned m = 0; m < N_METERS; m++) write_meter(m, random_cfg());
    // a few streams drop by SDU and still refill their meter
    for (int unsigned s = 0; s < N_STREAMS; s += 17) write_filter(s, 200, 1'b1, s % N_METERS);
    for (int unsigned n = 0; n < frames; n++) begin
      int unsigned s;
      s = ($urandom_range(3) == 0) ? $urandom_range(7) : $urandom_range(N_STREAMS - 1);
      send(s, random_length(), $urandom_range(1));
      case ($urandom_range(9))
        0: idle($urandom_range(5_000));
        1, 2: idle($urandom_range(50));
        default: ;
      endcase
      if (n % 500 == 499) begin
        drain();
        check_meter($urandom_range(N_METERS - 1));
      end
    end
    drain();
    for (int unsigned m = 0; m < N_METERS; m++) check_meter(m);
    for (int unsigned s = 0; s < N_STREAMS; s += 5) check_red(s);
  endtask

  // MAIN
  initial begin
    for (int unsigned k = 0; k < CAT_COUNT; k++) category_min[k] = 100;
    category_min[CAT_SATURATION] = (AGE_W < 24) ? 15 : 0;
    category_min[CAT_WIDE_PRODUCT] = 20;
    category_min[CAT_TABLE_READ] = 300;
    category_min[CAT_THRESHOLD] = 25;
    category_min[CAT_WRITE_RACE] = 300;
    category_min[CAT_READ_RACE] = 60;
    rst_n = 1'b0;
    reg_req = '0;
    tbl_req = '0;
    req_valid = 1'b0;
    req = '0;
    errors = 0;
    cycle = 0;
    last_request = 0;
    colors = '{0, 0, 0};
    checks = '{default: 0};
    category = CAT_RANDOM;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(negedge clk);

    bind_streams();
    test_rates();
    test_buckets();
    test_coupling();
    test_color();
    test_threshold();
    test_back_to_back();
    test_write_race(30);
    test_read_race(60);
    test_idle();
    test_products(4);
    if (AGE_W < 24) test_saturation();
    test_random(6000);

    $display("%0d green, %0d yellow passed, %0d meter drops", colors[0], colors[1], colors[2]);
    for (int unsigned k = 0; k < CAT_COUNT; k++) begin
      $display("%s: %0d checks", category_names[k], checks[k]);
      if (checks[k] < category_min[k]) begin
        $error("%s: %0d checks, fewer than %0d", category_names[k], checks[k], category_min[k]);
        errors++;
      end
    end
    if (errors == 0) $display("PASS %s", NAME);
    else $fatal(1, "FAIL %s: %0d errors", NAME, errors);
    $finish;
  end

endmodule
