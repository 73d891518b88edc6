// AXI4 memory model

module cor_axi_mem_model
  import cor_tb_pkg::*;
#(
    parameter int ADDR_W = 40,
    parameter int DATA_W = 512,
    parameter int ID_W = 4,
    parameter int LEN_W = 8,
    parameter int READ_LATENCY = 100,
    parameter int WRITE_LATENCY = 100,
    parameter int MAX_READS = 16,
    parameter int MAX_WRITES = 8,
    parameter int MAX_ERROR_RANGES = 8,
    parameter int MAX_ERROR_RULES = 16,
    parameter int SEED_SALT = 77
) (
    input logic clk,
    input logic rst_n,

    // Write address
    input logic i_awvalid,
    output logic o_awready,
    input logic [ID_W-1:0] i_awid,
    input logic [ADDR_W-1:0] i_awaddr,
    input logic [LEN_W-1:0] i_awlen,
    input logic [2:0] i_awsize,
    input logic [1:0] i_awburst,

    // Write data
    input logic i_wvalid,
    output logic o_wready,
    input logic [DATA_W-1:0] i_wdata,
    input logic [DATA_W/8-1:0] i_wstrb,
    input logic i_wlast,

    // Write response
    output logic o_bvalid,
    input logic i_bready,
    output logic [ID_W-1:0] o_bid,
    output logic [1:0] o_bresp,

    // Read address
    input logic i_arvalid,
    output logic o_arready,
    input logic [ID_W-1:0] i_arid,
    input logic [ADDR_W-1:0] i_araddr,
    input logic [LEN_W-1:0] i_arlen,
    input logic [2:0] i_arsize,
    input logic [1:0] i_arburst,

    // Read data
    output logic o_rvalid,
    input logic i_rready,
    output logic [ID_W-1:0] o_rid,
    output logic [DATA_W-1:0] o_rdata,
    output logic [1:0] o_rresp,
    output logic o_rlast
);

  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int BEAT_LOG2 = $clog2(BEAT_BYTES);
  localparam int PAGE_BYTES = 4096;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef logic [ADDR_W-BEAT_LOG2-1:0] beat_index_t;

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    logic [LEN_W-1:0]  len;
    longint unsigned   due;
  } request_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [DATA_W/8-1:0] strb;
    logic last;
  } write_beat_t;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [1:0] resp;
    longint unsigned due;
  } response_t;

  typedef struct {
    int unsigned direction;
    int unsigned id;
    logic [ADDR_W-1:0] low;
    logic [ADDR_W-1:0] high;
    logic [1:0] resp;
    int unsigned skip;
    int unsigned count;
    int unsigned seen;
    int unsigned hits;
    longint unsigned first_hit;
    bit enabled;
  } error_rule_t;

  localparam int unsigned RULE_READ = 0;
  localparam int unsigned RULE_WRITE = 1;
  localparam int unsigned RULE_BOTH = 2;
  localparam int unsigned RULE_ANY_ID = 1 << ID_W;

  // Storage, one entry per written beat
  logic [DATA_W-1:0] memory[beat_index_t];

  // Settings
  int unsigned read_latency = READ_LATENCY;
  int unsigned write_latency = WRITE_LATENCY;
  int unsigned latency_jitter = 0;
  int unsigned ready_percent = 100;
  int unsigned valid_percent = 100;
  bit reorder = 1'b1;
  int unsigned error_ranges = 0;
  logic [ADDR_W-1:0] error_low[MAX_ERROR_RANGES];
  logic [ADDR_W-1:0] error_high[MAX_ERROR_RANGES];
  logic [1:0] error_resp[MAX_ERROR_RANGES];
  int unsigned read_error_ranges = 0;
  logic [ADDR_W-1:0] read_error_low[MAX_ERROR_RANGES];
  logic [ADDR_W-1:0] read_error_high[MAX_ERROR_RANGES];
  logic [1:0] read_error_resp[MAX_ERROR_RANGES];

  // Write responses of one ID (or any) held back until a clock, none by default
  int unsigned hold_id = 0;
  longint unsigned hold_until = 0;

  // Error rules, each matching one direction, one ID (or any) and one address range, and
  // failing COUNT matching bursts (0 for all) after letting the first SKIP through
  int unsigned error_rules = 0;
  error_rule_t rules[MAX_ERROR_RULES];

  // Statistics
  longint unsigned bytes_written;
  longint unsigned write_bursts;
  longint unsigned bytes_read;
  longint unsigned read_bursts;
  int unsigned reads_outstanding;
  int unsigned writes_outstanding;
  int unsigned reads_peak;
  int unsigned writes_peak;
  int unsigned error_count;

  // Write statistics by ID, and the peak of the writes of every ID but 0
  longint unsigned write_bursts_of_id[2**ID_W];
  int unsigned writes_of_id[2**ID_W];
  int unsigned writes_peak_of_id[2**ID_W];
  int unsigned writes_peak_except_id0;

  // Log of stored write beats in one address range, 0 while closed
  int write_log_fd = 0;
  logic [ADDR_W-1:0] write_log_low;
  logic [ADDR_W-1:0] write_log_high;

  // Transaction queues
  request_t read_queue[$];
  request_t write_queue[$];
  write_beat_t wdata_queue[$];
  response_t bresp_queue[$];
  request_t read_active;
  logic [1:0] read_rule_resp;
  bit read_busy;
  int unsigned read_beat;
  int unsigned write_beat;
  logic [1:0] write_resp;
  longint unsigned now;

  // Previous cycle of each master channel, for the stability checks
  logic aw_stall_r;
  logic w_stall_r;
  logic ar_stall_r;
  logic [ID_W+ADDR_W+LEN_W+5-1:0] aw_payload_r;
  logic [DATA_W+DATA_W/8:0] w_payload_r;
  logic [ID_W+ADDR_W+LEN_W+5-1:0] ar_payload_r;

  cor_tb_rng rng;

  // Settings start from their declarations, so that a test may change them at time 0
  initial begin
    bytes_written = 0;
    write_bursts = 0;
    bytes_read = 0;
    read_bursts = 0;
    reads_peak = 0;
    writes_peak = 0;
    writes_peak_except_id0 = 0;
    foreach (writes_of_id[id]) begin
      write_bursts_of_id[id] = 0;
      writes_of_id[id] = 0;
      writes_peak_of_id[id] = 0;
    end
    error_count = 0;
    void'($value$plusargs("mem_read_latency=%d", read_latency));
    void'($value$plusargs("mem_write_latency=%d", write_latency));
    void'($value$plusargs("mem_jitter=%d", latency_jitter));
    void'($value$plusargs("mem_ready_percent=%d", ready_percent));
    void'($value$plusargs("mem_valid_percent=%d", valid_percent));
    rng = new(plusarg_seed(SEED_SALT));
  end

  // Settings from the test
  task automatic set_latency(input int unsigned read_clocks, input int unsigned write_clocks,
                             input int unsigned jitter_clocks);
    read_latency   = read_clocks;
    write_latency  = write_clocks;
    latency_jitter = jitter_clocks;
  endtask

  task automatic set_backpressure(input int unsigned ready_pct, input int unsigned valid_pct);
    ready_percent = ready_pct;
    valid_percent = valid_pct;
  endtask

  task automatic set_reorder(input bit enable);
    reorder = enable;
  endtask

  task automatic add_error_range(input logic [ADDR_W-1:0] low, input logic [ADDR_W-1:0] high,
                                 input logic [1:0] resp);
    if (error_ranges >= MAX_ERROR_RANGES) begin
      $error("mem: too many error ranges");
      return;
    end
    error_low[error_ranges]  = low;
    error_high[error_ranges] = high;
    error_resp[error_ranges] = resp;
    error_ranges++;
  endtask

  task automatic clear_error_ranges();
    error_ranges = 0;
    read_error_ranges = 0;
  endtask

  // Error ranges that answer reads only, so that writes into them still land
  task automatic add_read_error_range(input logic [ADDR_W-1:0] low, input logic [ADDR_W-1:0] high,
                                      input logic [1:0] resp);
    if (read_error_ranges >= MAX_ERROR_RANGES) begin
      $error("mem: too many read error ranges");
      return;
    end
    read_error_low[read_error_ranges]  = low;
    read_error_high[read_error_ranges] = high;
    read_error_resp[read_error_ranges] = resp;
    read_error_ranges++;
  endtask

  // Add a rule: direction 0 read, 1 write, 2 both, ID 2^ID_W for any ID
  task automatic add_error_rule(input int unsigned direction, input int unsigned id,
                                input logic [ADDR_W-1:0] low, input logic [ADDR_W-1:0] high,
                                input logic [1:0] resp, input int unsigned skip,
                                input int unsigned count);
    if (error_rules >= MAX_ERROR_RULES) begin
      $error("mem: too many error rules");
      return;
    end
    rules[error_rules] = '{
        direction: direction,
        id: id,
        low: low,
        high: high,
        resp: resp,
        skip: skip,
        count: count,
        seen: 0,
        hits: 0,
        first_hit: 0,
        enabled: 1'b1
    };
    error_rules++;
    $display(
        "mem: error rule %0d, direction %0d, ID %0d, %h to %h, response %0d, skip %0d, count %0d",
        error_rules - 1, direction, id, low, high, resp, skip, count);
  endtask

  // Stop injecting, keeping the rules' hit counts readable
  task automatic clear_error_rules();
    for (int r = 0; r < int'(error_rules); r++) rules[r].enabled = 1'b0;
    error_ranges = 0;
    $display("mem: error injection cleared");
  endtask

  function automatic int unsigned rule_hits(input int unsigned rule);
    return (rule < error_rules) ? rules[rule].hits : 0;
  endfunction

  function automatic longint unsigned rule_first_hit(input int unsigned rule);
    return (rule < error_rules) ? rules[rule].first_hit : 0;
  endfunction

  // Response of a burst under the rules, counting the burst against every rule it matches
  function automatic logic [1:0] rule_resp(input bit is_write, input logic [ID_W-1:0] id,
                                           input logic [ADDR_W-1:0] addr,
                                           input logic [LEN_W-1:0] len);
    logic [ADDR_W-1:0] last_byte;
    logic [1:0] resp;
    bit direction_match;
    resp = RESP_OKAY;
    last_byte = addr + ADDR_W'((longint'(len) + 1) * BEAT_BYTES - 1);
    for (int r = 0; r < int'(error_rules); r++) begin
      direction_match = rules[r].direction == RULE_BOTH ||
          rules[r].direction == (is_write ? RULE_WRITE : RULE_READ);
      if (!rules[r].enabled || !direction_match) continue;
      if (rules[r].id != RULE_ANY_ID && rules[r].id != int'(id)) continue;
      if (addr > rules[r].high || last_byte < rules[r].low) continue;
      rules[r].seen++;
      if (rules[r].seen <= rules[r].skip) continue;
      if (rules[r].count != 0 && rules[r].hits >= rules[r].count) continue;
      rules[r].hits++;
      if (rules[r].hits == 1) rules[r].first_hit = now;
      if (resp == RESP_OKAY) resp = rules[r].resp;
    end
    return resp;
  endfunction

  // Hold the write responses of one ID (2^ID_W for any) for a number of clocks from now.
  // Responses that fall due meanwhile keep their order and are given once the hold ends.
  task automatic hold_write_responses(input int unsigned id, input int unsigned clocks);
    hold_id = id;
    hold_until = now + longint'(clocks);
    $display("mem: write responses of ID %0d held until clock %0d", id, hold_until);
  endtask

  function automatic bit response_held(input logic [ID_W-1:0] id);
    return now < hold_until && (hold_id == RULE_ANY_ID || hold_id == int'(id));
  endfunction

  // Backdoor access
  task automatic poke(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data);
    memory[beat_index_t'(addr>>BEAT_LOG2)] = data;
  endtask

  function automatic logic [DATA_W-1:0] peek(input logic [ADDR_W-1:0] addr);
    beat_index_t index;
    index = beat_index_t'(addr >> BEAT_LOG2);
    if (memory.exists(index)) return memory[index];
    return '0;
  endfunction

  // Store the "address data" hex lines of a file, one beat a line
  task automatic load_file(input string path);
    int fd;
    int fields;
    int unsigned lines;
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error_count++;
      $error("mem: cannot open %s", path);
      return;
    end
    lines = 0;
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%h %h\n", addr, data);
      if (fields != 2) break;
      poke(addr, data);
      lines++;
    end
    $fclose(fd);
    $display("mem: loaded %0d beats from %s", lines, path);
  endtask

  // Log every write beat stored in [low, high] from now on as "clock address data" lines
  task automatic open_write_log(input logic [ADDR_W-1:0] low, input logic [ADDR_W-1:0] high,
                                input string path);
    if (write_log_fd != 0) $fclose(write_log_fd);
    write_log_fd = $fopen(path, "w");
    if (write_log_fd == 0) begin
      error_count++;
      $error("mem: cannot open %s", path);
    end
    write_log_low  = low;
    write_log_high = high;
  endtask

  task automatic close_write_log();
    if (write_log_fd != 0) $fclose(write_log_fd);
    write_log_fd = 0;
  endtask

  // Write every stored beat in [base, base + bytes) as "address data" hex lines
  task automatic dump_range(input logic [ADDR_W-1:0] base, input longint unsigned bytes,
                            input string path);
    int fd;
    beat_index_t index;
    beat_index_t first;
    beat_index_t last;
    int unsigned lines;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      $error("mem: cannot open %s", path);
      return;
    end
    first = beat_index_t'(base >> BEAT_LOG2);
    last  = beat_index_t'((base + ADDR_W'(bytes) - 1) >> BEAT_LOG2);
    lines = 0;
    if (memory.first(index) != 0) begin
      do begin
        if (index >= first && index <= last) begin
          $fwrite(fd, "%h %h\n", {index, BEAT_LOG2'(0)}, memory[index]);
          lines++;
        end
      end while (memory.next(
          index
      ) != 0);
    end
    $fclose(fd);
    $display("mem: dumped %0d beats to %s", lines, path);
  endtask

  // Response of a burst, the first error range that any of its beats hits
  function automatic logic [1:0] range_resp(input logic [ADDR_W-1:0] addr,
                                            input logic [LEN_W-1:0] len);
    logic [ADDR_W-1:0] last_byte;
    last_byte = addr + ADDR_W'((longint'(len) + 1) * BEAT_BYTES - 1);
    for (int r = 0; r < int'(error_ranges); r++) begin
      if (addr <= error_high[r] && last_byte >= error_low[r]) return error_resp[r];
    end
    return RESP_OKAY;
  endfunction

  // Response of one read beat, the write and read error ranges both apply
  function automatic logic [1:0] read_resp(input logic [ADDR_W-1:0] addr);
    logic [1:0] resp;
    resp = range_resp(addr, '0);
    if (resp != RESP_OKAY) return resp;
    for (int r = 0; r < int'(read_error_ranges); r++) begin
      if (addr <= read_error_high[r] && addr + ADDR_W'(BEAT_BYTES - 1) >= read_error_low[r]) begin
        return read_error_resp[r];
      end
    end
    return RESP_OKAY;
  endfunction

  // Burst rules common to both address channels
  task automatic check_burst(input string channel, input logic [ADDR_W-1:0] addr,
                             input logic [LEN_W-1:0] len, input logic [2:0] size,
                             input logic [1:0] burst);
    longint unsigned offset;
    offset = longint'(addr[11:0]) + (longint'(len) + 1) * BEAT_BYTES;
    if (offset > longint'(PAGE_BYTES)) begin
      error_count++;
      $error("mem: %s burst at %h len %0d crosses a 4 KB boundary", channel, addr, len);
    end
    if (int'(size) != BEAT_LOG2) begin
      error_count++;
      $error("mem: %s burst at %h has size %0d", channel, addr, size);
    end
    if (burst != BURST_INCR) begin
      error_count++;
      $error("mem: %s burst at %h is not INCR", channel, addr);
    end
    if (addr[BEAT_LOG2-1:0] != 0) begin
      error_count++;
      $error("mem: %s burst at %h is not beat aligned", channel, addr);
    end
  endtask

  // Index of the next queued request to serve, or -1
  function automatic int pick_request(ref request_t queue[$]);
    int candidates[$];
    bit seen[logic [ID_W-1:0]];
    for (int q = 0; q < queue.size(); q++) begin
      if (!seen.exists(queue[q].id)) begin
        seen[queue[q].id] = 1'b1;
        if (queue[q].due <= now) candidates.push_back(q);
      end
      if (!reorder) break;
    end
    if (candidates.size() == 0) return -1;
    return candidates[rng.range(0, candidates.size()-1)];
  endfunction

  function automatic int pick_response();
    int candidates[$];
    bit seen[logic [ID_W-1:0]];
    for (int q = 0; q < bresp_queue.size(); q++) begin
      if (!seen.exists(bresp_queue[q].id)) begin
        seen[bresp_queue[q].id] = 1'b1;
        if (bresp_queue[q].due <= now && !response_held(bresp_queue[q].id)) begin
          candidates.push_back(q);
        end
      end
      if (!reorder) break;
    end
    if (candidates.size() == 0) return -1;
    return candidates[rng.range(0, candidates.size()-1)];
  endfunction

  function automatic longint unsigned due_time(input int unsigned latency);
    longint unsigned jitter;
    jitter = (latency_jitter == 0) ? 0 : longint'(rng.range(0, latency_jitter));
    return now + longint'(latency) + jitter;
  endfunction

  // Handshake rules on the master's channels
  task automatic check_handshakes();
    if (aw_stall_r && !i_awvalid) begin
      error_count++;
      $error("mem: AWVALID dropped before AWREADY");
    end
    if (aw_stall_r && i_awvalid &&
        aw_payload_r != {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst}) begin
      error_count++;
      $error("mem: AW payload changed while stalled");
    end
    if (w_stall_r && !i_wvalid) begin
      error_count++;
      $error("mem: WVALID dropped before WREADY");
    end
    if (w_stall_r && i_wvalid && w_payload_r != {i_wdata, i_wstrb, i_wlast}) begin
      error_count++;
      $error("mem: W payload changed while stalled");
    end
    if (ar_stall_r && !i_arvalid) begin
      error_count++;
      $error("mem: ARVALID dropped before ARREADY");
    end
    if (ar_stall_r && i_arvalid &&
        ar_payload_r != {i_arid, i_araddr, i_arlen, i_arsize, i_arburst}) begin
      error_count++;
      $error("mem: AR payload changed while stalled");
    end
    aw_stall_r = i_awvalid && !o_awready;
    w_stall_r = i_wvalid && !o_wready;
    ar_stall_r = i_arvalid && !o_arready;
    aw_payload_r = {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst};
    w_payload_r = {i_wdata, i_wstrb, i_wlast};
    ar_payload_r = {i_arid, i_araddr, i_arlen, i_arsize, i_arburst};
  endtask

  // Channel processes
  always @(posedge clk) begin
    int pick;
    request_t request;
    write_beat_t beat;
    beat_index_t index;
    logic [DATA_W-1:0] merged;

    if (!rst_n) begin
      aw_stall_r = 1'b0;
      w_stall_r  = 1'b0;
      ar_stall_r = 1'b0;
      read_queue.delete();
      write_queue.delete();
      wdata_queue.delete();
      bresp_queue.delete();
      read_busy = 1'b0;
      read_rule_resp = RESP_OKAY;
      read_beat = 0;
      write_beat = 0;
      write_resp = RESP_OKAY;
      reads_outstanding = 0;
      writes_outstanding = 0;
      foreach (writes_of_id[id]) writes_of_id[id] = 0;
      now = 0;
      hold_until = 0;
      o_awready <= 1'b0;
      o_wready <= 1'b0;
      o_arready <= 1'b0;
      o_bvalid <= 1'b0;
      o_bid <= '0;
      o_bresp <= '0;
      o_rvalid <= 1'b0;
      o_rid <= '0;
      o_rdata <= '0;
      o_rresp <= '0;
      o_rlast <= 1'b0;
    end else begin
      now++;
      check_handshakes();

      // Accept write addresses
      if (i_awvalid && o_awready) begin
        check_burst("write", i_awaddr, i_awlen, i_awsize, i_awburst);
        request.id   = i_awid;
        request.addr = i_awaddr;
        request.len  = i_awlen;
        request.due  = 0;
        write_queue.push_back(request);
        writes_outstanding++;
        if (writes_outstanding > writes_peak) writes_peak = writes_outstanding;
        write_bursts_of_id[i_awid]++;
        writes_of_id[i_awid]++;
        if (writes_of_id[i_awid] > writes_peak_of_id[i_awid]) begin
          writes_peak_of_id[i_awid] = writes_of_id[i_awid];
        end
        if (writes_outstanding - writes_of_id[0] > writes_peak_except_id0) begin
          writes_peak_except_id0 = writes_outstanding - writes_of_id[0];
        end
        if (writes_outstanding > MAX_WRITES) begin
          error_count++;
          $error("mem: %0d writes outstanding, limit %0d", writes_outstanding, MAX_WRITES);
        end
      end

      // Accept write data
      if (i_wvalid && o_wready) begin
        beat.data = i_wdata;
        beat.strb = i_wstrb;
        beat.last = i_wlast;
        wdata_queue.push_back(beat);
      end

      // Store write beats in address order
      while (write_queue.size() > 0 && wdata_queue.size() > 0) begin
        beat = wdata_queue.pop_front();
        request = write_queue[0];
        if (write_beat == 0) begin
          write_resp = range_resp(request.addr, request.len);
          if (write_resp == RESP_OKAY)
            write_resp = rule_resp(1'b1, request.id, request.addr, request.len);
        end
        index  = beat_index_t'((request.addr >> BEAT_LOG2) + ADDR_W'(write_beat));
        merged = memory.exists(index) ? memory[index] : '0;
        for (int b = 0; b < BEAT_BYTES; b++) begin
          if (beat.strb[b]) merged[8*b+:8] = beat.data[8*b+:8];
        end
        if (write_resp == RESP_OKAY) begin
          memory[index] = merged;
          bytes_written += longint'($countones(beat.strb));
          if (write_log_fd != 0 && {index, BEAT_LOG2'(0)} >= write_log_low &&
              {index, BEAT_LOG2'(0)} <= write_log_high) begin
            $fwrite(write_log_fd, "%0d %h %h\n", now, {index, BEAT_LOG2'(0)}, merged);
          end
        end
        if (beat.last != (write_beat == int'(request.len))) begin
          error_count++;
          $error("mem: WLAST %0d on beat %0d of a %0d-beat burst at %h", beat.last, write_beat,
                 int'(request.len) + 1, request.addr);
        end
        if (write_beat == int'(request.len)) begin
          void'(write_queue.pop_front());
          write_beat = 0;
          write_bursts++;
          bresp_queue.push_back('{id: request.id, resp: write_resp, due: due_time(write_latency)
                                });
        end else begin
          write_beat++;
        end
      end

      // Retire write responses
      if (o_bvalid && i_bready) begin
        o_bvalid <= 1'b0;
        if (writes_outstanding == 0) begin
          error_count++;
          $error("mem: write response with no write outstanding");
        end else begin
          writes_outstanding--;
          if (writes_of_id[o_bid] > 0) writes_of_id[o_bid]--;
        end
      end
      if (!o_bvalid || i_bready) begin
        pick = pick_response();
        if (pick >= 0 && rng.chance(valid_percent)) begin
          o_bvalid <= 1'b1;
          o_bid <= bresp_queue[pick].id;
          o_bresp <= bresp_queue[pick].resp;
          bresp_queue.delete(pick);
        end
      end

      // Accept read addresses
      if (i_arvalid && o_arready) begin
        check_burst("read", i_araddr, i_arlen, i_arsize, i_arburst);
        request.id   = i_arid;
        request.addr = i_araddr;
        request.len  = i_arlen;
        request.due  = due_time(read_latency);
        read_queue.push_back(request);
        read_bursts++;
        reads_outstanding++;
        if (reads_outstanding > reads_peak) reads_peak = reads_outstanding;
        if (reads_outstanding > MAX_READS) begin
          error_count++;
          $error("mem: %0d reads outstanding, limit %0d", reads_outstanding, MAX_READS);
        end
      end

      // Retire read beats
      if (o_rvalid && i_rready) begin
        o_rvalid <= 1'b0;
        bytes_read += BEAT_BYTES;
        if (o_rlast) begin
          read_busy = 1'b0;
          reads_outstanding--;
        end else begin
          read_beat++;
        end
      end

      // Start the next read burst, one whole burst at a time
      if (!read_busy) begin
        pick = pick_request(read_queue);
        if (pick >= 0) begin
          read_active = read_queue[pick];
          read_queue.delete(pick);
          read_rule_resp = rule_resp(1'b0, read_active.id, read_active.addr, read_active.len);
          read_busy = 1'b1;
          read_beat = 0;
        end
      end

      // Present a read beat
      if (read_busy && (!o_rvalid || i_rready) && rng.chance(valid_percent)) begin
        index = beat_index_t'((read_active.addr >> BEAT_LOG2) + ADDR_W'(read_beat));
        o_rvalid <= 1'b1;
        o_rid <= read_active.id;
        o_rdata <= memory.exists(index) ? memory[index] : '0;
        o_rresp <= (read_rule_resp != RESP_OKAY) ? read_rule_resp : read_resp(
            read_active.addr + ADDR_W'(read_beat * BEAT_BYTES)
        );
        o_rlast <= (read_beat == int'(read_active.len));
      end

      // Random ready on the master's channels
      o_awready <= rng.chance(ready_percent);
      o_wready  <= rng.chance(ready_percent);
      o_arready <= rng.chance(ready_percent);
    end
  end

endmodule
