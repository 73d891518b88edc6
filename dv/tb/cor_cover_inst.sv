// Instance register cover points

module cor_cover_inst
  import cor_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cor_inst_state_e i_state,
    input logic i_accept,
    input logic i_fault_taken,
    input logic i_stop_taken,
    input logic i_clear_taken,
    input logic i_commit_done,
    input logic i_commit_accept,
    input cor_commit_e i_commit_result,
    input logic i_busy_refuse,
    input logic i_status_w1c,
    input logic [5:0] i_w1c_mask,
    input logic [5:0] i_irq_set,
    input logic i_pop_cmd,
    input logic [QUEUE_LEVEL_W-1:0] i_cand_level
);

  logic refused;

  assign refused = i_commit_done && !i_commit_accept;

  // State transitions
  cover_inst_idle_to_running :
  cover property (@(posedge clk) disable iff (!rst_n) i_accept && (i_state == INST_IDLE));
  cover_inst_running_commit :
  cover property (@(posedge clk) disable iff (!rst_n) i_accept && (i_state == INST_RUNNING));
  cover_inst_running_to_idle :
  cover property (@(posedge clk) disable iff (!rst_n) i_stop_taken);
  cover_inst_running_to_faulted :
  cover property (@(posedge clk) disable iff (!rst_n) i_fault_taken);
  cover_inst_faulted_to_idle :
  cover property (@(posedge clk) disable iff (!rst_n) i_clear_taken);

  // Commit refusal reasons
  cover_commit_busy :
  cover property (@(posedge clk) disable iff (!rst_n) i_busy_refuse);
  cover_commit_range :
  cover property (@(posedge clk) disable iff (!rst_n) refused && (i_commit_result == COMMIT_RANGE));
  cover_commit_load :
  cover property (@(posedge clk) disable iff (!rst_n) refused && (i_commit_result == COMMIT_LOAD));
  cover_commit_delay :
  cover property (@(posedge clk) disable iff (!rst_n) refused && (i_commit_result == COMMIT_DELAY));
  cover_commit_step :
  cover property (@(posedge clk) disable iff (!rst_n) refused && (i_commit_result == COMMIT_STEP));
  cover_commit_nf :
  cover property (@(posedge clk) disable iff (!rst_n) refused && (i_commit_result == COMMIT_NF));
  cover_commit_window_size :
  cover property (@(posedge clk) disable iff (!rst_n) refused && (i_commit_result == COMMIT_WINDOW_SIZE));
  cover_commit_window_overlap :
  cover property (@(posedge clk) disable iff (!rst_n)
      refused && (i_commit_result == COMMIT_WINDOW_OVERLAP));
  cover_commit_quota :
  cover property (@(posedge clk) disable iff (!rst_n) refused && (i_commit_result == COMMIT_QUOTA));
  cover_commit_fetch :
  cover property (@(posedge clk) disable iff (!rst_n) refused && (i_commit_result == COMMIT_FETCH));

  // Status event meeting its W1C write
  cover_inst_event_w1c :
  cover property (@(posedge clk) disable iff (!rst_n) i_status_w1c && ((i_w1c_mask & i_irq_set) != '0));

  // Pop of an empty queue
  cover_pop_empty :
  cover property (@(posedge clk) disable iff (!rst_n) i_pop_cmd && (i_cand_level == '0));

endmodule
