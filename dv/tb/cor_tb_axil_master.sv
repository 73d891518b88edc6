// AXI4-Lite master

module cor_tb_axil_master
  import cor_tb_pkg::*;
#(
    parameter int ADDR_W = 16,
    parameter int DATA_W = 32,
    parameter int SEED_SALT = 11
) (
    input logic clk,
    input logic rst_n,

    output logic o_awvalid,
    input logic i_awready,
    output logic [ADDR_W-1:0] o_awaddr,
    output logic [2:0] o_awprot,
    output logic o_wvalid,
    input logic i_wready,
    output logic [DATA_W-1:0] o_wdata,
    output logic [DATA_W/8-1:0] o_wstrb,
    input logic i_bvalid,
    output logic o_bready,
    input logic [1:0] i_bresp,
    output logic o_arvalid,
    input logic i_arready,
    output logic [ADDR_W-1:0] o_araddr,
    output logic [2:0] o_arprot,
    input logic i_rvalid,
    output logic o_rready,
    input logic [DATA_W-1:0] i_rdata,
    input logic [1:0] i_rresp
);

  localparam logic [1:0] RESP_OKAY = 2'b00;

  // Delay settings, zero gives back-to-back transfers
  int unsigned max_delay;
  int unsigned ready_percent;
  int unsigned error_count;
  int unsigned timeout_clocks;
  longint unsigned edge_count;

  cor_tb_rng rng;

  initial begin
    max_delay = 0;
    ready_percent = 100;
    error_count = 0;
    timeout_clocks = 100000;
    edge_count = 0;
    rng = new(plusarg_seed(SEED_SALT));
    o_awvalid = 1'b0;
    o_wvalid = 1'b0;
    o_bready = 1'b0;
    o_arvalid = 1'b0;
    o_rready = 1'b0;
    o_awaddr = '0;
    o_awprot = '0;
    o_wdata = '0;
    o_wstrb = '0;
    o_araddr = '0;
    o_arprot = '0;
  end

  always @(posedge clk) edge_count++;

  task automatic set_timing(input int unsigned delay_clocks, input int unsigned ready_pct);
    max_delay = delay_clocks;
    ready_percent = ready_pct;
  endtask

  function automatic int unsigned pick_delay();
    return (max_delay == 0) ? 0 : rng.range(0, max_delay);
  endfunction

  // Write one register, called right after a clock edge
  task automatic write(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data);
    bit aw_done;
    bit w_done;
    int unsigned aw_delay;
    int unsigned w_delay;
    int unsigned clocks;
    aw_done  = 1'b0;
    w_done   = 1'b0;
    aw_delay = pick_delay();
    w_delay  = pick_delay();
    clocks   = 0;
    o_awaddr <= addr;
    o_wdata  <= data;
    o_wstrb  <= '1;
    forever begin
      o_awvalid <= !aw_done && clocks >= aw_delay;
      o_wvalid  <= !w_done && clocks >= w_delay;
      o_bready  <= rng.chance(ready_percent);
      @(posedge clk);
      clocks++;
      if (o_awvalid && i_awready) begin
        aw_done = 1'b1;
      end
      if (o_wvalid && i_wready) w_done = 1'b1;
      if (o_bready && i_bvalid) begin
        if (!aw_done || !w_done) begin
          error_count++;
          $error("axil: write response before address and data for %h", addr);
        end
        if (i_bresp != RESP_OKAY) begin
          error_count++;
          $error("axil: write %h response %0d", addr, i_bresp);
        end
        break;
      end
      if (clocks > timeout_clocks) begin
        error_count++;
        $error("axil: write %h timed out", addr);
        break;
      end
    end
    o_awvalid <= 1'b0;
    o_wvalid  <= 1'b0;
    o_bready  <= 1'b0;
  endtask

  // Read one register, called right after a clock edge
  task automatic read(input logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data);
    bit ar_done;
    int unsigned ar_delay;
    int unsigned clocks;
    ar_done = 1'b0;
    ar_delay = pick_delay();
    clocks = 0;
    data = '0;
    o_araddr <= addr;
    forever begin
      o_arvalid <= !ar_done && clocks >= ar_delay;
      o_rready  <= rng.chance(ready_percent);
      @(posedge clk);
      clocks++;
      if (o_arvalid && i_arready) begin
        ar_done = 1'b1;
      end
      if (o_rready && i_rvalid) begin
        if (!ar_done) begin
          error_count++;
          $error("axil: read data before address for %h", addr);
        end
        if (i_rresp != RESP_OKAY) begin
          error_count++;
          $error("axil: read %h response %0d", addr, i_rresp);
        end
        data = i_rdata;
        break;
      end
      if (clocks > timeout_clocks) begin
        error_count++;
        $error("axil: read %h timed out", addr);
        break;
      end
    end
    o_arvalid <= 1'b0;
    o_rready  <= 1'b0;
  endtask

  // Play a schedule file, one clock a line:
  //   WRITE WADDR WDATA READ RADDR BREADY RREADY FULL (hex)
  // WRITE 1 queues an address and its data, 2 an address alone and 3 data alone, and READ 1
  // queues a read. Queued requests go out back to back, so the port sees no idle clock
  // while any is queued. Every clock is logged into the trace file with the port's values
  // at its edge. Once the file ends, both ready inputs stay high until every response is in.
  task automatic play_schedule(input string path, input string trace_path);
    int fd;
    int trace_fd;
    int fields;
    bit file_done;
    logic [31:0] write_kind;
    logic [ADDR_W-1:0] write_addr;
    logic [DATA_W-1:0] write_data;
    logic [31:0] read_kind;
    logic [ADDR_W-1:0] read_addr;
    logic [31:0] bready_bit;
    logic [31:0] rready_bit;
    logic [31:0] full_bit;
    logic [ADDR_W-1:0] aw_queue[$];
    logic [DATA_W-1:0] w_queue[$];
    logic [ADDR_W-1:0] ar_queue[$];
    int unsigned writes_queued;
    int unsigned reads_queued;
    int unsigned b_count;
    int unsigned r_count;
    int unsigned clocks;

    fd = $fopen(path, "r");
    trace_fd = $fopen(trace_path, "w");
    if (fd == 0 || trace_fd == 0) begin
      error_count++;
      $error("axil: cannot open schedule %s or trace %s", path, trace_path);
      return;
    end
    file_done = 1'b0;
    writes_queued = 0;
    reads_queued = 0;
    b_count = 0;
    r_count = 0;
    clocks = 0;
    full_bit = 0;
    $display("axil: playing schedule %s", path);

    forever begin
      // Queue this clock's requests
      if (!file_done) begin
        fields = $fscanf(
            fd,
            "%h %h %h %h %h %h %h %h\n",
            write_kind,
            write_addr,
            write_data,
            read_kind,
            read_addr,
            bready_bit,
            rready_bit,
            full_bit
        );
        if (fields != 8) file_done = 1'b1;
      end
      if (file_done) begin
        write_kind = 0;
        read_kind  = 0;
        bready_bit = 1;
        rready_bit = 1;
        full_bit   = 0;
      end
      if (write_kind == 1 || write_kind == 2) aw_queue.push_back(write_addr);
      if (write_kind == 1 || write_kind == 3) w_queue.push_back(write_data);
      if (write_kind == 1 || write_kind == 2) writes_queued++;
      if (read_kind == 1) begin
        ar_queue.push_back(read_addr);
        reads_queued++;
      end

      // Drive the queue heads
      o_awvalid <= aw_queue.size() > 0;
      o_awaddr  <= aw_queue.size() > 0 ? aw_queue[0] : '0;
      o_wvalid  <= w_queue.size() > 0;
      o_wdata   <= w_queue.size() > 0 ? w_queue[0] : '0;
      o_wstrb   <= '1;
      o_arvalid <= ar_queue.size() > 0;
      o_araddr  <= ar_queue.size() > 0 ? ar_queue[0] : '0;
      o_bready  <= bready_bit[0];
      o_rready  <= rready_bit[0];
      @(posedge clk);
      clocks++;

      // Log the edge, then take the handshakes
      $fwrite(trace_fd, "%0d %b %b %h %b %b %h %b %b %h %b %b %h %b %b %h %h %0d\n", clocks,
              o_awvalid, i_awready, o_awaddr, o_wvalid, i_wready, o_wdata, i_bvalid, o_bready,
              i_bresp, o_arvalid, i_arready, o_araddr, i_rvalid, o_rready, i_rdata, i_rresp,
              full_bit[0]);
      if (o_awvalid && i_awready) void'(aw_queue.pop_front());
      if (o_wvalid && i_wready) void'(w_queue.pop_front());
      if (o_arvalid && i_arready) void'(ar_queue.pop_front());
      if (i_bvalid && o_bready) begin
        b_count++;
        if (i_bresp != RESP_OKAY) begin
          error_count++;
          $error("axil: schedule write response %0d is %0d", b_count, i_bresp);
        end
      end
      if (i_rvalid && o_rready) begin
        r_count++;
        if (i_rresp != RESP_OKAY) begin
          error_count++;
          $error("axil: schedule read response %0d is %0d", r_count, i_rresp);
        end
      end

      if (file_done && aw_queue.size() == 0 && w_queue.size() == 0 && ar_queue.size() == 0 &&
          b_count >= writes_queued && r_count >= reads_queued) begin
        break;
      end
      if (clocks > timeout_clocks) begin
        error_count++;
        $error("axil: schedule timed out, %0d of %0d writes and %0d of %0d reads answered",
               b_count, writes_queued, r_count, reads_queued);
        break;
      end
    end

    o_awvalid <= 1'b0;
    o_wvalid  <= 1'b0;
    o_arvalid <= 1'b0;
    o_bready  <= 1'b0;
    o_rready  <= 1'b0;
    $fclose(fd);
    $fclose(trace_fd);
    $display("axil: schedule done in %0d clocks, %0d writes and %0d reads answered", clocks,
             b_count, r_count);
  endtask

endmodule
