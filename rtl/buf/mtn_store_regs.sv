// Registers of the store: admission settings, buffer state and drop counters.

`include "mtn_assert.svh"

module mtn_store_regs
  import mtn_pkg::*;
  import mtn_store_pkg::*;
#(
    parameter int unsigned N_LINE_PORTS = 10,
    parameter int unsigned N_LANES = 2 * N_LINE_PORTS + 1,
    parameter int unsigned N_CELLS = 4096,
    parameter int unsigned N_QENTRIES = 4096,
    localparam int unsigned N_PORTS = N_LINE_PORTS + 1
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,
    input  tbl_req_t tbl_req_i,
    output tbl_rsp_t tbl_rsp_o,

    output store_cfg_t cfg_o,

    // state
    input logic                                  init_done_i,
    input logic                                  invariant_ok_i,
    input count_t                                free_count_i,
    input count_t                                recv_count_i,
    input count_t                                held_count_i,
    input count_t                                cell_pool_used_i,
    input count_t                                entry_pool_used_i,
    input count_t [N_PORTS-1:0][NUM_CLASSES-1:0] queue_cells_i,
    input count_t [N_PORTS-1:0][NUM_CLASSES-1:0] queue_entries_i,
    input count_t [N_PORTS-1:0][NUM_CLASSES-1:0] res_cells_i,
    input count_t [N_PORTS-1:0][NUM_CLASSES-1:0] res_entries_i,

    // events
    input logic                                               drop_valid_i,
    input port_t                                              drop_port_i,
    input drop_counter_e                                      drop_counter_i,
    input logic          [             3:0]                   refused_i,
    input logic          [N_LINE_PORTS-1:0][RESET_LOST_W-1:0] lost_i,
    input logic          [        LANE_W:0]                   truncations_i
);

  // REGISTER MAP
  localparam logic [11:0] ADDR_STATUS = 12'h000;
  localparam logic [11:0] ADDR_FREE = 12'h004;
  localparam logic [11:0] ADDR_FREE_LOW = 12'h008;
  localparam logic [11:0] ADDR_RECV = 12'h00C;
  localparam logic [11:0] ADDR_HELD = 12'h010;
  localparam logic [11:0] ADDR_CELL_POOL = 12'h014;
  localparam logic [11:0] ADDR_CELL_POOL_USED = 12'h018;
  localparam logic [11:0] ADDR_ENTRY_POOL = 12'h01C;
  localparam logic [11:0] ADDR_ENTRY_POOL_USED = 12'h020;
  localparam logic [11:0] ADDR_SCHED = 12'h024;
  localparam logic [11:0] ADDR_TRUNCATIONS = 12'h028;
  localparam logic [11:0] ADDR_CELL_RESERVE = 12'h040;
  localparam logic [11:0] ADDR_CELL_LIMIT = 12'h060;
  localparam logic [11:0] ADDR_ENTRY_RESERVE = 12'h080;
  localparam logic [11:0] ADDR_ENTRY_LIMIT = 12'h0A0;
  localparam logic [11:0] ADDR_DROPS = 12'h100;  // 0x20 per port, 4 per counter
  localparam logic [11:0] ADDR_QUEUE_USE = 12'h400;  // 4 per port and class
  localparam logic [11:0] ADDR_RESERVE_USE = 12'h600;

  localparam count_t DEFAULT_CELL_POOL = count_t'(N_CELLS - N_LANES - 4);
  localparam count_t DEFAULT_ENTRY_POOL = count_t'(N_QENTRIES);

  // SETTINGS
  store_cfg_t                                            cfg_q;

  // COUNTERS
  logic       [N_PORTS-1:0][NUM_DROP_COUNTERS-1:0][31:0] drops_q;
  logic       [       31:0]                              truncations_q;
  count_t                                                free_low_q;
  logic                                                  invariant_error_q;

  // ACCESS DECODE
  logic                                                  access;
  logic                                                  write;
  logic       [       11:0]                              addr;
  logic       [       31:0]                              wdata;
  logic                                                  ready_q;
  logic                                                  error_q;
  logic       [       31:0]                              rdata_q;
  logic                                                  hit;
  logic       [       31:0]                              rdata;

  assign access = reg_req_i.valid && !ready_q;
  assign write  = access && reg_req_i.write;
  assign addr   = reg_req_i.addr[11:0];
  assign wdata  = reg_req_i.wdata;

  logic [ 2:0] class_index;
  logic [11:0] drop_offset;
  logic        drop_hit;
  logic [ 3:0] port_index;
  logic [ 2:0] counter_index;
  logic [ 6:0] use_index;
  logic [ 3:0] use_port;
  logic [ 2:0] use_class;

  assign class_index = addr[4:2];
  assign drop_offset = addr - ADDR_DROPS;
  assign port_index = drop_offset[8:5];
  assign drop_hit      = (addr >= ADDR_DROPS) && (drop_offset[11:5] < 7'(N_PORTS)) &&
      (counter_index < 3'(NUM_DROP_COUNTERS));
  assign counter_index = addr[4:2];
  assign use_index = addr[8:2];
  assign use_port = use_index[6:3];
  assign use_class = use_index[2:0];

  function automatic logic [31:0] use_word(count_t cells, count_t entries);
    return {3'b000, entries, 3'b000, cells};
  endfunction

  // The counts only add up once the sweep has put every cell on the free
  // list, so bit 1 stays low until then.
  always_comb begin
    hit   = 1'b1;
    rdata = '0;
    if (addr == ADDR_STATUS) begin
      rdata = {29'd0, invariant_error_q, invariant_ok_i && init_done_i, init_done_i};
    end else if (addr == ADDR_FREE) begin
      rdata = 32'(free_count_i);
    end else if (addr == ADDR_FREE_LOW) begin
      rdata = 32'(free_low_q);
    end else if (addr == ADDR_RECV) begin
      rdata = 32'(recv_count_i);
    end else if (addr == ADDR_HELD) begin
      rdata = 32'(held_count_i);
    end else if (addr == ADDR_CELL_POOL) begin
      rdata = 32'(cfg_q.cell_pool);
    end else if (addr == ADDR_CELL_POOL_USED) begin
      rdata = 32'(cell_pool_used_i);
    end else if (addr == ADDR_ENTRY_POOL) begin
      rdata = 32'(cfg_q.entry_pool);
    end else if (addr == ADDR_ENTRY_POOL_USED) begin
      rdata = 32'(entry_pool_used_i);
    end else if (addr == ADDR_SCHED) begin
      rdata = 32'(cfg_q.sched);
    end else if (addr == ADDR_TRUNCATIONS) begin
      rdata = truncations_q;
    end else if (addr[11:5] == ADDR_CELL_RESERVE[11:5]) begin
      rdata = 32'(cfg_q.cell_reserve[class_index]);
    end else if (addr[11:5] == ADDR_CELL_LIMIT[11:5]) begin
      rdata = 32'(cfg_q.cell_limit[class_index]);
    end else if (addr[11:5] == ADDR_ENTRY_RESERVE[11:5]) begin
      rdata = 32'(cfg_q.entry_reserve[class_index]);
    end else if (addr[11:5] == ADDR_ENTRY_LIMIT[11:5]) begin
      rdata = 32'(cfg_q.entry_limit[class_index]);
    end else if (drop_hit) begin
      rdata = drops_q[port_index][counter_index];
    end else if ((addr[11:9] == ADDR_QUEUE_USE[11:9]) && (use_port < 4'(N_PORTS))) begin
      rdata = use_word(queue_cells_i[use_port][use_class], queue_entries_i[use_port][use_class]);
    end else if ((addr[11:9] == ADDR_RESERVE_USE[11:9]) && (use_port < 4'(N_PORTS))) begin
      rdata = use_word(res_cells_i[use_port][use_class], res_entries_i[use_port][use_class]);
    end else begin
      hit = 1'b0;
    end
    if (addr[1:0] != 2'b00) begin
      hit = 1'b0;
    end
  end

  // READ-ONLY REGISTERS
  logic read_only;

  assign read_only = (addr == ADDR_FREE) || (addr == ADDR_RECV) || (addr == ADDR_HELD) ||
      (addr == ADDR_CELL_POOL_USED) || (addr == ADDR_ENTRY_POOL_USED) ||
      (addr[11:9] == ADDR_QUEUE_USE[11:9]) || (addr[11:9] == ADDR_RESERVE_USE[11:9]);

  // RESPONSE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      ready_q <= access;
      error_q <= access && (!hit || (reg_req_i.addr[15:12] != 4'd0) ||
          (reg_req_i.write && read_only));
      rdata_q <= (access && !reg_req_i.write) ? rdata : '0;
    end
  end

  assign reg_rsp_o.ready = ready_q;
  assign reg_rsp_o.error = error_q;
  assign reg_rsp_o.rdata = rdata_q;

  // WRITES AND COUNTERS
  // Counter registers are read-only except that any write clears them.
  logic write_ok;
  assign write_ok = write && hit && !read_only && (reg_req_i.addr[15:12] == 4'd0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q.sched      <= '0;
      cfg_q.cell_pool  <= DEFAULT_CELL_POOL;
      cfg_q.entry_pool <= DEFAULT_ENTRY_POOL;
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        cfg_q.cell_reserve[c]  <= '0;
        cfg_q.cell_limit[c]    <= count_t'(N_CELLS);
        cfg_q.entry_reserve[c] <= '0;
        cfg_q.entry_limit[c]   <= count_t'(N_QENTRIES);
      end
      drops_q           <= '0;
      truncations_q     <= '0;
      free_low_q        <= count_t'(N_CELLS);
      invariant_error_q <= 1'b0;
    end else begin
      // settings
      if (write_ok) begin
        if (addr == ADDR_CELL_POOL) cfg_q.cell_pool <= count_t'(wdata);
        if (addr == ADDR_ENTRY_POOL) cfg_q.entry_pool <= count_t'(wdata);
        if (addr == ADDR_SCHED) cfg_q.sched <= wdata[NUM_CLASSES-1:0];
        if (addr[11:5] == ADDR_CELL_RESERVE[11:5]) begin
          cfg_q.cell_reserve[class_index] <= count_t'(wdata);
        end
        if (addr[11:5] == ADDR_CELL_LIMIT[11:5]) begin
          cfg_q.cell_limit[class_index] <= count_t'(wdata);
        end
        if (addr[11:5] == ADDR_ENTRY_RESERVE[11:5]) begin
          cfg_q.entry_reserve[class_index] <= count_t'(wdata);
        end
        if (addr[11:5] == ADDR_ENTRY_LIMIT[11:5]) begin
          cfg_q.entry_limit[class_index] <= count_t'(wdata);
        end
      end

      // buffer state
      if (write_ok && (addr == ADDR_FREE_LOW)) begin
        free_low_q <= free_count_i;
      end else if (init_done_i && (free_count_i < free_low_q)) begin
        free_low_q <= free_count_i;
      end
      if (write_ok && (addr == ADDR_STATUS) && wdata[2]) begin
        invariant_error_q <= 1'b0;
      end else if (init_done_i && !invariant_ok_i) begin
        invariant_error_q <= 1'b1;
      end
      if (write_ok && (addr == ADDR_TRUNCATIONS)) begin
        truncations_q <= '0;
      end else begin
        truncations_q <= truncations_q + 32'(truncations_i);
      end

      // drops per port
      for (int unsigned p = 0; p < N_PORTS; p++) begin
        for (int unsigned r = 0; r < NUM_DROP_COUNTERS; r++) begin
          logic [31:0] add;
          add = '0;
          if (drop_valid_i && (drop_port_i == port_t'(p)) && (drop_counter_i == drop_counter_e'(r))) begin
            add = add + 32'd1;
          end
          if ((drop_counter_e'(r) == DROP_CNT_REFUSED) && (drop_port_i == port_t'(p))) begin
            add = add + 32'(refused_i);
          end
          if ((drop_counter_e'(r) == DROP_CNT_PORT_RESET) && (p < N_LINE_PORTS)) begin
            add = add + 32'(lost_i[p]);
          end
          if (write_ok && drop_hit && (port_index == 4'(p)) && (counter_index == 3'(r))) begin
            drops_q[p][r] <= '0;
          end else begin
            drops_q[p][r] <= drops_q[p][r] + add;
          end
        end
      end
    end
  end

  assign cfg_o = cfg_q;

  // Byte strobes are ignored: every write sets the whole register.
  logic unused_bits;
  assign unused_bits = ^{reg_req_i.wstrb, tbl_req_i, wdata[31:COUNT_W], drop_offset[4:0]};

  // TABLES
  // The store owns no table yet, so every command is answered as unknown.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_rsp_o <= '0;
    end else begin
      tbl_rsp_o.done   <= tbl_req_i.valid;
      tbl_rsp_o.status <= TBL_BAD_TABLE;
      tbl_rsp_o.index  <= tbl_req_i.index;
      tbl_rsp_o.data   <= '0;
    end
  end

  `MTN_ASSERT(OneResponse, ready_q |=> !ready_q, clk_i, rst_ni)
  `MTN_ASSERT(RequestHeld, reg_req_i.valid && !ready_q |=> reg_req_i.valid, clk_i, rst_ni)

endmodule
