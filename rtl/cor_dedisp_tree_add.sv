// Tree sums with halving and saturation

module cor_dedisp_tree_add
  import cor_pkg::*;
  import cor_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Source buffer writes from memory, always taken
    input logic i_mem_wr_valid,
    input logic i_mem_wr_side,
    input logic [SRC_SLOT_W-1:0] i_mem_wr_slot,
    input logic [SRC_WORD_W-1:0] i_mem_wr_word,
    input logic [AXI_DATA_W-1:0] i_mem_wr_data,

    // Source buffer writes from leaves
    input logic i_leaf_wr_valid,
    output logic o_leaf_wr_ready,
    input logic i_leaf_wr_side,
    input logic [SRC_SLOT_W-1:0] i_leaf_wr_slot,
    input logic [SRC_WORD_W-1:0] i_leaf_wr_word,
    input logic [AXI_DATA_W-1:0] i_leaf_wr_data,

    // Slots in issue order
    input logic i_order_valid,
    output logic o_order_ready,
    input logic [SRC_SLOT_W-1:0] i_order_slot,
    input logic [SRC_SLOTS-1:0] i_slot_ready,
    input logic [SRC_SLOTS-1:0] i_slot_stale,
    input cor_tree_flight_t i_flight[SRC_SLOTS],
    output logic o_slot_free_valid,
    output logic [SRC_SLOT_W-1:0] o_slot_free,
    input logic [NUM_INST-1:0] i_kill,

    // Table entries of dropped rows
    output logic o_drop_valid,
    output logic [TABLE_IDX_W-1:0] o_drop_idx,

    // Row writes
    input logic i_write_room,
    output logic o_write_start,
    output logic o_write_req_valid,
    output cor_tree_write_t o_write_req,
    output logic o_write_data_valid,
    output logic [AXI_DATA_W-1:0] o_write_data,

    // Root rows
    output logic o_root_valid,
    input logic i_root_ready,
    output cor_tree_root_t o_root,

    // Sums formed
    output logic o_last_done,
    output logic [JOB_SEQ_W-1:0] o_last_seq,
    output logic o_sat_valid,
    output logic [INST_W-1:0] o_sat_inst,
    output logic [SAT_COUNT_W-1:0] o_sat_count,

    // No entry in the sums and no root row held
    output logic o_quiet
);

  localparam int ROOT_DEPTH = 8;
  localparam int ROOT_LEVEL_W = $clog2(ROOT_DEPTH + 1);
  localparam int ROOT_ROWS = TREE_ROW_SAMPLES / ROW_SAMPLES;
  localparam int STAGES = 6;
  localparam int SUM_W = TREE_SAMPLE_W + 1;
  localparam int COARSE_SAMPLES = WORD_SAMPLES + 8;
  localparam int WORD_IDX_W = $clog2(ROW_SLOT_BEATS);
  localparam int RUN_W = $clog2(SRC_READ_WORDS);
  localparam int GROUPS = 4;
  localparam int GROUP_LANES = WORD_SAMPLES / GROUPS;
  localparam int GROUP_COUNT_W = $clog2(GROUP_LANES + 1);
  localparam int A_DEPTH = SRC_SLOTS * SRC_A_WORDS;
  localparam int B_DEPTH = SRC_SLOTS * SRC_B_WORDS;
  localparam int A_ADDR_W = $clog2(A_DEPTH);
  localparam int B_ADDR_W = $clog2(B_DEPTH);
  localparam logic signed [SUM_W-1:0] SAT_HIGH = SUM_W'(32767);
  localparam logic signed [SUM_W-1:0] SAT_LOW = -SUM_W'(32768);

  typedef logic signed [TREE_SAMPLE_W-1:0] sample_t;

  typedef struct packed {
    logic [WORD_IDX_W-1:0] word;
    cor_tree_flight_t flight;
  } item_t;

  // Sequencer
  logic run_r;
  logic [RUN_W-1:0] read_r;
  logic [SRC_SLOT_W-1:0] slot_r;
  cor_tree_flight_t flight_r;
  cor_tree_flight_t head_flight;
  logic head_ready;
  logic head_stale;
  logic head_room;
  logic start;
  logic drop;
  logic [ROOT_LEVEL_W:0] root_reserved_r;
  logic root_pop;

  // Buffer ports
  logic a_wr_en;
  logic [A_ADDR_W-1:0] a_wr_addr;
  logic [AXI_DATA_W-1:0] a_wr_data;
  logic b_wr_en;
  logic [B_ADDR_W-1:0] b_wr_addr;
  logic [AXI_DATA_W-1:0] b_wr_data;
  logic a_rd_en;
  logic b_rd_en;
  logic [AXI_DATA_W-1:0] a_rd_data;
  logic [AXI_DATA_W-1:0] b_rd_data;

  // Word pipeline
  logic [STAGES-1:0] valid_r;
  item_t item_r[STAGES];
  item_t item_new;
  logic [WORD_SAMPLES-1:0][TREE_SAMPLE_W-1:0] b_cur_r;
  logic [WORD_SAMPLES-1:0][TREE_SAMPLE_W-1:0] b_prev_r;
  logic [WORD_SAMPLES-1:0][TREE_SAMPLE_W-1:0] a1_r;
  logic [WORD_SAMPLES-1:0][TREE_SAMPLE_W-1:0] a2_r;
  logic [WORD_SAMPLES-1:0][TREE_SAMPLE_W-1:0] a3_r;
  logic [COARSE_SAMPLES-1:0][TREE_SAMPLE_W-1:0] coarse_r;
  logic [WORD_SAMPLES-1:0][TREE_SAMPLE_W-1:0] b3_r;
  logic [WORD_SAMPLES-1:0][SUM_W-1:0] sum_r;
  logic [WORD_SAMPLES-1:0][TREE_SAMPLE_W-1:0] row_word_r;
  logic [WORD_SAMPLES-1:0] sat_r;
  logic [WORD_SAMPLES-1:0][TREE_SAMPLE_W-1:0] low_word_r;
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_r;
  logic group_valid_r;
  logic [INST_W-1:0] group_inst_r;
  logic root_push;
  logic root_ready;
  logic [ROOT_LEVEL_W-1:0] root_level;
  cor_tree_root_t root_new;
  logic [NUM_LANES-1:0][ACC_W-1:0] root_lanes;

  // Source buffers, written by memory beats ahead of leaf words
  assign o_leaf_wr_ready = !(i_mem_wr_valid && (i_mem_wr_side == i_leaf_wr_side));

  always_comb begin
    logic leaf_go;
    leaf_go = i_leaf_wr_valid && o_leaf_wr_ready;
    a_wr_en = (i_mem_wr_valid && !i_mem_wr_side) || (leaf_go && !i_leaf_wr_side);
    b_wr_en = (i_mem_wr_valid && i_mem_wr_side) || (leaf_go && i_leaf_wr_side);
    if (i_mem_wr_valid && !i_mem_wr_side) begin
      a_wr_addr = {i_mem_wr_slot, i_mem_wr_word[WORD_IDX_W-1:0]};
      a_wr_data = i_mem_wr_data;
    end else begin
      a_wr_addr = {i_leaf_wr_slot, i_leaf_wr_word[WORD_IDX_W-1:0]};
      a_wr_data = i_leaf_wr_data;
    end
    if (i_mem_wr_valid && i_mem_wr_side) begin
      b_wr_addr = {i_mem_wr_slot, i_mem_wr_word};
      b_wr_data = i_mem_wr_data;
    end else begin
      b_wr_addr = {i_leaf_wr_slot, i_leaf_wr_word};
      b_wr_data = i_leaf_wr_data;
    end
  end

  cor_ram_1r1w #(
      .DEPTH(A_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_buf_a (
      .clk(clk),
      .i_wr_en(a_wr_en),
      .i_wr_addr(a_wr_addr),
      .i_wr_data(a_wr_data),
      .i_rd_en(a_rd_en),
      .i_rd_addr({slot_r, WORD_IDX_W'(read_r - 1'b1)}),
      .o_rd_data(a_rd_data)
  );

  cor_ram_1r1w #(
      .DEPTH(B_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_buf_b (
      .clk(clk),
      .i_wr_en(b_wr_en),
      .i_wr_addr(b_wr_addr),
      .i_wr_data(b_wr_data),
      .i_rd_en(b_rd_en),
      .i_rd_addr({slot_r, SRC_WORD_W'(read_r)}),
      .o_rd_data(b_rd_data)
  );

  // Take the oldest entry once its sources are in and its output has room.
  // An entry of a killed instance is dropped with its table entry.
  assign head_flight = i_flight[i_order_slot];
  assign head_ready = i_order_valid && i_slot_ready[i_order_slot] && !run_r;
  assign head_stale = i_slot_stale[i_order_slot] || i_kill[head_flight.inst];
  assign head_room = head_flight.root ? (32'(root_reserved_r) + ROOT_ROWS <= ROOT_DEPTH) : i_write_room;
  assign drop = head_ready && head_stale;
  assign start = head_ready && !head_stale && head_room;
  assign o_order_ready = drop || start;
  assign o_write_start = start && !head_flight.root;

  // Read B words 0 to 8 and A words 0 to 7 one clock behind
  assign b_rd_en = run_r;
  assign a_rd_en = run_r && (read_r != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_r <= 1'b0;
      read_r <= '0;
      o_slot_free_valid <= 1'b0;
      o_drop_valid <= 1'b0;
    end else begin
      o_slot_free_valid <= drop || (run_r && read_r == RUN_W'(SRC_READ_WORDS - 1));
      o_drop_valid <= drop && !head_flight.root;
      if (start) begin
        run_r  <= 1'b1;
        read_r <= '0;
      end else if (run_r) begin
        read_r <= read_r + 1'b1;
        if (read_r == RUN_W'(SRC_READ_WORDS - 1)) begin
          run_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      slot_r   <= i_order_slot;
      flight_r <= head_flight;
    end
    o_slot_free <= drop ? i_order_slot : slot_r;
    o_drop_idx  <= head_flight.table_idx;
  end

  // Word pipeline: buffer read, capture, coarse shift, fine shift, add,
  // halve and clamp, output
  assign item_new = '{word: WORD_IDX_W'(read_r - 1'b1), flight: flight_r};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], a_rd_en};
    end
  end

  always_ff @(posedge clk) begin
    item_r[0] <= item_new;
    for (int s = 1; s < STAGES; s++) begin
      item_r[s] <= item_r[s-1];
    end
  end

  // Capture the buffer words, B one word ahead of A
  always_ff @(posedge clk) begin
    b_cur_r  <= b_rd_data;
    b_prev_r <= b_cur_r;
    a1_r     <= a_rd_data;
  end

  // Shift source B by its offset within the beat, in two steps
  always_ff @(posedge clk) begin
    logic [2*WORD_SAMPLES-1:0][TREE_SAMPLE_W-1:0] pair;
    logic [1:0] coarse;
    pair   = {b_cur_r, b_prev_r};
    coarse = item_r[1].flight.offset[WORD_OFFSET_W-1:3];
    for (int i = 0; i < COARSE_SAMPLES; i++) begin
      coarse_r[i] <= pair[{coarse, 3'd0}+6'(i)];
    end
    a2_r <= a1_r;
  end

  // Zero the samples before the stream's start
  always_ff @(posedge clk) begin
    logic [2:0] fine;
    fine = item_r[2].flight.offset[2:0];
    for (int i = 0; i < WORD_SAMPLES; i++) begin
      logic [ZERO_LIMIT_W-1:0] place;
      place = ZERO_LIMIT_W'({item_r[2].word, 5'd0}) + ZERO_LIMIT_W'(i);
      b3_r[i] <= (place < item_r[2].flight.zero_limit) ? '0 : coarse_r[6'(fine)+6'(i)];
    end
    a3_r <= a2_r;
  end

  // Add the sources
  always_ff @(posedge clk) begin
    for (int i = 0; i < WORD_SAMPLES; i++) begin
      sum_r[i] <= SUM_W'(sample_t'(a3_r[i])) + SUM_W'(sample_t'(b3_r[i]));
    end
  end

  // Halve with rounding up at one half, then clamp to 16 bits
  always_ff @(posedge clk) begin
    for (int i = 0; i < WORD_SAMPLES; i++) begin
      logic signed [  SUM_W:0] rounded;
      logic signed [SUM_W-1:0] value;
      rounded = (SUM_W + 1)'(signed'(sum_r[i])) + (SUM_W + 1)'(1);
      value   = item_r[4].flight.halve ? SUM_W'(rounded >>> 1) : signed'(sum_r[i]);
      if (value > SAT_HIGH) begin
        row_word_r[i] <= TREE_SAMPLE_W'(SAT_HIGH);
        sat_r[i] <= 1'b1;
      end else if (value < SAT_LOW) begin
        row_word_r[i] <= TREE_SAMPLE_W'(SAT_LOW);
        sat_r[i] <= 1'b1;
      end else begin
        row_word_r[i] <= TREE_SAMPLE_W'(value);
        sat_r[i] <= 1'b0;
      end
    end
  end

  // Report the job's last sums, formed at this stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_last_done <= 1'b0;
    end else begin
      o_last_done <= valid_r[4] && item_r[4].flight.last_of_job &&
          (item_r[4].word == WORD_IDX_W'(ROW_SLOT_BEATS - 1));
    end
  end

  always_ff @(posedge clk) begin
    o_last_seq <= item_r[4].flight.seq;
  end

  // Row writes, the burst's request with its first beat
  assign o_write_data_valid = valid_r[5] && !item_r[5].flight.root;
  assign o_write_data = row_word_r;
  assign o_write_req_valid = o_write_data_valid && (item_r[5].word == '0);
  assign o_write_req = '{
          addr: item_r[5].flight.dest_addr,
          inst: item_r[5].flight.inst,
          table_idx: item_r[5].flight.table_idx
      };

  // Root rows of two words each
  always_ff @(posedge clk) begin
    if (valid_r[5] && !item_r[5].word[0]) begin
      low_word_r <= row_word_r;
    end
  end

  assign root_push = valid_r[5] && item_r[5].flight.root && item_r[5].word[0];

  always_comb begin
    logic last_row;
    last_row = (item_r[5].word == WORD_IDX_W'(ROW_SLOT_BEATS - 1));
    root_new.inst = item_r[5].flight.inst;
    root_new.block = item_r[5].flight.block;
    root_new.trial = item_r[5].flight.trial;
    root_new.row = item_r[5].word[WORD_IDX_W-1:1];
    root_new.sweep = item_r[5].flight.sweep;
    root_new.last_of_job = last_row && item_r[5].flight.last_of_job;
    root_new.last_of_block = last_row && item_r[5].flight.last_of_job && item_r[5].flight.last_of_block;
    root_new.seq = item_r[5].flight.seq;
    root_new.stale = 1'b0;
    for (int l = 0; l < WORD_SAMPLES; l++) begin
      root_lanes[l] = ACC_W'(sample_t'(low_word_r[l]));
      root_lanes[l+WORD_SAMPLES] = ACC_W'(sample_t'(row_word_r[l]));
    end
    root_new.sum = root_lanes;
  end

  cor_fifo #(
      .WIDTH($bits(cor_tree_root_t)),
      .DEPTH(ROOT_DEPTH)
  ) u_roots (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(root_push),
      .o_ready(root_ready),
      .i_data(root_new),
      .o_valid(o_root_valid),
      .i_ready(i_root_ready),
      .o_data(o_root),
      .o_level(root_level)
  );

  // Root rows reserved at the entry's start and counted out at the pop
  assign root_pop = o_root_valid && i_root_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_reserved_r <= '0;
    end else begin
      root_reserved_r <= root_reserved_r + ((start && head_flight.root) ? (ROOT_LEVEL_W + 1)'(ROOT_ROWS) : '0) -
          (ROOT_LEVEL_W + 1)'(root_pop);
    end
  end

  assign o_quiet = !run_r && (valid_r == '0) && (root_reserved_r == '0);

  // Count the clamped samples in two steps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid_r <= 1'b0;
      o_sat_valid   <= 1'b0;
    end else begin
      group_valid_r <= valid_r[5] && (sat_r != '0);
      o_sat_valid   <= group_valid_r;
    end
  end

  always_ff @(posedge clk) begin
    logic [SAT_COUNT_W-1:0] total;
    for (int g = 0; g < GROUPS; g++) begin
      group_count_r[g] <= GROUP_COUNT_W'($countones(sat_r[g*GROUP_LANES+:GROUP_LANES]));
    end
    group_inst_r <= item_r[5].flight.inst;
    total = '0;
    for (int g = 0; g < GROUPS; g++) begin
      total = total + SAT_COUNT_W'(group_count_r[g]);
    end
    o_sat_count <= total;
    o_sat_inst  <= group_inst_r;
  end

`ifndef SYNTHESIS
  // Root rows always find their reserved room
  a_root_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && root_push |-> root_ready);
  a_root_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(root_reserved_r) <= ROOT_DEPTH && 32'(root_level) <= 32'(root_reserved_r));

  // Root handshake
  a_root_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && o_root_valid && !i_root_ready |=> o_root_valid && $stable(
      o_root
  ));

  // A slot is read only once all of its sources are in
  a_start_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && start |-> i_slot_ready[i_order_slot]);

  // A halved sum of two 16-bit values never clamps
  a_halved_no_clamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_r[5] && item_r[5].flight.halve |-> sat_r == '0);
`endif

endmodule
