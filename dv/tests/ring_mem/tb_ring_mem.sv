// Ring writer and memory manager testbench

module tb_ring_mem;
  import cor_pkg::*;
  import cor_tb_pkg::*;

  localparam logic [AXI_ADDR_W-1:0] RING_BASE = 40'h01_2345_0000;
  localparam int SEG_LOG2 = 16;
  localparam int NSEG = 5;
  localparam int RING_BYTES = NSEG << SEG_LOG2;
  localparam logic [AXI_ADDR_W-1:0] INST_BASE[NUM_INST] = '{
      40'h02_0000_0000,
      40'h02_0010_0000,
      40'h02_0020_0000,
      40'h02_0030_0000
  };
  localparam logic [AXI_ADDR_W-1:0] INST_SIZE = 40'h1_0000;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // Ring input and configuration
  logic req_valid;
  cor_req_beat_t req;
  cor_window_t ring_window;
  logic ring_enable;
  logic ring_running;
  logic [SEG_W-1:0] ring_segment;
  logic [SLOT_SEQ_W-1:0] ring_slot;
  logic ring_drop_event;
  logic ring_fault;

  // Memory clients
  logic [NUM_WR_CLIENTS-1:0] wr_req_valid;
  logic [NUM_WR_CLIENTS-1:0] wr_req_ready;
  cor_mem_req_t wr_req[NUM_WR_CLIENTS];
  logic [NUM_WR_CLIENTS-1:0] wr_data_valid;
  logic [NUM_WR_CLIENTS-1:0] wr_data_ready;
  logic [AXI_DATA_W-1:0] wr_data[NUM_WR_CLIENTS];
  logic [NUM_WR_CLIENTS-1:0] wr_resp_valid;
  logic [NUM_WR_CLIENTS-1:0] wr_resp_err;
  logic [NUM_WR_CLIENTS-1:0] wr_req_fault;
  logic [NUM_WR_CLIENTS-1:0] wr_req_pass;
  logic [NUM_RD_CLIENTS-1:0] rd_req_valid;
  logic [NUM_RD_CLIENTS-1:0] rd_req_ready;
  cor_mem_req_t rd_req[NUM_RD_CLIENTS];
  logic [NUM_RD_CLIENTS-1:0] rd_data_valid;
  logic [AXI_DATA_W-1:0] rd_data;
  logic [NUM_RD_CLIENTS-1:0] rd_last;
  logic [NUM_RD_CLIENTS-1:0] rd_err;
  logic [NUM_RD_CLIENTS-1:0] rd_req_fault;
  logic [NUM_RD_CLIENTS-1:0] rd_req_pass;
  cor_window_t window[NUM_OWNERS];
  logic [NUM_OWNERS-1:0] window_en;
  logic [NUM_OWNERS-1:0] owner_fault;
  cor_fault_e owner_fault_cause[NUM_OWNERS];

  // Ring client and direct clients merged
  logic ring_req_valid;
  cor_mem_req_t ring_req;
  logic ring_data_valid;
  logic [AXI_DATA_W-1:0] ring_data;
  // Unpacked, so that concurrent client tasks never share a variable
  logic cl_req_valid[NUM_WR_CLIENTS];
  cor_mem_req_t cl_req[NUM_WR_CLIENTS];
  logic cl_data_valid[NUM_WR_CLIENTS];
  logic [AXI_DATA_W-1:0] cl_data[NUM_WR_CLIENTS];

  assign wr_req_valid[0] = ring_req_valid;
  assign wr_data_valid[0] = ring_data_valid;
  assign wr_req[0] = ring_req;
  assign wr_data[0] = ring_data;
  for (genvar c = 1; c < NUM_WR_CLIENTS; c++) begin : g_client
    assign wr_req_valid[c] = cl_req_valid[c];
    assign wr_data_valid[c] = cl_data_valid[c];
    assign wr_req[c] = cl_req[c];
    assign wr_data[c] = cl_data[c];
  end

  // AXI4
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, rvalid, rready, rlast;
  logic [AXI_ID_W-1:0] awid, bid, arid, rid;
  logic [AXI_ADDR_W-1:0] awaddr, araddr;
  logic [AXI_LEN_W-1:0] awlen, arlen;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [AXI_DATA_W-1:0] wdata, rdata;
  logic [AXI_STRB_W-1:0] wstrb;

  // The trigger side stays idle here, the dump read client is driven directly
  cor_inst_cfg_t no_cfg[NUM_INST];
  cor_inst_state_e no_state[NUM_INST];
  logic [FRAME_W-1:0] no_start[NUM_INST];
  for (genvar inst = 0; inst < NUM_INST; inst++) begin : g_no_inst
    assign no_cfg[inst]   = '0;
    assign no_state[inst] = INST_IDLE;
    assign no_start[inst] = '0;
  end

  cor_ring u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .i_req_valid(req_valid),
      .i_req(req),
      .i_ring_window(ring_window),
      .i_seg_log2(SEG_LOG2_W'(SEG_LOG2)),
      .i_nseg(SEG_CNT_W'(NSEG)),
      .i_enable(ring_enable),
      .i_mode(MODE_256),
      .i_inst_cfg(no_cfg),
      .i_inst_state(no_state),
      .i_start_frame(no_start),
      .i_trig_valid(1'b0),
      .o_trig_ready(),
      .i_trig('0),
      .i_trig_drop_event('0),
      .o_running(ring_running),
      .o_segment(ring_segment),
      .o_slot(ring_slot),
      .o_ring_drop_event(ring_drop_event),
      .o_trig_refused_event(),
      .o_trig_refuse_reason(),
      .o_span_busy(),
      .o_token_level(),
      .o_inst_pinned(),
      .o_dump_event(),
      .o_dump_done_event(),
      .o_rd_req_valid(),
      .i_rd_req_ready(1'b0),
      .o_rd_req(),
      .i_rd_data_valid(1'b0),
      .i_rd_data('0),
      .i_rd_last(1'b0),
      .i_rd_err(1'b0),
      .i_rd_req_fault(1'b0),
      .o_dump_tvalid(),
      .i_dump_tready(1'b1),
      .o_dump_tdata(),
      .o_dump_tkeep(),
      .o_dump_tlast(),
      .o_dump_tuser(),
      .o_dump_tid(),
      .o_wr_req_valid(ring_req_valid),
      .i_wr_req_ready(wr_req_ready[WR_RING]),
      .o_wr_req(ring_req),
      .o_wr_data_valid(ring_data_valid),
      .i_wr_data_ready(wr_data_ready[WR_RING]),
      .o_wr_data(ring_data),
      .i_wr_resp_valid(wr_resp_valid[WR_RING]),
      .i_wr_resp_err(wr_resp_err[WR_RING]),
      .i_wr_req_fault(wr_req_fault[WR_RING]),
      .o_fault(ring_fault)
  );

  cor_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .i_wr_req_valid(wr_req_valid),
      .o_wr_req_ready(wr_req_ready),
      .i_wr_req(wr_req),
      .i_wr_data_valid(wr_data_valid),
      .o_wr_data_ready(wr_data_ready),
      .i_wr_data(wr_data),
      .o_wr_resp_valid(wr_resp_valid),
      .o_wr_resp_err(wr_resp_err),
      .o_wr_req_fault(wr_req_fault),
      .o_wr_req_pass(wr_req_pass),
      .i_rd_req_valid(rd_req_valid),
      .o_rd_req_ready(rd_req_ready),
      .i_rd_req(rd_req),
      .o_rd_data_valid(rd_data_valid),
      .o_rd_data(rd_data),
      .o_rd_last(rd_last),
      .o_rd_err(rd_err),
      .o_rd_req_fault(rd_req_fault),
      .o_rd_req_pass(rd_req_pass),
      .i_window(window),
      .i_window_en(window_en),
      .o_owner_fault(owner_fault),
      .o_owner_fault_cause(owner_fault_cause),
      .o_m_axi_awvalid(awvalid),
      .i_m_axi_awready(awready),
      .o_m_axi_awid(awid),
      .o_m_axi_awaddr(awaddr),
      .o_m_axi_awlen(awlen),
      .o_m_axi_awsize(awsize),
      .o_m_axi_awburst(awburst),
      .o_m_axi_wvalid(wvalid),
      .i_m_axi_wready(wready),
      .o_m_axi_wdata(wdata),
      .o_m_axi_wstrb(wstrb),
      .o_m_axi_wlast(wlast),
      .i_m_axi_bvalid(bvalid),
      .o_m_axi_bready(bready),
      .i_m_axi_bid(bid),
      .i_m_axi_bresp(bresp),
      .o_m_axi_arvalid(arvalid),
      .i_m_axi_arready(arready),
      .o_m_axi_arid(arid),
      .o_m_axi_araddr(araddr),
      .o_m_axi_arlen(arlen),
      .o_m_axi_arsize(arsize),
      .o_m_axi_arburst(arburst),
      .i_m_axi_rvalid(rvalid),
      .o_m_axi_rready(rready),
      .i_m_axi_rid(rid),
      .i_m_axi_rdata(rdata),
      .i_m_axi_rresp(rresp),
      .i_m_axi_rlast(rlast)
  );

  // Segment table sequencer and segment finder on their own, for the pin checks
  localparam int PIN_NSEG = 40;

  logic table_clear;
  logic table_wr_valid;
  logic table_wr_ready;
  cor_ring_pkg::cor_seg_req_t table_wr_req;
  logic table_wr_done;
  logic table_wr_ok;
  logic table_pin_valid;
  logic table_pin_ready;
  cor_ring_pkg::cor_pin_op_t table_pin_op;
  logic table_pin_done;
  logic table_pin_holdable;
  logic [NUM_INST-1:0] table_unpin;
  logic [MAX_SEGMENTS-1:0] table_pinned;
  logic finder_start;
  logic finder_from_zero;
  logic [SEG_W-1:0] finder_after;
  logic finder_done;
  logic finder_found;
  logic [SEG_W-1:0] finder_segment;

  // The writer's current segment lies outside the segments used here
  cor_ring_seq u_table (
      .clk(clk),
      .rst_n(rst_n),
      .i_clear(table_clear),
      .o_clearing(),
      .i_wr_valid(table_wr_valid),
      .o_wr_ready(table_wr_ready),
      .i_wr_req(table_wr_req),
      .o_wr_done(table_wr_done),
      .o_wr_ok(table_wr_ok),
      .i_cur_segment(SEG_W'(MAX_SEGMENTS - 1)),
      .i_rd_valid(1'b0),
      .o_rd_ready(),
      .i_rd_segment('0),
      .o_rd_done(),
      .i_pin_valid(table_pin_valid),
      .o_pin_ready(table_pin_ready),
      .i_pin_op(table_pin_op),
      .o_pin_done(table_pin_done),
      .o_pin_op(),
      .o_pin_holdable(table_pin_holdable),
      .i_pin_set(table_pin_done && table_pin_holdable),
      .o_entry(),
      .i_unpin(table_unpin),
      .o_pinned(table_pinned)
  );

  cor_ring_pick u_finder (
      .clk(clk),
      .rst_n(rst_n),
      .i_start(finder_start),
      .i_from_zero(finder_from_zero),
      .i_after(finder_after),
      .i_pinned(table_pinned),
      .i_nseg(SEG_CNT_W'(PIN_NSEG)),
      .o_done(finder_done),
      .o_found(finder_found),
      .o_segment(finder_segment)
  );

  cor_axi_mem_model u_memory (
      .clk(clk),
      .rst_n(rst_n),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_awid(awid),
      .i_awaddr(awaddr),
      .i_awlen(awlen),
      .i_awsize(awsize),
      .i_awburst(awburst),
      .i_wvalid(wvalid),
      .o_wready(wready),
      .i_wdata(wdata),
      .i_wstrb(wstrb),
      .i_wlast(wlast),
      .o_bvalid(bvalid),
      .i_bready(bready),
      .o_bid(bid),
      .o_bresp(bresp),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .i_arid(arid),
      .i_araddr(araddr),
      .i_arlen(arlen),
      .i_arsize(arsize),
      .i_arburst(arburst),
      .o_rvalid(rvalid),
      .i_rready(rready),
      .o_rid(rid),
      .o_rdata(rdata),
      .o_rresp(rresp),
      .o_rlast(rlast)
  );

  string outdir;
  int errors = 0;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 1000000;
  cor_tb_rng rng;
  int frame_file;
  int req_file;
  int seg_file;
  int slot_file;
  int drop_file;
  int burst_file;
  logic [FRAME_W-1:0] prev_frame;
  int drops = 0;
  bit logging = 1'b0;
  bit feeding = 1'b0;
  int aw_count[16];
  int fetch_outstanding = 0;
  int fetch_peak = 0;

  // Stream data of one beat, reproduced by the checker
  function automatic logic [CHAN_TDATA_W-1:0] beat_data(int unsigned frame, int unsigned beat);
    logic [CHAN_TDATA_W-1:0] data;
    for (int word = 0; word < 4; word++) begin
      logic [31:0] value;
      value = 32'(frame * 4096 + beat * 4 + 32'(word));
      value = 32'(value * 32'h9E37_79B1);
      value = value ^ (value >> 16);
      data[32*word+:32] = value;
    end
    return data;
  endfunction

  // Client data of a direct write, one pattern per address
  function automatic logic [AXI_DATA_W-1:0] client_data(logic [AXI_ADDR_W-1:0] addr);
    return {16{32'(addr[31:0] ^ 32'hA5A5_0000)}};
  endfunction

  // First ring write after an enable
  logic first_ring_watch = 1'b0;
  logic [AXI_ADDR_W-1:0] first_ring_addr;

  always @(posedge clk) begin
    if (rst_n && first_ring_watch && ring_req_valid && wr_req_ready[WR_RING]) begin
      first_ring_addr  <= ring_req.addr;
      first_ring_watch <= 1'b0;
    end
  end

  // Ring writes, table clears and the running status around an enable written again
  bit again_count = 1'b0;
  bit again_watch = 1'b0;
  bit again_released = 1'b0;
  int again_outstanding;
  int again_clears;
  int again_clear_outstanding;
  bit again_clear_released;
  longint unsigned again_clear_cycle;
  int again_stray;
  logic [AXI_ADDR_W-1:0] again_stray_addr;
  int again_running_low;
  bit again_first_seen;
  logic [AXI_ADDR_W-1:0] again_first_addr;
  longint unsigned again_first_cycle;
  logic [AXI_ADDR_W-1:0] again_low;
  logic [AXI_ADDR_W-1:0] again_high;

  always @(posedge clk) begin
    if (rst_n && again_watch) begin
      if (!ring_running) again_running_low++;
      if (u_ring.seq_clear) begin
        again_clears++;
        again_clear_cycle = cycle;
        again_clear_outstanding = again_outstanding;
        again_clear_released = again_released;
      end
      if (ring_req_valid && wr_req_ready[WR_RING]) begin
        if (again_clears == 0) begin
          if (ring_req.addr < again_low || ring_req.addr > again_high) begin
            if (again_stray == 0) again_stray_addr = ring_req.addr;
            again_stray++;
          end
        end else if (!again_first_seen) begin
          again_first_seen  = 1'b1;
          again_first_addr  = ring_req.addr;
          again_first_cycle = cycle;
        end
      end
    end
    if (rst_n && again_count) begin
      if (ring_req_valid && wr_req_ready[WR_RING]) again_outstanding++;
      if (wr_resp_valid[WR_RING] || wr_req_fault[WR_RING]) again_outstanding--;
    end
  end

  // Clock count, watchdog and logs
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $error("tb: watchdog expired after %0d cycles", cycle);
      $display("TEST FAILED watchdog");
      $finish;
    end
    if (rst_n && logging) begin
      if (ring_req_valid && wr_req_ready[WR_RING]) begin
        $fdisplay(req_file, "%h", ring_req.addr);
      end
      if (u_ring.u_seq.ram_en && u_ring.u_seq.ram_we) begin
        $fdisplay(seg_file, "%0d %h", u_ring.u_seq.ram_addr, u_ring.u_seq.ram_wdata);
      end
      if (u_ring.u_writer.take && u_ring.u_writer.admit) begin
        $fdisplay(burst_file, "%0d %h", u_ring.u_writer.i_req.frame, u_ring.u_writer.addr_now);
      end
      if (u_ring.u_writer.move) begin
        $fdisplay(slot_file, "%0d %0d", u_ring.u_writer.res_seq, u_ring.u_writer.res_seg);
      end
      if (ring_drop_event) $fdisplay(drop_file, "%0d", prev_frame);
    end
    if (rst_n && ring_drop_event) drops++;
    prev_frame <= req.frame;
    if (rst_n && awvalid && awready) aw_count[awid]++;
    if (rst_n && rd_req_valid[RD_FETCH] && rd_req_ready[RD_FETCH]) fetch_outstanding++;
    if (rst_n && rd_data_valid[RD_FETCH] && rd_last[RD_FETCH]) fetch_outstanding--;
    if (fetch_outstanding > fetch_peak) fetch_peak = fetch_outstanding;
  end

  // Write grants against a plain arbiter model, the ring first and then the others in turn
  localparam int OTHERS_MAX_WRITES = MAX_WRITES - 2;
  localparam int WRITE_CAP[NUM_WR_CLIENTS] = '{MAX_WRITES, 4, 4, 4, 4, 3, 6};

  bit order_checking = 1'b0;
  int order_checked = 0;
  int order_after_ring = 0;
  int order_mismatches = 0;
  int order_outstanding[NUM_WR_CLIENTS];
  int order_last = -1;
  bit order_ring_before = 1'b0;
  bit order_eligible[NUM_WR_CLIENTS];
  int order_granted;
  int order_expected;
  int order_others;
  int order_waiting;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (order_outstanding[c]) order_outstanding[c] = 0;
      order_last = -1;
      order_ring_before = 1'b0;
    end else begin
      // Find the grant and who could have taken it
      order_granted = -1;
      order_others  = 0;
      order_waiting = 0;
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        if (wr_req_valid[c] && wr_req_ready[c]) order_granted = c;
        if (c != 0) order_others += order_outstanding[c];
      end
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        order_eligible[c] = wr_req_valid[c] && (order_outstanding[c] < WRITE_CAP[c]) &&
            (c == 0 || order_others < OTHERS_MAX_WRITES);
        if (c != 0 && order_eligible[c]) order_waiting++;
      end

      // Expect the ring, else the first eligible client after the last other grant
      if (order_granted >= 0) begin
        order_expected = -1;
        if (order_eligible[0]) begin
          order_expected = 0;
        end else if (order_last < 0) begin
          if (order_eligible[order_granted]) order_expected = order_granted;
        end else begin
          for (int step = NUM_WR_CLIENTS - 1; step >= 1; step--) begin
            int candidate;
            candidate = 1 + (order_last - 1 + step) % (NUM_WR_CLIENTS - 1);
            if (order_eligible[candidate]) order_expected = candidate;
          end
        end
        if (order_checking) begin
          order_checked++;
          if (order_granted != 0 && order_ring_before && order_waiting > 1) order_after_ring++;
          if (order_granted != order_expected) begin
            order_mismatches++;
            if (order_mismatches <= 5)
              fail($sformatf(
                   "write grant to client %0d at cycle %0d, expected client %0d",
                   order_granted,
                   cycle,
                   order_expected
                   ));
          end
        end
        if (order_granted != 0) begin
          order_last = order_granted;
          order_ring_before = 1'b0;
        end else begin
          order_ring_before = 1'b1;
        end
        order_outstanding[order_granted]++;
      end

      // Release at the write response, or a clock after a refusal
      if (bvalid && bready && int'(bid) < NUM_WR_CLIENTS) order_outstanding[bid]--;
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        if (wr_req_fault[c]) order_outstanding[c]--;
      end
    end
  end

  // Outputs quiet after a clock edge that samples reset low, which covers reset
  // and the first clock after it
  logic in_reset_r = 1'b1;
  always @(posedge clk) begin
    in_reset_r <= !rst_n;
  end

  always @(negedge clk) begin
    if (in_reset_r) begin
      if (awvalid || wvalid || arvalid || bready || rready || (|wr_req_ready) ||
          (|wr_data_ready) || (|rd_req_ready) || (|rd_data_valid) || (|wr_resp_valid)) begin
        errors++;
        $error(
            "tb: a valid or ready is high in or just after reset at cycle %0d: %b %b %b %b %b %h %h %h %h %h",
            cycle, awvalid, wvalid, arvalid, bready, rready, wr_req_ready, wr_data_ready,
            rd_req_ready, rd_data_valid, wr_resp_valid);
      end
    end
  end

  task automatic fail(input string message);
    errors++;
    $error("tb: %s", message);
  endtask

  // Feed frames at one beat per clock
  task automatic send_frame(input int unsigned number, input int unsigned epoch,
                            input int unsigned channels);
    int beats;
    beats = int'(channels) / FFT_LANES;
    if (logging) $fdisplay(frame_file, "%0d %0d %0d %0d", number, epoch, channels, cycle);
    for (int beat = 0; beat < beats; beat++) begin
      req_valid <= 1'b1;
      req <= '0;
      req.data <= beat_data(number, beat);
      req.sof <= beat == 0;
      req.eof <= beat == beats - 1;
      req.frame <= number;
      req.epoch <= EPOCH_W'(epoch);
      @(posedge clk);
    end
  endtask

  // Leave the stream idle, which also ends the last frame
  task automatic idle(input int clocks);
    req_valid <= 1'b0;
    repeat (clocks) @(posedge clk);
  endtask

  // Owner and address region of each direct write client
  function automatic cor_owner_e writer_owner(input int client);
    if (client == WR_HIST) return OWNER_INST0;
    if (client == WR_TREE) return OWNER_INST2;
    return cor_owner_e'(client - 1);
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] writer_base(input int client);
    if (client == WR_HIST) return INST_BASE[0] + 40'hC000;
    if (client == WR_TREE) return INST_BASE[2] + 40'h4000;
    return INST_BASE[client-1] + 40'h8000;
  endfunction

  // One write burst from a direct client, returns 1 on a fault, 2 on an error response
  task automatic client_write(input int client, input cor_owner_e owner,
                              input logic [AXI_ADDR_W-1:0] addr, input int beats,
                              output int outcome, input bit now = 1'b0);
    int pulled;
    int waited;
    int passes;
    int refusals;
    bit took;

    // Drive on falling edges and sample on rising ones, so concurrent tasks never race
    if (!now) @(negedge clk);
    cl_req[client] = '{addr: addr, len: AXI_LEN_W'(beats - 1), owner: owner};
    cl_req_valid[client] = 1'b1;
    cl_data_valid[client] = 1'b1;
    cl_data[client] = client_data(addr);
    do @(posedge clk); while (!wr_req_ready[client]);
    @(negedge clk);
    cl_req_valid[client] = 1'b0;
    pulled = 0;
    outcome = -1;
    waited = 0;
    passes = 0;
    refusals = 0;
    while ((pulled < beats || outcome < 0) && waited < 2000) begin
      @(posedge clk);
      waited++;
      took = wr_data_ready[client] && wr_data_valid[client];
      if (took) pulled++;
      if (wr_req_pass[client]) passes++;
      if (wr_req_fault[client]) refusals++;
      if (wr_req_fault[client]) outcome = 1;
      if (wr_resp_valid[client]) outcome = wr_resp_err[client] ? 2 : 0;
      @(negedge clk);
      if (took) begin
        cl_data[client] = client_data(addr + AXI_ADDR_W'(pulled * BEAT_BYTES));
        if (pulled == beats) cl_data_valid[client] = 1'b0;
      end
    end
    cl_data_valid[client] = 1'b0;
    if (pulled != beats)
      fail($sformatf("client %0d: %0d of %0d beats pulled", client, pulled, beats));
    if (outcome < 0) fail($sformatf("client %0d: no response", client));
    if (passes + refusals != 1 || (refusals == 1) != (outcome == 1))
      fail($sformatf(
           "client %0d: %0d passes and %0d refusals for one write with outcome %0d",
           client,
           passes,
           refusals,
           outcome
           ));
  endtask

  // One read burst, returns 1 on a fault, 2 on an error beat
  task automatic client_read(input int client, input cor_owner_e owner,
                             input logic [AXI_ADDR_W-1:0] addr, input int beats,
                             output int outcome);
    int received;
    int waited;
    int passes;
    @(negedge clk);
    rd_req[client] = '{addr: addr, len: AXI_LEN_W'(beats - 1), owner: owner};
    rd_req_valid[client] = 1'b1;
    do @(posedge clk); while (!rd_req_ready[client]);
    @(negedge clk);
    rd_req_valid[client] = 1'b0;
    received = 0;
    outcome = -1;
    waited = 0;
    passes = 0;
    while (outcome < 0 && waited < 2000) begin
      @(posedge clk);
      waited++;
      if (rd_req_pass[client]) passes++;
      if (rd_req_fault[client]) outcome = 1;
      if (rd_data_valid[client]) begin
        if (rd_err[client]) outcome = 2;
        else if (rd_data != client_data(addr + AXI_ADDR_W'(received * BEAT_BYTES)))
          fail($sformatf("read client %0d: beat %0d data wrong", client, received));
        received++;
        if (rd_last[client] != (received == beats))
          fail($sformatf("read client %0d: last on beat %0d", client, received));
        if (rd_last[client] && outcome < 0) outcome = 0;
      end
    end
    if (outcome < 0) fail($sformatf("read client %0d: no data", client));
    if (passes != int'(outcome != 1))
      fail($sformatf(
           "read client %0d: %0d passes for a read with outcome %0d", client, passes, outcome));
  endtask

  // Keep a client requesting one-beat bursts for a while, return the grants it got
  task automatic hammer(input int client, input int clocks, output int grants);
    cor_owner_e owner;
    logic [AXI_ADDR_W-1:0] addr;
    int pulled;
    int responses;
    owner = writer_owner(client);
    addr = writer_base(client);
    grants = 0;
    pulled = 0;
    responses = 0;
    @(negedge clk);
    cl_req[client] = '{addr: addr, len: AXI_LEN_W'(0), owner: owner};
    cl_data[client] = client_data(addr);
    cl_req_valid[client] = 1'b1;
    cl_data_valid[client] = 1'b1;
    for (int clock = 0; clock < clocks || pulled < grants || responses < grants; clock++) begin
      @(posedge clk);
      if (wr_req_valid[client] && wr_req_ready[client]) grants++;
      if (wr_data_valid[client] && wr_data_ready[client]) pulled++;
      if (wr_resp_valid[client]) responses++;
      @(negedge clk);
      if (clock >= clocks) cl_req_valid[client] = 1'b0;
      cl_data_valid[client] = pulled < grants || cl_req_valid[client];
      if (clock > clocks + 2000) begin
        fail($sformatf(
             "hammer client %0d: %0d grants, %0d pulled, %0d responses",
             client,
             grants,
             pulled,
             responses
             ));
        break;
      end
    end
    cl_req_valid[client]  = 1'b0;
    cl_data_valid[client] = 1'b0;
  endtask

  task automatic expect_value(input string what, input int got, input int want);
    if (got != want) fail($sformatf("%s: got %0d, expected %0d", what, got, want));
    else $display("tb: %s = %0d as expected", what, got);
  endtask

  // Phase 1, frames into the ring with a memory stall in the middle
  // Other write clients at moderate load while the ring runs
  cor_tb_rng background_rng;
  bit background_run = 1'b0;
  int background_active = 0;
  int background_bursts = 0;
  logic [AXI_ADDR_W-1:0] background_beats[$];

  task automatic background_writer(input int client);
    cor_owner_e owner;
    logic [AXI_ADDR_W-1:0] base;
    int offset;
    int beats;
    int outcome;
    owner  = writer_owner(client);
    base   = writer_base(client);
    offset = 0;
    background_active++;
    while (background_run) begin
      beats = int'(background_rng.range(1, 8));
      client_write(client, owner, base + AXI_ADDR_W'(offset), beats, outcome);
      if (outcome != 0) fail($sformatf("background client %0d: outcome %0d", client, outcome));
      for (int beat = 0; beat < beats; beat++) begin
        background_beats.push_back(base + AXI_ADDR_W'(offset + beat * BEAT_BYTES));
      end
      offset = (offset + 512) % 32'h4000;
      background_bursts++;
      repeat (background_rng.range(20, 200)) @(posedge clk);
    end
    background_active--;
  endtask

  // Stall the memory for a while, logged for the checker
  task automatic stall_memory(input int clocks);
    $display("tb: memory stalls at cycle %0d", cycle);
    $fdisplay(frame_file, "stall %0d", cycle);
    u_memory.set_backpressure(0, 100);
    fork
      begin
        repeat (clocks) @(posedge clk);
        u_memory.set_backpressure(80, 90);
        $fdisplay(frame_file, "resume %0d", cycle);
        $display("tb: memory resumes at cycle %0d", cycle);
      end
    join_none
  endtask

  // Phase 1, random frames with mode changes, then two stalls that cut frames
  task automatic ring_traffic(input int frames_total, output int next_frame);
    int number;
    int epoch;
    int channels;
    int run;
    int sizes[4] = '{256, 768, 1024, 2048};
    number = 0;
    epoch  = 3;
    while (number < frames_total) begin
      channels = sizes[rng.range(0, 3)];
      run = int'(rng.range(3, 16));
      // Open with 3 KB frames past a segment end, so one frame spans two segments
      if (number == 0) begin
        channels = 768;
        run = 25;
      end
      for (int index = 0; index < run && number < frames_total; index++) begin
        send_frame(number, epoch, channels);
        if (rng.chance(20)) idle(int'(rng.range(1, 30)));
        number++;
      end
      epoch = (epoch + 1) % 256;
      // The channelizer leaves at least four new hops between modes
      idle(256);
    end

    // Stall at the start of an 8 KB frame, which loses its fifth burst
    stall_memory(1500);
    for (int index = 0; index < 6; index++) begin
      send_frame(number, epoch, 2048);
      number++;
    end
    idle(1200);

    // Stall once an 8 KB frame has crossed a segment end
    while (u_ring.u_writer.offset_r < u_ring.u_writer.seg_bytes - 3 * 1024 || u_ring.u_writer.offset_r == u_ring.u_writer.seg_bytes) begin
      send_frame(number, epoch, 768);
      number++;
    end
    fork
      begin
        while (!u_ring.u_writer.pending_r) @(posedge clk);
        stall_memory(1500);
      end
    join_none
    for (int index = 0; index < 6; index++) begin
      send_frame(number, epoch, 2048);
      number++;
    end
    idle(1200);
    for (int index = 0; index < 4; index++) begin
      send_frame(number, epoch, 1024);
      number++;
    end
    next_frame = number;
  endtask

  // One segment table operation through the writer or the pin port. A pin
  // lands when the entry still holds the slot and the segment is not reserved.
  task automatic table_op(input bit pin_port, input cor_ring_pkg::cor_seg_op_e op,
                          input int segment, input int inst, input int seq, output bit ok);
    cor_ring_pkg::cor_seg_req_t request;
    request = '0;
    request.op = op;
    request.segment = SEG_W'(segment);
    request.entry.seq = SLOT_SEQ_W'(seq);
    request.entry.written = op == cor_ring_pkg::SEG_OP_CLOSE;
    request.entry.valid_bytes = SEG_BYTES_W'(1 << SEG_LOG2);
    if (pin_port) begin
      table_pin_op.inst <= INST_W'(inst);
      table_pin_op.generation <= 1'b0;
      table_pin_op.slot <= SLOT_SEQ_W'(seq);
      table_pin_op.segment <= SEG_W'(segment);
      table_pin_valid <= 1'b1;
      do @(posedge clk); while (!table_pin_ready);
      table_pin_valid <= 1'b0;
      while (!table_pin_done) @(posedge clk);
      ok = table_pin_holdable;
      @(posedge clk);
    end else begin
      table_wr_req   <= request;
      table_wr_valid <= 1'b1;
      do @(posedge clk); while (!table_wr_ready);
      table_wr_valid <= 1'b0;
      do @(posedge clk); while (!table_wr_done);
      ok = table_wr_ok;
    end
  endtask

  // Clear every pin of one instance
  task automatic unpin(input int inst);
    table_unpin[inst] <= 1'b1;
    @(posedge clk);
    table_unpin[inst] <= 1'b0;
    @(posedge clk);
  endtask

  // Next unpinned segment after a start, by a plain search over the pins set here
  function automatic int next_free(input bit pins[PIN_NSEG], input int after, input bit from_zero);
    for (int step = from_zero ? 0 : 1; step <= PIN_NSEG; step++) begin
      int candidate;
      candidate = from_zero ? step : (after + step) % PIN_NSEG;
      if (step < PIN_NSEG && !pins[candidate] && (from_zero || candidate != after))
        return candidate;
    end
    return -1;
  endfunction

  task automatic find(input int after, input bit from_zero, output int segment);
    finder_after <= SEG_W'(after);
    finder_from_zero <= from_zero;
    finder_start <= 1'b1;
    @(posedge clk);
    finder_start <= 1'b0;
    do @(posedge clk); while (!finder_done);
    segment = finder_found ? int'(finder_segment) : -1;
  endtask

  // Phase 4, pins in the segment table and the unpinned segment finder
  task automatic pin_checks();
    localparam int SPARE = PIN_NSEG + 8;
    bit ok;
    bit pins[NUM_INST][PIN_NSEG];
    bit any[PIN_NSEG];
    int got;
    int want;
    int mismatches;
    table_clear <= 1'b1;
    @(posedge clk);
    table_clear <= 1'b0;
    do @(posedge clk); while (!table_wr_ready);

    // Pin rules, the reservation moves to a spare segment as the next slot starts
    table_op(0, cor_ring_pkg::SEG_OP_RESERVE, 3, 0, 7, ok);
    expect_value("reserve of a free segment", int'(ok), 1);
    table_op(1, cor_ring_pkg::SEG_OP_PIN, 3, 1, 7, ok);
    expect_value("pin of a reserved segment", int'(ok), 0);
    table_op(0, cor_ring_pkg::SEG_OP_CLOSE, 3, 0, 7, ok);
    table_op(1, cor_ring_pkg::SEG_OP_PIN, 3, 1, 7, ok);
    expect_value("pin of a closed segment still reserved", int'(ok), 0);
    table_op(0, cor_ring_pkg::SEG_OP_RESERVE, SPARE, 0, 8, ok);
    table_op(1, cor_ring_pkg::SEG_OP_PIN, 3, 1, 6, ok);
    expect_value("pin with a stale sequence number", int'(ok), 0);
    table_op(1, cor_ring_pkg::SEG_OP_PIN, 3, 1, 7, ok);
    expect_value("pin of a written segment", int'(ok), 1);
    expect_value("pinned bit", int'(table_pinned[3]), 1);
    table_op(0, cor_ring_pkg::SEG_OP_RESERVE, 3, 0, 9, ok);
    expect_value("reserve of a pinned segment", int'(ok), 0);
    table_op(1, cor_ring_pkg::SEG_OP_PIN, 3, 2, 7, ok);
    unpin(1);
    expect_value("pinned bit with one pin left", int'(table_pinned[3]), 1);
    expect_value("pins left", int'({u_table.pins_r[2][3], u_table.pins_r[1][3]}), 2);
    unpin(2);
    expect_value("pinned bit after the last unpin", int'(table_pinned[3]), 0);

    // Random pins of four instances against a plain search
    foreach (pins[inst, index]) pins[inst][index] = 0;
    mismatches = 0;
    for (int round = 0; round < 32; round++) begin
      int segment;
      int inst;
      segment = int'(rng.range(0, PIN_NSEG - 1));
      inst = int'(rng.range(0, NUM_INST - 1));
      if (rng.range(0, 4) == 0) begin
        unpin(inst);
        foreach (pins[inst][index]) pins[inst][index] = 0;
      end else begin
        bit reserved;
        table_op(0, cor_ring_pkg::SEG_OP_RESERVE, segment, 0, 100 + round, reserved);
        if (reserved) begin
          table_op(0, cor_ring_pkg::SEG_OP_CLOSE, segment, 0, 100 + round, ok);
          table_op(0, cor_ring_pkg::SEG_OP_RESERVE, SPARE, 0, 200 + round, ok);
        end
        table_op(1, cor_ring_pkg::SEG_OP_PIN, segment, inst, 100 + round, ok);
        expect_value("pin after a reservation", int'(ok), int'(reserved));
        if (ok) pins[inst][segment] = 1;
      end
      foreach (any[index])
      any[index] = pins[0][index] | pins[1][index] | pins[2][index] | pins[3][index];
      for (int probe = 0; probe < 4; probe++) begin
        int after;
        bit from_zero;
        after = int'(rng.range(0, PIN_NSEG - 1));
        from_zero = probe == 0;
        find(after, from_zero, got);
        want = next_free(any, after, from_zero);
        if (got != want) begin
          mismatches++;
          fail(
              $sformatf(
              "finder after %0d (from zero %0d) gave %0d, expected %0d", after, from_zero, got, want
              ));
        end
      end
    end
    expect_value("finder mismatches over 128 searches", mismatches, 0);

    // A clear drops every pin
    table_clear <= 1'b1;
    @(posedge clk);
    table_clear <= 1'b0;
    do @(posedge clk); while (!table_wr_ready);
    expect_value("pins after a clear", $countones(table_pinned), 0);
  endtask

  // Check the stop, the clear and slot 0 of an enable written again, then stop the ring
  task automatic check_enable_again(input string name);
    if (again_stray != 0)
      fail($sformatf(
           "%s: %0d ring writes before the clear, the first at %h past the stopped frame",
           name,
           again_stray,
           again_stray_addr
           ));
    if (again_clears != 1) fail($sformatf("%s: %0d table clears, expected 1", name, again_clears));
    if (again_clears != 0 && (again_clear_outstanding != 0 || !again_clear_released))
      fail($sformatf(
           "%s: table clear with %0d ring writes unanswered, responses released %0d",
           name,
           again_clear_outstanding,
           again_clear_released
           ));
    if (!again_first_seen) begin
      fail($sformatf("%s: no ring write after the clear", name));
    end else begin
      if (again_first_addr != RING_BASE)
        fail($sformatf(
             "%s: first write after the clear at %h, expected the ring base", name, again_first_addr
             ));
      if (again_first_cycle < again_clear_cycle + 1024)
        fail($sformatf(
             "%s: first write %0d clocks after the clear started",
             name,
             again_first_cycle - again_clear_cycle
             ));
    end
    if (ring_slot != 0 || ring_segment != 0)
      fail($sformatf(
           "%s: slot %0d in segment %0d after the clear, expected slot 0 in segment 0",
           name,
           ring_slot,
           ring_segment
           ));
    if (again_running_low != 0)
      fail($sformatf("%s: RING_STATUS[0] low for %0d clocks", name, again_running_low));
    if (ring_fault) fail($sformatf("%s: ring fault", name));

    // Stop for the next case
    ring_enable <= 1'b0;
    idle(800);
    if (ring_running) fail($sformatf("%s: ring still running after the last stop", name));
    again_count = 1'b0;
  endtask

  // Phase 5, RING_CTRL written 0 and then 1 while the ring runs in its second slot
  // and the memory holds the ring's write responses. The stop must complete first,
  // then the table is cleared and slot 0 starts in segment 0.
  task automatic enable_while_stopping(input int drop_beat, input int off_clocks, input int hold);
    localparam int FRAME_BYTES = 4096;
    localparam int FRAMES_BEFORE = 20;
    localparam int FRAMES_AFTER = 18;
    localparam int FIRST_FRAME = 5000;
    localparam int BEATS_PER_WORD = AXI_DATA_W / CHAN_TDATA_W;
    string name;
    bit frame_whole;
    name = $sformatf(
        "enable again %0d clocks after a stop at beat %0d, responses held %0d",
        off_clocks,
        drop_beat,
        hold
    );
    $display("tb: %s", name);

    // Run into segment 1 with 4 KB frames
    again_outstanding = 0;
    again_count = 1'b1;
    ring_enable <= 1'b1;
    idle(1200);
    for (int index = 0; index < FRAMES_BEFORE; index++) begin
      send_frame(FIRST_FRAME + index, 10, 1024);
    end
    if (ring_slot != 1 || ring_segment != 1)
      fail($sformatf(
           "%s: slot %0d in segment %0d before the stop, expected slot 1 in segment 1",
           name,
           ring_slot,
           ring_segment
           ));

    // Stop inside the next frame, hold the responses and enable again
    again_low = RING_BASE + AXI_ADDR_W'(FRAMES_BEFORE * FRAME_BYTES);
    again_high = again_low + AXI_ADDR_W'(FRAME_BYTES - 1024);
    again_released = 1'b0;
    again_clears = 0;
    again_stray = 0;
    again_running_low = 0;
    again_first_seen = 1'b0;
    fork
      begin
        for (int index = 0; index < FRAMES_AFTER; index++) begin
          send_frame(FIRST_FRAME + FRAMES_BEFORE + index, 10, 1024);
        end
        req_valid <= 1'b0;
      end
      begin
        repeat (drop_beat) @(posedge clk);
        u_memory.set_backpressure(80, 0);
        ring_enable <= 1'b0;
        again_watch = 1'b1;
        fork
          begin
            repeat (hold) @(posedge clk);
            u_memory.set_backpressure(80, 90);
            again_released = 1'b1;
          end
        join_none
        repeat (off_clocks) @(posedge clk);
        ring_enable <= 1'b1;
      end
    join
    idle(400);
    again_watch = 1'b0;

    // The interrupted frame was written whole
    frame_whole = 1'b1;
    for (int word = 0; word < FRAME_BYTES / BEAT_BYTES; word++) begin
      logic [AXI_DATA_W-1:0] expected;
      for (int quarter = 0; quarter < BEATS_PER_WORD; quarter++) begin
        expected[CHAN_TDATA_W*quarter+:CHAN_TDATA_W] =
            beat_data(FIRST_FRAME + FRAMES_BEFORE, BEATS_PER_WORD * word + quarter);
      end
      if (u_memory.peek(again_low + AXI_ADDR_W'(word * BEAT_BYTES)) != expected) frame_whole = 1'b0;
    end
    if (!frame_whole) fail($sformatf("%s: the frame in progress at the stop is not whole", name));

    // Nothing past that frame before the clear, one clear after the answers, slot 0 after it
    check_enable_again(name);
  endtask

  // Phase 5, a ring fault and then RING_CTRL written 0 and 1 while the faulted frame
  // is still being written. The fault clears once the writer is idle, then the
  // table is cleared and slot 0 starts in segment 0.
  task automatic enable_after_fault();
    localparam int FRAME_BYTES = 16384;
    localparam int FIRST_FRAME = 6000;
    string name;
    name = "enable again after a fault inside a frame";
    $display("tb: %s", name);
    again_outstanding = 0;
    again_count = 1'b1;
    ring_enable <= 1'b1;
    idle(1200);
    send_frame(FIRST_FRAME, 11, 4096);
    send_frame(FIRST_FRAME + 1, 11, 4096);
    idle(400);

    // Fail the first ring write of the third frame, and disable and enable on the fault
    again_low = RING_BASE + AXI_ADDR_W'(2 * FRAME_BYTES);
    again_high = again_low + AXI_ADDR_W'(FRAME_BYTES - 1024);
    again_released = 1'b1;
    again_clears = 0;
    again_stray = 0;
    again_running_low = 0;
    again_first_seen = 1'b0;
    u_memory.add_error_rule(1, 1 << AXI_ID_W, again_low, again_low + AXI_ADDR_W'(FRAME_BYTES - 1),
                            2'b10, 0, 1);
    fork
      send_frame(FIRST_FRAME + 2, 11, 4096);
      begin
        while (!ring_fault) @(posedge clk);
        if (!req_valid) fail($sformatf("%s: the fault came after the frame", name));
        ring_enable <= 1'b0;
        again_watch = 1'b1;
        repeat (8) @(posedge clk);
        ring_enable <= 1'b1;
      end
    join
    idle(600);
    u_memory.clear_error_rules();
    if (ring_fault) fail($sformatf("%s: fault still set after the stop", name));
    for (int index = 3; index < 8; index++) send_frame(FIRST_FRAME + index, 11, 4096);
    idle(400);
    again_watch = 1'b0;

    check_enable_again(name);
  endtask

  // Phase 6, the tree clients. IDs and caps are those of the interface's
  // memory port tables.
  localparam int ID_TREE_WR = 6;
  localparam int ID_TREE_RD = 11;
  localparam int ID_HIST_WR = 5;
  localparam int ID_HIST_RD = 9;
  localparam int ID_FETCH = 8;
  localparam int ID_DUMP = 10;
  localparam int CAP_TREE_WR = 6;
  localparam int CAP_TREE_RD = 14;
  localparam int CAP_HIST_WR = 3;
  localparam int CAP_HIST_RD = 3;
  localparam int CAP_FETCH = 14;
  localparam int CAP_DUMP = 2;
  localparam int CAP_FB = 4;
  localparam int CAP_OTHER_WRITES = 6;
  localparam int K_ROW = 32;
  localparam int K_ROOT = 56;
  localparam int RECORD_BEATS_SPEC = 5;
  localparam int ENTRIES_PER_BURST = 32;

  typedef enum int {
    PAT_ROW_SPLIT,
    PAT_ROW_JOINED,
    PAT_RECORD,
    PAT_PLAIN,
    PAT_TILE
  } pattern_e;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int beats;
  } burst_t;

  // Outstanding bursts of every ID at the port, and their peaks
  int id_writes[16];
  int id_reads[16];
  int id_writes_peak[16];
  int id_reads_peak[16];
  int others_writes_peak;
  int reads_total_peak;
  int ar_count[16];
  int port_write_beats = 0;

  always @(posedge clk) begin
    int others;
    int total;
    if (!rst_n) begin
      foreach (id_writes[id]) begin
        id_writes[id] = 0;
        id_reads[id]  = 0;
      end
    end else begin
      if (awvalid && awready) id_writes[awid]++;
      if (bvalid && bready) id_writes[bid]--;
      if (arvalid && arready) id_reads[arid]++;
      if (arvalid && arready) ar_count[arid]++;
      if (wvalid && wready) port_write_beats++;
      if (rvalid && rready && rlast) id_reads[rid]--;
      others = 0;
      total  = 0;
      foreach (id_writes[id]) begin
        if (id_writes[id] > id_writes_peak[id]) id_writes_peak[id] = id_writes[id];
        if (id_reads[id] > id_reads_peak[id]) id_reads_peak[id] = id_reads[id];
        if (id != 0) others += id_writes[id];
        total += id_reads[id];
      end
      if (others > others_writes_peak) others_writes_peak = others;
      if (total > reads_total_peak) reads_total_peak = total;
    end
  end

  function automatic void clear_peaks();
    foreach (id_writes_peak[id]) begin
      id_writes_peak[id] = 0;
      id_reads_peak[id]  = 0;
    end
    others_writes_peak = 0;
    reads_total_peak   = 0;
  endfunction

  // Owner faults and their causes
  int fault_pulses[NUM_OWNERS];
  int fault_wrong_cause[NUM_OWNERS];
  cor_fault_e fault_cause_seen[NUM_OWNERS];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int o = 0; o < NUM_OWNERS; o++) begin
        if (owner_fault[o]) begin
          fault_pulses[o]++;
          if (fault_pulses[o] == 1) fault_cause_seen[o] = owner_fault_cause[o];
          else if (owner_fault_cause[o] != fault_cause_seen[o]) fault_wrong_cause[o]++;
        end
      end
    end
  end

  function automatic void clear_faults();
    for (int o = 0; o < NUM_OWNERS; o++) begin
      fault_pulses[o] = 0;
      fault_wrong_cause[o] = 0;
      fault_cause_seen[o] = FAULT_NONE;
    end
  endfunction

  // Expect faults of one owner only, every one with the given cause
  task automatic expect_faults(input string what, input int owner, input cor_fault_e cause,
                               input int pulses);
    for (int o = 0; o < NUM_OWNERS; o++) begin
      if (o == owner) begin
        if (fault_pulses[o] != pulses || fault_cause_seen[o] != cause || fault_wrong_cause[o] != 0)
          fail($sformatf(
               "%s: owner %0d faulted %0d times with cause %0d, expected %0d times with cause %0d",
               what,
               o,
               fault_pulses[o],
               int'(fault_cause_seen[o]),
               pulses,
               int'(cause)
               ));
        else $display("tb: %s: owner %0d faulted with cause %0d as expected", what, o, int'(cause));
      end else if (fault_pulses[o] != 0) begin
        fail($sformatf("%s: owner %0d faulted without a cause of its own", what, o));
      end
    end
    clear_faults();
  endtask

  // A client table as the tree executor keeps it: an entry enters at the
  // grant and leaves at its refusal or at the response of its passed burst
  int table_wr_taken = 0;
  int table_wr_pass = 0;
  int table_wr_refused = 0;
  int table_wr_answered = 0;
  int table_rd_taken = 0;
  int table_rd_pass = 0;
  int table_rd_refused = 0;
  int table_rd_answered = 0;
  int table_order_errors = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      table_wr_taken = 0;
      table_wr_pass = 0;
      table_wr_refused = 0;
      table_wr_answered = 0;
      table_rd_taken = 0;
      table_rd_pass = 0;
      table_rd_refused = 0;
      table_rd_answered = 0;
    end else begin
      if (wr_req_valid[WR_TREE] && wr_req_ready[WR_TREE]) table_wr_taken++;
      if (wr_req_pass[WR_TREE]) table_wr_pass++;
      if (wr_req_fault[WR_TREE]) table_wr_refused++;
      if (wr_resp_valid[WR_TREE]) table_wr_answered++;
      if (rd_req_valid[RD_TREE] && rd_req_ready[RD_TREE]) table_rd_taken++;
      if (rd_req_pass[RD_TREE]) table_rd_pass++;
      if (rd_req_fault[RD_TREE]) table_rd_refused++;
      if (rd_data_valid[RD_TREE] && rd_last[RD_TREE]) table_rd_answered++;
      if (wr_req_pass[WR_TREE] && wr_req_fault[WR_TREE]) table_order_errors++;
      if (rd_req_pass[RD_TREE] && rd_req_fault[RD_TREE]) table_order_errors++;
      if (table_wr_pass + table_wr_refused > table_wr_taken || table_wr_answered > table_wr_pass ||
          table_rd_pass + table_rd_refused > table_rd_taken || table_rd_answered > table_rd_pass)
        table_order_errors++;
    end
  end

  task automatic expect_table_empty(input string what);
    if (table_wr_taken != table_wr_pass + table_wr_refused || table_wr_pass != table_wr_answered ||
        table_rd_taken != table_rd_pass + table_rd_refused || table_rd_pass != table_rd_answered ||
        table_order_errors != 0) begin
      fail($sformatf(
           "%s: tree writes %0d taken, %0d passed, %0d refused, %0d answered; reads %0d taken, %0d passed, %0d refused, %0d answered; %0d order errors",
           what,
           table_wr_taken,
           table_wr_pass,
           table_wr_refused,
           table_wr_answered,
           table_rd_taken,
           table_rd_pass,
           table_rd_refused,
           table_rd_answered,
           table_order_errors
           ));
    end else begin
      $display(
          "tb: %s: tree table empty, writes %0d passed and %0d refused, reads %0d passed and %0d refused",
          what, table_wr_pass, table_wr_refused, table_rd_pass, table_rd_refused);
    end
  endtask

  // Burst sequences of the client streams. A row entry reads an 8-beat
  // slot and a 9-beat source, joined in one page or split over two, and one
  // 8-beat plan burst every 32 entries. A record is 5 beats at 320-byte steps,
  // split at a 4 KB boundary.
  function automatic void next_bursts(input pattern_e pattern, input logic [AXI_ADDR_W-1:0] base,
                                      input int unit, ref burst_t bursts[$]);
    logic [AXI_ADDR_W-1:0] addr;
    int first;
    unique case (pattern)
      PAT_ROW_SPLIT, PAT_ROW_JOINED: begin
        bursts.push_back('{addr: base + AXI_ADDR_W'((unit % 8) * 512), beats: 8});
        if (pattern == PAT_ROW_SPLIT) begin
          addr = base + 40'h1000 + AXI_ADDR_W'((unit % 2) * 4096) + 40'h1000 - 40'h100;
          bursts.push_back('{addr: addr, beats: 4});
          bursts.push_back('{addr: addr + 40'h100, beats: 5});
        end else begin
          bursts.push_back('{addr: base + 40'h1000 + AXI_ADDR_W'((unit % 7) * 512), beats: 9});
        end
        if (unit % ENTRIES_PER_BURST == 0) begin
          bursts.push_back('{addr: base + 40'h3000 + AXI_ADDR_W'((unit / 32 % 8) * 512), beats: 8
                           });
        end
      end
      PAT_RECORD: begin
        addr  = base + AXI_ADDR_W'((unit % 48) * RECORD_BEATS_SPEC * BEAT_BYTES);
        first = (4096 - int'(addr[11:0])) / BEAT_BYTES;
        if (first >= RECORD_BEATS_SPEC) begin
          bursts.push_back('{addr: addr, beats: RECORD_BEATS_SPEC});
        end else begin
          bursts.push_back('{addr: addr, beats: first});
          bursts.push_back('{addr: addr + AXI_ADDR_W'(first * BEAT_BYTES),
                           beats: RECORD_BEATS_SPEC - first});
        end
      end
      PAT_TILE: begin
        bursts.push_back('{addr: base + AXI_ADDR_W'((unit % 4) * 4096), beats: 64});
      end
      default: begin
        bursts.push_back('{addr: base + AXI_ADDR_W'((unit % 16) * 1024), beats: 8});
      end
    endcase
  endfunction

  // Streams keep a client asking, each after its own gap, and check every
  // read beat against the pattern at its address in the client's own order
  bit stream_run = 1'b0;
  int streams_active = 0;
  int stream_read_beats[NUM_RD_CLIENTS];
  int stream_read_bursts[NUM_RD_CLIENTS];
  int stream_write_beats[NUM_WR_CLIENTS];
  int stream_write_answers[NUM_WR_CLIENTS];
  int stream_data_errors = 0;

  task automatic read_stream(input int client, input cor_owner_e owner, input pattern_e pattern,
                             input logic [AXI_ADDR_W-1:0] base, input int gap);
    burst_t plan[$];
    burst_t pending[$];
    burst_t current;
    int unit;
    int beat;
    int wait_left;
    bit took;
    streams_active++;
    unit = 0;
    beat = 0;
    wait_left = 0;
    next_bursts(pattern, base, unit++, plan);
    current = plan.pop_front();
    @(negedge clk);
    rd_req[client] = '{addr: current.addr, len: AXI_LEN_W'(current.beats - 1), owner: owner};
    rd_req_valid[client] = stream_run;
    while (stream_run || rd_req_valid[client] || pending.size() != 0) begin
      @(posedge clk);
      took = rd_req_valid[client] && rd_req_ready[client];
      if (took) pending.push_back(current);
      if (rd_req_fault[client]) begin
        stream_data_errors++;
        fail($sformatf("stream of read client %0d refused", client));
      end
      if (rd_data_valid[client]) begin
        if (pending.size() == 0) begin
          stream_data_errors++;
          fail($sformatf("read client %0d got a beat with no read outstanding", client));
        end else begin
          if (rd_err[client] || rd_data != client_data(
                  pending[0].addr + AXI_ADDR_W'(beat * BEAT_BYTES)
              ) || rd_last[client] != (beat == pending[0].beats - 1)) begin
            stream_data_errors++;
            if (stream_data_errors <= 5)
              fail($sformatf(
                   "read client %0d: beat %0d of the burst at %h is wrong",
                   client,
                   beat,
                   pending[0].addr
                   ));
          end
          stream_read_beats[client]++;
          beat++;
          if (rd_last[client]) begin
            void'(pending.pop_front());
            stream_read_bursts[client]++;
            beat = 0;
          end
        end
      end
      @(negedge clk);
      if (took) begin
        if (plan.size() == 0) next_bursts(pattern, base, unit++, plan);
        current = plan.pop_front();
        rd_req[client] = '{addr: current.addr, len: AXI_LEN_W'(current.beats - 1), owner: owner};
        wait_left = gap;
      end else if (wait_left > 0) begin
        wait_left--;
      end
      rd_req_valid[client] = stream_run && (wait_left == 0);
    end
    streams_active--;
  endtask

  task automatic write_stream(input int client, input pattern_e pattern,
                              input logic [AXI_ADDR_W-1:0] base, input int gap);
    burst_t plan[$];
    burst_t granted[$];
    burst_t current;
    cor_owner_e owner;
    int unit;
    int pulled;
    int taken;
    int answered;
    int wait_left;
    bit took;
    streams_active++;
    owner = writer_owner(client);
    unit = 0;
    pulled = 0;
    taken = 0;
    answered = 0;
    wait_left = 0;
    next_bursts(pattern, base, unit++, plan);
    current = plan.pop_front();
    @(negedge clk);
    cl_req[client] = '{addr: current.addr, len: AXI_LEN_W'(current.beats - 1), owner: owner};
    cl_req_valid[client] = stream_run;
    cl_data_valid[client] = 1'b0;
    while (stream_run || cl_req_valid[client] || granted.size() != 0 || answered < taken) begin
      @(posedge clk);
      took = cl_req_valid[client] && wr_req_ready[client];
      if (took) begin
        granted.push_back(current);
        taken++;
      end
      if (wr_data_valid[client] && wr_data_ready[client]) begin
        stream_write_beats[client]++;
        pulled++;
        if (pulled == granted[0].beats) begin
          void'(granted.pop_front());
          pulled = 0;
        end
      end
      if (wr_resp_valid[client]) begin
        answered++;
        stream_write_answers[client]++;
        if (wr_resp_err[client]) fail($sformatf("stream of write client %0d got an error", client));
      end
      if (wr_req_fault[client]) fail($sformatf("stream of write client %0d refused", client));
      @(negedge clk);
      if (took) begin
        if (plan.size() == 0) next_bursts(pattern, base, unit++, plan);
        current = plan.pop_front();
        cl_req[client] = '{addr: current.addr, len: AXI_LEN_W'(current.beats - 1), owner: owner};
        wait_left = gap;
      end else if (wait_left > 0) begin
        wait_left--;
      end
      cl_req_valid[client]  = stream_run && (wait_left == 0);
      cl_data_valid[client] = granted.size() != 0;
      if (granted.size() != 0)
        cl_data[client] = client_data(granted[0].addr + AXI_ADDR_W'(pulled * BEAT_BYTES));
    end
    cl_req_valid[client]  = 1'b0;
    cl_data_valid[client] = 1'b0;
    streams_active--;
  endtask

  // Regions of the read streams, filled with the pattern
  localparam logic [AXI_ADDR_W-1:0] TREE_READ_BASE = INST_BASE[2];
  localparam logic [AXI_ADDR_W-1:0] FETCH_READ_BASE = INST_BASE[1];
  localparam logic [AXI_ADDR_W-1:0] RECORD_BASE = INST_BASE[0] + 40'hC000;
  localparam logic [AXI_ADDR_W-1:0] DUMP_READ_BASE = INST_BASE[3];

  task automatic fill_patterns();
    for (int offset = 0; offset < 32'h4000; offset += BEAT_BYTES) begin
      u_memory.poke(TREE_READ_BASE + AXI_ADDR_W'(offset), client_data(
                    TREE_READ_BASE + AXI_ADDR_W'(offset)));
      u_memory.poke(FETCH_READ_BASE + AXI_ADDR_W'(offset), client_data(
                    FETCH_READ_BASE + AXI_ADDR_W'(offset)));
      u_memory.poke(RECORD_BASE + AXI_ADDR_W'(offset), client_data(RECORD_BASE + AXI_ADDR_W'(offset)
                    ));
      u_memory.poke(DUMP_READ_BASE + AXI_ADDR_W'(offset), client_data(
                    DUMP_READ_BASE + AXI_ADDR_W'(offset)));
    end
  endtask

  function automatic void clear_stream_counts();
    foreach (stream_read_beats[c]) begin
      stream_read_beats[c]  = 0;
      stream_read_bursts[c] = 0;
    end
    foreach (stream_write_beats[c]) begin
      stream_write_beats[c]   = 0;
      stream_write_answers[c] = 0;
    end
  endfunction

  task automatic stop_streams();
    stream_run = 1'b0;
    while (streams_active != 0) @(posedge clk);
    idle(50);
  endtask

  task automatic expect_at_most(input string what, input int got, input int limit);
    if (got > limit) fail($sformatf("%s: %0d, limit %0d", what, got, limit));
    else $display("tb: %s = %0d, limit %0d", what, got, limit);
  endtask

  // Phase 6a, window checks, decisions and error responses of the tree clients
  task automatic tree_window_checks();
    int outcome;
    int aw_before;
    int ar_before;
    int beats_before;
    logic [AXI_ADDR_W-1:0] row;
    u_memory.set_latency(100, 100, 0);
    u_memory.set_backpressure(90, 90);
    clear_faults();
    row = INST_BASE[2] + 40'hD000;
    if (u_memory.peek(row) != '0) fail("tree row slot not empty before its write");

    // A row write inside the window lands with the tree write ID
    aw_before = aw_count[ID_TREE_WR];
    client_write(WR_TREE, OWNER_INST2, row, 8, outcome);
    expect_value("tree row write inside the window", outcome, 0);
    expect_value("tree row write bursts with ID 6", aw_count[ID_TREE_WR] - aw_before, 1);
    for (int beat = 0; beat < 8; beat++) begin
      if (u_memory.peek(
              row + AXI_ADDR_W'(beat * BEAT_BYTES)
          ) != client_data(
              row + AXI_ADDR_W'(beat * BEAT_BYTES)
          ))
        fail($sformatf("tree row write: beat %0d not in memory", beat));
    end
    expect_faults("tree row write inside the window", OWNER_INST2, FAULT_NONE, 0);

    // A row burst whose last beats pass the window end is refused, drained and
    // never issued, and faults its instance
    aw_before = aw_count[ID_TREE_WR];
    beats_before = port_write_beats;
    client_write(WR_TREE, OWNER_INST2, INST_BASE[2] + INST_SIZE - 40'h100, 8, outcome);
    expect_value("tree row write past the window end refused", outcome, 1);
    idle(20);
    expect_value("AW issued for the refused tree write", aw_count[ID_TREE_WR] - aw_before, 0);
    expect_value("W beats sent for the refused tree write", port_write_beats - beats_before, 0);
    if (u_memory.peek(INST_BASE[2] + INST_SIZE - 40'h100) != '0)
      fail("refused tree write reached memory");
    expect_faults("tree row write past the window end", OWNER_INST2, FAULT_WINDOW, 1);

    // A row in another instance's window is refused and faults the owner named
    client_write(WR_TREE, OWNER_INST2, INST_BASE[3] + 40'h2000, 8, outcome);
    expect_value("tree row write into another window refused", outcome, 1);
    idle(20);
    expect_faults("tree row write into another window", OWNER_INST2, FAULT_WINDOW, 1);

    // Reads of the row just written, a 9-beat source and a one-beat plan read
    ar_before = ar_count[ID_TREE_RD];
    client_read(RD_TREE, OWNER_INST2, row, 8, outcome);
    expect_value("tree row read inside the window", outcome, 0);
    client_read(RD_TREE, OWNER_INST2, INST_BASE[2] + 40'h3040, 9, outcome);
    expect_value("tree 9-beat source read", outcome, 0);
    client_read(RD_TREE, OWNER_INST2, INST_BASE[2] + 40'h3400, 1, outcome);
    expect_value("tree one-beat plan read", outcome, 0);
    expect_value("tree reads issued with ID 11", ar_count[ID_TREE_RD] - ar_before, 3);
    expect_faults("tree reads inside the window", OWNER_INST2, FAULT_NONE, 0);

    // Reads past the window end or across 4 KB are refused and never issued
    ar_before = ar_count[ID_TREE_RD];
    client_read(RD_TREE, OWNER_INST2, INST_BASE[2] + INST_SIZE - 40'h200, 9, outcome);
    expect_value("tree read past the window end refused", outcome, 1);
    client_read(RD_TREE, OWNER_INST2, INST_BASE[2] + 40'h3F00, 8, outcome);
    expect_value("tree read across 4 KB refused", outcome, 1);
    window_en[OWNER_INST2] = 1'b0;
    client_read(RD_TREE, OWNER_INST2, row, 8, outcome);
    expect_value("tree read of a disabled window refused", outcome, 1);
    window_en[OWNER_INST2] = 1'b1;
    idle(20);
    expect_value("AR issued for the refused tree reads", ar_count[ID_TREE_RD] - ar_before, 0);
    expect_faults("refused tree reads", OWNER_INST2, FAULT_WINDOW, 3);

    // Error responses on each tree client fault the burst's owner
    u_memory.add_error_rule(1, ID_TREE_WR, INST_BASE[1] + 40'h2800, INST_BASE[1] + 40'h2FFF, 2'b10,
                            0, 1);
    client_write(WR_TREE, OWNER_INST1, INST_BASE[1] + 40'h2800, 8, outcome);
    expect_value("tree row write with SLVERR", outcome, 2);
    idle(20);
    expect_faults("tree row write with SLVERR", OWNER_INST1, FAULT_AXI_RESP, 1);
    u_memory.add_error_rule(0, ID_TREE_RD, INST_BASE[3] + 40'h2800, INST_BASE[3] + 40'h2FFF, 2'b11,
                            0, 1);
    client_read(RD_TREE, OWNER_INST3, INST_BASE[3] + 40'h2800, 8, outcome);
    expect_value("tree read with DECERR", outcome, 2);
    idle(40);
    if (fault_pulses[OWNER_INST3] == 0) fail("tree read with DECERR: no owner fault");
    expect_faults("tree read with DECERR", OWNER_INST3, FAULT_AXI_RESP, fault_pulses[OWNER_INST3]);
    u_memory.clear_error_rules();
    expect_table_empty("after the window checks");
  endtask

  // Phase 6b, each tree client and record client alone reaches its cap and no more
  task automatic tree_caps_alone();
    u_memory.set_latency(200, 200, 0);
    u_memory.set_backpressure(100, 100);
    clear_peaks();
    stream_run = 1'b1;
    fork
      write_stream(WR_TREE, PAT_PLAIN, writer_base(WR_TREE), 0);
    join_none
    idle(1500);
    stop_streams();
    expect_value("tree writes outstanding at most, alone", id_writes_peak[ID_TREE_WR], CAP_TREE_WR);
    clear_peaks();
    stream_run = 1'b1;
    fork
      read_stream(RD_TREE, OWNER_INST2, PAT_ROW_SPLIT, TREE_READ_BASE, 0);
    join_none
    idle(1500);
    stop_streams();
    expect_value("tree reads outstanding at most, alone", id_reads_peak[ID_TREE_RD], CAP_TREE_RD);
    clear_peaks();
    stream_run = 1'b1;
    fork
      write_stream(WR_HIST, PAT_RECORD, RECORD_BASE, 0);
      read_stream(RD_HIST, OWNER_INST0, PAT_RECORD, RECORD_BASE, 0);
    join_none
    idle(1500);
    stop_streams();
    expect_value("record writes outstanding at most, alone", id_writes_peak[ID_HIST_WR],
                 CAP_HIST_WR);
    expect_value("record reads outstanding at most, alone", id_reads_peak[ID_HIST_RD], CAP_HIST_RD);
    expect_table_empty("after the caps alone");
  endtask

  // Phase 6c, every client floods beside the ring: the ring keeps pace, no cap
  // is passed, and read data reaches its own client with responses reordered
  task automatic tree_flood();
    int drops_before;
    int ring_before;
    u_memory.set_latency(100, 100, 40);
    u_memory.set_backpressure(100, 100);
    u_memory.set_reorder(1'b1);
    clear_peaks();
    clear_stream_counts();
    drops_before = drops;
    ring_before  = aw_count[0];
    ring_enable <= 1'b1;
    idle(1200);
    stream_run = 1'b1;
    fork
      write_stream(WR_TREE, PAT_PLAIN, writer_base(WR_TREE), 0);
      write_stream(WR_HIST, PAT_RECORD, RECORD_BASE, K_ROOT);
      write_stream(1, PAT_TILE, writer_base(1), 1000);
      write_stream(2, PAT_TILE, writer_base(2), 1000);
      write_stream(3, PAT_TILE, writer_base(3), 1000);
      write_stream(4, PAT_TILE, writer_base(4), 1000);
      read_stream(RD_TREE, OWNER_INST2, PAT_ROW_SPLIT, TREE_READ_BASE, 0);
      read_stream(RD_FETCH, OWNER_INST1, PAT_PLAIN, FETCH_READ_BASE, 0);
      read_stream(RD_HIST, OWNER_INST0, PAT_RECORD, RECORD_BASE, 0);
      read_stream(RD_DUMP, OWNER_INST3, PAT_PLAIN, DUMP_READ_BASE, 0);
    join_none
    idle(300);
    for (int index = 0; index < 16; index++) send_frame(1100 + index, 9, 1024);
    idle(400);
    stop_streams();
    idle(400);
    ring_enable <= 1'b0;
    idle(600);
    expect_value("ring drops with the tree clients flooding", drops - drops_before, 0);
    expect_value("ring bursts with the tree clients flooding", aw_count[0] - ring_before, 64);
    if (ring_fault) fail("ring fault with the tree clients flooding");
    expect_at_most("tree writes outstanding, flooding", id_writes_peak[ID_TREE_WR], CAP_TREE_WR);
    expect_at_most("record writes outstanding, flooding", id_writes_peak[ID_HIST_WR], CAP_HIST_WR);
    for (int client = 1; client <= NUM_INST; client++)
      expect_at_most($sformatf("filterbank %0d writes outstanding, flooding", client - 1),
                     id_writes_peak[client], CAP_FB);
    expect_at_most("writes other than the ring's outstanding, flooding", others_writes_peak,
                   CAP_OTHER_WRITES);
    expect_at_most("tree reads outstanding, flooding", id_reads_peak[ID_TREE_RD], CAP_TREE_RD);
    expect_at_most("fetch reads outstanding, flooding", id_reads_peak[ID_FETCH], CAP_FETCH);
    expect_at_most("record reads outstanding, flooding", id_reads_peak[ID_HIST_RD], CAP_HIST_RD);
    expect_at_most("dump reads outstanding, flooding", id_reads_peak[ID_DUMP], CAP_DUMP);
    expect_at_most("reads outstanding, flooding", reads_total_peak, MAX_READS);
    $display("tb: flooding moved %0d tree read beats, %0d fetch, %0d record and %0d dump beats",
             stream_read_beats[RD_TREE], stream_read_beats[RD_FETCH], stream_read_beats[RD_HIST],
             stream_read_beats[RD_DUMP]);
    $display("tb: flooding answered %0d tree writes and %0d record writes",
             stream_write_answers[WR_TREE], stream_write_answers[WR_HIST]);
    if (stream_read_beats[RD_TREE] == 0 || stream_read_beats[RD_FETCH] == 0 ||
        stream_read_beats[RD_HIST] == 0 || stream_read_beats[RD_DUMP] == 0 ||
        stream_write_answers[WR_TREE] == 0 || stream_write_answers[WR_HIST] == 0)
      fail("a client moved nothing while flooding");
    expect_value("read beats wrong or misrouted", stream_data_errors, 0);
    expect_table_empty("after the flood");
  endtask

  // Phase 6d, the pace the caps allow at 100 clocks of memory latency, with
  // the ring at 16 B per clock and the filterbank writers at their full rate
  // Every run is measured before a miss fails the test
  int pace_misses = 0;

  task automatic tree_pace(input bit roots, input bit filterbank, input pattern_e row_pattern);
    longint start;
    longint clocks;
    int read_beats;
    int row_writes;
    int record_read_beats;
    int record_write_beats;
    real beats_per_entry;
    real per_read;
    real per_write;
    real per_record_read;
    real per_record_write;
    string what;
    int drops_before;
    drops_before = drops;
    u_memory.set_latency(100, 100, 0);
    u_memory.set_backpressure(100, 100);
    u_memory.set_reorder(1'b1);
    clear_peaks();
    ring_enable <= 1'b1;
    idle(1200);
    stream_run = 1'b1;
    if (filterbank) begin
      fork
        write_stream(1, PAT_TILE, writer_base(1), 1000);
        write_stream(2, PAT_TILE, writer_base(2), 1000);
        write_stream(3, PAT_TILE, writer_base(3), 1000);
        write_stream(4, PAT_TILE, writer_base(4), 1000);
      join_none
    end
    fork
      read_stream(RD_TREE, OWNER_INST2, row_pattern, TREE_READ_BASE, 0);
      read_stream(RD_DUMP, OWNER_INST3, PAT_PLAIN, DUMP_READ_BASE, 0);
    join_none
    if (roots) begin
      fork
        write_stream(WR_HIST, PAT_RECORD, RECORD_BASE, 0);
        read_stream(RD_HIST, OWNER_INST0, PAT_RECORD, RECORD_BASE, 0);
      join_none
    end else begin
      fork
        write_stream(WR_TREE, PAT_PLAIN, writer_base(WR_TREE), 0);
      join_none
    end
    for (int index = 0; index < 4; index++) send_frame(1200 + index, 9, 1024);
    clear_stream_counts();
    start = cycle;
    for (int index = 0; index < 40; index++) send_frame(1204 + index, 9, 1024);
    idle(1);
    clocks = cycle - start - 1;
    read_beats = stream_read_beats[RD_TREE];
    row_writes = stream_write_answers[WR_TREE];
    record_read_beats = stream_read_beats[RD_HIST];
    record_write_beats = stream_write_beats[WR_HIST];
    stop_streams();
    idle(400);
    ring_enable <= 1'b0;
    idle(600);

    // Clocks per entry that each stream allows
    beats_per_entry = 17.0 + 8.0 / ENTRIES_PER_BURST;
    per_read = real'(clocks) * beats_per_entry / real'(read_beats);
    what = roots ? "root" : "row";
    $display(
        "tb: %s pace over %0d clocks, %s sources, filterbank writers %s: %.1f clocks per entry by the tree reads",
        what, clocks, row_pattern == PAT_ROW_SPLIT ? "split" : "joined",
        filterbank ? "at full rate" : "idle", per_read);
    if (roots) begin
      per_record_read  = real'(clocks) * RECORD_BEATS_SPEC / real'(record_read_beats);
      per_record_write = real'(clocks) * RECORD_BEATS_SPEC / real'(record_write_beats);
      $display("tb: root pace: %.1f clocks per record read, %.1f per record write, K_root %0d",
               per_record_read, per_record_write, K_ROOT);
      if (per_read > K_ROOT || per_record_read > K_ROOT || per_record_write > K_ROOT) begin
        pace_misses++;
        $display("tb: MISS roots slower than one per %0d clocks", K_ROOT);
      end
    end else begin
      per_write = real'(clocks) / real'(row_writes);
      $display("tb: row pace: %.1f clocks per row write, K_row %0d, %0d writes outstanding at most",
               per_write, K_ROW, id_writes_peak[ID_TREE_WR]);
      if (per_read > K_ROW || per_write > K_ROW) begin
        pace_misses++;
        $display("tb: MISS rows slower than one per %0d clocks", K_ROW);
      end
    end
    expect_value("ring drops beside the tree pace run", drops - drops_before, 0);
    expect_value("read beats wrong or misrouted", stream_data_errors, 0);
  endtask

  task automatic tree_phase();
    $display("tb: phase 6, the tree clients");
    fill_patterns();
    tree_window_checks();
    tree_caps_alone();
    tree_flood();
    expect_table_empty("after phase 6");
    if (u_memory.error_count != 0)
      fail($sformatf("memory model saw %0d protocol errors", u_memory.error_count));
  endtask

  initial begin
    int outcome;
    int next_frame;
    int aw_before;
    int frames_total;
    int summary;
    outdir = plusarg_outdir();
    void'($value$plusargs("max_cycles=%d", max_cycles));
    rng = new(plusarg_seed(5));
    frame_file = $fopen({outdir, "/frames.txt"}, "w");
    req_file = $fopen({outdir, "/reqs.txt"}, "w");
    seg_file = $fopen({outdir, "/seg_writes.txt"}, "w");
    slot_file = $fopen({outdir, "/slot_writes.txt"}, "w");
    drop_file = $fopen({outdir, "/ring_drops.txt"}, "w");
    burst_file = $fopen({outdir, "/bursts.txt"}, "w");

    // Configure windows and hold reset
    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    ring_enable = 1'b0;
    ring_window = '{base: RING_BASE, size: AXI_ADDR_W'(RING_BYTES)};
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      cl_req_valid[c]  = 1'b0;
      cl_data_valid[c] = 1'b0;
    end
    rd_req_valid = '0;
    for (int c = 1; c < NUM_WR_CLIENTS; c++) begin
      cl_req[c]  = '0;
      cl_data[c] = '0;
    end
    for (int c = 0; c < NUM_RD_CLIENTS; c++) rd_req[c] = '0;
    table_clear = 1'b0;
    table_wr_valid = 1'b0;
    table_wr_req = '0;
    table_pin_valid = 1'b0;
    table_pin_op = '0;
    table_unpin = '0;
    finder_start = 1'b0;
    finder_from_zero = 1'b0;
    finder_after = '0;
    for (int i = 0; i < NUM_INST; i++) window[i] = '{base: INST_BASE[i], size: INST_SIZE};
    window[OWNER_RING_IDX] = ring_window;
    window_en = '1;
    u_memory.set_latency(100, 100, 20);
    u_memory.set_backpressure(80, 90);
    logging = 1'b1;
    idle(5);
    @(negedge clk);
    rst_n = 1'b1;

    // The pace runs are a test of their own
    if ($test$plusargs("tree_pace")) begin
      $display("tb: tree pace at 100 clocks of memory latency");
      fill_patterns();
      tree_pace(1'b0, 1'b1, PAT_ROW_JOINED);
      tree_pace(1'b0, 1'b1, PAT_ROW_SPLIT);
      tree_pace(1'b0, 1'b0, PAT_ROW_SPLIT);
      tree_pace(1'b1, 1'b1, PAT_ROW_SPLIT);
      if (pace_misses != 0) fail($sformatf("%0d of 4 pace runs missed their charge", pace_misses));
      if (u_memory.error_count != 0)
        fail($sformatf("memory model saw %0d protocol errors", u_memory.error_count));
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED %0d errors", errors);
      $finish;
    end

    // Phase 1
    $display("tb: phase 1, ring traffic at 16 B per clock");
    ring_enable <= 1'b1;
    idle(1200);
    frames_total   = 120;
    background_rng = new(plusarg_seed(9));
    background_run = 1'b1;
    for (int client = 1; client < NUM_WR_CLIENTS; client++) begin
      fork
        automatic int writer = client;
        background_writer(writer);
      join_none
    end
    ring_traffic(frames_total, next_frame);
    idle(1);
    background_run = 1'b0;
    while (background_active != 0) @(posedge clk);
    foreach (background_beats[index]) begin
      if (u_memory.peek(background_beats[index]) != client_data(background_beats[index])) begin
        fail($sformatf("background write at %h not in memory", background_beats[index]));
        break;
      end
    end
    $display("tb: %0d background bursts beside the ring, data checked", background_bursts);
    idle(200);
    ring_enable <= 1'b0;
    idle(600);
    logging = 1'b0;
    if (ring_running) fail("ring still running after disable");
    if (ring_fault) fail("ring fault in phase 1");
    u_memory.dump_range(RING_BASE, 64'(RING_BYTES), {outdir, "/ring_mem.txt"});
    $display("tb: phase 1 done at cycle %0d, %0d frames, %0d ring drops", cycle, next_frame, drops);
    summary = $fopen({outdir, "/summary.txt"}, "w");
    $fdisplay(summary, "drops %0d", drops);
    $fclose(summary);
    $fclose(frame_file);
    $fclose(req_file);
    $fclose(seg_file);
    $fclose(slot_file);
    $fclose(drop_file);
    $fclose(burst_file);

    // Phase 2, direct clients of the memory manager
    $display("tb: phase 2, window checks, 4 KB rule, errors and reads");
    u_memory.set_backpressure(90, 90);
    u_memory.set_latency(100, 100, 0);
    aw_before = aw_count[2];
    client_write(2, OWNER_INST1, INST_BASE[1] + INST_SIZE - 64 * 2, 4, outcome);
    expect_value("write past the window end refused", outcome, 1);
    expect_value("AW issued for the refused write", aw_count[2] - aw_before, 0);
    client_write(2, OWNER_INST1, INST_BASE[0], 1, outcome);
    expect_value("write into another window refused", outcome, 1);
    client_write(2, OWNER_INST1, INST_BASE[1] + 40'h400, 4, outcome);
    expect_value("write inside the window", outcome, 0);
    for (int beat = 0; beat < 4; beat++) begin
      if (u_memory.peek(
              INST_BASE[1] + 40'h400 + AXI_ADDR_W'(beat * BEAT_BYTES)
          ) != client_data(
              INST_BASE[1] + 40'h400 + AXI_ADDR_W'(beat * BEAT_BYTES)
          ))
        fail($sformatf("write inside the window: beat %0d not in memory", beat));
    end
    aw_before = aw_count[3];
    client_write(3, OWNER_INST2, INST_BASE[2] + 40'h1000 - 64, 2, outcome);
    expect_value("write across 4 KB refused", outcome, 1);
    expect_value("AW issued for the 4 KB crossing", aw_count[3] - aw_before, 0);
    if (u_memory.peek(INST_BASE[2] + 40'h1000 - 64) != '0) fail("refused write reached memory");
    u_memory.add_error_range(INST_BASE[3] + 40'h800, INST_BASE[3] + 40'hFFF, 2'b10);
    fork
      begin : watch_fault
        bit seen;
        seen = 0;
        repeat (600) begin
          @(posedge clk);
          if (owner_fault[OWNER_INST3]) seen = 1;
        end
        expect_value("owner fault on SLVERR", int'(seen), 1);
      end
      begin
        client_write(4, OWNER_INST3, INST_BASE[3] + 40'h800, 2, outcome);
        expect_value("write with SLVERR response", outcome, 2);
      end
    join
    client_write(5, OWNER_INST0, INST_BASE[0] + 40'h40, 1, outcome);
    expect_value("history write inside the window", outcome, 0);
    client_read(RD_FETCH, OWNER_INST1, INST_BASE[1] + 40'h400, 4, outcome);
    expect_value("read inside the window", outcome, 0);
    client_read(RD_HIST, OWNER_INST0, INST_BASE[0] + INST_SIZE, 1, outcome);
    expect_value("read outside the window refused", outcome, 1);
    client_read(RD_DUMP, OWNER_RING, RING_BASE + 40'hFC0, 2, outcome);
    expect_value("read across 4 KB refused", outcome, 1);
    client_read(RD_DUMP, OWNER_INST3, INST_BASE[3] + 40'h800, 1, outcome);
    expect_value("read with SLVERR response", outcome, 2);
    window_en[OWNER_INST2] = 1'b0;
    client_write(3, OWNER_INST2, INST_BASE[2], 1, outcome);
    expect_value("write to a disabled window refused", outcome, 1);
    window_en[OWNER_INST2] = 1'b1;

    // Six clients asking at once share the writes in turn
    begin
      int grants[NUM_WR_CLIENTS];
      int total;
      order_checking = 1'b1;
      fork
        hammer(1, 1500, grants[1]);
        hammer(2, 1500, grants[2]);
        hammer(3, 1500, grants[3]);
        hammer(4, 1500, grants[4]);
        hammer(5, 1500, grants[5]);
        hammer(6, 1500, grants[6]);
      join
      total = 0;
      for (int client = 1; client < NUM_WR_CLIENTS; client++) total += grants[client];
      for (int client = 1; client < NUM_WR_CLIENTS; client++) begin
        $display("tb: client %0d got %0d of %0d grants", client, grants[client], total);
        if (grants[client] * 10 < total) fail($sformatf("client %0d starved", client));
      end
      order_checking = 1'b0;
      $display("tb: %0d write grants checked against the arbiter model", order_checked);
      expect_value("write grants out of turn", order_mismatches, 0);
    end

    // Reads of three clients at once come back to their own client
    fork
      begin
        for (int index = 0; index < 4; index++) begin
          client_read(RD_FETCH, OWNER_INST1, INST_BASE[1] + 40'h400, 4, outcome);
          expect_value("concurrent fetch read", outcome, 0);
        end
      end
      begin
        for (int index = 0; index < 4; index++) begin
          client_read(RD_HIST, OWNER_INST0, INST_BASE[0] + 40'h40, 1, outcome);
          expect_value("concurrent history read", outcome, 0);
        end
      end
      begin
        for (int index = 0; index < 4; index++) begin
          client_read(RD_DUMP, OWNER_INST1, INST_BASE[1] + 40'h440, 3, outcome);
          expect_value("concurrent dump read", outcome, 0);
        end
      end
    join

    // Many fetch reads at once stay under the fetch cap
    fetch_peak = 0;
    rd_req[RD_FETCH] <= '{addr: INST_BASE[1] + 40'h400, len: AXI_LEN_W'(1), owner: OWNER_INST1};
    rd_req_valid[RD_FETCH] <= 1'b1;
    u_memory.set_latency(200, 100, 0);
    idle(400);
    rd_req_valid[RD_FETCH] <= 1'b0;
    idle(600);
    expect_value("fetch reads in flight at most", fetch_peak, FETCH_MAX_READS);
    expect_value("fetch reads left over", fetch_outstanding, 0);

    // Phase 3, reset in mid-traffic and a request in the first clock after it
    $display("tb: phase 3, reset in mid-traffic");
    u_memory.set_latency(100, 100, 20);
    u_memory.set_backpressure(80, 90);
    ring_enable <= 1'b1;
    idle(1200);
    fork
      send_frame(1000, 7, 2048);
      begin
        repeat (300) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
        client_write(2, OWNER_INST1, INST_BASE[1] + 40'h800, 2, outcome, 1'b1);
        expect_value("write presented in the first clock after reset", outcome, 0);
      end
    join
    aw_before = aw_count[0];
    idle(1200);
    send_frame(1001, 8, 1024);
    send_frame(1002, 8, 1024);
    idle(600);
    if (aw_count[0] - aw_before != 8)
      fail($sformatf("ring after reset wrote %0d bursts, expected 8", aw_count[0] - aw_before));
    else $display("tb: ring writes again after reset");
    if (ring_fault) fail("ring fault after reset");

    // The ring keeps pace while every other write client asks all the time
    begin
      int grants[NUM_WR_CLIENTS];
      int drops_before;
      drops_before = drops;
      aw_before = aw_count[0];
      order_checked = 0;
      order_after_ring = 0;
      order_checking = 1'b1;
      fork
        hammer(1, 3000, grants[1]);
        hammer(2, 3000, grants[2]);
        hammer(3, 3000, grants[3]);
        hammer(4, 3000, grants[4]);
        hammer(5, 3000, grants[5]);
        hammer(6, 3000, grants[6]);
        begin
          for (int index = 0; index < 10; index++) send_frame(1010 + index, 8, 1024);
          idle(400);
        end
      join
      expect_value("ring drops with every client busy", drops - drops_before, 0);
      expect_value("ring bursts with every client busy", aw_count[0] - aw_before, 40);

      // Ring grants must leave the turn of the other clients where it was
      order_checking = 1'b0;
      $display("tb: %0d write grants checked beside the ring, %0d of them right after a ring grant",
               order_checked, order_after_ring);
      expect_value("write grants out of turn beside the ring", order_mismatches, 0);
      if (order_after_ring < 20)
        fail($sformatf("only %0d contested grants right after a ring grant", order_after_ring));
    end

    // An error response on a ring write faults the ring and stops it
    u_memory.add_error_range(RING_BASE, RING_BASE + AXI_ADDR_W'(RING_BYTES - 1), 2'b10);
    fork
      begin : watch_ring
        bit seen;
        seen = 0;
        repeat (1200) begin
          @(posedge clk);
          if (owner_fault[OWNER_RING]) seen = 1;
        end
        expect_value("ring owner fault on SLVERR", int'(seen), 1);
      end
      begin
        send_frame(1003, 8, 1024);
        send_frame(1004, 8, 1024);
        idle(600);
      end
    join
    expect_value("ring fault after SLVERR", int'(ring_fault), 1);
    expect_value("ring stopped after the fault", int'(ring_running), 0);
    ring_enable <= 1'b0;
    idle(4);
    expect_value("ring fault cleared by disable", int'(ring_fault), 0);
    u_memory.clear_error_ranges();
    if (u_memory.error_count != 0)
      fail($sformatf("memory model saw %0d protocol errors", u_memory.error_count));

    $display("tb: phase 4, pins and the segment finder");
    pin_checks();

    // Phase 5, a stop whose close meets the next slot's reservation
    $display("tb: phase 5, stops right after a segment move");
    for (int delay = 0; delay <= 12; delay++) begin
      ring_enable <= 1'b1;
      idle(1200);
      first_ring_addr  = '0;
      first_ring_watch = 1'b1;
      for (int index = 0; index < 22; index++) begin
        send_frame(3000 + 32 * delay + index, 10, 768);
      end
      req_valid <= 1'b0;
      if (first_ring_watch) begin
        fail($sformatf("no ring write after enable %0d", delay));
      end else if (first_ring_addr != RING_BASE) begin
        fail($sformatf(
             "ring enable %0d wrote first at %h, expected the ring base", delay, first_ring_addr));
      end
      first_ring_watch = 1'b0;
      idle(delay);
      ring_enable <= 1'b0;
      idle(800);
      if (ring_running) fail($sformatf("ring still running after stop %0d", delay));
      if (ring_fault) fail($sformatf("ring fault after stop %0d", delay));
    end
    $display("tb: ring enabled again and wrote from its base after 13 stops");
    enable_while_stopping(128, 8, 300);
    enable_while_stopping(128, 8, 1500);
    enable_while_stopping(250, 20, 300);
    enable_while_stopping(250, 20, 1500);
    enable_after_fault();

    tree_phase();

    $display("tb: done at cycle %0d", cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED %0d errors", errors);
    $finish;
  end

endmodule
