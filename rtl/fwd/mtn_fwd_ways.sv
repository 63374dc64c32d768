// Four-way hashed table storage with a registered key compare.

`include "mtn_assert.svh"

module mtn_fwd_ways #(
    parameter int unsigned N_SETS    = 1024,
    parameter int unsigned PAYLOAD_W = 10,
    localparam int unsigned SET_W    = $clog2(N_SETS),
    localparam int unsigned ENTRY_W  = 1 + mtn_fwd_pkg::KEY_W + PAYLOAD_W
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    output logic                                                   init_done_o,
    // lookup, one per cycle
    input  logic                                                   lookup_valid_i,
    input  logic              [            SET_W-1:0]              lookup_set_i,
    input  mtn_fwd_pkg::key_t                                      lookup_key_i,
    // maintenance access, granted only in cycles without a lookup
    input  logic                                                   access_valid_i,
    output logic                                                   access_ready_o,
    input  logic                                                   access_write_i,
    input  logic              [            SET_W-1:0]              access_set_i,
    input  mtn_fwd_pkg::key_t                                      access_key_i,
    input  logic              [mtn_fwd_pkg::WAYS-1:0]              access_wen_i,
    input  logic              [mtn_fwd_pkg::WAYS-1:0][ENTRY_W-1:0] access_wdata_i,
    // compare results, two cycles after the read
    output logic                                                   result_lookup_o,
    output logic                                                   result_access_o,
    output logic              [mtn_fwd_pkg::WAYS-1:0]              result_hit_o,
    output logic              [mtn_fwd_pkg::WAYS-1:0][ENTRY_W-1:0] result_entry_o
);

  import mtn_fwd_pkg::*;

  if (N_SETS != (1 << SET_W)) begin : g_sets_check
    $fatal(1, "N_SETS must be a power of two");
  end

  // INIT SWEEP
  logic             sweep_active_q;
  logic [SET_W-1:0] sweep_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_active_q <= 1'b1;
      sweep_set_q    <= '0;
    end else if (sweep_active_q) begin
      sweep_set_q <= sweep_set_q + 1'b1;
      if (sweep_set_q == SET_W'(N_SETS - 1)) sweep_active_q <= 1'b0;
    end
  end

  assign init_done_o = !sweep_active_q;

  // RAM PORT SELECT
  logic                          ram_en;
  logic                          ram_write;
  logic [SET_W-1:0]              ram_set;
  logic [ WAYS-1:0]              ram_wen;
  logic [ WAYS-1:0][ENTRY_W-1:0] ram_wdata;
  logic [ WAYS-1:0][ENTRY_W-1:0] ram_rdata;
  logic                          access_grant;

  assign access_ready_o = !lookup_valid_i && !sweep_active_q;
  assign access_grant   = access_valid_i && access_ready_o;

  always_comb begin
    ram_en    = 1'b0;
    ram_write = 1'b0;
    ram_set   = lookup_set_i;
    ram_wen   = '0;
    ram_wdata = access_wdata_i;
    if (sweep_active_q) begin
      ram_en    = 1'b1;
      ram_write = 1'b1;
      ram_set   = sweep_set_q;
      ram_wen   = '1;
      ram_wdata = '0;
    end else if (lookup_valid_i) begin
      ram_en = 1'b1;
    end else if (access_grant) begin
      ram_en    = 1'b1;
      ram_write = access_write_i;
      ram_set   = access_set_i;
      ram_wen   = access_wen_i;
    end
  end

  for (genvar way = 0; way < WAYS; way++) begin : g_way
    mtn_ram_sp #(
        .WIDTH(ENTRY_W),
        .DEPTH(N_SETS)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (ram_en && (!ram_write || ram_wen[way])),
        .we_i   (ram_write),
        .addr_i (ram_set),
        .wdata_i(ram_wdata[way]),
        .rdata_o(ram_rdata[way])
    );
  end

  // COMPARE STAGE
  logic read_lookup_q;
  logic read_access_q;
  key_t key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_lookup_q <= 1'b0;
      read_access_q <= 1'b0;
    end else begin
      read_lookup_q <= lookup_valid_i && !sweep_active_q;
      read_access_q <= access_grant && !access_write_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_valid_i) key_q <= lookup_key_i;
    else if (access_grant) key_q <= access_key_i;
  end

  logic [WAYS-1:0] hit;

  for (genvar way = 0; way < WAYS; way++) begin : g_compare
    assign hit[way] = ram_rdata[way][ENTRY_W-1] && (ram_rdata[way][ENTRY_W-2-:KEY_W] == key_q);
  end

  // RESULT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_lookup_o <= 1'b0;
      result_access_o <= 1'b0;
    end else begin
      result_lookup_o <= read_lookup_q;
      result_access_o <= read_access_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_lookup_q || read_access_q) begin
      result_hit_o   <= hit;
      result_entry_o <= ram_rdata;
    end
  end

  `MTN_ASSERT_NEVER(LookupDuringSweep, lookup_valid_i && sweep_active_q, clk_i, rst_ni)
  `MTN_ASSERT_NEVER(ReadBothKinds, read_lookup_q && read_access_q, clk_i, rst_ni)
  `MTN_ASSERT(HitKnown, read_lookup_q |-> !$isunknown(hit), clk_i, rst_ni)

endmodule
