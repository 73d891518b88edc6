// Global register cover points

module cor_cover_global
  import cor_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_chan_busy_refuse,
    input logic i_chan_done,
    input logic i_ring_done,
    input logic i_admit_accept,
    input cor_commit_e i_admit_result,
    input logic i_write_held,
    input logic i_coef_word,
    input logic i_table_word,
    input logic i_table_hold,
    input logic i_active_wait,
    input logic i_delay_word,
    input logic i_engine_hold,
    input logic i_status_w1c,
    input logic [7:0] i_w1c_mask,
    input logic [7:0] i_irq_set,
    input logic i_queue_push,
    input logic i_queue_pop,
    input logic [2:0] i_queue_count
);

  logic chan_refused;
  logic ring_refused;

  assign chan_refused = i_chan_done && !i_admit_accept;
  assign ring_refused = i_ring_done && !i_admit_accept;

  // Mode commit refusal reasons
  cover_mode_commit_busy :
  cover property (@(posedge clk) disable iff (!rst_n) i_chan_busy_refuse);
  cover_mode_commit_nf :
  cover property (@(posedge clk) disable iff (!rst_n) chan_refused && (i_admit_result == COMMIT_NF));
  cover_mode_commit_window_size :
  cover property (@(posedge clk) disable iff (!rst_n)
      chan_refused && (i_admit_result == COMMIT_WINDOW_SIZE));

  // Ring enable refusal reasons
  cover_ring_enable_range :
  cover property (@(posedge clk) disable iff (!rst_n) ring_refused && (i_admit_result == COMMIT_RANGE));
  cover_ring_enable_window_size :
  cover property (@(posedge clk) disable iff (!rst_n)
      ring_refused && (i_admit_result == COMMIT_WINDOW_SIZE));
  cover_ring_enable_overlap :
  cover property (@(posedge clk) disable iff (!rst_n)
      ring_refused && (i_admit_result == COMMIT_WINDOW_OVERLAP));
  cover_ring_enable_quota :
  cover property (@(posedge clk) disable iff (!rst_n) ring_refused && (i_admit_result == COMMIT_QUOTA));

  // Held table writes
  cover_table_write_held :
  cover property (@(posedge clk) disable iff (!rst_n) i_write_held && i_coef_word && i_table_hold);
  cover_gain_delay_write_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      i_write_held && i_table_word && i_active_wait && !i_table_hold);
  cover_delay_write_engine_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      i_write_held && i_delay_word && i_engine_hold && !i_active_wait && !i_table_hold);

  // Admission queue: a request taken while another waits behind it, and a
  // request queued in the clock that the head is taken
  cover_admit_pop_behind :
  cover property (@(posedge clk) disable iff (!rst_n) i_queue_pop && (i_queue_count >= 3'd2));
  cover_admit_push_at_pop :
  cover property (@(posedge clk) disable iff (!rst_n) i_queue_push && i_queue_pop);

  // Status event meeting its W1C write
  cover_global_event_w1c :
  cover property (@(posedge clk) disable iff (!rst_n) i_status_w1c && ((i_w1c_mask & i_irq_set) != '0));

endmodule
