// Memory manager fault cause testbench

module tb_mem_fault;
  import cor_pkg::*;

  localparam int WINDOW_SHIFT = 20;
  localparam logic [AXI_ADDR_W-1:0] RING_BASE = AXI_ADDR_W'(32'h0100_0000);
  localparam int MIN_OFFSET = -12;
  localparam int MAX_OFFSET = 4;
  localparam int TRIAL_CLOCKS = 80;
  localparam int REFUSE_AT = 20;
  localparam int NUM_CASES = 4;

  // Tree client IDs of the interface's memory port table
  localparam int ID_TREE_WR = 6;
  localparam int ID_TREE_RD = 11;
  localparam int ROW_BEATS = 8;

  typedef enum int {
    CASE_READ_ERR,
    CASE_WRITE_ERR,
    CASE_SAME_OWNER,
    CASE_TREE
  } case_e;

  logic clk = 1'b0;
  logic rst_n;
  longint cycle = 0;

  // Clients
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

  // Memory port
  logic awvalid;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bready;
  logic arvalid;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic rvalid;
  logic [AXI_ID_W-1:0] rid;
  logic rlast;
  logic [1:0] rresp;
  logic rready;

  cor_mem dut (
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
      .i_m_axi_awready(1'b1),
      .o_m_axi_awid(awid),
      .o_m_axi_awaddr(awaddr),
      .o_m_axi_awlen(awlen),
      .o_m_axi_awsize(awsize),
      .o_m_axi_awburst(awburst),
      .o_m_axi_wvalid(wvalid),
      .i_m_axi_wready(1'b1),
      .o_m_axi_wdata(wdata),
      .o_m_axi_wstrb(wstrb),
      .o_m_axi_wlast(wlast),
      .i_m_axi_bvalid(bvalid),
      .o_m_axi_bready(bready),
      .i_m_axi_bid(bid),
      .i_m_axi_bresp(bresp),
      .o_m_axi_arvalid(arvalid),
      .i_m_axi_arready(1'b1),
      .o_m_axi_arid(arid),
      .o_m_axi_araddr(araddr),
      .o_m_axi_arlen(arlen),
      .o_m_axi_arsize(arsize),
      .o_m_axi_arburst(arburst),
      .i_m_axi_rvalid(rvalid),
      .o_m_axi_rready(rready),
      .i_m_axi_rid(rid),
      .i_m_axi_rdata('0),
      .i_m_axi_rresp(rresp),
      .i_m_axi_rlast(rlast)
  );

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Windows of 1 MB per instance and the ring
  always_comb begin
    for (int o = 0; o < NUM_INST; o++) begin
      window[o].base = AXI_ADDR_W'(o + 1) << WINDOW_SHIFT;
      window[o].size = AXI_ADDR_W'(1) << WINDOW_SHIFT;
    end
    window[OWNER_RING_IDX].base = RING_BASE;
    window[OWNER_RING_IDX].size = AXI_ADDR_W'(1) << WINDOW_SHIFT;
    window_en = '1;
  end

  // Responder: answer each burst at the release clock, or after its last
  // data beat, with SLVERR on every beat
  longint release_at;
  int reads_seen;
  int writes_seen;
  int write_beats_seen;
  int read_beat;
  logic [AXI_ID_W-1:0] read_ids[$];
  int read_beats[$];
  logic [AXI_ID_W-1:0] aw_ids[$];
  logic [AXI_ID_W-1:0] write_ids[$];
  logic [AXI_ID_W-1:0] last_arid;
  logic [AXI_LEN_W-1:0] last_arlen;
  logic [AXI_LEN_W-1:0] last_awlen;

  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      reads_seen <= 0;
      writes_seen <= 0;
      write_beats_seen <= 0;
      read_beat = 0;
      read_ids.delete();
      read_beats.delete();
      aw_ids.delete();
      write_ids.delete();
    end else begin
      if (arvalid) begin
        read_ids.push_back(arid);
        read_beats.push_back(int'(arlen) + 1);
        reads_seen <= reads_seen + 1;
        last_arid <= arid;
        last_arlen <= arlen;
      end
      if (awvalid) begin
        aw_ids.push_back(awid);
        writes_seen <= writes_seen + 1;
        last_awlen <= awlen;
      end
      if (wvalid) begin
        write_beats_seen <= write_beats_seen + 1;
        if (wlast && aw_ids.size() > 0) write_ids.push_back(aw_ids.pop_front());
      end
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      if (cycle >= release_at && read_ids.size() > 0) begin
        rvalid <= 1'b1;
        rid <= read_ids[0];
        rresp <= RESP_SLVERR;
        rlast <= read_beat == read_beats[0] - 1;
        if (read_beat == read_beats[0] - 1) begin
          void'(read_ids.pop_front());
          void'(read_beats.pop_front());
          read_beat = 0;
        end else begin
          read_beat++;
        end
      end
      if (cycle >= release_at && write_ids.size() > 0) begin
        bvalid <= 1'b1;
        bid <= write_ids.pop_front();
        bresp <= RESP_SLVERR;
      end
    end
  end

  // Record owner faults
  int pulses[NUM_OWNERS];
  cor_fault_e causes[NUM_OWNERS][$];
  int together;
  int client_faults;
  int client_passes;
  int client_errors;
  int client_data_beats;
  logic [NUM_WR_CLIENTS-1:0] write_error_clients;
  logic [AXI_ID_W-1:0] last_awid;

  always @(posedge clk) begin
    if (rst_n) begin
      if (awvalid) last_awid <= awid;
      write_error_clients |= wr_resp_err & wr_resp_valid;
      for (int o = 0; o < NUM_OWNERS; o++) begin
        if (owner_fault[o]) begin
          pulses[o]++;
          causes[o].push_back(owner_fault_cause[o]);
        end
      end
      if (owner_fault[0] && owner_fault[1]) together++;
      client_faults += $countones({wr_req_fault, rd_req_fault});
      client_passes += $countones({wr_req_pass, rd_req_pass});
      client_errors += $countones(rd_err & rd_data_valid) + $countones(wr_resp_err & wr_resp_valid);
      client_data_beats += $countones(rd_data_valid);
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        if (wr_req_pass[c] && wr_req_fault[c]) begin
          $error("write client %0d passed and refused in one clock", c);
          errors++;
        end
      end
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        if (rd_req_pass[c] && rd_req_fault[c]) begin
          $error("read client %0d passed and refused in one clock", c);
          errors++;
        end
      end
    end
  end

  // Present one request until the manager takes it
  task automatic read_request(input int client, input logic [AXI_ADDR_W-1:0] addr,
                              input cor_owner_e owner, input int beats = 1);
    rd_req_valid[client] <= 1'b1;
    rd_req[client] <= '{addr: addr, len: AXI_LEN_W'(beats - 1), owner: owner};
    do @(posedge clk); while (!rd_req_ready[client]);
    rd_req_valid[client] <= 1'b0;
  endtask

  task automatic write_request(input int client, input logic [AXI_ADDR_W-1:0] addr,
                               input cor_owner_e owner, input int beats = 1);
    wr_req_valid[client] <= 1'b1;
    wr_data_valid[client] <= 1'b1;
    wr_req[client] <= '{addr: addr, len: AXI_LEN_W'(beats - 1), owner: owner};
    fork
      begin
        do @(posedge clk); while (!wr_req_ready[client]);
        wr_req_valid[client] <= 1'b0;
      end
      begin
        for (int beat = 0; beat < beats; beat++) begin
          do @(posedge clk); while (!wr_data_ready[client]);
        end
        wr_data_valid[client] <= 1'b0;
      end
    join
  endtask

  int errors = 0;

  function automatic void expect_only(input int owner, input cor_fault_e cause, input string what);
    if (pulses[owner] != 1 || causes[owner][0] != cause) begin
      $error("%s: owner %0d faulted %0d times, first cause %0d, expected once with cause %0d", what,
             owner, pulses[owner], pulses[owner] > 0 ? int'(causes[owner][0]) : -1, int'(cause));
      errors++;
    end
  endfunction

  // One trial: a window refusal for owner 0 at a fixed clock and an error
  // response released a given number of clocks later
  task automatic trial(input case_e kind, input int offset, output bit met);
    int error_owner;
    string what;
    error_owner = (kind == CASE_SAME_OWNER) ? 0 : 1;
    client_data_beats = 0;
    $sformat(what, "case %0d offset %0d", int'(kind), offset);
    for (int o = 0; o < NUM_OWNERS; o++) begin
      pulses[o] = 0;
      causes[o].delete();
    end
    together = 0;
    client_faults = 0;
    client_passes = 0;
    client_errors = 0;
    release_at = cycle + longint'(REFUSE_AT + offset);

    // Issue the request that will get the error response, then the refused one
    fork
      begin
        if (kind == CASE_WRITE_ERR) begin
          write_request(1 + error_owner, (AXI_ADDR_W'(error_owner + 1) << WINDOW_SHIFT) + 'h40,
                        cor_owner_e'(error_owner));
        end else if (kind == CASE_TREE) begin
          read_request(RD_TREE, (AXI_ADDR_W'(error_owner + 1) << WINDOW_SHIFT) + 'h200,
                       cor_owner_e'(error_owner));
        end else begin
          read_request(RD_HIST, (AXI_ADDR_W'(error_owner + 1) << WINDOW_SHIFT) + 'h80,
                       cor_owner_e'(error_owner));
        end
      end
      begin
        repeat (REFUSE_AT - 8) @(posedge clk);
        if (kind == CASE_TREE) begin
          write_request(WR_TREE, (AXI_ADDR_W'(3) << WINDOW_SHIFT) + 'h400, OWNER_INST0);
        end else begin
          read_request(RD_FETCH, (AXI_ADDR_W'(3) << WINDOW_SHIFT) + 'h100, OWNER_INST0);
        end
      end
    join
    repeat (TRIAL_CLOCKS) @(posedge clk);

    // Check the causes
    if (client_faults != 1 || client_errors != 1 || client_passes != 1) begin
      $error("%s: %0d refusals, %0d error responses, %0d passed reads at the clients", what,
             client_faults, client_errors, client_passes);
      errors++;
    end
    for (int o = 2; o < NUM_OWNERS; o++) begin
      if (pulses[o] != 0) begin
        $error("%s: owner %0d faulted without a cause of its own", what, o);
        errors++;
      end
    end
    if (kind == CASE_SAME_OWNER) begin
      met = (pulses[0] == 1);
      if (met) begin
        expect_only(0, FAULT_WINDOW, what);
      end else if (pulses[0] != 2 || causes[0][0] == causes[0][1]) begin
        $error("%s: owner 0 faulted %0d times without one window and one error cause", what,
               pulses[0]);
        errors++;
      end
    end else begin
      met = (together != 0);
      expect_only(0, FAULT_WINDOW, what);
      expect_only(1, FAULT_AXI_RESP, what);
    end
    $display("tb_mem_fault: case %0d, offset %0d: owner 0 causes %p, owner 1 causes %p%s",
             int'(kind), offset, causes[0], causes[1], met ? ", in one clock" : "");
  endtask

  // One write of a filterbank writer answered with SLVERR, which faults only
  // its own instance with the error response cause
  task automatic filterbank_error(input int inst);
    string what;
    $sformat(what, "filterbank %0d write error", inst);
    for (int o = 0; o < NUM_OWNERS; o++) begin
      pulses[o] = 0;
      causes[o].delete();
    end
    client_faults = 0;
    client_errors = 0;
    write_error_clients = '0;
    release_at = cycle;
    write_request(1 + inst, (AXI_ADDR_W'(inst + 1) << WINDOW_SHIFT) + 'h40, cor_owner_e'(inst));
    repeat (TRIAL_CLOCKS) @(posedge clk);

    // Check the burst ID, the client that saw the error and the owner faults
    if (last_awid != AXI_ID_W'(1 + inst)) begin
      $error("%s: write issued with ID %0d, expected %0d", what, last_awid, 1 + inst);
      errors++;
    end
    if (client_faults != 0 || client_errors != 1 ||
        write_error_clients != NUM_WR_CLIENTS'(1) << (1 + inst)) begin
      $error("%s: %0d refusals, %0d error responses on clients %b", what, client_faults,
             client_errors, write_error_clients);
      errors++;
    end
    for (int o = 0; o < NUM_OWNERS; o++) begin
      if (o == inst) begin
        expect_only(o, FAULT_AXI_RESP, what);
      end else if (pulses[o] != 0) begin
        $error("%s: owner %0d faulted without a cause of its own", what, o);
        errors++;
      end
    end
    $display("tb_mem_fault: %s: owner %0d causes %p", what, inst, causes[inst]);
  endtask

  // Row bursts of both tree clients for one instance: one inside the window
  // answered with SLVERR, and one past the window end, refused and never issued
  task automatic tree_bursts(input int inst);
    logic [AXI_ADDR_W-1:0] base;
    logic [AXI_ADDR_W-1:0] past_end;
    int reads_before;
    int writes_before;
    int beats_before;
    string what;
    base = AXI_ADDR_W'(inst + 1) << WINDOW_SHIFT;
    past_end = base + (AXI_ADDR_W'(1) << WINDOW_SHIFT) - AXI_ADDR_W'(4 * BEAT_BYTES);
    for (int direction = 0; direction < 2; direction++) begin
      for (int in_window = 0; in_window < 2; in_window++) begin
        $sformat(what, "instance %0d tree %s %s the window", inst, direction == 0 ? "read" : "write",
                 in_window == 1 ? "inside" : "past the end of");
        for (int o = 0; o < NUM_OWNERS; o++) begin
          pulses[o] = 0;
          causes[o].delete();
        end
        client_faults = 0;
        client_passes = 0;
        client_errors = 0;
        client_data_beats = 0;
        write_error_clients = '0;
        reads_before = reads_seen;
        writes_before = writes_seen;
        beats_before = write_beats_seen;
        release_at = cycle;
        if (direction == 0) begin
          read_request(RD_TREE, in_window == 1 ? base + 'h1000 : past_end, cor_owner_e'(inst), ROW_BEATS);
        end else begin
          write_request(WR_TREE, in_window == 1 ? base + 'h2000 : past_end, cor_owner_e'(inst),
                        ROW_BEATS);
        end
        repeat (TRIAL_CLOCKS) @(posedge clk);

        // Check the decision, the burst on the port, the client's answer and the fault
        if (in_window == 1) begin
          if (client_passes != 1 || client_faults != 0) begin
            $error("%s: %0d passes and %0d refusals", what, client_passes, client_faults);
            errors++;
          end
          if (direction == 0 && (reads_seen - reads_before != 1 || last_arid != AXI_ID_W'(ID_TREE_RD) ||
                                 last_arlen != AXI_LEN_W'(ROW_BEATS - 1) ||
                                 client_data_beats != ROW_BEATS || client_errors != ROW_BEATS)) begin
            $error("%s: %0d reads issued, ID %0d, length %0d, %0d beats and %0d errors at the client",
                   what, reads_seen - reads_before, last_arid, last_arlen, client_data_beats,
                   client_errors);
            errors++;
          end
          if (direction == 1 && (writes_seen - writes_before != 1 || last_awid != AXI_ID_W'(ID_TREE_WR) ||
                                 last_awlen != AXI_LEN_W'(ROW_BEATS - 1) ||
                                 write_beats_seen - beats_before != ROW_BEATS ||
                                 write_error_clients != NUM_WR_CLIENTS'(1) << WR_TREE)) begin
            $error("%s: %0d writes issued, ID %0d, length %0d, %0d beats, errors on clients %b",
                   what, writes_seen - writes_before, last_awid, last_awlen,
                   write_beats_seen - beats_before, write_error_clients);
            errors++;
          end
          if (pulses[inst] < 1) begin
            $error("%s: no fault of instance %0d", what, inst);
            errors++;
          end
          foreach (causes[inst][index]) begin
            if (causes[inst][index] != FAULT_AXI_RESP) begin
              $error("%s: fault cause %0d, expected %0d", what, causes[inst][index], FAULT_AXI_RESP);
              errors++;
            end
          end
        end else begin
          if (client_passes != 0 || client_faults != 1 || client_data_beats != 0 ||
              reads_seen != reads_before || writes_seen != writes_before ||
              write_beats_seen != beats_before) begin
            $error("%s: %0d passes, %0d refusals, %0d read beats, %0d reads, %0d writes and %0d beats issued",
                   what, client_passes, client_faults, client_data_beats, reads_seen - reads_before,
                   writes_seen - writes_before, write_beats_seen - beats_before);
            errors++;
          end
          expect_only(inst, FAULT_WINDOW, what);
        end
        for (int o = 0; o < NUM_OWNERS; o++) begin
          if (o != inst && pulses[o] != 0) begin
            $error("%s: owner %0d faulted without a cause of its own", what, o);
            errors++;
          end
        end
        $display("tb_mem_fault: %s: %0d passes, %0d refusals, causes %p", what, client_passes,
                 client_faults, causes[inst]);
      end
    end
  endtask

  initial begin
    int met_count[NUM_CASES];
    bit met;
    rst_n = 1'b0;
    release_at = 0;
    wr_req_valid = '0;
    wr_data_valid = '0;
    rd_req_valid = '0;
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      wr_req[c]  = '0;
      wr_data[c] = '0;
    end
    for (int c = 0; c < NUM_RD_CLIENTS; c++) rd_req[c] = '0;
    for (int o = 0; o < NUM_OWNERS; o++) pulses[o] = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // Sweep the error response across the refusal's clock
    for (int kind = 0; kind < NUM_CASES; kind++) begin
      met_count[kind] = 0;
      $display("tb_mem_fault: case %0d, error response swept over offsets %0d to %0d", kind,
               MIN_OFFSET, MAX_OFFSET);
      for (int offset = MIN_OFFSET; offset <= MAX_OFFSET; offset++) begin
        trial(case_e'(kind), offset, met);
        if (met) met_count[kind]++;
      end
      if (met_count[kind] == 0) begin
        $error("case %0d: the two faults never met in one clock", kind);
        errors++;
      end
    end
    if (reads_seen != 3 * (MAX_OFFSET - MIN_OFFSET + 1) || writes_seen != MAX_OFFSET - MIN_OFFSET + 1 ||
        write_beats_seen != writes_seen) begin
      $error("%0d reads and %0d writes issued, %0d write beats", reads_seen, writes_seen,
             write_beats_seen);
      errors++;
    end
    $display("tb_mem_fault: faults met in one clock in %0d, %0d, %0d and %0d trials", met_count[0],
             met_count[1], met_count[2], met_count[3]);

    // Row bursts of the tree clients, passed and refused
    for (int inst = 0; inst < NUM_INST; inst++) begin
      tree_bursts(inst);
    end

    // Answer one write of each filterbank writer with an error
    for (int inst = 0; inst < NUM_INST; inst++) begin
      filterbank_error(inst);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

endmodule
