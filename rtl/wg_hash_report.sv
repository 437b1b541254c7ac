// Uncorrectable-word reports of a hashed table's maintenance reads, one a cycle.
module wg_hash_report #(
    parameter  int unsigned Buckets       = 128,
    parameter  int unsigned NumWays       = 2,
    parameter  int unsigned BucketEntries = 4,
    parameter  int unsigned StashEntries  = 4,
    localparam int unsigned IndexW        = $clog2(Buckets),
    localparam int unsigned NumCand       = NumWays * BucketEntries + StashEntries
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                           load_i,        // the read's decision
    input logic                           stash_turn_i,  // the read reports the stash too
    input logic [NumCand-1:0]             double_i,
    input logic [NumWays-1:0][IndexW-1:0] addr_i,        // buckets of the read

    output logic            busy_o,
    output logic            ue_evt_valid_o,
    output wg_pkg::ue_loc_t ue_evt_o
);

  import wg_pkg::*;
  `include "wg_assert.svh"

  localparam int unsigned RamEntries = NumWays * BucketEntries;
  localparam int unsigned RamSlots = RamEntries * Buckets;
  localparam int unsigned WaySlots = BucketEntries * Buckets;
  localparam int unsigned CandW = $clog2(NumCand);
  localparam int unsigned EntrySelW = $clog2(BucketEntries);

  logic [NumCand-1:0] pend_q;
  logic [NumWays-1:0][IndexW-1:0] addr_q;
  logic [NumCand-1:0] found;
  logic [CandW-1:0] pick;
  logic [CmdIndexW-1:0] index;

  always_comb begin
    found = double_i;
    if (!stash_turn_i) begin
      found[NumCand-1:RamEntries] = '0;
    end
  end

  always_comb begin
    pick = '0;
    for (int unsigned cand = NumCand; cand > 0; cand--) begin
      if (pend_q[cand-1]) begin
        pick = CandW'(cand - 1);
      end
    end
  end

  // Slot index as TBL_READ numbers it
  always_comb begin
    if (pick >= CandW'(RamEntries)) begin
      index = CmdIndexW'(RamSlots) + CmdIndexW'(pick - CandW'(RamEntries));
    end else begin
      index = CmdIndexW'(pick[EntrySelW]) * CmdIndexW'(WaySlots) +
          CmdIndexW'(addr_q[pick[EntrySelW]]) * CmdIndexW'(BucketEntries) +
          CmdIndexW'(pick[EntrySelW-1:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
      addr_q <= '0;
    end else if (load_i) begin
      pend_q <= found;
      addr_q <= addr_i;
    end else if (busy_o) begin
      pend_q[pick] <= 1'b0;
    end
  end

  assign busy_o = |pend_q;
  assign ue_evt_valid_o = busy_o;
  assign ue_evt_o.target = '0;
  assign ue_evt_o.index = index;

  // ASSERTIONS

  `WG_ASSERT(LoadWhenDrained_A, load_i |-> !busy_o)

endmodule
