// Checksum walk of a hashed table's shadow view, fed one bucket pair a step.
module wg_hash_walk #(
    parameter  int unsigned KeyW          = 32,
    parameter  int unsigned ResW          = wg_pkg::LabelW,
    parameter  int unsigned Buckets       = 128,
    parameter  int unsigned NumWays       = 2,
    parameter  int unsigned BucketEntries = 4,
    parameter  int unsigned StashEntries  = 4,
    localparam int unsigned IndexW        = $clog2(Buckets),
    localparam int unsigned EntryW        = KeyW + ResW + 4,
    localparam int unsigned NumCand       = NumWays * BucketEntries + StashEntries
) (
    input logic clk_i,
    input logic rst_ni,
    input logic epoch_i,

    input  logic                    walk_start_i,
    output logic                    walk_done_o,
    output logic [wg_pkg::CrcW-1:0] walk_crc_o,
    output logic                    walk_ue_o,

    // Steps run by the sequencer
    input  logic              step_busy_i,    // a walk step is past its start
    input  logic              step_decide_i,  // the words of a step's read are in
    input  logic              step_feed_i,    // the step feeds its entries
    input  logic              step_next_i,    // the step ends
    output logic              run_o,          // buckets left
    output logic [IndexW-1:0] bucket_o,
    output logic              last_bucket_o,
    output logic              feed_done_o,    // the step's last entry is fed, or none is left

    input logic [NumCand-1:0][EntryW-1:0] cand_i,
    input logic [NumCand-1:0]             double_i
);

  import wg_pkg::*;

  typedef struct packed {
    logic [1:0] poison;
    logic [1:0] view;
    logic [ResW-1:0] result;
    logic [KeyW-1:0] key;
  } entry_t;

  localparam int unsigned RamEntries = NumWays * BucketEntries;
  localparam int unsigned CandW = $clog2(NumCand);
  localparam logic [IndexW-1:0] LastBucket = IndexW'(Buckets - 1);

  // STATE

  logic walk_run_q;  // buckets left
  logic walk_busy_q;  // started and not done
  logic walk_stale_q;  // a bucket step of an abandoned walk is still running
  logic walk_shadow_q;
  logic walk_ue_q;
  logic [IndexW-1:0] walk_bucket_q;
  entry_t [NumCand-1:0] cand_q;

  assign cand_q = cand_i;

  function automatic logic [CandW-1:0] first_set(logic [NumCand-1:0] vector);
    logic [CandW-1:0] index;
    index = '0;
    for (int unsigned cand = NumCand; cand > 0; cand--) begin
      if (vector[cand-1]) begin
        index = CandW'(cand - 1);
      end
    end
    return index;
  endfunction

  // FEED
  // One bucket pair per step, the stash with the last one. Every good word in the shadow view
  // is fed as its key bytes and then its result bytes, one entry a cycle.

  localparam int unsigned KeyBytes = (KeyW + 7) / 8;
  localparam int unsigned ResBytes = (ResW + 7) / 8;
  localparam int unsigned ItemBytes = KeyBytes + ResBytes;

  logic [NumCand-1:0] walk_members;
  logic [NumCand-1:0] walk_mask_q;
  logic [CandW-1:0] walk_pick;
  logic walk_feed;
  logic walk_last_bucket;
  logic walk_crc_busy;
  logic [8*ItemBytes-1:0] walk_item;

  assign walk_last_bucket = walk_bucket_q == LastBucket;
  assign walk_pick = first_set(walk_mask_q);
  assign walk_feed = step_feed_i && (|walk_mask_q) && !walk_stale_q && !walk_start_i;

  logic [NumCand-1:0] walk_scope;
  logic [NumCand-1:0] walk_good;
  logic walk_any_ue;

  always_comb begin
    for (int unsigned cand = 0; cand < NumCand; cand++) begin
      walk_scope[cand] = (cand < RamEntries) || walk_last_bucket;
      walk_good[cand] = !double_i[cand] && !cand_q[cand].poison[walk_shadow_q];
      walk_members[cand] = walk_good[cand] && walk_scope[cand] && cand_q[cand].view[walk_shadow_q];
    end
    walk_any_ue = |(~walk_good & walk_scope);
    walk_item = '0;
    walk_item[8*KeyBytes-1:0] = (8 * KeyBytes)'(cand_q[walk_pick].key);
    walk_item[8*KeyBytes+:8*ResBytes] = (8 * ResBytes)'(cand_q[walk_pick].result);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_run_q <= 1'b0;
      walk_busy_q <= 1'b0;
      walk_stale_q <= 1'b0;
      walk_shadow_q <= 1'b0;
      walk_ue_q <= 1'b0;
      walk_bucket_q <= '0;
      walk_mask_q <= '0;
    end else if (walk_start_i) begin
      walk_run_q <= 1'b1;
      walk_busy_q <= 1'b1;
      walk_stale_q <= step_busy_i;
      walk_shadow_q <= !epoch_i;
      walk_ue_q <= 1'b0;
      walk_bucket_q <= '0;
      walk_mask_q <= '0;
    end else begin
      if (step_decide_i) begin
        walk_mask_q <= walk_members;
        if (walk_any_ue && !walk_stale_q) begin
          walk_ue_q <= 1'b1;
        end
      end else if (walk_feed) begin
        walk_mask_q[walk_pick] <= 1'b0;
      end
      if (step_next_i) begin
        walk_stale_q <= 1'b0;
        if (!walk_stale_q) begin
          walk_bucket_q <= walk_bucket_q + 1'b1;
          if (walk_last_bucket) begin
            walk_run_q <= 1'b0;
          end
        end
      end
      if (walk_busy_q && !walk_run_q && !walk_crc_busy) begin
        walk_busy_q <= 1'b0;
      end
    end
  end

  wg_crc_walk #(
      .MaxBytes  (ItemBytes),
      .NumLengths(1),
      .Lengths   (8'(ItemBytes)),
      .Sum       (1'b1)
  ) u_walk_crc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (walk_start_i),
      .valid_i (walk_feed),
      .length_i(1'b0),
      .data_i  (walk_item),
      .busy_o  (walk_crc_busy),
      .crc_o   (walk_crc_o)
  );

  assign walk_done_o = !walk_busy_q;
  assign walk_ue_o = walk_ue_q;

  assign run_o = walk_run_q;
  assign bucket_o = walk_bucket_q;
  assign last_bucket_o = walk_last_bucket;
  assign feed_done_o = (walk_mask_q == '0) || walk_stale_q ||
      (walk_feed && (walk_mask_q == (NumCand'(1) << walk_pick)));

endmodule
