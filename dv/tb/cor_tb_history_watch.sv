// Record write-back watcher

module cor_tb_history_watch
  import cor_pkg::*;
  import cor_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_awvalid,
    input logic i_awready,
    input logic [AXI_ID_W-1:0] i_awid,
    input logic [AXI_ADDR_W-1:0] i_awaddr,
    input logic [AXI_LEN_W-1:0] i_awlen,
    input logic i_bvalid,
    input logic i_bready,
    input logic [AXI_ID_W-1:0] i_bid,
    input logic i_arvalid,
    input logic i_arready,
    input logic [AXI_ID_W-1:0] i_arid,
    input logic [AXI_ADDR_W-1:0] i_araddr,
    input logic [AXI_LEN_W-1:0] i_arlen
);

  localparam logic [AXI_ID_W-1:0] RECORD_WRITE_ID = AXI_ID_W'(5);
  localparam logic [AXI_ID_W-1:0] RECORD_READ_ID = AXI_ID_W'(9);
  localparam int RECENT_WRITES = 256;

  // A prefetch issued this soon after the response of a write to its record is taken as one
  // that waited for that response
  localparam longint unsigned WAITED_CLOCKS = 16;

  typedef struct {
    logic [AXI_ADDR_W-1:0] first;
    logic [AXI_ADDR_W-1:0] last;
    longint unsigned answered;
  } span_t;

  bit enabled;
  span_t pending[$];
  span_t recent[$];
  longint unsigned now;
  int unsigned record_writes;
  int unsigned record_reads;
  int unsigned waited_reads;
  int unsigned violations;

  function automatic logic overlaps(input span_t a, input span_t b);
    return a.first <= b.last && b.first <= a.last;
  endfunction

  function automatic span_t burst_span(input logic [AXI_ADDR_W-1:0] addr,
                                       input logic [AXI_LEN_W-1:0] len);
    span_t span;
    span.first = addr;
    span.last = addr + AXI_ADDR_W'((longint'(len) + 1) * BEAT_BYTES - 1);
    span.answered = 0;
    return span;
  endfunction

  // Follow record write-backs and prefetches at the memory port
  task automatic watch_port();
    span_t span;
    span_t done;
    now++;
    if (!rst_n) begin
      pending.delete();
      recent.delete();
    end else begin
      // Retire responses before checking reads, so that a prefetch in the clock of its
      // response counts as waiting. Responses of one ID return in order.
      if (i_bvalid && i_bready && i_bid == RECORD_WRITE_ID) begin
        if (pending.size() == 0) begin
          violations++;
          $error("history: record write response with no record write outstanding");
        end else begin
          done = pending.pop_front();
          done.answered = now;
          recent.push_back(done);
          if (recent.size() > RECENT_WRITES) void'(recent.pop_front());
        end
      end
      if (i_arvalid && i_arready && i_arid == RECORD_READ_ID) begin
        span = burst_span(i_araddr, i_arlen);
        record_reads++;
        foreach (pending[k]) begin
          if (overlaps(span, pending[k])) begin
            violations++;
            $error("history: prefetch at %h issued while the write-back at %h is unanswered",
                   span.first, pending[k].first);
          end
        end
        foreach (recent[k]) begin
          if (overlaps(span, recent[k]) && now - recent[k].answered <= WAITED_CLOCKS) begin
            waited_reads++;
            break;
          end
        end
      end

      if (i_awvalid && i_awready && i_awid == RECORD_WRITE_ID) begin
        pending.push_back(burst_span(i_awaddr, i_awlen));
        record_writes++;
      end
    end
  endtask

  // Watch only in tests that ask for it with +history_watch
  initial begin
    enabled = $test$plusargs("history_watch");
    now = 0;
    record_writes = 0;
    record_reads = 0;
    waited_reads = 0;
    violations = 0;
    if (enabled) begin
      forever begin
        @(posedge clk);
        watch_port();
      end
    end
  end

  // Report the counts for the check script
  final begin
    int fd;
    if (enabled) begin
      fd = $fopen({plusarg_outdir(), "/history.txt"}, "w");
      if (fd != 0) begin
        $fwrite(fd, "record_writes %0d\nrecord_reads %0d\nwaited_reads %0d\nviolations %0d\n",
                record_writes, record_reads, waited_reads, violations);
        $fclose(fd);
      end
      $display("history: %0d record writes, %0d prefetches, %0d waited for a response, %0d early",
               record_writes, record_reads, waited_reads, violations);
    end
  end

endmodule
