// One forwarding pipeline checked against the reference model.

`timescale 1ns / 1ps

module fwd_pipeline_bench #(
    parameter int unsigned N_LINE_PORTS  = 10,
    parameter int unsigned N_STREAMS     = 1024,
    parameter int unsigned N_STREAM_SETS = 16,
    parameter string       NAME          = "cell switch"
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors_o
);

  localparam int unsigned FWD_LATENCY = 7;

  `include "fwd_model.svh"

  logic       rst_n = 1'b0;
  logic       hdr_valid = 1'b0;
  hdr_req_t   hdr = '0;
  logic       dec_valid;
  decision_t  dec;
  logic       learn_valid = 1'b0;
  learn_req_t learn = '0;
  tbl_req_t   tbl_req = '0;
  tbl_rsp_t   tbl_rsp;
  reg_req_t   reg_req = '0;
  reg_rsp_t   reg_rsp;
  logic       init_done;
  logic       irq_learn_drop;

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
      .learn_valid_i   (learn_valid),
      .learn_i         (learn),
      .tbl_req_i       (tbl_req),
      .tbl_rsp_o       (tbl_rsp),
      .reg_req_i       (reg_req),
      .reg_rsp_o       (reg_rsp),
      .init_done_o     (init_done),
      .irq_learn_drop_o(irq_learn_drop)
  );

  `include "tb_fwd_common.svh"

  assign errors_o = errors;

  int cycle = 0;

  always @(posedge clk) cycle++;

  // DECISION CHECKER
  typedef struct {
    decision_t expected;
    decision_t alternative;  // also accepted while a table command races the header
    bit        race;
    int        sent_cycle;
  } pending_t;

  pending_t pending[$];
  int checked = 0;
  int raced = 0;
  int irq_pulses = 0;

  always @(negedge clk) begin
    if (irq_learn_drop === 1'b1) irq_pulses++;
    if (dec_valid === 1'b1) begin
      pending_t p;
      if (pending.size() == 0) begin
        fail("decision without a header");
      end else begin
        p = pending.pop_front();
        if (cycle - p.sent_cycle != FWD_LATENCY) begin
          fail($sformatf("decision latency %0d", cycle - p.sent_cycle));
        end
        if (dec !== p.expected && !(p.race && dec === p.alternative)) begin
          fail($sformatf(
               "decision mismatch for head %h\n  seen     %p\n  expected %p",
               dec.head,
               dec,
               p.expected
               ));
        end
        if (p.race && p.expected != p.alternative) raced++;
        checked++;
      end
    end else if (dec_valid !== 1'b0) begin
      fail("dec_valid unknown");
    end
  end

  // RACE STATE: the entry a racing command changes, saved before the change
  int race_kind = 0;  // 0 none, 1 VLAN, 2 FDB set, 3 stream set and CAM, 4 stream cfg
  bit race_on = 0;
  int race_index;
  bit race_source;
  bit [10:0] saved_member;
  bit [10:0] saved_untag;
  m_fdb_t saved_fdb[4];
  m_sid_t saved_sid[4];
  m_cam_t saved_cam[M_CAM];
  bit saved_class_valid;
  bit [2:0] saved_class;

  function automatic void race_swap();
    unique case (race_kind)
      1: begin
        {saved_member, m_member[race_index]} = {m_member[race_index], saved_member};
        {saved_untag, m_untag[race_index]}   = {m_untag[race_index], saved_untag};
      end
      2: begin
        for (int w = 0; w < 4; w++) begin
          m_fdb_t keep = m_fdb[race_index][w];
          m_fdb[race_index][w] = saved_fdb[w];
          saved_fdb[w] = keep;
        end
      end
      3: begin
        for (int w = 0; w < 4; w++) begin
          m_sid_t keep = m_sid[race_source][race_index][w];
          m_sid[race_source][race_index][w] = saved_sid[w];
          saved_sid[w] = keep;
        end
        for (int e = 0; e < M_CAM; e++) begin
          m_cam_t keep = m_cam[e];
          m_cam[e] = saved_cam[e];
          saved_cam[e] = keep;
        end
      end
      4: begin
        {saved_class_valid, m_cfg_class_valid[race_index]} = {
          m_cfg_class_valid[race_index], saved_class_valid
        };
        {saved_class, m_cfg_class[race_index]} = {m_cfg_class[race_index], saved_class};
      end
      default: ;
    endcase
  endfunction

  // HEADERS
  bit [11:0] head_count = 0;

  task automatic send_frame(m_frame_t f);
    pending_t p;
    @(negedge clk);
    f.head = head_count++;
    hdr_valid = 1'b1;
    hdr = m_header(f);
    p.expected = m_decide(f);
    p.race = race_on;
    p.alternative = p.expected;
    if (race_on) begin
      race_swap();
      p.alternative = m_decide(f);
      race_swap();
    end
    p.sent_cycle = cycle;
    pending.push_back(p);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      hdr_valid = 1'b0;
      hdr = '0;
    end
  endtask

  task automatic drain();
    idle(FWD_LATENCY + 2);
    if (pending.size() != 0) fail($sformatf("%0d decisions missing", pending.size()));
  endtask

  // STIMULUS POOLS
  bit [11:0] vid_pool[8] = '{12'd1, 12'd2, 12'd3, 12'd10, 12'd100, 12'd200, 12'd4094, 12'd4095};
  bit [47:0] mac_pool[$];
  bit [47:0] learned_pool[$];

  function automatic bit [47:0] random_mac(bit multicast);
    bit [47:0] mac = {$urandom, $urandom};
    mac[40] = multicast;
    return mac;
  endfunction

  function automatic bit [11:0] random_vid();
    return ($urandom_range(0, 9) == 0) ? 12'($urandom) : vid_pool[$urandom_range(0, 7)];
  endfunction

  function automatic m_frame_t random_frame();
    m_frame_t f;
    bit [47:0] dmac, smac;
    int pos;
    bit [15:0] etype;
    int kind = $urandom_range(0, 99);

    if (kind < 50) dmac = mac_pool[$urandom_range(0, mac_pool.size()-1)];
    else if (kind < 60) dmac = '1;
    else if (kind < 70) dmac = {44'h0180C200000, 4'($urandom)};
    else if (kind < 80 && learned_pool.size() > 0)
      dmac = learned_pool[$urandom_range(0, learned_pool.size()-1)];
    else dmac = random_mac($urandom_range(0, 3) == 0);
    if ($urandom_range(0, 3) != 0) smac = mac_pool[$urandom_range(0, mac_pool.size()-1)];
    else if ($urandom_range(0, 7) == 0) smac = '0;
    else smac = random_mac($urandom_range(0, 5) == 0);

    foreach (f.bytes[i]) f.bytes[i] = 8'($urandom);
    for (int i = 0; i < 6; i++) begin
      f.bytes[i]   = dmac[47-8*i-:8];
      f.bytes[6+i] = smac[47-8*i-:8];
    end
    pos = 12;
    if ($urandom_range(0, 2) != 0) begin
      bit [15:0] tpid;
      bit [15:0] tci = {
        3'($urandom), 1'($urandom), ($urandom_range(0, 5) == 0) ? 12'd0 : random_vid()
      };
      unique case ($urandom_range(
          0, 3
      ))
        0: tpid = 16'h8100;
        1: tpid = 16'h88A8;
        2: tpid = 16'h9100;
        default: tpid = 16'h8100;
      endcase
      {f.bytes[pos], f.bytes[pos+1], f.bytes[pos+2], f.bytes[pos+3]} = {tpid, tci};
      pos += 4;
      if ($urandom_range(0, 2) == 0) begin
        {f.bytes[pos], f.bytes[pos+1]}   = 16'h8100;
        {f.bytes[pos+2], f.bytes[pos+3]} = 16'($urandom);
        pos += 4;
      end
    end
    if ($urandom_range(0, 4) == 0) begin
      {f.bytes[pos], f.bytes[pos+1]} = 16'hF1C1;
      pos += 6;
    end
    unique case ($urandom_range(
        0, 5
    ))
      0: etype = 16'h88F7;
      1: etype = 16'h88CC;
      2: etype = 16'h0800;
      3: etype = 16'h8100;
      4: etype = 16'hF1C1;
      default: etype = 16'($urandom);
    endcase
    {f.bytes[pos], f.bytes[pos+1]} = etype;

    f.port = $urandom_range(0, N_LINE_PORTS);
    f.preempt = 1'($urandom);
    f.nbytes = 64;
    if ($urandom_range(0, 9) == 0) f.nbytes = $urandom_range(1, 64);
    else if ($urandom_range(0, 4) == 0) f.nbytes = $urandom_range(60, 64);
    f.host.use_mask = ($urandom_range(0, 2) == 0);
    f.host.mask = 11'($urandom);
    f.host.class_valid = 1'($urandom);
    f.host.tclass = 3'($urandom);
    f.host.ts_req = 1'($urandom);
    f.host.ts_tag = 8'($urandom);
    return f;
  endfunction

  task automatic random_traffic(int frames, int gap_percent, int learn_percent);
    bit [47:0] fresh[$];
    for (int i = 0; i < frames; i++) begin
      if ($urandom_range(0, 99) < gap_percent) idle($urandom_range(1, 4));
      send_frame(random_frame());
      if ($urandom_range(0, 99) < learn_percent) begin
        bit [47:0] mac = random_mac(0);
        bit [11:0] vid = random_vid();
        int port = $urandom_range(0, N_LINE_PORTS);
        learn_valid = 1'b1;
        learn = '{mac: mac, vid: vid, port: port_t'(port)};
        void'(m_learn(mac, vid, port));
        fresh.push_back(mac);
      end else begin
        learn_valid = 1'b0;
      end
    end
    @(negedge clk);
    learn_valid = 1'b0;
    hdr_valid   = 1'b0;
    drain();
    if (fresh.size() > 0) idle(100);
    foreach (fresh[i]) learned_pool.push_back(fresh[i]);
  endtask

  // CONFIGURATION
  task automatic configure();
    tbl_rsp_t rsp;
    for (int p = 0; p < M_PORTS; p++) begin
      m_port[p].pvid = vid_pool[$urandom_range(0, 7)];
      m_port[p].default_pcp = 3'($urandom);
      m_port[p].frame_types = ($urandom_range(0, 2) == 0) ? 2'($urandom) : 2'd0;
      m_port[p].ingress_filter = 1'($urandom);
      m_port[p].learn = ($urandom_range(0, 4) != 0);
      reg_write(16'h100 + 16'(4 * p), {
                12'd0,
                m_port[p].learn,
                m_port[p].ingress_filter,
                m_port[p].frame_types,
                1'b0,
                m_port[p].default_pcp,
                m_port[p].pvid
                });
      begin
        bit [23:0] map = 0;
        for (int i = 0; i < 8; i++) begin
          m_pcp_map[p][i] = 3'($urandom);
          map[3*i+:3] = m_pcp_map[p][i];
        end
        reg_write(16'h200 + 16'(4 * p), {8'd0, map});
      end
    end
    m_s_tpid = ($urandom_range(0, 1) == 0) ? 16'h88A8 : 16'h9100;
    m_trap = 16'($urandom);
    m_uc_flood = 11'($urandom) & M_VALID_PORTS;
    m_mc_flood = 11'($urandom) & M_VALID_PORTS;
    m_bc = 11'($urandom) & M_VALID_PORTS;
    reg_write(16'h004, {16'd0, m_s_tpid});
    reg_write(16'h008, {16'd0, m_trap});
    reg_write(16'h010, {21'd0, m_uc_flood});
    reg_write(16'h014, {21'd0, m_mc_flood});
    reg_write(16'h018, {21'd0, m_bc});

    foreach (vid_pool[i]) begin
      bit [11:0] vid = vid_pool[i];
      m_member[vid] = (11'($urandom) | 11'($urandom)) & M_VALID_PORTS;
      m_untag[vid]  = 11'($urandom) & M_VALID_PORTS;
      tbl_expect(TBL_VLAN, TBL_OP_WRITE, 16'(vid), {229'd0, m_untag[vid], 5'd0, m_member[vid]},
                 TBL_OK, "VLAN write", rsp);
    end
    for (int h = 0; h < N_STREAMS; h++) begin
      m_cfg_class_valid[h] = 1'($urandom);
      m_cfg_class[h] = 3'($urandom);
      tbl_expect(TBL_STREAM_CFG, TBL_OP_WRITE, 16'(h), {
                 249'd0, m_cfg_class[h], 3'd0, m_cfg_class_valid[h]}, TBL_OK, "stream cfg write",
                 rsp);
    end
  endtask

  // FDB TABLE COMMANDS
  function automatic logic [255:0] fdb_data(bit [59:0] key, bit valid, bit is_static, bit hit,
                                            bit [10:0] mask);
    logic [255:0] data = m_key_data(key);
    data[106:96] = mask;
    data[125] = hit;
    data[126] = is_static;
    data[127] = valid;
    return data;
  endfunction

  function automatic bit [59:0] key_in_set(int set, int sets);
    bit [59:0] key;
    do
    key = m_key(vid_pool[$urandom_range(0, 7)], random_mac($urandom_range(0, 3) == 0));
    while (m_hash(
        key, sets
    ) != set);
    return key;
  endfunction

  task automatic fdb_insert(bit [59:0] key, bit is_static, bit [10:0] mask);
    tbl_rsp_t rsp;
    int index;
    tbl_status_e status = m_fdb_insert(key, is_static, mask, index);
    tbl_expect(TBL_FDB, TBL_OP_INSERT, 0, fdb_data(key, 0, is_static, 0, mask), status,
               "FDB insert", rsp);
    if (status == TBL_OK && rsp.index != 16'(index)) begin
      fail($sformatf("FDB insert index %h, expected %h", rsp.index, index));
    end
  endtask

  task automatic fdb_check_key(bit [59:0] key);
    tbl_rsp_t rsp;
    int set;
    int way = m_fdb_find(key, set);
    tbl_command(TBL_FDB, TBL_OP_LOOKUP, 0, m_key_data(key), rsp);
    if (way < 0) begin
      if (rsp.status != TBL_NOT_FOUND) fail($sformatf("FDB lookup %h found", key));
    end else begin
      m_fdb_t e = m_fdb[set][way];
      if (rsp.status != TBL_OK || rsp.index != 16'(way * 1024 + set) || rsp.data !== fdb_data(
              e.key, 1, e.is_static, e.hit, e.mask
          )) begin
        fail($sformatf("FDB lookup %h: %s %h %h", key, rsp.status.name(), rsp.index, rsp.data[127:0]
             ));
      end
    end
  endtask

  bit [59:0] fdb_keys[$];

  task automatic setup_fdb();
    tbl_rsp_t rsp;
    int full_set = $urandom_range(0, M_FDB_SETS - 1);

    // Entries for the addresses of the pool
    foreach (mac_pool[i]) begin
      bit [59:0] key = m_key(vid_pool[$urandom_range(0, 7)], mac_pool[i]);
      bit [10:0] mask = mac_pool[i][40] ? 11'($urandom) : 11'(1 << $urandom_range(0, M_PORTS - 1));
      fdb_insert(key, 1'($urandom), mask);
      fdb_keys.push_back(key);
    end

    // One full set: four entries fit, the fifth does not
    for (int i = 0; i < 5; i++) begin
      bit [59:0] key = key_in_set(full_set, M_FDB_SETS);
      fdb_insert(key, (i == 0), 11'(1 << $urandom_range(0, M_PORTS - 1)));
      fdb_keys.push_back(key);
      mac_pool.push_back(key[47:0]);
    end

    // Replacing an entry, lookups, reads, deletes and bad commands
    fdb_insert(fdb_keys[0], 1'b1, 11'h003);
    foreach (fdb_keys[i]) fdb_check_key(fdb_keys[i]);
    begin
      int set;
      int way = m_fdb_find(fdb_keys[1], set);
      m_fdb_t e = m_fdb[set][way];
      tbl_expect(TBL_FDB, TBL_OP_READ, 16'(way * 1024 + set), '0, TBL_OK, "FDB read", rsp);
      if (rsp.data !== fdb_data(e.key, 1, e.is_static, e.hit, e.mask)) fail("FDB read data");
    end
    begin
      tbl_status_e status = m_fdb_delete(fdb_keys[2]);
      tbl_expect(TBL_FDB, TBL_OP_DELETE, 0, m_key_data(fdb_keys[2]), status, "FDB delete", rsp);
      tbl_expect(TBL_FDB, TBL_OP_DELETE, 0, m_key_data(fdb_keys[2]), TBL_NOT_FOUND,
                 "FDB delete twice", rsp);
    end
    tbl_expect(TBL_FDB, TBL_OP_READ, 16'd4096, '0, TBL_BAD_INDEX, "FDB read past end", rsp);
    tbl_expect(TBL_FDB, TBL_OP_WRITE, 16'hF000, '0, TBL_BAD_INDEX, "FDB write past end", rsp);
    tbl_expect(tbl_id_e'(8'h07), TBL_OP_READ, 0, '0, TBL_BAD_TABLE, "unknown table", rsp);

    // Write by index, then clear it again
    begin
      bit [59:0] key = key_in_set(5, M_FDB_SETS);
      if (m_fdb[5][3].valid) fail("set 5 way 3 unexpectedly used");
      tbl_expect(TBL_FDB, TBL_OP_WRITE, 16'(3 * 1024 + 5), fdb_data(key, 1, 1, 0, 11'h010), TBL_OK,
                 "FDB write", rsp);
      m_fdb[5][3] = '{valid: 1, is_static: 1, hit: 0, mask: 11'h010 & M_VALID_PORTS, key: key};
      fdb_check_key(key);
      mac_pool.push_back(key[47:0]);
    end

    // An entry written with its valid bit clear never matches
    begin
      bit [59:0] key = key_in_set(9, M_FDB_SETS);
      if (m_fdb[9][2].valid) fail("set 9 way 2 unexpectedly used");
      tbl_expect(TBL_FDB, TBL_OP_WRITE, 16'(2 * 1024 + 9), fdb_data(key, 0, 1, 1, 11'h002), TBL_OK,
                 "FDB write of an invalid entry", rsp);
      fdb_check_key(key);
      mac_pool.push_back(key[47:0]);
    end

    // Broadcast entries are ignored by forwarding
    for (int i = 0; i < 3; i++) fdb_insert(m_key(vid_pool[i], '1), 1'b1, 11'h001);
    reg_check(16'h030, m_fdb_count(), "FDB entries");
  endtask

  // STREAM TABLE COMMANDS
  function automatic logic [255:0] sid_data(bit source, bit [59:0] key, bit [9:0] handle,
                                            bit valid);
    logic [255:0] data = m_key_data(key);
    data[64] = source;
    data[105:96] = handle;
    data[127] = valid;
    return data;
  endfunction

  bit [59:0] sid_keys[2][$];

  task automatic sid_insert(bit source, bit [59:0] key, bit [9:0] handle);
    tbl_rsp_t rsp;
    int index;
    tbl_status_e status = m_sid_insert(source, key, handle, index);
    tbl_expect(TBL_STREAM_ID, TBL_OP_INSERT, 0, sid_data(source, key, handle, 1), status,
               "stream insert", rsp);
    if (rsp.index != 16'(index))
      fail($sformatf("stream insert index %h, expected %h", rsp.index, index));
    if (status == TBL_OK) sid_keys[source].push_back(key);
  endtask

  task automatic setup_streams();
    tbl_rsp_t rsp;
    int full_seen = 0;

    // Random keys first, then keys forced into four sets until the CAM is
    // full and inserts are refused
    for (int i = 0; i < 600 && full_seen <= 8; i++) begin
      bit source = 1'($urandom);
      bit [59:0] key;
      if (i < 100) begin
        key = m_key(
            vid_pool[$urandom_range(
                0, 7
            )],
            ($urandom_range(
                0, 1
            ) == 0) ? mac_pool[$urandom_range(
                0, mac_pool.size()-1
            )] : random_mac(
                0)
        );
      end else begin
        key = key_in_set($urandom_range(0, 3), N_STREAM_SETS);
        if (i % 4 == 0) mac_pool.push_back(key[47:0]);
      end
      if (m_cam_count() == M_CAM) full_seen++;
      sid_insert(source, key, 10'($urandom_range(0, N_STREAMS - 1)));
    end
    if (m_cam_count() != M_CAM) fail("the CAM never filled");
    reg_check(16'h034, m_cam_count(), "CAM entries");

    // Duplicates, lookups and reads
    for (int source = 0; source < 2; source++) begin
      foreach (sid_keys[source][i]) begin
        int set, way, cam;
        bit [59:0] key = sid_keys[source][i];
        m_sid_find(1'(source), key, set, way, cam);
        if (way < 0 && cam < 0) continue;
        if (i % 3 == 0) sid_insert(1'(source), key, 10'd0);
        tbl_expect(TBL_STREAM_ID, TBL_OP_LOOKUP, 0, sid_data(1'(source), key, 0, 0), TBL_OK,
                   "stream lookup", rsp);
        begin
          int index = (cam >= 0) ? m_sid_index(
              1'(source), 1, cam, set
          ) : m_sid_index(
              1'(source), 0, way, set
          );
          bit [9:0] handle = (cam >= 0) ? m_cam[cam].handle : m_sid[source][set][way].handle;
          if (rsp.index != 16'(index) || rsp.data !== sid_data(1'(source), key, handle, 1)) begin
            fail($sformatf("stream lookup %h: index %h data %h", key, rsp.index, rsp.data[127:0]));
          end
          tbl_expect(TBL_STREAM_ID, TBL_OP_READ, 16'(index), '0, TBL_OK, "stream read", rsp);
          if (rsp.data !== sid_data(1'(source), key, handle, 1)) fail("stream read data");
        end
      end
    end

    // Deletes free a way and a CAM entry, which the next inserts take
    for (int n = 0; n < 6; n++) begin
      bit source = 1'(n % 2);
      bit [59:0] key = sid_keys[source][$urandom_range(0, sid_keys[source].size()-1)];
      int index;
      tbl_status_e status = m_sid_delete(source, key, index);
      tbl_expect(TBL_STREAM_ID, TBL_OP_DELETE, 0, sid_data(source, key, 0, 0), status,
                 "stream delete", rsp);
      if (status == TBL_OK && rsp.index != 16'(index)) fail("stream delete index");
    end
    for (int n = 0; n < 6; n++) begin
      sid_insert(1'($urandom), m_key(vid_pool[$urandom_range(0, 7)], random_mac(0)),
                 10'($urandom_range(0, N_STREAMS - 1)));
    end
    tbl_expect(TBL_STREAM_ID, TBL_OP_LOOKUP, 0, sid_data(0, m_key(12'd7, random_mac(1)), 0, 0),
               TBL_NOT_FOUND, "stream lookup of an absent key", rsp);
    tbl_expect(TBL_STREAM_ID, TBL_OP_READ, 16'(N_STREAM_SETS), '0, TBL_BAD_INDEX,
               "stream read past the sets", rsp);
    tbl_expect(TBL_STREAM_ID, TBL_OP_READ, 16'h1020, '0, TBL_BAD_INDEX, "stream read past the CAM",
               rsp);
    tbl_expect(TBL_STREAM_ID, TBL_OP_WRITE, 0, '0, TBL_BAD_INDEX, "stream write", rsp);
    reg_check(16'h034, m_cam_count(), "CAM entries");
  endtask

  // RACES: table commands while headers arrive every cycle
  task automatic race_command(tbl_id_e table_id, tbl_op_e op, bit [15:0] index, logic [255:0] data,
                              tbl_status_e status);
    bit done = 0;
    race_on = 1;
    fork
      begin
        tbl_rsp_t rsp;
        repeat ($urandom_range(0, 12)) @(negedge clk);
        tbl_expect(table_id, op, index, data, status, "racing command", rsp);
        done = 1;
      end
      // Commands wait for cycles without a header, so a few are left free.
      begin
        while (!done) begin
          if ($urandom_range(0, 3) == 0) idle(1);
          send_frame(random_frame());
        end
        race_on = 0;
        repeat (12) send_frame(random_frame());
      end
    join
    race_kind = 0;
    drain();
  endtask

  task automatic race_read(tbl_id_e table_id, bit [15:0] index, logic [255:0] expected);
    bit done = 0;
    fork
      begin
        tbl_rsp_t rsp;
        repeat ($urandom_range(0, 12)) @(negedge clk);
        tbl_expect(table_id, TBL_OP_READ, index, '0, TBL_OK, "racing read", rsp);
        if (rsp.data !== expected) fail($sformatf("racing read of %s", table_id.name()));
        done = 1;
      end
      begin
        while (!done) begin
          if ($urandom_range(0, 3) == 0) idle(1);
          send_frame(random_frame());
        end
      end
    join
    drain();
  endtask

  task automatic races();
    for (int n = 0; n < 36; n++) begin
      if (n % 6 == 4) begin
        bit [11:0] vid = vid_pool[$urandom_range(0, 7)];
        race_read(TBL_VLAN, 16'(vid), {229'd0, m_untag[vid], 5'd0, m_member[vid]});
        continue;
      end
      if (n % 6 == 5) begin
        for (int i = 0; i < 10; i++) begin
          int h = $urandom_range(0, N_STREAMS - 1);
          race_read(TBL_STREAM_CFG, 16'(h), {249'd0, m_cfg_class[h], 3'd0, m_cfg_class_valid[h]});
        end
        continue;
      end
      unique case (n % 6)
        0: begin
          bit [11:0] vid = vid_pool[$urandom_range(0, 7)];
          race_kind = 1;
          race_index = vid;
          saved_member = m_member[vid];
          saved_untag = m_untag[vid];
          m_member[vid] = 11'($urandom) & M_VALID_PORTS;
          m_untag[vid] = 11'($urandom) & M_VALID_PORTS;
          race_command(TBL_VLAN, TBL_OP_WRITE, 16'(vid), {229'd0, m_untag[vid], 5'd0, m_member[vid]
                       }, TBL_OK);
        end
        1: begin
          bit [59:0] key = m_key(
              vid_pool[$urandom_range(0, 7)], mac_pool[$urandom_range(0, mac_pool.size()-1)]
          );
          bit [10:0] mask = 11'($urandom);
          int set = m_hash(key, M_FDB_SETS);
          int index;
          tbl_status_e status;
          race_kind  = 2;
          race_index = set;
          for (int w = 0; w < 4; w++) saved_fdb[w] = m_fdb[set][w];
          status = m_fdb_insert(key, 1'b1, mask, index);
          race_command(TBL_FDB, TBL_OP_INSERT, 0, fdb_data(key, 0, 1, 0, mask), status);
        end
        2: begin
          bit source = 1'($urandom);
          bit [59:0] key = m_key(
              vid_pool[$urandom_range(0, 7)], mac_pool[$urandom_range(0, mac_pool.size()-1)]
          );
          int set = m_hash(key, N_STREAM_SETS);
          int index;
          tbl_status_e status;
          race_kind   = 3;
          race_index  = set;
          race_source = source;
          for (int w = 0; w < 4; w++) saved_sid[w] = m_sid[source][set][w];
          for (int e = 0; e < M_CAM; e++) saved_cam[e] = m_cam[e];
          if ($urandom_range(0, 1) == 0) begin
            bit [9:0] handle = 10'($urandom_range(0, N_STREAMS - 1));
            status = m_sid_insert(source, key, handle, index);
            race_command(TBL_STREAM_ID, TBL_OP_INSERT, 0, sid_data(source, key, handle, 1), status);
          end else begin
            status = m_sid_delete(source, key, index);
            race_command(TBL_STREAM_ID, TBL_OP_DELETE, 0, sid_data(source, key, 0, 0), status);
          end
        end
        default: begin
          int h = $urandom_range(0, N_STREAMS - 1);
          race_kind = 4;
          race_index = h;
          saved_class_valid = m_cfg_class_valid[h];
          saved_class = m_cfg_class[h];
          m_cfg_class_valid[h] = 1'($urandom);
          m_cfg_class[h] = 3'($urandom);
          race_command(TBL_STREAM_CFG, TBL_OP_WRITE, 16'(h), {
                       249'd0, m_cfg_class[h], 3'd0, m_cfg_class_valid[h]}, TBL_OK);
        end
      endcase
    end
  endtask

  // LEARNING: a burst while every cycle carries a header, so the queue overflows
  task automatic learn_burst();
    bit done = 0;
    int full_drops = 0;
    int entries_before;
    int full_set = $urandom_range(0, M_FDB_SETS - 1);
    learn_req_t requests[12];
    bit [31:0] value;

    // Fill one set with dynamic entries, then learn into it
    for (int w = 0; w < 4; w++) begin
      if (!m_fdb[full_set][w].valid) begin
        bit [59:0] key = key_in_set(full_set, M_FDB_SETS);
        fdb_insert(key, 1'b0, 11'h001);
      end
    end
    reg_write(16'h028, 0);
    reg_write(16'h02C, 0);
    irq_pulses = 0;

    for (int i = 0; i < 12; i++) begin
      unique case (i % 4)
        0: begin
          bit [59:0] key = key_in_set(full_set, M_FDB_SETS);
          requests[i] = '{
              mac: key[47:0],
              vid: key[59:48],
              port: port_t'($urandom_range(0, N_LINE_PORTS))
          };
        end
        1: begin
          bit [59:0] key = fdb_keys[$urandom_range(0, fdb_keys.size()-1)];
          requests[i] = '{
              mac: key[47:0],
              vid: key[59:48],
              port: port_t'($urandom_range(0, N_LINE_PORTS))
          };
        end
        default: begin
          requests[i] = '{
              mac: random_mac(0),
              vid: random_vid(),
              port: port_t'($urandom_range(0, N_LINE_PORTS))
          };
        end
      endcase
    end

    fork
      begin
        repeat (4) @(negedge clk);
        for (int i = 0; i < 12; i++) begin
          @(negedge clk);
          learn_valid = 1'b1;
          learn = requests[i];
        end
        @(negedge clk);
        learn_valid = 1'b0;
        repeat (4) @(negedge clk);
        done = 1;
      end
      begin
        while (!done) send_frame(random_frame());
      end
    join
    drain();

    // The engine holds one request and the queue eight, so three are dropped.
    for (int i = 0; i < 9; i++) begin
      full_drops += m_learn(requests[i].mac, requests[i].vid, requests[i].port);
      learned_pool.push_back(requests[i].mac);
    end
    idle(200);
    reg_check(16'h028, 3, "learn queue drops");
    reg_check(16'h02C, full_drops, "learn set-full drops");
    if (full_drops == 0) fail("no learn request met a full set");
    $display("%s: learning: 3 queue drops, %0d set-full drops, %0d interrupt pulses", NAME,
             full_drops, irq_pulses);
    if (irq_pulses == 0) fail("no learn drop interrupt");
    reg_check(16'h030, m_fdb_count(), "FDB entries after learning");
    for (int i = 0; i < 9; i++) fdb_check_key(m_key(requests[i].vid, requests[i].mac));
  endtask

  // AGING
  task automatic age_once(int passes);
    bit [31:0] value;
    int polls = 0;
    reg_write(16'h020, 2);
    do begin
      reg_read(16'h024, value);
      polls++;
      if (polls > 20000) $fatal(1, "no aging pass");
    end while (value != 32'(passes));
    reg_write(16'h020, 0);
    m_age_pass();
  endtask

  task automatic aging();
    bit [59:0] keys[$];
    foreach (m_fdb[s, w]) if (m_fdb[s][w].valid) keys.push_back(m_fdb[s][w].key);
    reg_write(16'h024, 0);

    age_once(1);
    reg_check(16'h030, m_fdb_count(), "FDB entries after the first pass");
    foreach (keys[i]) if (i % 7 == 0) fdb_check_key(keys[i]);

    // Refresh some entries by learning in idle cycles
    foreach (keys[i]) begin
      if (i % 2 == 0) begin
        int port = $urandom_range(0, N_LINE_PORTS);
        @(negedge clk);
        learn_valid = 1'b1;
        learn = '{mac: keys[i][47:0], vid: keys[i][59:48], port: port_t'(port)};
        void'(m_learn(keys[i][47:0], keys[i][59:48], port));
        @(negedge clk);
        learn_valid = 1'b0;
        idle(8);
      end
    end
    idle(100);

    age_once(2);
    reg_check(16'h030, m_fdb_count(), "FDB entries after the second pass");
    foreach (keys[i]) fdb_check_key(keys[i]);
  endtask

  // REGISTERS
  localparam bit [15:0] READ_ONLY_REGS[3] = '{16'h000, 16'h030, 16'h034};

  task automatic check_defaults();
    bit [31:0] rdata;
    bit error;
    reg_check(16'h004, 32'h88A8, "S-TPID default");
    reg_check(16'h008, 0, "trap default");
    reg_check(16'h010, 32'(M_LINE_PORTS), "unknown unicast flood default");
    reg_check(16'h014, 32'(M_LINE_PORTS), "multicast flood default");
    reg_check(16'h018, 32'(M_LINE_PORTS), "broadcast default");
    reg_check(16'h020, 32'd26_367_188, "age time default");
    reg_check(16'h024, 0, "age passes default");
    reg_check(16'h028, 0, "learn queue drops default");
    reg_check(16'h02C, 0, "learn full drops default");
    reg_check(16'h030, 0, "FDB entries default");
    reg_check(16'h034, 0, "CAM entries default");
    for (int p = 0; p < M_PORTS; p++) begin
      reg_check(16'h100 + 16'(4 * p), 32'h80001, "port configuration default");
      reg_check(16'h200 + 16'(4 * p), 32'hFAC688, "PCP map default");
    end
    reg_access(0, 16'h00C, 0, rdata, error);
    if (!error) fail("unmapped register answered without error");

    // read-only registers refuse writes and keep their values
    foreach (READ_ONLY_REGS[i]) begin
      reg_access(1, READ_ONLY_REGS[i], 32'hFFFF_FFFF, rdata, error);
      if (!error) fail($sformatf("write to read-only register %h answered without error",
                                 READ_ONLY_REGS[i]));
    end
    reg_check(16'h000, 1, "status after a refused write");
    reg_check(16'h030, 0, "FDB entries after a refused write");
    reg_check(16'h034, 0, "CAM entries after a refused write");
    reg_access(1, 16'h1004, 32'h0000_1234, rdata, error);
    if (!error) fail("write outside the region answered without error");
    reg_check(16'h004, 32'h88A8, "S-TPID after a refused write");
    reg_access(0, 16'h100 + 16'(4 * M_PORTS), 0, rdata, error);
    if (!error) fail("port register past the last port answered without error");
  endtask

  // SEQUENCE
  initial run();

  task automatic run();
    bit [31:0] rdata;
    bit error;
    done = 1'b0;
    m_reset();
    wait (start === 1'b1);
    for (int i = 0; i < 24; i++) mac_pool.push_back(random_mac(i % 6 == 0));

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // An access in the first cycle after reset is served before the sweep ends.
    reg_access(0, 16'h000, 0, rdata, error);
    if (error || rdata[0] !== 1'b0) fail("status in the first cycle after reset");
    while (init_done !== 1'b1) @(negedge clk);
    reg_check(16'h000, 1, "status after init");
    check_defaults();

    // Tables and registers as left by reset
    begin
      tbl_rsp_t rsp;
      tbl_expect(TBL_VLAN, TBL_OP_READ, 16'd1, '0, TBL_OK, "VLAN 1 after reset", rsp);
      if (rsp.data !== {229'd0, M_VALID_PORTS, 5'd0, M_VALID_PORTS}) fail("VLAN 1 after reset");
      tbl_expect(TBL_VLAN, TBL_OP_READ, 16'd4095, '0, TBL_OK, "VLAN 4095 after reset", rsp);
      if (rsp.data !== '0) fail("VLAN 4095 after reset");
    end
    random_traffic(300, 20, 0);

    configure();
    setup_fdb();
    setup_streams();
    random_traffic(3000, 30, 0);
    $display("%s: traffic: %0d decisions checked", NAME, checked);

    races();
    $display("%s: races: %0d headers saw the command's effect differ", NAME, raced);

    learn_burst();
    random_traffic(1000, 40, 5);
    reg_check(16'h030, m_fdb_count(), "FDB entries after learning in traffic");
    random_traffic(500, 0, 0);

    aging();
    random_traffic(500, 20, 0);

    $display("%s: decisions checked: %0d in %0d cycles, FDB entries %0d, CAM entries %0d", NAME,
             checked, cycle, m_fdb_count(), m_cam_count());

    reset_in_traffic();
    done = 1'b1;
  endtask

  // RESET: in the middle of headers, learning and a table command
  task automatic reset_in_traffic();
    bit [31:0] rdata;
    bit error;
    fork
      begin
        forever begin
          send_frame(random_frame());
          learn_valid = ($urandom_range(0, 3) == 0);
          learn = '{
              mac: random_mac(0),
              vid: random_vid(),
              port: port_t'($urandom_range(0, N_LINE_PORTS))
          };
        end
      end
      begin
        tbl_rsp_t rsp;
        repeat ($urandom_range(0, 20)) @(negedge clk);
        tbl_command(TBL_FDB, TBL_OP_INSERT, 0, fdb_data(
                    m_key(12'd1, random_mac(0)), 0, 1, 0, 11'h001), rsp);
      end
    join_none
    repeat ($urandom_range(20, 200)) @(negedge clk);
    disable fork;

    rst_n = 1'b0;
    hdr_valid = 1'b0;
    learn_valid = 1'b0;
    tbl_req = '0;
    reg_req = '0;
    repeat (3) @(negedge clk);
    pending.delete();
    rst_n = 1'b1;

    // Everything is back to its reset state, and served from the first cycle
    reg_access(0, 16'h000, 0, rdata, error);
    if (error || rdata[0] !== 1'b0) fail("status in the first cycle after a reset in traffic");
    while (init_done !== 1'b1) @(negedge clk);
    m_reset();
    learned_pool.delete();
    check_defaults();
    random_traffic(300, 20, 0);
    $display("%s: reset in traffic: recovered", NAME);
  endtask

endmodule
