// Boxcar and threshold stage

module cor_boxcar
  import cor_pkg::*;
  import cor_boxcar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic i_drain_valid,
    output logic o_drain_ready,
    input cor_drain_beat_t i_drain,

    input cor_inst_cfg_t i_inst_cfg[NUM_INST],
    input logic [NUM_INST-1:0] i_inst_restart,
    input cor_inst_state_e i_inst_state[NUM_INST],
    input logic [NUM_INST-1:0] i_block_start,
    // The channel count sets where the records of each instance start
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_chan_active_t i_chan_active,
    /* verilator lint_on UNUSEDSIGNAL */

    // Record prefetch, memory read client
    output logic o_rd_req_valid,
    input logic i_rd_req_ready,
    output cor_mem_req_t o_rd_req,
    input logic i_rd_data_valid,
    input logic [AXI_DATA_W-1:0] i_rd_data,
    input logic i_rd_last,
    input logic i_rd_err,
    input logic i_rd_req_fault,

    // Record write-back, memory write client
    output logic o_wr_req_valid,
    input logic i_wr_req_ready,
    output cor_mem_req_t o_wr_req,
    output logic o_wr_data_valid,
    input logic i_wr_data_ready,
    output logic [AXI_DATA_W-1:0] o_wr_data,
    input logic i_wr_resp_valid,
    input logic i_wr_resp_err,
    input logic i_wr_req_fault,

    output logic o_event_valid,
    output cor_peak_t o_event
);

  logic [NUM_INST-1:0] inst_stopped;
  logic rec_valid;
  logic rec_ready;
  logic [AXI_DATA_W-1:0] rec_beat;
  logic [INST_W-1:0] rec_inst;
  logic [DM_W-1:0] rec_dm;
  logic load_ready;
  logic demand_valid;
  logic held_valid;
  logic [INST_W-1:0] held_inst;
  logic [DM_W-1:0] held_dm;
  logic wb_valid;
  logic wb_ready;
  cor_box_wb_t wb;
  logic [WB_RECORDS_W-1:0] wb_records;
  logic [TABLE_DEPTH-1:0] busy;
  logic [INST_W-1:0] busy_inst[TABLE_DEPTH];
  logic [DM_W-1:0] busy_dm[TABLE_DEPTH];
  logic table_full;
  logic take;

  cor_boxcar_core u_core (
      .clk(clk),
      .rst_n(rst_n),
      .i_drain_valid(i_drain_valid),
      .o_drain_ready(o_drain_ready),
      .i_drain(i_drain),
      .i_inst_cfg(i_inst_cfg),
      .i_inst_restart(i_inst_restart),
      .i_block_start(i_block_start),
      .i_rec_valid(rec_valid),
      .o_rec_ready(rec_ready),
      .i_rec_beat(rec_beat),
      .i_rec_inst(rec_inst),
      .i_rec_dm(rec_dm),
      .o_load_ready(load_ready),
      .o_demand_valid(demand_valid),
      .o_held_valid(held_valid),
      .o_held_inst(held_inst),
      .o_held_dm(held_dm),
      .o_take(take),
      .i_table_full(table_full),
      .o_wb_valid(wb_valid),
      .i_wb_ready(wb_ready),
      .o_wb(wb),
      .o_wb_records(wb_records),
      .o_event_valid(o_event_valid),
      .o_event(o_event)
  );

  // Instances that are idle or faulted
  for (genvar inst = 0; inst < NUM_INST; inst++) begin : g_stopped
    assign inst_stopped[inst] = (i_inst_state[inst] != INST_RUNNING);
  end

  cor_boxcar_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .i_inst_cfg(i_inst_cfg),
      .i_mode(i_chan_active.mode),
      .i_block_start(i_block_start),
      .i_inst_restart(i_inst_restart),
      .i_inst_stopped(inst_stopped),
      .i_demand_valid(demand_valid),
      .i_demand_inst(i_drain.inst),
      .i_demand_dm(i_drain.dm),
      .i_demand_block(i_drain.block[ORDER_TAG_W-1:0]),
      .i_load_ready(load_ready),
      .o_rec_valid(rec_valid),
      .i_rec_ready(rec_ready),
      .o_rec_beat(rec_beat),
      .o_rec_inst(rec_inst),
      .o_rec_dm(rec_dm),
      .i_held_valid(held_valid),
      .i_held_inst(held_inst),
      .i_held_dm(held_dm),
      .i_busy(busy),
      .i_busy_inst(busy_inst),
      .i_busy_dm(busy_dm),
      .o_rd_req_valid(o_rd_req_valid),
      .i_rd_req_ready(i_rd_req_ready),
      .o_rd_req(o_rd_req),
      .i_rd_data_valid(i_rd_data_valid),
      .i_rd_data(i_rd_data),
      .i_rd_last(i_rd_last),
      .i_rd_err(i_rd_err),
      .i_rd_req_fault(i_rd_req_fault),
      .i_stale_valid(i_drain_valid && i_drain.stale),
      .i_stale_inst(i_drain.inst)
  );

  cor_boxcar_writer u_writer (
      .clk(clk),
      .rst_n(rst_n),
      .i_inst_cfg(i_inst_cfg),
      .i_mode(i_chan_active.mode),
      .i_wb_valid(wb_valid),
      .o_wb_ready(wb_ready),
      .i_wb(wb),
      .i_wb_records(wb_records),
      .i_take(take),
      .i_take_inst(held_inst),
      .i_take_dm(held_dm),
      .i_inst_restart(i_inst_restart),
      .o_busy(busy),
      .o_busy_inst(busy_inst),
      .o_busy_dm(busy_dm),
      .o_table_full(table_full),
      .o_wr_req_valid(o_wr_req_valid),
      .i_wr_req_ready(i_wr_req_ready),
      .o_wr_req(o_wr_req),
      .o_wr_data_valid(o_wr_data_valid),
      .i_wr_data_ready(i_wr_data_ready),
      .o_wr_data(o_wr_data),
      .i_wr_resp_valid(i_wr_resp_valid),
      .i_wr_resp_err(i_wr_resp_err),
      .i_wr_req_fault(i_wr_req_fault)
  );

`ifndef SYNTHESIS
  // The drain head keeps its beat until taken, only its stale mark may rise
  a_drain_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && i_drain_valid && !o_drain_ready |=> i_drain_valid &&
      $stable(
      {i_drain.inst, i_drain.block, i_drain.dm, i_drain.row, i_drain.part, i_drain.sweep, i_drain.sum}
  ) && $stable(
      {i_drain.last_of_dm, i_drain.last_of_job, i_drain.last_of_block}
  ) && (i_drain.stale || !$past(
      i_drain.stale
  )));
`endif

endmodule
