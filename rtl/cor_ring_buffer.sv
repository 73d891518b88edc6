// Ring burst buffer

module cor_ring_buffer
  import cor_pkg::*;
#(
    parameter int BUF_BURSTS = 4,
    localparam int BEATS_PER_WORD = AXI_DATA_W / CHAN_TDATA_W,
    localparam int BURST_REQ_BEATS = RING_BURST_BEATS * BEATS_PER_WORD,
    localparam int BURST_BEAT_W = $clog2(BURST_REQ_BEATS)
) (
    input logic clk,
    input logic rst_n,

    // Beats of admitted bursts, and the address of each burst at its first beat
    input logic i_beat_valid,
    input logic [BURST_BEAT_W-1:0] i_beat_index,
    input logic [CHAN_TDATA_W-1:0] i_beat_data,
    input logic i_burst_start,
    input logic [AXI_ADDR_W-1:0] i_burst_addr,
    output logic o_room,
    output logic o_busy,

    // Memory write client
    output logic o_wr_req_valid,
    input logic i_wr_req_ready,
    output cor_mem_req_t o_wr_req,
    output logic o_wr_data_valid,
    input logic i_wr_data_ready,
    output logic [AXI_DATA_W-1:0] o_wr_data
);

  localparam int WORD_BEAT_W = $clog2(BEATS_PER_WORD);
  localparam int BUF_WORDS = BUF_BURSTS * RING_BURST_BEATS;
  localparam int BUF_COUNT_W = $clog2(BUF_BURSTS + 1);
  localparam int BUF_PTR_W = $clog2(BUF_BURSTS);
  localparam int BUF_LEVEL_W = $clog2(BUF_WORDS + 4);
  localparam int PULL_W = $clog2(RING_BURST_BEATS);

  logic [CHAN_TDATA_W-1:0] pack_r[BEATS_PER_WORD-1];
  logic buf_push;
  logic buf_ready;
  logic [BUF_LEVEL_W-1:0] buf_level;
  logic [BUF_COUNT_W-1:0] bursts_used_r;
  logic [BUF_COUNT_W-1:0] bursts_done_r;
  logic [PULL_W-1:0] pull_r;
  logic pull;
  logic pull_last;
  logic burst_complete;
  logic [AXI_ADDR_W-1:0] addr_queue_r[BUF_BURSTS];
  logic [BUF_PTR_W-1:0] aq_wr_r;
  logic [BUF_PTR_W-1:0] aq_rd_r;
  logic req_take;

  // Pack four beats into one memory word
  always_ff @(posedge clk) begin
    if (i_beat_valid) begin
      for (int beat = 0; beat < BEATS_PER_WORD - 1; beat++) begin
        if (i_beat_index[WORD_BEAT_W-1:0] == WORD_BEAT_W'(beat)) begin
          pack_r[beat] <= i_beat_data;
        end
      end
    end
  end

  assign buf_push = i_beat_valid &&
      (i_beat_index[WORD_BEAT_W-1:0] == WORD_BEAT_W'(BEATS_PER_WORD - 1));
  assign burst_complete = buf_push && (i_beat_index == BURST_BEAT_W'(BURST_REQ_BEATS - 1));

  cor_mem_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BUF_WORDS)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(buf_push),
      .o_ready(buf_ready),
      .i_data({i_beat_data, pack_r[2], pack_r[1], pack_r[0]}),
      .o_valid(o_wr_data_valid),
      .i_ready(i_wr_data_ready),
      .o_data(o_wr_data),
      .o_level(buf_level)
  );

  // Queue burst addresses and request complete bursts
  assign req_take = o_wr_req_valid && i_wr_req_ready;
  assign pull = o_wr_data_valid && i_wr_data_ready;
  assign pull_last = pull && (pull_r == PULL_W'(RING_BURST_BEATS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aq_wr_r <= '0;
      aq_rd_r <= '0;
      bursts_used_r <= '0;
      bursts_done_r <= '0;
      pull_r <= '0;
    end else begin
      if (i_burst_start) begin
        aq_wr_r <= aq_wr_r + 1'b1;
      end
      if (req_take) begin
        aq_rd_r <= aq_rd_r + 1'b1;
      end
      bursts_used_r <= bursts_used_r + BUF_COUNT_W'(i_burst_start) - BUF_COUNT_W'(pull_last);
      bursts_done_r <= bursts_done_r + BUF_COUNT_W'(burst_complete) - BUF_COUNT_W'(req_take);
      if (pull) begin
        pull_r <= pull_r + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (i_burst_start) begin
      addr_queue_r[aq_wr_r] <= i_burst_addr;
    end
  end

  assign o_room = bursts_used_r < BUF_COUNT_W'(BUF_BURSTS);
  assign o_busy = bursts_used_r != '0;
  assign o_wr_req_valid = bursts_done_r != '0;
  assign o_wr_req.addr = addr_queue_r[aq_rd_r];
  assign o_wr_req.len = AXI_LEN_W'(RING_BURST_BEATS - 1);
  assign o_wr_req.owner = OWNER_RING;

`ifndef SYNTHESIS
  // A burst starts only with room and the buffer never overflows
  a_start_room :
  assert property (@(posedge clk) disable iff (!rst_n) i_burst_start |-> o_room);
  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && buf_push |-> buf_ready);
  a_buffer_level :
  assert property (@(posedge clk) disable iff (!rst_n) buf_level <= BUF_LEVEL_W'(BUF_WORDS));

  // Only whole bursts are requested
  a_request_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_wr_req_valid |-> bursts_used_r >= bursts_done_r);
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ));
`endif

endmodule
