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

  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_FIRST,
    ISSUE_SECOND
  } cor_issue_e;

  // Checked-out records, in the order of their write-backs
  logic [INST_W-1:0] table_inst_r[TABLE_DEPTH];
  logic [DM_W-1:0] table_dm_r[TABLE_DEPTH];
  logic [1:0] table_left_r[TABLE_DEPTH];
  logic [TABLE_W-1:0] head_r;
  logic [TABLE_W-1:0] tail_r;
  logic [TABLE_W:0] count_r;
  logic [TABLE_W-1:0] next_head;
  logic table_pop;
  logic [TABLE_W-1:0] target;
  logic [1:0] resolved;

  // Burst issue
  cor_issue_e issue_r;
  logic [TABLE_W-1:0] issue_ptr_r;
  logic [TABLE_W:0] issued_r;
  logic [AXI_ADDR_W-1:0] issue_addr_r;
  logic [REC_BEAT_W-1:0] first_beats_r;
  logic [REC_BEAT_W-1:0] issue_beats;
  logic [WB_RECORDS_W-1:0] pending_r;
  logic [3:0] owed_r;
  logic start_issue;
  logic req_taken;
  logic beat_pulled;

  // Live entries
  always_comb begin
    for (int index = 0; index < TABLE_DEPTH; index++) begin
      logic [TABLE_W:0] age;
      age = (TABLE_W + 1)'(TABLE_W'(index) - head_r);
      o_busy[index] = age < count_r;
      o_busy_inst[index] = table_inst_r[index];
      o_busy_dm[index] = table_dm_r[index];
    end
  end

  assign o_table_full = (count_r == (TABLE_W + 1)'(TABLE_DEPTH));
  assign next_head = head_r + 1'b1;

  // A response or a refusal resolves one burst of the oldest unresolved record
  assign resolved = 2'(i_wr_resp_valid) + 2'(i_wr_req_fault);
  assign target = (table_left_r[head_r] == '0) ? next_head : head_r;
  assign table_pop = (count_r != '0) && (table_left_r[head_r] == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_take) tail_r <= tail_r + 1'b1;
      if (table_pop) head_r <= next_head;
      count_r <= count_r + (TABLE_W + 1)'(i_take) - (TABLE_W + 1)'(table_pop);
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
    if (resolved != '0) begin
      if (resolved <= table_left_r[target]) begin
        table_left_r[target] <= table_left_r[target] - resolved;
      end else begin
        table_left_r[target] <= '0;
        table_left_r[target+1'b1] <= table_left_r[target+1'b1] - (resolved - table_left_r[target]);
      end
    end
  end

  // Request the next record once it is wholly buffered
  assign start_issue = (issue_r == ISSUE_IDLE) && (i_wb_records > pending_r) && (issued_r < count_r);
  assign issue_beats = (issue_r == ISSUE_FIRST) ? first_beats_r : REC_BEAT_W'(RECORD_BEATS) - first_beats_r;
  assign o_wr_req_valid = (issue_r != ISSUE_IDLE);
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
        ISSUE_IDLE: if (start_issue) issue_r <= ISSUE_FIRST;
        ISSUE_FIRST: begin
          if (req_taken)
            issue_r <= (first_beats_r == REC_BEAT_W'(RECORD_BEATS)) ? ISSUE_IDLE : ISSUE_SECOND;
        end
        ISSUE_SECOND: if (req_taken) issue_r <= ISSUE_IDLE;
        default: issue_r <= ISSUE_IDLE;
      endcase
      if (start_issue) issue_ptr_r <= issue_ptr_r + 1'b1;
      issued_r <= issued_r + (TABLE_W + 1)'(start_issue) - (TABLE_W + 1)'(table_pop);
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

  // Beats owed to the memory manager for taken bursts
  assign o_wr_data_valid = i_wb_valid && (owed_r != '0);
  assign o_wr_data = i_wb.data;
  assign o_wb_ready = i_wr_data_ready && (owed_r != '0);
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
      o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ));

  // Every resolved burst belongs to a checked-out record
  a_resolve_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      resolved != '0 |-> count_r != '0 && table_left_r[target] != '0);

  // Table bounds, and a take only with room
  a_take_room :
  assert property (@(posedge clk) disable iff (!rst_n) i_take |-> !o_table_full);
  a_issued_bound :
  assert property (@(posedge clk) disable iff (!rst_n) issued_r <= count_r);

  // Write-back beats leave in the order their records were checked out
  a_beat_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_pulled |-> i_wb.inst == table_inst_r[issue_ptr_r - TABLE_W'(pending_r)] &&
                      i_wb.dm == table_dm_r[issue_ptr_r - TABLE_W'(pending_r)]);
`endif

endmodule
