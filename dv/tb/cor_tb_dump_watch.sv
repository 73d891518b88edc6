// Dump stream and dump read watcher

module cor_tb_dump_watch
  import cor_pkg::*;
  import cor_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_tvalid,
    input logic i_tready,
    input logic i_tlast,
    input logic i_theader,
    input logic [DUMP_TID_W-1:0] i_tid,
    input logic i_arvalid,
    input logic i_arready,
    input logic [AXI_ID_W-1:0] i_arid,
    input logic [AXI_LEN_W-1:0] i_arlen,
    input logic i_rvalid,
    input logic i_rready,
    input logic [AXI_ID_W-1:0] i_rid,
    input logic i_rlast
);

  localparam logic [AXI_ID_W-1:0] FETCH_ID = AXI_ID_W'(8);
  localparam logic [AXI_ID_W-1:0] DUMP_ID = AXI_ID_W'(10);

  int fd;
  longint unsigned clocks;
  longint unsigned fetch_beats;
  longint unsigned dump_beats;
  longint unsigned read_beats;
  int unsigned dump_outstanding;
  int unsigned dump_outstanding_peak;
  longint unsigned packet_clock;
  longint unsigned packet_beats;
  longint unsigned packet_fetch;
  longint unsigned packet_dump;
  longint unsigned packet_reads;
  initial begin
    fd = 0;
    clocks = 0;
    fetch_beats = 0;
    dump_beats = 0;
    read_beats = 0;
    dump_outstanding = 0;
    dump_outstanding_peak = 0;
    packet_beats = 0;
  end

  function automatic void open_log();
    if (fd == 0) fd = $fopen({plusarg_outdir(), "/dump_watch.txt"}, "w");
  endfunction

  // Count read beats by client and log dump read bursts
  always @(posedge clk) begin
    clocks++;
    if (rst_n === 1'b1) begin
      if (i_rvalid && i_rready) begin
        read_beats++;
        if (i_rid == FETCH_ID) fetch_beats++;
        if (i_rid == DUMP_ID) dump_beats++;
        if (i_rid == DUMP_ID && i_rlast) dump_outstanding--;
      end
      if (i_arvalid && i_arready && i_arid == DUMP_ID) begin
        open_log();
        $fwrite(fd, "read %0d %0d\n", clocks, int'(i_arlen) + 1);
        dump_outstanding++;
        if (dump_outstanding > dump_outstanding_peak) dump_outstanding_peak = dump_outstanding;
      end

      // Log each packet with the read beats of every client during it
      if (i_tvalid && i_tready) begin
        if (i_theader) begin
          packet_clock = clocks;
          packet_beats = 0;
          packet_fetch = fetch_beats;
          packet_dump = dump_beats;
          packet_reads = read_beats;
        end
        packet_beats++;
        if (i_tlast) begin
          open_log();
          $fwrite(fd, "packet %0d %0d %0d %0d %0d %0d %0d\n", i_tid, packet_clock, clocks,
                  packet_beats, fetch_beats - packet_fetch, dump_beats - packet_dump,
                  read_beats - packet_reads);
        end
      end
    end
  end

  final begin
    open_log();
    if (fd != 0) begin
      $fwrite(fd, "dump_reads_peak %0d\n", dump_outstanding_peak);
      $fclose(fd);
    end
  end

endmodule
