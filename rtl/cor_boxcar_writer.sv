// Boxcar record write-back

module cor_boxcar_writer
  import cor_pkg::*;
  import cor_boxcar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only N_f and the window base are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_inst_cfg_t i_inst_cfg[NUM_INST],
    /* verilator lint_on UNUSEDSIGNAL */
    input cor_mode_e i_mode,

    // Write-back beats from the boxcar
    input logic i_wb_valid,
    output logic o_wb_ready,
    input cor_box_wb_t i_wb,
    input logic [WB_RECORDS_W-1:0] i_wb_records,

    // Records checked out by the prefetch
    input logic i_take,
    input logic [INST_W-1:0] i_take_inst,
    input logic [DM_W-1:0] i_take_dm,
    input logic [NUM_INST-1:0] i_inst_restart,
    output logic [TABLE_DEPTH-1:0] o_busy,
    output logic [INST_W-1:0] o_busy_inst[TABLE_DEPTH],
    output logic [DM_W-1:0] o_busy_dm[TABLE_DEPTH],
    output logic o_table_full,

    // Memory write client
    output logic o_wr_req_valid,
    input logic i_wr_req_ready,
    output cor_mem_req_t o_wr_req,
    output logic o_wr_data_valid,
    input logic i_wr_data_ready,
    output logic [AXI_DATA_W-1:0] o_wr_data,
    input logic i_wr_resp_valid,
    // An error response faults the instance elsewhere, the record is done either way
    /* verilator lint_off UNUSEDSIGNAL */
    input logic i_wr_resp_err,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_wr_req_fault
);

  localparam int COUNT_W = 6;

  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_FIRST,
    ISSUE_SECOND,
    ISSUE_SKIP
  } cor_issue_e;

  // Checked-out records in take order, each handled (issued or skipped) and
  // then resolved in that order
  logic [INST_W-1:0] table_inst_r[TABLE_DEPTH];
  logic [DM_W-1:0] table_dm_r[TABLE_DEPTH];
  logic [1:0] table_left_r[TABLE_DEPTH];
  logic [TABLE_DEPTH-1:0] table_drop_r;
  logic [TABLE_W-1:0] head_r;
  logic [TABLE_W-1:0] tail_r;
  logic [TABLE_W:0] count_r;
  logic [TABLE_W-1:0] issue_ptr_r;
  logic [TABLE_W:0] issued_r;
  logic [TABLE_W-1:0] res_ptr_r;
  logic [TABLE_W:0] resolved_r;
  logic table_pop;
  logic [TABLE_DEPTH-1:0] unhandled;

  // Burst resolution
  logic [COUNT_W-1:0] taken_r;
  logic [COUNT_W-1:0] arrived_r;
  logic [COUNT_W-1:0] applied_r;
  logic [COUNT_W-1:0] fence_r;
  logic [COUNT_W-1:0] refused_r;
  logic fence_open;
  logic res_waiting;
  logic res_advance;
  logic res_apply;

  // Burst issue
  cor_issue_e issue_r;
  logic [AXI_ADDR_W-1:0] issue_addr_r;
  logic [REC_BEAT_W-1:0] first_beats_r;
  logic [REC_BEAT_W-1:0] issue_beats;
  logic [WB_RECORDS_W-1:0] pending_r;
  logic [3:0] owed_r;
  logic record_ready;
  logic drop_next;
  logic start_issue;
  logic start_skip;
  logic req_taken;
  logic beat_pulled;
  logic beat_skipped;

  // Live, unresolved and unhandled entries
  always_comb begin
    for (int index = 0; index < TABLE_DEPTH; index++) begin
      logic [TABLE_W-1:0] offset;
      logic [  TABLE_W:0] age;
      // Subtract at the pointer width so that the distance wraps
      offset = TABLE_W'(index) - head_r;
      age = {1'b0, offset};
      o_busy[index] = (age < count_r) && (age >= resolved_r);
      unhandled[index] = (age < count_r) && (age >= issued_r);
      o_busy_inst[index] = table_inst_r[index];
      o_busy_dm[index] = table_dm_r[index];
    end
  end

  assign o_table_full = (count_r == (TABLE_W + 1)'(TABLE_DEPTH));
  assign table_pop = (resolved_r != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_take) tail_r <= tail_r + 1'b1;
      if (table_pop) head_r <= head_r + 1'b1;
      count_r <= count_r + (TABLE_W + 1)'(i_take) - (TABLE_W + 1)'(table_pop);
    end
  end

  // Records of a restarted instance that are not yet handled are dropped
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_drop_r <= '0;
    end else begin
      for (int index = 0; index < TABLE_DEPTH; index++) begin
        if (unhandled[index] && i_inst_restart[table_inst_r[index]]) table_drop_r[index] <= 1'b1;
      end
      if (i_take) table_drop_r[tail_r] <= i_inst_restart[i_take_inst];
    end
  end

  // A refusal cannot be matched to its burst, because the memory manager does
  // not say which one it was. Every burst taken before the refusal is held
  // until all of them that were issued have answered, then the refused ones
  // are counted as answered, so no record is freed before its write lands.
  assign fence_open = (refused_r != '0) && (arrived_r + refused_r == fence_r);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_r   <= '0;
      arrived_r <= '0;
      applied_r <= '0;
      fence_r   <= '0;
      refused_r <= '0;
    end else begin
      taken_r   <= taken_r + COUNT_W'(req_taken);
      arrived_r <= arrived_r + COUNT_W'(i_wr_resp_valid) + (fence_open ? refused_r : '0);
      refused_r <= (fence_open ? '0 : refused_r) + COUNT_W'(i_wr_req_fault);
      if (i_wr_req_fault) fence_r <= taken_r;
      applied_r <= applied_r + COUNT_W'(res_apply);
    end
  end

  // Resolve the oldest handled entry, one burst or one skipped entry per clock
  assign res_waiting = (resolved_r < issued_r);
  assign res_advance = res_waiting && (table_left_r[res_ptr_r] == '0);
  assign res_apply   = res_waiting && !res_advance && (arrived_r != applied_r);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_ptr_r  <= '0;
      resolved_r <= '0;
    end else begin
      if (res_advance) res_ptr_r <= res_ptr_r + 1'b1;
      resolved_r <= resolved_r + (TABLE_W + 1)'(res_advance) - (TABLE_W + 1)'(table_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (i_take) begin
      table_inst_r[tail_r] <= i_take_inst;
      table_dm_r[tail_r] <= i_take_dm;
      table_left_r[tail_r] <= (record_first_beats(
          i_take_dm
      ) == REC_BEAT_W'(RECORD_BEATS)) ? 2'd1 : 2'd2;
    end
    if (start_skip) begin
      table_left_r[issue_ptr_r] <= '0;
    end
    if (res_apply) begin
      table_left_r[res_ptr_r] <= table_left_r[res_ptr_r] - 1'b1;
    end
  end

  // Handle the next record once it is wholly buffered and the one before it
  // has left the buffer, then its drop mark is at the buffer head
  assign record_ready = (issue_r == ISSUE_IDLE) && (issued_r < count_r) && (pending_r == '0) &&
      (i_wb_records != '0);
  assign drop_next = table_drop_r[issue_ptr_r] || i_inst_restart[table_inst_r[issue_ptr_r]] || i_wb.drop;
  assign start_issue = record_ready && !drop_next;
  assign start_skip = record_ready && drop_next;
  assign issue_beats = (issue_r == ISSUE_FIRST) ? first_beats_r : REC_BEAT_W'(RECORD_BEATS) - first_beats_r;
  assign o_wr_req_valid = (issue_r == ISSUE_FIRST) || (issue_r == ISSUE_SECOND);
  assign o_wr_req.addr = issue_addr_r;
  assign o_wr_req.len = AXI_LEN_W'(issue_beats - 1'b1);
  assign req_taken = o_wr_req_valid && i_wr_req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_r <= ISSUE_IDLE;
      issue_ptr_r <= '0;
      issued_r <= '0;
    end else begin
      unique case (issue_r)
        ISSUE_IDLE: begin
          if (start_issue) issue_r <= ISSUE_FIRST;
          if (start_skip) issue_r <= ISSUE_SKIP;
        end
        ISSUE_FIRST: begin
          if (req_taken)
            issue_r <= (first_beats_r == REC_BEAT_W'(RECORD_BEATS)) ? ISSUE_IDLE : ISSUE_SECOND;
        end
        ISSUE_SECOND: if (req_taken) issue_r <= ISSUE_IDLE;
        ISSUE_SKIP: if (beat_skipped && i_wb.last) issue_r <= ISSUE_IDLE;
        default: issue_r <= ISSUE_IDLE;
      endcase
      if (start_issue || start_skip) issue_ptr_r <= issue_ptr_r + 1'b1;
      issued_r <= issued_r + (TABLE_W + 1)'(start_issue || start_skip) - (TABLE_W + 1)'(table_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (start_issue) begin
      issue_addr_r <= record_addr(
          i_inst_cfg[table_inst_r[issue_ptr_r]].window.base,
          CHAN_TABLE[{
            i_mode, i_inst_cfg[table_inst_r[issue_ptr_r]].nf
          }],
          table_dm_r[issue_ptr_r]
      );
      first_beats_r <= record_first_beats(table_dm_r[issue_ptr_r]);
      o_wr_req.owner <= cor_owner_e'(table_inst_r[issue_ptr_r]);
    end else if (req_taken) begin
      issue_addr_r <= issue_addr_r + AXI_ADDR_W'(first_beats_r) * AXI_ADDR_W'(BEAT_BYTES);
    end
  end

  // Beats owed to the memory manager for taken bursts, or dropped
  assign o_wr_data_valid = i_wb_valid && (owed_r != '0);
  assign o_wr_data = i_wb.data;
  assign beat_skipped = (issue_r == ISSUE_SKIP) && i_wb_valid;
  assign o_wb_ready = (i_wr_data_ready && (owed_r != '0)) || (issue_r == ISSUE_SKIP);
  assign beat_pulled = o_wr_data_valid && i_wr_data_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_r <= '0;
      pending_r <= '0;
    end else begin
      owed_r <= owed_r + (req_taken ? 4'(issue_beats) : '0) - 4'(beat_pulled);
      pending_r <= pending_r + WB_RECORDS_W'(start_issue) - WB_RECORDS_W'(beat_pulled && i_wb.last);
    end
  end

`ifndef SYNTHESIS
  // Requests hold until taken
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ));

  // Answers never outrun the bursts taken
  a_answers_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      COUNT_W'(taken_r - arrived_r) <= COUNT_W'(2 * TABLE_DEPTH));
  a_apply_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      COUNT_W'(arrived_r - applied_r) <= COUNT_W'(2 * TABLE_DEPTH));

  // Table bounds, and a take only with room
  a_take_room :
  assert property (@(posedge clk) disable iff (!rst_n) i_take |-> !o_table_full);
  a_table_order :
  assert property (@(posedge clk) disable iff (!rst_n) resolved_r <= issued_r && issued_r <= count_r);

  // Owed beats stay with the record being issued
  a_owed_record :
  assert property (@(posedge clk) disable iff (!rst_n) owed_r != '0 |-> pending_r != '0);

  // Write-back beats leave in the order their records were checked out
  a_beat_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_pulled |-> i_wb.inst == table_inst_r[issue_ptr_r - 1'b1] &&
                      i_wb.dm == table_dm_r[issue_ptr_r - 1'b1]);
  a_skip_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_skipped |-> i_wb.inst == table_inst_r[issue_ptr_r - 1'b1] &&
                       i_wb.dm == table_dm_r[issue_ptr_r - 1'b1]);
`endif

endmodule
