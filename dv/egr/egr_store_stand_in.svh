  // BUFFER STAND-IN: READ SLOTS AND CELL WORDS
  // The including bench provides read_slots_on, check_read, take_release and
  // enqueue_now, and the cell_words and cell_link maps.
  typedef struct {
    cell_t cell_index;
    lane_t lane;
    int unsigned index;
  } read_t;

  read_t reads[longint];

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_slot <= 1'b0;
      rd_word_valid <= 1'b0;
    end else begin
      rd_slot <= read_slots_on() && (cycle % 4 == 0);
      if (rd_req_valid) begin
        if (!rd_slot) fail("read request outside a read slot");
        check_read();
        for (int k = 0; k < 4; k++) begin
          read_t r;
          r.cell_index = rd_req_cell;
          r.lane = rd_req_lane;
          r.index = k;
          reads[cycle+READ_LATENCY-1+k] = r;
        end
      end
      rd_word_valid <= 1'b0;
      if (reads.exists(cycle)) begin
        read_t r;
        r = reads[cycle];
        reads.delete(cycle);
        rd_word_valid <= 1'b1;
        rd_word_lane <= r.lane;
        rd_word_index <= 2'(r.index);
        rd_word <= cell_words.exists(
            r.cell_index * 4 + r.index
        ) ? cell_words[r.cell_index*4+r.index] : 'x;
        rd_next <= (r.index == 0) ? cell_link[r.cell_index] : 'x;
      end
      if (rel_valid) take_release();
    end
  end

  // ENQUEUE DRIVER
  enqueue_t enq_pending[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      enq_valid <= 1'b0;
    end else begin
      enq_valid <= 1'b0;
      if (enq_pending.size() != 0 && enqueue_now()) begin
        enq_valid <= 1'b1;
        enq <= enq_pending.pop_front();
      end
    end
  end

  // REGISTER ACCESS
  task automatic reg_write(logic [15:0] addr, logic [31:0] data);
    @(posedge clk);
    reg_req <= '{valid: 1'b1, write: 1'b1, addr: addr, wdata: data, wstrb: 4'hf};
    @(posedge clk iff reg_rsp.ready);
    if (reg_rsp.error) fail($sformatf("register write %h refused", addr));
    reg_req <= '0;
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] data, output logic error);
    @(posedge clk);
    reg_req <= '{valid: 1'b1, write: 1'b0, addr: addr, wdata: '0, wstrb: 4'hf};
    @(posedge clk iff reg_rsp.ready);
    data  = reg_rsp.rdata;
    error = reg_rsp.error;
    reg_req <= '0;
  endtask
