// Memory window proof wrapper

module cor_formal_window
  import cor_pkg::*;
#(
    parameter bit WRITE_SIDE = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_WR_CLIENTS-1:0] i_req_valid,
    input cor_mem_req_t i_req[NUM_WR_CLIENTS],
    input cor_window_t i_window[NUM_OWNERS],
    input logic [NUM_OWNERS-1:0] i_window_en,
    input logic i_accept_room,
    input logic i_done,
    input logic [2:0] i_done_client,
    input logic i_ax_ready,
    input logic i_others_hold,
    input logic i_tag
);

  localparam int NUM_CLIENTS = WRITE_SIDE ? NUM_WR_CLIENTS : NUM_RD_CLIENTS;
  localparam int CLIENT_W = $clog2(NUM_CLIENTS);
  localparam int MAX_OUT = WRITE_SIDE ? MAX_WRITES : MAX_READS;
  localparam int ID_BASE = WRITE_SIDE ? 0 : 8;
  localparam int PORT_CLIENTS = 8;
  localparam int CAP_W = 8;
  localparam int SPAN_W = AXI_ADDR_W + 1;
  localparam int COUNT_W = 6;
  localparam int PAGE_LOG2 = $clog2(PAGE_BYTES);
  localparam int PAGE_END_W = PAGE_LOG2 + AXI_LEN_W;

  // Caps and priority as the memory manager sets them
  localparam logic [PORT_CLIENTS-1:0][CAP_W-1:0] WR_CAPS = {
    8'd0, 8'd6, 8'd3, 8'd4, 8'd4, 8'd4, 8'd4, 8'(MAX_WRITES)
  };
  localparam logic [PORT_CLIENTS-1:0][CAP_W-1:0] RD_CAPS = {
    8'd0, 8'd0, 8'd0, 8'd0, 8'd14, 8'd2, 8'd3, 8'(FETCH_MAX_READS)
  };
  localparam logic [PORT_CLIENTS-1:0][CAP_W-1:0] CAPS = WRITE_SIDE ? WR_CAPS : RD_CAPS;

  logic [NUM_CLIENTS-1:0] req_ready;
  logic [NUM_CLIENTS-1:0] req_fault;
  logic [NUM_CLIENTS-1:0] req_pass;
  logic [NUM_OWNERS-1:0] owner_fault;
  logic accept;
  logic accept_discard;
  logic [CLIENT_W-1:0] accept_client;
  logic [AXI_LEN_W-1:0] accept_len;
  cor_owner_e done_owner;
  logic ax_valid;
  logic [AXI_ID_W-1:0] ax_id;
  logic [AXI_ADDR_W-1:0] ax_addr;
  logic [AXI_LEN_W-1:0] ax_len;
  cor_mem_req_t port_req[NUM_CLIENTS];

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_req
    assign port_req[c] = i_req[c];
  end

  cor_mem_port #(
      .NUM_CLIENTS(NUM_CLIENTS),
      .MAX_OUT(MAX_OUT),
      .CAPS(CAPS),
      .PRIORITY_FIRST(WRITE_SIDE),
      .OTHERS_MAX(WRITE_SIDE ? MAX_WRITES - 2 : MAX_READS),
      .ID_BASE(ID_BASE),
      .LOW_CLIENTS(WRITE_SIDE ? PORT_CLIENTS'(0) : PORT_CLIENTS'(1) << RD_DUMP),
      .LOW_GATE(WRITE_SIDE ? MAX_OUT + 1 : 4),
      .LOW_WAIT(WRITE_SIDE ? 0 : 1024)
  ) u_port (
      .clk(clk),
      .rst_n(rst_n),
      .i_req_valid(i_req_valid[NUM_CLIENTS-1:0]),
      .o_req_ready(req_ready),
      .i_req(port_req),
      .o_req_fault(req_fault),
      .o_req_pass(req_pass),
      .i_others_hold(i_others_hold),
      .i_window(i_window),
      .i_window_en(i_window_en),
      .o_owner_fault(owner_fault),
      .i_accept_room(i_accept_room),
      .o_accept(accept),
      .o_accept_discard(accept_discard),
      .o_accept_client(accept_client),
      .o_accept_len(accept_len),
      .i_done(i_done),
      .i_done_client(CLIENT_W'(i_done_client)),
      .o_done_owner(done_owner),
      .o_ax_valid(ax_valid),
      .i_ax_ready(i_ax_ready),
      .o_ax_id(ax_id),
      .o_ax_addr(ax_addr),
      .o_ax_len(ax_len)
  );

  // Start in reset
  logic started_r;
  logic live_r;

  cor_formal_start u_start (
      .clk(clk),
      .rst_n(rst_n),
      .o_started(started_r),
      .o_live(live_r)
  );

  // Hold the windows still, since a window changes only with a restart of
  // its owner
  cor_window_t window_r[NUM_OWNERS];
  logic [NUM_OWNERS-1:0] window_en_r;

  always_ff @(posedge clk) begin
    window_r <= i_window;
    window_en_r <= i_window_en;
  end

  always_comb begin
    if (started_r) begin
      for (int o = 0; o < NUM_OWNERS; o++) begin
        assume (i_window[o] == window_r[o]);
      end
      assume (i_window_en == window_en_r);
    end
  end

  // Complete only issued bursts, in the client's own order
  logic [COUNT_W-1:0] issued_r[NUM_CLIENTS];
  logic ax_take;
  logic [CLIENT_W-1:0] ax_client;

  assign ax_take   = ax_valid && i_ax_ready;
  assign ax_client = CLIENT_W'(ax_id - AXI_ID_W'(ID_BASE));

  always_comb begin
    if (i_done) begin
      assume (int'(i_done_client) < NUM_CLIENTS);
      assume (issued_r[CLIENT_W'(i_done_client)] != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        issued_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        issued_r[c] <= issued_r[c] + COUNT_W'(ax_take && ax_client == CLIENT_W'(c)) -
            COUNT_W'(i_done && i_done_client == 3'(c));
      end
    end
  end

  // Follow one granted request, chosen by the solver, through the check
  // pipeline. Requests are decided in the order they are taken.
  logic take;
  logic [CLIENT_W-1:0] take_client;
  logic decide;
  logic [COUNT_W-1:0] undecided_r;
  logic tagged_r;
  logic [COUNT_W-1:0] ahead_r;
  cor_mem_req_t tag_req_r;
  logic [CLIENT_W-1:0] tag_client_r;

  always_comb begin
    take = 1'b0;
    take_client = '0;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      if (req_ready[c] && i_req_valid[c]) begin
        take = 1'b1;
        take_client = CLIENT_W'(c);
      end
    end
  end

  assign decide = (req_pass != '0) || (req_fault != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      undecided_r <= '0;
      tagged_r <= 1'b0;
      ahead_r <= '0;
    end else begin
      undecided_r <= undecided_r + COUNT_W'(take) - COUNT_W'(decide);
      if (tagged_r && decide) begin
        if (ahead_r == '0) begin
          tagged_r <= 1'b0;
        end else begin
          ahead_r <= ahead_r - 1'b1;
        end
      end
      if (!tagged_r && take && i_tag) begin
        tagged_r <= 1'b1;
        ahead_r <= undecided_r - COUNT_W'(decide);
        tag_req_r <= i_req[take_client];
        tag_client_r <= take_client;
      end
    end
  end

  // Expected decision of the tagged request
  logic tag_owner_known;
  logic [SPAN_W-1:0] tag_end;
  logic [SPAN_W-1:0] tag_win_end;
  logic tag_in_window;
  logic [PAGE_END_W-1:0] tag_page_end;
  logic tag_in_page;

  assign tag_owner_known = int'(tag_req_r.owner) < NUM_OWNERS;
  assign tag_end = SPAN_W'(tag_req_r.addr) + (SPAN_W'(tag_req_r.len) + 1'b1) * SPAN_W'(BEAT_BYTES);
  assign tag_win_end = SPAN_W'(window_r[tag_req_r.owner].base) + SPAN_W'(window_r[tag_req_r.owner].size);
  assign tag_in_window = tag_owner_known && window_en_r[tag_req_r.owner] &&
      (tag_req_r.addr >= window_r[tag_req_r.owner].base) && (tag_end <= tag_win_end);
  assign tag_page_end = PAGE_END_W'(tag_req_r.addr[PAGE_LOG2-1:0]) +
      (PAGE_END_W'(tag_req_r.len) + 1'b1) * PAGE_END_W'(BEAT_BYTES);
  assign tag_in_page = (tag_req_r.addr[$clog2(
      BEAT_BYTES
  )-1:0] == '0) && (tag_page_end <= PAGE_END_W'(PAGE_BYTES));

  // Follow the bursts that have passed but are not yet on the address channel
  logic ax_new;
  logic ax_held_r;

  assign ax_new = ax_valid && !ax_held_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ax_held_r <= 1'b0;
    end else begin
      ax_held_r <= ax_valid && !i_ax_ready;
    end
  end

  // Check the decision and the issued burst. The checks on the pipeline
  // stages place the tagged request in the stage its position implies, so
  // that induction closes.
  always_ff @(posedge clk) begin
    if (rst_n && live_r) begin
      c_decide_taken : assert (!decide || undecided_r != '0);
      c_undecided_staged :
      assert (undecided_r == COUNT_W'(u_port.s1_valid_r) + COUNT_W'(u_port.s2_valid_r) + COUNT_W'(decide));
      c_tag_staged : assert (!tagged_r || ahead_r < undecided_r);
      c_form_client : assert (!u_port.s1_valid_r || int'(u_port.s1_client_r) < NUM_CLIENTS);
      c_check_client : assert (!u_port.s2_valid_r || int'(u_port.s2_client_r) < NUM_CLIENTS);
      if (tagged_r && u_port.s2_valid_r && ahead_r == COUNT_W'(decide)) begin
        c_tag_in_check :
        assert (u_port.s2_req_r == tag_req_r && u_port.s2_client_r == tag_client_r &&
                                 u_port.s2_req_end_r == tag_end &&
                                 (u_port.s2_shape_ok_r && u_port.s2_req_r.addr >= u_port.s2_win_base_r &&
                                  u_port.s2_req_end_r <= u_port.s2_win_end_r) ==
                                 (tag_in_window && tag_in_page));
      end
      if (tagged_r && u_port.s1_valid_r &&
          ahead_r == COUNT_W'(decide) + COUNT_W'(u_port.s2_valid_r)) begin
        c_tag_in_form : assert (u_port.s1_req_r == tag_req_r && u_port.s1_client_r == tag_client_r);
      end
      c_one_decision : assert (((req_pass | req_fault) & ((req_pass | req_fault) - 1'b1)) == '0);
      c_new_burst_passed : assert (ax_new == (req_pass != '0));
      if (tagged_r && decide && ahead_r == '0) begin
        c_tag_client : assert ((req_pass | req_fault) == (NUM_CLIENTS'(1) << tag_client_r));
        c_tag_decision : assert ((req_pass != '0) == (tag_in_window && tag_in_page));
        if (req_pass != '0) begin
          c_tag_issued :
          assert (ax_new && ax_addr == tag_req_r.addr && ax_len == tag_req_r.len &&
                                 ax_id == AXI_ID_W'(ID_BASE + int'(tag_client_r)));
        end
        if (req_fault != '0) begin
          c_tag_owner_fault : assert (!tag_owner_known || owner_fault[tag_req_r.owner]);
        end
      end
    end
  end

  // Check each client's cap, counted from the grant to the completion or the
  // refusal. A granted burst is in the form stage, in the check stage, on
  // the address channel, or issued.
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_cap
    int granted_count;

    assign granted_count = int'(issued_r[c]) + int'(u_port.s1_valid_r && u_port.s1_client_r == CLIENT_W'(c)) +
        int'(u_port.s2_valid_r && u_port.s2_client_r == CLIENT_W'(c)) +
        int'(ax_valid && ax_client == CLIENT_W'(c));

    always_ff @(posedge clk) begin
      if (rst_n && live_r) begin
        c_granted_count : assert (int'(u_port.out_client_r[c]) == granted_count);
        c_client_cap : assert (granted_count <= int'(CAPS[c]));
      end
    end
  end

  // Cases the cover run must reach
  always_comb begin
    if (rst_n && live_r) begin
      v_tag_pass : cover (tagged_r && decide && ahead_r == '0 && req_pass != '0);
      v_tag_fault : cover (tagged_r && decide && ahead_r == '0 && req_fault != '0);
      v_tag_behind :
      cover (tagged_r && decide && ahead_r == '0 && req_pass != '0 && undecided_r == COUNT_W'(2));
    end
  end

  // The tree client's request passes and is refused, and the tree row write
  // reaches its own cap
  localparam int TREE_CLIENT = WRITE_SIDE ? WR_TREE : RD_TREE;

  always_comb begin
    if (rst_n && live_r) begin
      v_tree_pass : cover (tagged_r && decide && ahead_r == '0 && req_pass[TREE_CLIENT]);
      v_tree_fault : cover (tagged_r && decide && ahead_r == '0 && req_fault[TREE_CLIENT]);
    end
  end

  if (WRITE_SIDE) begin : g_tree_cap_cover
    always_comb begin
      if (rst_n && live_r) begin
        v_tree_cap :
        cover (int'(u_port.out_client_r[WR_TREE]) == int'(WR_CAPS[WR_TREE]) && i_req_valid[WR_TREE]);
      end
    end
  end

endmodule
