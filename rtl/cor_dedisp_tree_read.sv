// Tree executor memory reads

module cor_dedisp_tree_read
  import cor_pkg::*;
  import cor_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Entry bursts
    input logic i_ent_req_valid,
    output logic o_ent_req_ready,
    input logic [AXI_ADDR_W-1:0] i_ent_req_addr,
    input logic [BURST_LEN_W-1:0] i_ent_req_len,
    input logic [JOB_SEQ_W-1:0] i_ent_req_seq,
    input logic [INST_W-1:0] i_ent_req_inst,
    output logic o_ent_beat_valid,
    output logic [AXI_DATA_W-1:0] o_ent_beat,
    output logic [JOB_SEQ_W-1:0] o_ent_beat_seq,
    output logic o_ent_refuse,
    output logic [BURST_LEN_W-1:0] o_ent_refuse_len,
    output logic o_ent_drop,
    output logic [BURST_LEN_W-1:0] o_ent_drop_len,

    // Kills, the current job and stale slots, whose bursts are never issued
    input logic [NUM_INST-1:0] i_kill,
    input logic i_job_active,
    input logic [JOB_SEQ_W-1:0] i_job_seq,
    input logic [SRC_SLOTS-1:0] i_slot_stale,

    // Source bursts of each issued entry
    input logic i_reads_valid,
    output logic o_reads_ready,
    input cor_tree_reads_t i_reads,

    // Source buffer writes and finished bursts
    output logic o_buf_wr_valid,
    output logic o_buf_wr_side,
    output logic [SRC_SLOT_W-1:0] o_buf_wr_slot,
    output logic [SRC_WORD_W-1:0] o_buf_wr_word,
    output logic [AXI_DATA_W-1:0] o_buf_wr_data,
    output logic o_burst_done_valid,
    output logic [SRC_SLOT_W-1:0] o_burst_done_slot,
    output logic o_burst_refuse_valid,
    output logic [SRC_SLOT_W-1:0] o_burst_refuse_slot,
    output logic o_burst_skip_valid,
    output logic [SRC_SLOT_W-1:0] o_burst_skip_slot,

    // Memory read client
    output logic o_rd_req_valid,
    input logic i_rd_req_ready,
    output cor_mem_req_t o_rd_req,
    input logic i_rd_data_valid,
    input logic [AXI_DATA_W-1:0] i_rd_data,
    input logic i_rd_last,
    input logic i_rd_err,
    input logic i_rd_req_fault,
    input logic i_rd_req_pass,

    // Refused bursts and error responses
    output logic [NUM_INST-1:0] o_fault
);

  localparam int MAX_OUT = MAX_READS;
  localparam int OUT_W = $clog2(MAX_OUT + 1);
  localparam int BEAT_COUNT_W = BURST_LEN_W;

  typedef struct packed {
    logic entry;
    logic [JOB_SEQ_W-1:0] seq;
    logic [BURST_LEN_W-1:0] len;
    logic [SRC_SLOT_W-1:0] slot;
    logic side;
    logic [SRC_WORD_W-1:0] word;
    logic [INST_W-1:0] inst;
  } tag_t;

  logic alive_r;
  logic req_valid_r;
  tag_t req_tag_r;
  logic req_free;
  logic take_entry;
  logic take_source;
  logic skip_source;
  logic source_dead;
  logic held_dead;
  logic drop_held;
  cor_tree_burst_t burst_next;
  logic [1:0] part_r;
  logic [1:0] part_next;
  logic last_part;
  logic [OUT_W-1:0] out_r;
  logic req_accept;
  logic decide_valid;
  tag_t decide_head;
  logic decide_ready;
  logic order_valid;
  tag_t order_head;
  logic order_ready;
  logic [BEAT_COUNT_W-1:0] beat_r;
  logic beat_take;
  logic burst_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alive_r <= 1'b0;
    end else begin
      alive_r <= 1'b1;
    end
  end

  // Pick the next burst, entry reads first, keeping within the read cap. A
  // source burst of a killed instance or a stale slot is passed over and
  // counted as finished, and an entry burst of a killed instance waits for
  // the job control to withdraw it.
  assign req_free = alive_r && (!req_valid_r || i_rd_req_ready) && (out_r < OUT_W'(MAX_OUT));
  assign source_dead = i_kill[burst_next.inst] || i_slot_stale[burst_next.slot];
  assign take_entry = req_free && i_ent_req_valid && !i_kill[i_ent_req_inst] && i_job_active &&
      (i_ent_req_seq == i_job_seq);
  assign take_source = req_free && !i_ent_req_valid && i_reads_valid && !source_dead;
  assign skip_source = req_free && !i_ent_req_valid && i_reads_valid && source_dead;
  assign o_ent_req_ready = take_entry;

  // Walk the valid bursts of the head word
  always_comb begin
    part_next = part_r;
    for (int k = ENTRY_BURSTS - 1; k >= 0; k--) begin
      if (i_reads.valid[k] && 2'(k) >= part_r) begin
        part_next = 2'(k);
      end
    end
    last_part = 1'b1;
    for (int k = 0; k < ENTRY_BURSTS; k++) begin
      if (i_reads.valid[k] && 2'(k) > part_next) begin
        last_part = 1'b0;
      end
    end
  end

  always_comb begin
    unique case (part_next)
      2'd0: burst_next = i_reads.burst[0];
      2'd1: burst_next = i_reads.burst[1];
      default: burst_next = i_reads.burst[2];
    endcase
  end

  assign o_reads_ready = (take_source || skip_source) && last_part;

  // Drop a waiting request whose owner was killed since it was loaded
  assign held_dead = req_tag_r.entry ?
      (!i_job_active || (req_tag_r.seq != i_job_seq) || i_kill[req_tag_r.inst]) :
      (i_kill[req_tag_r.inst] || i_slot_stale[req_tag_r.slot]);
  assign drop_held = req_valid_r && !i_rd_req_ready && held_dead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_r <= 1'b0;
      part_r <= '0;
    end else begin
      if (take_entry || take_source) begin
        req_valid_r <= 1'b1;
      end else if (i_rd_req_ready || drop_held) begin
        req_valid_r <= 1'b0;
      end
      if (take_source || skip_source) begin
        part_r <= last_part ? '0 : part_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_entry) begin
      o_rd_req <= '{
          addr: i_ent_req_addr,
          len: AXI_LEN_W'(i_ent_req_len),
          owner: cor_owner_e'({1'b0, i_ent_req_inst})
      };
      req_tag_r <= '{
          entry: 1'b1,
          seq: i_ent_req_seq,
          len: i_ent_req_len,
          slot: '0,
          side: 1'b0,
          word: '0,
          inst: i_ent_req_inst
      };
    end else if (take_source) begin
      o_rd_req <= '{
          addr: burst_next.addr,
          len: AXI_LEN_W'(burst_next.len),
          owner: cor_owner_e'({1'b0, burst_next.inst})
      };
      req_tag_r <= '{
          entry: 1'b0,
          seq: '0,
          len: burst_next.len,
          slot: burst_next.slot,
          side: burst_next.side,
          word: burst_next.word,
          inst: burst_next.inst
      };
    end
  end

  assign o_rd_req_valid = req_valid_r;
  assign req_accept = req_valid_r && i_rd_req_ready;

  // Reads in flight, from the burst's load until its last beat or refusal
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_r <= '0;
    end else begin
      out_r <= out_r + OUT_W'(take_entry || take_source) - OUT_W'(burst_end) - OUT_W'(i_rd_req_fault) -
          OUT_W'(drop_held);
    end
  end

  // Bursts waiting for the window check
  cor_fifo #(
      .WIDTH($bits(tag_t)),
      .DEPTH(MAX_OUT)
  ) u_decide (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(req_accept),
      .o_ready(decide_ready),
      .i_data(req_tag_r),
      .o_valid(decide_valid),
      .i_ready(i_rd_req_pass || i_rd_req_fault),
      .o_data(decide_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_level()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Passed bursts in data order
  cor_fifo #(
      .WIDTH($bits(tag_t)),
      .DEPTH(MAX_OUT)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(i_rd_req_pass),
      .o_ready(order_ready),
      .i_data(decide_head),
      .o_valid(order_valid),
      .i_ready(burst_end),
      .o_data(order_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_level()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Route each beat by the burst at the head
  assign beat_take = i_rd_data_valid;
  assign burst_end = beat_take && i_rd_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_r <= '0;
    end else if (beat_take) begin
      beat_r <= i_rd_last ? '0 : beat_r + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_ent_beat_valid <= 1'b0;
      o_buf_wr_valid <= 1'b0;
      o_burst_done_valid <= 1'b0;
      o_burst_refuse_valid <= 1'b0;
      o_ent_refuse <= 1'b0;
      o_ent_drop <= 1'b0;
      o_burst_skip_valid <= 1'b0;
      o_fault <= '0;
    end else begin
      o_ent_drop <= drop_held && req_tag_r.entry;
      o_burst_skip_valid <= skip_source || (drop_held && !req_tag_r.entry);
      o_ent_beat_valid <= beat_take && order_head.entry;
      o_buf_wr_valid <= beat_take && !order_head.entry;
      o_burst_done_valid <= burst_end && !order_head.entry;
      o_burst_refuse_valid <= i_rd_req_fault && !decide_head.entry;
      o_ent_refuse <= i_rd_req_fault && decide_head.entry;
      o_fault <= '0;
      if (i_rd_req_fault) begin
        o_fault[decide_head.inst] <= 1'b1;
      end
      if (beat_take && i_rd_err) begin
        o_fault[order_head.inst] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    o_ent_beat <= i_rd_data;
    o_ent_beat_seq <= order_head.seq;
    o_buf_wr_side <= order_head.side;
    o_buf_wr_slot <= order_head.slot;
    o_buf_wr_word <= order_head.word + SRC_WORD_W'(beat_r);
    o_buf_wr_data <= i_rd_data;
    o_burst_done_slot <= order_head.slot;
    o_burst_refuse_slot <= decide_head.slot;
    o_ent_refuse_len <= decide_head.len;
    o_ent_drop_len <= req_tag_r.len;
    o_burst_skip_slot <= skip_source ? burst_next.slot : req_tag_r.slot;
  end

`ifndef SYNTHESIS
  // Request held until taken
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && o_rd_req_valid && !i_rd_req_ready && !drop_held |=> o_rd_req_valid && $stable(
      o_rd_req
  ));

  // Every decision and beat has its burst
  a_decision_tagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      (i_rd_req_pass || i_rd_req_fault) |-> decide_valid);
  a_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) !(i_rd_req_pass && i_rd_req_fault));
  a_beat_tagged :
  assert property (@(posedge clk) disable iff (!rst_n) i_rd_data_valid |-> order_valid);
  a_beat_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_rd_data_valid |-> (beat_r <= order_head.len) && (i_rd_last == (beat_r == order_head.len)));

  // Tag queues never overflow
  a_decide_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && req_accept |-> decide_ready);
  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_rd_req_pass |-> order_ready);
  a_out_bound :
  assert property (@(posedge clk) disable iff (!rst_n) out_r <= OUT_W'(MAX_OUT));

  // No burst of a killed instance or a stale slot is handed on
  a_no_dead_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_rd_req_valid |-> (req_tag_r.entry ? req_tag_r.seq == i_job_seq : !i_slot_stale[req_tag_r.slot]));
  a_dead_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && drop_held |=> !o_rd_req_valid);
  a_skip_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(skip_source && drop_held));

  // Bursts never cross a 4 KB page
  a_no_page_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_rd_req_valid |-> 32'(o_rd_req.addr[11:0]) + (32'(o_rd_req.len) + 1) * BEAT_BYTES <= PAGE_BYTES);
`endif

endmodule
