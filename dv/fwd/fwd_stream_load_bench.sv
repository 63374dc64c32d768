// One pipeline loaded with random destination-keyed streams.

`timescale 1ns / 1ps

module fwd_stream_load_bench #(
    parameter int unsigned N_LINE_PORTS  = 10,
    parameter int unsigned N_STREAMS     = 1024,
    parameter int unsigned N_STREAM_SETS = 1024,
    parameter string       NAME          = "cell switch"
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors_o
);

  localparam int unsigned FWD_LATENCY = 7;

  `include "fwd_model.svh"

  logic      rst_n = 1'b0;
  logic      hdr_valid = 1'b0;
  hdr_req_t  hdr = '0;
  logic      dec_valid;
  decision_t dec;
  tbl_req_t  tbl_req = '0;
  tbl_rsp_t  tbl_rsp;
  reg_req_t  reg_req = '0;
  reg_rsp_t  reg_rsp;
  logic      init_done;

  mtn_fwd_pipeline #(
      .N_LINE_PORTS (N_LINE_PORTS),
      .N_STREAMS    (N_STREAMS),
      .N_STREAM_SETS(N_STREAM_SETS)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .hdr_valid_i     (hdr_valid),
      .hdr_i           (hdr),
      .dec_valid_o     (dec_valid),
      .dec_o           (dec),
      .learn_valid_i   (1'b0),
      .learn_i         ('0),
      .tbl_req_i       (tbl_req),
      .tbl_rsp_o       (tbl_rsp),
      .reg_req_i       (reg_req),
      .reg_rsp_o       (reg_rsp),
      .init_done_o     (init_done),
      .irq_learn_drop_o()
  );

  `include "tb_fwd_common.svh"

  assign errors_o = errors;

  // Decisions are checked in order against the model.
  decision_t expected    [$];
  int        checked = 0;

  always @(negedge clk) begin
    if (dec_valid === 1'b1) begin
      if (expected.size() == 0) begin
        fail("decision without a header");
      end else begin
        decision_t e;
        e = expected.pop_front();
        if (dec !== e) fail($sformatf("%s: decision\n  seen     %p\n  expected %p", NAME, dec, e));
        checked++;
      end
    end
  end

  bit [59:0] keys[$];

  function automatic m_frame_t stream_frame(bit [59:0] key);
    m_frame_t f;
    foreach (f.bytes[i]) f.bytes[i] = 8'($urandom);
    for (int i = 0; i < 6; i++) f.bytes[i] = key[47-8*i-:8];
    f.bytes[6] = 8'h02;
    {f.bytes[12], f.bytes[13], f.bytes[14], f.bytes[15]} = {16'h8100, 4'h0, key[59:48]};
    {f.bytes[16], f.bytes[17]} = 16'h0800;
    f.nbytes = 64;
    f.port = $urandom_range(0, N_LINE_PORTS - 1);
    f.preempt = 1'b0;
    f.head = 12'($urandom);
    f.host = '0;
    return f;
  endfunction

  initial run();

  task automatic run();
    tbl_rsp_t rsp;
    int accepted = 0;
    done = 1'b0;
    m_reset();
    wait (start === 1'b1);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (init_done !== 1'b1) @(negedge clk);

    // Unique random keys, each inserted with its own handle
    while (keys.size() < N_STREAMS) begin
      bit [47:0] mac = {$urandom, $urandom};
      bit [59:0] key;
      int set, way, cam;
      mac[40] = 1'b0;
      key = m_key(12'($urandom_range(1, 4094)), mac);
      m_sid_find(0, key, set, way, cam);
      if (way < 0 && cam < 0) begin
        int index;
        tbl_status_e status = m_sid_insert(0, key, 10'(keys.size()), index);
        logic [255:0] data = m_key_data(key);
        data[105:96] = 10'(keys.size());
        tbl_expect(TBL_STREAM_ID, TBL_OP_INSERT, 0, data, status, "stream insert", rsp);
        if (rsp.status == TBL_OK) accepted++;
        if (status != TBL_OK)
          fail($sformatf("%s: the model refuses stream %0d", NAME, keys.size()));
        if (rsp.index != 16'(index)) fail("stream insert index");
        keys.push_back(key);
      end
    end
    reg_check(16'h034, m_cam_count(), "CAM entries");
    $display("%s: %0d of %0d destination-keyed streams accepted in %0d sets, %0d held in the CAM",
             NAME, accepted, N_STREAMS, N_STREAM_SETS, m_cam_count());

    // A handle past the table is refused.
    if (N_STREAMS < 1024) begin
      logic [255:0] data = m_key_data(m_key(12'd5, 48'h0200_0000_0001));
      data[105:96] = 10'(N_STREAMS);
      tbl_expect(TBL_STREAM_ID, TBL_OP_INSERT, 0, data, TBL_BAD_INDEX, "handle past the table",
                 rsp);
    end

    // Every stream is found by a header, one header per cycle
    foreach (keys[i]) begin
      m_frame_t f = stream_frame(keys[i]);
      @(negedge clk);
      hdr_valid = 1'b1;
      hdr = m_header(f);
      expected.push_back(m_decide(f));
    end
    @(negedge clk);
    hdr_valid = 1'b0;
    repeat (FWD_LATENCY + 2) @(negedge clk);
    if (expected.size() != 0 || checked != keys.size()) fail("decisions missing");

    // Deleting every key empties the CAM
    foreach (keys[i]) begin
      int index;
      logic [255:0] data = m_key_data(keys[i]);
      tbl_status_e status = m_sid_delete(0, keys[i], index);
      tbl_expect(TBL_STREAM_ID, TBL_OP_DELETE, 0, data, status, "stream delete", rsp);
    end
    reg_check(16'h034, 0, "CAM entries after deleting every stream");
    done = 1'b1;
  endtask

endmodule
