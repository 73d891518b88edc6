// Candidate queue proof wrapper

module cor_formal_queue
  import cor_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_push,
    input cor_cand_t i_cand,
    input logic i_pop,
    input logic i_tag
);

  localparam int COUNT_W = QUEUE_LEVEL_W;
  localparam logic [COUNT_W-1:0] FULL_LEVEL = COUNT_W'(QUEUE_DEPTH);
  localparam int HEAD_DELAY = 2;

  logic full;
  logic [QUEUE_LEVEL_W-1:0] level;
  cor_cand_t head;
  logic accept;
  logic pop;

  cor_sifter_queue u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .i_push(i_push),
      .i_cand(i_cand),
      .o_full(full),
      .o_level(level),
      .o_head(head),
      .i_pop(i_pop)
  );

  // Start in reset
  logic started_r;
  logic live_r;

  cor_formal_start u_start (
      .clk(clk),
      .rst_n(rst_n),
      .o_started(started_r),
      .o_live(live_r)
  );

  assign accept = i_push && !full;
  assign pop = i_pop && (level != '0);

  // Count queued entries. A pushed entry reaches the head two clocks after
  // the edge that takes it.
  logic [COUNT_W-1:0] count_r;
  logic [HEAD_DELAY-1:0] recent_r;
  logic [COUNT_W-1:0] recent_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_r  <= '0;
      recent_r <= '0;
    end else begin
      count_r  <= count_r + COUNT_W'(accept) - COUNT_W'(pop);
      recent_r <= {recent_r[HEAD_DELAY-2:0], accept};
    end
  end

  // Entries pushed too recently to have reached the head
  always_comb begin
    recent_count = '0;
    for (int age = 0; age < HEAD_DELAY; age++) begin
      recent_count = recent_count + COUNT_W'(recent_r[age]);
    end
  end

  // Tag two accepted entries, the first before the second. Each records how
  // many entries were ahead of it and must leave with its own data when that
  // count reaches zero.
  logic tag_first;
  logic tag_second;
  logic [1:0] tagged_r;
  logic [1:0] done_r;
  cor_cand_t data_r[2];
  logic [COUNT_W-1:0] ahead_r[2];
  logic [COUNT_W-1:0] ahead_at_push;

  assign ahead_at_push = count_r - COUNT_W'(pop);
  assign tag_first = accept && i_tag && !tagged_r[0];
  assign tag_second = accept && i_tag && tagged_r[0] && !tagged_r[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tagged_r <= '0;
      done_r <= '0;
      ahead_r[0] <= '0;
      ahead_r[1] <= '0;
    end else begin
      for (int t = 0; t < 2; t++) begin
        if (tagged_r[t] && !done_r[t] && pop) begin
          if (ahead_r[t] == '0) begin
            done_r[t] <= 1'b1;
          end else begin
            ahead_r[t] <= ahead_r[t] - 1'b1;
          end
        end
      end
      if (tag_first) begin
        tagged_r[0] <= 1'b1;
        data_r[0]   <= i_cand;
        ahead_r[0]  <= ahead_at_push;
      end
      if (tag_second) begin
        tagged_r[1] <= 1'b1;
        data_r[1]   <= i_cand;
        ahead_r[1]  <= ahead_at_push;
      end
    end
  end

  // Place each tagged entry in the output buffer, the read in flight or the
  // RAM, from the number of entries ahead of it, so that induction closes
  localparam int ADDR_W = $clog2(QUEUE_DEPTH);
  localparam int TILE_W = 64;

  logic [1:0] buf_level;
  logic rd_pending;
  logic [COUNT_W-1:0] stored;
  logic [ADDR_W-1:0] rd_addr;
  logic [ADDR_W-1:0] wr_addr;
  logic buf_head;
  logic buf_tail;
  logic [2*TILE_W-1:0] rd_word;

  assign buf_level = u_queue.u_fifo.g_ram.buf_level_r;
  assign rd_pending = u_queue.u_fifo.g_ram.rd_pending_r;
  assign stored = u_queue.u_fifo.g_ram.stored_r;
  assign rd_addr = u_queue.u_fifo.g_ram.rd_addr_r;
  assign wr_addr = u_queue.u_fifo.wr_addr_r;
  assign buf_head = u_queue.u_fifo.g_ram.buf_head_r;
  assign buf_tail = u_queue.u_fifo.g_ram.buf_tail_r;
  assign rd_word = {
    u_queue.u_fifo.g_ram.u_ram.g_macros.g_row[0].g_col[1].u_tile.g_64x64.u_macro.rdata_out,
    u_queue.u_fifo.g_ram.u_ram.g_macros.g_row[0].g_col[0].u_tile.g_64x64.u_macro.rdata_out
  };

  function automatic logic [2*TILE_W-1:0] ram_word(logic [ADDR_W-1:0] addr);
    return {
      u_queue.u_fifo.g_ram.u_ram.g_macros.g_row[0].g_col[1].u_tile.g_64x64.u_macro.mem_r[addr],
      u_queue.u_fifo.g_ram.u_ram.g_macros.g_row[0].g_col[0].u_tile.g_64x64.u_macro.mem_r[addr]
    };
  endfunction

  always_comb begin
    if (rst_n && live_r) begin
      c_fifo_count : assert (u_queue.u_fifo.level_r == count_r);
      c_fifo_split : assert (32'(count_r) == 32'(stored) + 32'(rd_pending) + 32'(buf_level));
      c_buffer_room : assert (32'(buf_level) + 32'(rd_pending) <= 2);
      c_ram_span : assert (wr_addr == rd_addr + ADDR_W'(stored));
      c_buffer_ends : assert (buf_tail == (buf_head ^ buf_level[0]));
      c_fifo_open : assert (u_queue.u_fifo.accept_r);
      c_tag_order : assert (!tagged_r[1] || tagged_r[0]);
      c_done_tagged : assert ((done_r & ~tagged_r) == '0);
    end
  end

  for (genvar t = 0; t < 2; t++) begin : g_place
    always_comb begin
      if (rst_n && live_r && tagged_r[t] && !done_r[t]) begin
        if (ahead_r[t] < COUNT_W'(buf_level)) begin
          c_in_buffer :
          assert (u_queue.u_fifo.g_ram.buf_data_r[buf_head^ahead_r[t][0]] == data_r[t]);
        end else if (ahead_r[t] < COUNT_W'(buf_level) + COUNT_W'(rd_pending)) begin
          c_in_read : assert (rd_word == data_r[t]);
        end else begin
          c_in_ram :
          assert (ram_word(
              rd_addr + ADDR_W'(ahead_r[t] - COUNT_W'(buf_level) - COUNT_W'(rd_pending))
          ) == data_r[t]);
        end
      end
    end
  end

  // Check each tagged entry
  for (genvar t = 0; t < 2; t++) begin : g_tag
    always_comb begin
      if (rst_n && live_r && tagged_r[t] && !done_r[t]) begin
        c_ahead_held : assert (ahead_r[t] < count_r);
        if (pop && ahead_r[t] == '0) begin
          c_head_data : assert (head == data_r[t]);
        end
      end
    end
  end

  // Check order and level
  always_comb begin
    if (rst_n && live_r) begin
      if (tagged_r[1] && !done_r[1]) begin
        c_second_after_first : assert (done_r[0] || ahead_r[0] < ahead_r[1]);
      end
      if (done_r[1]) begin
        c_first_left_first : assert (done_r[0]);
      end
      c_level_exact : assert (level == '0 || level == count_r);
      c_head_shown : assert (level != '0 || count_r <= recent_count);
      c_full_exact : assert (full == (count_r == FULL_LEVEL));
      c_count_bound : assert (count_r <= FULL_LEVEL);
    end
  end

  // Cases the cover run must reach
  always_comb begin
    if (rst_n && live_r) begin
      v_both_left : cover (done_r == 2'b11);
      v_push_pop : cover (accept && pop && count_r > COUNT_W'(1));
    end
  end

endmodule
