// Segment table sequencer and pin bitmaps

module cor_ring_seq
  import cor_pkg::*;
  import cor_ring_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic i_clear,
    output logic o_clearing,

    // Ring writer reservations and closes, served first
    input logic i_wr_valid,
    output logic o_wr_ready,
    // The writer's requests carry no instance
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_seg_req_t i_wr_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_wr_done,
    output logic o_wr_ok,
    input logic [SEG_W-1:0] i_cur_segment,

    // Dump entry reads
    input logic i_rd_valid,
    output logic o_rd_ready,
    input logic [SEG_W-1:0] i_rd_segment,
    output logic o_rd_done,

    // Pin reads of the walk, decided in the clock of o_pin_done
    input logic i_pin_valid,
    output logic o_pin_ready,
    input cor_pin_op_t i_pin_op,
    output logic o_pin_done,
    output cor_pin_op_t o_pin_op,
    output logic o_pin_holdable,
    input logic i_pin_set,

    // Entry read by the last dump or pin read
    output cor_seg_entry_t o_entry,

    // Pin bitmaps
    input logic [NUM_INST-1:0] i_unpin,
    output logic [MAX_SEGMENTS-1:0] o_pinned
);

  localparam int SEG_ENTRY_W = $bits(cor_seg_entry_t);
  localparam int WAIT_W = 3;
  localparam int MAX_WRITER_WAIT = 3;

  typedef logic [MAX_SEGMENTS-1:0] seg_bits_t;

  logic clearing_r;
  logic [SEG_W-1:0] init_addr_r;

  // Pin bitmaps, one per instance, hold the pins and the table holds the rest
  seg_bits_t pins_r[NUM_INST];
  logic res_valid_r;
  logic [SEG_W-1:0] res_seg_r;

  // Read pipeline, q1 waits for the table and q2 holds the registered entry
  logic q1_valid_r;
  logic q1_pin_r;
  cor_pin_op_t q1_op_r;
  logic q2_valid_r;
  logic q2_pin_r;
  cor_pin_op_t q2_op_r;
  cor_seg_entry_t entry_r;

  logic reserve_conflict;
  logic take_writer;
  logic take_dump;
  logic take_pin;
  logic reserve_ok;

  logic ram_en;
  logic ram_we;
  logic [SEG_W-1:0] ram_addr;
  cor_seg_entry_t ram_wdata;
  cor_seg_entry_t ram_rdata;

  logic [WAIT_W-1:0] writer_wait_r;

  // Merge the pin bitmaps
  always_comb begin
    o_pinned = '0;
    for (int inst = 0; inst < NUM_INST; inst++) begin
      o_pinned = o_pinned | pins_r[inst];
    end
  end

  // A reservation waits while a pin read of its segment is undecided, so that
  // whichever reached the table first is seen by the other
  assign reserve_conflict = (i_wr_req.op == SEG_OP_RESERVE) &&
      ((q1_valid_r && q1_pin_r && (q1_op_r.segment == i_wr_req.segment)) ||
       (q2_valid_r && q2_pin_r && (q2_op_r.segment == i_wr_req.segment)));
  assign reserve_ok = !o_pinned[i_wr_req.segment];

  // Grant the table port, writer first, then dump reads, then pins
  assign o_wr_ready = !clearing_r && !reserve_conflict;
  assign take_writer = i_wr_valid && o_wr_ready;
  assign o_rd_ready = !clearing_r && !i_wr_valid;
  assign take_dump = i_rd_valid && o_rd_ready;
  assign o_pin_ready = !clearing_r && !i_wr_valid && !i_rd_valid;
  assign take_pin = i_pin_valid && o_pin_ready;

  // Drive the table port
  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = i_pin_op.segment;
    ram_wdata = i_wr_req.entry;
    ram_wdata.pins = '0;
    if (clearing_r) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = init_addr_r;
      ram_wdata = '0;
    end else if (take_writer) begin
      ram_en   = (i_wr_req.op != SEG_OP_RESERVE) || reserve_ok;
      ram_we   = 1'b1;
      ram_addr = i_wr_req.segment;
    end else if (take_dump) begin
      ram_en   = 1'b1;
      ram_addr = i_rd_segment;
    end else if (take_pin) begin
      ram_en = 1'b1;
    end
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

  // Sweep the table after an enable
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing_r  <= 1'b0;
      init_addr_r <= '0;
    end else if (i_clear) begin
      clearing_r  <= 1'b1;
      init_addr_r <= '0;
    end else if (clearing_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == SEG_W'(MAX_SEGMENTS - 1)) begin
        clearing_r <= 1'b0;
      end
    end
  end

  assign o_clearing = clearing_r;

  // Answer the writer one clock after its grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_wr_done <= 1'b0;
      o_wr_ok <= 1'b0;
      res_valid_r <= 1'b0;
      res_seg_r <= '0;
    end else begin
      o_wr_done <= take_writer;
      if (take_writer) begin
        o_wr_ok <= (i_wr_req.op != SEG_OP_RESERVE) || reserve_ok;
      end
      if (i_clear) begin
        res_valid_r <= 1'b0;
      end else if (take_writer && (i_wr_req.op == SEG_OP_RESERVE) && reserve_ok) begin
        res_valid_r <= 1'b1;
        res_seg_r   <= i_wr_req.segment;
      end
    end
  end

  // Advance the read pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q1_valid_r <= 1'b0;
      q2_valid_r <= 1'b0;
    end else begin
      q1_valid_r <= take_dump || take_pin;
      q2_valid_r <= q1_valid_r;
    end
  end

  always_ff @(posedge clk) begin
    if (take_dump || take_pin) begin
      q1_pin_r <= !take_dump;
      q1_op_r  <= i_pin_op;
      if (take_dump) begin
        q1_op_r.segment <= i_rd_segment;
      end
    end
    if (q1_valid_r) begin
      q2_pin_r <= q1_pin_r;
      q2_op_r  <= q1_op_r;
      entry_r  <= ram_rdata;
    end
  end

  // Decide a pin on the registered entry
  assign o_pin_done = q2_valid_r && q2_pin_r;
  assign o_rd_done = q2_valid_r && !q2_pin_r;
  assign o_pin_op = q2_op_r;
  assign o_entry = entry_r;
  assign o_pin_holdable = entry_r.written && (entry_r.seq == q2_op_r.slot) &&
      (q2_op_r.segment != i_cur_segment) && !(res_valid_r && (q2_op_r.segment == res_seg_r));

  // Set and clear pins
  for (genvar inst = 0; inst < NUM_INST; inst++) begin : g_pins
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pins_r[inst] <= '0;
      end else if (i_clear || i_unpin[inst]) begin
        pins_r[inst] <= '0;
      end else if (o_pin_done && i_pin_set && (q2_op_r.inst == INST_W'(inst))) begin
        pins_r[inst][q2_op_r.segment] <= 1'b1;
      end
    end
  end

  // Measure how long the writer waits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writer_wait_r <= '0;
    end else if (i_wr_valid && !o_wr_ready && !clearing_r) begin
      writer_wait_r <= writer_wait_r + 1'b1;
    end else begin
      writer_wait_r <= '0;
    end
  end

`ifndef SYNTHESIS
  // One grant per clock
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {take_writer, take_dump, take_pin}
  ));

  // The writer never clears while it has an operation waiting
  a_clear_alone :
  assert property (@(posedge clk) disable iff (!rst_n) i_clear |-> !i_wr_valid && !clearing_r);

  // A reservation never takes a pinned segment
  a_reserve_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_writer && (i_wr_req.op == SEG_OP_RESERVE) && reserve_ok |-> !o_pinned[i_wr_req.segment]);

  // A pin never lands on the writer's current or reserved segment
  a_pin_not_writer :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_pin_done && i_pin_set |-> o_pin_holdable && (q2_op_r.segment != i_cur_segment) &&
      !(res_valid_r && (q2_op_r.segment == res_seg_r)));
  a_reserved_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid_r |-> !o_pinned[res_seg_r]);
  a_current_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n) !o_pinned[i_cur_segment]);

  // A pin set and an unpin of one instance never meet
  a_pin_unpin :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_pin_done && i_pin_set |-> !i_unpin[q2_op_r.inst]);

  // The writer waits at most a few clocks behind pin reads
  a_writer_wait :
  assert property (@(posedge clk) disable iff (!rst_n) writer_wait_r <= WAIT_W'(MAX_WRITER_WAIT));
`endif

endmodule
