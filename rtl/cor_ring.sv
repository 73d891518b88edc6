// Voltage ring, triggers and dumps

module cor_ring
  import cor_pkg::*;
  import cor_ring_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_req_valid,
    input cor_req_beat_t i_req,

    // Configuration
    input cor_window_t i_ring_window,
    input logic [SEG_LOG2_W-1:0] i_seg_log2,
    input logic [SEG_CNT_W-1:0] i_nseg,
    input logic i_enable,
    input cor_mode_e i_mode,
    input cor_inst_cfg_t i_inst_cfg[NUM_INST],
    input cor_inst_state_e i_inst_state[NUM_INST],
    input logic [FRAME_W-1:0] i_start_frame[NUM_INST],

    // Trigger requests from the sifter
    input logic i_trig_valid,
    output logic o_trig_ready,
    input cor_trig_t i_trig,
    input logic [NUM_INST-1:0] i_trig_drop_event,

    // Status
    output logic o_running,
    output logic [SEG_W-1:0] o_segment,
    output logic [SLOT_SEQ_W-1:0] o_slot,
    output logic o_ring_drop_event,
    output logic o_fault,
    output logic [NUM_INST-1:0] o_trig_refused_event,
    output cor_trig_refuse_e o_trig_refuse_reason[NUM_INST],
    output logic [NUM_INST-1:0] o_span_busy,
    output logic [SEG_CNT_W-1:0] o_token_level[NUM_INST],
    output logic [SEG_CNT_W-1:0] o_inst_pinned[NUM_INST],
    output logic [NUM_INST-1:0] o_dump_event,
    output logic [NUM_INST-1:0] o_dump_done_event,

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

    // Memory read client
    output logic o_rd_req_valid,
    input logic i_rd_req_ready,
    output cor_mem_req_t o_rd_req,
    input logic i_rd_data_valid,
    input logic [AXI_DATA_W-1:0] i_rd_data,
    input logic i_rd_last,
    input logic i_rd_err,
    input logic i_rd_req_fault,

    // Dump stream
    output logic o_dump_tvalid,
    input logic i_dump_tready,
    output logic [DUMP_TDATA_W-1:0] o_dump_tdata,
    output logic [DUMP_TKEEP_W-1:0] o_dump_tkeep,
    output logic o_dump_tlast,
    output logic [DUMP_TUSER_W-1:0] o_dump_tuser,
    output logic [DUMP_TID_W-1:0] o_dump_tid
);

  // Writer and sequencer
  logic accepting;
  logic dump_idle;
  logic dump_error;
  logic seq_clear;
  logic seq_clearing;
  logic seq_wr_valid;
  logic seq_wr_ready;
  cor_seg_req_t seq_wr_req;
  logic seq_wr_done;
  logic seq_wr_ok;
  logic [MAX_SEGMENTS-1:0] pinned;
  logic close_valid;
  logic [SLOT_SEQ_W-1:0] close_slot;
  cor_slot_info_t close_info;
  logic [SLOT_SEQ_W-1:0] closed_slots;

  // Triggers and walks
  logic accept_valid;
  cor_span_t accept;
  logic [NUM_INST-1:0] no_slot;
  logic [NUM_INST-1:0] span_end;
  logic [NUM_INST-1:0] span_over;
  logic release_spans;
  logic pin_valid;
  logic pin_ready;
  cor_pin_op_t pin_op;
  logic pin_done;
  cor_pin_op_t pin_done_op;
  logic pin_holdable;
  logic pin_set;
  logic push_valid;
  logic [INST_W-1:0] push_inst;
  cor_pin_entry_t push_entry;
  logic [NUM_INST-1:0] walk_done;
  logic [NUM_INST-1:0] walk_cut;

  // Dump scheduling
  logic entry_rd_valid;
  logic entry_rd_ready;
  logic [SEG_W-1:0] entry_rd_segment;
  logic entry_rd_done;
  cor_seg_entry_t entry;
  logic cmd_valid;
  logic cmd_ready;
  cor_dump_cmd_t cmd;
  logic done_valid;
  logic [INST_W-1:0] done_inst;
  logic done_last_of_span;
  logic mover_idle;

  cor_ring_writer u_writer (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_req_valid      (i_req_valid),
      .i_req            (i_req),
      .i_ring_window    (i_ring_window),
      .i_seg_log2       (i_seg_log2),
      .i_nseg           (i_nseg),
      .i_enable         (i_enable),
      .i_fault          (dump_error),
      .i_dump_idle      (dump_idle),
      .o_running        (o_running),
      .o_accepting      (accepting),
      .o_segment        (o_segment),
      .o_slot           (o_slot),
      .o_ring_drop_event(o_ring_drop_event),
      .o_wr_req_valid   (o_wr_req_valid),
      .i_wr_req_ready   (i_wr_req_ready),
      .o_wr_req         (o_wr_req),
      .o_wr_data_valid  (o_wr_data_valid),
      .i_wr_data_ready  (i_wr_data_ready),
      .o_wr_data        (o_wr_data),
      .i_wr_resp_valid  (i_wr_resp_valid),
      .i_wr_resp_err    (i_wr_resp_err),
      .i_wr_req_fault   (i_wr_req_fault),
      .o_fault          (o_fault),
      .o_seq_clear      (seq_clear),
      .i_seq_clearing   (seq_clearing),
      .o_seq_valid      (seq_wr_valid),
      .i_seq_ready      (seq_wr_ready),
      .o_seq_req        (seq_wr_req),
      .i_seq_done       (seq_wr_done),
      .i_seq_ok         (seq_wr_ok),
      .i_pinned         (pinned),
      .o_close_valid    (close_valid),
      .o_close_slot     (close_slot),
      .o_close_info     (close_info),
      .o_closed_slots   (closed_slots)
  );

  // Segment table shared by the writer, the walk and the dump scheduler
  cor_ring_seq u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_clear       (seq_clear),
      .o_clearing    (seq_clearing),
      .i_wr_valid    (seq_wr_valid),
      .o_wr_ready    (seq_wr_ready),
      .i_wr_req      (seq_wr_req),
      .o_wr_done     (seq_wr_done),
      .o_wr_ok       (seq_wr_ok),
      .i_cur_segment (o_segment),
      .i_rd_valid    (entry_rd_valid),
      .o_rd_ready    (entry_rd_ready),
      .i_rd_segment  (entry_rd_segment),
      .o_rd_done     (entry_rd_done),
      .i_pin_valid   (pin_valid),
      .o_pin_ready   (pin_ready),
      .i_pin_op      (pin_op),
      .o_pin_done    (pin_done),
      .o_pin_op      (pin_done_op),
      .o_pin_holdable(pin_holdable),
      .i_pin_set     (pin_set),
      .o_entry       (entry),
      .i_unpin       (span_end | {NUM_INST{release_spans}}),
      .o_pinned      (pinned)
  );

  // Trigger checks and token buckets
  cor_ring_trig u_trig (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_trig_valid     (i_trig_valid),
      .o_trig_ready     (o_trig_ready),
      .i_trig           (i_trig),
      .i_trig_drop_event(i_trig_drop_event),
      .i_inst_cfg       (i_inst_cfg),
      .i_inst_state     (i_inst_state),
      .i_start_frame    (i_start_frame),
      .i_mode           (i_mode),
      .i_seg_log2       (i_seg_log2),
      .i_ring_accepting (accepting),
      .o_accept_valid   (accept_valid),
      .o_accept         (accept),
      .i_no_slot        (no_slot),
      .i_span_end       (span_over),
      .i_release        (release_spans),
      .o_span_busy      (o_span_busy),
      .o_token_level    (o_token_level),
      .o_refused_event  (o_trig_refused_event),
      .o_refuse_reason  (o_trig_refuse_reason)
  );

  assign span_over = span_end | no_slot;

  // Pin walks
  cor_ring_walk u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_nseg        (i_nseg),
      .i_accept_valid(accept_valid),
      .i_accept      (accept),
      .i_span_end    (span_end),
      .i_release     (release_spans),
      .i_close_valid (close_valid),
      .i_close_slot  (close_slot),
      .i_close_info  (close_info),
      .i_closed_slots(closed_slots),
      .o_pin_valid   (pin_valid),
      .i_pin_ready   (pin_ready),
      .o_pin_op      (pin_op),
      .i_pin_done    (pin_done),
      .i_pin_op      (pin_done_op),
      .i_pin_holdable(pin_holdable),
      .o_pin_set     (pin_set),
      .o_push_valid  (push_valid),
      .o_push_inst   (push_inst),
      .o_push_entry  (push_entry),
      .o_walk_done   (walk_done),
      .o_cut         (walk_cut),
      .o_no_slot     (no_slot),
      .o_inst_pinned (o_inst_pinned)
  );

  // Dump packets in turn
  cor_ring_sched u_sched (
      .clk                (clk),
      .rst_n              (rst_n),
      .i_ring_window      (i_ring_window),
      .i_seg_log2         (i_seg_log2),
      .i_accept_valid     (accept_valid),
      .i_accept           (accept),
      .i_push_valid       (push_valid),
      .i_push_inst        (push_inst),
      .i_push_entry       (push_entry),
      .i_walk_done        (walk_done),
      .i_cut              (walk_cut),
      .i_stop             (!accepting),
      .o_idle             (dump_idle),
      .o_release          (release_spans),
      .o_rd_valid         (entry_rd_valid),
      .i_rd_ready         (entry_rd_ready),
      .o_rd_segment       (entry_rd_segment),
      .i_rd_done          (entry_rd_done),
      .i_entry            (entry),
      .o_cmd_valid        (cmd_valid),
      .i_cmd_ready        (cmd_ready),
      .o_cmd              (cmd),
      .i_done_valid       (done_valid),
      .i_done_inst        (done_inst),
      .i_done_last_of_span(done_last_of_span),
      .i_mover_idle       (mover_idle),
      .o_span_end         (span_end),
      .o_dump_event       (o_dump_event)
  );

  assign o_dump_done_event = span_end;

  // Dump data mover
  cor_ring_dump u_dump (
      .clk                (clk),
      .rst_n              (rst_n),
      .i_cmd_valid        (cmd_valid),
      .o_cmd_ready        (cmd_ready),
      .i_cmd              (cmd),
      .o_done_valid       (done_valid),
      .o_done_inst        (done_inst),
      .o_done_last_of_span(done_last_of_span),
      .o_idle             (mover_idle),
      .o_rd_error         (dump_error),
      .o_rd_req_valid     (o_rd_req_valid),
      .i_rd_req_ready     (i_rd_req_ready),
      .o_rd_req           (o_rd_req),
      .i_rd_data_valid    (i_rd_data_valid),
      .i_rd_data          (i_rd_data),
      .i_rd_last          (i_rd_last),
      .i_rd_err           (i_rd_err),
      .i_rd_req_fault     (i_rd_req_fault),
      .o_dump_tvalid      (o_dump_tvalid),
      .i_dump_tready      (i_dump_tready),
      .o_dump_tdata       (o_dump_tdata),
      .o_dump_tkeep       (o_dump_tkeep),
      .o_dump_tlast       (o_dump_tlast),
      .o_dump_tuser       (o_dump_tuser),
      .o_dump_tid         (o_dump_tid)
  );

`ifndef SYNTHESIS
  // The writer never writes a pinned segment, checked at the ring's edge too
  a_written_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_wr_req_valid && i_wr_req_ready |->
      !pinned[SEG_W'((o_wr_req.addr - i_ring_window.base) >> i_seg_log2)]);

  // A span ends only after its walk is done
  a_span_end_walked :
  assert property (@(posedge clk) disable iff (!rst_n) (span_end & ~walk_done) == '0);

  // A release leaves no pin behind
  a_release_unpins :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && release_spans |=> !(|pinned));
`endif

endmodule
