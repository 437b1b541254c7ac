// Gate verdict of one lookup from its schedule record, registered three cycles after the read.
module wg_gate_lookup
  import wg_pkg::*;
  import wg_gate_pkg::*;
(
    input  logic                        clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic         [   TimeW-1:0] time_i,
    input  logic         [JumpGenW-1:0] jump_gen_i,
    // Read of t0 + OfsGateRead
    input  logic                        rd_valid_i,
    input  logic         [        31:0] rd_time_lo_i,
    input  logic         [JumpGenW-1:0] rd_gen_i,
    // Record and configuration bits of the read gate and view, the list position unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  gate_record_t                record_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [JumpGenW-1:0] record_gen_i,
    input  logic                        record_busy_i,
    input  logic                        restart_open_i,
    input  logic                        closed_on_invalid_i,
    // Verdict
    output gate_res_t                   rd_res_o,
    output logic                        rd_closed_on_invalid_o
);

  `include "wg_assert.svh"

  localparam int unsigned NumEdges = 4;  // prev_start, cur_start, next_start, stop

  // The completion time is T = now - back with back = now[31:0] - time_lo modulo 2^32. T is at
  // or after an edge e exactly when now - e does not borrow and is at least back, so the 64-bit
  // subtracts run in s1 beside each other and s2 only compares 32-bit words.

  // S0: RECORD AND LOOKBACK

  logic s1_valid_q;
  logic s1_stale_q;
  logic s1_restart_open_q;
  logic s1_closed_on_invalid_q;
  logic s1_endless_q;
  logic [TimeW-1:0] s1_now_q;
  logic [31:0] s1_back_q;
  logic [NumEdges-1:0][TimeW-1:0] s1_edge_q;
  gate_phase_t s1_prev_q;
  gate_phase_t s1_cur_q;
  gate_phase_t s1_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= rd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      s1_stale_q <= record_busy_i || record_gen_i != rd_gen_i || jump_gen_i != rd_gen_i;
      s1_restart_open_q <= restart_open_i;
      s1_closed_on_invalid_q <= closed_on_invalid_i;
      s1_endless_q <= record_i.endless;
      s1_now_q <= time_i;
      s1_back_q <= time_i[31:0] - rd_time_lo_i;
      s1_edge_q <= {record_i.stop, record_i.next_start, record_i.cur_start, record_i.prev_start};
      s1_prev_q <= record_i.prev;
      s1_cur_q <= record_i.cur;
      s1_next_q <= record_i.next;
    end
  end

  // S1: DISTANCE FROM EACH EDGE

  logic s2_valid_q;
  logic s2_stale_q;
  logic s2_restart_open_q;
  logic s2_closed_on_invalid_q;
  logic s2_endless_q;
  logic [31:0] s2_back_q;
  logic [NumEdges-1:0] s2_before_q;  // now is before the edge
  logic [NumEdges-1:0] s2_far_q;  // now is 2^32 ns or more after the edge
  logic [NumEdges-1:0][31:0] s2_since_q;  // now - edge, low word
  gate_phase_t s2_prev_q;
  gate_phase_t s2_cur_q;
  gate_phase_t s2_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  for (genvar e = 0; e < NumEdges; e++) begin : gen_edge
    logic [TimeW:0] since;

    assign since = {1'b0, s1_now_q} - {1'b0, s1_edge_q[e]};

    always_ff @(posedge clk_i) begin
      if (s1_valid_q) begin
        s2_before_q[e] <= since[TimeW];
        s2_far_q[e] <= since[TimeW-1:32] != '0;
        s2_since_q[e] <= since[31:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_stale_q <= s1_stale_q;
      s2_restart_open_q <= s1_restart_open_q;
      s2_closed_on_invalid_q <= s1_closed_on_invalid_q;
      s2_endless_q <= s1_endless_q;
      s2_back_q <= s1_back_q;
      s2_prev_q <= s1_prev_q;
      s2_cur_q <= s1_cur_q;
      s2_next_q <= s1_next_q;
    end
  end

  // S2: PICK THE INTERVAL

  logic [NumEdges-1:0] reached;  // T at or after the edge
  gate_res_t verdict;

  for (genvar e = 0; e < NumEdges; e++) begin : gen_reached
    assign reached[e] = !s2_before_q[e] && (s2_far_q[e] || s2_since_q[e] >= s2_back_q);
  end

  always_comb begin
    verdict = '{open: s2_restart_open_q, ipv_en: 1'b0, ipv: '0, schedule: 1'b0};
    if (!s2_stale_q) begin
      if (reached[2] && (s2_endless_q || !reached[3])) begin
        verdict = '{
            open: s2_next_q.open,
            ipv_en: s2_next_q.ipv_en,
            ipv: s2_next_q.ipv,
            schedule: 1'b1
        };
      end else if (reached[1] && !reached[2]) begin
        verdict = '{
            open: s2_cur_q.open,
            ipv_en: s2_cur_q.ipv_en,
            ipv: s2_cur_q.ipv,
            schedule: 1'b1
        };
      end else if (reached[0] && !reached[1]) begin
        verdict = '{
            open: s2_prev_q.open,
            ipv_en: s2_prev_q.ipv_en,
            ipv: s2_prev_q.ipv,
            schedule: 1'b1
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_res_o <= '0;
      rd_closed_on_invalid_o <= 1'b0;
    end else if (s2_valid_q) begin
      rd_res_o <= verdict;
      rd_closed_on_invalid_o <= s2_closed_on_invalid_q;
    end
  end

  // ASSERTIONS

  `WG_ASSERT(
      EdgesInOrder_A,
      s2_valid_q && !s2_stale_q && !s2_endless_q |-> (reached[3] -> reached[2]) && (reached[2] -> reached[1]) && (reached[1] -> reached[0]))
  `WG_ASSERT(RestartNoPriority_A, !rd_res_o.schedule |-> !rd_res_o.ipv_en)

endmodule
