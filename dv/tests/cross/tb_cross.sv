// Cross multiplier and Stokes term testbench

module tb_cross;
  import cor_pkg::*;
  import cor_detect_pkg::*;

  localparam int PARTS = 2;
  localparam int PRODUCTS = 4;
  localparam int TERM_W = 26;
  localparam int RESET_PERCENT = 1;
  localparam int GAP_PERCENT = 30;

  typedef logic [FFT_W-1:0] operand_t;
  typedef logic [CROSS_FULL_W-1:0] product_t;

  typedef struct {
    operand_t xr;
    operand_t xi;
    operand_t yr;
    operand_t yi;
  } case_t;

  typedef struct {
    case_t operands;
    product_t products[PRODUCTS];
    bit multiplied;
  } beat_t;

  logic clk = 1'b0;
  logic rst_n;
  logic in_valid;
  cor_iq18_t x;
  cor_iq18_t y;
  logic [PRODUCTS-1:0][FFT_W-1:0] multiplicand;
  logic [PRODUCTS-1:0][FFT_W-1:0] multiplier;
  logic [PRODUCTS-1:0] cross_valid;
  logic [PRODUCTS-1:0][CROSS_PRODUCT_W-1:0] product;
  logic stokes_valid;
  logic signed [STOKES_W-1:0] stokes_q;
  logic signed [STOKES_W-1:0] stokes_u;
  logic signed [STOKES_W-1:0] stokes_v;

  logic [PARTS-1:0][FFT_W-1:0] x_parts;
  logic [PARTS-1:0][FFT_W-1:0] y_parts;
  logic [PARTS-1:0][MAG_W-1:0] x_magnitude_r;
  logic [PARTS-1:0][MAG_W-1:0] y_magnitude_r;
  logic [PARTS-1:0][SQUARE_W-1:0] x_square;
  logic [PARTS-1:0][SQUARE_W-1:0] y_square;
  logic [PARTS-1:0][SQUARE_W-1:0] x_square_r[CROSS_STAGES-1];
  logic [PARTS-1:0][SQUARE_W-1:0] y_square_r[CROSS_STAGES-1];

  // Four single multipliers on XrYr, XiYi, XrYi and XiYr
  assign multiplicand = {x.q, x.i, x.q, x.i};
  assign multiplier   = {y.i, y.q, y.q, y.i};

  for (genvar index = 0; index < PRODUCTS; index++) begin : g_cross
    cor_detect_cross u_cross (
        .clk(clk),
        .rst_n(rst_n),
        .i_valid(in_valid),
        .i_multiplicand(multiplicand[index]),
        .i_multiplier(multiplier[index]),
        .o_valid(cross_valid[index]),
        .o_product(product[index])
    );
  end

  // Squares as the detector's power path forms them, one clock for the
  // magnitude and one for the square
  assign x_parts = {x.q, x.i};
  assign y_parts = {y.q, y.i};

  always_ff @(posedge clk) begin
    for (int part = 0; part < PARTS; part++) begin
      x_magnitude_r[part] <= x_parts[part][FFT_W-1] ? MAG_W'(-x_parts[part]) : MAG_W'(x_parts[part]);
      y_magnitude_r[part] <= y_parts[part][FFT_W-1] ? MAG_W'(-y_parts[part]) : MAG_W'(y_parts[part]);
    end
  end

  for (genvar part = 0; part < PARTS; part++) begin : g_square
    cor_detect_square u_square_x (
        .i_magnitude(x_magnitude_r[part]),
        .o_square(x_square[part])
    );
    cor_detect_square u_square_y (
        .i_magnitude(y_magnitude_r[part]),
        .o_square(y_square[part])
    );
  end

  always_ff @(posedge clk) begin
    x_square_r[0] <= x_square;
    y_square_r[0] <= y_square;
    for (int stage = 1; stage < CROSS_STAGES - 1; stage++) begin
      x_square_r[stage] <= x_square_r[stage-1];
      y_square_r[stage] <= y_square_r[stage-1];
    end
  end

  // Stokes terms of one channel
  cor_detect_stokes_term u_stokes (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(in_valid),
      .i_x(x),
      .i_y(y),
      .i_square_x(x_square_r[CROSS_STAGES-2]),
      .i_square_y(y_square_r[CROSS_STAGES-2]),
      .o_valid(stokes_valid),
      .o_q(stokes_q),
      .o_u(stokes_u),
      .o_v(stokes_v)
  );

  always #1 clk = ~clk;

  string outdir;
  int out_file;
  case_t cases[$];
  beat_t flight[$];
  case_t driven;
  int errors = 0;
  int cross_beats = 0;
  int stokes_beats = 0;
  int resets = 0;
  int redriven = 0;
  longint unsigned cycle = 0;
  logic [1:0] reset_history = '1;
  int reset_clocks = 0;
  bit first_after_reset = 1'b0;
  cor_tb_pkg::cor_tb_rng rng;

  // Read the operands of each case, the first four fields of a line
  function automatic bit read_cases(string path);
    int file;
    string line;
    case_t entry;
    file = $fopen(path, "r");
    if (file == 0) return 0;
    while ($fgets(line, file) > 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(line, "%h %h %h %h", entry.xr, entry.xi, entry.yr, entry.yi) != 4) begin
        $error("tb: unreadable case line: %s", line);
        errors++;
        break;
      end
      cases.push_back(entry);
    end
    $fclose(file);
    return 1;
  endfunction

  // Drive one case, or nothing
  function automatic void drive(bit valid, case_t entry);
    in_valid = valid;
    x.i = entry.xr;
    x.q = entry.xi;
    y.i = entry.yr;
    y.q = entry.yi;
  endfunction

  // Follow beats through the multipliers and the Stokes term. A reset drops
  // what is in flight, and the dropped cases are driven again after it, so
  // that every case leaves exactly once and in order.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    reset_history <= {reset_history[0], !rst_n};

    // No output in reset or in the first clock after it, from the first
    // reset edge on
    if (cycle > 0 && reset_history != '0 && (cross_valid != '0 || stokes_valid)) begin
      errors++;
      $error("tb: output valid in or just after reset at cycle %0d", cycle);
    end

    if (!rst_n) begin
      while (flight.size() > 0) begin
        cases.push_front(flight.pop_back().operands);
        redriven++;
      end
    end else begin
      // Products fill the oldest beat that has none
      if (cross_valid != '0) begin
        int index;
        index = 0;
        while (index < flight.size() && flight[index].multiplied) index++;
        if (cross_valid != '1) begin
          errors++;
          $error("tb: multipliers out of step at cycle %0d", cycle);
        end else if (index == flight.size()) begin
          errors++;
          $error("tb: products with no beat in flight at cycle %0d", cycle);
        end else begin
          for (int term = 0; term < PRODUCTS; term++) begin
            flight[index].products[term] = {product[term], CROSS_LSB'(0)};
          end
          flight[index].multiplied = 1'b1;
          cross_beats++;
        end
      end

      // Stokes terms close the oldest beat
      if (stokes_valid) begin
        beat_t beat;
        if (flight.size() == 0 || !flight[0].multiplied) begin
          errors++;
          $error("tb: Stokes terms with no multiplied beat in flight at cycle %0d", cycle);
        end else begin
          beat = flight.pop_front();
          $fdisplay(out_file, "%h %h %h %h %h %h %h %h %h %h %h", beat.operands.xr, beat.operands.xi,
                    beat.operands.yr, beat.operands.yi, beat.products[0], beat.products[1],
                    beat.products[2], beat.products[3], TERM_W'(stokes_u), TERM_W'(stokes_v),
                    TERM_W'(stokes_q));
          stokes_beats++;
        end
      end

      if (in_valid) begin
        beat_t beat;
        beat.operands = driven;
        beat.multiplied = 1'b0;
        flight.push_back(beat);
      end
    end
  end

  // Stop a run that hangs
  cor_tb_watchdog u_watchdog (
      .clk(clk)
  );

  initial begin
    int total;
    outdir = cor_tb_pkg::plusarg_outdir();
    rng = new(cor_tb_pkg::plusarg_seed(32'h5703));
    if (!read_cases({outdir, "/cross_cases.txt"}) || cases.size() == 0) begin
      $error("tb: no cases in %s/cross_cases.txt", outdir);
      $display("TEST FAILED no cases");
      $finish;
    end
    total = cases.size();
    out_file = $fopen({outdir, "/cross_out.txt"}, "w");
    $display("tb: %0d cases", total);

    // Hold reset, offering a beat that must be ignored
    rst_n = 1'b0;
    driven = cases[0];
    drive(1'b1, driven);
    repeat (4) @(negedge clk);
    reset_clocks = 1;

    // Drive the cases with random gaps and resets, and a case in the first
    // clock after every reset
    while (cases.size() > 0 || flight.size() > 0) begin
      first_after_reset = 1'b0;
      if (!rst_n) begin
        reset_clocks--;
        if (reset_clocks == 0) begin
          rst_n = 1'b1;
          first_after_reset = 1'b1;
        end
      end else if (cases.size() > 0 && flight.size() > 0 && rng.chance(RESET_PERCENT)) begin
        rst_n = 1'b0;
        reset_clocks = rng.range(1, 3);
        resets++;
      end
      if (!rst_n) begin
        drive(1'b1, driven);
      end else if (cases.size() > 0 && (first_after_reset || !rng.chance(GAP_PERCENT))) begin
        driven = cases.pop_front();
        drive(1'b1, driven);
      end else begin
        drive(1'b0, driven);
      end
      if (cycle % 5000 == 0) begin
        $display("tb: cycle %0d, %0d of %0d cases out, %0d resets", cycle, stokes_beats, total, resets);
      end
      @(negedge clk);
    end
    drive(1'b0, driven);
    repeat (2 * STOKES_STAGES) @(negedge clk);

    $fclose(out_file);
    $display("tb: %0d cycles, %0d cases, %0d product beats, %0d Stokes beats, %0d resets, %0d cases driven again",
             cycle, total, cross_beats, stokes_beats, resets, redriven);
    if (stokes_beats != total) begin
      errors++;
      $error("tb: %0d Stokes beats for %0d cases", stokes_beats, total);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

endmodule
