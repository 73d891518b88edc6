// Voltage ring dump mover

module cor_ring_dump
  import cor_pkg::*;
  import cor_ring_pkg::*;
#(
    parameter int BUF_BEATS = 128,
    parameter int PACKETS   = 2
) (
    input logic clk,
    input logic rst_n,

    // Packet commands
    input logic i_cmd_valid,
    output logic o_cmd_ready,
    input cor_dump_cmd_t i_cmd,
    output logic o_done_valid,
    output logic [INST_W-1:0] o_done_inst,
    output logic o_done_last_of_span,
    output logic o_idle,
    output logic o_rd_error,

    // Memory read client
    output logic o_rd_req_valid,
    input logic i_rd_req_ready,
    output cor_mem_req_t o_rd_req,
    input logic i_rd_data_valid,
    input logic [AXI_DATA_W-1:0] i_rd_data,
    input logic i_rd_last,
    input logic i_rd_err,
    input logic i_rd_req_fault,

    // Dump stream
    output logic o_dump_tvalid,
    input logic i_dump_tready,
    output logic [DUMP_TDATA_W-1:0] o_dump_tdata,
    output logic [DUMP_TKEEP_W-1:0] o_dump_tkeep,
    output logic o_dump_tlast,
    output logic [DUMP_TUSER_W-1:0] o_dump_tuser,
    output logic [DUMP_TID_W-1:0] o_dump_tid
);

  localparam int BEAT_LOG2 = $clog2(BEAT_BYTES);
  localparam int PAGE_LOG2 = $clog2(PAGE_BYTES);
  localparam int PAGE_BEATS = PAGE_BYTES / BEAT_BYTES;
  localparam int BURST_W = $clog2(PAGE_BEATS + 1);
  localparam int SEG_BEATS_W = SEG_BYTES_W - BEAT_LOG2 + 1;
  localparam int BUF_W = $clog2(BUF_BEATS);
  localparam int ROOM_W = $clog2(BUF_BEATS + 1);
  localparam int READS_MAX = 2;
  localparam int READS_W = $clog2(READS_MAX + 1);
  // Slots for a full buffer of 1 KB bursts, shorter bursts wait for a slot
  localparam int KB_BEATS = 1024 / BEAT_BYTES;
  localparam int BURST_SLOTS = BUF_BEATS / KB_BEATS;
  localparam int BQ_W = $clog2(BURST_SLOTS);
  localparam int BQ_COUNT_W = BQ_W + 1;
  localparam int PQ_W = $clog2(PACKETS);
  localparam int PQ_COUNT_W = $clog2(PACKETS + 1);

  typedef struct packed {
    logic [INST_W-1:0] inst;
    logic last_of_span;
    logic [AXI_ADDR_W-1:0] addr;
    logic [SEG_BEATS_W-1:0] beats;
    logic [BEAT_LOG2-1:0] tail_bytes;
  } packet_t;

  typedef struct packed {
    logic [BQ_W-1:0]  slot;
    logic [BUF_W-1:0] start;
  } read_t;

  logic alive_r;

  // Packet queue
  packet_t pq_r[PACKETS];
  logic [DUMP_TDATA_W-1:0] pq_header_r[PACKETS];
  logic [PQ_W-1:0] pq_wr_ptr_r;
  logic [PQ_W-1:0] pq_rd_ptr_r;
  logic [PQ_W-1:0] pq_seq_ptr_r;
  logic [PQ_COUNT_W-1:0] pq_count_r;
  logic [PQ_COUNT_W-1:0] rd_todo_r;
  logic [PQ_COUNT_W-1:0] seq_todo_r;
  logic cmd_take;
  logic [SEG_BEATS_W-1:0] cmd_beats;

  // Read cursor and request
  logic rd_active_r;
  logic [AXI_ADDR_W-1:0] rd_addr_r;
  logic [SEG_BEATS_W-1:0] rd_left_r;
  logic rd_load;
  logic [BURST_W-1:0] page_left;
  logic [BURST_W-1:0] burst_beats;
  logic burst_load;
  logic req_valid_r;
  logic [AXI_ADDR_W-1:0] req_addr_r;
  logic [BURST_W-1:0] req_beats_r;
  logic req_take;

  // Bursts from issue until their beats leave the buffer
  logic [BURST_W-1:0] bq_beats_r[BURST_SLOTS];
  logic [BURST_W-1:0] bq_received_r[BURST_SLOTS];
  logic [BURST_SLOTS-1:0] bq_bad_r;
  logic [BQ_W-1:0] bq_wr_ptr_r;
  logic [BQ_W-1:0] bq_out_ptr_r;
  logic [BQ_COUNT_W-1:0] bq_count_r;
  logic [BUF_W-1:0] resv_pos_r;
  logic [ROOM_W-1:0] room_r;

  // Outstanding reads, oldest first
  read_t reads_r[READS_MAX];
  read_t reads_nxt[READS_MAX];
  logic [READS_W-1:0] reads_count_r;
  logic [READS_W-1:0] reads_count_nxt;
  logic taint_r;
  read_t head_read;
  logic beat_in;
  logic beat_keep;
  logic head_answered;
  logic head_last;
  logic fault_head;
  logic fault_second;
  logic fault_both;
  logic taint_end;
  logic remove_head;
  logic remove_second;
  logic [BUF_W-1:0] wr_pos;
  logic [BUF_BEATS-1:0] beat_err_r;

  // Beat sequencer
  logic seq_active_r;
  logic seq_header_r;
  logic [SEG_BEATS_W-1:0] seq_left_r;
  logic [PQ_W-1:0] seq_packet_r;
  logic [BUF_W-1:0] seq_pos_r;
  logic [BURST_W-1:0] seq_beat_r;
  logic seq_load;
  logic seq_credit;
  logic data_ready;
  logic push_header;
  logic push_data;
  logic burst_end;
  logic packet_end;
  logic [AXI_DATA_W-1:0] ram_rd_data;

  // Hold every ready and valid low in the first clock after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alive_r <= 1'b0;
    end else begin
      alive_r <= 1'b1;
    end
  end

  // Accept packet commands
  assign o_cmd_ready = rst_n && alive_r && (pq_count_r != PQ_COUNT_W'(PACKETS));
  assign cmd_take = i_cmd_valid && o_cmd_ready;
  assign cmd_beats = SEG_BEATS_W'(i_cmd.bytes[SEG_BYTES_W-1:BEAT_LOG2]) +
      SEG_BEATS_W'(i_cmd.bytes[BEAT_LOG2-1:0] != '0);

  always_ff @(posedge clk) begin
    if (cmd_take) begin
      pq_r[pq_wr_ptr_r] <= '{
          inst: i_cmd.inst,
          last_of_span: i_cmd.last_of_span,
          addr: i_cmd.addr,
          beats: cmd_beats,
          tail_bytes: i_cmd.bytes[BEAT_LOG2-1:0]
      };
      pq_header_r[pq_wr_ptr_r] <= i_cmd.header;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pq_wr_ptr_r <= '0;
      pq_rd_ptr_r <= '0;
      pq_seq_ptr_r <= '0;
      pq_count_r <= '0;
      rd_todo_r <= '0;
      seq_todo_r <= '0;
    end else begin
      if (cmd_take) begin
        pq_wr_ptr_r <= pq_wr_ptr_r + 1'b1;
      end
      if (rd_load) begin
        pq_rd_ptr_r <= pq_rd_ptr_r + 1'b1;
      end
      if (seq_load) begin
        pq_seq_ptr_r <= pq_seq_ptr_r + 1'b1;
      end
      pq_count_r <= pq_count_r + PQ_COUNT_W'(cmd_take) - PQ_COUNT_W'(o_done_valid);
      rd_todo_r  <= rd_todo_r + PQ_COUNT_W'(cmd_take) - PQ_COUNT_W'(rd_load);
      seq_todo_r <= seq_todo_r + PQ_COUNT_W'(cmd_take) - PQ_COUNT_W'(seq_load);
    end
  end

  // Walk each packet in bursts that end at 4 KB boundaries
  assign rd_load = !rd_active_r && (rd_todo_r != '0);
  assign page_left = BURST_W'(PAGE_BEATS) - BURST_W'(rd_addr_r[PAGE_LOG2-1:BEAT_LOG2]);
  assign burst_beats = ((rd_left_r[SEG_BEATS_W-1:BURST_W] == '0) &&
      (rd_left_r[BURST_W-1:0] < page_left)) ? rd_left_r[BURST_W-1:0] : page_left;
  assign burst_load = rd_active_r && (!req_valid_r || req_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_active_r <= 1'b0;
      req_valid_r <= 1'b0;
    end else begin
      if (rd_load) begin
        rd_active_r <= pq_r[pq_rd_ptr_r].beats != '0;
      end else if (burst_load) begin
        rd_active_r <= rd_left_r != SEG_BEATS_W'(burst_beats);
      end
      if (burst_load) begin
        req_valid_r <= 1'b1;
      end else if (req_take) begin
        req_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_load) begin
      rd_addr_r <= pq_r[pq_rd_ptr_r].addr;
      rd_left_r <= pq_r[pq_rd_ptr_r].beats;
    end else if (burst_load) begin
      rd_addr_r <= {rd_addr_r[AXI_ADDR_W-1:PAGE_LOG2] + 1'b1, PAGE_LOG2'(0)};
      rd_left_r <= rd_left_r - SEG_BEATS_W'(burst_beats);
    end
  end

  always_ff @(posedge clk) begin
    if (burst_load) begin
      req_addr_r  <= rd_addr_r;
      req_beats_r <= burst_beats;
    end
  end

  // Issue a read only with buffer room for the whole burst
  assign o_rd_req_valid = rst_n && req_valid_r && (reads_count_r != READS_W'(READS_MAX)) &&
      (room_r >= ROOM_W'(req_beats_r)) && (bq_count_r != BQ_COUNT_W'(BURST_SLOTS));
  assign o_rd_req.addr = req_addr_r;
  assign o_rd_req.len = AXI_LEN_W'(req_beats_r - 1'b1);
  assign o_rd_req.owner = OWNER_RING;
  assign req_take = o_rd_req_valid && i_rd_req_ready;

  // Attribute read beats and refusals to outstanding reads. Read data returns
  // in issue order and a refused read returns none, but a refusal does not
  // name its read. With two reads unanswered both are marked bad and their
  // data is dropped until one more refusal or last beat settles the pair.
  assign head_read = reads_r[0];
  assign beat_in = i_rd_data_valid;
  assign beat_keep = beat_in && !taint_r;
  assign head_answered = (bq_received_r[head_read.slot] != '0) || beat_in;
  assign head_last = beat_keep && i_rd_last;
  assign fault_head = i_rd_req_fault && !taint_r && (reads_count_r == READS_W'(1));
  assign fault_second = i_rd_req_fault && !taint_r && (reads_count_r == READS_W'(2)) && head_answered;
  assign fault_both = i_rd_req_fault && !taint_r && (reads_count_r == READS_W'(2)) && !head_answered;
  assign taint_end = taint_r && ((beat_in && i_rd_last) || i_rd_req_fault);
  assign remove_head = head_last || fault_head || taint_end;
  assign remove_second = fault_second || taint_end;

  always_comb begin
    int count;
    count = 0;
    for (int index = 0; index < READS_MAX; index++) begin
      reads_nxt[index] = reads_r[index];
    end
    if ((reads_count_r >= READS_W'(1)) && !remove_head) begin
      reads_nxt[count] = reads_r[0];
      count++;
    end
    if ((reads_count_r == READS_W'(2)) && !remove_second) begin
      reads_nxt[count] = reads_r[1];
      count++;
    end
    if (req_take && count < READS_MAX) begin
      reads_nxt[count] = '{slot: bq_wr_ptr_r, start: resv_pos_r};
      count++;
    end
    reads_count_nxt = READS_W'(count);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_count_r <= '0;
      taint_r <= 1'b0;
      for (int index = 0; index < READS_MAX; index++) begin
        reads_r[index] <= '0;
      end
    end else begin
      reads_count_r <= reads_count_nxt;
      reads_r <= reads_nxt;
      if (fault_both) begin
        taint_r <= 1'b1;
      end else if (taint_end) begin
        taint_r <= 1'b0;
      end
    end
  end

  // Reserve buffer room at issue and free it as beats leave
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bq_wr_ptr_r <= '0;
      bq_out_ptr_r <= '0;
      bq_count_r <= '0;
      bq_bad_r <= '0;
      resv_pos_r <= '0;
      room_r <= ROOM_W'(BUF_BEATS);
      for (int slot = 0; slot < BURST_SLOTS; slot++) begin
        bq_beats_r[slot] <= '0;
        bq_received_r[slot] <= '0;
      end
    end else begin
      if (req_take) begin
        bq_wr_ptr_r <= bq_wr_ptr_r + 1'b1;
        resv_pos_r <= resv_pos_r + BUF_W'(req_beats_r);
        bq_beats_r[bq_wr_ptr_r] <= req_beats_r;
        bq_received_r[bq_wr_ptr_r] <= '0;
        bq_bad_r[bq_wr_ptr_r] <= 1'b0;
      end
      if (burst_end) begin
        bq_out_ptr_r <= bq_out_ptr_r + 1'b1;
      end
      bq_count_r <= bq_count_r + BQ_COUNT_W'(req_take) - BQ_COUNT_W'(burst_end);
      room_r <= room_r - (req_take ? ROOM_W'(req_beats_r) : '0) + ROOM_W'(push_data);
      if (beat_keep) begin
        bq_received_r[head_read.slot] <= bq_received_r[head_read.slot] + 1'b1;
      end
      if (fault_head || fault_both) begin
        bq_bad_r[reads_r[0].slot] <= 1'b1;
      end
      if (fault_second || fault_both) begin
        bq_bad_r[reads_r[1].slot] <= 1'b1;
      end
    end
  end

  // Store read beats with their error flags
  assign wr_pos = head_read.start + BUF_W'(bq_received_r[head_read.slot]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_err_r <= '0;
    end else if (beat_keep) begin
      beat_err_r[wr_pos] <= i_rd_err;
    end
  end

  cor_ram_1r1w #(
      .DEPTH(BUF_BEATS),
      .WIDTH(AXI_DATA_W)
  ) u_buffer (
      .clk(clk),
      .i_wr_en(beat_keep),
      .i_wr_addr(wr_pos),
      .i_wr_data(i_rd_data),
      .i_rd_en(push_data),
      .i_rd_addr(seq_pos_r),
      .o_rd_data(ram_rd_data)
  );

  // Sequence each packet's header and data beats
  assign seq_load = !seq_active_r && (seq_todo_r != '0);
  assign data_ready = (bq_count_r != '0) &&
      (bq_bad_r[bq_out_ptr_r] || (seq_beat_r < bq_received_r[bq_out_ptr_r]));
  assign push_header = seq_active_r && seq_header_r && seq_credit;
  assign push_data = seq_active_r && !seq_header_r && seq_credit && data_ready;
  assign burst_end = push_data && (seq_beat_r == bq_beats_r[bq_out_ptr_r] - 1'b1);
  assign packet_end = (push_header && (seq_left_r == '0)) ||
      (push_data && (seq_left_r == SEG_BEATS_W'(1)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_active_r <= 1'b0;
      seq_header_r <= 1'b0;
      seq_left_r <= '0;
      seq_packet_r <= '0;
      seq_pos_r <= '0;
      seq_beat_r <= '0;
    end else begin
      if (seq_load) begin
        seq_active_r <= 1'b1;
        seq_header_r <= 1'b1;
        seq_left_r   <= pq_r[pq_seq_ptr_r].beats;
        seq_packet_r <= pq_seq_ptr_r;
      end else if (packet_end) begin
        seq_active_r <= 1'b0;
      end
      if (push_header) begin
        seq_header_r <= 1'b0;
      end
      if (push_data) begin
        seq_left_r <= seq_left_r - 1'b1;
        seq_pos_r  <= seq_pos_r + 1'b1;
        seq_beat_r <= burst_end ? '0 : seq_beat_r + 1'b1;
      end
    end
  end

  // Queue the beats for the stream
  cor_ring_dump_out #(
      .PACKETS(PACKETS)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .i_push(push_header || push_data),
      .i_header(push_header),
      .i_last(packet_end),
      .i_error(push_data && (bq_bad_r[bq_out_ptr_r] || beat_err_r[seq_pos_r])),
      .i_packet(seq_packet_r),
      .i_inst(pq_r[seq_packet_r].inst),
      .i_last_of_span(pq_r[seq_packet_r].last_of_span),
      .i_tail_bytes(pq_r[seq_packet_r].tail_bytes),
      .i_ram_data(ram_rd_data),
      .i_headers(pq_header_r),
      .o_credit(seq_credit),
      .o_head_last_of_span(o_done_last_of_span),
      .o_dump_tvalid(o_dump_tvalid),
      .i_dump_tready(i_dump_tready),
      .o_dump_tdata(o_dump_tdata),
      .o_dump_tkeep(o_dump_tkeep),
      .o_dump_tlast(o_dump_tlast),
      .o_dump_tuser(o_dump_tuser),
      .o_dump_tid(o_dump_tid)
  );

  // Report packets, errors and idle. o_done_valid comes from the stream
  // handshake in the same clock, so it depends on i_dump_tready.
  assign o_done_valid = o_dump_tvalid && i_dump_tready && o_dump_tlast;
  assign o_done_inst = o_dump_tid;
  assign o_idle = (pq_count_r == '0) && (reads_count_r == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_rd_error <= 1'b0;
    end else begin
      o_rd_error <= (i_rd_data_valid && i_rd_err) || i_rd_req_fault;
    end
  end

`ifndef SYNTHESIS
  int held_beats;
  int packet_beats_r;
  logic [PQ_W-1:0] done_ptr_r;

  // Count reserved beats from the burst queue
  always_comb begin
    held_beats = -int'(seq_beat_r);
    for (int offset = 0; offset < BURST_SLOTS; offset++) begin
      if (offset < int'(bq_count_r)) begin
        held_beats += int'(bq_beats_r[BQ_W'(int'(bq_out_ptr_r)+offset)]);
      end
    end
  end

  // Follow the packet at the stream head
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_beats_r <= 0;
      done_ptr_r <= '0;
    end else if (o_dump_tvalid && i_dump_tready) begin
      packet_beats_r <= o_dump_tlast ? 0 : packet_beats_r + 1;
      if (o_dump_tlast) begin
        done_ptr_r <= done_ptr_r + 1'b1;
      end
    end
  end

  // Packet framing and length
  a_header_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_dump_tvalid |-> o_dump_tuser[0] == (packet_beats_r == 0));
  a_packet_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_dump_tvalid |-> o_dump_tlast == (packet_beats_r == int'(pq_r[done_ptr_r].beats)));
  a_packet_inst :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_dump_tvalid |-> o_dump_tid == pq_r[done_ptr_r].inst);
  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) o_done_valid |-> pq_count_r != '0);

  // Read request handshake
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));
  a_req_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_rd_req_valid |-> int'(o_rd_req.addr[PAGE_LOG2-1:BEAT_LOG2]) + int'(req_beats_r) <= PAGE_BEATS);
  a_req_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid_r |-> req_beats_r != '0);

  // Outstanding reads and their answers
  a_reads_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reads_count_r <= READS_W'(READS_MAX));
  a_taint_pair :
  assert property (@(posedge clk) disable iff (!rst_n) taint_r |-> reads_count_r == READS_W'(2));
  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) i_rd_data_valid |-> reads_count_r != '0);
  a_fault_expected :
  assert property (@(posedge clk) disable iff (!rst_n) i_rd_req_fault |-> reads_count_r != '0);
  a_fault_unanswered :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_rd_req_fault && (reads_count_r == READS_W'(1)) |-> !head_answered);
  a_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_keep |-> i_rd_last == (bq_received_r[head_read.slot] + 1'b1 == bq_beats_r[head_read.slot]));

  // Buffer level
  a_room_bound :
  assert property (@(posedge clk) disable iff (!rst_n) room_r <= ROOM_W'(BUF_BEATS));
  a_room_level :
  assert property (@(posedge clk) disable iff (!rst_n) int'(room_r) + held_beats == BUF_BEATS);
  a_burst_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bq_count_r <= BQ_COUNT_W'(BURST_SLOTS));
  a_burst_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_data && (seq_left_r == SEG_BEATS_W'(1)) |-> burst_end);
  a_packet_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pq_count_r <= PQ_COUNT_W'(PACKETS));

  // Check the sizes the pointers wrap on
  initial begin
    if ((BUF_BEATS & (BUF_BEATS - 1)) != 0 || (PACKETS & (PACKETS - 1)) != 0 || PACKETS < 2 ||
        BUF_BEATS < 2 * PAGE_BEATS || DUMP_TDATA_W != AXI_DATA_W) begin
      $fatal(1, "cor_ring_dump: unsupported sizes");
    end
  end
`endif

endmodule
