// Memory request arbiter and window check

module cor_mem_port
  import cor_pkg::*;
#(
    parameter int MAX_PORT_CLIENTS = 8,
    parameter int CAP_W = 8,
    parameter int NUM_CLIENTS = 3,
    parameter int MAX_OUT = 16,
    parameter logic [MAX_PORT_CLIENTS-1:0][CAP_W-1:0] CAPS = '0,
    parameter bit PRIORITY_FIRST = 1'b0,
    parameter int OTHERS_MAX = 16,
    parameter int ID_BASE = 8,
    parameter logic [MAX_PORT_CLIENTS-1:0] LOW_CLIENTS = '0,
    parameter int LOW_GATE = MAX_OUT + 1,
    parameter int LOW_WAIT = 0,
    localparam int CLIENT_W = $clog2(NUM_CLIENTS),
    localparam int OUT_W = $clog2(MAX_OUT + 1),
    localparam int LOW_WAIT_W = $clog2(LOW_WAIT + 2)
) (
    input logic clk,
    input logic rst_n,

    // Clients
    input logic [NUM_CLIENTS-1:0] i_req_valid,
    output logic [NUM_CLIENTS-1:0] o_req_ready,
    input cor_mem_req_t i_req[NUM_CLIENTS],
    output logic [NUM_CLIENTS-1:0] o_req_fault,
    output logic [NUM_CLIENTS-1:0] o_req_pass,
    input logic i_others_hold,

    // Windows
    input cor_window_t i_window[NUM_OWNERS],
    input logic [NUM_OWNERS-1:0] i_window_en,
    output logic [NUM_OWNERS-1:0] o_owner_fault,

    // Accepted requests, in issue order
    input logic i_accept_room,
    output logic o_accept,
    output logic o_accept_discard,
    output logic [CLIENT_W-1:0] o_accept_client,
    output logic [AXI_LEN_W-1:0] o_accept_len,

    // Completions, in order per client
    input logic i_done,
    input logic [CLIENT_W-1:0] i_done_client,
    output cor_owner_e o_done_owner,

    // Address channel
    output logic o_ax_valid,
    input logic i_ax_ready,
    output logic [AXI_ID_W-1:0] o_ax_id,
    output logic [AXI_ADDR_W-1:0] o_ax_addr,
    output logic [AXI_LEN_W-1:0] o_ax_len
);

  localparam int SPAN_W = AXI_ADDR_W + 1;
  localparam int BEAT_LOG2 = $clog2(BEAT_BYTES);
  localparam int PAGE_LOG2 = $clog2(PAGE_BYTES);
  localparam int PAGE_BEATS_W = PAGE_LOG2 - BEAT_LOG2;
  localparam int OWNER_FIFO_DEPTH = MAX_OUT;
  localparam int CLIENT_SLOTS = 2 ** CLIENT_W;
  localparam int OWNER_SLOTS = 2 ** $bits(cor_owner_e);
  localparam int OWNER_PTR_W = $clog2(OWNER_FIFO_DEPTH);

  logic alive_r;
  logic [OUT_W-1:0] out_total_r;
  logic [OUT_W-1:0] out_others_r;
  logic [OUT_W-1:0] out_client_r[NUM_CLIENTS];
  logic [OUT_W-1:0] out_high_r;
  logic [CLIENT_W-1:0] last_grant_r;

  // Low clients and their wait
  logic [CLIENT_SLOTS-1:0] low_pad;
  logic [CLIENT_SLOTS-1:0] under_cap;
  logic high_waiting;
  logic low_waiting;
  logic low_open;
  logic low_taken;
  logic [LOW_WAIT_W-1:0] low_wait_r;
  logic low_due_r;

  // Index arrays padded to a power of two, so that no read passes their end
  logic [CLIENT_SLOTS-1:0] eligible;
  cor_mem_req_t req_pad[CLIENT_SLOTS];
  cor_window_t window_pad[OWNER_SLOTS];
  logic [SPAN_W-1:0] window_end_pad[OWNER_SLOTS];
  logic [OWNER_SLOTS-1:0] window_en_pad;
  logic grant_any;
  logic [CLIENT_W-1:0] grant_client;
  logic take;
  logic release_done;
  logic release_fault;

  // Check pipeline
  logic s1_valid_r;
  logic [CLIENT_W-1:0] s1_client_r;
  cor_mem_req_t s1_req_r;
  logic s2_valid_r;
  logic [CLIENT_W-1:0] s2_client_r;
  cor_mem_req_t s2_req_r;
  logic [SPAN_W-1:0] s2_req_end_r;
  logic [AXI_ADDR_W-1:0] s2_win_base_r;
  logic [SPAN_W-1:0] s2_win_end_r;
  logic s2_shape_ok_r;
  logic s1_ready;
  logic s2_ready;
  logic s2_ok;
  logic s2_go;
  logic ax_free;
  logic ax_valid_r;

  // Owners of outstanding requests
  cor_owner_e owner_fifo_r[CLIENT_SLOTS][OWNER_FIFO_DEPTH];
  logic [OWNER_PTR_W-1:0] owner_wr_ptr_r[CLIENT_SLOTS];
  logic [OWNER_PTR_W-1:0] owner_rd_ptr_r[CLIENT_SLOTS];

  // Hold every ready low in the first clock after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alive_r <= 1'b0;
    end else begin
      alive_r <= 1'b1;
    end
  end

  // Pad the client and owner arrays
  for (genvar c = 0; c < CLIENT_SLOTS; c++) begin : g_req_pad
    if (c < NUM_CLIENTS) begin : g_client
      assign req_pad[c] = i_req[c];
    end else begin : g_spare
      assign req_pad[c] = '0;
    end
  end

  // Sum each window's end before the owner is chosen, so that the carry chain
  // runs beside the owner select and not behind it
  for (genvar o = 0; o < OWNER_SLOTS; o++) begin : g_window_pad
    if (o < NUM_OWNERS) begin : g_owner
      assign window_pad[o] = i_window[o];
      assign window_en_pad[o] = i_window_en[o];
      assign window_end_pad[o] = SPAN_W'(i_window[o].base) + SPAN_W'(i_window[o].size);
    end else begin : g_spare
      assign window_pad[o] = '0;
      assign window_en_pad[o] = 1'b0;
      assign window_end_pad[o] = '0;
    end
  end

  // Pick clients under their caps
  always_comb begin
    under_cap = '0;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      under_cap[c] = i_req_valid[c] && (out_client_r[c] < OUT_W'(CAPS[c]));
      if (PRIORITY_FIRST && c != 0) begin
        under_cap[c] = under_cap[c] && (out_others_r < OUT_W'(OTHERS_MAX)) && !i_others_hold;
      end
    end
  end

  // Serve a low client only when no other client asks and the others hold
  // fewer than LOW_GATE places, unless it has waited LOW_WAIT clocks. A due
  // low client then holds the others back until it is granted.
  assign low_pad = CLIENT_SLOTS'(LOW_CLIENTS);
  assign high_waiting = (under_cap & ~low_pad) != '0;
  assign low_waiting = (under_cap & low_pad) != '0;
  assign low_open = out_high_r < OUT_W'(LOW_GATE);

  always_comb begin
    eligible = '0;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      if (low_pad[c]) begin
        eligible[c] = under_cap[c] && (low_due_r || (low_open && !high_waiting));
      end else begin
        eligible[c] = under_cap[c] && !(low_due_r && low_waiting);
      end
    end
  end

  // Grant the priority client first, then round robin after the last grant
  always_comb begin
    grant_any = 1'b0;
    grant_client = '0;
    for (int offset = NUM_CLIENTS; offset >= 1; offset--) begin
      logic [  CLIENT_W:0] sum;
      logic [CLIENT_W-1:0] candidate;
      sum = (CLIENT_W + 1)'(last_grant_r) + (CLIENT_W + 1)'(offset);
      if (sum >= (CLIENT_W + 1)'(NUM_CLIENTS)) begin
        sum = sum - (CLIENT_W + 1)'(NUM_CLIENTS);
      end
      candidate = sum[CLIENT_W-1:0];
      if (eligible[candidate] && !(PRIORITY_FIRST && candidate == '0)) begin
        grant_any = 1'b1;
        grant_client = candidate;
      end
    end
    if (PRIORITY_FIRST && eligible[0]) begin
      grant_any = 1'b1;
      grant_client = '0;
    end
  end

  assign take = rst_n && alive_r && grant_any && s1_ready && (out_total_r < OUT_W'(MAX_OUT));
  assign low_taken = take && low_pad[grant_client];

  // Count the clocks a low request waits, from its first clock under its cap
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_wait_r <= '0;
      low_due_r  <= 1'b0;
    end else if ((LOW_WAIT == 0) || low_taken || !low_waiting) begin
      low_wait_r <= '0;
      low_due_r  <= 1'b0;
    end else if (!low_due_r) begin
      low_wait_r <= low_wait_r + 1'b1;
      low_due_r  <= low_wait_r == LOW_WAIT_W'(LOW_WAIT - 1);
    end
  end

  always_comb begin
    o_req_ready = '0;
    o_req_ready[grant_client] = take;
  end

  // Stage 1, form the burst and window limits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_r   <= 1'b0;
      last_grant_r <= '0;
    end else begin
      if (s1_ready) begin
        s1_valid_r <= take;
      end
      if (take && !(PRIORITY_FIRST && grant_client == '0)) begin
        last_grant_r <= grant_client;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      s1_client_r <= grant_client;
      s1_req_r <= req_pad[grant_client];
    end
  end

  assign s1_ready = !s1_valid_r || s2_ready;

  // Stage 2, compare against the owner window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_r <= 1'b0;
    end else if (s2_ready) begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge clk) begin
    logic owner_known;
    logic [BEAT_LOG2-1:0] offset_bits;
    logic [PAGE_BEATS_W:0] page_last;
    if (s2_ready && s1_valid_r) begin
      owner_known = int'(s1_req_r.owner) < NUM_OWNERS;
      offset_bits = s1_req_r.addr[BEAT_LOG2-1:0];
      page_last = (PAGE_BEATS_W + 1)'(s1_req_r.addr[PAGE_LOG2-1:BEAT_LOG2]) + (PAGE_BEATS_W + 1)'(s1_req_r.len);
      s2_client_r <= s1_client_r;
      s2_req_r <= s1_req_r;
      s2_req_end_r <= SPAN_W'(s1_req_r.addr) + (SPAN_W'(s1_req_r.len) + SPAN_W'(1)) * SPAN_W'(BEAT_BYTES);
      s2_win_base_r <= owner_known ? window_pad[s1_req_r.owner].base : '1;
      s2_win_end_r <= owner_known ? window_end_pad[s1_req_r.owner] : '0;
      s2_shape_ok_r <= owner_known && window_en_pad[s1_req_r.owner] && (offset_bits == '0) &&
          (s1_req_r.len < AXI_LEN_W'(PAGE_BYTES / BEAT_BYTES)) && !page_last[PAGE_BEATS_W];
    end
  end

  assign s2_ok = s2_shape_ok_r && (s2_req_r.addr >= s2_win_base_r) && (s2_req_end_r <= s2_win_end_r);
  assign ax_free = !ax_valid_r || i_ax_ready;
  assign s2_go = s2_valid_r && i_accept_room && (ax_free || !s2_ok);
  assign s2_ready = !s2_valid_r || s2_go;

  assign o_accept = s2_go;
  assign o_accept_discard = !s2_ok;
  assign o_accept_client = s2_client_r;
  assign o_accept_len = s2_req_r.len;

  // Address channel register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ax_valid_r <= 1'b0;
    end else if (ax_free) begin
      ax_valid_r <= s2_go && s2_ok;
    end
  end

  assign o_ax_valid = ax_valid_r;

  always_ff @(posedge clk) begin
    if (ax_free && s2_go && s2_ok) begin
      o_ax_id   <= AXI_ID_W'(ID_BASE + int'(s2_client_r));
      o_ax_addr <= s2_req_r.addr;
      o_ax_len  <= s2_req_r.len;
    end
  end

  // Report each decision, a refusal faults the client and its owner
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_req_fault   <= '0;
      o_req_pass    <= '0;
      o_owner_fault <= '0;
    end else begin
      o_req_fault   <= '0;
      o_req_pass    <= '0;
      o_owner_fault <= '0;
      if (s2_go && s2_ok) begin
        o_req_pass[s2_client_r] <= 1'b1;
      end
      if (s2_go && !s2_ok) begin
        o_req_fault[s2_client_r] <= 1'b1;
        if (int'(s2_req_r.owner) < NUM_OWNERS) begin
          o_owner_fault[s2_req_r.owner] <= 1'b1;
        end
      end
    end
  end

  // Outstanding counts, reserved at the grant
  assign release_done  = i_done;
  assign release_fault = s2_go && !s2_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_total_r  <= '0;
      out_others_r <= '0;
      out_high_r   <= '0;
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        out_client_r[c] <= '0;
      end
    end else begin
      out_total_r <= out_total_r + OUT_W'(take) - OUT_W'(release_done) - OUT_W'(release_fault);
      out_others_r <= out_others_r + OUT_W'(take && grant_client != '0) -
          OUT_W'(release_done && i_done_client != '0) - OUT_W'(release_fault && s2_client_r != '0);
      out_high_r <= out_high_r + OUT_W'(take && !low_pad[grant_client]) -
          OUT_W'(release_done && !low_pad[i_done_client]) -
          OUT_W'(release_fault && !low_pad[s2_client_r]);
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        out_client_r[c] <= out_client_r[c] + OUT_W'(take && grant_client == CLIENT_W'(c)) -
            OUT_W'(release_done && i_done_client == CLIENT_W'(c)) -
            OUT_W'(release_fault && s2_client_r == CLIENT_W'(c));
      end
    end
  end

  // Owner queue per client for response routing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CLIENT_SLOTS; c++) begin
        owner_wr_ptr_r[c] <= '0;
        owner_rd_ptr_r[c] <= '0;
      end
    end else begin
      if (ax_free && s2_go && s2_ok) begin
        owner_wr_ptr_r[s2_client_r] <= owner_wr_ptr_r[s2_client_r] + 1'b1;
      end
      if (i_done) begin
        owner_rd_ptr_r[i_done_client] <= owner_rd_ptr_r[i_done_client] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ax_free && s2_go && s2_ok) begin
      owner_fifo_r[s2_client_r][owner_wr_ptr_r[s2_client_r]] <= s2_req_r.owner;
    end
  end

  assign o_done_owner = owner_fifo_r[i_done_client][owner_rd_ptr_r[i_done_client]];

`ifndef SYNTHESIS
  // Address channel handshake
  a_ax_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && o_ax_valid && !i_ax_ready |=> o_ax_valid);
  a_ax_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && o_ax_valid && !i_ax_ready |=> $stable(
      o_ax_id
  ) && $stable(
      o_ax_addr
  ) && $stable(
      o_ax_len
  ));

  // Issued bursts stay inside one 4 KB page
  a_no_page_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_ax_valid |-> ({1'b0, o_ax_addr[PAGE_LOG2-1:0]} +
          ((PAGE_LOG2 + 1)'(o_ax_len) + 1'b1) * (PAGE_LOG2 + 1)'(BEAT_BYTES)) <= (PAGE_LOG2 + 1)'(PAGE_BYTES));

  // Issued bursts lie inside the owner's window as it stands at the issue
  a_issue_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_go && s2_ok |-> (int'(s2_req_r.owner) < NUM_OWNERS) && window_en_pad[s2_req_r.owner] &&
      (s2_req_r.addr >= window_pad[s2_req_r.owner].base) &&
      (SPAN_W'(s2_req_r.addr) + (SPAN_W'(s2_req_r.len) + SPAN_W'(1)) * SPAN_W'(BEAT_BYTES) <=
       SPAN_W'(window_pad[s2_req_r.owner].base) + SPAN_W'(window_pad[s2_req_r.owner].size)));

  // Outstanding limits
  a_total_bound :
  assert property (@(posedge clk) disable iff (!rst_n) out_total_r <= OUT_W'(MAX_OUT));
  a_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) i_done |-> out_client_r[i_done_client] != '0);
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_cap
    a_client_bound :
    assert property (@(posedge clk) disable iff (!rst_n) out_client_r[c] <= OUT_W'(CAPS[c]));
  end
  a_high_bound :
  assert property (@(posedge clk) disable iff (!rst_n) out_high_r <= out_total_r);

  // A low client goes behind the others, or when it is due
  a_low_behind :
  assert property (@(posedge clk) disable iff (!rst_n)
      low_taken && !low_due_r |-> !high_waiting && (out_high_r < OUT_W'(LOW_GATE)));
  a_low_first_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && !low_taken |-> !(low_due_r && low_waiting));

  // A due low client is granted at the first free place
  a_low_due_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      low_due_r && low_waiting && alive_r && s1_ready && (out_total_r < OUT_W'(MAX_OUT)) |-> low_taken);
  a_low_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(low_wait_r) <= LOW_WAIT);
  a_low_due_wait :
  assert property (@(posedge clk) disable iff (!rst_n) low_due_r |-> 32'(low_wait_r) == LOW_WAIT);
`endif

endmodule
