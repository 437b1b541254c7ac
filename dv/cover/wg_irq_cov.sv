// Cover points of every interrupt cause: raised on its line, masked and cleared.
module wg_irq_cov
  import wg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NumIrq-1:0] set_i,
    input logic [NumIrq-1:0] clear_i,
    input logic [NumIrq-1:0] enable_i,
    input logic [NumIrq-1:0] status_o,
    input logic [NumIrq-1:0] irq_o
);

  `include "wg_assert.svh"

  logic [NumIrq-1:0] irq_q;
  logic [NumIrq-1:0] raised;
  logic [NumIrq-1:0] masked;
  logic [NumIrq-1:0] cleared;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= '0;
    end else begin
      irq_q <= irq_o;
    end
  end

  assign raised  = irq_o & ~irq_q;
  assign masked  = status_o & ~enable_i;
  assign cleared = clear_i & status_o;

  `define WG_IRQ_COVER(cause, name) \
    `WG_COVER(name``Raised_C, raised[cause]) \
    `WG_COVER(name``Masked_C, masked[cause]) \
    `WG_COVER(name``Cleared_C, cleared[cause])

  `WG_IRQ_COVER(IRQ_ACTIVATED, Activated)
  `WG_IRQ_COVER(IRQ_ARM_REJECT, ArmReject)
  `WG_IRQ_COVER(IRQ_ECC_CORR, EccCorr)
  `WG_IRQ_COVER(IRQ_ECC_UNCORR, EccUncorr)
  `WG_IRQ_COVER(IRQ_LOG_PEND, LogPend)
  `WG_IRQ_COVER(IRQ_LOG_OVF, LogOvf)
  `WG_IRQ_COVER(IRQ_LOG_BUSERR, LogBuserr)
  `WG_IRQ_COVER(IRQ_DEC_FAULT, DecFault)
  `WG_IRQ_COVER(IRQ_CMD_DONE, CmdDone)
  `WG_IRQ_COVER(IRQ_TIMER, Timer)
  `WG_IRQ_COVER(IRQ_STREAM, Stream)

  `undef WG_IRQ_COVER

  `WG_COVER(ClearMeetsSet_C, |(clear_i & set_i))

endmodule

bind wg_irq wg_irq_cov u_cov (.*);
