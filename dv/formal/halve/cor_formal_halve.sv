// Halved tree sum proof wrapper

module cor_formal_halve
  import cor_pkg::*;
  import cor_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_mem_wr_valid,
    input logic i_mem_wr_side,
    input logic [SRC_SLOT_W-1:0] i_mem_wr_slot,
    input logic [SRC_WORD_W-1:0] i_mem_wr_word,
    input logic [AXI_DATA_W-1:0] i_mem_wr_data,
    input logic i_leaf_wr_valid,
    input logic i_leaf_wr_side,
    input logic [SRC_SLOT_W-1:0] i_leaf_wr_slot,
    input logic [SRC_WORD_W-1:0] i_leaf_wr_word,
    input logic [AXI_DATA_W-1:0] i_leaf_wr_data,
    input logic i_order_valid,
    input logic [SRC_SLOT_W-1:0] i_order_slot,
    input logic [SRC_SLOTS-1:0] i_slot_ready,
    input logic [SRC_SLOTS-1:0] i_slot_stale,
    input cor_tree_flight_t i_flight[SRC_SLOTS],
    input logic [NUM_INST-1:0] i_kill,
    input logic i_write_room,
    input logic i_root_ready
);

  localparam int OUT_STAGE = 5;
  localparam logic [TREE_SAMPLE_W-1:0] SAMPLE_MAX = {1'b0, {(TREE_SAMPLE_W - 1) {1'b1}}};
  localparam logic [TREE_SAMPLE_W-1:0] SAMPLE_MIN = {1'b1, {(TREE_SAMPLE_W - 1) {1'b0}}};

  logic leaf_wr_ready;
  logic order_ready;
  logic slot_free_valid;
  logic [SRC_SLOT_W-1:0] slot_free;
  logic drop_valid;
  logic [TABLE_IDX_W-1:0] drop_idx;
  logic write_start;
  logic write_req_valid;
  cor_tree_write_t write_req;
  logic write_data_valid;
  logic [AXI_DATA_W-1:0] write_data;
  logic root_valid;
  cor_tree_root_t root;
  logic last_done;
  logic [JOB_SEQ_W-1:0] last_seq;
  logic sat_valid;
  logic [INST_W-1:0] sat_inst;
  logic [SAT_COUNT_W-1:0] sat_count;
  logic quiet;

  cor_dedisp_tree_add u_add (
      .clk(clk),
      .rst_n(rst_n),
      .i_mem_wr_valid(i_mem_wr_valid),
      .i_mem_wr_side(i_mem_wr_side),
      .i_mem_wr_slot(i_mem_wr_slot),
      .i_mem_wr_word(i_mem_wr_word),
      .i_mem_wr_data(i_mem_wr_data),
      .i_leaf_wr_valid(i_leaf_wr_valid),
      .o_leaf_wr_ready(leaf_wr_ready),
      .i_leaf_wr_side(i_leaf_wr_side),
      .i_leaf_wr_slot(i_leaf_wr_slot),
      .i_leaf_wr_word(i_leaf_wr_word),
      .i_leaf_wr_data(i_leaf_wr_data),
      .i_order_valid(i_order_valid),
      .o_order_ready(order_ready),
      .i_order_slot(i_order_slot),
      .i_slot_ready(i_slot_ready),
      .i_slot_stale(i_slot_stale),
      .i_flight(i_flight),
      .o_slot_free_valid(slot_free_valid),
      .o_slot_free(slot_free),
      .i_kill(i_kill),
      .o_drop_valid(drop_valid),
      .o_drop_idx(drop_idx),
      .i_write_room(i_write_room),
      .o_write_start(write_start),
      .o_write_req_valid(write_req_valid),
      .o_write_req(write_req),
      .o_write_data_valid(write_data_valid),
      .o_write_data(write_data),
      .o_root_valid(root_valid),
      .i_root_ready(i_root_ready),
      .o_root(root),
      .o_last_done(last_done),
      .o_last_seq(last_seq),
      .o_sat_valid(sat_valid),
      .o_sat_inst(sat_inst),
      .o_sat_count(sat_count),
      .o_quiet(quiet)
  );

  // Start in reset
  logic started;
  logic live;

  cor_formal_start u_start (
      .clk(clk),
      .rst_n(rst_n),
      .o_started(started),
      .o_live(live)
  );

  // Words leaving the clamp stage
  logic out_valid;
  logic out_halved;

  assign out_valid  = u_add.valid_r[OUT_STAGE];
  assign out_halved = out_valid && u_add.item_r[OUT_STAGE].flight.halve;

  // A halved word never clamps
  always_comb begin
    if (rst_n && live && out_halved) begin
      c_halved_no_clamp : assert (u_add.sat_r == '0);
    end
  end

  // Cases the cover run must reach: halved words at both ends of the range,
  // and a plain sum that clamps, which shows that the sources are free
  always_comb begin
    if (rst_n && live) begin
      v_halved_high : cover (out_halved && u_add.row_word_r[0] == SAMPLE_MAX);
      v_halved_low : cover (out_halved && u_add.row_word_r[0] == SAMPLE_MIN);
      v_plain_clamp : cover (out_valid && !out_halved && u_add.sat_r[0]);
    end
  end

endmodule
