// Ring trigger, pin walk and dump testbench

module tb_ring_trig;
  import cor_pkg::*;
  import cor_ring_pkg::*;
  import cor_tb_pkg::*;

  localparam logic [AXI_ADDR_W-1:0] RING_BASE = 40'h01_0000_0000;
  localparam int SEG_LOG2 = 16;
  localparam int NSEG = 8;
  localparam int FRAME_BEATS = 64;
  localparam int FRAMES_PER_SLOT = (1 << SEG_LOG2) / (FRAME_BEATS * BEAT_BYTES / 4);
  localparam int DATA_BEATS = (1 << SEG_LOG2) / BEAT_BYTES;
  localparam int SWEEP_FIRST = -40;
  localparam int SWEEP_LAST = 4;
  localparam longint FRAME_MOD = 64'h1_0000_0000;
  localparam int MAX_TREE_CASES = 16;
  localparam int TREE_FIELDS = 17;
  localparam int CASE_REFUSE = 0;
  localparam int CASE_ACCEPT = 1;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // Ring configuration and instance state
  cor_window_t ring_window;
  logic ring_enable;
  cor_mode_e mode;
  cor_inst_cfg_t inst_cfg[NUM_INST];
  cor_inst_state_e inst_state[NUM_INST];
  logic [FRAME_W-1:0] start_frame[NUM_INST];
  logic ring_running;
  logic [SEG_W-1:0] ring_segment;
  logic [SLOT_SEQ_W-1:0] ring_slot;
  logic ring_drop_event;
  logic ring_fault;

  // Stream and triggers
  logic req_valid;
  cor_req_beat_t req;
  logic trig_valid;
  logic trig_ready;
  cor_trig_t trig;
  logic [NUM_INST-1:0] refused_event;
  logic [NUM_INST-1:0] trig_drop;
  cor_trig_refuse_e refuse_reason[NUM_INST];
  logic [NUM_INST-1:0] span_busy;
  logic [SEG_CNT_W-1:0] token_level[NUM_INST];
  logic [SEG_CNT_W-1:0] inst_pinned[NUM_INST];
  logic [NUM_INST-1:0] dump_event;
  logic [NUM_INST-1:0] dump_done_event;

  // Dump stream
  logic dump_tvalid;
  logic dump_tready;
  logic [DUMP_TDATA_W-1:0] dump_tdata;
  logic [DUMP_TKEEP_W-1:0] dump_tkeep;
  logic dump_tlast;
  logic [DUMP_TUSER_W-1:0] dump_tuser;
  logic [DUMP_TID_W-1:0] dump_tid;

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
  logic [NUM_RD_CLIENTS-1:0] rd_req_valid;
  logic [NUM_RD_CLIENTS-1:0] rd_req_ready;
  cor_mem_req_t rd_req[NUM_RD_CLIENTS];
  logic [NUM_RD_CLIENTS-1:0] rd_data_valid;
  logic [AXI_DATA_W-1:0] rd_data;
  logic [NUM_RD_CLIENTS-1:0] rd_last;
  logic [NUM_RD_CLIENTS-1:0] rd_err;
  logic [NUM_RD_CLIENTS-1:0] rd_req_fault;
  cor_window_t window[NUM_OWNERS];
  logic [NUM_OWNERS-1:0] window_en;
  logic [NUM_OWNERS-1:0] owner_fault;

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

  for (genvar client = 1; client < NUM_WR_CLIENTS; client++) begin : g_idle_writers
    assign wr_req_valid[client] = 1'b0;
    assign wr_req[client] = '0;
    assign wr_data_valid[client] = 1'b0;
    assign wr_data[client] = '0;
  end
  for (genvar client = 0; client < NUM_RD_CLIENTS; client++) begin : g_idle_readers
    if (client != RD_DUMP) begin : g_idle
      assign rd_req_valid[client] = 1'b0;
      assign rd_req[client] = '0;
    end
  end
  for (genvar owner = 0; owner < NUM_INST; owner++) begin : g_windows
    assign window[owner] = '{
            base: 40'h02_0000_0000 + 40'(owner) * 40'h10_0000,
            size: 40'h10_0000
        };
    assign window_en[owner] = 1'b0;
  end
  assign window[OWNER_RING_IDX] = ring_window;
  assign window_en[OWNER_RING_IDX] = ring_enable || ring_running;

  cor_ring u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .i_req_valid(req_valid),
      .i_req(req),
      .i_ring_window(ring_window),
      .i_seg_log2(SEG_LOG2_W'(SEG_LOG2)),
      .i_nseg(SEG_CNT_W'(NSEG)),
      .i_enable(ring_enable),
      .i_mode(mode),
      .i_inst_cfg(inst_cfg),
      .i_inst_state(inst_state),
      .i_start_frame(start_frame),
      .i_trig_valid(trig_valid),
      .o_trig_ready(trig_ready),
      .i_trig(trig),
      .i_trig_drop_event(trig_drop),
      .o_running(ring_running),
      .o_segment(ring_segment),
      .o_slot(ring_slot),
      .o_ring_drop_event(ring_drop_event),
      .o_fault(ring_fault),
      .o_trig_refused_event(refused_event),
      .o_trig_refuse_reason(refuse_reason),
      .o_span_busy(span_busy),
      .o_token_level(token_level),
      .o_inst_pinned(inst_pinned),
      .o_dump_event(dump_event),
      .o_dump_done_event(dump_done_event),
      .o_wr_req_valid(wr_req_valid[WR_RING]),
      .i_wr_req_ready(wr_req_ready[WR_RING]),
      .o_wr_req(wr_req[WR_RING]),
      .o_wr_data_valid(wr_data_valid[WR_RING]),
      .i_wr_data_ready(wr_data_ready[WR_RING]),
      .o_wr_data(wr_data[WR_RING]),
      .i_wr_resp_valid(wr_resp_valid[WR_RING]),
      .i_wr_resp_err(wr_resp_err[WR_RING]),
      .i_wr_req_fault(wr_req_fault[WR_RING]),
      .o_rd_req_valid(rd_req_valid[RD_DUMP]),
      .i_rd_req_ready(rd_req_ready[RD_DUMP]),
      .o_rd_req(rd_req[RD_DUMP]),
      .i_rd_data_valid(rd_data_valid[RD_DUMP]),
      .i_rd_data(rd_data),
      .i_rd_last(rd_last[RD_DUMP]),
      .i_rd_err(rd_err[RD_DUMP]),
      .i_rd_req_fault(rd_req_fault[RD_DUMP]),
      .o_dump_tvalid(dump_tvalid),
      .i_dump_tready(dump_tready),
      .o_dump_tdata(dump_tdata),
      .o_dump_tkeep(dump_tkeep),
      .o_dump_tlast(dump_tlast),
      .o_dump_tuser(dump_tuser),
      .o_dump_tid(dump_tid)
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
      .i_rd_req_valid(rd_req_valid),
      .o_rd_req_ready(rd_req_ready),
      .i_rd_req(rd_req),
      .o_rd_data_valid(rd_data_valid),
      .o_rd_data(rd_data),
      .o_rd_last(rd_last),
      .o_rd_err(rd_err),
      .o_rd_req_fault(rd_req_fault),
      .i_window(window),
      .i_window_en(window_en),
      .o_owner_fault(owner_fault),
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

  // Test state
  cor_tb_rng rng;
  int errors = 0;
  longint cycle = 0;
  longint max_cycles;
  int stream_frame = 0;
  bit streaming = 1'b0;
  int trigger_count[NUM_INST];
  int packets_seen[NUM_INST];
  int spans_done[NUM_INST];
  int no_slot_seen[NUM_INST];
  cor_trig_refuse_e last_reason[NUM_INST];
  int refusals[NUM_INST];

  // Expected span of the request in flight per instance
  longint span_start[NUM_INST];
  longint span_end[NUM_INST];
  int span_trigger[NUM_INST];
  int span_next_seq[NUM_INST];
  bit span_first[NUM_INST];
  bit span_open[NUM_INST];
  bit span_cut[NUM_INST];

  task automatic fail(input string message);
    errors++;
    $error("tb: %s", message);
  endtask

  task automatic expect_value(input string what, input longint got, input longint want);
    if (got != want) fail($sformatf("%s: got %0d, expected %0d", what, got, want));
    else $display("tb: %s = %0d as expected", what, got);
  endtask

  // Stream data of one 16-byte beat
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

  // First frame of a slot, with 1 KB frames, no drops and at most one early close
  longint break_frame = 64'h7FFF_FFFF;
  longint slot_base = 0;
  function automatic longint slot_head(longint slot);
    longint break_slot;
    break_slot = (break_frame - slot_base) / FRAMES_PER_SLOT;
    if (slot <= break_slot) return slot_base + slot * FRAMES_PER_SLOT;
    return break_frame + (slot - break_slot - 1) * FRAMES_PER_SLOT;
  endfunction

  // Dump read errors expected after a ring fault is provoked
  bit read_error_expected = 1'b0;
  int wraps_seen = 0;
  int last_segment[NUM_INST];
  int error_beats = 0;

  // Span of a candidate and the segments it needs, written from the formulas
  function automatic void span_of(input int inst, input longint sample, input int dm,
                                  input int width_log2, output longint first, output longint last,
                                  output int need);
    longint nt;
    longint delay;
    longint four_m;
    longint bytes;
    nt = inst_cfg[inst].nt;
    delay = longint'(inst_cfg[inst].dm0) + longint'(dm) * longint'(inst_cfg[inst].dm_step);
    first = longint'(start_frame[inst]) + (sample - (1 << width_log2) + 1) * nt -
        longint'(inst_cfg[inst].dump_pre);
    last = longint'(start_frame[inst]) + sample * nt + ((delay + 255) / 256 + 1) * nt +
        longint'(inst_cfg[inst].dump_post);
    four_m = 4 * longint'(mode_channels(mode));
    bytes = (last - first) * four_m;
    need = int'((bytes + (1 << SEG_LOG2) - 1) >> SEG_LOG2) + 1;
  endfunction

  // Compare frame numbers modulo 2^32 as the ring does
  function automatic longint wrap(longint value);
    return ((value % FRAME_MOD) + FRAME_MOD) % FRAME_MOD;
  endfunction

  // Clock count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $error("tb: watchdog expired after %0d cycles", cycle);
      $display("TEST FAILED watchdog");
      $finish;
    end
  end

  // Stream one frame after another at 16 bytes per clock
  always @(posedge clk) begin
    int beat;
    if (!rst_n || !streaming) begin
      req_valid <= 1'b0;
      beat = 0;
    end else begin
      req_valid <= 1'b1;
      req <= '0;
      req.data <= beat_data(stream_frame, beat);
      req.sof <= beat == 0;
      req.eof <= beat == FRAME_BEATS - 1;
      req.frame <= FRAME_W'(stream_frame);
      req.epoch <= EPOCH_W'(stream_frame >= break_frame);
      if (beat == FRAME_BEATS - 1) begin
        beat = 0;
        stream_frame <= stream_frame + 1;
      end else begin
        beat++;
      end
    end
  end

  // Frames the writer had to drop
  int ring_drops = 0;
  always @(posedge clk) begin
    if (rst_n && ring_drop_event) ring_drops++;
  end

  // Refusals
  always @(posedge clk) begin
    if (rst_n) begin
      for (int inst = 0; inst < NUM_INST; inst++) begin
        if (refused_event[inst]) begin
          last_reason[inst] = refuse_reason[inst];
          refusals[inst]++;
          if (refuse_reason[inst] == TRIG_NO_SLOT) begin
            no_slot_seen[inst]++;
            span_open[inst] = 1'b0;
          end
          $display("tb: instance %0d refused, reason %s", inst, refuse_reason[inst].name());
        end
      end
    end
  end

  // Check every dump packet against the stream and the expected span
  always @(posedge clk) begin
    static int beat_index = 0;
    static logic [DUMP_TDATA_W-1:0] header;
    static bit packet_bad = 1'b0;
    static int inst;
    static longint seq;
    static longint first_frame;
    static int slot_frames;
    if (rst_n && dump_tvalid && dump_tready) begin
      // Require the span held until its last beat is taken
      if (!span_busy[int'(dump_tid)]) begin
        fail($sformatf(
             "beat %0d of instance %0d sent while its span is not held", beat_index, int'(dump_tid)
             ));
      end
      if (beat_index == 0) begin
        header = dump_tdata;
        inst = int'(dump_tid);
        seq = longint'(header[64+:32]);
        first_frame = longint'(header[96+:32]);
        packet_bad = 1'b0;
        if (!dump_tuser[0]) fail("header beat without tuser[0]");
        if (int'(header[1:0]) != inst) fail("header instance differs from tid");
        if (!span_open[inst]) fail($sformatf("packet of instance %0d without an open span", inst));
        if (header[32+:32] != 32'(span_trigger[inst])) begin
          fail($sformatf(
               "instance %0d trigger number %0d, expected %0d",
               inst,
               header[32+:32],
               span_trigger[inst]
               ));
        end
        if (header[192+:32] != 32'(wrap(
                span_start[inst]
            )) || header[224+:32] != 32'(wrap(
                span_end[inst]
            ))) begin
          fail($sformatf(
               "instance %0d span [%0d, %0d), expected [%0d, %0d)",
               inst,
               $signed(
                   header[192+:32]
               ),
               header[224+:32],
               span_start[inst],
               span_end[inst]
               ));
        end
        if (header[16] != span_first[inst]) fail("first packet flag wrong");
        if (!span_first[inst] && int'(header[256+:SEG_W]) < last_segment[inst]) wraps_seen++;
        last_segment[inst] = int'(header[256+:SEG_W]);
        span_first[inst]   = 1'b0;
        if (seq < span_next_seq[inst]) fail($sformatf("slot %0d sent out of order", seq));
        if (longint'(header[18]) != longint'(seq > span_next_seq[inst] && span_next_seq[inst] >= 0)) begin
          fail($sformatf(
               "lost flag %0d on slot %0d after slot %0d", header[18], seq, span_next_seq[inst] - 1
               ));
        end
        span_next_seq[inst] = int'(seq) + 1;
        slot_frames = int'(slot_head(seq + 1) - slot_head(seq));
        if (first_frame != slot_head(
                seq
            ) || header[128+:27] != 0 || header[160+:27] !=
                27'(slot_frames * FRAME_BEATS * CHAN_TDATA_W / 8) || header[15:8] != 8'(slot_head(
                seq
            ) >= break_frame) || header[21:20] != 0 ||
                header[19] != (header[17] && span_cut[inst])) begin
          fail($sformatf("slot %0d header fields %h", seq, header[255:0]));
        end
        if (wrap(
                slot_head(seq)
            ) > wrap(
                span_end[inst] - 1
            ) || wrap(
                slot_head(seq + 1) - 1
            ) < wrap(
                span_start[inst]
            )) begin
          fail($sformatf(
               "slot %0d lies outside the span [%0d, %0d)", seq, span_start[inst], span_end[inst]));
        end
      end else begin
        int frame;
        int stream_beat;
        frame = int'(first_frame) + (beat_index - 1) / 16;
        stream_beat = ((beat_index - 1) % 16) * 4;
        if (dump_tuser[0]) fail("header flag on a data beat");
        if (dump_tuser[2]) begin
          if (!read_error_expected) fail("read error flag without an error response");
          if (dump_tdata != '0) fail("beat of a failed read is not zero");
          error_beats++;
        end else if (dump_tdata != {beat_data(
                frame, stream_beat + 3
            ), beat_data(
                frame, stream_beat + 2
            ), beat_data(
                frame, stream_beat + 1
            ), beat_data(
                frame, stream_beat
            )}) begin
          packet_bad = 1'b1;
        end
      end
      if (dump_tkeep != '1) fail("tkeep not all ones");
      if (int'(dump_tid) != inst) fail("tid changed inside a packet");
      if (dump_tuser[1] != header[17]) fail("tuser[1] differs from the header's last flag");
      if (dump_tlast) begin
        if (beat_index != slot_frames * FRAME_BEATS * CHAN_TDATA_W / AXI_DATA_W) begin
          fail($sformatf("packet of %0d data beats", beat_index));
        end
        if (packet_bad) fail($sformatf("slot %0d data differs from the stream", seq));
        packets_seen[inst]++;
        if (header[17]) begin
          if (!span_cut[inst] && wrap(slot_head(seq + 1) - 1) < wrap(span_end[inst] - 1)) begin
            fail($sformatf(
                 "span of instance %0d ends at slot %0d before frame %0d",
                 inst,
                 seq,
                 span_end[inst] - 1
                 ));
          end
          spans_done[inst]++;
          span_open[inst] = 1'b0;
        end
        beat_index = 0;
      end else begin
        beat_index++;
      end
    end
  end

  // Mild backpressure on the dump stream, or a stall
  bit dump_stall = 1'b0;
  always @(posedge clk) begin
    dump_tready <= rng.chance(85) && !dump_stall;
  end

  // Table clears, ring writes, dump beats and the running status around an enable written again
  bit again_watch = 1'b0;
  int again_clears;
  longint again_clear_cycle;
  int again_running_low;
  int again_beats_after_clear;
  bit again_first_seen;
  logic [AXI_ADDR_W-1:0] again_first_addr;
  longint again_first_cycle;

  always @(posedge clk) begin
    if (rst_n && again_watch) begin
      if (!ring_running) again_running_low++;
      if (u_ring.seq_clear) begin
        again_clears++;
        again_clear_cycle = cycle;
      end
      if (again_clears != 0 && dump_tvalid && dump_tready) again_beats_after_clear++;
      if (again_clears != 0 && !again_first_seen && wr_req_valid[WR_RING] &&
          wr_req_ready[WR_RING]) begin
        again_first_seen  = 1'b1;
        again_first_addr  = wr_req[WR_RING].addr;
        again_first_cycle = cycle;
      end
    end
  end

  // Token bucket model, checked every clock
  longint token_model[NUM_INST];
  longint token_lag1 [NUM_INST];
  longint token_lag2 [NUM_INST];
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (token_model[inst]) begin
        token_model[inst] = 0;
        token_lag1[inst]  = 0;
        token_lag2[inst]  = 0;
      end
    end else begin
      for (int inst = 0; inst < NUM_INST; inst++) begin
        longint depth;
        longint whole;
        depth = longint'(inst_cfg[inst].token_depth) << 28;
        whole = longint'(token_level[inst]);
        if (whole > (token_model[inst] >> 28) || whole < (token_lag2[inst] >> 28) - 1) begin
          fail($sformatf(
               "instance %0d holds %0d tokens, model %0d", inst, whole, token_model[inst] >> 28));
        end
        token_lag2[inst]  = token_lag1[inst];
        token_lag1[inst]  = token_model[inst];
        token_model[inst] = token_model[inst] + longint'(inst_cfg[inst].token_rate);
        if (u_ring.u_trig.charge[inst]) begin
          token_model[inst] -= longint'(u_ring.u_trig.need_r) << 28;
          token_lag1[inst] -= longint'(u_ring.u_trig.need_r) << 28;
          token_lag2[inst] -= longint'(u_ring.u_trig.need_r) << 28;
        end
        if (token_model[inst] >= depth) token_model[inst] = depth;
      end
    end
  end

  // Send one trigger request with its expected span
  task automatic request_span(input int inst, input longint sample, input int dm,
                              input int width_log2, input int sweep, input longint first,
                              input longint last, input int need, input int expect_reason,
                              input string what);
    int refusals_before;
    int no_slot_before;
    if (expect_reason == 0) begin
      while (int'(token_level[inst]) < need) @(posedge clk);
    end
    refusals_before = refusals[inst];
    no_slot_before  = no_slot_seen[inst];
    trig_valid <= 1'b1;
    trig <= '0;
    trig.inst <= INST_W'(inst);
    trig.cand.sample <= CAND_TIME_W'(sample);
    trig.cand.dm <= DM_W'(dm);
    trig.cand.width_log2 <= 3'(width_log2);
    trig.sweep <= SWEEP_W'(sweep);
    do @(posedge clk); while (!trig_ready);
    trig_valid <= 1'b0;
    repeat (16) @(posedge clk);
    if (refusals[inst] != refusals_before && last_reason[inst] != TRIG_NO_SLOT) begin
      expect_value({what, ", refusal reason"}, longint'(last_reason[inst]),
                   longint'(expect_reason));
    end else begin
      expect_value({what, ", accepted"}, 0, longint'(expect_reason));
      span_start[inst] = first;
      span_end[inst] = last;
      span_trigger[inst] = trigger_count[inst];
      span_next_seq[inst] = -1;
      span_first[inst] = 1'b1;
      span_open[inst] = 1'b1;
      span_cut[inst] = 1'b0;
      trigger_count[inst]++;
      if (no_slot_seen[inst] != no_slot_before) span_open[inst] = 1'b0;
      $display("tb: instance %0d span [%0d, %0d) of %0d segments accepted", inst, first, last,
               need);
    end
  endtask

  task automatic request(input int inst, input longint sample, input int dm, input int width_log2,
                         input int expect_reason, input string what);
    longint first;
    longint last;
    int need;
    span_of(inst, sample, dm, width_log2, first, last, need);
    request_span(inst, sample, dm, width_log2, 0, first, last, need, expect_reason, what);
  endtask

  // Tree-mode requests whose spans and verdicts come from the model, as
  // offsets from F(t): kind, instance, mode, N_t, pre, post, DM0, DMSTEP,
  // tree bit, pin quota, trial, width, sweep, S - F(t), E - F(t), n, reason
  int tree_count;
  int tree_cases [MAX_TREE_CASES][TREE_FIELDS];

  task automatic load_tree_cases();
    int handle;
    handle = $fopen({plusarg_outdir(), "/ring_trig_tree.txt"}, "r");
    if (handle == 0) $fatal(1, "no ring_trig_tree.txt");
    if ($fscanf(handle, "%d", tree_count) != 1 || tree_count > MAX_TREE_CASES) begin
      $fatal(1, "bad ring_trig_tree.txt");
    end
    for (int index = 0; index < tree_count; index++) begin
      for (int field = 0; field < TREE_FIELDS; field++) begin
        if ($fscanf(handle, "%d", tree_cases[index][field]) != 1)
          $fatal(1, "bad tree case %0d", index);
      end
    end
    $fclose(handle);
  endtask

  // Set the instance as the case gives and send its request for a sample
  task automatic tree_request(input int index, input longint sample);
    int inst;
    longint peak_frame;
    inst = tree_cases[index][1];
    mode <= cor_mode_e'(tree_cases[index][2]);
    inst_cfg[inst].nt <= NT_W'(tree_cases[index][3]);
    inst_cfg[inst].dump_pre <= 16'(tree_cases[index][4]);
    inst_cfg[inst].dump_post <= 16'(tree_cases[index][5]);
    inst_cfg[inst].dm0 <= DM0_W'(tree_cases[index][6]);
    inst_cfg[inst].dm_step <= DMSTEP_W'(tree_cases[index][7]);
    inst_cfg[inst].tree.tree <= tree_cases[index][8][0];
    inst_cfg[inst].pin_quota <= SEG_CNT_W'(tree_cases[index][9]);
    if (tree_cases[index][0] == CASE_REFUSE) inst_cfg[inst].token_depth <= '0;
    @(posedge clk);
    peak_frame = longint'(start_frame[inst]) + sample * longint'(tree_cases[index][3]);
    request_span(inst, sample, tree_cases[index][10], tree_cases[index][11], tree_cases[index][12],
                 peak_frame + longint'(tree_cases[index][13]),
                 peak_frame + longint'(tree_cases[index][14]), tree_cases[index][15],
                 tree_cases[index][16], $sformatf(
                 "tree bit %0d, sweep %0d, %0d segments against a quota of %0d",
                 tree_cases[index][8],
                 tree_cases[index][12],
                 tree_cases[index][15],
                 tree_cases[index][9]
                 ));
  endtask

  // Wait until the instance's span is over
  task automatic wait_span(input int inst, input int limit);
    int waited;
    waited = 0;
    while ((span_busy[inst] || span_open[inst]) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit)
      fail($sformatf("span of instance %0d still held after %0d clocks", inst, limit));
    repeat (4) @(posedge clk);
    expect_value($sformatf("segments pinned by instance %0d after its span", inst),
                 longint'(inst_pinned[inst]), 0);
  endtask

  // Wait for a frame to reach the stream
  task automatic wait_frame(input int frame);
    while (stream_frame < frame) @(posedge clk);
  endtask

  // Enable the ring again, stream three slots and dump a span of instance 0 from its first beat
  task automatic start_long_span(output int packets_before, output int done_before_stop);
    streaming <= 1'b0;
    while (ring_running) @(posedge clk);
    ring_enable <= 1'b1;
    repeat (1200) @(posedge clk);
    break_frame = 64'h7FFF_FFFF;
    slot_base   = stream_frame;
    streaming <= 1'b1;
    wait_frame(int'(slot_base) + 3 * FRAMES_PER_SLOT + 10);
    packets_before   = packets_seen[0];
    done_before_stop = spans_done[0];
    request(0, longint'(stream_frame - 4), 0, 0, 0, "span of at least three slots");
    while (!(dump_tvalid && dump_tready && dump_tuser[0])) @(posedge clk);
  endtask

  // Instance 0's span cut off by a stop or fault: one or two packets more, the span released
  // without ending and no segment pinned; the span is then no longer open
  task automatic check_span_cut(input string cause, input int packets_before,
                                input int done_before_stop);
    if (packets_seen[0] - packets_before < 1 || packets_seen[0] - packets_before > 2) begin
      fail($sformatf("%0d packets sent after %s", packets_seen[0] - packets_before, cause));
    end
    expect_value($sformatf("spans ended after %s", cause), spans_done[0] - done_before_stop, 0);
    expect_value($sformatf("span held after %s", cause), span_busy[0], 0);
    expect_value($sformatf("pinned segments after %s", cause), $countones(u_ring.pinned), 0);
    span_open[0] = 1'b0;
  endtask

  task automatic configure(input int inst, input int quota, input int rate, input int depth);
    inst_cfg[inst].pin_quota   <= SEG_CNT_W'(quota);
    inst_cfg[inst].token_rate  <= 16'(rate);
    inst_cfg[inst].token_depth <= SEG_CNT_W'(depth);
  endtask

  initial begin
    int packets_before;
    int done_before_stop;
    int pinned_outcomes;
    int lost_outcomes;
    rng = new(plusarg_seed(41));
    load_tree_cases();
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    rst_n = 1'b0;
    trig_valid = 1'b0;
    trig = '0;
    trig_drop = '0;
    req = '0;
    mode = MODE_256;
    ring_enable = 1'b0;
    ring_window = '{base: RING_BASE, size: 40'(NSEG) << SEG_LOG2};
    foreach (inst_cfg[inst]) begin
      inst_cfg[inst] = '0;
      inst_cfg[inst].nt = NT_W'(1);
      inst_state[inst] = INST_RUNNING;
      start_frame[inst] = '0;
      trigger_count[inst] = 0;
      packets_seen[inst] = 0;
      spans_done[inst] = 0;
      no_slot_seen[inst] = 0;
      refusals[inst] = 0;
      span_open[inst] = 1'b0;
    end
    inst_state[3] = INST_IDLE;
    // Instance 0 refills fast, instance 1 slowly
    inst_cfg[0].pin_quota = 3;
    inst_cfg[0].token_rate = 16'hFFFF;
    inst_cfg[0].token_depth = 6;
    inst_cfg[1].pin_quota = 2;
    inst_cfg[1].token_rate = 16'h4000;
    inst_cfg[1].token_depth = 4;
    inst_cfg[2].pin_quota = 1;
    inst_cfg[2].token_rate = 16'hFFFF;
    inst_cfg[2].token_depth = 8;
    u_memory.set_latency(100, 100, 20);
    u_memory.set_backpressure(100, 100);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    $display("tb: phase 1, refusals before the ring runs");
    request(0, 100, 0, 0, int'(TRIG_RING_OFF), "trigger with the ring off");
    ring_enable <= 1'b1;
    request(0, 100, 0, 0, int'(TRIG_RING_OFF), "trigger while the table is cleared");
    repeat (1200) @(posedge clk);
    streaming <= 1'b1;
    wait_frame(20);

    $display("tb: phase 2, refusal checks in order");
    request(3, 10, 0, 0, int'(TRIG_INST_OFF), "trigger of an idle instance");
    request(2, 10, 0, 0, int'(TRIG_QUOTA), "span beyond the pin quota");
    request(1, 10, 0, 0, int'(TRIG_TOKENS), "span beyond the tokens");
    inst_cfg[2].pin_quota <= 3;
    inst_cfg[2].token_depth <= 0;
    mode <= MODE_768;
    inst_cfg[2].dump_post <= 41;
    request(2, 10, 0, 0, int'(TRIG_TOKENS), "42 frames at M = 768, three segments");
    inst_cfg[2].dump_post <= 42;
    request(2, 10, 0, 0, int'(TRIG_QUOTA), "43 frames at M = 768, four segments");
    mode <= MODE_4096;
    inst_cfg[2].pin_quota <= 2;
    inst_cfg[2].dump_post <= 3;
    request(2, 10, 0, 0, int'(TRIG_TOKENS), "4 frames at M = 4,096, two segments");
    inst_cfg[2].dump_post <= 4;
    request(2, 10, 0, 0, int'(TRIG_QUOTA), "5 frames at M = 4,096, three segments");
    mode <= MODE_256;
    inst_cfg[2].dump_post <= 0;
    inst_cfg[2].token_depth <= 8;
    @(posedge clk);

    $display("tb: phase 2b, tree spans with a sweep on either side of a pin quota");
    for (int index = 0; index < tree_count; index++) begin
      if (tree_cases[index][0] == CASE_REFUSE) tree_request(index, 10);
    end
    mode <= MODE_256;
    inst_cfg[2].nt <= NT_W'(1);
    inst_cfg[2].dump_pre <= 0;
    inst_cfg[2].dump_post <= 0;
    inst_cfg[2].dm0 <= '0;
    inst_cfg[2].dm_step <= '0;
    inst_cfg[2].tree.tree <= 1'b0;
    inst_cfg[2].pin_quota <= 2;
    inst_cfg[2].token_depth <= 8;
    @(posedge clk);

    // A request lost at the sifter's full trigger queue is refused in the next clock, so its
    // count shows two clocks after the loss like every other counter event
    for (int inst = 0; inst < NUM_INST; inst++) begin
      @(negedge clk);
      trig_drop[inst] = 1'b1;
      @(negedge clk);
      trig_drop[inst] = 1'b0;
      if (!refused_event[inst] || refuse_reason[inst] != TRIG_FIFO_FULL) begin
        fail($sformatf("instance %0d: trigger queue loss not refused in the next clock", inst));
      end else begin
        $display("tb: instance %0d trigger queue loss refused in the next clock", inst);
      end
      repeat (2) @(posedge clk);
    end

    $display("tb: phase 3, a span older than the ring, then one that follows the writer");
    wait_frame(FRAMES_PER_SLOT * (NSEG + 3));
    request(0, 5, 0, 0, 0, "span of overwritten frames");
    repeat (200) @(posedge clk);
    expect_value("walk refused with no slot", no_slot_seen[0], 1);
    request(0, 5, 0, 0, 0, "second span of overwritten frames");
    repeat (200) @(posedge clk);
    expect_value("second walk refused with no slot", no_slot_seen[0], 2);

    // Span from the last finished slot into two slots that are not written yet
    inst_cfg[0].dump_pre  <= 2;
    inst_cfg[0].dump_post <= 16'(FRAMES_PER_SLOT + 20);
    @(posedge clk);
    request(0, longint'(stream_frame - 4), 0, 0, 0, "span that ends beyond the writer");
    request(0, longint'(stream_frame - 4), 0, 0, int'(TRIG_BUSY), "trigger while a span is held");
    packets_before = packets_seen[0];
    wait_span(0, 20 * FRAMES_PER_SLOT * FRAME_BEATS);
    expect_value("packets of the span that follows the writer", packets_seen[0] - packets_before,
                 (span_end[0] - 1) / FRAMES_PER_SLOT - span_start[0] / FRAMES_PER_SLOT + 1);

    // Span from the ring's last segment into its first
    inst_cfg[0].dump_pre  <= 0;
    inst_cfg[0].dump_post <= 16'(FRAMES_PER_SLOT + 6);
    while (token_level[0] < 3) @(posedge clk);
    while (ring_segment == SEG_W'(NSEG - 1)) @(posedge clk);
    while (ring_segment != SEG_W'(NSEG - 1)) @(posedge clk);
    request(0, longint'(stream_frame), 0, 0, 0, "span that wraps the ring end");
    wait_span(0, 20 * FRAMES_PER_SLOT * FRAME_BEATS);

    $display("tb: phase 4, overlapping spans of two instances and a scaled span");
    inst_cfg[0].dump_pre  <= 0;
    inst_cfg[0].dump_post <= 0;
    inst_cfg[2].pin_quota <= 2;
    wait_frame(stream_frame + 2 * FRAMES_PER_SLOT);
    request(0, longint'(stream_frame - FRAMES_PER_SLOT - 10), 0, 0, 0, "span of instance 0");
    request(2, longint'(stream_frame - FRAMES_PER_SLOT - 10), 0, 0, 0, "same span of instance 2");
    wait_span(0, 40000);
    wait_span(2, 40000);
    repeat (4) @(posedge clk);
    expect_value("pinned segments after both spans", $countones(u_ring.pinned), 0);
    inst_cfg[1].nt <= NT_W'(4);
    inst_cfg[1].dm0 <= DM0_W'(300);
    inst_cfg[1].dm_step <= DMSTEP_W'(37);
    inst_cfg[1].dump_pre <= 3;
    inst_cfg[1].dump_post <= 5;
    start_frame[1] <= FRAME_W'(7);
    @(posedge clk);
    request(1, longint'((stream_frame - FRAMES_PER_SLOT - 7) / 4), 5, 2, 0,
            "span with a trial delay, a wide boxcar and four frames per sample");
    wait_span(1, 40000);
    for (int index = 0; index < tree_count; index++) begin
      if (tree_cases[index][0] == CASE_ACCEPT) begin
        while (int'(token_level[tree_cases[index][1]]) < tree_cases[index][15]) @(posedge clk);
        tree_request(index, longint'((stream_frame - FRAMES_PER_SLOT - 7) / 4));
        wait_span(tree_cases[index][1], 40000);
        inst_cfg[tree_cases[index][1]].tree.tree <= 1'b0;
      end
    end

    $display("tb: phase 5, the walk against the reservation at every clock offset");
    pinned_outcomes = 0;
    lost_outcomes   = 0;
    inst_cfg[0].dump_pre  <= 0;
    inst_cfg[0].dump_post <= 0;
    for (int offset = SWEEP_FIRST; offset <= SWEEP_LAST; offset++) begin
      int boundary;
      int target_slot;
      int done_before;
      int lost_before;

      // Aim at the slot that the reservation after the next segment end takes
      while (token_level[0] < 2) @(posedge clk);
      boundary = ((stream_frame / FRAMES_PER_SLOT) + 2) * FRAMES_PER_SLOT;
      target_slot = boundary / FRAMES_PER_SLOT - (NSEG - 1);
      wait_frame(boundary - 1);
      while (!(req_valid && int'(req.frame) == boundary - 1 && req.sof)) @(posedge clk);
      repeat (FRAME_BEATS + offset) @(posedge clk);
      done_before = spans_done[0];
      lost_before = no_slot_seen[0];
      request(0, slot_head(target_slot) + 9, 0, 0, 0, $sformatf("race at offset %0d", offset));
      wait_span(0, 40000);
      if (spans_done[0] != done_before) pinned_outcomes++;
      else if (no_slot_seen[0] != lost_before) lost_outcomes++;
      else fail($sformatf("race at offset %0d ended neither way", offset));
    end
    $display("tb: race outcomes, %0d pinned and %0d lost", pinned_outcomes, lost_outcomes);
    if (pinned_outcomes == 0 || lost_outcomes == 0) fail("the sweep missed one side of the race");

    $display("tb: phase 6, a span cut at its quota by an early close");
    begin
      int boundary;
      boundary = ((stream_frame / FRAMES_PER_SLOT) + 2) * FRAMES_PER_SLOT;
      break_frame = boundary + 20;
      inst_cfg[0].pin_quota <= 2;
      inst_cfg[0].dump_pre  <= 39;
      @(posedge clk);
      packets_before = packets_seen[0];
      request(0, boundary + 29, 0, 0, 0, "span across a segment end and an early close");
      span_cut[0] = 1'b1;
      wait_span(0, 40000);
      expect_value("packets of the cut span", packets_seen[0] - packets_before, 2);
    end

    $display("tb: phase 7, ring stop in mid-span");
    inst_cfg[0].pin_quota <= 4;
    inst_cfg[0].dump_pre  <= 16'(2 * FRAMES_PER_SLOT + 12);
    @(posedge clk);
    packets_before   = packets_seen[0];
    done_before_stop = spans_done[0];
    request(0, longint'(stream_frame - 4), 0, 0, 0, "span of at least three slots");
    while (!(dump_tvalid && dump_tready && dump_tuser[0])) @(posedge clk);
    ring_enable <= 1'b0;
    repeat (4 * DATA_BEATS) @(posedge clk);
    check_span_cut("the stop", packets_before, done_before_stop);
    expect_value("segments counted after the stop", inst_pinned[0], 0);
    request(0, longint'(stream_frame - 4), 0, 0, int'(TRIG_RING_OFF), "trigger after the stop");
    expect_value("ring fault", ring_fault, 0);
    expect_value("frames dropped by the writer", ring_drops, 0);

    $display("tb: phase 8, an enable written again while a stalled dump packet holds the stop");
    start_long_span(packets_before, done_before_stop);
    dump_stall = 1'b1;
    while (!(req_valid && req.sof)) @(posedge clk);
    repeat (16) @(posedge clk);
    again_clears = 0;
    again_running_low = 0;
    again_beats_after_clear = 0;
    again_first_seen = 1'b0;
    again_watch = 1'b1;
    ring_enable <= 1'b0;
    repeat (8) @(posedge clk);
    ring_enable <= 1'b1;
    repeat (300) @(posedge clk);
    expect_value("table clears while the dump stream stalls", again_clears, 0);
    dump_stall = 1'b0;
    repeat (4 * DATA_BEATS) @(posedge clk);
    check_span_cut("the stop", packets_before, done_before_stop);
    expect_value("segments counted after the stop", inst_pinned[0], 0);
    expect_value("table clears after the stop", again_clears, 1);
    repeat (1024 + 4 * FRAME_BEATS) @(posedge clk);
    again_watch = 1'b0;
    expect_value("dump beats after the clear", again_beats_after_clear, 0);
    if (!again_first_seen) begin
      fail("no ring write after the clear");
    end else begin
      if (again_first_addr != RING_BASE)
        fail($sformatf("first write after the clear at %h, expected the ring base", again_first_addr
             ));
      if (again_first_cycle < again_clear_cycle + 1024)
        fail($sformatf(
             "first write %0d clocks after the clear started", again_first_cycle - again_clear_cycle
             ));
    end
    expect_value("slot after the clear", ring_slot, 0);
    expect_value("segment after the clear", ring_segment, 0);
    expect_value("clocks with RING_STATUS[0] low", again_running_low, 0);
    expect_value("ring fault", ring_fault, 0);
    ring_enable <= 1'b0;
    repeat (4 * FRAME_BEATS) @(posedge clk);

    $display("tb: phase 9, a dump read error after the ring is enabled again");
    start_long_span(packets_before, done_before_stop);
    begin
      logic [AXI_ADDR_W-1:0] low;
      low = RING_BASE + (AXI_ADDR_W'(dump_tdata[256+:SEG_W]) << SEG_LOG2);
      read_error_expected = 1'b1;
      u_memory.add_error_range(low, low + AXI_ADDR_W'((1 << SEG_LOG2) - 1), 2'b10);
    end
    repeat (4 * DATA_BEATS) @(posedge clk);
    expect_value("ring fault after a dump read error", ring_fault, 1);
    if (error_beats == 0) fail("no beat carried the read error flag");
    check_span_cut("the read error", packets_before, done_before_stop);
    request(0, longint'(stream_frame - 4), 0, 0, int'(TRIG_RING_OFF), "trigger after the fault");
    $display("tb: %0d beats flagged with the read error", error_beats);
    $display("tb: %0d spans wrapped the ring end", wraps_seen);
    if (wraps_seen == 0) fail("no span wrapped the ring end");

    streaming <= 1'b0;
    repeat (400) @(posedge clk);
    $display("tb: %0d packets and %0d spans of instance 0, %0d refusals", packets_seen[0],
             spans_done[0], refusals[0]);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED %0d errors", errors);
    $finish;
  end

endmodule
