// Top-level test harness

module tb_top
  import cor_pkg::*;
  import cor_tb_pkg::*;
();

  localparam int RESET_CLOCKS = 8;
  localparam int DUMP_USER_W = DUMP_TKEEP_W + DUMP_TUSER_W + DUMP_TID_W;

  logic clk;
  logic rst_n;

  // ADC
  logic adc_x_valid;
  logic [ADC_DATA_W-1:0] adc_x_data;
  logic [ADC_COUNT_W-1:0] adc_x_count;
  logic adc_y_valid;
  logic [ADC_DATA_W-1:0] adc_y_data;
  logic [ADC_COUNT_W-1:0] adc_y_count;

  // Channel stream
  logic chan_tvalid;
  logic chan_tready;
  logic [CHAN_TDATA_W-1:0] chan_tdata;
  logic chan_tlast;
  logic [CHAN_TUSER_W-1:0] chan_tuser;

  // Dump stream
  logic dump_tvalid;
  logic dump_tready;
  logic [DUMP_TDATA_W-1:0] dump_tdata;
  logic [DUMP_TKEEP_W-1:0] dump_tkeep;
  logic dump_tlast;
  logic [DUMP_TUSER_W-1:0] dump_tuser;
  logic [DUMP_TID_W-1:0] dump_tid;

  // Memory
  logic awvalid;
  logic awready;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic rvalid;
  logic rready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  // Control
  logic axil_awvalid;
  logic axil_awready;
  logic [AXIL_ADDR_W-1:0] axil_awaddr;
  logic [2:0] axil_awprot;
  logic axil_wvalid;
  logic axil_wready;
  logic [AXIL_DATA_W-1:0] axil_wdata;
  logic [AXIL_STRB_W-1:0] axil_wstrb;
  logic axil_bvalid;
  logic axil_bready;
  logic [1:0] axil_bresp;
  logic axil_arvalid;
  logic axil_arready;
  logic [AXIL_ADDR_W-1:0] axil_araddr;
  logic [2:0] axil_arprot;
  logic axil_rvalid;
  logic axil_rready;
  logic [AXIL_DATA_W-1:0] axil_rdata;
  logic [1:0] axil_rresp;

  logic [NUM_INST-1:0] irq_inst;
  logic irq_global;

  // Clock and reset
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial rst_n = 1'b0;

  cor_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .i_adc_x_valid(adc_x_valid),
      .i_adc_x_data(adc_x_data),
      .i_adc_x_count(adc_x_count),
      .i_adc_y_valid(adc_y_valid),
      .i_adc_y_data(adc_y_data),
      .i_adc_y_count(adc_y_count),
      .o_chan_tvalid(chan_tvalid),
      .i_chan_tready(chan_tready),
      .o_chan_tdata(chan_tdata),
      .o_chan_tlast(chan_tlast),
      .o_chan_tuser(chan_tuser),
      .o_dump_tvalid(dump_tvalid),
      .i_dump_tready(dump_tready),
      .o_dump_tdata(dump_tdata),
      .o_dump_tkeep(dump_tkeep),
      .o_dump_tlast(dump_tlast),
      .o_dump_tuser(dump_tuser),
      .o_dump_tid(dump_tid),
      .o_m_axi_awvalid(awvalid),
      .i_m_axi_awready(awready),
      .o_m_axi_awid(awid),
      .o_m_axi_awaddr(awaddr),
      .o_m_axi_awlen(awlen),
      .o_m_axi_awsize(awsize),
      .o_m_axi_awburst(awburst),
      .o_m_axi_wvalid(wvalid),
      .i_m_axi_wready(wready),
      .o_m_axi_wdata(wdata),
      .o_m_axi_wstrb(wstrb),
      .o_m_axi_wlast(wlast),
      .i_m_axi_bvalid(bvalid),
      .o_m_axi_bready(bready),
      .i_m_axi_bid(bid),
      .i_m_axi_bresp(bresp),
      .o_m_axi_arvalid(arvalid),
      .i_m_axi_arready(arready),
      .o_m_axi_arid(arid),
      .o_m_axi_araddr(araddr),
      .o_m_axi_arlen(arlen),
      .o_m_axi_arsize(arsize),
      .o_m_axi_arburst(arburst),
      .i_m_axi_rvalid(rvalid),
      .o_m_axi_rready(rready),
      .i_m_axi_rid(rid),
      .i_m_axi_rdata(rdata),
      .i_m_axi_rresp(rresp),
      .i_m_axi_rlast(rlast),
      .i_s_axil_awvalid(axil_awvalid),
      .o_s_axil_awready(axil_awready),
      .i_s_axil_awaddr(axil_awaddr),
      .i_s_axil_awprot(axil_awprot),
      .i_s_axil_wvalid(axil_wvalid),
      .o_s_axil_wready(axil_wready),
      .i_s_axil_wdata(axil_wdata),
      .i_s_axil_wstrb(axil_wstrb),
      .o_s_axil_bvalid(axil_bvalid),
      .i_s_axil_bready(axil_bready),
      .o_s_axil_bresp(axil_bresp),
      .i_s_axil_arvalid(axil_arvalid),
      .o_s_axil_arready(axil_arready),
      .i_s_axil_araddr(axil_araddr),
      .i_s_axil_arprot(axil_arprot),
      .o_s_axil_rvalid(axil_rvalid),
      .i_s_axil_rready(axil_rready),
      .o_s_axil_rdata(axil_rdata),
      .o_s_axil_rresp(axil_rresp),
      .o_irq_inst(irq_inst),
      .o_irq_global(irq_global)
  );

  cor_tb_adc_source u_adc (
      .clk(clk),
      .o_x_valid(adc_x_valid),
      .o_x_data(adc_x_data),
      .o_x_count(adc_x_count),
      .o_y_valid(adc_y_valid),
      .o_y_data(adc_y_data),
      .o_y_count(adc_y_count)
  );

  cor_tb_axil_master u_axil (
      .clk(clk),
      .rst_n(rst_n),
      .o_awvalid(axil_awvalid),
      .i_awready(axil_awready),
      .o_awaddr(axil_awaddr),
      .o_awprot(axil_awprot),
      .o_wvalid(axil_wvalid),
      .i_wready(axil_wready),
      .o_wdata(axil_wdata),
      .o_wstrb(axil_wstrb),
      .i_bvalid(axil_bvalid),
      .o_bready(axil_bready),
      .i_bresp(axil_bresp),
      .o_arvalid(axil_arvalid),
      .i_arready(axil_arready),
      .o_araddr(axil_araddr),
      .o_arprot(axil_arprot),
      .i_rvalid(axil_rvalid),
      .o_rready(axil_rready),
      .i_rdata(axil_rdata),
      .i_rresp(axil_rresp)
  );

  cor_axi_mem_model u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_awid(awid),
      .i_awaddr(awaddr),
      .i_awlen(awlen),
      .i_awsize(awsize),
      .i_awburst(awburst),
      .i_wvalid(wvalid),
      .o_wready(wready),
      .i_wdata(wdata),
      .i_wstrb(wstrb),
      .i_wlast(wlast),
      .o_bvalid(bvalid),
      .i_bready(bready),
      .o_bid(bid),
      .o_bresp(bresp),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .i_arid(arid),
      .i_araddr(araddr),
      .i_arlen(arlen),
      .i_arsize(arsize),
      .i_arburst(arburst),
      .o_rvalid(rvalid),
      .i_rready(rready),
      .o_rid(rid),
      .o_rdata(rdata),
      .o_rresp(rresp),
      .o_rlast(rlast)
  );

  cor_tb_stream_sink #(
      .DATA_W(CHAN_TDATA_W),
      .USER_W(CHAN_TUSER_W),
      .SEED_SALT(31)
  ) u_chan_sink (
      .clk(clk),
      .rst_n(rst_n),
      .i_tvalid(chan_tvalid),
      .o_tready(chan_tready),
      .i_tdata(chan_tdata),
      .i_tlast(chan_tlast),
      .i_tuser(chan_tuser)
  );

  cor_tb_stream_sink #(
      .DATA_W(DUMP_TDATA_W),
      .USER_W(DUMP_USER_W),
      .SEED_SALT(37)
  ) u_dump_sink (
      .clk(clk),
      .rst_n(rst_n),
      .i_tvalid(dump_tvalid),
      .o_tready(dump_tready),
      .i_tdata(dump_tdata),
      .i_tlast(dump_tlast),
      .i_tuser({dump_tid, dump_tuser, dump_tkeep})
  );

  cor_tb_watchdog u_watchdog (.clk(clk));

  // Script state
  string outdir;
  int regs_fd;
  int cand_fd;
  int unsigned script_errors;

  // Clock count, and the clock of the last ADC beat
  longint unsigned clock_count;
  longint unsigned last_beat_clock;
  longint unsigned beats_seen;
  initial begin
    clock_count = 0;
    last_beat_clock = 0;
    beats_seen = 0;
    cand_fd = 0;
  end
  always @(posedge clk) begin
    clock_count++;
    if (u_adc.beats_sent != beats_seen) begin
      beats_seen = u_adc.beats_sent;
      last_beat_clock = clock_count;
    end
  end

  // Groups of read bursts in one address range, a group starting after a quiet gap, so that
  // the script can count the jobs of one instance by their window fetches
  bit group_on;
  logic [AXI_ID_W-1:0] group_id;
  logic [AXI_ADDR_W-1:0] group_low;
  logic [AXI_ADDR_W-1:0] group_high;
  longint unsigned group_gap;
  longint unsigned group_last;
  int unsigned group_count;
  int group_fd;
  initial begin
    group_fd = 0;
    group_on = 1'b0;
    group_count = 0;
  end
  always @(posedge clk) begin
    if (group_on && arvalid && arready && arid == group_id && araddr >= group_low &&
        araddr <= group_high) begin
      if (group_fd != 0) $fwrite(group_fd, "%0d %h %0d\n", clock_count, araddr, arlen);
      if (group_count == 0 || clock_count - group_last > group_gap) begin
        group_count++;
        $display("tb: read group %0d of ID %0d at clock %0d, address %h", group_count, group_id,
                 clock_count, araddr);
      end
      group_last = clock_count;
    end
  end

  // Bursts of up to four address ranges, logged into traffic.txt with the clocks of their
  // address, last read beat and write response, so that a script can time an instance's jobs
  // from the memory port. Responses of one ID return in order, so each is matched to the
  // oldest outstanding burst of its ID.
  localparam int TRAFFIC_RANGES = 4;
  localparam int TRAFFIC_IDS = 2 ** AXI_ID_W;

  typedef struct {
    int area;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
  } traffic_burst_t;

  int unsigned traffic_ranges;
  logic [AXI_ADDR_W-1:0] traffic_low[TRAFFIC_RANGES];
  logic [AXI_ADDR_W-1:0] traffic_high[TRAFFIC_RANGES];
  int traffic_fd;
  traffic_burst_t traffic_reads[TRAFFIC_IDS][$];
  traffic_burst_t traffic_writes[TRAFFIC_IDS][$];
  initial begin
    traffic_ranges = 0;
    traffic_fd = 0;
  end

  function automatic int traffic_range(input logic [AXI_ADDR_W-1:0] addr);
    for (int r = 0; r < int'(traffic_ranges); r++) begin
      if (addr >= traffic_low[r] && addr <= traffic_high[r]) return r;
    end
    return -1;
  endfunction

  task automatic traffic_line(input string kind, input traffic_burst_t burst,
                              input logic [AXI_ID_W-1:0] id);
    if (traffic_fd != 0 && burst.area >= 0) begin
      $fwrite(traffic_fd, "%0d %s %0d %0d %h %0d\n", clock_count, kind, burst.area, id, burst.addr,
              burst.len);
    end
  endtask

  always @(posedge clk) begin
    traffic_burst_t burst;
    if (!rst_n) begin
      for (int id = 0; id < TRAFFIC_IDS; id++) begin
        traffic_reads[id].delete();
        traffic_writes[id].delete();
      end
    end else begin
      if (arvalid && arready) begin
        burst = '{area: traffic_range(araddr), addr: araddr, len: arlen};
        traffic_reads[arid].push_back(burst);
        traffic_line("ar", burst, arid);
      end
      if (rvalid && rready && rlast && traffic_reads[rid].size() > 0) begin
        burst = traffic_reads[rid].pop_front();
        traffic_line("r", burst, rid);
      end
      if (awvalid && awready) begin
        burst = '{area: traffic_range(awaddr), addr: awaddr, len: awlen};
        traffic_writes[awid].push_back(burst);
        traffic_line("aw", burst, awid);
      end
      if (bvalid && bready && traffic_writes[bid].size() > 0) begin
        burst = traffic_writes[bid].pop_front();
        traffic_line("b", burst, bid);
      end
    end
  end

  // Rising edges of the instance interrupts, kept until the script takes them
  logic [NUM_INST-1:0] irq_inst_r;
  bit irq_rise_pending[NUM_INST];
  longint unsigned irq_rise_clock[NUM_INST];
  longint unsigned irq_rise_beats[NUM_INST];
  longint unsigned irq_rise_beat_clock[NUM_INST];
  int unsigned cand_logged[NUM_INST];
  logic [NUM_INST-1:0] watch_mask;
  initial begin
    watch_mask = '0;
    irq_inst_r = '0;
    for (int i = 0; i < NUM_INST; i++) begin
      irq_rise_pending[i] = 1'b0;
      cand_logged[i] = 0;
    end
  end
  always @(posedge clk) begin
    for (int i = 0; i < NUM_INST; i++) begin
      if (irq_inst[i] === 1'b1 && irq_inst_r[i] !== 1'b1 && !irq_rise_pending[i]) begin
        irq_rise_pending[i] = 1'b1;
        irq_rise_clock[i] = clock_count;
        irq_rise_beats[i] = beats_seen;
        irq_rise_beat_clock[i] = last_beat_clock;
      end
    end
    irq_inst_r <= irq_inst;
  end

  // Address watch for wait_addr, direction 0 read and 1 write
  bit addr_watch_on;
  bit addr_watch_hit;
  int unsigned addr_watch_direction;
  logic [AXI_ID_W-1:0] addr_watch_id;
  logic [AXI_ADDR_W-1:0] addr_watch_low;
  logic [AXI_ADDR_W-1:0] addr_watch_high;
  initial begin
    addr_watch_on  = 1'b0;
    addr_watch_hit = 1'b0;
  end
  always @(posedge clk) begin
    if (addr_watch_on && !addr_watch_hit) begin
      if (addr_watch_direction == 0 && arvalid && arready && arid == addr_watch_id &&
          araddr >= addr_watch_low && araddr <= addr_watch_high) begin
        addr_watch_hit = 1'b1;
      end
      if (addr_watch_direction == 1 && awvalid && awready && awid == addr_watch_id &&
          awaddr >= addr_watch_low && awaddr <= addr_watch_high) begin
        addr_watch_hit = 1'b1;
      end
    end
  end

  // Reset for a number of clocks, starting at a clock edge
  task automatic apply_reset(input int unsigned clocks);
    rst_n <= 1'b0;
    repeat (clocks) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic fail(input string message);
    script_errors++;
    $error("%s", message);
  endtask

  // Read a register and compare it under a mask
  task automatic expect_reg(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] value,
                            input logic [31:0] mask);
    logic [31:0] data;
    u_axil.read(addr, data);
    if ((data & mask) != (value & mask)) begin
      fail($sformatf("register %h reads %h, expected %h under mask %h", addr, data, value, mask));
    end else begin
      $display("tb: register %h = %h as expected", addr, data);
    end
  endtask

  // Reset in mid-traffic with a write issued in the first clock after reset, which the
  // quiet-port assertion below must see refused
  task automatic reset_with_access(input int unsigned clocks, input logic [AXIL_ADDR_W-1:0] addr,
                                   input logic [31:0] value);
    logic [31:0] data;
    apply_reset(clocks);
    u_axil.write(addr, value);
    u_axil.read(addr, data);
    if (data != value) fail($sformatf("first-clock write of %h read back as %h", value, data));
    $display("tb: reset of %0d clocks, first-clock access completed", clocks);
  endtask

  // Read two registers in turn for a number of clocks, logging each value with its clocks
  int reg_log_fd = 0;

  task automatic reg_log(input longint unsigned clocks, input logic [AXIL_ADDR_W-1:0] addr_a,
                         input logic [AXIL_ADDR_W-1:0] addr_b);
    logic [31:0] data;
    logic [AXIL_ADDR_W-1:0] addr;
    longint unsigned start;
    longint unsigned read_start;
    int unsigned reads;
    if (reg_log_fd == 0) reg_log_fd = $fopen({outdir, "/reg_log.txt"}, "w");
    if (reg_log_fd == 0) begin
      fail("cannot open reg_log.txt");
      return;
    end
    start = clock_count;
    reads = 0;
    while (clock_count - start < clocks) begin
      addr = (reads % 2 == 0) ? addr_a : addr_b;
      read_start = clock_count;
      u_axil.read(addr, data);
      $fwrite(reg_log_fd, "%0d %0d %h %h\n", read_start, clock_count, addr, data);
      reads++;
    end
    $display("tb: %0d register reads logged from clock %0d to %0d", reads, start, clock_count);
  endtask

  // Take the pending interrupt rise of instance i: clear the candidate status bit, then read
  // and pop every queued candidate into the candidate log with the clock of the rise
  task automatic take_candidates(input int unsigned i);
    logic [31:0] level;
    logic [31:0] words[4];
    logic [AXIL_ADDR_W-1:0] base;
    longint unsigned rise_clock;
    longint unsigned rise_beats;
    longint unsigned rise_beat_clock;
    base = AXIL_ADDR_W'(32'h1000 + 32'h100 * i);
    rise_clock = irq_rise_clock[i];
    rise_beats = irq_rise_beats[i];
    rise_beat_clock = irq_rise_beat_clock[i];
    irq_rise_pending[i] = 1'b0;
    u_axil.write(base + AXIL_ADDR_W'(32'hA0), 32'h1);
    u_axil.read(base + AXIL_ADDR_W'(32'h60), level);
    for (int k = 0; k < int'(level[8:0]); k++) begin
      for (int w = 0; w < 4; w++) u_axil.read(base + AXIL_ADDR_W'(32'h64 + 4 * w), words[w]);
      u_axil.write(base + AXIL_ADDR_W'(32'h74), 32'h1);
      $fwrite(cand_fd, "cand %0d %0d %0d %0d %0d %h %h %h %h\n", i, cand_logged[i], rise_clock,
              rise_beats, rise_beat_clock, words[0], words[1], words[2], words[3]);
      cand_logged[i]++;
    end
    $display("tb: instance %0d interrupt at clock %0d, %0d candidates taken", i, rise_clock,
             level[8:0]);

    // Take a candidate that set the bit again in the clock of the clear as a new rise
    @(posedge clk);
    if (irq_inst[i] === 1'b1 && !irq_rise_pending[i]) begin
      irq_rise_pending[i] = 1'b1;
      irq_rise_clock[i] = clock_count;
      irq_rise_beats[i] = beats_seen;
      irq_rise_beat_clock[i] = last_beat_clock;
    end
  endtask

  // Take every pending rise of the watched instances, or wait one clock if there is none
  task automatic service_watch();
    int unsigned taken;
    taken = 0;
    for (int i = 0; i < NUM_INST; i++) begin
      if (watch_mask[i] && irq_rise_pending[i]) begin
        take_candidates(i);
        taken++;
      end
    end
    if (taken == 0) @(posedge clk);
  endtask

  // Run one script line. Addresses and data are hex, counts decimal, names are files in the
  // output folder. Commands: log TEXT, write ADDR DATA, read ADDR NAME, expect ADDR DATA MASK,
  // poll ADDR DATA MASK CLOCKS, adc FILE, wait_adc, wait_beats N, wait_clocks N,
  // wait_frames N CLOCKS, chan_ready PERCENT PERIOD, chan_record FILE, chan_hold CLOCKS,
  // dump_ready PERCENT PERIOD, mem_latency READ WRITE JITTER, mem_backpressure READY VALID,
  // mem_error LOW HIGH RESP, dump BASE BYTES FILE, axil_timing DELAY READY, reset CLOCKS,
  // reset_access CLOCKS ADDR DATA, expect_irq LEVEL, stats, dump_record FILE,
  // dump_hold CLOCKS, wait_dump_beats N CLOCKS, mem_read_error LOW HIGH RESP,
  // mem_clear_errors, clock NAME. Isolation tests add:
  // mem_rule DIR ID LOW HIGH RESP SKIP COUNT (DIR 0 read, 1 write, 2 both, ID 16 any, COUNT 0
  // all), mem_error_clear, mark NAME, wait_addr DIR ID LOW HIGH CLOCKS, expect_irq_inst MASK
  // VALUE, group_watch ID LOW HIGH GAP (count groups of read bursts separated by more than GAP
  // clocks, and log the bursts into read_groups.txt), wait_groups COUNT CLOCKS, wait_phase PERIOD PHASE (wait for an ADC beat count equal to PHASE modulo PERIOD),
  // cand_watch MASK CLOCKS (log every candidate of the instances in MASK with the clock
  // of its interrupt rise into cand_log.txt, and keep doing so in wait_adc and wait_addr).
  // Tree tests add: mem_load FILE (store its "address data" beats before the design reads
  // them), mem_write_log LOW HIGH FILE (log every stored write beat in the range with its
  // clock until the end of the run), traffic_watch LOW HIGH (log the bursts of one more
  // address range into traffic.txt, up to four ranges). Control port tests add:
  // axil_schedule FILE TRACE (play a schedule of back-to-back control requests and log every
  // clock of the port into TRACE). Reset tests add: adc_stop (end the playing ADC file at the
  // next clock).
  // Ring stop tests add: mem_hold_b ID CLOCKS (hold the write responses of ID, 16 for any, for
  // CLOCKS clocks), wait_write_idle ID CLOCKS (wait until no write of ID is outstanding),
  // reg_log CLOCKS ADDR ADDR (read the two registers in turn for CLOCKS clocks and log
  // "start end address value" lines, the clocks of each read's start and end, into
  // reg_log.txt).
  task automatic run_line(input string line);
    string command;
    string name;
    string text;
    logic [63:0] arg0;
    logic [63:0] arg1;
    logic [63:0] arg2;
    logic [63:0] arg3;
    logic [31:0] data;
    longint unsigned target;
    longint unsigned start;
    int fields;

    fields = $sscanf(line, "%s", command);
    if (fields != 1 || command.len() == 0 || command.substr(0, 0) == "#") return;

    if (command == "log") begin
      $display("tb: %s", line.substr(4, line.len() - 1));
    end else if (command == "write") begin
      void'($sscanf(line, "%s %h %h", command, arg0, arg1));
      u_axil.write(AXIL_ADDR_W'(arg0), 32'(arg1));
    end else if (command == "read") begin
      void'($sscanf(line, "%s %h %s", command, arg0, name));
      u_axil.read(AXIL_ADDR_W'(arg0), data);
      $fwrite(regs_fd, "%s %h\n", name, data);
      $display("tb: %s (%h) = %h", name, arg0[15:0], data);
    end else if (command == "expect") begin
      void'($sscanf(line, "%s %h %h %h", command, arg0, arg1, arg2));
      expect_reg(AXIL_ADDR_W'(arg0), 32'(arg1), 32'(arg2));
    end else if (command == "poll") begin
      void'($sscanf(line, "%s %h %h %h %d", command, arg0, arg1, arg2, arg3));
      start = u_axil.edge_count;
      forever begin
        u_axil.read(AXIL_ADDR_W'(arg0), data);
        if ((data & 32'(arg2)) == (32'(arg1) & 32'(arg2))) break;
        if (u_axil.edge_count - start > arg3) begin
          fail($sformatf("register %h still %h after %0d clocks", arg0[15:0], data, arg3));
          break;
        end
      end
    end else if (command == "adc") begin
      void'($sscanf(line, "%s %s", command, name));
      fork
        u_adc.play({outdir, "/", name});
      join_none
      wait (u_adc.busy);
    end else if (command == "adc_stop") begin
      u_adc.stop();
    end else if (command == "wait_adc") begin
      while (u_adc.busy) service_watch();
      @(posedge clk);
    end else if (command == "wait_beats") begin
      void'($sscanf(line, "%s %d", command, arg0));
      target = arg0;

      // The script must reach the target beat before the source does, or later commands
      // land at another point of the stream than the check expects
      if (u_adc.beats_sent > target) begin
        fail($sformatf(
             "script late, beat %0d already sent, waiting for %0d", u_adc.beats_sent, target));
      end
      while (u_adc.beats_sent < target && u_adc.busy) @(posedge clk);
      $display("tb: beat %0d reached", target);
    end else if (command == "wait_clocks") begin
      void'($sscanf(line, "%s %d", command, arg0));
      repeat (32'(arg0)) @(posedge clk);
    end else if (command == "wait_frames") begin
      void'($sscanf(line, "%s %d %d", command, arg0, arg1));
      target = arg0;
      start  = u_axil.edge_count;
      while (u_chan_sink.frames < target) begin
        @(posedge clk);
        if (u_axil.edge_count - start > arg1) begin
          fail($sformatf("%0d of %0d frames after %0d clocks", u_chan_sink.frames, target, arg1));
          break;
        end
      end
      $display("tb: %0d frames received", u_chan_sink.frames);
    end else if (command == "chan_ready") begin
      void'($sscanf(line, "%s %d %d", command, arg0, arg1));
      u_chan_sink.set_ready(32'(arg0), 32'(arg1));
    end else if (command == "chan_record") begin
      void'($sscanf(line, "%s %s", command, name));
      u_chan_sink.close_record();
      u_chan_sink.open_record({outdir, "/", name});
    end else if (command == "chan_hold") begin
      void'($sscanf(line, "%s %d", command, arg0));
      u_chan_sink.hold_low(32'(arg0));
    end else if (command == "dump_ready") begin
      void'($sscanf(line, "%s %d %d", command, arg0, arg1));
      u_dump_sink.set_ready(32'(arg0), 32'(arg1));
    end else if (command == "mem_latency") begin
      void'($sscanf(line, "%s %d %d %d", command, arg0, arg1, arg2));
      u_mem.set_latency(32'(arg0), 32'(arg1), 32'(arg2));
    end else if (command == "mem_backpressure") begin
      void'($sscanf(line, "%s %d %d", command, arg0, arg1));
      u_mem.set_backpressure(32'(arg0), 32'(arg1));
    end else if (command == "mem_error") begin
      void'($sscanf(line, "%s %h %h %h", command, arg0, arg1, arg2));
      u_mem.add_error_range(AXI_ADDR_W'(arg0), AXI_ADDR_W'(arg1), 2'(arg2));
    end else if (command == "mem_read_error") begin
      void'($sscanf(line, "%s %h %h %h", command, arg0, arg1, arg2));
      u_mem.add_read_error_range(AXI_ADDR_W'(arg0), AXI_ADDR_W'(arg1), 2'(arg2));
    end else if (command == "mem_clear_errors") begin
      u_mem.clear_error_ranges();
    end else if (command == "dump_record") begin
      void'($sscanf(line, "%s %s", command, name));
      u_dump_sink.close_record();
      u_dump_sink.open_record({outdir, "/", name});
      u_dump_sink.restart_counts();
    end else if (command == "dump_hold") begin
      void'($sscanf(line, "%s %d", command, arg0));
      u_dump_sink.hold_low(32'(arg0));
    end else if (command == "wait_dump_beats") begin
      void'($sscanf(line, "%s %d %d", command, arg0, arg1));
      target = arg0;
      start  = u_axil.edge_count;
      while (u_dump_sink.beats < target) begin
        @(posedge clk);
        if (u_axil.edge_count - start > arg1) begin
          fail($sformatf("%0d of %0d dump beats after %0d clocks", u_dump_sink.beats, target, arg1
               ));
          break;
        end
      end
      $display("tb: %0d dump beats received", u_dump_sink.beats);
    end else if (command == "clock") begin
      void'($sscanf(line, "%s %s", command, name));
      $fwrite(regs_fd, "%s %h\n", name, u_axil.edge_count);
      $display("tb: %s at clock %0d", name, u_axil.edge_count);
    end else if (command == "dump") begin
      void'($sscanf(line, "%s %h %h %s", command, arg0, arg1, name));
      u_mem.dump_range(AXI_ADDR_W'(arg0), arg1, {outdir, "/", name});
    end else if (command == "axil_schedule") begin
      void'($sscanf(line, "%s %s %s", command, name, text));
      u_axil.play_schedule({outdir, "/", name}, {outdir, "/", text});
    end else if (command == "axil_timing") begin
      void'($sscanf(line, "%s %d %d", command, arg0, arg1));
      u_axil.set_timing(32'(arg0), 32'(arg1));
    end else if (command == "reset") begin
      void'($sscanf(line, "%s %d", command, arg0));
      for (int i = 0; i < NUM_INST; i++) irq_rise_pending[i] = 1'b0;
      apply_reset(32'(arg0));
      @(posedge clk);
    end else if (command == "reset_access") begin
      void'($sscanf(line, "%s %d %h %h", command, arg0, arg1, arg2));
      reset_with_access(32'(arg0), AXIL_ADDR_W'(arg1), 32'(arg2));
    end else if (command == "expect_irq") begin
      void'($sscanf(line, "%s %d", command, arg0));
      repeat (2) @(posedge clk);
      if (irq_global !== arg0[0]) begin
        fail($sformatf("o_irq_global is %b, expected %0d", irq_global, arg0[0]));
      end else begin
        $display("tb: o_irq_global = %0d as expected", arg0[0]);
      end
    end else if (command == "mem_rule") begin
      void'($sscanf(
          line, "%s %d %d %h %h %h %d %d", command, arg0, arg1, arg2, arg3, data, start, target
      ));
      u_mem.add_error_rule(32'(arg0), 32'(arg1), AXI_ADDR_W'(arg2), AXI_ADDR_W'(arg3), 2'(data),
                           32'(start), 32'(target));
    end else if (command == "mem_error_clear") begin
      u_mem.clear_error_rules();
    end else if (command == "mark") begin
      void'($sscanf(line, "%s %s", command, name));
      $fwrite(regs_fd, "%s_clock %h\n", name, clock_count);
      $fwrite(regs_fd, "%s_beats %h\n", name, beats_seen);
      $display("tb: mark %s at clock %0d, beat %0d", name, clock_count, beats_seen);
    end else if (command == "wait_addr") begin
      void'($sscanf(line, "%s %d %h %h %h %d", command, arg0, arg1, arg2, arg3, target));
      addr_watch_direction = 32'(arg0);
      addr_watch_id = AXI_ID_W'(arg1);
      addr_watch_low = AXI_ADDR_W'(arg2);
      addr_watch_high = AXI_ADDR_W'(arg3);
      addr_watch_hit = 1'b0;
      addr_watch_on = 1'b1;
      start = clock_count;
      while (!addr_watch_hit) begin
        service_watch();
        if (clock_count - start > target) begin
          fail($sformatf("no burst of ID %0d in %h to %h after %0d clocks", arg1, arg2, arg3, target
               ));
          break;
        end
      end
      addr_watch_on = 1'b0;
      $display("tb: burst of ID %0d in %h to %h at clock %0d", arg1, arg2, arg3, clock_count);
    end else if (command == "group_watch") begin
      void'($sscanf(line, "%s %d %h %h %d", command, arg0, arg1, arg2, arg3));
      group_id = AXI_ID_W'(arg0);
      group_low = AXI_ADDR_W'(arg1);
      group_high = AXI_ADDR_W'(arg2);
      group_gap = arg3;
      group_count = 0;
      group_on = 1'b1;
      if (group_fd == 0) group_fd = $fopen({outdir, "/read_groups.txt"}, "w");
    end else if (command == "wait_groups") begin
      void'($sscanf(line, "%s %d %d", command, arg0, target));
      start = clock_count;
      while (group_count < arg0) begin
        service_watch();
        if (clock_count - start > target) begin
          fail($sformatf("%0d of %0d read groups after %0d clocks", group_count, arg0, target));
          break;
        end
      end
      $display("tb: read group %0d reached at clock %0d", arg0, clock_count);
    end else if (command == "wait_phase") begin
      void'($sscanf(line, "%s %d %d", command, arg0, arg1));
      while (u_adc.busy && (beats_seen % arg0) != arg1) service_watch();
      $display("tb: beat %0d reached, phase %0d of %0d", beats_seen, arg1, arg0);
    end else if (command == "expect_irq_inst") begin
      void'($sscanf(line, "%s %h %h", command, arg0, arg1));
      repeat (2) @(posedge clk);
      if ((irq_inst & NUM_INST'(arg0)) !== (NUM_INST'(arg1) & NUM_INST'(arg0))) begin
        fail($sformatf(
             "o_irq_inst is %b, expected %b under mask %b",
             irq_inst,
             NUM_INST'(arg1),
             NUM_INST'(arg0)
             ));
      end else begin
        $display("tb: o_irq_inst = %b as expected under mask %b", irq_inst, NUM_INST'(arg0));
      end
    end else if (command == "cand_watch") begin
      void'($sscanf(line, "%s %h %d", command, arg0, target));
      if (cand_fd == 0) cand_fd = $fopen({outdir, "/cand_log.txt"}, "w");
      watch_mask = NUM_INST'(arg0);
      start = clock_count;
      while (clock_count - start < target) service_watch();
      $display("tb: candidate watch of %0d clocks ended", target);
    end else if (command == "mem_load") begin
      void'($sscanf(line, "%s %s", command, name));
      u_mem.load_file({outdir, "/", name});
    end else if (command == "mem_write_log") begin
      void'($sscanf(line, "%s %h %h %s", command, arg0, arg1, name));
      u_mem.open_write_log(AXI_ADDR_W'(arg0), AXI_ADDR_W'(arg1), {outdir, "/", name});
    end else if (command == "traffic_watch") begin
      void'($sscanf(line, "%s %h %h", command, arg0, arg1));
      if (traffic_ranges >= TRAFFIC_RANGES) begin
        fail("traffic_watch: every range is taken");
      end else begin
        if (traffic_fd == 0) traffic_fd = $fopen({outdir, "/traffic.txt"}, "w");
        traffic_low[traffic_ranges]  = AXI_ADDR_W'(arg0);
        traffic_high[traffic_ranges] = AXI_ADDR_W'(arg1);
        $display("tb: traffic range %0d is %h to %h", traffic_ranges, arg0, arg1);
        traffic_ranges++;
      end
    end else if (command == "mem_hold_b") begin
      void'($sscanf(line, "%s %d %d", command, arg0, arg1));
      u_mem.hold_write_responses(32'(arg0), 32'(arg1));
    end else if (command == "wait_write_idle") begin
      void'($sscanf(line, "%s %d %d", command, arg0, target));
      start = clock_count;
      while (u_mem.writes_of_id[arg0[AXI_ID_W-1:0]] != 0) begin
        @(posedge clk);
        if (clock_count - start > target) begin
          fail($sformatf("writes of ID %0d still outstanding after %0d clocks", arg0, target));
          break;
        end
      end
      $display("tb: no write of ID %0d outstanding at clock %0d", arg0, clock_count);
    end else if (command == "reg_log") begin
      void'($sscanf(line, "%s %d %h %h", command, target, arg0, arg1));
      reg_log(target, AXIL_ADDR_W'(arg0), AXIL_ADDR_W'(arg1));
    end else if (command == "stats") begin
      for (int r = 0; r < int'(u_mem.error_rules); r++) begin
        $fwrite(regs_fd, "mem_rule%0d_hits %0d\n", r, u_mem.rule_hits(r));
        $fwrite(regs_fd, "mem_rule%0d_first %0d\n", r, u_mem.rule_first_hit(r));
      end
      $fwrite(regs_fd, "mem_clock %0d\n", clock_count);
      $fwrite(regs_fd, "mem_now %0d\n", u_mem.now);
      $fwrite(regs_fd, "mem_bytes_written %0d\n", u_mem.bytes_written);
      $fwrite(regs_fd, "mem_write_bursts %0d\n", u_mem.write_bursts);
      $fwrite(regs_fd, "mem_bytes_read %0d\n", u_mem.bytes_read);
      $fwrite(regs_fd, "mem_read_bursts %0d\n", u_mem.read_bursts);
      $fwrite(regs_fd, "mem_reads_peak %0d\n", u_mem.reads_peak);
      $fwrite(regs_fd, "mem_writes_peak %0d\n", u_mem.writes_peak);
      $fwrite(regs_fd, "mem_writes_peak_except_id0 %0d\n", u_mem.writes_peak_except_id0);
      foreach (u_mem.writes_peak_of_id[id]) begin
        if (u_mem.write_bursts_of_id[id] != 0) begin
          $fwrite(regs_fd, "mem_write_bursts_id%0d %0d\n", id, u_mem.write_bursts_of_id[id]);
          $fwrite(regs_fd, "mem_writes_peak_id%0d %0d\n", id, u_mem.writes_peak_of_id[id]);
        end
      end
      $fwrite(regs_fd, "chan_beats %0d\n", u_chan_sink.beats);
      $fwrite(regs_fd, "chan_frames %0d\n", u_chan_sink.frames);
      $fwrite(regs_fd, "dump_beats %0d\n", u_dump_sink.beats);
      $fwrite(regs_fd, "dump_packets %0d\n", u_dump_sink.frames);
      $display("tb: memory %0d bytes written, %0d channel frames, %0d dump beats",
               u_mem.bytes_written, u_chan_sink.frames, u_dump_sink.beats);
    end else begin
      fail($sformatf("unknown script command '%s'", command));
    end
  endtask

  // Run the test script from the output folder
  task automatic run_script(input string name);
    int fd;
    string line;
    int unsigned lines;
    fd = $fopen({outdir, "/", name}, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s/%s", outdir, name));
      return;
    end
    lines = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() > 0 && line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
      run_line(line);
      lines++;
      if (lines % 2000 == 0) $display("tb: script line %0d", lines);
    end
    $fclose(fd);
  endtask

  // Main sequence
  initial begin
    script_errors = 0;
    outdir = plusarg_outdir();
    regs_fd = $fopen({outdir, "/regs_out.txt"}, "w");
    u_chan_sink.open_record({outdir, "/chan.txt"});
    u_dump_sink.open_record({outdir, "/dump_stream.txt"});

    repeat (2) @(posedge clk);
    apply_reset(RESET_CLOCKS);
    @(posedge clk);
    $display("tb: reset released, running %s/script.txt", outdir);

    run_script("script.txt");
    repeat (4) @(posedge clk);

    u_chan_sink.close_record();
    u_dump_sink.close_record();
    $fclose(regs_fd);
    if (cand_fd != 0) $fclose(cand_fd);
    if (group_fd != 0) $fclose(group_fd);
    u_mem.close_write_log();
    if (traffic_fd != 0) $fclose(traffic_fd);
    if (reg_log_fd != 0) $fclose(reg_log_fd);

    // Verdict from every checker
    if (script_errors == 0 && u_mem.error_count == 0 && u_axil.error_count == 0 &&
        u_chan_sink.error_count == 0 && u_dump_sink.error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("script %0d, memory %0d, control %0d, channel %0d, dump %0d errors", script_errors,
             u_mem.error_count, u_axil.error_count, u_chan_sink.error_count,
             u_dump_sink.error_count);
      $display("TEST FAILED");
    end
    $finish;
  end

  // Reset history for the quiet-port rule
  logic rst_n_d1;
  logic rst_n_d2;
  initial begin
    rst_n_d1 = 1'b1;
    rst_n_d2 = 1'b1;
  end
  always @(posedge clk) begin
    rst_n_d1 <= rst_n;
    rst_n_d2 <= rst_n_d1;
  end

  logic ports_quiet;
  assign ports_quiet = !chan_tvalid && !dump_tvalid && !awvalid && !wvalid && !bready &&
      !arvalid && !rready && !axil_awready && !axil_wready && !axil_bvalid && !axil_arready &&
      !axil_rvalid;

  // Every valid and ready output low in reset and in the first clock after it
  assert property (@(posedge clk) !rst_n_d1 |-> ports_quiet)
  else
    $error(
        "tb: handshake output high in reset or the first clock after it (chan %b dump %b aw %b w %b b %b ar %b r %b, control aw %b w %b b %b ar %b r %b)",
        chan_tvalid,
        dump_tvalid,
        awvalid,
        wvalid,
        bready,
        arvalid,
        rready,
        axil_awready,
        axil_wready,
        axil_bvalid,
        axil_arready,
        axil_rvalid
    );

  // No unknown handshake outputs out of reset
  assert property (@(posedge clk) rst_n_d1 && rst_n_d2 |-> !$isunknown(
      {
        chan_tvalid,
        dump_tvalid,
        awvalid,
        wvalid,
        bready,
        arvalid,
        rready,
        axil_awready,
        axil_wready,
        axil_bvalid,
        axil_arready,
        axil_rvalid,
        irq_global
      }
  ))
  else $error("tb: unknown value on a handshake or interrupt output");

endmodule
