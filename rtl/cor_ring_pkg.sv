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
