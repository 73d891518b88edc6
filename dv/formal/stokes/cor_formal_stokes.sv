// Stokes merge buffer proof wrapper

module cor_formal_stokes
  import cor_pkg::*;
  import cor_stokes_pkg::*;
#(
    localparam int RATE_CODE_W = 4,
    localparam int GRID_CLOCKS = 96,
    localparam int GRID_W = $clog2(GRID_CLOCKS)
) (
    input logic clk,
    input logic rst_n,
    input logic [RATE_CODE_W-1:0] i_rate[NUM_INST],
    input logic [NUM_INST-1:0] i_beat_valid,
    input cor_stokes_beat_t i_beat[NUM_INST],
    input logic [NUM_INST-1:0] i_close,
    input cor_stokes_close_t i_close_flags[NUM_INST],
    input logic i_stokes_tready,
    input logic [GRID_W-1:0] i_grid_start
);

  localparam int RATE_CODES = 9;
  localparam int GAP_W = 6;
  localparam int RULE_BUDGET = 96;

  // N_f of each rate code, 0 for an instance in Stokes I only
  localparam int NF_OF_CODE[RATE_CODES] = '{0, 1, 2, 3, 4, 6, 8, 12, 16};

  logic o_stokes_tvalid;
  logic [STOKES_TDATA_W-1:0] o_stokes_tdata;
  logic o_stokes_tlast;
  logic [STOKES_TID_W-1:0] o_stokes_tid;
  logic [STOKES_TUSER_W-1:0] o_stokes_tuser;
  logic [NUM_INST-1:0] trunc_event;
  logic [NUM_INST-1:0] drop_event;

  cor_stokes_merge u_merge (
      .clk(clk),
      .rst_n(rst_n),
      .i_beat_valid(i_beat_valid),
      .i_beat(i_beat),
      .i_close(i_close),
      .i_close_flags(i_close_flags),
      .o_stokes_tvalid(o_stokes_tvalid),
      .i_stokes_tready(i_stokes_tready),
      .o_stokes_tdata(o_stokes_tdata),
      .o_stokes_tlast(o_stokes_tlast),
      .o_stokes_tid(o_stokes_tid),
      .o_stokes_tuser(o_stokes_tuser),
      .o_trunc_event(trunc_event),
      .o_drop_event(drop_event)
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

  // Hold one configuration that meets the rate rule, sum of 48/N_f at most 96
  logic [RATE_CODE_W-1:0] rate_r[NUM_INST];
  int rule_sum;

  always_ff @(posedge clk) begin
    rate_r <= i_rate;
  end

  always_comb begin
    rule_sum = 0;
    for (int inst = 0; inst < NUM_INST; inst++) begin
      assume (i_rate[inst] < RATE_CODE_W'(RATE_CODES));
      if (started_r) begin
        assume (i_rate[inst] == rate_r[inst]);
      end
      if (i_rate[inst] != '0) begin
        rule_sum = rule_sum + 48 / NF_OF_CODE[i_rate[inst]];
      end
    end
    assume (rule_sum <= RULE_BUDGET);
  end

  // Count the clocks of the frame grid that every context shares. A frame
  // of M/4 clocks is a whole number of beat periods of 2 N_f clocks, and 96
  // is a multiple of every period.
  logic [GRID_W-1:0] grid_r;

  always_ff @(posedge clk) begin
    if (!started_r) begin
      grid_r <= i_grid_start;
    end else begin
      grid_r <= (grid_r == GRID_W'(GRID_CLOCKS - 1)) ? '0 : grid_r + 1'b1;
    end
  end

  always_comb begin
    assume (i_grid_start < GRID_W'(GRID_CLOCKS));
  end

  // Form each context's beats on its own grid points, the last clock of each
  // beat period. A close comes alone, at least a clock after a beat of its
  // packet. After a close no channels come for CUT_QUIET_CLOCKS clocks, and
  // a beat then needs 2 N_f clocks of channels.
  for (genvar inst = 0; inst < NUM_INST; inst++) begin : g_context
    logic [GAP_W-1:0] gap_r;
    logic any_r;
    logic closed_r;
    logic open_r;
    int period;

    assign period = 2 * NF_OF_CODE[i_rate[inst]];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        gap_r <= '0;
        any_r <= 1'b0;
        closed_r <= 1'b0;
        open_r <= 1'b0;
      end else if (i_beat_valid[inst] || i_close[inst]) begin
        gap_r <= GAP_W'(1);
        any_r <= 1'b1;
        closed_r <= i_close[inst];
        open_r <= i_beat_valid[inst];
      end else if (gap_r != '1) begin
        gap_r <= gap_r + 1'b1;
      end
    end

    always_comb begin
      if (i_rate[inst] == '0) begin
        assume (!i_beat_valid[inst] && !i_close[inst]);
      end
      if (i_beat_valid[inst]) begin
        assume ((32'(grid_r) + 1) % period == 0);
      end
      if (i_beat_valid[inst] && any_r) begin
        assume (32'(gap_r) >= (closed_r ? CUT_QUIET_CLOCKS + period : period));
      end
      if (i_close[inst]) begin
        assume (open_r && !i_beat_valid[inst]);
      end
    end
  end

  // Check the merge buffers
  for (genvar inst = 0; inst < NUM_INST; inst++) begin : g_check
    always_comb begin
      if (rst_n && live_r) begin
        c_buffer_bound : assert (u_merge.buffer_count_r[inst] <= MERGE_COUNT_W'(MERGE_BEATS));
        if (i_beat_valid[inst]) begin
          c_buffer_room :
          assert (u_merge.buffer_count_r[inst] < MERGE_COUNT_W'(MERGE_BEATS) || u_merge.beat_taken[inst]);
          c_close_last : assert (!u_merge.close_pending_r[inst] || u_merge.close_select_r[inst]);
        end
      end
    end
  end

  // Reach a full buffer
  always_comb begin
    if (rst_n && live_r) begin
      cover_full : cover (u_merge.buffer_count_r[0] == MERGE_COUNT_W'(MERGE_BEATS));
    end
  end

endmodule
