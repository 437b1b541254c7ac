// Holds the end verdicts of one Ethernet port until their frame end plus the fixed delay.
module wg_end_verdict
  import wg_pkg::*;
#(
    parameter  int unsigned Delay  = 320,
    localparam int unsigned Depth  = ReleaseDepth + 1,
    localparam int unsigned IndexW = $clog2(Depth)
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Frame end that pairs with a header
    input logic push_i,
    input logic push_record_i,  // its header holds a release entry
    input logic push_discard_i,
    input logic push_block_i,  // block_oversize of the decision
    input logic [FilterW-1:0] push_filter_i,
    output logic [IndexW-1:0] push_index_o,

    // Decision of a frame whose end came first
    input logic set_i,
    input logic [IndexW-1:0] set_index_i,
    input logic set_discard_i,
    input logic set_block_i,
    input logic [FilterW-1:0] set_filter_i,

    output logic end_valid_o,
    output logic end_discard_o,
    output logic blk_set_valid_o,
    output logic [FilterW-1:0] blk_set_filter_o
);

  `include "wg_assert.svh"

  localparam int unsigned TimerW = $clog2(Delay);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned LineW = Delay - 1;
  localparam int unsigned Slots = 2 ** IndexW;  // entries past Depth are never written
  localparam logic [TimerW-1:0] DueOffset = TimerW'(Delay - 1);

  if (Delay < 3) begin : gen_check
    $error("wg_end_verdict: the delay line needs a delay of three cycles or more");
  end

  typedef struct packed {
    logic discard;
    logic block;
    logic [FilterW-1:0] filter;
  } verdict_t;

  function automatic logic [IndexW-1:0] next_index(logic [IndexW-1:0] index);
    return (index == IndexW'(Depth - 1)) ? '0 : index + 1'b1;
  endfunction

  // QUEUE OF VERDICTS WITH A RECORD

  verdict_t [Slots-1:0] queue_q;
  verdict_t [Slots-1:0] queue_d;
  logic [Slots-1:0][TimerW-1:0] due_q;  // the output register loads in this cycle
  logic [IndexW-1:0] head_q;
  logic [IndexW-1:0] tail_q;
  logic [CountW-1:0] count_q;
  logic [TimerW-1:0] now_q;
  logic push;
  logic pop;
  verdict_t head;

  assign push = push_i && push_record_i;
  assign pop = (count_q != '0) && (due_q[head_q] == now_q);
  assign push_index_o = tail_q;

  // A decision in the cycle before the verdict still reaches it
  always_comb begin
    head = queue_q[head_q];
    if (set_i && set_index_i == head_q) begin
      head.discard = set_discard_i;
      head.block   = set_block_i;
      head.filter  = set_filter_i;
    end
  end

  always_comb begin
    queue_d = queue_q;
    if (set_i) begin
      queue_d[set_index_i].discard = set_discard_i;
      queue_d[set_index_i].block   = set_block_i;
      queue_d[set_index_i].filter  = set_filter_i;
    end
    if (push) begin
      queue_d[tail_q].discard = push_discard_i;
      queue_d[tail_q].block   = push_block_i;
      queue_d[tail_q].filter  = push_filter_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q <= '0;
      due_q   <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      now_q   <= '0;
    end else begin
      queue_q <= queue_d;
      now_q   <= now_q + 1'b1;
      count_q <= count_q + CountW'(push) - CountW'(pop);
      if (push) begin
        due_q[tail_q] <= now_q + DueOffset;
        tail_q <= next_index(tail_q);
      end
      if (pop) begin
        head_q <= next_index(head_q);
      end
    end
  end

  // DELAY LINE OF VERDICTS WITHOUT A RECORD
  // A lost header keeps its frame, so only the pulse is delayed. Headers above the rated
  // rate can lose one header a cycle, so a queue would need Delay entries here.

  logic [LineW-1:0] line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
    end else begin
      line_q <= {line_q[LineW-2:0], push_i && !push_record_i};
    end
  end

  // OUTPUTS

  logic end_valid_q;
  logic end_discard_q;
  logic blk_valid_q;
  logic [FilterW-1:0] blk_filter_q;
  logic blocks;

  assign blocks = pop && head.discard && head.block;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid_q   <= 1'b0;
      end_discard_q <= 1'b0;
      blk_valid_q   <= 1'b0;
      blk_filter_q  <= '0;
    end else begin
      end_valid_q   <= pop || line_q[LineW-1];
      end_discard_q <= pop && head.discard;
      blk_valid_q   <= blocks;
      blk_filter_q  <= blocks ? head.filter : '0;
    end
  end

  assign end_valid_o = end_valid_q;
  assign end_discard_o = end_discard_q;
  assign blk_set_valid_o = blk_valid_q;
  assign blk_set_filter_o = blk_filter_q;

  // ASSERTIONS

  `WG_ASSERT(VerdictQueueFree_A, push |-> count_q < CountW'(Depth) || pop)
  `WG_ASSERT(VerdictAlone_A, !(pop && line_q[LineW-1]))

`ifndef SYNTHESIS
  int unsigned set_age;  // queue position of the entry a decision resolves

  assign set_age = 32'(set_index_i) + ((set_index_i < head_q) ? Depth : 0) - 32'(head_q);

  `WG_ASSERT(VerdictSetLive_A, set_i |-> set_age < 32'(count_q))
`endif

endmodule
