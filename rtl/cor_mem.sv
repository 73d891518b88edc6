// Memory manager, AXI4 master

module cor_mem
  import cor_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Write clients
    input logic [NUM_WR_CLIENTS-1:0] i_wr_req_valid,
    output logic [NUM_WR_CLIENTS-1:0] o_wr_req_ready,
    input cor_mem_req_t i_wr_req[NUM_WR_CLIENTS],
    input logic [NUM_WR_CLIENTS-1:0] i_wr_data_valid,
    output logic [NUM_WR_CLIENTS-1:0] o_wr_data_ready,
    input logic [AXI_DATA_W-1:0] i_wr_data[NUM_WR_CLIENTS],
    output logic [NUM_WR_CLIENTS-1:0] o_wr_resp_valid,
    output logic [NUM_WR_CLIENTS-1:0] o_wr_resp_err,
    output logic [NUM_WR_CLIENTS-1:0] o_wr_req_fault,
    output logic [NUM_WR_CLIENTS-1:0] o_wr_req_pass,

    // Read clients
    input logic [NUM_RD_CLIENTS-1:0] i_rd_req_valid,
    output logic [NUM_RD_CLIENTS-1:0] o_rd_req_ready,
    input cor_mem_req_t i_rd_req[NUM_RD_CLIENTS],
    output logic [NUM_RD_CLIENTS-1:0] o_rd_data_valid,
    output logic [AXI_DATA_W-1:0] o_rd_data,
    output logic [NUM_RD_CLIENTS-1:0] o_rd_last,
    output logic [NUM_RD_CLIENTS-1:0] o_rd_err,
    output logic [NUM_RD_CLIENTS-1:0] o_rd_req_fault,
    output logic [NUM_RD_CLIENTS-1:0] o_rd_req_pass,

    // Windows
    input cor_window_t i_window[NUM_OWNERS],
    input logic [NUM_OWNERS-1:0] i_window_en,
    output logic [NUM_OWNERS-1:0] o_owner_fault,
    output cor_fault_e o_owner_fault_cause[NUM_OWNERS],

    // Write address
    output logic o_m_axi_awvalid,
    input logic i_m_axi_awready,
    output logic [AXI_ID_W-1:0] o_m_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_m_axi_awaddr,
    output logic [AXI_LEN_W-1:0] o_m_axi_awlen,
    output logic [2:0] o_m_axi_awsize,
    output logic [1:0] o_m_axi_awburst,

    // Write data
    output logic o_m_axi_wvalid,
    input logic i_m_axi_wready,
    output logic [AXI_DATA_W-1:0] o_m_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_m_axi_wstrb,
    output logic o_m_axi_wlast,

    // Write response
    input logic i_m_axi_bvalid,
    output logic o_m_axi_bready,
    input logic [AXI_ID_W-1:0] i_m_axi_bid,
    // Only bit 1 matters, SLVERR and DECERR fault alike
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [1:0] i_m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Read address
    output logic o_m_axi_arvalid,
    input logic i_m_axi_arready,
    output logic [AXI_ID_W-1:0] o_m_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_m_axi_araddr,
    output logic [AXI_LEN_W-1:0] o_m_axi_arlen,
    output logic [2:0] o_m_axi_arsize,
    output logic [1:0] o_m_axi_arburst,

    // Read data
    input logic i_m_axi_rvalid,
    output logic o_m_axi_rready,
    input logic [AXI_ID_W-1:0] i_m_axi_rid,
    input logic [AXI_DATA_W-1:0] i_m_axi_rdata,
    // Only bit 1 matters, SLVERR and DECERR fault alike
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [1:0] i_m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_m_axi_rlast
);

  localparam int WR_CLIENT_W = $clog2(NUM_WR_CLIENTS);
  localparam int RD_CLIENT_W = $clog2(NUM_RD_CLIENTS);
  localparam int RD_ID_BASE = 8;
  localparam int HIST_MAX_READS = 3;
  localparam int DUMP_MAX_READS = 2;
  localparam int TREE_MAX_READS = 14;
  localparam int FB_MAX_WRITES = 4;
  localparam int HIST_MAX_WRITES = 3;
  localparam int TREE_MAX_WRITES = 6;
  localparam int RING_RESERVED_WRITES = 2;
  // The dump reader goes behind the engine's reads. It is served while the
  // engine holds fewer than 4 reads, one more than the record prefetch's cap,
  // and after 1,024 clocks of waiting in any case, which keeps its 64-beat
  // reads to at most 1/16 of the read data channel when the engine is busy.
  localparam int DUMP_GATE_READS = HIST_MAX_READS + 1;
  localparam int DUMP_WAIT_CLOCKS = 1024;
  localparam int BACKLOG_BEATS = 16;
  localparam int BACKLOG_W = 13;
  localparam int PORT_CLIENTS = 8;
  localparam int CAP_W = 8;

  // Outstanding caps per client, client 0 in the lowest entry
  localparam logic [PORT_CLIENTS-1:0][CAP_W-1:0] WR_CAPS = {
    8'd0,
    8'(TREE_MAX_WRITES),
    8'(HIST_MAX_WRITES),
    8'(FB_MAX_WRITES),
    8'(FB_MAX_WRITES),
    8'(FB_MAX_WRITES),
    8'(FB_MAX_WRITES),
    8'(MAX_WRITES)
  };
  localparam logic [PORT_CLIENTS-1:0][CAP_W-1:0] RD_CAPS = {
    8'd0,
    8'd0,
    8'd0,
    8'd0,
    8'(TREE_MAX_READS),
    8'(DUMP_MAX_READS),
    8'(HIST_MAX_READS),
    8'(FETCH_MAX_READS)
  };
  localparam int WR_CLIENT_SLOTS = 2 ** WR_CLIENT_W;
  localparam int WQ_DEPTH = 16;
  localparam int WQ_PTR_W = $clog2(WQ_DEPTH);
  localparam int WQ_COUNT_W = WQ_PTR_W + 1;
  localparam int SKID_DEPTH = 2;
  localparam int SKID_W = 2;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'($clog2(BEAT_BYTES));
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  typedef struct packed {
    logic [WR_CLIENT_W-1:0] client;
    logic [AXI_LEN_W-1:0] len;
    logic discard;
  } wq_entry_t;

  logic alive_r;

  // Write port
  logic wr_accept;
  logic wr_accept_discard;
  logic [WR_CLIENT_W-1:0] wr_accept_client;
  logic [AXI_LEN_W-1:0] wr_accept_len;
  logic wr_done;
  logic [WR_CLIENT_W-1:0] wr_done_client;
  cor_owner_e wr_done_owner;
  logic [NUM_OWNERS-1:0] wr_window_fault;

  // Client data padded to a power of two, so that no read passes the end
  logic [WR_CLIENT_SLOTS-1:0] data_valid_pad;
  logic [AXI_DATA_W-1:0] data_pad[WR_CLIENT_SLOTS];

  // Write data order queue
  wq_entry_t wq_r[WQ_DEPTH];
  logic [WQ_PTR_W-1:0] wq_wr_ptr_r;
  logic [WQ_PTR_W-1:0] wq_rd_ptr_r;
  logic [WQ_COUNT_W-1:0] wq_count_r;
  wq_entry_t wq_head;
  logic wq_head_valid;
  logic wq_room;
  logic [AXI_LEN_W-1:0] w_beat_r;
  logic [WQ_COUNT_W-1:0] aw_credit_r;
  logic aw_handshake;
  logic w_pull;
  logic w_pull_last;
  logic [BACKLOG_W-1:0] w_backlog_r;
  logic [BACKLOG_W-1:0] wr_grant_beats;
  logic others_hold;

  // Write data skid buffer
  logic [SKID_W-1:0] w_skid_count_r;
  logic [SKID_W-1:0] w_skid_count_nxt;
  logic w_valid_r;
  logic [AXI_DATA_W-1:0] w_skid_data_r[SKID_DEPTH];
  logic w_skid_last_r[SKID_DEPTH];
  logic w_skid_room;
  logic w_skid_push;
  logic w_skid_pop;
  logic w_skid_index;

  // Read port
  logic rd_done;
  logic [RD_CLIENT_W-1:0] rd_done_client;
  cor_owner_e rd_done_owner;
  logic [NUM_OWNERS-1:0] rd_window_fault;
  logic [RD_CLIENT_W-1:0] r_client;
  logic [NUM_WR_CLIENTS-1:0] wr_resp_valid_r;
  logic [NUM_RD_CLIENTS-1:0] rd_data_valid_r;
  logic r_take;
  logic b_take;
  logic [NUM_OWNERS-1:0] resp_fault;

  // Hold every ready low in the first clock after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alive_r <= 1'b0;
    end else begin
      alive_r <= 1'b1;
    end
  end

  // Write requests
  cor_mem_port #(
      .NUM_CLIENTS(NUM_WR_CLIENTS),
      .MAX_OUT(MAX_WRITES),
      .CAPS(WR_CAPS),
      .PRIORITY_FIRST(1'b1),
      .OTHERS_MAX(MAX_WRITES - RING_RESERVED_WRITES),
      .ID_BASE(0)
  ) u_write (
      .clk(clk),
      .rst_n(rst_n),
      .i_req_valid(i_wr_req_valid),
      .o_req_ready(o_wr_req_ready),
      .i_req(i_wr_req),
      .o_req_fault(o_wr_req_fault),
      .o_req_pass(o_wr_req_pass),
      .i_others_hold(others_hold),
      .i_window(i_window),
      .i_window_en(i_window_en),
      .o_owner_fault(wr_window_fault),
      .i_accept_room(wq_room),
      .o_accept(wr_accept),
      .o_accept_discard(wr_accept_discard),
      .o_accept_client(wr_accept_client),
      .o_accept_len(wr_accept_len),
      .i_done(wr_done),
      .i_done_client(wr_done_client),
      .o_done_owner(wr_done_owner),
      .o_ax_valid(o_m_axi_awvalid),
      .i_ax_ready(i_m_axi_awready),
      .o_ax_id(o_m_axi_awid),
      .o_ax_addr(o_m_axi_awaddr),
      .o_ax_len(o_m_axi_awlen)
  );

  assign o_m_axi_awsize  = AXI_SIZE_BEAT;
  assign o_m_axi_awburst = AXI_BURST_INCR;

  // Pad the client data
  for (genvar c = 0; c < WR_CLIENT_SLOTS; c++) begin : g_data_pad
    if (c < NUM_WR_CLIENTS) begin : g_client
      assign data_valid_pad[c] = i_wr_data_valid[c];
      assign data_pad[c] = i_wr_data[c];
    end else begin : g_spare
      assign data_valid_pad[c] = 1'b0;
      assign data_pad[c] = '0;
    end
  end

  // Queue bursts in address order for the data channel
  assign wq_room = wq_count_r < WQ_COUNT_W'(WQ_DEPTH);
  assign wq_head = wq_r[wq_rd_ptr_r];
  assign wq_head_valid = wq_count_r != '0;
  assign aw_handshake = o_m_axi_awvalid && i_m_axi_awready;

  always_ff @(posedge clk) begin
    if (wr_accept) begin
      wq_r[wq_wr_ptr_r] <= '{
          client: wr_accept_client,
          len: wr_accept_len,
          discard: wr_accept_discard
      };
    end
  end

  // Pull a client beat once its address is out, or drain a refused burst
  assign w_pull = rst_n && wq_head_valid && data_valid_pad[wq_head.client] &&
      (wq_head.discard || ((aw_credit_r != '0) && w_skid_room));
  assign w_pull_last = w_pull && (w_beat_r == wq_head.len);

  always_comb begin
    o_wr_data_ready = '0;
    o_wr_data_ready[wq_head.client] = w_pull;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wq_wr_ptr_r <= '0;
      wq_rd_ptr_r <= '0;
      wq_count_r <= '0;
      w_beat_r <= '0;
      aw_credit_r <= '0;
    end else begin
      if (wr_accept) begin
        wq_wr_ptr_r <= wq_wr_ptr_r + 1'b1;
      end
      if (w_pull_last) begin
        wq_rd_ptr_r <= wq_rd_ptr_r + 1'b1;
      end
      wq_count_r <= wq_count_r + WQ_COUNT_W'(wr_accept) - WQ_COUNT_W'(w_pull_last);
      if (w_pull) begin
        w_beat_r <= w_pull_last ? '0 : w_beat_r + 1'b1;
      end
      aw_credit_r <= aw_credit_r + WQ_COUNT_W'(aw_handshake) -
          WQ_COUNT_W'(w_pull_last && !wq_head.discard);
    end
  end

  // Hold the other writers while granted beats wait for the data channel.
  // Their bursts then wait before the grant, where they hold no outstanding
  // place, and a ring burst's data waits behind little, so the ring's places
  // turn over at about the memory latency.
  always_comb begin
    wr_grant_beats = '0;
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      if (i_wr_req_valid[c] && o_wr_req_ready[c]) begin
        wr_grant_beats = BACKLOG_W'(i_wr_req[c].len) + BACKLOG_W'(1);
      end
    end
  end

  assign others_hold = w_backlog_r >= BACKLOG_W'(BACKLOG_BEATS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_backlog_r <= '0;
    end else begin
      w_backlog_r <= w_backlog_r + wr_grant_beats - BACKLOG_W'(w_pull);
    end
  end

  // Register the data channel
  assign w_skid_room = w_skid_count_r < SKID_W'(SKID_DEPTH);
  assign w_skid_push = w_pull && !wq_head.discard;
  assign w_skid_pop = o_m_axi_wvalid && i_m_axi_wready;
  assign w_skid_index = w_skid_count_r[0] ^ w_skid_pop;
  assign w_skid_count_nxt = w_skid_count_r + SKID_W'(w_skid_push) - SKID_W'(w_skid_pop);

  // Drive the write valid from its own reset flop, so that no path runs from
  // the reset port to an output port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_skid_count_r <= '0;
      w_valid_r <= 1'b0;
    end else begin
      w_skid_count_r <= w_skid_count_nxt;
      w_valid_r <= w_skid_count_nxt != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (w_skid_pop) begin
      w_skid_data_r[0] <= w_skid_data_r[1];
      w_skid_last_r[0] <= w_skid_last_r[1];
    end
    if (w_skid_push) begin
      w_skid_data_r[w_skid_index] <= data_pad[wq_head.client];
      w_skid_last_r[w_skid_index] <= w_pull_last;
    end
  end

  assign o_m_axi_wvalid = w_valid_r;
  assign o_m_axi_wdata = w_skid_data_r[0];
  assign o_m_axi_wlast = w_skid_last_r[0];
  assign o_m_axi_wstrb = '1;

  // Route write responses by ID
  assign o_m_axi_bready = alive_r;
  assign b_take = i_m_axi_bvalid && o_m_axi_bready;
  assign wr_done = b_take;
  assign wr_done_client = WR_CLIENT_W'(i_m_axi_bid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_resp_valid_r <= '0;
      o_wr_resp_err   <= '0;
    end else begin
      wr_resp_valid_r <= '0;
      o_wr_resp_err   <= '0;
      if (b_take) begin
        wr_resp_valid_r[wr_done_client] <= 1'b1;
        o_wr_resp_err[wr_done_client]   <= i_m_axi_bresp[1];
      end
    end
  end

  // Read requests
  cor_mem_port #(
      .NUM_CLIENTS(NUM_RD_CLIENTS),
      .MAX_OUT(MAX_READS),
      .CAPS(RD_CAPS),
      .PRIORITY_FIRST(1'b0),
      .OTHERS_MAX(MAX_READS),
      .ID_BASE(RD_ID_BASE),
      .LOW_CLIENTS(PORT_CLIENTS'(1) << RD_DUMP),
      .LOW_GATE(DUMP_GATE_READS),
      .LOW_WAIT(DUMP_WAIT_CLOCKS)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .i_req_valid(i_rd_req_valid),
      .o_req_ready(o_rd_req_ready),
      .i_req(i_rd_req),
      .o_req_fault(o_rd_req_fault),
      .o_req_pass(o_rd_req_pass),
      .i_others_hold(1'b0),
      .i_window(i_window),
      .i_window_en(i_window_en),
      .o_owner_fault(rd_window_fault),
      .i_accept_room(1'b1),
      // Reads have no data queue, so the accept outputs stay open
      /* verilator lint_off PINCONNECTEMPTY */
      .o_accept(),
      .o_accept_discard(),
      .o_accept_client(),
      .o_accept_len(),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_done(rd_done),
      .i_done_client(rd_done_client),
      .o_done_owner(rd_done_owner),
      .o_ax_valid(o_m_axi_arvalid),
      .i_ax_ready(i_m_axi_arready),
      .o_ax_id(o_m_axi_arid),
      .o_ax_addr(o_m_axi_araddr),
      .o_ax_len(o_m_axi_arlen)
  );

  assign o_m_axi_arsize = AXI_SIZE_BEAT;
  assign o_m_axi_arburst = AXI_BURST_INCR;

  // Route read data by ID, the manager never refuses a beat
  assign o_m_axi_rready = alive_r;
  assign r_take = i_m_axi_rvalid && o_m_axi_rready;
  assign r_client = RD_CLIENT_W'(i_m_axi_rid - AXI_ID_W'(RD_ID_BASE));
  assign rd_done = r_take && i_m_axi_rlast;
  assign rd_done_client = r_client;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_data_valid_r <= '0;
      o_rd_last <= '0;
      o_rd_err <= '0;
    end else begin
      rd_data_valid_r <= '0;
      o_rd_last <= '0;
      o_rd_err <= '0;
      if (r_take) begin
        rd_data_valid_r[r_client] <= 1'b1;
        o_rd_last[r_client] <= i_m_axi_rlast;
        o_rd_err[r_client] <= i_m_axi_rresp[1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      o_rd_data <= i_m_axi_rdata;
    end
  end

  // Keep response valids low while in reset
  assign o_wr_resp_valid = rst_n ? wr_resp_valid_r : '0;
  assign o_rd_data_valid = rst_n ? rd_data_valid_r : '0;

  // Fault the owner of a refused request or an error response
  always_comb begin
    for (int o = 0; o < NUM_OWNERS; o++) begin
      resp_fault[o] = (b_take && i_m_axi_bresp[1] && (int'(wr_done_owner) == o)) ||
          (r_take && i_m_axi_rresp[1] && (int'(rd_done_owner) == o));
    end
  end

  // Report a window fault ahead of an error response in the same clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_owner_fault <= '0;
      for (int o = 0; o < NUM_OWNERS; o++) begin
        o_owner_fault_cause[o] <= FAULT_NONE;
      end
    end else begin
      o_owner_fault <= wr_window_fault | rd_window_fault | resp_fault;
      for (int o = 0; o < NUM_OWNERS; o++) begin
        if (wr_window_fault[o] || rd_window_fault[o]) begin
          o_owner_fault_cause[o] <= FAULT_WINDOW;
        end else if (resp_fault[o]) begin
          o_owner_fault_cause[o] <= FAULT_AXI_RESP;
        end else begin
          o_owner_fault_cause[o] <= FAULT_NONE;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Data channel handshake
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && o_m_axi_wvalid && !i_m_axi_wready |=> o_m_axi_wvalid);
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && o_m_axi_wvalid && !i_m_axi_wready |=> $stable(
      o_m_axi_wdata
  ) && $stable(
      o_m_axi_wlast
  ));

  a_w_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) o_m_axi_wvalid == (w_skid_count_r != '0));

  // Data order queue
  a_wq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wq_count_r <= WQ_COUNT_W'(WQ_DEPTH));
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_skid_push |-> aw_credit_r != '0);
  a_client_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      wq_head_valid && (w_beat_r != '0) |-> data_valid_pad[wq_head.client]);

  // A cause exactly with each owner fault
  for (genvar o = 0; o < NUM_OWNERS; o++) begin : g_cause
    a_fault_cause :
    assert property (@(posedge clk) disable iff (!rst_n)
        o_owner_fault[o] == (o_owner_fault_cause[o] inside {FAULT_WINDOW, FAULT_AXI_RESP}));
  end

  // One decision for every taken request, in the pipeline's three clocks
  localparam int PEND_W = 3;
  localparam int OUT_COUNT_W = 5;

  logic [PEND_W-1:0] wr_undecided_r[NUM_WR_CLIENTS];
  logic [PEND_W-1:0] rd_undecided_r[NUM_RD_CLIENTS];
  logic [OUT_COUNT_W-1:0] aw_out_r[NUM_WR_CLIENTS];
  logic [OUT_COUNT_W-1:0] ar_out_r[NUM_RD_CLIENTS];
  logic [OUT_COUNT_W-1:0] aw_others;
  logic ar_take;

  assign ar_take = o_m_axi_arvalid && i_m_axi_arready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        wr_undecided_r[c] <= '0;
        aw_out_r[c] <= '0;
      end
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        rd_undecided_r[c] <= '0;
        ar_out_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        wr_undecided_r[c] <= wr_undecided_r[c] + PEND_W'(i_wr_req_valid[c] && o_wr_req_ready[c]) -
            PEND_W'(o_wr_req_pass[c] || o_wr_req_fault[c]);
        aw_out_r[c] <= aw_out_r[c] + OUT_COUNT_W'(aw_handshake && (int'(o_m_axi_awid) == c)) -
            OUT_COUNT_W'(b_take && (int'(i_m_axi_bid) == c));
      end
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        rd_undecided_r[c] <= rd_undecided_r[c] + PEND_W'(i_rd_req_valid[c] && o_rd_req_ready[c]) -
            PEND_W'(o_rd_req_pass[c] || o_rd_req_fault[c]);
        ar_out_r[c] <= ar_out_r[c] +
            OUT_COUNT_W'(ar_take && (int'(o_m_axi_arid) == RD_ID_BASE + c)) -
            OUT_COUNT_W'(rd_done && (int'(r_client) == c));
      end
    end
  end

  always_comb begin
    aw_others = '0;
    for (int c = 1; c < NUM_WR_CLIENTS; c++) begin
      aw_others += aw_out_r[c];
    end
  end

  for (genvar c = 0; c < NUM_WR_CLIENTS; c++) begin : g_wr_client
    a_wr_decision_one :
    assert property (@(posedge clk) disable iff (!rst_n) !(o_wr_req_pass[c] && o_wr_req_fault[c]));
    a_wr_decision_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        (o_wr_req_pass[c] || o_wr_req_fault[c]) |-> wr_undecided_r[c] != '0);
    a_wr_decision_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wr_undecided_r[c] <= PEND_W'(3));

    // Issued writes of each ID stay within the client's cap
    a_wr_cap :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(aw_out_r[c]) <= 32'(WR_CAPS[c]));
  end

  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_rd_client
    a_rd_decision_one :
    assert property (@(posedge clk) disable iff (!rst_n) !(o_rd_req_pass[c] && o_rd_req_fault[c]));
    a_rd_decision_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        (o_rd_req_pass[c] || o_rd_req_fault[c]) |-> rd_undecided_r[c] != '0);
    a_rd_decision_bound :
    assert property (@(posedge clk) disable iff (!rst_n) rd_undecided_r[c] <= PEND_W'(3));

    // Issued reads of each ID stay within the client's cap
    a_rd_cap :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(ar_out_r[c]) <= 32'(RD_CAPS[c]));
  end

  // Granted beats are bounded by the writes outstanding
  a_backlog_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(w_backlog_r) <= (WQ_DEPTH + 2) * (2 ** AXI_LEN_W));

  // The writes other than the ring's leave the ring its reserved share
  a_wr_others :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(aw_others) <= 32'(MAX_WRITES - RING_RESERVED_WRITES));

  // Read data goes to one client, which has a read of that ID issued
  a_rd_route_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(o_rd_data_valid));
  a_rd_route_issued :
  assert property (@(posedge clk) disable iff (!rst_n) r_take |-> ar_out_r[r_client] != '0);
  a_wr_resp_issued :
  assert property (@(posedge clk) disable iff (!rst_n) b_take |-> aw_out_r[wr_done_client] != '0);

  // Responses only for known IDs
  a_bid_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_m_axi_bvalid |-> int'(i_m_axi_bid) < NUM_WR_CLIENTS);
  a_rid_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_m_axi_rvalid |-> (int'(i_m_axi_rid) >= RD_ID_BASE) && (int'(i_m_axi_rid) < RD_ID_BASE + NUM_RD_CLIENTS));
`endif

endmodule
