// Dump stream output queue

module cor_ring_dump_out
  import cor_pkg::*;
#(
    parameter  int PACKETS = 2,
    localparam int PQ_W    = $clog2(PACKETS)
) (
    input logic clk,
    input logic rst_n,

    // Beats from the sequencer, data read from the buffer in the same clock
    input logic i_push,
    input logic i_header,
    input logic i_last,
    input logic i_error,
    input logic [PQ_W-1:0] i_packet,
    input logic [INST_W-1:0] i_inst,
    input logic i_last_of_span,
    input logic [$clog2(BEAT_BYTES)-1:0] i_tail_bytes,
    input logic [AXI_DATA_W-1:0] i_ram_data,
    input logic [DUMP_TDATA_W-1:0] i_headers[PACKETS],
    output logic o_credit,
    output logic o_head_last_of_span,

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
  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // Stream beat fields, tail_bytes 0 means a full last beat
  typedef struct packed {
    logic header;
    logic last;
    logic error;
    logic [PQ_W-1:0] packet;
    logic [INST_W-1:0] inst;
    logic last_of_span;
    logic [BEAT_LOG2-1:0] tail_bytes;
  } beat_tag_t;

  beat_tag_t push_tag;
  logic [AXI_DATA_W-1:0] ram_q_r;
  logic s1_valid_r;
  beat_tag_t s1_tag_r;
  logic s2_valid_r;
  beat_tag_t s2_tag_r;
  logic [DUMP_TDATA_W-1:0] s2_data;
  logic [DUMP_TDATA_W-1:0] out_data_r[OUT_DEPTH];
  beat_tag_t out_tag_r[OUT_DEPTH];
  logic [OUT_COUNT_W-1:0] out_count_r;
  logic out_pop;
  logic [OUT_COUNT_W-1:0] out_slot;

  assign push_tag = '{
          header: i_header,
          last: i_last,
          error: i_error,
          packet: i_packet,
          inst: i_inst,
          last_of_span: i_last_of_span,
          tail_bytes: i_tail_bytes
      };
  assign o_credit = (32'(out_count_r) + 32'(s1_valid_r) + 32'(s2_valid_r)) < OUT_DEPTH;

  // Register the buffer output before use
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s1_tag_r   <= '0;
      s2_tag_r   <= '0;
    end else begin
      s1_valid_r <= i_push;
      s2_valid_r <= s1_valid_r;
      s1_tag_r   <= push_tag;
      s2_tag_r   <= s1_tag_r;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_r && !s1_tag_r.header) begin
      ram_q_r <= i_ram_data;
    end
  end

  // Send error beats as zero
  always_comb begin
    if (s2_tag_r.header) begin
      s2_data = i_headers[s2_tag_r.packet];
    end else if (s2_tag_r.error) begin
      s2_data = '0;
    end else begin
      s2_data = ram_q_r;
    end
  end

  // Queue beats for the stream, head in entry 0
  assign out_pop  = o_dump_tvalid && i_dump_tready;
  assign out_slot = out_count_r - OUT_COUNT_W'(out_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_count_r <= '0;
      for (int slot = 0; slot < OUT_DEPTH; slot++) begin
        out_tag_r[slot] <= '0;
      end
    end else begin
      out_count_r <= out_count_r + OUT_COUNT_W'(s2_valid_r) - OUT_COUNT_W'(out_pop);
      for (int slot = 0; slot < OUT_DEPTH; slot++) begin
        if (s2_valid_r && (out_slot == OUT_COUNT_W'(slot))) begin
          out_tag_r[slot] <= s2_tag_r;
        end else if (out_pop && (slot < OUT_DEPTH - 1)) begin
          out_tag_r[slot] <= out_tag_r[slot+1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < OUT_DEPTH; slot++) begin
      if (s2_valid_r && (out_slot == OUT_COUNT_W'(slot))) begin
        out_data_r[slot] <= s2_data;
      end else if (out_pop && (slot < OUT_DEPTH - 1)) begin
        out_data_r[slot] <= out_data_r[slot+1];
      end
    end
  end

  // Drive the stream from the queue head. The count is a reset flop, so the
  // valid needs no gate on the reset port.
  assign o_dump_tvalid = out_count_r != '0;
  assign o_dump_tdata = out_data_r[0];
  assign o_dump_tlast = out_tag_r[0].last;
  assign o_dump_tid = out_tag_r[0].inst;
  assign o_dump_tuser = {1'b0, out_tag_r[0].error, out_tag_r[0].last_of_span, out_tag_r[0].header};
  assign o_head_last_of_span = out_tag_r[0].last_of_span;

  always_comb begin
    o_dump_tkeep = '1;
    if (out_tag_r[0].last && !out_tag_r[0].header && (out_tag_r[0].tail_bytes != '0)) begin
      for (int lane = 0; lane < DUMP_TKEEP_W; lane++) begin
        o_dump_tkeep[lane] = BEAT_LOG2'(lane) < out_tag_r[0].tail_bytes;
      end
    end
  end

`ifndef SYNTHESIS
  // Stream handshake
  a_stream_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && o_dump_tvalid && !i_dump_tready |=> o_dump_tvalid);
  a_stream_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && o_dump_tvalid && !i_dump_tready |=> $stable(
      o_dump_tdata
  ) && $stable(
      o_dump_tkeep
  ) && $stable(
      o_dump_tlast
  ) && $stable(
      o_dump_tuser
  ) && $stable(
      o_dump_tid
  ));

  // The credit keeps the queue from overflowing
  a_output_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(out_count_r) + 32'(s1_valid_r) + 32'(s2_valid_r) <= OUT_DEPTH);
  a_push_credit :
  assert property (@(posedge clk) disable iff (!rst_n) i_push |-> o_credit);
`endif

endmodule
