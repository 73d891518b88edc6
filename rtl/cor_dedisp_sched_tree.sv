// Tree job split of one instance

module cor_dedisp_sched_tree
  import cor_pkg::*;
  import cor_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // A new block of R entries with N_DM roots, a grant of the next job, a restart
    input logic i_load,
    input logic [ENTRY_IDX_W-1:0] i_entries,
    input logic [NDM_W-1:0] i_ndm,
    input logic i_grant,
    input logic i_clear,

    // Next job
    output logic o_valid,
    output logic [ENTRY_IDX_W-1:0] o_first_entry,
    output logic [JOB_ENTRIES_W-1:0] o_entries,
    output logic [JOB_ROOTS_W-1:0] o_roots,
    output logic [DM_W-1:0] o_first_trial,
    output logic o_first,
    output logic o_last,
    output logic [CHARGE_W-1:0] o_charge
);

  localparam int STAGES = 4;
  localparam int SPAN_W = ENTRY_IDX_W + 1;

  logic [STAGES-1:0] stage_r;
  logic [ENTRY_IDX_W-1:0] total_r;
  logic [ENTRY_IDX_W-1:0] root_start_r;
  logic [ENTRY_IDX_W-1:0] start_r;
  logic [SPAN_W-1:0] nonroot_r;
  logic [SPAN_W-1:0] rest_r;
  logic [DM_W-1:0] past_r;
  logic [JOB_ENTRIES_W-1:0] entries_r;
  logic [JOB_ROOTS_W-1:0] roots_r;
  logic first_r;
  logic last_r;
  logic [CHARGE_W-1:0] charge_r;
  logic valid_r;

  // A job ends at its 256th entry, its 64th root entry or the block's last
  // entry, and is charged K_row per entry, K_root per root entry and K_block
  // for the block's first job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_r <= '0;
      valid_r <= 1'b0;
    end else begin
      stage_r <= {stage_r[STAGES-2:0], 1'b0};
      if (stage_r[STAGES-1]) begin
        valid_r <= 1'b1;
      end
      if (i_grant) begin
        valid_r <= 1'b0;
        stage_r <= {{(STAGES - 1) {1'b0}}, !last_r};
      end
      if (i_load) begin
        valid_r <= 1'b0;
        stage_r <= {{(STAGES - 1) {1'b0}}, 1'b1};
      end
      if (i_clear) begin
        valid_r <= 1'b0;
        stage_r <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    logic [SPAN_W-1:0] bound;
    logic [SPAN_W-1:0] nonroot_used;
    if (i_load) begin
      total_r <= i_entries;
      root_start_r <= i_entries - ENTRY_IDX_W'(i_ndm);
      start_r <= '0;
    end else if (i_grant) begin
      start_r <= start_r + ENTRY_IDX_W'(entries_r);
    end

    // Entries left before the roots and in the block
    if (stage_r[0]) begin
      nonroot_r <= (root_start_r > start_r) ? SPAN_W'(root_start_r - start_r) : '0;
      rest_r <= SPAN_W'(total_r - start_r);
      past_r <= (start_r > root_start_r) ? DM_W'(start_r - root_start_r) : '0;
    end

    // Job size
    if (stage_r[1]) begin
      bound = SPAN_W'(JOB_ENTRIES_MAX);
      if (nonroot_r + SPAN_W'(JOB_ROOTS_MAX) < bound) begin
        bound = nonroot_r + SPAN_W'(JOB_ROOTS_MAX);
      end
      if (rest_r < bound) begin
        bound = rest_r;
      end
      entries_r <= JOB_ENTRIES_W'(bound);
      last_r <= (rest_r == bound);
      first_r <= (start_r == '0);
    end

    // Root entries of the job
    if (stage_r[2]) begin
      nonroot_used = (nonroot_r < SPAN_W'(entries_r)) ? nonroot_r : SPAN_W'(entries_r);
      roots_r <= JOB_ROOTS_W'(SPAN_W'(entries_r) - nonroot_used);
    end

    // Nominal charge
    if (stage_r[3]) begin
      charge_r <= CHARGE_W'(K_ROW) * CHARGE_W'(entries_r - JOB_ENTRIES_W'(roots_r)) +
          CHARGE_W'(K_ROOT) * CHARGE_W'(roots_r) + (first_r ? CHARGE_W'(K_BLOCK) : '0);
    end
  end

  assign o_valid = valid_r;
  assign o_first_entry = start_r;
  assign o_entries = entries_r;
  assign o_roots = roots_r;
  assign o_first_trial = past_r;
  assign o_first = (start_r == '0);
  assign o_last = last_r;
  assign o_charge = charge_r;

`ifndef SYNTHESIS
  // Job limits of the specification
  a_job_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_valid |-> (o_entries != '0) && (32'(o_entries) <= JOB_ENTRIES_MAX) && (32'(o_roots) <= JOB_ROOTS_MAX) &&
      (32'(o_roots) <= 32'(o_entries)));

  // A job's roots are its last entries, and the block ends with its roots
  a_roots_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_valid && o_roots != '0 |-> 32'(o_first_entry) + 32'(o_entries) - 32'(o_roots) >= 32'(root_start_r));
  a_block_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_valid |-> o_last == (32'(o_first_entry) + 32'(o_entries) == 32'(total_r)));

  // No grant while the next job is being sized
  a_grant_sized :
  assert property (@(posedge clk) disable iff (!rst_n) i_grant |-> o_valid);
`endif

endmodule
