// Voltage ring internal types

package cor_ring_pkg;

  import cor_pkg::*;

  // Segment table operations
  typedef enum logic [1:0] {
    SEG_OP_RESERVE = 2'd0,
    SEG_OP_CLOSE = 2'd1,
    SEG_OP_PIN = 2'd2,
    SEG_OP_UNPIN = 2'd3
  } cor_seg_op_e;

  typedef struct packed {
    cor_seg_op_e op;
    logic [SEG_W-1:0] segment;
    logic [INST_W-1:0] inst;
    cor_seg_entry_t entry;
  } cor_seg_req_t;

  // Slot table word, written when a slot is closed
  typedef struct packed {
    logic [SEG_W-1:0] segment;
    logic [FRAME_W-1:0] head_frame;
    logic [FRAME_W-1:0] tail_frame;
    logic tail_done;
  } cor_slot_info_t;

  // Accepted trigger request, trigger unit to walk and dump scheduler
  typedef struct packed {
    logic [INST_W-1:0] inst;
    logic [FRAME_W-1:0] span_start;
    logic [FRAME_W-1:0] span_end;
    logic [SEG_CNT_W-1:0] quota;
    logic [SLOT_SEQ_W-1:0] trigger;
  } cor_span_t;

  // Pin operation, walk to sequencer and back
  typedef struct packed {
    logic [INST_W-1:0] inst;
    logic generation;
    logic [SLOT_SEQ_W-1:0] slot;
    logic [SEG_W-1:0] segment;
  } cor_pin_op_t;

  // Pinned slot of a span, in slot order
  typedef struct packed {
    logic [SEG_W-1:0] segment;
    logic lost_before;
  } cor_pin_entry_t;

  // Dump packet command, ring control to the dump mover. The header beat is sent first,
  // then the segment's bytes from addr.
  typedef struct packed {
    logic [INST_W-1:0] inst;
    logic [AXI_ADDR_W-1:0] addr;
    logic [SEG_BYTES_W-1:0] bytes;
    logic last_of_span;
    logic [DUMP_TDATA_W-1:0] header;
  } cor_dump_cmd_t;

endpackage
