// Top-level port checks

`ifndef SYNTHESIS
module cor_top_checks
  import cor_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Channel output stream
    input logic i_chan_tvalid,
    input logic i_chan_tready,
    input logic [CHAN_TDATA_W-1:0] i_chan_tdata,
    input logic i_chan_tlast,
    input logic [CHAN_TUSER_W-1:0] i_chan_tuser,

    // Dump stream
    input logic i_dump_tvalid,
    input logic i_dump_tready,
    input logic [DUMP_TDATA_W-1:0] i_dump_tdata,
    input logic [DUMP_TKEEP_W-1:0] i_dump_tkeep,
    input logic i_dump_tlast,
    input logic [DUMP_TUSER_W-1:0] i_dump_tuser,
    input logic [DUMP_TID_W-1:0] i_dump_tid,

    // Memory, write address, data and response
    input logic i_m_axi_awvalid,
    input logic i_m_axi_awready,
    input logic [AXI_ID_W-1:0] i_m_axi_awid,
    input logic [AXI_ADDR_W-1:0] i_m_axi_awaddr,
    input logic [AXI_LEN_W-1:0] i_m_axi_awlen,
    input logic [2:0] i_m_axi_awsize,
    input logic [1:0] i_m_axi_awburst,
    input logic i_m_axi_wvalid,
    input logic i_m_axi_wready,
    input logic [AXI_DATA_W-1:0] i_m_axi_wdata,
    input logic [AXI_STRB_W-1:0] i_m_axi_wstrb,
    input logic i_m_axi_wlast,
    input logic i_m_axi_bvalid,
    input logic i_m_axi_bready,
    input logic [AXI_ID_W-1:0] i_m_axi_bid,
    input logic [1:0] i_m_axi_bresp,

    // Memory, read address and data
    input logic i_m_axi_arvalid,
    input logic i_m_axi_arready,
    input logic [AXI_ID_W-1:0] i_m_axi_arid,
    input logic [AXI_ADDR_W-1:0] i_m_axi_araddr,
    input logic [AXI_LEN_W-1:0] i_m_axi_arlen,
    input logic [2:0] i_m_axi_arsize,
    input logic [1:0] i_m_axi_arburst,
    input logic i_m_axi_rvalid,
    input logic i_m_axi_rready,
    input logic [AXI_ID_W-1:0] i_m_axi_rid,
    input logic [AXI_DATA_W-1:0] i_m_axi_rdata,
    input logic [1:0] i_m_axi_rresp,
    input logic i_m_axi_rlast,

    // Control, AXI4-Lite slave
    input logic i_s_axil_awvalid,
    input logic i_s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
    input logic i_s_axil_wvalid,
    input logic i_s_axil_wready,
    input logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
    input logic i_s_axil_bvalid,
    input logic i_s_axil_bready,
    input logic [1:0] i_s_axil_bresp,
    input logic i_s_axil_arvalid,
    input logic i_s_axil_arready,
    input logic [AXIL_ADDR_W-1:0] i_s_axil_araddr,
    input logic i_s_axil_rvalid,
    input logic i_s_axil_rready,
    input logic [AXIL_DATA_W-1:0] i_s_axil_rdata,
    input logic [1:0] i_s_axil_rresp
);

  localparam int NUM_IDS = 1 << AXI_ID_W;
  localparam int BURST_DEPTH = 32;
  localparam int BURST_PTR_W = $clog2(BURST_DEPTH);
  localparam int READ_DEPTH = 16;
  localparam int READ_PTR_W = $clog2(READ_DEPTH);
  localparam int COUNT_W = 16;
  localparam int BEAT_W = AXI_LEN_W + 1;
  localparam int PAGE_BEATS = PAGE_BYTES / BEAT_BYTES;
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(BEAT_BYTES));
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam int RING_MAX_WRITES = 8;
  localparam int FB_MAX_WRITES = 4;
  localparam int HIST_MAX_WRITES = 3;
  localparam int TREE_MAX_WRITES = 6;
  localparam int SHARED_MAX_WRITES = 6;
  localparam int HIST_MAX_READS = 3;
  localparam int DUMP_MAX_READS = 2;
  localparam int TREE_MAX_READS = 14;

  typedef logic [COUNT_W-1:0] count_t;

  // Handshakes
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic lite_aw_fire;
  logic lite_w_fire;
  logic lite_b_fire;
  logic lite_ar_fire;
  logic lite_r_fire;

  assign aw_fire = i_m_axi_awvalid && i_m_axi_awready;
  assign w_fire = i_m_axi_wvalid && i_m_axi_wready;
  assign b_fire = i_m_axi_bvalid && i_m_axi_bready;
  assign ar_fire = i_m_axi_arvalid && i_m_axi_arready;
  assign r_fire = i_m_axi_rvalid && i_m_axi_rready;
  assign lite_aw_fire = i_s_axil_awvalid && i_s_axil_awready;
  assign lite_w_fire = i_s_axil_wvalid && i_s_axil_wready;
  assign lite_b_fire = i_s_axil_bvalid && i_s_axil_bready;
  assign lite_ar_fire = i_s_axil_arvalid && i_s_axil_arready;
  assign lite_r_fire = i_s_axil_rvalid && i_s_axil_rready;

  // Record write bursts in address order, and count data beats and bursts
  logic [AXI_LEN_W-1:0] aw_len_q[BURST_DEPTH];
  logic [BEAT_W-1:0] w_len_q[BURST_DEPTH];
  count_t aw_count_r;
  count_t w_count_r;
  count_t b_count_r;
  logic [BEAT_W-1:0] w_beats_r;
  logic [BURST_PTR_W-1:0] w_burst_slot;
  logic [BURST_PTR_W-1:0] aw_burst_slot;
  logic w_len_known;
  logic w_leads;
  logic [AXI_LEN_W-1:0] w_len;
  count_t aw_ahead;
  count_t w_b_ahead;
  count_t aw_b_ahead;

  // Compare the counts by their difference, which stays right when they wrap
  assign aw_ahead = aw_count_r - w_count_r;
  assign w_b_ahead = w_count_r - b_count_r;
  assign aw_b_ahead = aw_count_r - b_count_r;
  assign w_burst_slot = w_count_r[BURST_PTR_W-1:0];
  assign aw_burst_slot = aw_count_r[BURST_PTR_W-1:0];
  assign w_len_known = (aw_ahead != '0) && !aw_ahead[COUNT_W-1];
  assign w_leads = aw_ahead[COUNT_W-1];
  assign w_len = aw_len_q[w_burst_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count_r <= '0;
      w_count_r  <= '0;
      b_count_r  <= '0;
      w_beats_r  <= '0;
    end else begin
      if (aw_fire) begin
        aw_len_q[aw_burst_slot] <= i_m_axi_awlen;
        aw_count_r <= aw_count_r + 1'b1;
      end
      if (w_fire && i_m_axi_wlast) begin
        w_len_q[w_burst_slot] <= w_beats_r + 1'b1;
        w_count_r <= w_count_r + 1'b1;
        w_beats_r <= '0;
      end else if (w_fire) begin
        w_beats_r <= w_beats_r + 1'b1;
      end
      if (b_fire) begin
        b_count_r <= b_count_r + 1'b1;
      end
    end
  end

  // Count outstanding writes and reads of each ID
  count_t write_out_r[NUM_IDS];
  count_t read_out_r[NUM_IDS];
  count_t write_total;
  count_t read_total;
  count_t shared_writes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < NUM_IDS; id++) begin
        write_out_r[id] <= '0;
        read_out_r[id]  <= '0;
      end
    end else begin
      for (int id = 0; id < NUM_IDS; id++) begin
        write_out_r[id] <= write_out_r[id] + count_t'(aw_fire && (i_m_axi_awid == AXI_ID_W'(id))) -
            count_t'(b_fire && (i_m_axi_bid == AXI_ID_W'(id)));
        read_out_r[id] <= read_out_r[id] + count_t'(ar_fire && (i_m_axi_arid == AXI_ID_W'(id))) -
            count_t'(r_fire && i_m_axi_rlast && (i_m_axi_rid == AXI_ID_W'(id)));
      end
    end
  end

  always_comb begin
    write_total = '0;
    read_total  = '0;
    for (int id = 0; id < NUM_IDS; id++) begin
      write_total += write_out_r[id];
      read_total += read_out_r[id];
    end
    shared_writes = write_total - write_out_r[CLIENT_RING];
  end

  // Queue read burst lengths per ID and count the beats of each head burst
  logic [AXI_LEN_W-1:0] ar_len_q[NUM_IDS][READ_DEPTH];
  logic [READ_PTR_W-1:0] ar_wr_ptr_r[NUM_IDS];
  logic [READ_PTR_W-1:0] ar_rd_ptr_r[NUM_IDS];
  logic [BEAT_W-1:0] r_beats_r[NUM_IDS];
  logic [AXI_LEN_W-1:0] r_len;
  logic [BEAT_W-1:0] r_beats;

  assign r_len   = ar_len_q[i_m_axi_rid][ar_rd_ptr_r[i_m_axi_rid]];
  assign r_beats = r_beats_r[i_m_axi_rid];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < NUM_IDS; id++) begin
        ar_wr_ptr_r[id] <= '0;
        ar_rd_ptr_r[id] <= '0;
        r_beats_r[id]   <= '0;
      end
    end else begin
      if (ar_fire) begin
        ar_len_q[i_m_axi_arid][ar_wr_ptr_r[i_m_axi_arid]] <= i_m_axi_arlen;
        ar_wr_ptr_r[i_m_axi_arid] <= ar_wr_ptr_r[i_m_axi_arid] + 1'b1;
      end
      if (r_fire && i_m_axi_rlast) begin
        ar_rd_ptr_r[i_m_axi_rid] <= ar_rd_ptr_r[i_m_axi_rid] + 1'b1;
        r_beats_r[i_m_axi_rid]   <= '0;
      end else if (r_fire) begin
        r_beats_r[i_m_axi_rid] <= r_beats_r[i_m_axi_rid] + 1'b1;
      end
    end
  end

  // Count control accesses
  count_t lite_aw_count_r;
  count_t lite_w_count_r;
  count_t lite_b_count_r;
  count_t lite_ar_count_r;
  count_t lite_r_count_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lite_aw_count_r <= '0;
      lite_w_count_r  <= '0;
      lite_b_count_r  <= '0;
      lite_ar_count_r <= '0;
      lite_r_count_r  <= '0;
    end else begin
      lite_aw_count_r <= lite_aw_count_r + count_t'(lite_aw_fire);
      lite_w_count_r  <= lite_w_count_r + count_t'(lite_w_fire);
      lite_b_count_r  <= lite_b_count_r + count_t'(lite_b_fire);
      lite_ar_count_r <= lite_ar_count_r + count_t'(lite_ar_fire);
      lite_r_count_r  <= lite_r_count_r + count_t'(lite_r_fire);
    end
  end

  // Follow the dump packet for its stream ID
  logic dump_mid_r;
  logic [DUMP_TID_W-1:0] dump_tid_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dump_mid_r <= 1'b0;
      dump_tid_r <= '0;
    end else if (i_dump_tvalid && i_dump_tready) begin
      dump_mid_r <= !i_dump_tlast;
      dump_tid_r <= i_dump_tid;
    end
  end

  // Reset: every valid and ready output is low in reset and in the first clock after it
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !(i_m_axi_awvalid || i_m_axi_wvalid ||
      i_m_axi_bready || i_m_axi_arvalid || i_m_axi_rready || i_chan_tvalid || i_dump_tvalid ||
      i_s_axil_awready || i_s_axil_wready || i_s_axil_bvalid || i_s_axil_arready ||
      i_s_axil_rvalid));

  // Streams: valid holds with a stable beat until ready
  a_chan_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_chan_tvalid && !i_chan_tready |=>
      i_chan_tvalid && $stable(
      i_chan_tdata
  ) && $stable(
      i_chan_tlast
  ) && $stable(
      i_chan_tuser
  ));
  a_dump_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_dump_tvalid && !i_dump_tready |=>
      i_dump_tvalid && $stable(
      i_dump_tdata
  ) && $stable(
      i_dump_tkeep
  ) && $stable(
      i_dump_tlast
  ) && $stable(
      i_dump_tuser
  ) && $stable(
      i_dump_tid
  ));

  // Dump packets: whole bytes and one instance per packet
  a_dump_keep :
  assert property (@(posedge clk) disable iff (!rst_n) i_dump_tvalid |-> &i_dump_tkeep);
  a_dump_tid :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_dump_tvalid && dump_mid_r |-> i_dump_tid == dump_tid_r);

  // Write address: held stable until ready, full beats, INCR, within a 4 KB page
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_m_axi_awvalid && !i_m_axi_awready |=>
      i_m_axi_awvalid && $stable(
      i_m_axi_awid
  ) && $stable(
      i_m_axi_awaddr
  ) && $stable(
      i_m_axi_awlen
  ) && $stable(
      i_m_axi_awsize
  ) && $stable(
      i_m_axi_awburst
  ));
  a_aw_form :
  assert property (@(posedge clk) disable iff (!rst_n) i_m_axi_awvalid |->
      i_m_axi_awsize == BEAT_SIZE && i_m_axi_awburst == BURST_INCR &&
      i_m_axi_awaddr[$clog2(
      BEAT_BYTES
  )-1:0] == '0 && 32'(i_m_axi_awaddr[11:$clog2(
      BEAT_BYTES
  )]) + 32'(i_m_axi_awlen) < PAGE_BEATS);
  a_aw_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_m_axi_awvalid |-> i_m_axi_awid inside {CLIENT_RING, CLIENT_FB0, CLIENT_FB1, CLIENT_FB2,
      CLIENT_FB3, CLIENT_HIST_WR, CLIENT_TREE_WR});

  // Write data: held stable until ready, full strobes
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_m_axi_wvalid && !i_m_axi_wready |=>
      i_m_axi_wvalid && $stable(
      i_m_axi_wdata
  ) && $stable(
      i_m_axi_wstrb
  ) && $stable(
      i_m_axi_wlast
  ));
  a_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) i_m_axi_wvalid |-> &i_m_axi_wstrb);

  // Write bursts: the n-th data burst has the n-th address's length
  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_fire && w_len_known |-> i_m_axi_wlast == (w_beats_r == BEAT_W'(w_len)));
  a_w_early_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_fire && w_leads |-> w_len_q[aw_burst_slot] == BEAT_W'(i_m_axi_awlen) + 1'b1);
  a_w_early_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_fire && (aw_count_r == w_count_r) |-> w_beats_r <= BEAT_W'(i_m_axi_awlen) &&
      (!w_fire || (i_m_axi_wlast == (w_beats_r == BEAT_W'(i_m_axi_awlen)))));
  a_w_track :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_leads ? (w_count_r - aw_count_r < count_t'(BURST_DEPTH)) :
      (aw_count_r - w_count_r < count_t'(BURST_DEPTH)));

  // Write responses: only for an outstanding write of that ID whose data is complete
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_m_axi_bvalid && !i_m_axi_bready |=>
      i_m_axi_bvalid && $stable(
      i_m_axi_bid
  ) && $stable(
      i_m_axi_bresp
  ));
  a_b_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_m_axi_bvalid |-> write_out_r[i_m_axi_bid] != '0);
  a_b_after_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_m_axi_bvalid |-> (w_count_r - b_count_r) != '0 && !w_b_ahead[COUNT_W-1] &&
      (aw_count_r - b_count_r) != '0 && !aw_b_ahead[COUNT_W-1]);

  // Write caps of the memory port and of each client
  a_write_caps :
  assert property (@(posedge clk) disable iff (!rst_n) write_total <= count_t'(MAX_WRITES) &&
      write_out_r[CLIENT_RING] <= count_t'(RING_MAX_WRITES) &&
      write_out_r[CLIENT_FB0] <= count_t'(FB_MAX_WRITES) &&
      write_out_r[CLIENT_FB1] <= count_t'(FB_MAX_WRITES) &&
      write_out_r[CLIENT_FB2] <= count_t'(FB_MAX_WRITES) &&
      write_out_r[CLIENT_FB3] <= count_t'(FB_MAX_WRITES) &&
      write_out_r[CLIENT_HIST_WR] <= count_t'(HIST_MAX_WRITES) &&
      write_out_r[CLIENT_TREE_WR] <= count_t'(TREE_MAX_WRITES) &&
      shared_writes <= count_t'(SHARED_MAX_WRITES));

  // Read address: held stable until ready, full beats, INCR, within a 4 KB page
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_m_axi_arvalid && !i_m_axi_arready |=>
      i_m_axi_arvalid && $stable(
      i_m_axi_arid
  ) && $stable(
      i_m_axi_araddr
  ) && $stable(
      i_m_axi_arlen
  ) && $stable(
      i_m_axi_arsize
  ) && $stable(
      i_m_axi_arburst
  ));
  a_ar_form :
  assert property (@(posedge clk) disable iff (!rst_n) i_m_axi_arvalid |->
      i_m_axi_arsize == BEAT_SIZE && i_m_axi_arburst == BURST_INCR &&
      i_m_axi_araddr[$clog2(
      BEAT_BYTES
  )-1:0] == '0 && 32'(i_m_axi_araddr[11:$clog2(
      BEAT_BYTES
  )]) + 32'(i_m_axi_arlen) < PAGE_BEATS);
  a_ar_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_m_axi_arvalid |-> i_m_axi_arid inside {CLIENT_FETCH, CLIENT_HIST_RD, CLIENT_DUMP,
      CLIENT_TREE_RD});

  // Read data: only for an outstanding read of that ID, last on the burst's final beat
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_m_axi_rvalid && !i_m_axi_rready |=>
      i_m_axi_rvalid && $stable(
      i_m_axi_rid
  ) && $stable(
      i_m_axi_rdata
  ) && $stable(
      i_m_axi_rresp
  ) && $stable(
      i_m_axi_rlast
  ));
  a_r_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_m_axi_rvalid |-> read_out_r[i_m_axi_rid] != '0);
  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire |-> i_m_axi_rlast == (r_beats == BEAT_W'(r_len)));

  // Read caps of the memory port and of each client
  a_read_caps :
  assert property (@(posedge clk) disable iff (!rst_n) read_total <= count_t'(MAX_READS) &&
      read_out_r[CLIENT_FETCH] <= count_t'(FETCH_MAX_READS) &&
      read_out_r[CLIENT_HIST_RD] <= count_t'(HIST_MAX_READS) &&
      read_out_r[CLIENT_DUMP] <= count_t'(DUMP_MAX_READS) &&
      read_out_r[CLIENT_TREE_RD] <= count_t'(TREE_MAX_READS));

  // Control requests: the master holds each request stable until ready
  a_lite_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_s_axil_awvalid && !i_s_axil_awready |=>
      i_s_axil_awvalid && $stable(
      i_s_axil_awaddr
  ));
  a_lite_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_s_axil_wvalid && !i_s_axil_wready |=>
      i_s_axil_wvalid && $stable(
      i_s_axil_wdata
  ));
  a_lite_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_s_axil_arvalid && !i_s_axil_arready |=>
      i_s_axil_arvalid && $stable(
      i_s_axil_araddr
  ));

  // Control responses: held stable until ready, OKAY, one per accepted access
  a_lite_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_s_axil_bvalid && !i_s_axil_bready |=>
      i_s_axil_bvalid && $stable(
      i_s_axil_bresp
  ));
  a_lite_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_s_axil_rvalid && !i_s_axil_rready |=>
      i_s_axil_rvalid && $stable(
      i_s_axil_rdata
  ) && $stable(
      i_s_axil_rresp
  ));
  a_lite_b_okay :
  assert property (@(posedge clk) disable iff (!rst_n) i_s_axil_bvalid |-> i_s_axil_bresp == RESP_OKAY);
  a_lite_r_okay :
  assert property (@(posedge clk) disable iff (!rst_n) i_s_axil_rvalid |-> i_s_axil_rresp == RESP_OKAY);
  a_lite_b_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_s_axil_bvalid |-> lite_aw_count_r != lite_b_count_r && lite_w_count_r != lite_b_count_r);
  a_lite_r_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_s_axil_rvalid |-> lite_ar_count_r != lite_r_count_r);

  // Hold at most two writes and one read besides each waiting response
  a_lite_capacity :
  assert property (@(posedge clk) disable iff (!rst_n)
      lite_ar_count_r - lite_r_count_r <= count_t'(1) + count_t'(i_s_axil_rvalid) &&
      lite_aw_count_r - lite_b_count_r <= count_t'(2) + count_t'(i_s_axil_bvalid) &&
      lite_w_count_r - lite_b_count_r <= count_t'(2) + count_t'(i_s_axil_bvalid));

endmodule
`endif
