// Dedispersion channel delays

module cor_dedisp_delay
  import cor_pkg::*;
  import cor_dedisp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Delay table writes into the shadow bank
    input logic i_delay_wr_valid,
    input logic [CHAN_W-1:0] i_delay_wr_addr,
    input logic [UFRAC_W-1:0] i_delay_wr_data,
    input logic i_write_bank,

    // One channel of the job's channel block a clock, from the job's bank
    input logic i_read,
    input logic i_read_bank,
    input logic [CHAN_W-1:0] i_read_chan,
    input logic [BLOCK_CHAN_W-1:0] i_read_index,
    input logic [BDM_W-1:0] i_bdm_lo,
    input logic [TRIAL_W-1:0] i_trials,
    input logic [DMSTEP_W-1:0] i_dm_step,
    input logic i_half,

    // Tile range of each channel as it is stored
    output logic o_busy,
    output logic o_entry_valid,
    output logic [REL_TILE_W-1:0] o_entry_tile_lo,
    output logic [REL_TILE_W-1:0] o_entry_tile_hi,

    // Stored entries of both halves
    output logic [1:0][BLOCK_CHANS-1:0][UFRAC_W-1:0] o_ufrac,
    output logic [1:0][BLOCK_CHANS-1:0][REL_TILE_W-1:0] o_tile_lo,
    output logic [1:0][BLOCK_CHANS-1:0][REL_TILE_W-1:0] o_tile_hi
);

  localparam int PREP_STAGES = 4;

  logic [PREP_STAGES-1:0] prep_valid_r;
  logic [PREP_STAGES-1:0][BLOCK_CHAN_W-1:0] prep_index_r;
  logic [UFRAC_W-1:0] table_rdata[2];
  logic [1:0] table_write;
  logic read_bank_r;
  logic [BDM_W-1:0] bdm_hi_r;
  logic [UFRAC_W-1:0] ufrac_r;
  logic [UFRAC_W-1:0] ufrac_mid_r;
  logic [UFRAC_W-1:0] ufrac_hold_r;
  logic [BDM_W+7:0] lo_lo_r;
  logic [BDM_W+7:0] lo_hi_r;
  logic [BDM_W+7:0] hi_lo_r;
  logic [BDM_W+7:0] hi_hi_r;
  logic [ENGINE_DELAY_W-1:0] delay_lo_r;
  logic [ENGINE_DELAY_W-1:0] delay_hi_r;
  logic [BDM_W+UFRAC_W-1:0] product_lo;
  logic [BDM_W+UFRAC_W-1:0] product_hi;
  logic [REL_TILE_W-1:0] tile_lo;
  logic [REL_TILE_W-1:0] tile_hi;

  // Delay table, active and shadow banks
  for (genvar b = 0; b < 2; b++) begin : g_table
    assign table_write[b] = i_delay_wr_valid && (i_write_bank == 1'(b));

    cor_ram_sp #(
        .DEPTH(MAX_CHANNELS),
        .WIDTH(UFRAC_W)
    ) u_table (
        .clk(clk),
        .i_en(table_write[b] || (i_read && (i_read_bank == 1'(b)))),
        .i_we(table_write[b]),
        .i_addr(table_write[b] ? i_delay_wr_addr : i_read_chan),
        .i_wdata(i_delay_wr_data),
        .o_rdata(table_rdata[b])
    );
  end

  // Track the reads through the product stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_valid_r <= '0;
    end else begin
      prep_valid_r <= {prep_valid_r[PREP_STAGES-2:0], i_read};
    end
  end

  always_ff @(posedge clk) begin
    prep_index_r <= {prep_index_r[PREP_STAGES-2:0], i_read_index};
    read_bank_r  <= i_read_bank;
  end

  // Delay products, split in bytes of u for timing
  assign product_lo = (BDM_W + UFRAC_W)'(lo_lo_r) + ((BDM_W + UFRAC_W)'(lo_hi_r) << 8);
  assign product_hi = (BDM_W + UFRAC_W)'(hi_lo_r) + ((BDM_W + UFRAC_W)'(hi_hi_r) << 8);
  assign tile_lo = REL_TILE_W'(delay_lo_r >> 4);
  assign tile_hi = REL_TILE_W'((32'(delay_hi_r) + BLOCK_SAMPLES - 1) >> 4);

  always_ff @(posedge clk) begin
    ufrac_r <= table_rdata[read_bank_r];
    lo_lo_r <= i_bdm_lo * ufrac_r[7:0];
    lo_hi_r <= i_bdm_lo * ufrac_r[15:8];
    hi_lo_r <= bdm_hi_r * ufrac_r[7:0];
    hi_hi_r <= bdm_hi_r * ufrac_r[15:8];
    delay_lo_r <= ENGINE_DELAY_W'((product_lo + (1 << 23)) >> 24);
    delay_hi_r <= ENGINE_DELAY_W'((product_hi + (1 << 23)) >> 24);
    bdm_hi_r <= i_bdm_lo + BDM_W'(i_trials - 1'b1) * BDM_W'(i_dm_step);
  end

  always_ff @(posedge clk) begin
    ufrac_mid_r  <= ufrac_r;
    ufrac_hold_r <= ufrac_mid_r;
  end

  // Store each channel's tile range and delay fraction
  always_ff @(posedge clk) begin
    if (prep_valid_r[PREP_STAGES-1]) begin
      o_ufrac[i_half][prep_index_r[PREP_STAGES-1]]   <= ufrac_hold_r;
      o_tile_lo[i_half][prep_index_r[PREP_STAGES-1]] <= tile_lo;
      o_tile_hi[i_half][prep_index_r[PREP_STAGES-1]] <= tile_hi;
    end
  end

  assign o_busy = (prep_valid_r != '0);
  assign o_entry_valid = prep_valid_r[PREP_STAGES-1];
  assign o_entry_tile_lo = tile_lo;
  assign o_entry_tile_hi = tile_hi;

`ifndef SYNTHESIS
  // A table write never takes the clock of a read from its bank
  for (genvar b = 0; b < 2; b++) begin : g_table_check
    a_write_read_apart :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_write[b] |-> !(i_read && i_read_bank == 1'(b)));
  end

  // Delays stay within the specification's limit, and each channel's tiles fit the window
  a_delay_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      prep_valid_r[PREP_STAGES-1] |-> delay_hi_r <= ENGINE_DELAY_W'(MAX_DELAY) &&
      delay_lo_r <= delay_hi_r && 32'(tile_hi - tile_lo) < WIN_UNITS);
`endif

endmodule
