// Registers of replication: tick, drop and latent error counters.

`include "mtn_assert.svh"

module mtn_frer_regs
  import mtn_pkg::*;
  import mtn_store_pkg::*;
#(
    parameter  int unsigned N_LINE_PORTS = 10,
    parameter  int unsigned IND_IDX_W    = 11,
    parameter  int unsigned SEQ_IDX_W    = 10,
    localparam int unsigned N_PORTS      = N_LINE_PORTS + 1
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,
    input  logic     init_done_i,

    // ticks
    output logic              tick_o,
    output logic [TICK_W-1:0] now_tick_o,

    // events
    input logic                 ind_latent_i,
    input logic [IND_IDX_W-1:0] ind_latent_index_i,
    input logic                 seq_latent_i,
    input logic [SEQ_IDX_W-1:0] seq_latent_index_i,
    input logic                 drop_valid_i,  // frame dropped by replication
    input logic                 drop_loop_i,   // a returning copy
    input port_t                drop_port_i
);

  localparam int unsigned DEFAULT_TICK_CYCLES = 360_000;  // 1 ms at 360 MHz

  logic tick;

  // TICKS
  logic [19:0]       tick_cycles_q;
  logic [19:0]       tick_count_q;
  logic [TICK_W-1:0] now_tick_q;

  assign tick_o     = tick;
  assign now_tick_o = now_tick_q;

  assign tick = init_done_i && (tick_count_q + 20'd1 >= tick_cycles_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_count_q <= '0;
      now_tick_q   <= '0;
    end else if (tick) begin
      tick_count_q <= '0;
      now_tick_q   <= now_tick_q + 1'b1;
    end else if (init_done_i) begin
      tick_count_q <= tick_count_q + 20'd1;
    end
  end

  // REGISTERS
  localparam logic [11:0] ADDR_STATUS = 12'h000;
  localparam logic [11:0] ADDR_TICK_CYCLES = 12'h004;
  localparam logic [11:0] ADDR_TICK = 12'h010;
  localparam logic [11:0] ADDR_LATENT_ERRORS = 12'h014;
  localparam logic [11:0] ADDR_LATENT_LAST = 12'h018;
  localparam logic [11:0] ADDR_LOOP_DROPS = 12'h100;
  localparam logic [11:0] ADDR_DISCARD_DROPS = 12'h180;

  logic [N_PORTS-1:0][31:0] loop_drops_q;
  logic [N_PORTS-1:0][31:0] discard_drops_q;
  logic [31:0]              latent_errors_q;
  logic [31:0]              latent_last_q;
  logic                     reg_ready_q;
  logic                     reg_error_q;
  logic [31:0]              reg_rdata_q;
  logic                     access;
  logic [11:0]              addr;
  logic                     hit;
  logic                     read_only;
  logic [31:0]              rdata;
  logic [3:0]               port_index;
  logic                     loop_hit;
  logic                     discard_hit;
  logic                     write_ok;

  assign access      = reg_req_i.valid && !reg_ready_q;
  assign addr        = reg_req_i.addr[11:0];
  assign port_index  = addr[5:2];
  assign loop_hit    = (addr[11:6] == ADDR_LOOP_DROPS[11:6]) && (port_index < 4'(N_PORTS));
  assign discard_hit = (addr[11:6] == ADDR_DISCARD_DROPS[11:6]) && (port_index < 4'(N_PORTS));

  always_comb begin
    hit        = 1'b1;
    read_only  = 1'b0;
    rdata      = '0;
    if (addr == ADDR_STATUS) begin
      rdata     = 32'(init_done_i);
      read_only = 1'b1;
    end else if (addr == ADDR_TICK_CYCLES) begin
      rdata = 32'(tick_cycles_q);
    end else if (addr == ADDR_TICK) begin
      rdata     = 32'(now_tick_q);
      read_only = 1'b1;
    end else if (addr == ADDR_LATENT_ERRORS) begin
      rdata      = latent_errors_q;
    end else if (addr == ADDR_LATENT_LAST) begin
      rdata     = latent_last_q;
      read_only = 1'b1;
    end else if (loop_hit) begin
      rdata      = loop_drops_q[port_index];
    end else if (discard_hit) begin
      rdata      = discard_drops_q[port_index];
    end else begin
      hit = 1'b0;
    end
    if ((addr[1:0] != 2'b00) || (reg_req_i.addr[15:12] != 4'd0)) begin
      hit = 1'b0;
    end
  end

  assign write_ok = access && reg_req_i.write && hit && !read_only;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_ready_q <= 1'b0;
      reg_error_q <= 1'b0;
      reg_rdata_q <= '0;
    end else begin
      reg_ready_q <= access;
      reg_error_q <= access && (!hit || (reg_req_i.write && read_only));
      reg_rdata_q <= (access && !reg_req_i.write) ? rdata : '0;
    end
  end

  assign reg_rsp_o.ready = reg_ready_q;
  assign reg_rsp_o.error = reg_error_q;
  assign reg_rsp_o.rdata = reg_rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_cycles_q         <= 20'(DEFAULT_TICK_CYCLES);
      loop_drops_q          <= '0;
      discard_drops_q       <= '0;
      latent_errors_q       <= '0;
      latent_last_q         <= '0;
    end else begin
      if (write_ok && (addr == ADDR_TICK_CYCLES)) begin
        tick_cycles_q <= reg_req_i.wdata[19:0];
      end

      if (write_ok && (addr == ADDR_LATENT_ERRORS)) begin
        latent_errors_q <= '0;
      end else begin
        latent_errors_q <= latent_errors_q + 32'(ind_latent_i) + 32'(seq_latent_i);
      end
      if (seq_latent_i) begin
        latent_last_q <= {1'b1, 15'd0, 16'(seq_latent_index_i)};
      end else if (ind_latent_i) begin
        latent_last_q <= {1'b1, 14'd0, 1'b1, 16'(ind_latent_index_i)};
      end

      for (int unsigned p = 0; p < N_PORTS; p++) begin
        if (write_ok && loop_hit && (port_index == 4'(p))) begin
          loop_drops_q[p] <= '0;
        end else if (drop_valid_i && drop_loop_i && (drop_port_i == port_t'(p))) begin
          loop_drops_q[p] <= loop_drops_q[p] + 32'd1;
        end
        if (write_ok && discard_hit && (port_index == 4'(p))) begin
          discard_drops_q[p] <= '0;
        end else if (drop_valid_i && !drop_loop_i && (drop_port_i == port_t'(p))) begin
          discard_drops_q[p] <= discard_drops_q[p] + 32'd1;
        end
      end
    end
  end


  // Byte strobes are ignored: every write sets the whole register.
  logic unused_strobes;
  assign unused_strobes = ^reg_req_i.wstrb;

  `MTN_ASSERT(OneResponse, reg_ready_q |=> !reg_ready_q, clk_i, rst_ni)

endmodule
