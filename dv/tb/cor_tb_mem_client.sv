// Memory client model

module cor_tb_mem_client
  import cor_pkg::*;
  import cor_tb_pkg::*;
  import cor_tb_mem_pkg::*;
#(
    parameter int DATA_W = AXI_DATA_W,
    parameter int DECIDE_MIN = 1,
    parameter int DECIDE_MAX = 3,
    parameter int MAX_READS = 1024,
    parameter int MAX_WRITES = 1024,
    parameter int unsigned SEED_SALT = 32'h3E30
) (
    input logic clk,
    input logic rst_n,
    input int i_latency_min,
    input int i_latency_max,

    // Read client
    input logic i_rd_req_valid,
    input logic i_rd_req_ready,
    input cor_mem_req_t i_rd_req,
    output logic o_rd_req_pass,
    output logic o_rd_req_fault,
    output cor_mem_req_t o_rd_decision_req,
    output logic o_rd_data_valid,
    output logic [DATA_W-1:0] o_rd_data,
    output logic o_rd_last,
    output logic o_rd_err,
    output cor_mem_req_t o_rd_data_req,

    // Write client
    input logic i_wr_req_valid,
    input logic i_wr_req_ready,
    input cor_mem_req_t i_wr_req,
    output logic o_wr_req_pass,
    output logic o_wr_req_fault,
    input logic i_wr_data_valid,
    output logic o_wr_data_ready,
    input logic [DATA_W-1:0] i_wr_data,
    output logic o_wr_resp_valid,
    output logic o_wr_resp_err,

    output int o_errors
);

  typedef struct {
    longint due;
    cor_mem_req_t req;
    int tag;
    bit refuse;
  } burst_t;

  cor_tb_mem_hooks #(DATA_W) hooks;
  cor_tb_rng rng;
  longint cycle = 0;
  int rd_errors = 0;
  int wr_errors = 0;

  burst_t rd_decide_q[$];
  burst_t rd_data_q[$];
  longint rd_decide_last;
  int rd_beat;

  burst_t wr_decide_q[$];
  burst_t wr_data_q[$];
  burst_t wr_resp_q[$];
  longint wr_decide_last;
  int wr_beat;
  int wr_data_count;

  initial rng = new(plusarg_seed(SEED_SALT));

  always_ff @(posedge clk) cycle <= cycle + 1;

  assign o_errors = rd_errors + wr_errors;

  // Decision clock after a burst is taken, in the order of the bursts
  function automatic longint decide_at(longint last);
    longint due;
    due = cycle + longint'(rng.range(DECIDE_MIN, DECIDE_MAX));
    return (due <= last) ? last + 1 : due;
  endfunction

  function automatic longint answer_at();
    return cycle + longint'(rng.range(i_latency_min, i_latency_max));
  endfunction

  // Read client: decisions in order, then the beats after the latency
  always_ff @(posedge clk) begin
    o_rd_req_pass   <= 1'b0;
    o_rd_req_fault  <= 1'b0;
    o_rd_data_valid <= 1'b0;
    o_rd_last       <= 1'b0;
    o_rd_err        <= 1'b0;
    if (!rst_n) begin
      rd_decide_q.delete();
      rd_data_q.delete();
      rd_decide_last = 0;
      rd_beat = 0;
    end else begin
      if (hooks == null) $fatal(1, "memory client without hooks");

      // Take a burst and choose its decision
      if (i_rd_req_valid && i_rd_req_ready) begin
        burst_t burst;
        burst.req = i_rd_req;
        burst.tag = hooks.tag(i_rd_req, 1'b0);
        burst.refuse = hooks.refuse(i_rd_req, burst.tag, 1'b0);
        burst.due = decide_at(rd_decide_last);
        rd_decide_last = burst.due;
        rd_decide_q.push_back(burst);
        if (!burst.refuse) begin
          if (rd_data_q.size() >= MAX_READS) begin
            $error("more than %0d reads in flight", MAX_READS);
            rd_errors++;
          end
          burst.due = answer_at();
          rd_data_q.push_back(burst);
        end
      end

      // Decide the oldest burst; a refused one gets no data
      if (rd_decide_q.size() != 0 && rd_decide_q[0].due <= cycle) begin
        o_rd_req_pass <= !rd_decide_q[0].refuse;
        o_rd_req_fault <= rd_decide_q[0].refuse;
        o_rd_decision_req <= rd_decide_q[0].req;
        void'(rd_decide_q.pop_front());
      end

      // Return one beat a clock of the oldest burst that is due
      if (rd_data_q.size() != 0 && rd_data_q[0].due <= cycle) begin
        o_rd_data_valid <= 1'b1;
        o_rd_data <= hooks.read_beat((longint'(rd_data_q[0].req.addr) >> 6) + longint'(rd_beat));
        o_rd_err <= hooks.read_error(rd_data_q[0].req, rd_data_q[0].tag);
        o_rd_data_req <= rd_data_q[0].req;
        if (rd_beat == int'(rd_data_q[0].req.len)) begin
          o_rd_last <= 1'b1;
          rd_beat = 0;
          void'(rd_data_q.pop_front());
        end else begin
          rd_beat++;
        end
      end
    end
  end

  // Write client: decisions in order, data pulled after the decision,
  // responses after the latency
  assign o_wr_data_ready = rst_n && wr_data_count != 0 && i_wr_data_valid;

  always_ff @(posedge clk) begin
    o_wr_req_pass   <= 1'b0;
    o_wr_req_fault  <= 1'b0;
    o_wr_resp_valid <= 1'b0;
    o_wr_resp_err   <= 1'b0;
    if (!rst_n) begin
      wr_decide_q.delete();
      wr_data_q.delete();
      wr_resp_q.delete();
      wr_decide_last = 0;
      wr_beat = 0;
      wr_data_count <= 0;
    end else begin
      if (hooks == null) $fatal(1, "memory client without hooks");

      // Take a burst and choose its decision
      if (i_wr_req_valid && i_wr_req_ready) begin
        burst_t burst;
        if (wr_decide_q.size() + wr_data_q.size() + wr_resp_q.size() >= MAX_WRITES) begin
          $error("more than %0d writes in flight", MAX_WRITES);
          wr_errors++;
        end
        burst.req = i_wr_req;
        burst.tag = hooks.tag(i_wr_req, 1'b1);
        burst.refuse = hooks.refuse(i_wr_req, burst.tag, 1'b1);
        burst.due = decide_at(wr_decide_last);
        wr_decide_last = burst.due;
        wr_decide_q.push_back(burst);
      end

      // Decide the oldest burst. A refused burst's data is still drained, so
      // it stays in the data order.
      if (wr_decide_q.size() != 0 && wr_decide_q[0].due <= cycle) begin
        o_wr_req_pass  <= !wr_decide_q[0].refuse;
        o_wr_req_fault <= wr_decide_q[0].refuse;
        wr_data_q.push_back(wr_decide_q.pop_front());
      end

      // Pull data for the oldest decided burst
      if (o_wr_data_ready) begin
        if (!wr_data_q[0].refuse) begin
          hooks.write_beat((longint'(wr_data_q[0].req.addr) >> 6) + longint'(wr_beat), i_wr_data);
        end
        if (wr_beat == int'(wr_data_q[0].req.len)) begin
          burst_t burst;
          burst = wr_data_q.pop_front();
          burst.due = answer_at();
          if (!burst.refuse) wr_resp_q.push_back(burst);
          wr_beat = 0;
        end else begin
          wr_beat++;
        end
      end
      wr_data_count <= wr_data_q.size();

      // Answer the oldest burst that is due
      if (wr_resp_q.size() != 0 && wr_resp_q[0].due <= cycle) begin
        o_wr_resp_valid <= 1'b1;
        o_wr_resp_err <= hooks.write_error(wr_resp_q[0].req, wr_resp_q[0].tag);
        void'(wr_resp_q.pop_front());
      end
    end
  end

endmodule
