// Tree executor row writes

module cor_dedisp_tree_write
  import cor_pkg::*;
  import cor_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Rows from the adder
    output logic o_room,
    input logic i_start,
    input logic i_req_valid,
    input cor_tree_write_t i_req,
    input logic i_data_valid,
    input logic [AXI_DATA_W-1:0] i_data,

    // Table entries of rows whose writes a kill cancelled
    input logic [TABLE_DEPTH-1:0] i_table_dead,

    // Memory write client
    output logic o_wr_req_valid,
    input logic i_wr_req_ready,
    output cor_mem_req_t o_wr_req,
    output logic o_wr_data_valid,
    input logic i_wr_data_ready,
    output logic [AXI_DATA_W-1:0] o_wr_data,
    input logic i_wr_resp_valid,
    input logic i_wr_resp_err,
    input logic i_wr_req_fault,
    input logic i_wr_req_pass,

    // Answered or refused writes leave the table
    output logic [TABLE_DEPTH-1:0] o_table_release,
    output logic [NUM_INST-1:0] o_fault
);

  localparam int DATA_DEPTH = 32;
  localparam int DATA_LEVEL_W = $clog2(DATA_DEPTH + 1);
  localparam int REQ_DEPTH = 4;
  localparam int REQ_LEVEL_W = $clog2(REQ_DEPTH + 1);
  localparam int ROWS_HELD = DATA_DEPTH / ROW_SLOT_BEATS;
  localparam int BEAT_W = $clog2(ROW_SLOT_BEATS);

  typedef struct packed {
    logic [INST_W-1:0] inst;
    logic [TABLE_IDX_W-1:0] table_idx;
  } answer_t;

  logic [DATA_LEVEL_W:0] data_reserved_r;
  logic [REQ_LEVEL_W:0] req_reserved_r;
  logic data_ready;
  logic req_ready;
  logic req_fifo_valid;
  cor_tree_write_t req_head;
  logic req_take;
  answer_t req_answer;
  logic req_dead;
  logic req_drop;
  logic fate_ready;
  logic fate_valid;
  logic fate_send;
  logic data_valid;
  logic data_pop;
  logic [BEAT_W-1:0] beat_r;
  logic decide_ready;
  logic decide_valid;
  answer_t decide_head;
  logic answer_ready;
  logic answer_valid;
  answer_t answer_head;

  // Room for a whole row and its request, reserved at the row's start
  assign o_room = (32'(data_reserved_r) + ROW_SLOT_BEATS <= DATA_DEPTH) && (32'(req_reserved_r) < REQ_DEPTH);
  assign req_take = o_wr_req_valid && i_wr_req_ready;

  // A row whose table entry a kill cancelled is dropped before its request
  // is handed on, and its beats are dropped in turn. A request handed on
  // before the kill keeps its data, which the memory manager takes.
  assign req_dead = i_table_dead[req_head.table_idx];
  assign req_drop = req_fifo_valid && req_dead;
  assign req_answer = '{inst: req_head.inst, table_idx: req_head.table_idx};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_reserved_r <= '0;
      req_reserved_r  <= '0;
    end else begin
      data_reserved_r <= data_reserved_r + (i_start ? (DATA_LEVEL_W + 1)'(ROW_SLOT_BEATS) : '0) -
          (DATA_LEVEL_W + 1)'(data_pop);
      req_reserved_r <= req_reserved_r + (REQ_LEVEL_W + 1)'(i_start) -
          (REQ_LEVEL_W + 1)'(req_take || req_drop);
    end
  end

  // Requests and data in row order
  cor_fifo #(
      .WIDTH($bits(cor_tree_write_t)),
      .DEPTH(REQ_DEPTH)
  ) u_req (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(i_req_valid),
      .o_ready(req_ready),
      .i_data(i_req),
      .o_valid(req_fifo_valid),
      .i_ready(req_take || req_drop),
      .o_data(req_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_level()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_wr_req_valid = req_fifo_valid && !req_dead;
  assign o_wr_req = '{
          addr: req_head.addr,
          len: AXI_LEN_W'(ROW_SLOT_BEATS - 1),
          owner: cor_owner_e'({1'b0, req_head.inst})
      };

  cor_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(DATA_DEPTH)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(i_data_valid),
      .o_ready(data_ready),
      .i_data(i_data),
      .o_valid(data_valid),
      .i_ready(data_pop),
      .o_data(o_wr_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_level()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Fate of each row in row order, sent or dropped, decided at its request
  cor_fifo #(
      .WIDTH(1),
      .DEPTH(ROWS_HELD)
  ) u_fate (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(req_take || req_drop),
      .o_ready(fate_ready),
      .i_data(req_take),
      .o_valid(fate_valid),
      .i_ready(data_pop && (beat_r == BEAT_W'(ROW_SLOT_BEATS - 1))),
      .o_data(fate_send),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_level()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Offer the beats of a sent row, drop those of a dropped row
  assign o_wr_data_valid = data_valid && fate_valid && fate_send;
  assign data_pop = data_valid && fate_valid && (fate_send ? i_wr_data_ready : 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_r <= '0;
    end else if (data_pop) begin
      beat_r <= beat_r + 1'b1;
    end
  end

  // Writes waiting for the window check, then for their response
  cor_fifo #(
      .WIDTH($bits(answer_t)),
      .DEPTH(TABLE_DEPTH)
  ) u_decide (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(req_take),
      .o_ready(decide_ready),
      .i_data(req_answer),
      .o_valid(decide_valid),
      .i_ready(i_wr_req_pass || i_wr_req_fault),
      .o_data(decide_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_level()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  cor_fifo #(
      .WIDTH($bits(answer_t)),
      .DEPTH(TABLE_DEPTH)
  ) u_answer (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(i_wr_req_pass),
      .o_ready(answer_ready),
      .i_data(decide_head),
      .o_valid(answer_valid),
      .i_ready(i_wr_resp_valid),
      .o_data(answer_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_level()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Free the table entry at the response or the refusal, and fault the
  // instance of a refused burst or an error response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_table_release <= '0;
      o_fault <= '0;
    end else begin
      o_table_release <= '0;
      o_fault <= '0;
      if (req_drop) begin
        o_table_release[req_head.table_idx] <= 1'b1;
      end
      if (i_wr_req_fault) begin
        o_table_release[decide_head.table_idx] <= 1'b1;
        o_fault[decide_head.inst] <= 1'b1;
      end
      if (i_wr_resp_valid) begin
        o_table_release[answer_head.table_idx] <= 1'b1;
        if (i_wr_resp_err) begin
          o_fault[answer_head.inst] <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Queues never overflow
  a_req_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_req_valid |-> req_ready);
  a_data_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_data_valid |-> data_ready);
  a_decide_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && req_take |-> decide_ready);
  a_answer_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_wr_req_pass |-> answer_ready);
  a_start_room :
  assert property (@(posedge clk) disable iff (!rst_n) i_start |-> o_room);

  // Every decision and response has its write
  a_decision_known :
  assert property (@(posedge clk) disable iff (!rst_n) (i_wr_req_pass || i_wr_req_fault) |-> decide_valid);
  a_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) !(i_wr_req_pass && i_wr_req_fault));
  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) i_wr_resp_valid |-> answer_valid);

  // A refused write leaves the table and faults its instance, and an
  // answered one leaves the table
  a_refuse_release :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_wr_req_fault |=> o_table_release[$past(
      decide_head.table_idx
  )] && o_fault[$past(
      decide_head.inst
  )]);
  a_answer_release :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_wr_resp_valid |=> o_table_release[$past(
      answer_head.table_idx
  )]);

  a_fate_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (req_take || req_drop) |-> fate_ready);

  // Request held until taken, or dropped once its row is cancelled
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && o_wr_req_valid && !i_wr_req_ready |=> req_drop || (o_wr_req_valid && $stable(
      o_wr_req
  )));

  // No request of a cancelled row is handed on
  a_no_dead_write :
  assert property (@(posedge clk) disable iff (!rst_n) o_wr_req_valid |-> !i_table_dead[req_head.table_idx]);

  // Data only follows a request handed on
  a_data_sent_row :
  assert property (@(posedge clk) disable iff (!rst_n) i_wr_data_ready |-> o_wr_data_valid);
  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && o_wr_data_valid && !i_wr_data_ready |=> o_wr_data_valid && $stable(
      o_wr_data
  ));
`endif

endmodule
