// Tree leaf copies from the window buffer

module cor_dedisp_tree_leaf
  import cor_pkg::*;
  import cor_dedisp_pkg::*;
  import cor_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Leaf copies in issue order
    input logic i_copy_valid,
    output logic o_copy_ready,
    input cor_tree_leaf_copy_t i_copy,
    input logic [SRC_SLOTS-1:0] i_slot_stale,
    input logic [1:0] i_leaf_loaded,

    // Window buffer reads
    output logic o_win_rd_en,
    output logic o_win_rd_half,
    output logic [WIN_BANKS-1:0][WIN_DEPTH_W-1:0] o_win_rd_addr,
    output logic [1:0] o_win_rd_lane,
    input logic [WIN_BANKS-1:0][UNIT_BITS-1:0] i_win_rd_data,

    // Source buffer writes
    output logic o_buf_wr_valid,
    input logic i_buf_wr_ready,
    output logic o_buf_wr_side,
    output logic [SRC_SLOT_W-1:0] o_buf_wr_slot,
    output logic [SRC_WORD_W-1:0] o_buf_wr_word,
    output logic [AXI_DATA_W-1:0] o_buf_wr_data,

    // Finished copies
    output logic o_copy_done_valid,
    output logic [SRC_SLOT_W-1:0] o_copy_done_slot,
    output logic o_copy_done_half
);

  localparam int SKID_DEPTH = 8;
  localparam int SKID_LEVEL_W = $clog2(SKID_DEPTH + 1);
  localparam int STAGES = 4;
  localparam int ORDER_UNITS = 3;
  localparam int WORD_W = $clog2(ROW_SLOT_BEATS);

  typedef struct packed {
    logic side;
    logic [SRC_SLOT_W-1:0] slot;
    logic [WORD_W-1:0] word;
    logic last;
    logic half;
    logic [3:0] offset;
    logic [WIN_BANK_W-1:0] first_bank;
  } item_t;

  typedef struct packed {
    logic side;
    logic [SRC_SLOT_W-1:0] slot;
    logic [WORD_W-1:0] word;
    logic last;
    logic half;
    logic [WORD_SAMPLES-1:0][SAMPLE_W-1:0] data;
  } skid_t;

  logic active_r;
  cor_tree_leaf_copy_t copy_r;
  logic [WORD_W-1:0] word_r;
  logic take;
  logic skip;
  logic close;
  logic issue;
  logic [LEAF_POS_W-1:0] pos;
  logic [UNIT_W-1:0] first_unit;
  logic [STAGES-1:0] valid_r;
  item_t item_r[STAGES];
  logic [$clog2(STAGES+1)-1:0] inflight;
  logic [WIN_BANKS-1:0][UNIT_BITS-1:0] win_r;
  logic [ORDER_UNITS*TILE_SAMPLES-1:0][SAMPLE_W-1:0] ordered_r;
  logic [WORD_SAMPLES-1:0][SAMPLE_W-1:0] samples;
  logic [WORD_SAMPLES-1:0][TREE_SAMPLE_W-1:0] extended;
  logic skid_push;
  logic skid_ready;
  logic skid_valid;
  skid_t skid_in;
  skid_t skid_out;
  logic [SKID_LEVEL_W-1:0] skid_level;
  logic skid_pop;
  logic done_from_skid;

  // Take the next copy, or close a copy of a killed entry at once
  assign done_from_skid = skid_pop && skid_out.last;
  assign take = i_copy_valid && !active_r && !done_from_skid;
  assign skip = take && i_slot_stale[i_copy.slot];
  assign o_copy_ready = take;

  // Close a taken copy whose entry was killed while its half is not loaded.
  // The half's load may have been withdrawn at the kill, so it would never
  // fill. No word of the copy has been read yet, so nothing is in flight.
  assign close = active_r && i_slot_stale[copy_r.slot] && !i_leaf_loaded[copy_r.half] && !done_from_skid;

  // Read one word per clock while the half is loaded and the skid has room
  always_comb begin
    inflight = '0;
    for (int s = 0; s < STAGES; s++) begin
      inflight = inflight + valid_r[s];
    end
  end

  assign issue = active_r && i_leaf_loaded[copy_r.half] &&
      (32'(skid_level) + 32'(inflight) < SKID_DEPTH);
  assign pos = copy_r.start + (LEAF_POS_W'(word_r) << WORD_OFFSET_W);
  assign first_unit = pos[LEAF_POS_W-1:4];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_r <= 1'b0;
      word_r   <= '0;
    end else begin
      if (take && !skip) begin
        active_r <= 1'b1;
        word_r   <= '0;
      end else if (close) begin
        active_r <= 1'b0;
      end else if (issue) begin
        word_r <= word_r + 1'b1;
        if (word_r == WORD_W'(ROW_SLOT_BEATS - 1)) begin
          active_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      copy_r <= i_copy;
    end
  end

  // Window addresses of the eight units from the word's first unit on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      o_win_rd_half <= copy_r.half;
      o_win_rd_lane <= copy_r.chan[1:0];
      for (int b = 0; b < WIN_BANKS; b++) begin
        logic [WIN_BANK_W-1:0] step;
        logic [UNIT_W-WIN_BANK_W-1:0] unit_row;
        step = WIN_BANK_W'(b) - first_unit[WIN_BANK_W-1:0];
        unit_row = (UNIT_W - WIN_BANK_W)'((first_unit + UNIT_W'(step)) >> WIN_BANK_W);
        o_win_rd_addr[b] <= {copy_r.chan[4:2], unit_row};
      end
    end
    item_r[0] <= '{
        side: copy_r.side,
        slot: copy_r.slot,
        word: word_r,
        last: (word_r == WORD_W'(ROW_SLOT_BEATS - 1)),
        half: copy_r.half,
        offset: pos[3:0],
        first_bank: first_unit[WIN_BANK_W-1:0]
    };
    for (int s = 1; s < STAGES; s++) begin
      item_r[s] <= item_r[s-1];
    end
  end

  assign o_win_rd_en = valid_r[0];

  // Capture the units, order them from the first and pick the word's samples
  always_ff @(posedge clk) begin
    win_r <= i_win_rd_data;
    for (int k = 0; k < ORDER_UNITS; k++) begin
      ordered_r[k*TILE_SAMPLES+:TILE_SAMPLES] <= win_r[WIN_BANK_W'(item_r[2].first_bank + WIN_BANK_W'(k))];
    end
  end

  always_comb begin
    for (int i = 0; i < WORD_SAMPLES; i++) begin
      samples[i] = ordered_r[6'(item_r[3].offset)+6'(i)];
    end
  end

  assign skid_push = valid_r[3];
  assign skid_in = '{
          side: item_r[3].side,
          slot: item_r[3].slot,
          word: item_r[3].word,
          last: item_r[3].last,
          half: item_r[3].half,
          data: samples
      };

  cor_fifo #(
      .WIDTH($bits(skid_t)),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(skid_push),
      .o_ready(skid_ready),
      .i_data(skid_in),
      .o_valid(skid_valid),
      .i_ready(i_buf_wr_ready),
      .o_data(skid_out),
      .o_level(skid_level)
  );

  assign skid_pop = skid_valid && i_buf_wr_ready;
  assign o_buf_wr_valid = skid_valid;
  assign o_buf_wr_side = skid_out.side;
  assign o_buf_wr_slot = skid_out.slot;
  assign o_buf_wr_word = SRC_WORD_W'(skid_out.word);
  // Widen the samples to 16 bits after the skid, which keeps it narrow
  always_comb begin
    for (int i = 0; i < WORD_SAMPLES; i++) begin
      extended[i] = TREE_SAMPLE_W'(signed'(skid_out.data[i]));
    end
  end

  assign o_buf_wr_data = extended;

  // Report a copy done at its last write, or at once when skipped or closed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_copy_done_valid <= 1'b0;
    end else begin
      o_copy_done_valid <= done_from_skid || skip || close;
    end
  end

  always_ff @(posedge clk) begin
    if (done_from_skid) begin
      o_copy_done_slot <= skid_out.slot;
      o_copy_done_half <= skid_out.half;
    end else if (close) begin
      o_copy_done_slot <= copy_r.slot;
      o_copy_done_half <= copy_r.half;
    end else begin
      o_copy_done_slot <= i_copy.slot;
      o_copy_done_half <= i_copy.half;
    end
  end

`ifndef SYNTHESIS
  // The skid never overflows
  a_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && skid_push |-> skid_ready);

  // Reads only from a loaded half
  a_read_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> i_leaf_loaded[copy_r.half]);

  // A copy waiting for its half has read nothing, so a close leaves no word
  // in flight
  a_wait_unread :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_r && !i_leaf_loaded[copy_r.half] |-> word_r == '0);

  // A copy of a killed entry waits at most two clocks for a half that is
  // not loaded, the second only behind the last word of the copy before
  logic stale_wait;
  assign stale_wait = active_r && i_slot_stale[copy_r.slot] && !i_leaf_loaded[copy_r.half];

  a_stale_copy_closes :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && stale_wait ##1 stale_wait |=> !stale_wait);

  // One copy reported done per clock
  a_done_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({done_from_skid, skip, close}));
`endif

endmodule
