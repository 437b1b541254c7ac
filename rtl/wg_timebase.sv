// Nanosecond timebase with a 32.32 increment, adjust, step and timer compare.
module wg_timebase
  import wg_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [   TimeW-1:0] incr_i,
    input  logic                adjust_valid_i,
    input  logic [        31:0] adjust_i,
    input  logic                step_valid_i,
    input  logic [   TimeW-1:0] step_i,
    output logic [   TimeW-1:0] time_o,
    output logic [   TimeW-1:0] time_next_o,
    output logic                jump_o,          // first cycle of a stepped or adjusted time
    output logic [JumpGenW-1:0] jump_gen_o,
    input  logic [   TimeW-1:0] timer_cmp_i,
    output logic                timer_irq_o
);

  `include "wg_assert.svh"

  // The 96-bit time is kept as three 32-bit slices: fraction, low and high
  // nanoseconds. Each slice adds in its own cycle and passes a registered
  // carry up, so the fraction register runs three cycles ahead of time_o,
  // the low word two and the high word one. Inputs are registered first. An
  // adjust or step requested in cycle c walks up the slices with its step,
  // so time_next_o first shows it in c+4 and time_o in c+5, and a step in
  // the same cycle as an adjust wins. Likewise incr_i of cycle c is the
  // increment from time_o of c+4 to time_o of c+5.

  localparam int unsigned SliceW = 32;
  localparam int unsigned CarryW = 2;  // low word adds three terms

  // REQUEST PIPELINE

  typedef struct packed {
    logic step;
    logic adjust;
    logic [SliceW-1:0] adjust_ns;
    logic [TimeW-1:0] step_ns;
  } request_t;

  request_t request_frac_q;
  request_t request_low_q;
  request_t request_high_q;
  logic [SliceW-1:0] incr_frac_q;
  logic [SliceW-1:0] incr_ns_q;
  logic [SliceW-1:0] incr_ns_low_q;
  logic [SliceW-1:0] adjust_low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_frac_q <= '0;
      request_low_q  <= '0;
      request_high_q <= '0;
      incr_frac_q    <= '0;
      incr_ns_q      <= '0;
      incr_ns_low_q  <= '0;
      adjust_low_q   <= '0;
    end else begin
      request_frac_q.step <= step_valid_i;
      request_frac_q.adjust <= adjust_valid_i && !step_valid_i;
      request_frac_q.adjust_ns <= adjust_i;
      request_frac_q.step_ns <= step_i;
      request_low_q <= request_frac_q;
      request_high_q <= request_low_q;
      incr_frac_q <= incr_i[SliceW-1:0];
      incr_ns_q <= incr_i[TimeW-1:SliceW];
      incr_ns_low_q <= incr_ns_q;
      adjust_low_q <= request_frac_q.adjust ? request_frac_q.adjust_ns : '0;
    end
  end

  // SLICE ADDS

  logic [SliceW-1:0] frac_q;
  logic [SliceW-1:0] low_q;
  logic [SliceW-1:0] high_q;
  logic frac_carry_q;
  logic [CarryW-1:0] low_carry_q;
  logic [SliceW:0] frac_sum;
  logic [SliceW+CarryW-1:0] low_sum;
  logic [SliceW-1:0] high_sum;
  logic [SliceW-1:0] adjust_high;

  assign adjust_high = (request_high_q.adjust && request_high_q.adjust_ns[SliceW-1]) ? '1 : '0;

  assign frac_sum = {1'b0, frac_q} + {1'b0, incr_frac_q};
  assign low_sum = (SliceW + CarryW)'(low_q) + (SliceW + CarryW)'(incr_ns_low_q) +
      (SliceW + CarryW)'(adjust_low_q) + (SliceW + CarryW)'(frac_carry_q);
  assign high_sum = high_q + adjust_high + SliceW'(low_carry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frac_q       <= '0;
      frac_carry_q <= 1'b0;
      low_q        <= '0;
      low_carry_q  <= '0;
      high_q       <= '0;
    end else begin
      if (request_frac_q.step) begin
        frac_q       <= '0;
        frac_carry_q <= 1'b0;
      end else begin
        frac_q       <= frac_sum[SliceW-1:0];
        frac_carry_q <= frac_sum[SliceW];
      end

      if (request_low_q.step) begin
        low_q       <= request_low_q.step_ns[SliceW-1:0];
        low_carry_q <= '0;
      end else begin
        low_q       <= low_sum[SliceW-1:0];
        low_carry_q <= low_sum[SliceW+:CarryW];
      end

      if (request_high_q.step) begin
        high_q <= request_high_q.step_ns[TimeW-1:SliceW];
      end else begin
        high_q <= high_sum;
      end
    end
  end

  // OUTPUT ALIGNMENT

  logic [SliceW-1:0] low_next_q;
  logic [TimeW-1:0] time_q;
  logic timer_irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_next_q  <= '0;
      time_q      <= '0;
      timer_irq_q <= 1'b0;
    end else begin
      low_next_q  <= low_q;
      time_q      <= time_next_o;
      timer_irq_q <= (time_next_o >= timer_cmp_i);
    end
  end

  assign time_next_o = {high_q, low_next_q};
  assign time_o = time_q;
  assign timer_irq_o = timer_irq_q;

  // JUMP GENERATION
  // The high slice takes a step or adjust in the cycle before time_next_o shows it, so two more
  // stages put the pulse and the new generation beside the first time_o of the jump.

  logic jump_next_q;
  logic jump_q;
  logic [JumpGenW-1:0] jump_gen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jump_next_q <= 1'b0;
      jump_q      <= 1'b0;
      jump_gen_q  <= '0;
    end else begin
      jump_next_q <= request_high_q.step || request_high_q.adjust;
      jump_q      <= jump_next_q;
      jump_gen_q  <= jump_gen_q + JumpGenW'(jump_next_q);
    end
  end

  assign jump_o = jump_q;
  assign jump_gen_o = jump_gen_q;

  // ASSERTIONS

  `WG_ASSERT(NextExact_A, 1'b1 |=> (time_o == $past(time_next_o)))
  `WG_ASSERT(RequestOneKind_A, !(request_frac_q.step && request_frac_q.adjust))
  `WG_ASSERT(JumpCounts_A, 1'b1 |=> jump_gen_o == $past(jump_gen_o) + JumpGenW'(jump_o))

endmodule
