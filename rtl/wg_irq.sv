// Interrupt causes with sticky status, enables and one level line each.
module wg_irq
  import wg_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [NumIrq-1:0] set_i,
    input  logic [NumIrq-1:0] level_i,
    input  logic [NumIrq-1:0] clear_i,
    input  logic [NumIrq-1:0] enable_i,
    input  logic              block_rise_i = 1'b0,  // a filter's blocked flag was set
    input  logic              close_rise_i = 1'b0,  // a gate's closed flag was set
    output logic [NumIrq-1:0] status_o,
    output logic [NumIrq-1:0] irq_o
);

  `include "wg_assert.svh"

  logic [NumIrq-1:0] set;
  logic [NumIrq-1:0] sticky_d;
  logic [NumIrq-1:0] sticky_q;
  logic [NumIrq-1:0] level_q;
  logic [NumIrq-1:0] irq_q;

  // STATUS
  // A set in the same cycle as a clear wins. Level causes are not sticky.

  always_comb begin
    set = set_i;
    set[IRQ_STREAM] = set_i[IRQ_STREAM] || block_rise_i || close_rise_i;
  end

  assign sticky_d = (sticky_q & ~clear_i) | set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sticky_q <= '0;
      level_q  <= '0;
      irq_q    <= '0;
    end else begin
      sticky_q <= sticky_d;
      level_q  <= level_i;
      irq_q    <= (sticky_d | level_i) & enable_i;
    end
  end

  assign status_o = sticky_q | level_q;
  assign irq_o = irq_q;

  // ASSERTIONS

  `WG_ASSERT(IrqHasStatus_A, (irq_o & ~status_o) == '0)
  `WG_ASSERT(SetSticks_A, (set != '0) |=> ((status_o & $past(set)) == $past(set)))

endmodule
