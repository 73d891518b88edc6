// Segment table read-modify-write sequencer

module cor_ring_seq
  import cor_pkg::*;
  import cor_ring_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_clear,

    // Ring writer, served first
    input logic i_wr_valid,
    output logic o_wr_ready,
    input cor_seg_req_t i_wr_req,
    output logic o_wr_done,
    output logic o_wr_ok,

    // Pin operations
    input logic i_pin_valid,
    output logic o_pin_ready,
    input cor_seg_req_t i_pin_req,
    output logic o_pin_done,
    output logic o_pin_ok,
    output cor_seg_entry_t o_pin_entry,

    output logic [MAX_SEGMENTS-1:0] o_pinned
);

  localparam int SEG_ENTRY_W = $bits(cor_seg_entry_t);

  typedef enum logic [1:0] {
    SEQ_INIT,
    SEQ_IDLE,
    SEQ_READ,
    SEQ_MODIFY
  } seq_state_e;

  seq_state_e state_r;
  logic [SEG_W-1:0] init_addr_r;
  cor_seg_req_t req_r;
  logic from_pin_r;
  cor_seg_entry_t old_r;
  cor_seg_entry_t new_entry;
  logic ok;

  logic ram_en;
  logic ram_we;
  logic [SEG_W-1:0] ram_addr;
  cor_seg_entry_t ram_wdata;
  cor_seg_entry_t ram_rdata;

  logic take_writer;
  logic take_pin;

  // Accept one operation at a time, the writer first
  assign o_wr_ready = state_r == SEQ_IDLE;
  assign o_pin_ready = (state_r == SEQ_IDLE) && !i_clear && !i_wr_valid;
  assign take_writer = i_wr_valid && o_wr_ready;
  assign take_pin = i_pin_valid && o_pin_ready;

  // Work out the new entry
  always_comb begin
    new_entry = old_r;
    ok = 1'b1;
    unique case (req_r.op)
      SEG_OP_RESERVE: begin
        ok = !o_pinned[req_r.segment];
        new_entry = req_r.entry;
        new_entry.pins = '0;
      end
      SEG_OP_CLOSE: begin
        new_entry = req_r.entry;
        new_entry.pins = old_r.pins;
      end
      SEG_OP_PIN: begin
        ok = old_r.written && (old_r.seq == req_r.entry.seq);
        new_entry.pins[req_r.inst] = 1'b1;
      end
      default: begin
        new_entry.pins[req_r.inst] = 1'b0;
      end
    endcase
  end

  // Drive the table port
  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = req_r.segment;
    ram_wdata = new_entry;
    unique case (state_r)
      SEQ_INIT: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_addr = init_addr_r;
        ram_wdata = '0;
      end
      SEQ_IDLE: begin
        ram_en   = take_writer || take_pin;
        ram_addr = take_writer ? i_wr_req.segment : i_pin_req.segment;
      end
      SEQ_MODIFY: begin
        ram_en = ok;
        ram_we = ok;
      end
      default: begin
      end
    endcase
  end

  cor_ram_sp #(
      .DEPTH(MAX_SEGMENTS),
      .WIDTH(SEG_ENTRY_W)
  ) u_table (
      .clk(clk),
      .i_en(ram_en),
      .i_we(ram_we),
      .i_addr(ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // Sequence the read, the capture and the write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= SEQ_IDLE;
      init_addr_r <= '0;
      o_pinned <= '0;
      o_wr_done <= 1'b0;
      o_wr_ok <= 1'b0;
      o_pin_done <= 1'b0;
      o_pin_ok <= 1'b0;
    end else begin
      o_wr_done  <= 1'b0;
      o_pin_done <= 1'b0;
      unique case (state_r)
        SEQ_INIT: begin
          init_addr_r <= init_addr_r + 1'b1;
          if (init_addr_r == SEG_W'(MAX_SEGMENTS - 1)) begin
            state_r <= SEQ_IDLE;
          end
        end
        SEQ_IDLE: begin
          if (i_clear) begin
            state_r <= SEQ_INIT;
            init_addr_r <= '0;
            o_pinned <= '0;
          end else if (take_writer || take_pin) begin
            state_r <= SEQ_READ;
          end
        end
        SEQ_READ: begin
          state_r <= SEQ_MODIFY;
        end
        default: begin
          state_r <= SEQ_IDLE;
          if (ok) begin
            o_pinned[req_r.segment] <= |new_entry.pins;
          end
          if (from_pin_r) begin
            o_pin_done <= 1'b1;
            o_pin_ok   <= ok;
          end else begin
            o_wr_done <= 1'b1;
            o_wr_ok   <= ok;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_r == SEQ_IDLE && (take_writer || take_pin)) begin
      req_r <= take_writer ? i_wr_req : i_pin_req;
      from_pin_r <= !take_writer;
    end
    if (state_r == SEQ_READ) begin
      old_r <= ram_rdata;
    end
    if (state_r == SEQ_MODIFY) begin
      o_pin_entry <= old_r;
    end
  end

`ifndef SYNTHESIS
  // One grant per clock and only when idle
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(take_writer && take_pin));

  // The writer never clears while it has an operation waiting
  a_clear_alone :
  assert property (@(posedge clk) disable iff (!rst_n) i_clear |-> !i_wr_valid);

  // A pinned segment is never reserved
  a_reserve_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_r == SEQ_MODIFY && req_r.op == SEG_OP_RESERVE && ok |-> !o_pinned[req_r.segment]);
`endif

endmodule
