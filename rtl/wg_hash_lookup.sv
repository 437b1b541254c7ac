// Fixed-latency lookup pipeline of a two-way hashed table with a stash.
module wg_hash_lookup #(
    parameter  int unsigned KeyW          = 32,
    parameter  int unsigned ResW          = wg_pkg::LabelW,
    parameter  int unsigned IndexW        = 7,
    parameter  int unsigned NumWays       = 2,
    parameter  int unsigned BucketEntries = 4,
    parameter  int unsigned StashEntries  = 4,
    localparam int unsigned EntryW        = KeyW + ResW + 4,
    localparam int unsigned StashCodeW    = wg_secded_pkg::secded_code_bits(EntryW)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic            lkp_valid_i,
    input logic [KeyW-1:0] lkp_key_i,
    input logic            lkp_epoch_i,

    input  logic [StashEntries-1:0][StashCodeW-1:0] stash_i,
    output logic                                    stash_single_o,
    output logic                                    stash_double_o,

    output logic                                              ram_req_o,
    output logic [NumWays-1:0][       IndexW-1:0]             ram_addr_o,
    input  logic [NumWays-1:0][BucketEntries-1:0]             ram_double_i,
    input  logic [NumWays-1:0][BucketEntries-1:0][EntryW-1:0] ram_rdata_i,

    output logic              res_valid_o,
    output wg_pkg::hash_res_t res_o
);

  import wg_pkg::*;
  `include "wg_assert.svh"

  typedef struct packed {
    logic [1:0] poison;  // read as uncorrectable by lookups of a marked view
    logic [1:0] view;
    logic [ResW-1:0] result;
    logic [KeyW-1:0] key;
  } entry_t;

  localparam int unsigned RamEntries = NumWays * BucketEntries;

  // STAGE 1: KEY

  logic valid1_q;
  logic [KeyW-1:0] key1_q;
  logic epoch1_q;

  // STAGE 2: RAM READ AND STASH

  logic valid2_q;
  logic [KeyW-1:0] key2_q;
  logic epoch2_q;
  logic [NumWays-1:0][IndexW-1:0] addr2_q;
  logic [NumWays-1:0][IndexW-1:0] addr1;

  // STAGE 3 AND 4: RAM LATENCY

  logic valid3_q;
  logic valid4_q;
  logic [KeyW-1:0] key3_q;
  logic [KeyW-1:0] key4_q;
  logic epoch3_q;
  logic epoch4_q;
  logic [StashEntries-1:0][StashCodeW-1:0] stash3_q;
  entry_t [StashEntries-1:0] stash3;
  entry_t [StashEntries-1:0] stash4_q;
  logic [StashEntries-1:0] stash_single3;
  logic [StashEntries-1:0] stash_double3;
  logic [StashEntries-1:0] stash_single4_q;
  logic [StashEntries-1:0] stash_double4_q;
  logic [StashEntries-1:0] stash_match4;
  logic stash_hit4;
  logic [ResW-1:0] stash_result4;

  // STAGE 5: RESULT

  logic res_valid_q;
  hash_res_t res_q;
  hash_res_t res_d;
  logic [RamEntries-1:0] ram_match4;
  logic [RamEntries-1:0] ram_poison4;
  logic [StashEntries-1:0] stash_poison4;
  logic [ResW-1:0] ram_result4;

  // VALID PIPELINE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
      valid3_q <= 1'b0;
      valid4_q <= 1'b0;
      res_valid_q <= 1'b0;
    end else begin
      valid1_q <= lkp_valid_i;
      valid2_q <= valid1_q;
      valid3_q <= valid2_q;
      valid4_q <= valid3_q;
      res_valid_q <= valid4_q;
    end
  end

  // HASH

  for (genvar way = 0; way < NumWays; way++) begin : gen_hash
    wg_hash_func #(
        .Way   (way),
        .KeyW  (KeyW),
        .IndexW(IndexW)
    ) u_hash (
        .key_i  (key1_q),
        .index_o(addr1[way])
    );
  end

  // STASH DECODE
  // The stash code words are sampled in the RAM read cycle, so a lookup sees
  // the stash and both ways as they stood in one cycle. They are decoded in
  // the next cycle and compared beside the RAM words, like a third way.

  for (genvar slot = 0; slot < StashEntries; slot++) begin : gen_stash_dec
    wg_secded_dec #(
        .DataW(EntryW)
    ) u_dec (
        .code_i  (stash3_q[slot]),
        .data_o  (stash3[slot]),
        .single_o(stash_single3[slot]),
        .double_o(stash_double3[slot])
    );
  end

  // STASH COMPARE

  always_comb begin
    stash_result4 = '0;
    for (int unsigned slot = 0; slot < StashEntries; slot++) begin
      stash_poison4[slot] = stash4_q[slot].poison[epoch4_q];
      stash_match4[slot] = !stash_double4_q[slot] && stash4_q[slot].view[epoch4_q] &&
          (stash4_q[slot].key == key4_q);
      stash_result4 |= stash_match4[slot] ? stash4_q[slot].result : '0;
    end
  end

  assign stash_hit4 = |stash_match4;

  // BUCKET COMPARE

  // Matches are one-hot, so the result is an AND-OR over the entries.
  always_comb begin
    ram_result4 = '0;
    for (int unsigned way = 0; way < NumWays; way++) begin
      for (int unsigned slot = 0; slot < BucketEntries; slot++) begin
        entry_t entry;
        entry = entry_t'(ram_rdata_i[way][slot]);
        ram_poison4[way*BucketEntries+slot] = entry.poison[epoch4_q];
        ram_match4[way*BucketEntries+slot] = !ram_double_i[way][slot] &&
            entry.view[epoch4_q] && (entry.key == key4_q);
        ram_result4 |= ram_match4[way*BucketEntries+slot] ? entry.result : '0;
      end
    end
  end

  always_comb begin
    res_d = '0;
    // A word poisoned for the lookup's view reads as uncorrectable
    res_d.ue = (|ram_double_i) || (|stash_double4_q) || (|ram_poison4) || (|stash_poison4);
    res_d.hit = !res_d.ue && ((|ram_match4) || stash_hit4);
    res_d.result = RouteResW'((|ram_match4) ? ram_result4 : stash_result4);
    if (!res_d.hit) begin
      res_d.result = '0;
    end
  end

  // DATA PIPELINE

  always_ff @(posedge clk_i) begin
    key1_q <= lkp_key_i;
    epoch1_q <= lkp_epoch_i;
    key2_q <= key1_q;
    epoch2_q <= epoch1_q;
    addr2_q <= addr1;
    key3_q <= key2_q;
    epoch3_q <= epoch2_q;
    stash3_q <= stash_i;
    key4_q <= key3_q;
    epoch4_q <= epoch3_q;
    stash4_q <= stash3;
    res_q <= res_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stash_single4_q <= '0;
      stash_double4_q <= '0;
    end else begin
      stash_single4_q <= valid3_q ? stash_single3 : '0;
      stash_double4_q <= valid3_q ? stash_double3 : '0;
    end
  end

  assign stash_single_o = |stash_single4_q;
  assign stash_double_o = |stash_double4_q;

  assign ram_req_o = valid2_q;
  assign ram_addr_o = addr2_q;
  assign res_valid_o = res_valid_q;
  assign res_o = res_q;

  // ASSERTIONS
  // A key sits in a view at most once, except between the two writes of a
  // move, when both places hold the same entry. The AND-OR then still gives
  // that entry's result.

  logic [RamEntries-1:0] ram_agree4;

  always_comb begin
    for (int unsigned way = 0; way < NumWays; way++) begin
      for (int unsigned slot = 0; slot < BucketEntries; slot++) begin
        ram_agree4[way*BucketEntries+slot] = !ram_match4[way*BucketEntries+slot] ||
            (ram_rdata_i[way][slot][KeyW+:ResW] == ram_result4);
      end
    end
  end

  `WG_ASSERT(TwoCopiesAtMost_A, valid4_q |-> $countones({ram_match4, stash_hit4}) <= 2)
  `WG_ASSERT(CopiesAgree_A, valid4_q |-> &ram_agree4)
  `WG_ASSERT(StashOnlyAlone_A, valid4_q && stash_hit4 |-> !(|ram_match4))
  `WG_ASSERT(OneStashMatch_A, valid4_q |-> $onehot0(stash_match4))
  `WG_ASSERT(StashFlagsWithLookup_A, stash_single_o || stash_double_o |-> valid4_q)
  `WG_ASSERT(ExactLatency_A, lkp_valid_i |-> ##(HashLat) res_valid_o)
  `WG_ASSERT(ResultHasLookup_A, res_valid_o |-> $past(lkp_valid_i, HashLat))

endmodule
