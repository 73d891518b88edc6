// Spectral kurtosis window test and flag memory

module cor_normalize_sk_close
  import cor_pkg::*;
  import cor_normalize_pkg::*;
#(
    parameter int INST = 0
) (
    input logic clk,
    input logic rst_n,

    input logic i_restart,
    input logic i_enable,
    input logic [SK_CODE_W-1:0] i_code,
    input logic [SK_ND_W-1:0] i_nd,

    // Closed window sums
    input logic i_close_wr_en,
    input logic [STATS_ADDR_W-1:0] i_close_wr_addr,
    input sk_close_t [FFT_LANES-1:0] i_close_wr_data,
    input logic i_close_start,
    input logic [SK_COUNT_W-1:0] i_close_count,
    input logic [CHAN_CNT_W-1:0] i_close_channels,
    input logic [SK_WINDOW_W-1:0] i_close_window,
    input logic [SK_BOUND_W-1:0] i_close_low,
    input logic [SK_BOUND_W-1:0] i_close_high,

    // Engine lookup
    input logic i_sk_req_valid,
    input cor_sk_req_t i_sk_req,
    output logic [SK_WORD_CHANNELS-1:0] o_sk_flags,

    output logic o_flag_event,
    output logic [TIME_W-1:0] o_closed_samples
);

  localparam int PHASE_W = 4;
  localparam int PROD_W = 2 * MUL_W;
  localparam int WIDE_W = PROD_W + MUL_W;
  localparam int TEST_W = 90;
  localparam int SEGMENTS = 3;
  localparam int SEGMENT_W = TEST_W / SEGMENTS;
  localparam int FLAG_INDEX_W = $clog2(SK_FLAG_WORD_W);

  typedef enum logic [PHASE_W-1:0] {
    PHASE_SQUARE = 4'd0,
    PHASE_SUM2_LOW = 4'd1,
    PHASE_SUM2_HIGH = 4'd2,
    PHASE_SPREAD_LOW = 4'd3,
    PHASE_SPREAD_HIGH = 4'd4,
    PHASE_LOWER_LOW = 4'd5,
    PHASE_LOWER_HIGH = 4'd6,
    PHASE_UPPER_LOW = 4'd7,
    PHASE_UPPER_HIGH = 4'd8
  } phase_e;

  // Walk
  logic busy_r;
  phase_e phase_r;
  logic [CHAN_CNT_W-1:0] step_r;
  logic [CHAN_CNT_W-1:0] channels_r;
  logic [SK_COUNT_W-1:0] count_r;
  logic [SK_WINDOW_W-1:0] window_r;
  logic [SK_BOUND_W-1:0] low_r;
  logic [SK_BOUND_W-1:0] high_r;
  logic enable_r;
  logic constants_r;
  logic [SK_COUNT_W-1:0] count_less_r;
  logic [MUL_W-1:0] spread_product_r;
  logic [MUL_W-1:0] spread_scale_r;
  logic [MUL_W-1:0] lower_scale_r;
  logic [MUL_W-1:0] upper_scale_r;
  logic read_issue;
  logic read_pending_r;
  sk_close_t [FFT_LANES-1:0] close_rd;
  sk_close_t [FFT_LANES-1:0] word_r;
  sk_close_t current;
  logic first_valid;
  logic flag_valid;
  logic walk_done;
  logic [CHAN_W-1:0] flag_channel;

  // Shared multiplier
  logic [MUL_W-1:0] op_a_r;
  logic [MUL_W-1:0] op_b_r;
  logic [PROD_W-1:0] product;

  // Spread and squared sum
  logic [PROD_W-1:0] square_r;
  logic [PROD_W-1:0] sum2_low_r;
  logic signed [MUL_W+1:0] spread_low_r;
  logic signed [MUL_W+2:0] spread_high_r;
  logic [MUL_W-1:0] spread0_r;
  logic [MUL_W-1:0] spread1_r;
  logic [MUL_W-1:0] square0_r;
  logic [MUL_W-1:0] square1_r;

  // Products of the test
  logic [PROD_W-1:0] left0_r;
  logic [PROD_W-1:0] left1_r;
  logic [PROD_W-1:0] lower0_r;
  logic [PROD_W-1:0] lower1_r;
  logic [PROD_W-1:0] upper0_r;
  logic [2:0][MUL_W:0] middle_r;
  logic [2:0][MUL_W-1:0] top_r;
  logic [2:0][MUL_W-1:0] bottom_r;
  logic [2:0][WIDE_W-1:0] wide_r;
  logic [SEGMENTS-1:0] below_r;
  logic [SEGMENTS-1:1] below_equal_r;
  logic [SEGMENTS-1:0] above_r;
  logic [SEGMENTS-1:1] above_equal_r;
  logic flag_r;

  // Flag memory
  logic [SK_FLAG_WORD_W-1:0] flags_r;
  logic flag_wr_en_r;
  logic [SK_FLAG_ADDR_W-1:0] flag_wr_addr_r;
  logic [SK_FLAG_WORD_W-1:0] flag_wr_data_r;
  logic flag_event_r;
  logic [TIME_W-1:0] closed_r;
  logic lookup_hit;
  logic lookup_hit_r;
  logic lookup_half_r;
  logic [SK_FLAG_WORD_W-1:0] lookup_rd;
  logic [SK_WORD_CHANNELS-1:0] lookup_r;

  // Step s carries the first products of channel s - 1, the scaled products
  // of channel s - 2 and the comparison of channel s - 3
  assign first_valid = (step_r != '0) && (step_r <= channels_r);
  assign flag_valid = busy_r && (step_r >= CHAN_CNT_W'(3)) && (step_r <= channels_r + CHAN_CNT_W'(2));
  assign flag_channel = CHAN_W'(step_r - CHAN_CNT_W'(3));
  assign walk_done = busy_r && (phase_r == PHASE_UPPER_HIGH) &&
      (step_r == channels_r + CHAN_CNT_W'(2));

  // Step through the channels in nine-clock phases, stopping at a restart
  always_ff @(posedge clk) begin
    if (!rst_n || i_restart) begin
      busy_r <= 1'b0;
      phase_r <= PHASE_SQUARE;
      step_r <= '0;
      constants_r <= 1'b0;
    end else begin
      constants_r <= i_close_start;
      if (i_close_start) begin
        busy_r  <= 1'b1;
        phase_r <= PHASE_SPREAD_LOW;
        step_r  <= '0;
      end else if (busy_r) begin
        if (phase_r == PHASE_UPPER_HIGH) begin
          phase_r <= PHASE_SQUARE;
          step_r  <= step_r + CHAN_CNT_W'(1);
        end else begin
          phase_r <= phase_e'(phase_r + PHASE_W'(1));
        end
        if (walk_done) begin
          busy_r <= 1'b0;
        end
      end
    end
  end

  // Take the window and form its scale factors
  always_ff @(posedge clk) begin
    if (i_close_start) begin
      count_r <= i_close_count;
      count_less_r <= (i_close_count == '0) ? '0 : i_close_count - SK_COUNT_W'(1);
      channels_r <= i_close_channels;
      window_r <= i_close_window;
      low_r <= i_close_low;
      high_r <= i_close_high;
      enable_r <= i_enable;
    end
    if (constants_r) begin
      spread_product_r <= MUL_W'(count_r) * MUL_W'(i_nd);
      lower_scale_r <= MUL_W'(low_r) * MUL_W'(count_less_r);
      upper_scale_r <= MUL_W'(high_r) * MUL_W'(count_less_r);
    end
    spread_scale_r <= spread_product_r + MUL_W'(1);
  end

  // Read four channels' sums ahead of their first products
  assign read_issue = busy_r && (phase_r == PHASE_SPREAD_LOW) && (step_r[1:0] == 2'd0) &&
      (step_r < channels_r);

  cor_ram_sp #(
      .DEPTH(STATS_DEPTH),
      .WIDTH(FFT_LANES * SK_CLOSE_W)
  ) u_close (
      .clk(clk),
      .i_en(i_close_wr_en || read_issue),
      .i_we(i_close_wr_en),
      .i_addr(i_close_wr_en ? i_close_wr_addr : STATS_ADDR_W'(step_r >> 2)),
      .i_wdata(i_close_wr_data),
      .o_rdata(close_rd)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending_r <= 1'b0;
    end else begin
      read_pending_r <= read_issue && !i_close_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending_r) begin
      word_r <= close_rd;
    end
  end

  // Feed the multiplier one operand pair per clock
  assign current = word_r[2'(step_r-CHAN_CNT_W'(1))];

  always_ff @(posedge clk) begin
    unique case (phase_r)
      PHASE_SQUARE: begin
        op_a_r <= current.s1;
        op_b_r <= current.s1;
      end
      PHASE_SUM2_LOW: begin
        op_a_r <= current.s2[MUL_W-1:0];
        op_b_r <= MUL_W'(count_r);
      end
      PHASE_SUM2_HIGH: begin
        op_a_r <= MUL_W'(current.s2[SK_S2_W-1:MUL_W]);
        op_b_r <= MUL_W'(count_r);
      end
      PHASE_SPREAD_LOW: begin
        op_a_r <= spread0_r;
        op_b_r <= spread_scale_r;
      end
      PHASE_SPREAD_HIGH: begin
        op_a_r <= spread1_r;
        op_b_r <= spread_scale_r;
      end
      PHASE_LOWER_LOW: begin
        op_a_r <= square0_r;
        op_b_r <= lower_scale_r;
      end
      PHASE_LOWER_HIGH: begin
        op_a_r <= square1_r;
        op_b_r <= lower_scale_r;
      end
      PHASE_UPPER_LOW: begin
        op_a_r <= square0_r;
        op_b_r <= upper_scale_r;
      end
      default: begin
        op_a_r <= square1_r;
        op_b_r <= upper_scale_r;
      end
    endcase
  end

  cor_normalize_mul u_mul (
      .clk(clk),
      .i_a(op_a_r),
      .i_b(op_b_r),
      .o_product(product)
  );

  // Form A = n S2 - S1^2 from the first products, which arrive five clocks
  // after their operands are chosen
  always_ff @(posedge clk) begin
    unique case (phase_r)
      PHASE_LOWER_LOW: square_r <= product;
      PHASE_LOWER_HIGH: sum2_low_r <= product;
      PHASE_UPPER_LOW: begin
        spread_low_r <= $signed(
            {2'b0, sum2_low_r[MUL_W-1:0]}
        ) - $signed(
            {2'b0, square_r[MUL_W-1:0]}
        );
        spread_high_r <= $signed(
            {3'b0, sum2_low_r[PROD_W-1:MUL_W]}
        ) + $signed(
            {3'b0, product[MUL_W-1:0]}
        ) - $signed(
            {3'b0, square_r[PROD_W-1:MUL_W]}
        );
      end
      PHASE_UPPER_HIGH: begin
        spread0_r <= spread_low_r[MUL_W-1:0];
        spread1_r <= MUL_W'(spread_high_r + (spread_low_r < 0 ? -1 : 0));
        square0_r <= square_r[MUL_W-1:0];
        square1_r <= square_r[PROD_W-1:MUL_W];
      end
      default: ;
    endcase
  end

  // Collect the scaled products of the previous channel
  always_ff @(posedge clk) begin
    unique case (phase_r)
      PHASE_UPPER_HIGH: left0_r <= product;
      PHASE_SQUARE: left1_r <= product;
      PHASE_SUM2_LOW: lower0_r <= product;
      PHASE_SUM2_HIGH: lower1_r <= product;
      PHASE_SPREAD_LOW: upper0_r <= product;
      default: ;
    endcase
  end

  // Join the limb products in two steps, the middle limb first
  always_ff @(posedge clk) begin
    if (phase_r == PHASE_SPREAD_HIGH) begin
      middle_r[0] <= (MUL_W + 1)'(left0_r[PROD_W-1:MUL_W]) + (MUL_W + 1)'(left1_r[MUL_W-1:0]);
      middle_r[1] <= (MUL_W + 1)'(lower0_r[PROD_W-1:MUL_W]) + (MUL_W + 1)'(lower1_r[MUL_W-1:0]);
      middle_r[2] <= (MUL_W + 1)'(upper0_r[PROD_W-1:MUL_W]) + (MUL_W + 1)'(product[MUL_W-1:0]);
      top_r[0] <= left1_r[PROD_W-1:MUL_W];
      top_r[1] <= lower1_r[PROD_W-1:MUL_W];
      top_r[2] <= product[PROD_W-1:MUL_W];
      bottom_r[0] <= left0_r[MUL_W-1:0];
      bottom_r[1] <= lower0_r[MUL_W-1:0];
      bottom_r[2] <= upper0_r[MUL_W-1:0];
    end
    if (phase_r == PHASE_LOWER_LOW) begin
      for (int term = 0; term < 3; term++) begin
        wide_r[term] <= {
          top_r[term] + MUL_W'(middle_r[term][MUL_W]), middle_r[term][MUL_W-1:0], bottom_r[term]
        };
      end
    end
  end

  // Compare 2^12 A P with both bounds in three segments
  always_ff @(posedge clk) begin
    if (phase_r == PHASE_LOWER_HIGH) begin
      logic [TEST_W-1:0] left;
      logic [TEST_W-1:0] lower;
      logic [TEST_W-1:0] upper;
      left  = TEST_W'(wide_r[0]) << SK_FRAC;
      lower = TEST_W'(wide_r[1]);
      upper = TEST_W'(wide_r[2]);
      for (int segment = 0; segment < SEGMENTS; segment++) begin
        below_r[segment] <= left[segment*SEGMENT_W+:SEGMENT_W] < lower[segment*SEGMENT_W+:SEGMENT_W];
        above_r[segment] <= left[segment*SEGMENT_W+:SEGMENT_W] > upper[segment*SEGMENT_W+:SEGMENT_W];
      end
      for (int segment = 1; segment < SEGMENTS; segment++) begin
        below_equal_r[segment] <=
            left[segment*SEGMENT_W+:SEGMENT_W] == lower[segment*SEGMENT_W+:SEGMENT_W];
        above_equal_r[segment] <=
            left[segment*SEGMENT_W+:SEGMENT_W] == upper[segment*SEGMENT_W+:SEGMENT_W];
      end
    end
    if (phase_r == PHASE_UPPER_LOW) begin
      flag_r <= enable_r && ((below_r[2] || (below_equal_r[2] && (below_r[1] ||
          (below_equal_r[1] && below_r[0])))) || (above_r[2] || (above_equal_r[2] &&
          (above_r[1] || (above_equal_r[1] && above_r[0])))));
    end
  end

  // Gather flags into words and store each word when it is full
  always_ff @(posedge clk) begin
    if (!rst_n || i_restart) begin
      flags_r <= '0;
      flag_wr_en_r <= 1'b0;
      flag_event_r <= 1'b0;
      closed_r <= '0;
    end else begin
      flag_wr_en_r <= 1'b0;
      flag_event_r <= 1'b0;
      if (flag_valid && (phase_r == PHASE_UPPER_HIGH)) begin
        logic [SK_FLAG_WORD_W-1:0] word;
        word = flags_r | (SK_FLAG_WORD_W'(flag_r) << flag_channel[FLAG_INDEX_W-1:0]);
        flag_event_r <= flag_r;
        if ((flag_channel[FLAG_INDEX_W-1:0] == '1) || walk_done) begin
          flag_wr_en_r <= 1'b1;
          flags_r <= '0;
        end else begin
          flags_r <= word;
        end
        flag_wr_data_r <= word;
        flag_wr_addr_r <= {window_r, flag_channel[CHAN_W-1:FLAG_INDEX_W]};
      end
      if (walk_done) begin
        closed_r <= closed_r + (TIME_W'(1) << sk_log2(i_code));
      end
    end
  end

  // Answer lookups of this instance two clocks later
  assign lookup_hit = i_sk_req_valid && (i_sk_req.inst == INST_W'(INST));

  cor_ram_1r1w #(
      .DEPTH(SK_FLAG_DEPTH),
      .WIDTH(SK_FLAG_WORD_W)
  ) u_flags (
      .clk(clk),
      .i_wr_en(flag_wr_en_r),
      .i_wr_addr(flag_wr_addr_r),
      .i_wr_data(flag_wr_data_r),
      .i_rd_en(lookup_hit),
      .i_rd_addr({i_sk_req.window, i_sk_req.word[SK_WORD_W-1:1]}),
      .o_rd_data(lookup_rd)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_hit_r <= 1'b0;
      lookup_r <= '0;
    end else begin
      lookup_hit_r <= lookup_hit && i_enable;
      lookup_r <= !lookup_hit_r ? '0 : lookup_half_r ?
          lookup_rd[SK_FLAG_WORD_W-1:SK_WORD_CHANNELS] : lookup_rd[SK_WORD_CHANNELS-1:0];
    end
  end

  always_ff @(posedge clk) begin
    lookup_half_r <= i_sk_req.word[0];
  end

  assign o_sk_flags = lookup_r;
  assign o_flag_event = flag_event_r;
  assign o_closed_samples = closed_r;

`ifndef SYNTHESIS
  // A window closes only after the previous one has been tested
  a_close_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) i_close_start |-> !busy_r);

  // The sums of a closing window are written only while no test reads them
  a_close_port :
  assert property (@(posedge clk) disable iff (!rst_n) i_close_wr_en |-> !read_issue);

  // A lookup of another instance, or no lookup, answers zero
  a_lookup_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !lookup_hit |-> ##2 o_sk_flags == '0);

  // A never goes negative, so its high limb fits
  a_spread_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_r && first_valid && (phase_r == PHASE_UPPER_HIGH) |->
      (spread_high_r + (spread_low_r < 0 ? -1 : 0)) >= 0 &&
      (spread_high_r + (spread_low_r < 0 ? -1 : 0)) < (1 <<< MUL_W));
`endif

endmodule
