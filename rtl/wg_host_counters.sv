// Saturating event counters per port, per table and per block, cleared by any write.
module wg_host_counters
  import wg_pkg::*;
  import wg_host_pkg::AddrFeFcs;
#(
    parameter int unsigned NumPorts  = 26,
    parameter int unsigned NumEth    = 10,
    parameter int unsigned NumTables = NumTableIds
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Register access
    input  logic        wr_valid_i,
    input  logic [15:0] wr_addr_i,
    input  logic [15:0] rd_addr_i,
    output logic [31:0] rd_data_o,

    // Events
    input logic [ NumPorts-1:0] keyq_ovf_i,
    input logic [ NumPorts-1:0] overrun_i,
    input logic [ NumPorts-1:0] lost_i,
    input logic [   NumEth-1:0] fe_orphan_i,
    input logic [   NumEth-1:0] fe_missing_i,
    input logic [   NumEth-1:0] fe_fcs_i,
    input logic [NumTables-1:0] ecc_corr_i,
    input logic [NumTables-1:0] ecc_uncorr_i
);

  `include "wg_assert.svh"

  localparam int unsigned NumGroups = 7;
  localparam int unsigned NumCounters = 3 * NumPorts + 2 * NumEth + 2 * NumTables;
  localparam int unsigned CountW = 32;

  // Group bases and sizes: key queue, overrun, lost, orphan and missing frame ends, ECC corrected,
  // ECC uncorrectable
  localparam logic [NumGroups-1:0][15:0] GroupBase = {
    16'h12C0, 16'h1280, 16'h1200, 16'h1180, 16'h1100, 16'h1080, 16'h1000
  };
  localparam int unsigned GroupSize[NumGroups] = '{
      NumPorts,
      NumPorts,
      NumPorts,
      NumEth,
      NumEth,
      NumTables,
      NumTables
  };
  localparam int unsigned GroupFirst[NumGroups] = '{
      0,
      NumPorts,
      2 * NumPorts,
      3 * NumPorts,
      3 * NumPorts + NumEth,
      3 * NumPorts + 2 * NumEth,
      3 * NumPorts + 2 * NumEth + NumTables
  };

  logic [NumCounters-1:0][CountW-1:0] count_q;
  logic [NumCounters-1:0] event_in;
  logic [NumCounters-1:0] clear;

  assign event_in = {
    ecc_uncorr_i, ecc_corr_i, fe_missing_i, fe_orphan_i, lost_i, overrun_i, keyq_ovf_i
  };

  // Address of a counter
  function automatic logic [15:0] counter_addr(int unsigned k);
    logic [15:0] addr;
    addr = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (k >= GroupFirst[g] && k < GroupFirst[g] + GroupSize[g]) begin
        addr = GroupBase[g] + 16'(4 * (k - GroupFirst[g]));
      end
    end
    return addr;
  endfunction

  // Each counter compares the address with its own, so no index is computed on the way
  logic [NumCounters-1:0] rd_hit;

  for (genvar k = 0; k < NumCounters; k++) begin : gen_counter
    localparam logic [15:0] Addr = counter_addr(k);

    assign clear[k]  = wr_valid_i && wr_addr_i == Addr;
    assign rd_hit[k] = rd_addr_i == Addr;

    // An event in the cycle of a clear leaves the count at one
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[k] <= '0;
      end else if (clear[k]) begin
        count_q[k] <= CountW'(event_in[k]);
      end else if (event_in[k] && count_q[k] != '1) begin
        count_q[k] <= count_q[k] + 1'b1;
      end
    end

    `WG_ASSERT(Saturates_A, count_q[k] == '1 && !clear[k] |=> count_q[k] == '1)
  end

  // FAILED FCS OF ALL PORTS
  // Several ports can end a frame in one cycle, so the counter adds them all, and a clear in
  // that cycle leaves their number.

  localparam int unsigned FcsW = $clog2(NumEth + 1);

  logic [FcsW-1:0] fcs_events;
  logic [CountW:0] fcs_sum;
  logic [CountW-1:0] fcs_count_q;
  logic fcs_clear;
  logic fcs_hit;

  assign fcs_events = FcsW'($countones(fe_fcs_i));
  assign fcs_sum = {1'b0, fcs_count_q} + {{(CountW + 1 - FcsW) {1'b0}}, fcs_events};
  assign fcs_clear = wr_valid_i && wr_addr_i == AddrFeFcs;
  assign fcs_hit = rd_addr_i == AddrFeFcs;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fcs_count_q <= '0;
    end else if (fcs_clear) begin
      fcs_count_q <= CountW'(fcs_events);
    end else if (fcs_sum[CountW]) begin
      fcs_count_q <= '1;
    end else begin
      fcs_count_q <= fcs_sum[CountW-1:0];
    end
  end

  // READ

  always_comb begin
    rd_data_o = '0;
    for (int unsigned k = 0; k < NumCounters; k++) begin
      if (rd_hit[k]) begin
        rd_data_o = count_q[k];
      end
    end
    if (fcs_hit) begin
      rd_data_o = fcs_count_q;
    end
  end

  `WG_ASSERT(OneCounterRead_A, $onehot0({fcs_hit, rd_hit}))
  `WG_ASSERT(OneCounterCleared_A, $onehot0({fcs_clear, clear}))
  `WG_ASSERT(FcsSaturates_A, fcs_count_q == '1 && !fcs_clear |=> fcs_count_q == '1)

endmodule
