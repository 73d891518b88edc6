// Dump mover unit testbench

module tb_ring_dump;
  import cor_pkg::*;
  import cor_ring_pkg::*;

  localparam int READ_CAP = 2;
  localparam int PAGE_BEAT_COUNT = PAGE_BYTES / BEAT_BYTES;
  localparam int THROUGHPUT_LATENCY = 100;

  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_STALLS
  } ready_mode_e;

  // Expected packet, with the beats that must arrive as errors
  class packet_c;
    int id;
    logic [AXI_ADDR_W-1:0] addr;
    int bytes;
    int beats;
    int inst;
    bit last_of_span;
    logic [DUMP_TDATA_W-1:0] header;
    bit bad[];
  endclass

  // One read burst as the memory and the mover see it
  class read_c;
    packet_c packet;
    int first_beat;
    int beats;
    logic [AXI_ADDR_W-1:0] addr;
    longint decide_at;
    longint data_at;
    bit refuse;
    bit answered;
    int delivered;
  endclass

  logic clk = 1'b0;
  logic rst_n;
  always #1ns clk = ~clk;

  // Device under test
  logic cmd_valid;
  logic cmd_ready;
  cor_dump_cmd_t cmd;
  logic done_valid;
  logic [INST_W-1:0] done_inst;
  logic done_last_of_span;
  logic idle;
  logic rd_error;
  logic rd_req_valid;
  logic rd_req_ready;
  cor_mem_req_t rd_req;
  logic rd_data_valid;
  logic [AXI_DATA_W-1:0] rd_data;
  logic rd_last;
  logic rd_err;
  logic rd_req_fault;
  logic tvalid;
  logic tready;
  logic [DUMP_TDATA_W-1:0] tdata;
  logic [DUMP_TKEEP_W-1:0] tkeep;
  logic tlast;
  logic [DUMP_TUSER_W-1:0] tuser;
  logic [DUMP_TID_W-1:0] tid;

  cor_ring_dump u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .i_cmd_valid(cmd_valid),
      .o_cmd_ready(cmd_ready),
      .i_cmd(cmd),
      .o_done_valid(done_valid),
      .o_done_inst(done_inst),
      .o_done_last_of_span(done_last_of_span),
      .o_idle(idle),
      .o_rd_error(rd_error),
      .o_rd_req_valid(rd_req_valid),
      .i_rd_req_ready(rd_req_ready),
      .o_rd_req(rd_req),
      .i_rd_data_valid(rd_data_valid),
      .i_rd_data(rd_data),
      .i_rd_last(rd_last),
      .i_rd_err(rd_err),
      .i_rd_req_fault(rd_req_fault),
      .o_dump_tvalid(tvalid),
      .i_dump_tready(tready),
      .o_dump_tdata(tdata),
      .o_dump_tkeep(tkeep),
      .o_dump_tlast(tlast),
      .o_dump_tuser(tuser),
      .o_dump_tid(tid)
  );

  // Scenario knobs, set by the phase sequence
  int cmd_budget;
  int cmd_percent;
  int ready_percent;
  ready_mode_e ready_mode;
  int latency_min;
  int latency_max;
  int decide_extra_max;
  int refuse_percent;
  int refuse_all;
  int window_flip_per_mille;
  bit refuse_after_first;
  int align_percent;
  bit window_closed;
  int error_per_mille;
  int gap_percent;
  int req_ready_percent;
  int size_mode;
  bit reset_request;

  // Model state
  longint cycle;
  int errors;
  int next_packet_id;
  packet_c stream_q[$];
  packet_c read_q[$];
  int read_beat;
  read_c decide_q[$];
  read_c data_q[$];
  read_c mover_q[$];
  int mem_outstanding;
  longint last_decide;
  bit pair_tainted;
  int stream_beat;
  bit expect_rd_error;
  int stall_left;
  int run_left;

  // Command and reset state
  packet_c pending_packet;
  bit cmd_accepted;
  bit prev_rst_n;
  int reset_left;

  // Outputs expected in the next clock
  bit expect_rd_error_prev;
  bit idle_prev;

  // Previous handshake state for the hold checks
  bit prev_req_wait;
  cor_mem_req_t prev_req;
  bit prev_stream_wait;
  logic [DUMP_TDATA_W-1:0] prev_tdata;
  logic [DUMP_TKEEP_W-1:0] prev_tkeep;
  logic prev_tlast;
  logic [DUMP_TUSER_W-1:0] prev_tuser;
  logic [DUMP_TID_W-1:0] prev_tid;

  // Event counts
  int count_packets = 0;
  int count_beats = 0;
  int count_refused = 0;
  int count_error_beats = 0;
  int count_taint = 0;
  int count_taint_head_ok = 0;
  int count_window_flips = 0;
  int count_idle_wait = 0;
  int count_fault_with_beat = 0;
  int count_second_fault = 0;
  int count_resets = 0;
  int count_mid_packet_resets = 0;
  int count_long_stalls = 0;
  int count_partial_tail = 0;
  int count_first_clock_tries = 0;
  longint throughput_beats;
  longint throughput_first;
  longint throughput_last;
  bit measuring;

  // Memory contents, a hash of each 4-byte word address
  function automatic logic [31:0] word_at(logic [AXI_ADDR_W-1:0] addr);
    logic [31:0] x;
    x = addr[31:0] ^ (32'(addr[AXI_ADDR_W-1:32]) * 32'h9E37_79B9);
    x = x ^ (x >> 16);
    x = x * 32'h7FEB_352D;
    x = x ^ (x >> 15);
    x = x * 32'h846C_A68B;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic logic [7:0] byte_at(logic [AXI_ADDR_W-1:0] addr);
    logic [31:0] word;
    word = word_at({addr[AXI_ADDR_W-1:2], 2'b00});
    return word[8*addr[1:0]+:8];
  endfunction

  // Beat the memory returns for a beat address
  function automatic logic [AXI_DATA_W-1:0] memory_beat(logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_DATA_W-1:0] beat;
    for (int w = 0; w < AXI_DATA_W / 32; w++) begin
      beat[32*w+:32] = word_at(addr + AXI_ADDR_W'(4 * w));
    end
    return beat;
  endfunction

  // Data beat the stream must carry, byte by byte from the segment
  function automatic logic [DUMP_TDATA_W-1:0] segment_beat(logic [AXI_ADDR_W-1:0] base, int beat);
    logic [DUMP_TDATA_W-1:0] data;
    for (int k = 0; k < BEAT_BYTES; k++) begin
      data[8*k+:8] = byte_at(base + AXI_ADDR_W'(64 * beat + k));
    end
    return data;
  endfunction

  function automatic bit percent(int value);
    return $urandom_range(99) < value;
  endfunction

  task automatic fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    if (errors > 20) begin
      $display("TEST FAILED too many errors");
      $finish;
    end
  endtask

  // Build a random packet command
  function automatic packet_c new_packet();
    packet_c packet;
    int kilobytes;
    int page_offset;
    packet = new();
    packet.id = next_packet_id++;
    case (size_mode)
      0: kilobytes = $urandom_range(1, 6);
      1: kilobytes = percent(20) ? $urandom_range(16, 80) : $urandom_range(1, 12);
      2: kilobytes = 256;
      default: kilobytes = 8;
    endcase
    page_offset  = (size_mode >= 2) ? 0 : $urandom_range(3);
    packet.addr  = {8'($urandom_range(8'h7F)), 32'($urandom())};
    packet.addr  = {packet.addr[AXI_ADDR_W-1:12], 12'h000} + AXI_ADDR_W'(1024 * page_offset);
    packet.bytes = 1024 * kilobytes;
    // End some packets inside a beat to exercise the last keep
    if (size_mode == 1 && percent(5)) begin
      packet.bytes -= $urandom_range(1, 1000);
      count_partial_tail++;
    end
    packet.beats = (packet.bytes + BEAT_BYTES - 1) / BEAT_BYTES;
    packet.inst = $urandom_range(NUM_INST - 1);
    packet.last_of_span = percent(30);
    for (int w = 0; w < DUMP_TDATA_W / 32; w++) begin
      packet.header[32*w+:32] = $urandom();
    end
    packet.bad = new[packet.beats];
    return packet;
  endfunction

  // Clear the model at reset, as the memory and the sink are reset too
  task automatic model_reset();
    stream_q.delete();
    read_q.delete();
    decide_q.delete();
    data_q.delete();
    mover_q.delete();
    read_beat = 0;
    mem_outstanding = 0;
    last_decide = 0;
    pair_tainted = 1'b0;
    stream_beat = 0;
    expect_rd_error = 1'b0;
    prev_req_wait = 1'b0;
    prev_stream_wait = 1'b0;
  endtask

  // Remove a read from the mover's outstanding list
  task automatic mover_remove(read_c read);
    foreach (mover_q[index]) begin
      if (mover_q[index] == read) begin
        mover_q.delete(index);
        return;
      end
    end
    fail("read answered that the mover does not hold");
  endtask

  // Mark every beat of a read as failed
  task automatic mark_bad(read_c read);
    for (int beat = 0; beat < read.beats; beat++) begin
      read.packet.bad[read.first_beat+beat] = 1'b1;
    end
  endtask

  // Drive the memory side for one clock
  task automatic drive_memory();
    read_c fault_read;
    read_c beat_read;
    bit beat_error;
    fault_read = null;
    beat_read = null;
    rd_req_fault = 1'b0;
    rd_data_valid = 1'b0;
    rd_last = 1'b0;
    rd_err = 1'b0;
    rd_data = {AXI_DATA_W / 32{$urandom()}};

    // Decide the oldest read, refusals in order
    if (decide_q.size() != 0 && decide_q[0].decide_at <= cycle) begin
      read_c read;
      read = decide_q.pop_front();
      if (read.refuse) begin
        fault_read = read;
        mem_outstanding--;
      end else begin
        data_q.push_back(read);
      end
    end

    // Return the next beat of the oldest accepted read
    if (data_q.size() != 0 && data_q[0].data_at <= cycle && !percent(gap_percent)) begin
      beat_read = data_q[0];
      beat_error = ($urandom_range(999) < error_per_mille);
      rd_data_valid = 1'b1;
      rd_data = memory_beat(beat_read.addr + AXI_ADDR_W'(64 * beat_read.delivered));
      rd_err = beat_error;
      rd_last = (beat_read.delivered == beat_read.beats - 1);
      beat_read.answered = 1'b1;
      if (beat_error) begin
        beat_read.packet.bad[beat_read.first_beat+beat_read.delivered] = 1'b1;
        count_error_beats++;
      end
      beat_read.delivered++;
      if (rd_last) begin
        void'(data_q.pop_front());
        mem_outstanding--;
      end
    end

    // Follow the mover's view of its outstanding reads
    if (fault_read != null) begin
      rd_req_fault = 1'b1;
      count_refused++;
      mark_bad(fault_read);
      if (pair_tainted) begin
        mover_q.delete();
        pair_tainted = 1'b0;
      end else if (mover_q.size() == 2 && !mover_q[0].answered) begin
        // A refusal cannot be told apart when both reads are unanswered
        mark_bad(mover_q[0]);
        mark_bad(mover_q[1]);
        pair_tainted = 1'b1;
        count_taint++;
        if (mover_q[0] != fault_read) count_taint_head_ok++;
      end else begin
        if (mover_q.size() == 2) begin
          count_second_fault++;
          if (beat_read == mover_q[0] && beat_read.delivered == 1) count_fault_with_beat++;
        end
        mover_remove(fault_read);
      end
    end
    if (beat_read != null && rd_last) begin
      if (pair_tainted) begin
        mover_q.delete();
        pair_tainted = 1'b0;
      end else begin
        mover_remove(beat_read);
      end
    end
    expect_rd_error = rd_req_fault || (rd_data_valid && rd_err);
  endtask

  // Drive the command port for one clock, holding a command until it is taken
  task automatic drive_command(bit force_new);
    if (cmd_valid && !cmd_accepted) begin
      return;
    end
    cmd_valid = 1'b0;
    cmd_accepted = 1'b0;
    if (force_new || (cmd_budget > 0 && percent(cmd_percent))) begin
      packet_c packet;
      packet = new_packet();
      cmd_valid = 1'b1;
      cmd.inst = INST_W'(packet.inst);
      cmd.addr = packet.addr;
      cmd.bytes = SEG_BYTES_W'(packet.bytes);
      cmd.last_of_span = packet.last_of_span;
      cmd.header = packet.header;
      pending_packet = packet;
    end else begin
      // Fill an idle command with noise, which must not be taken
      cmd.inst = INST_W'($urandom());
      cmd.addr = {8'($urandom()), 32'($urandom())};
      cmd.bytes = SEG_BYTES_W'($urandom());
      cmd.last_of_span = 1'($urandom());
      cmd.header = {DUMP_TDATA_W / 32{$urandom()}};
    end
  endtask

  // Drive the stream sink for one clock
  task automatic drive_ready();
    case (ready_mode)
      READY_ALWAYS: tready = 1'b1;
      READY_RANDOM: tready = percent(ready_percent);
      default: begin
        if (stall_left > 0) begin
          stall_left--;
          tready = 1'b0;
        end else if (run_left > 0) begin
          run_left--;
          tready = percent(90);
        end else if (percent(40)) begin
          stall_left = $urandom_range(50, 700);
          count_long_stalls++;
          tready = 1'b0;
        end else begin
          run_left = $urandom_range(20, 300);
          tready   = 1'b1;
        end
      end
    endcase
  endtask

  // Check a read request against the packet it must continue
  task automatic take_request();
    read_c read;
    packet_c packet;
    int page_left;
    int expect_beats;
    if (read_q.size() == 0) begin
      fail("read request with no packet to read");
      return;
    end
    packet = read_q[0];
    page_left = PAGE_BEAT_COUNT - int'(rd_req.addr[11:6]);
    expect_beats = (packet.beats - read_beat < page_left) ? packet.beats - read_beat : page_left;
    if (rd_req.addr != packet.addr + AXI_ADDR_W'(64 * read_beat)) begin
      fail($sformatf(
           "read address %h, expected %h", rd_req.addr, packet.addr + AXI_ADDR_W'(64 * read_beat)));
    end
    if (int'(rd_req.len) + 1 != expect_beats) begin
      fail($sformatf("read of %0d beats, expected %0d", int'(rd_req.len) + 1, expect_beats));
    end
    if (rd_req.owner != OWNER_RING) begin
      fail("read owner is not the ring");
    end
    read = new();
    read.packet = packet;
    read.first_beat = read_beat;
    read.beats = int'(rd_req.len) + 1;
    read.addr = rd_req.addr;
    read.refuse = (refuse_all != 0) || window_closed || percent(refuse_percent) ||
        (refuse_after_first && read_beat != 0);
    read.decide_at = cycle + 3 + longint'($urandom_range(decide_extra_max));
    if (read.decide_at <= last_decide) begin
      read.decide_at = last_decide + 1;
    end
    // Refuse some reads in the clock of the older read's first beat
    if (mover_q.size() == 1 && mover_q[0].data_at > read.decide_at && !mover_q[0].refuse && percent(
            align_percent
        )) begin
      read.refuse = 1'b1;
      read.decide_at = mover_q[0].data_at;
    end
    last_decide  = read.decide_at;
    read.data_at = read.decide_at + 2 + longint'($urandom_range(latency_min, latency_max));
    decide_q.push_back(read);
    mover_q.push_back(read);
    mem_outstanding++;
    read_beat += read.beats;
    if (read_beat >= packet.beats) begin
      void'(read_q.pop_front());
      read_beat = 0;
    end
  endtask

  // Check one accepted stream beat
  task automatic take_beat();
    packet_c packet;
    logic [DUMP_TDATA_W-1:0] expect_data;
    logic [DUMP_TKEEP_W-1:0] expect_keep;
    logic [DUMP_TUSER_W-1:0] expect_user;
    bit expect_last;
    bit bad;
    int beat;
    if (stream_q.size() == 0) begin
      fail("stream beat with no packet expected");
      return;
    end
    packet = stream_q[0];
    expect_keep = '1;
    if (stream_beat == 0) begin
      expect_data = packet.header;
      expect_user = {2'b00, packet.last_of_span, 1'b1};
      expect_last = 1'b0;
    end else begin
      beat = stream_beat - 1;
      bad = packet.bad[beat];
      expect_data = bad ? '0 : segment_beat(packet.addr, beat);
      expect_user = {1'b0, bad, packet.last_of_span, 1'b0};
      expect_last = (beat == packet.beats - 1);
      if (expect_last && (packet.bytes % BEAT_BYTES) != 0) begin
        expect_keep = '0;
        for (int k = 0; k < packet.bytes % BEAT_BYTES; k++) begin
          expect_keep[k] = 1'b1;
        end
      end
    end
    if (tdata !== expect_data) begin
      fail($sformatf("packet %0d beat %0d data differs", packet.id, stream_beat));
    end
    if (tkeep !== expect_keep) begin
      fail($sformatf(
           "packet %0d beat %0d keep %h, expected %h", packet.id, stream_beat, tkeep, expect_keep));
    end
    if (tlast !== expect_last) begin
      fail($sformatf("packet %0d beat %0d last %b", packet.id, stream_beat, tlast));
    end
    if (tuser !== expect_user) begin
      fail($sformatf(
           "packet %0d beat %0d user %b, expected %b", packet.id, stream_beat, tuser, expect_user));
    end
    if (tid !== DUMP_TID_W'(packet.inst)) begin
      fail($sformatf(
           "packet %0d beat %0d id %0d, expected %0d", packet.id, stream_beat, tid, packet.inst));
    end
    if (done_valid !== expect_last) begin
      fail($sformatf("packet %0d beat %0d done %b", packet.id, stream_beat, done_valid));
    end
    if (expect_last && (done_inst !== INST_W'(packet.inst) || done_last_of_span !== packet.last_of_span)) begin
      fail($sformatf(
           "packet %0d done for instance %0d span end %b", packet.id, done_inst, done_last_of_span
           ));
    end
    count_beats++;
    if (measuring) begin
      if (throughput_beats == 0) throughput_first = cycle;
      throughput_last = cycle;
      throughput_beats++;
    end
    stream_beat++;
    if (expect_last) begin
      if (stream_q.size() == 1 && mover_q.size() != 0) count_idle_wait++;
      void'(stream_q.pop_front());
      stream_beat = 0;
      count_packets++;
    end
  endtask

  // Run one clock: drive after the falling edge, then check what the rising edge takes
  task automatic step();
    bit quiet;
    @(negedge clk);
    cycle++;

    // Reset, with the memory and the sink
    if (reset_request) begin
      reset_request = 1'b0;
      if (stream_q.size() != 0) count_mid_packet_resets++;
      count_resets++;
      reset_left = $urandom_range(1, 4);
      model_reset();
    end
    prev_rst_n = rst_n;
    rst_n = (reset_left == 0);
    if (reset_left > 0) reset_left--;

    if (!rst_n) begin
      cmd_valid = 1'b0;
      cmd_accepted = 1'b0;
      rd_req_ready = 1'b0;
      rd_data_valid = 1'b0;
      rd_last = 1'b0;
      rd_err = 1'b0;
      rd_req_fault = 1'b0;
      tready = percent(50);
      expect_rd_error = 1'b0;
    end else begin
      drive_memory();
      rd_req_ready = (mem_outstanding < READ_CAP) && percent(req_ready_percent);
      // Offer a command in the first clock after reset, which must wait
      drive_command(!prev_rst_n);
      if (!prev_rst_n) count_first_clock_tries++;
      drive_ready();
      if ($urandom_range(999) < window_flip_per_mille) begin
        window_closed = !window_closed;
        count_window_flips++;
      end
    end

    #200ps;
    // Outputs follow reset from the clock edge that samples it
    quiet = !prev_rst_n;
    if (quiet && (cmd_ready || rd_req_valid || tvalid || done_valid)) begin
      fail("a ready or valid output is high in reset or in the first clock after it");
    end
    if (rst_n) begin
      // Hold checks on both handshakes
      if (prev_req_wait && (!rd_req_valid || rd_req !== prev_req)) begin
        fail("read request dropped or changed while waiting");
      end
      if (prev_stream_wait && (!tvalid || tdata !== prev_tdata || tkeep !== prev_tkeep ||
          tlast !== prev_tlast || tuser !== prev_tuser || tid !== prev_tid)) begin
        fail("stream beat dropped or changed while waiting");
      end
      if (rd_error !== expect_rd_error_prev) begin
        fail($sformatf("read error pulse %b, expected %b", rd_error, expect_rd_error_prev));
      end
      if (!quiet && idle !== idle_prev) begin
        fail($sformatf("idle %b, expected %b", idle, idle_prev));
      end

      // Handshakes taken at the next rising edge
      if (rd_req_valid && rd_req_ready) begin
        take_request();
      end
      if (cmd_valid && cmd_ready) begin
        stream_q.push_back(pending_packet);
        read_q.push_back(pending_packet);
        cmd_accepted = 1'b1;
        if (cmd_budget > 0) cmd_budget--;
      end
      if (tvalid && tready) begin
        take_beat();
      end else if (done_valid) begin
        fail("done without an accepted last beat");
      end
      prev_req_wait = rd_req_valid && !rd_req_ready;
      prev_req = rd_req;
      prev_stream_wait = tvalid && !tready;
      prev_tdata = tdata;
      prev_tkeep = tkeep;
      prev_tlast = tlast;
      prev_tuser = tuser;
      prev_tid = tid;
    end
    expect_rd_error_prev = rst_n && expect_rd_error;
    idle_prev = (stream_q.size() == 0) && (mover_q.size() == 0);
  endtask

  // Wait until every accepted packet has left and the mover is idle
  task automatic drain(int limit);
    int waited;
    waited = 0;
    while ((stream_q.size() != 0 || mover_q.size() != 0 || (cmd_valid && !cmd_accepted) || !idle) &&
           waited < limit) begin
      step();
      waited++;
    end
    if (waited >= limit) begin
      fail($sformatf("mover did not drain in %0d clocks, %0d packets left", limit, stream_q.size()
           ));
    end
  endtask

  // Run a phase of commands
  task automatic phase(string name, int packets, int limit);
    int waited;
    $display("phase %s: %0d packets", name, packets);
    cmd_budget = packets;
    waited = 0;
    while ((cmd_budget > 0 || (cmd_valid && !cmd_accepted)) && waited < limit) begin
      step();
      waited++;
    end
    drain(limit);
    $display("phase %s done at cycle %0d, %0d packets and %0d beats so far", name, cycle,
             count_packets, count_beats);
  endtask

  task automatic defaults();
    cmd_percent = 60;
    ready_percent = 70;
    ready_mode = READY_RANDOM;
    latency_min = 5;
    latency_max = 150;
    decide_extra_max = 4;
    refuse_percent = 0;
    refuse_all = 0;
    window_flip_per_mille = 0;
    refuse_after_first = 1'b0;
    align_percent = 0;
    window_closed = 1'b0;
    error_per_mille = 0;
    gap_percent = 10;
    req_ready_percent = 80;
    size_mode = 0;
  endtask

  // Reset in the middle of a packet
  task automatic reset_mid_packet();
    int waited;
    waited = 0;
    cmd_budget = 6;
    while (stream_beat < 3 && waited < 5000) begin
      step();
      waited++;
    end
    for (int wait_clocks = $urandom_range(0, 40); wait_clocks > 0; wait_clocks--) begin
      step();
    end
    reset_request = 1'b1;
    for (int clocks = 0; clocks < 8; clocks++) begin
      step();
    end
  endtask

  initial begin
    longint max_cycles;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 1000000;
    void'($urandom(seed));
    $display("dump mover test, seed %0d", seed);

    errors = 0;
    cycle = 0;
    next_packet_id = 0;
    stall_left = 0;
    run_left = 0;
    measuring = 1'b0;
    throughput_beats = 0;
    cmd_valid = 1'b0;
    cmd = '0;
    rd_req_ready = 1'b0;
    rd_data_valid = 1'b0;
    rd_data = '0;
    rd_last = 1'b0;
    rd_err = 1'b0;
    rd_req_fault = 1'b0;
    tready = 1'b0;
    expect_rd_error_prev = 1'b0;
    idle_prev = 1'b1;
    defaults();
    model_reset();

    // Start from reset
    rst_n = 1'b0;
    prev_rst_n = 1'b0;
    reset_left = 0;
    cmd_accepted = 1'b0;
    reset_request = 1'b1;
    repeat (6) step();

    // Back-to-back small packets under random ready
    cmd_percent = 100;
    phase("back-to-back", 60, 200000);

    // Mixed sizes with long stalls
    defaults();
    size_mode  = 1;
    ready_mode = READY_STALLS;
    phase("long stalls", 40, 400000);

    // Error responses and scattered refusals
    defaults();
    size_mode = 1;
    error_per_mille = 20;
    refuse_percent = 15;
    decide_extra_max = 12;
    req_ready_percent = 25;
    phase("errors and refusals", 60, 300000);

    // Every read refused, as with the ring window closed
    defaults();
    refuse_all = 1;
    decide_extra_max = 8;
    req_ready_percent = 100;
    phase("all refused", 20, 100000);

    // Refusals under stalls and fast memory
    defaults();
    size_mode = 1;
    ready_mode = READY_STALLS;
    refuse_percent = 30;
    latency_min = 1;
    latency_max = 8;
    decide_extra_max = 20;
    phase("refusals under stalls", 30, 300000);

    // Window closing and opening in the middle of packets
    defaults();
    size_mode = 1;
    window_flip_per_mille = 3;
    latency_min = 20;
    latency_max = 60;
    phase("window flips", 40, 300000);
    window_closed = 1'b0;

    // Refusals that meet the older read's first beat
    defaults();
    size_mode = 1;
    align_percent = 50;
    gap_percent = 0;
    latency_min = 10;
    latency_max = 60;
    phase("refusal with first beat", 30, 200000);

    // A packet that ends while a read of a settled pair is still unanswered,
    // so the mover must not report idle
    defaults();
    size_mode = 3;
    refuse_after_first = 1'b1;
    latency_min = 200;
    latency_max = 300;
    decide_extra_max = 0;
    ready_mode = READY_ALWAYS;
    req_ready_percent = 100;
    for (int index = 0; index < 4; index++) begin
      phase("late answer", 1, 20000);
    end

    // Resets in the middle of packets
    defaults();
    size_mode = 1;
    error_per_mille = 5;
    refuse_percent = 5;
    for (int index = 0; index < 4; index++) begin
      reset_mid_packet();
    end
    phase("after reset", 20, 200000);

    // Throughput at 100 clocks of memory latency
    defaults();
    size_mode = 2;
    ready_mode = READY_ALWAYS;
    latency_min = THROUGHPUT_LATENCY;
    latency_max = THROUGHPUT_LATENCY;
    decide_extra_max = 0;
    gap_percent = 0;
    req_ready_percent = 100;
    cmd_percent = 100;
    measuring = 1'b1;
    phase("throughput", 4, 200000);
    measuring = 1'b0;

    // Report and judge
    $display("packets %0d, beats %0d, partial tails %0d", count_packets, count_beats,
             count_partial_tail);
    $display(
        "refused reads %0d (unresolved pairs %0d, %0d of them with the older read accepted, second of two %0d)",
        count_refused, count_taint, count_taint_head_ok, count_second_fault);
    $display("error beats %0d, window flips %0d, packets ended before a read was answered %0d",
             count_error_beats, count_window_flips, count_idle_wait);
    $display("refusals in the clock of the older read's first beat %0d", count_fault_with_beat);
    $display("resets %0d (%0d in mid-packet), first-clock commands %0d, long stalls %0d",
             count_resets, count_mid_packet_resets, count_first_clock_tries, count_long_stalls);
    if (throughput_beats > 1) begin
      real rate;
      real bound;
      rate  = real'(throughput_beats) / real'(throughput_last - throughput_first + 1);
      // Two reads of 64 beats, each held from issue to its last beat
      bound = 2.0 * PAGE_BEAT_COUNT / (THROUGHPUT_LATENCY + PAGE_BEAT_COUNT);
      $display("throughput %.3f beats per clock at latency %0d, read cap bound %.3f", rate,
               THROUGHPUT_LATENCY, bound);
      if (rate < 0.9 * bound) begin
        fail($sformatf("throughput %.3f is below 90%% of the read cap bound %.3f", rate, bound));
      end
    end else begin
      fail("throughput phase sent no beats");
    end
    if (count_refused == 0 || count_taint == 0 || count_taint_head_ok == 0 ||
        count_taint_head_ok == count_taint || count_second_fault == 0 || count_error_beats == 0 ||
        count_window_flips == 0 || count_idle_wait == 0 ||
        count_fault_with_beat == 0 ||
        count_mid_packet_resets == 0 || count_long_stalls == 0 || count_partial_tail == 0 ||
        count_first_clock_tries == 0) begin
      fail("a scenario was not reached");
    end
    if (cycle > max_cycles) begin
      fail("ran past the cycle limit");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

endmodule
