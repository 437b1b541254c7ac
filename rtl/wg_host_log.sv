// Log ring registers, status and the saturating drop counter.
module wg_host_log
  import wg_pkg::*;
#(
    parameter int unsigned NumDrops = 64,
    localparam int unsigned RingIndexW = 16,
    localparam int unsigned RingSizeW = 17,
    localparam int unsigned OutW = 3,
    localparam int unsigned LevelW = 5
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Register access, writes already checked
    input  logic        wr_valid_i,
    input  logic [15:0] wr_addr_i,
    input  logic [31:0] wr_data_i,
    input  logic [15:0] rd_addr_i,
    output logic [31:0] rd_data_o,

    // Ring registers to the master
    output logic                  enable_o,
    output logic [     TimeW-1:0] base_o,
    output logic [ RingSizeW-1:0] size_o,
    output logic [RingIndexW-1:0] tail_o,
    output logic                  ring_clear_o,
    output logic                  run_o,

    // Master state
    input logic [RingIndexW-1:0] head_i,
    input logic [      OutW-1:0] outstanding_i,
    input logic [    LevelW-1:0] level_i,
    input logic                  buserr_i,
    input logic [  NumDrops-1:0] drop_i,

    // Interrupt causes
    output logic pend_o,
    output logic ovf_irq_o,
    output logic buserr_irq_o
);

  `include "wg_assert.svh"

  localparam logic [15:0] AddrLogBaseLow = 16'h0700;
  localparam logic [15:0] AddrLogBaseHigh = 16'h0704;
  localparam logic [15:0] AddrLogSize = 16'h0708;
  localparam logic [15:0] AddrLogHead = 16'h070C;
  localparam logic [15:0] AddrLogTail = 16'h0710;
  localparam logic [15:0] AddrLogCtrl = 16'h0714;
  localparam logic [15:0] AddrLogStatus = 16'h0718;
  localparam logic [15:0] AddrLogOvf = 16'h071C;
  localparam int unsigned BaseLsb = 5;
  localparam int unsigned CountW = 32;
  localparam int unsigned AddW = $clog2(NumDrops + 1);

  // RING REGISTERS
  // A bus error in the cycle of a LOG_CTRL write wins, so ENABLE ends cleared.

  logic [TimeW-1:0] base_q;
  logic [31:0] base_low_q;
  logic [RingSizeW-1:0] size_q;
  logic [RingIndexW-1:0] tail_q;
  logic enable_q;
  logic buserr_q;
  logic ctrl_write;

  assign ctrl_write = wr_valid_i && wr_addr_i == AddrLogCtrl;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      base_low_q <= '0;
      size_q <= '0;
      tail_q <= '0;
    end else if (wr_valid_i) begin
      unique case (wr_addr_i)
        AddrLogBaseLow: base_low_q <= {wr_data_i[31:BaseLsb], BaseLsb'(0)};
        AddrLogBaseHigh: base_q <= {wr_data_i, base_low_q};
        AddrLogSize: begin
          size_q <= wr_data_i[RingSizeW-1:0];
          tail_q <= '0;
        end
        AddrLogTail: tail_q <= wr_data_i[RingIndexW-1:0];
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      buserr_q <= 1'b0;
    end else if (buserr_i) begin
      enable_q <= 1'b0;
      buserr_q <= 1'b1;
    end else if (ctrl_write) begin
      enable_q <= wr_data_i[0];
      if (wr_data_i[0]) begin
        buserr_q <= 1'b0;
      end
    end
  end

  assign enable_o = enable_q;
  assign base_o = base_q;
  assign size_o = size_q;
  assign tail_o = tail_q;
  assign ring_clear_o = wr_valid_i && wr_addr_i == AddrLogSize;
  assign run_o = enable_q || outstanding_i != '0;

  // DROP COUNTER
  // The drops of one cycle are summed first, so the 32-bit add starts from a register. A clear
  // selects the new drops after the add, because the write decode arrives late from the bus.

  logic [AddW-1:0] drop_sum;
  logic [AddW-1:0] drop_sum_q;
  logic [CountW:0] ovf_sum;
  logic [CountW-1:0] ovf_q;
  logic ovf_clear;

  always_comb begin
    drop_sum = '0;
    for (int unsigned k = 0; k < NumDrops; k++) begin
      drop_sum += AddW'(drop_i[k]);
    end
  end

  assign ovf_clear = wr_valid_i && wr_addr_i == AddrLogOvf;
  assign ovf_sum   = {1'b0, ovf_q} + (CountW + 1)'(drop_sum_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_sum_q <= '0;
      ovf_q <= '0;
    end else begin
      drop_sum_q <= drop_sum;
      if (ovf_clear) begin
        ovf_q <= CountW'(drop_sum_q);
      end else begin
        ovf_q <= ovf_sum[CountW] ? '1 : ovf_sum[CountW-1:0];
      end
    end
  end

  assign pend_o = head_i != tail_q;
  assign ovf_irq_o = drop_sum_q != '0;
  assign buserr_irq_o = buserr_i;

  // READ DATA
  // Zero outside the log words, so the register file can merge it.

  always_comb begin
    rd_data_o = '0;
    unique case (rd_addr_i)
      AddrLogBaseLow: rd_data_o = base_q[31:0];
      AddrLogBaseHigh: rd_data_o = base_q[63:32];
      AddrLogSize: rd_data_o = 32'(size_q);
      AddrLogHead: rd_data_o = 32'(head_i);
      AddrLogTail: rd_data_o = 32'(tail_q);
      AddrLogCtrl: rd_data_o = 32'(enable_q);
      AddrLogStatus: rd_data_o = {19'd0, level_i, 4'(outstanding_i), 2'b00, buserr_q, run_o};
      AddrLogOvf: rd_data_o = ovf_q;
      default: ;
    endcase
  end

  // ASSERTIONS

  `WG_ASSERT(OvfSaturates_A, ovf_q == '1 && !ovf_clear |=> ovf_q == '1)
  `WG_ASSERT(ErrorStopsEngine_A, buserr_i |=> !enable_q && buserr_q)
  `WG_ASSERT(
      NoRingChangeWhileRun_A,
      wr_valid_i && wr_addr_i inside {AddrLogBaseLow, AddrLogBaseHigh, AddrLogSize} |-> !run_o)
  `WG_ASSERT(TailInRing_A, wr_valid_i && wr_addr_i == AddrLogTail |-> 32'(wr_data_i) < 32'(size_q))

endmodule
