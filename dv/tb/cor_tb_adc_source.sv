// ADC beat source

module cor_tb_adc_source
  import cor_pkg::*;
(
    input logic clk,

    output logic o_x_valid,
    output logic [ADC_DATA_W-1:0] o_x_data,
    output logic [ADC_COUNT_W-1:0] o_x_count,
    output logic o_y_valid,
    output logic [ADC_DATA_W-1:0] o_y_data,
    output logic [ADC_COUNT_W-1:0] o_y_count
);

  // Clocks driven and beats with both valids, since playback started
  longint unsigned clocks_sent;
  longint unsigned beats_sent;
  bit busy;
  bit stop_request;

  initial begin
    clocks_sent = 0;
    beats_sent = 0;
    busy = 1'b0;
    stop_request = 1'b0;
    o_x_valid = 1'b0;
    o_y_valid = 1'b0;
    o_x_data = '0;
    o_y_data = '0;
    o_x_count = '0;
    o_y_count = '0;
  end

  // Play a beat file, one clock per line: x_valid y_valid x_count y_count x_data y_data (hex)
  task automatic play(input string path);
    int fd;
    int fields;
    logic x_valid;
    logic y_valid;
    logic [ADC_COUNT_W-1:0] x_count;
    logic [ADC_COUNT_W-1:0] y_count;
    logic [ADC_DATA_W-1:0] x_data;
    logic [ADC_DATA_W-1:0] y_data;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("adc: cannot open %s", path);
      return;
    end
    busy = 1'b1;
    stop_request = 1'b0;
    $display("adc: playing %s", path);
    forever begin
      if (stop_request) begin
        $display("adc: %s stopped early", path);
        break;
      end
      fields =
          $fscanf(fd, "%h %h %h %h %h %h\n", x_valid, y_valid, x_count, y_count, x_data, y_data);
      if (fields != 6) break;
      o_x_valid <= x_valid;
      o_y_valid <= y_valid;
      o_x_count <= x_count;
      o_y_count <= y_count;
      o_x_data  <= x_data;
      o_y_data  <= y_data;
      @(posedge clk);
      clocks_sent++;
      if (x_valid && y_valid) beats_sent++;
      if (clocks_sent % 20000 == 0) $display("adc: %0d clocks, %0d beats", clocks_sent, beats_sent);
    end
    $fclose(fd);
    o_x_valid <= 1'b0;
    o_y_valid <= 1'b0;
    busy = 1'b0;
    $display("adc: %s done, %0d clocks, %0d beats", path, clocks_sent, beats_sent);
  endtask

  // End the playing file at the next clock, leaving its remaining lines unplayed
  task automatic stop();
    if (busy) stop_request = 1'b1;
  endtask

endmodule
