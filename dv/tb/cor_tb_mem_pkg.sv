// Memory client model

package cor_tb_mem_pkg;
  import cor_pkg::*;
  import cor_tb_pkg::*;

  // Bench side of a memory client: the memory behind it and the rules for
  // refusals and error responses. Every method is called at a clock edge of
  // the client, in the order the bursts are taken, decided and answered.
  virtual class cor_tb_mem_hooks #(
      parameter int DATA_W = AXI_DATA_W
  );
    pure virtual function logic [DATA_W-1:0] read_beat(longint beat);

    pure virtual function void write_beat(longint beat, logic [DATA_W-1:0] data);

    // Tag a burst as it is taken, once
    virtual function int tag(cor_mem_req_t req, bit write);
      return 0;
    endfunction

    // Refuse a burst at its window decision, chosen as it is taken
    virtual function bit refuse(cor_mem_req_t req, int tag, bit write);
      return 0;
    endfunction

    // Answer one read beat with an error
    virtual function bit read_error(cor_mem_req_t req, int tag);
      return 0;
    endfunction

    // Answer a write burst with an error, called once at its response after
    // its beats land
    virtual function bit write_error(cor_mem_req_t req, int tag);
      return 0;
    endfunction
  endclass

  // Read and write client of the memory manager. A burst is decided (passed
  // or refused) some clocks after it is taken, in order. Read data is taken
  // from memory as the burst is taken and returned after the latency, one
  // beat a clock. Write data lands at the response, which follows the last
  // beat by the latency. A refused write's data is still pulled and dropped.
  class cor_tb_mem_model #(
      parameter int DATA_W = AXI_DATA_W
  );
    typedef struct {
      longint due;
      longint serial;
      cor_mem_req_t req;
      int tag;
      bit refuse;
      bit decided;
      int beats;
    } burst_t;

    // Settings
    int decide_min = 1;
    int decide_max = 3;
    int rd_latency_min = 1;
    int rd_latency_max = 1;
    int wr_latency_min = 1;
    int wr_latency_max = 1;
    int beat_percent = 100;
    int max_reads = 1024;
    int max_writes = 1024;
    bit data_first = 1'b0;
    cor_tb_mem_hooks #(DATA_W) hooks;
    cor_tb_rng rng;
    int errors = 0;

    // Outputs of the last clock
    bit rd_pass;
    bit rd_fault;
    int rd_decision_tag;
    bit rd_data_valid;
    logic [DATA_W-1:0] rd_data;
    bit rd_last;
    bit rd_err;
    int rd_data_tag;
    bit wr_pass;
    bit wr_fault;
    int wr_decision_tag;
    bit wr_resp_valid;
    bit wr_resp_err;
    int wr_resp_tag;

    // Bursts in flight
    burst_t rd_decide_q[$];
    burst_t rd_data_q[$];
    logic [DATA_W-1:0] rd_beat_q[$];
    longint rd_decide_last;
    int rd_beat;
    burst_t wr_q[$];
    longint wr_decide_due[$];
    burst_t wr_resp_q[$];
    logic [DATA_W-1:0] wr_staged[longint];
    longint wr_decide_last;
    longint wr_resp_last;
    longint wr_serial;

    function new(cor_tb_rng rng);
      this.rng = rng;
      clear();
    endfunction

    // Drop every burst, as at a reset
    function void clear();
      rd_decide_q.delete();
      rd_data_q.delete();
      rd_beat_q.delete();
      rd_decide_last = 0;
      rd_beat = 0;
      wr_q.delete();
      wr_decide_due.delete();
      wr_resp_q.delete();
      wr_staged.delete();
      wr_decide_last = 0;
      wr_resp_last = 0;
      wr_serial = 0;
      quiet();
    endfunction

    function void quiet();
      rd_pass = 1'b0;
      rd_fault = 1'b0;
      rd_data_valid = 1'b0;
      rd_last = 1'b0;
      rd_err = 1'b0;
      wr_pass = 1'b0;
      wr_fault = 1'b0;
      wr_resp_valid = 1'b0;
      wr_resp_err = 1'b0;
    endfunction

    // Write bursts that may take a data beat in the next clock
    function int owed();
      int count;
      count = 0;
      foreach (wr_q[k]) begin
        if (wr_q[k].beats <= int'(wr_q[k].req.len) && (data_first || wr_q[k].decided)) count++;
      end
      return count;
    endfunction

    function bit busy();
      return rd_data_q.size() != 0 || wr_q.size() != 0 || wr_resp_q.size() != 0;
    endfunction

    // One clock edge: the handshakes sampled at it, and the outputs for the
    // next clock
    function void clock(longint cycle, bit rd_take, cor_mem_req_t rd_req, bit wr_take,
                        cor_mem_req_t wr_req, bit wr_beat_take, logic [DATA_W-1:0] wr_beat);
      if (hooks == null) $fatal(1, "memory client without hooks");
      quiet();
      read_clock(cycle, rd_take, rd_req);
      write_clock(cycle, wr_take, wr_req, wr_beat_take, wr_beat);
    endfunction

    function longint staged(longint serial, int beat);
      return serial * 256 + longint'(beat);
    endfunction

    function longint decide_at(longint cycle, longint last);
      longint due;
      due = cycle + longint'(rng.range(decide_min, decide_max));
      return (due <= last) ? last + 1 : due;
    endfunction

    function longint answer_at(longint cycle, int low, int high);
      return cycle + longint'(rng.range(low, high));
    endfunction

    function void read_clock(longint cycle, bit take, cor_mem_req_t req);
      // Take a burst and choose its decision
      if (take) begin
        burst_t burst;
        burst.req = req;
        burst.tag = hooks.tag(req, 1'b0);
        burst.refuse = hooks.refuse(req, burst.tag, 1'b0);
        burst.due = decide_at(cycle, rd_decide_last);
        rd_decide_last = burst.due;
        rd_decide_q.push_back(burst);
        if (!burst.refuse) begin
          if (rd_data_q.size() >= max_reads) begin
            $error("more than %0d reads in flight", max_reads);
            errors++;
          end
          burst.due = answer_at(cycle, rd_latency_min, rd_latency_max);
          rd_data_q.push_back(burst);
          for (int b = 0; b <= int'(req.len); b++) begin
            rd_beat_q.push_back(hooks.read_beat((longint'(req.addr) >> 6) + longint'(b)));
          end
        end
      end

      // Decide the oldest burst; a refused one gets no data
      if (rd_decide_q.size() != 0 && rd_decide_q[0].due <= cycle) begin
        rd_pass = !rd_decide_q[0].refuse;
        rd_fault = rd_decide_q[0].refuse;
        rd_decision_tag = rd_decide_q[0].tag;
        void'(rd_decide_q.pop_front());
      end

      // Return one beat of the oldest burst that is due
      if (rd_data_q.size() != 0 && rd_data_q[0].due <= cycle && rng.chance(beat_percent)) begin
        rd_data_valid = 1'b1;
        rd_data = rd_beat_q.pop_front();
        rd_err = hooks.read_error(rd_data_q[0].req, rd_data_q[0].tag);
        rd_data_tag = rd_data_q[0].tag;
        if (rd_beat == int'(rd_data_q[0].req.len)) begin
          rd_last = 1'b1;
          rd_beat = 0;
          void'(rd_data_q.pop_front());
        end else begin
          rd_beat++;
        end
      end
    endfunction

    function void write_clock(longint cycle, bit take, cor_mem_req_t req, bit beat_take,
                              logic [DATA_W-1:0] beat);
      // Take a burst and choose its decision
      if (take) begin
        burst_t burst;
        if (wr_q.size() + wr_resp_q.size() >= max_writes) begin
          $error("more than %0d writes in flight", max_writes);
          errors++;
        end
        burst.req = req;
        burst.serial = wr_serial++;
        burst.tag = hooks.tag(req, 1'b1);
        burst.refuse = hooks.refuse(req, burst.tag, 1'b1);
        burst.decided = 1'b0;
        burst.beats = 0;
        burst.due = 0;
        wr_decide_last = decide_at(cycle, wr_decide_last);
        wr_decide_due.push_back(wr_decide_last);
        wr_q.push_back(burst);
      end

      // Pull a data beat for the oldest burst still short of data
      if (beat_take) begin
        int n;
        n = -1;
        foreach (wr_q[k]) begin
          if (n < 0 && wr_q[k].beats <= int'(wr_q[k].req.len)) n = k;
        end
        if (n < 0 || !(data_first || wr_q[n].decided)) begin
          $error("write data beat with no burst owed");
          errors++;
        end else begin
          wr_staged[staged(wr_q[n].serial, wr_q[n].beats)] = beat;
          wr_q[n].beats++;
        end
      end

      // Decide the oldest burst still undecided
      if (wr_decide_due.size() != 0 && wr_decide_due[0] <= cycle) begin
        foreach (wr_q[k]) begin
          if (!wr_q[k].decided) begin
            wr_q[k].decided = 1'b1;
            wr_pass = !wr_q[k].refuse;
            wr_fault = wr_q[k].refuse;
            wr_decision_tag = wr_q[k].tag;
            break;
          end
        end
        void'(wr_decide_due.pop_front());
      end

      // Bursts with their data and their decision leave in order
      while (wr_q.size() != 0 && wr_q[0].decided && wr_q[0].beats > int'(wr_q[0].req.len)) begin
        burst_t burst;
        burst = wr_q.pop_front();
        if (burst.refuse) begin
          for (int b = 0; b < burst.beats; b++) wr_staged.delete(staged(burst.serial, b));
        end else begin
          burst.due = answer_at(cycle, wr_latency_min, wr_latency_max);
          if (burst.due <= wr_resp_last) burst.due = wr_resp_last + 1;
          wr_resp_last = burst.due;
          wr_resp_q.push_back(burst);
        end
      end

      // Answer the oldest burst that is due, its data landing first
      if (wr_resp_q.size() != 0 && wr_resp_q[0].due <= cycle) begin
        burst_t burst;
        burst = wr_resp_q.pop_front();
        for (int b = 0; b < burst.beats; b++) begin
          hooks.write_beat((longint'(burst.req.addr) >> 6) + longint'(b),
                           wr_staged[staged(burst.serial, b)]);
          wr_staged.delete(staged(burst.serial, b));
        end
        wr_resp_valid = 1'b1;
        wr_resp_err = hooks.write_error(burst.req, burst.tag);
        wr_resp_tag = burst.tag;
      end
    endfunction
  endclass
endpackage
