// Normalizer testbench

module tb_normalize;
  import cor_pkg::*;

  localparam int INST = 2;
  localparam int RESP_DELAY = 40;

  logic clk = 1'b0;
  logic rst_n;
  logic pow_valid;
  cor_pow_beat_t pow;
  cor_inst_cfg_t cfg;
  cor_inst_state_e state;
  logic restart;
  logic wr_req_valid;
  logic wr_req_ready;
  cor_mem_req_t wr_req;
  logic wr_data_valid;
  logic wr_data_ready;
  logic [AXI_DATA_W-1:0] wr_data;
  logic wr_resp_valid;
  logic [TIME_W-1:0] ring_samples;
  logic overrun;
  logic fetch_busy;
  logic [TIME_W-1:0] oldest_sample;
  logic sk_req_valid;
  cor_sk_req_t sk_req;
  logic [SK_WORD_CHANNELS-1:0] sk_flags;
  logic sk_flag_event;

  cor_normalize #(
      .INST(INST)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .i_pow_valid(pow_valid),
      .i_pow(pow),
      .i_cfg(cfg),
      .i_state(state),
      .i_restart(restart),
      .o_wr_req_valid(wr_req_valid),
      .i_wr_req_ready(wr_req_ready),
      .o_wr_req(wr_req),
      .o_wr_data_valid(wr_data_valid),
      .i_wr_data_ready(wr_data_ready),
      .o_wr_data(wr_data),
      .i_wr_resp_valid(wr_resp_valid),
      .i_wr_resp_err(1'b0),
      .i_wr_req_fault(1'b0),
      .o_ring_samples(ring_samples),
      .i_oldest_sample(oldest_sample),
      .o_overrun(overrun),
      .i_fetch_busy(fetch_busy),
      .i_sk_req_valid(sk_req_valid),
      .i_sk_req(sk_req),
      .o_sk_flags(sk_flags),
      .o_sk_flag_event(sk_flag_event)
  );

  always #1 clk = ~clk;

  string outdir;
  int stim_file;
  int req_file;
  int beat_file;
  int phase_file;
  int lookup_file;
  int overrun_file;
  bit overrun_ok;
  int overruns = 0;
  int errors = 0;
  int phase = 0;
  int flag_events = 0;
  logic lookup_valid_q[2];
  cor_sk_req_t lookup_req_q[2];
  int lookup_line_q[2];
  int line_index = 0;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 1000000;
  cor_tb_pkg::cor_tb_rng rng;

  // Responder state: accepted bursts waiting for data, then for their response
  cor_mem_req_t burst_q[$];
  longint unsigned resp_q[$];
  int beats_left = 0;
  logic [AXI_ADDR_W-1:0] beat_addr;
  int requests = 0;
  int beats = 0;

  // Read one clock of stimulus, returns 0 at the end of the file
  function automatic bit read_line();
    int fields;
    int unsigned valid, sample, chan, sos, eos, excise, st, rs, log2, busy;
    int unsigned sk_enable, sk_code, zero_dm, sk_low, sk_high, nt, nf;
    int unsigned req_valid, req_inst, req_window, req_word, oldest;
    int unsigned power[FFT_LANES];
    longint unsigned base;
    fields = $fscanf(stim_file, "%h %h %h %h %h %h", valid, sample, chan, sos, eos, excise);
    if (fields != 6) return 0;
    for (int lane = 0; lane < FFT_LANES; lane++) begin
      if ($fscanf(stim_file, "%h", power[lane]) != 1) return 0;
    end
    if ($fscanf(stim_file, "%h %h %h %h %h", st, rs, log2, base, busy) != 5) return 0;
    if ($fscanf(
            stim_file, "%h %h %h %h %h %h %h", sk_enable, sk_code, zero_dm, sk_low, sk_high, nt, nf
        ) != 7) begin
      return 0;
    end
    if ($fscanf(
            stim_file, "%h %h %h %h %h", req_valid, req_inst, req_window, req_word, oldest
        ) != 5) begin
      return 0;
    end
    pow_valid = valid[0];
    pow = '0;
    pow.sample = TIME_W'(sample);
    pow.chan = CHAN_W'(chan);
    pow.sos = sos[0];
    pow.eos = eos[0];
    pow.excise = excise[0];
    for (int lane = 0; lane < FFT_LANES; lane++) pow.power[lane] = POW_W'(power[lane]);
    state = cor_inst_state_e'(st[1:0]);
    restart = rs[0];
    cfg.norm_log2 = 4'(log2);
    cfg.window.base = AXI_ADDR_W'(base);
    cfg.sk_enable = sk_enable[0];
    cfg.sk_code = sk_code[1:0];
    cfg.zero_dm = zero_dm[0];
    cfg.sk_low = sk_low[15:0];
    cfg.sk_high = sk_high[15:0];
    cfg.nt = NT_W'(nt);
    cfg.nf = NF_W'(nf);
    fetch_busy = busy[0];
    sk_req_valid = req_valid[0];
    sk_req.inst = INST_W'(req_inst);
    sk_req.window = SK_WINDOW_W'(req_window);
    sk_req.word = SK_WORD_W'(req_word);
    oldest_sample = TIME_W'(oldest);
    line_index++;
    return 1;
  endfunction

  // Behavioural write client responder with random stalls
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      burst_q.delete();
      resp_q.delete();
      beats_left = 0;
    end else begin
      if (wr_req_valid && wr_req_ready) begin
        if (fetch_busy) begin
          errors++;
          $error("tb: request while the fetcher is busy");
        end
        $fdisplay(req_file, "%0d %h %0d %0d", cycle, wr_req.addr, wr_req.len, wr_req.owner);
        burst_q.push_back(wr_req);
        requests++;
      end
      if (wr_data_valid && wr_data_ready) begin
        if (beats_left == 0) begin
          errors++;
          $error("tb: data beat outside a burst at cycle %0d", cycle);
        end else begin
          $fdisplay(beat_file, "%h %h", beat_addr, wr_data);
          beat_addr = beat_addr + AXI_ADDR_W'(BEAT_BYTES);
          beats_left--;
          beats++;
          if (beats_left == 0) resp_q.push_back(cycle + RESP_DELAY + rng.range(0, 20));
        end
      end
      if (beats_left == 0 && burst_q.size() > 0) begin
        beats_left = int'(burst_q[0].len) + 1;
        beat_addr  = burst_q[0].addr;
        void'(burst_q.pop_front());
      end
    end
  end

  // Count flag events and log each lookup answer two clocks after its request
  always @(posedge clk) begin
    if (rst_n && sk_flag_event) flag_events++;
  end

  always @(negedge clk) begin
    if (rst_n && lookup_valid_q[1]) begin
      $fdisplay(lookup_file, "%0d %0d %0d %0d %0d %h", phase - 1, lookup_line_q[1],
                lookup_req_q[1].inst, lookup_req_q[1].window, lookup_req_q[1].word, sk_flags);
    end else if (rst_n && sk_flags != '0) begin
      errors++;
      $error("tb: flags %h without a lookup two clocks earlier", sk_flags);
    end
  end

  always @(posedge clk) begin
    lookup_valid_q[1] <= lookup_valid_q[0];
    lookup_req_q[1]   <= lookup_req_q[0];
    lookup_line_q[1]  <= lookup_line_q[0];
    lookup_line_q[0]  <= line_index;
    lookup_valid_q[0] <= rst_n && sk_req_valid;
    lookup_req_q[0]   <= sk_req;
  end

  // Drive the responder's handshakes between clock edges
  always @(negedge clk) begin
    wr_req_ready  <= rst_n && rng.chance(70);
    wr_data_ready <= rst_n && (beats_left > 0) && rng.chance(80);
    wr_resp_valid <= rst_n && (resp_q.size() > 0) && (resp_q[0] <= cycle);
    if (rst_n && (resp_q.size() > 0) && (resp_q[0] <= cycle)) void'(resp_q.pop_front());
    if (overrun && overrun_ok) begin
      $fdisplay(overrun_file, "%0d %0d", cycle, line_index);
      overruns++;
    end else if (overrun) begin
      errors++;
      $error("tb: unexpected overrun");
    end
    if (cycle > max_cycles) begin
      $error("tb: watchdog expired after %0d cycles", cycle);
      $display("TEST FAILED watchdog");
      $finish;
    end
  end

  initial begin
    int summary;
    rng = new(cor_tb_pkg::plusarg_seed(32'h4e4f524d));
    outdir = cor_tb_pkg::plusarg_outdir();
    void'($value$plusargs("max_cycles=%d", max_cycles));
    overrun_ok = $test$plusargs("overrun_ok");
    overrun_file = $fopen({outdir, "/overrun.txt"}, "w");
    stim_file = $fopen({outdir, "/stim.txt"}, "r");
    if (stim_file == 0) begin
      $error("tb: cannot open %s/stim.txt", outdir);
      $display("TEST FAILED no stimulus");
      $finish;
    end
    req_file = $fopen({outdir, "/requests.txt"}, "w");
    beat_file = $fopen({outdir, "/beats.txt"}, "w");
    phase_file = $fopen({outdir, "/phases.txt"}, "w");
    lookup_file = $fopen({outdir, "/lookups.txt"}, "w");
    lookup_valid_q = '{1'b0, 1'b0};

    // Hold reset, then play the stimulus one line per clock
    rst_n = 1'b0;
    pow_valid = 1'b0;
    pow = '0;
    cfg = '0;
    state = INST_IDLE;
    restart = 1'b0;
    fetch_busy = 1'b0;
    oldest_sample = '0;
    sk_req_valid = 1'b0;
    sk_req = '0;
    wr_req_ready = 1'b0;
    wr_data_ready = 1'b0;
    wr_resp_valid = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("tb: playing stimulus");
    while (1) begin
      @(negedge clk);
      if (!read_line()) break;
      if (restart) begin
        if (phase > 0) begin
          $fdisplay(phase_file, "%0d %0d %0d", phase - 1, ring_samples, flag_events);
          $display("tb: phase %0d ends with %0d samples ready and %0d flagged channel windows",
                   phase - 1, ring_samples, flag_events);
        end
        phase++;
        flag_events = 0;
      end
      if (cycle % 4000 == 0) begin
        $display("tb: cycle %0d, %0d requests, %0d beats, %0d samples in the ring", cycle,
                 requests, beats, ring_samples);
      end
    end
    pow_valid = 1'b0;
    sk_req_valid = 1'b0;
    repeat (200) @(posedge clk);
    $fdisplay(phase_file, "%0d %0d %0d", phase - 1, ring_samples, flag_events);
    $display("tb: phase %0d ends with %0d samples ready and %0d flagged channel windows",
             phase - 1, ring_samples, flag_events);

    summary = $fopen({outdir, "/summary.txt"}, "w");
    $fdisplay(summary, "ring_samples %0d", ring_samples);
    $fdisplay(summary, "outstanding %0d %0d", burst_q.size() + (beats_left > 0), resp_q.size());
    $fdisplay(summary, "overruns %0d", overruns);
    $fclose(summary);
    $fclose(req_file);
    $fclose(beat_file);
    $fclose(phase_file);
    $fclose(lookup_file);
    $fclose(overrun_file);
    $display("tb: %0d cycles, %0d requests, %0d beats", cycle, requests, beats);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

endmodule
