// Match stage and decision of a hashed-table maintenance step over the words of one read.
module wg_hash_plan #(
    parameter  int unsigned KeyW          = 32,
    parameter  int unsigned ResW          = wg_pkg::LabelW,
    parameter  int unsigned Buckets       = 128,
    parameter  int unsigned NumWays       = 2,
    parameter  int unsigned BucketEntries = 4,
    parameter  int unsigned StashEntries  = 4,
    localparam int unsigned IndexW        = $clog2(Buckets),
    localparam int unsigned EntryW        = KeyW + ResW + 4,
    localparam int unsigned NumCand       = NumWays * BucketEntries + StashEntries,
    localparam int unsigned CandW         = $clog2(NumCand)
) (
    input logic clk_i,
    input logic match_i, // compare the words with the command

    // Job of the step, one-hot; scrub when none is set
    input logic                        hashed_i,
    input logic                        index_i,
    input logic                        repair_i,
    input logic                        sync_i,
    input logic                        walk_i,
    input wg_pkg::tbl_op_e             op_i,
    input logic                        shadow_i,
    input logic                        find_view_i,
    input logic            [ KeyW-1:0] key_i,
    input logic            [ ResW-1:0] result_i,
    input logic            [CandW-1:0] sel_i,

    // Repair image and slot
    input logic                           repair_bit_i,
    input logic                           slot_way_i,
    input logic                           slot_stash_i,
    input logic [ IndexW-1:0]             slot_bucket_i,
    input logic [NumWays-1:0][IndexW-1:0] hash_index_i,

    // Sync walk
    input logic last_bucket_i,
    input logic sync_adding_i,

    // Words of the read, both buckets and then the stash
    input logic [NumCand-1:0][EntryW-1:0] cand_i,
    input logic [NumCand-1:0]             single_i,
    input logic [NumCand-1:0]             double_i,

    output logic                [         NumCand-1:0][EntryW-1:0] plan_cand_o,
    output logic                [         NumCand-1:0]             plan_write_o,
    output wg_pkg::tbl_status_e                                    plan_status_o,
    output logic                [wg_pkg::CmdDataW-1:0]             plan_data_o
);

  import wg_pkg::*;

  typedef struct packed {
    logic [1:0] poison;  // lookups of a view whose bit is set read the word as uncorrectable
    logic [1:0] view;
    logic [ResW-1:0] result;
    logic [KeyW-1:0] key;
  } entry_t;

  localparam int unsigned RamEntries = NumWays * BucketEntries;
  localparam int unsigned CountW = $clog2(BucketEntries + 1);
  localparam int unsigned CmdResultLsb = 128;
  localparam int unsigned CmdView0Bit = 192;
  localparam int unsigned CmdPoison0Bit = 194;

  entry_t [NumCand-1:0] words;
  entry_t [NumCand-1:0] plan_cand;
  logic [NumCand-1:0] plan_write;
  logic [NumCand-1:0] word_good;
  tbl_status_e plan_status;
  logic [CmdDataW-1:0] plan_data;

  assign words = cand_i;
  assign word_good = ~double_i;

  // MATCH STAGE
  // A word poisoned for the view a command works on is read as uncorrectable.

  logic cmd_view;
  logic [NumCand-1:0] cmd_good;
  logic [NumCand-1:0] key_eq_q;
  logic [NumCand-1:0] result_eq_q;
  logic [NumCand-1:0] free_q;

  assign cmd_view = (hashed_i && op_i == TBL_FIND) ? find_view_i : shadow_i;

  always_comb begin
    for (int unsigned cand = 0; cand < NumCand; cand++) begin
      cmd_good[cand] = word_good[cand] && !words[cand].poison[cmd_view];
    end
  end

  always_ff @(posedge clk_i) begin
    if (match_i) begin
      for (int unsigned cand = 0; cand < NumCand; cand++) begin
        key_eq_q[cand] <= cmd_good[cand] && (words[cand].key == key_i);
        result_eq_q[cand] <= words[cand].result == result_i;
        free_q[cand] <= word_good[cand] && (words[cand].view == '0) && (words[cand].poison == '0);
      end
    end
  end

  function automatic logic [CmdDataW-1:0] entry_data(entry_t entry);
    logic [CmdDataW-1:0] data;
    data = '0;
    data[KeyW-1:0] = entry.key;
    data[CmdResultLsb+:ResW] = entry.result;
    data[CmdView0Bit+:2] = entry.view;
    data[CmdPoison0Bit+:2] = entry.poison;
    return data;
  endfunction

  // MATCHES

  logic [NumCand-1:0] shadow_match;
  logic [NumCand-1:0] active_same;
  logic [NumCand-1:0] view_match;
  logic [CandW-1:0] shadow_index;
  logic [CandW-1:0] active_index;
  logic [CandW-1:0] view_index;
  logic [CandW-1:0] free_index;
  logic free_found;
  logic any_ue;
  logic [CountW-1:0] free_count0;
  logic [CountW-1:0] free_count1;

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

  always_comb begin
    for (int unsigned cand = 0; cand < NumCand; cand++) begin
      shadow_match[cand] = key_eq_q[cand] && words[cand].view[shadow_i];
      active_same[cand] = key_eq_q[cand] && result_eq_q[cand] && words[cand].view[!shadow_i] &&
          !words[cand].view[shadow_i];
      view_match[cand] = key_eq_q[cand] && words[cand].view[find_view_i];
    end
    shadow_index = first_set(shadow_match);
    active_index = first_set(active_same);
    view_index = first_set(view_match);
    any_ue = |(~cmd_good);
  end

  // Free slot in the emptier bucket, then in the stash
  always_comb begin
    logic [NumCand-1:0] free_pick;
    free_count0 = '0;
    free_count1 = '0;
    for (int unsigned slot = 0; slot < BucketEntries; slot++) begin
      free_count0 += CountW'(free_q[slot]);
      free_count1 += CountW'(free_q[BucketEntries+slot]);
    end
    free_pick = free_q;
    if (free_count1 > free_count0) begin
      free_pick[BucketEntries-1:0] = '0;
    end else if (free_count0 != '0) begin
      free_pick[NumCand-1:BucketEntries] = '0;
    end
    free_found = |free_q;
    free_index = first_set(free_pick);
  end

  // DECISION
  // Every change of one command lands in a single write cycle on both ways and
  // the stash, so a lookup never sees a key twice or half moved.

  always_comb begin
    entry_t fresh;
    plan_cand = words;
    plan_write = '0;
    plan_status = ST_OK;
    plan_data = '0;
    fresh.key = key_i;
    fresh.result = result_i;
    fresh.view = '0;
    fresh.view[shadow_i] = 1'b1;
    fresh.poison = '0;

    case (1'b1)
      hashed_i: begin
        case (op_i)
          TBL_INSERT: begin
            if (|shadow_match) begin
              if (result_eq_q[shadow_index]) begin
                plan_status = ST_OK;
              end else if (words[shadow_index].view[!shadow_i]) begin
                // Split: the active entry keeps its result, the shadow gets its own
                if (free_found) begin
                  plan_cand[shadow_index].view[shadow_i] = 1'b0;
                  plan_cand[free_index] = fresh;
                  plan_write[shadow_index] = 1'b1;
                  plan_write[free_index] = 1'b1;
                end else begin
                  plan_status = ST_FULL;
                end
              end else if (|active_same) begin
                // Merge into the active entry that already holds this result
                plan_cand[shadow_index].view = '0;
                plan_cand[active_index].view[shadow_i] = 1'b1;
                plan_write[shadow_index] = 1'b1;
                plan_write[active_index] = 1'b1;
              end else begin
                plan_cand[shadow_index].result = result_i;
                plan_write[shadow_index] = 1'b1;
              end
            end else if (any_ue) begin
              plan_status = ST_UE;
            end else if (|active_same) begin
              plan_cand[active_index].view[shadow_i] = 1'b1;
              plan_write[active_index] = 1'b1;
            end else if (free_found) begin
              plan_cand[free_index]  = fresh;
              plan_write[free_index] = 1'b1;
            end else begin
              plan_status = ST_FULL;
            end
          end

          TBL_DELETE: begin
            if (|shadow_match) begin
              plan_cand[shadow_index].view[shadow_i] = 1'b0;
              plan_write[shadow_index] = 1'b1;
            end else if (any_ue) begin
              plan_status = ST_UE;
            end else begin
              plan_status = ST_NOT_FOUND;
            end
          end

          default: begin
            if (|view_match) begin
              plan_data = entry_data(words[view_index]);
              plan_data[CmdView0Bit+:4] = '0;
            end else if (any_ue) begin
              plan_status = ST_UE;
            end else begin
              plan_status = ST_NOT_FOUND;
            end
          end
        endcase
      end

      index_i: begin
        if (double_i[sel_i]) begin
          plan_status = ST_UE;
        end else begin
          plan_data = entry_data(words[sel_i]);
        end
      end

      // A repair writes an uncorrectable or poisoned word with the image's
      // content and shadow bit. A word that was uncorrectable gets its active
      // bit cleared and the active view's poison mark, so the active view's
      // decisions stay safe until a checked activation.
      repair_i: begin
        logic [NumCand-1:0] others;
        logic misplaced;
        others = '1;
        others[sel_i] = 1'b0;
        misplaced = !slot_stash_i && (hash_index_i[slot_way_i] != slot_bucket_i);
        if (word_good[sel_i] && (words[sel_i].poison == '0)) begin
          plan_status = ST_PROTECT;
        end else if (repair_bit_i && misplaced) begin
          plan_status = ST_BAD_INDEX;
        end else if (repair_bit_i && (|(others & ~cmd_good))) begin
          plan_status = ST_UE;
        end else if (repair_bit_i && (|(others & shadow_match))) begin
          plan_status = ST_BAD_INDEX;
        end else begin
          plan_cand[sel_i].key = key_i;
          plan_cand[sel_i].result = result_i;
          plan_cand[sel_i].view[shadow_i] = repair_bit_i;
          plan_cand[sel_i].poison[shadow_i] = 1'b0;
          if (!word_good[sel_i]) begin
            plan_cand[sel_i].view[!shadow_i]   = 1'b0;
            plan_cand[sel_i].poison[!shadow_i] = 1'b1;
          end
          plan_write[sel_i] = 1'b1;
        end
      end

      // Sync takes two walks, first freeing shadow-only entries and then
      // adding active ones, so a shadow lookup never meets one key twice.
      // Uncorrectable words and words poisoned for the active view are
      // skipped, so they are never encoded afresh. A word poisoned for the
      // shadow view takes the active bit and loses the mark.
      sync_i: begin
        for (int unsigned cand = 0; cand < NumCand; cand++) begin
          logic in_walk;
          logic active;
          logic shadow;
          logic marked;
          in_walk = word_good[cand] && !words[cand].poison[!shadow_i] &&
              ((cand < RamEntries) || last_bucket_i);
          active = words[cand].view[!shadow_i];
          shadow = words[cand].view[shadow_i];
          marked = words[cand].poison[shadow_i];
          if (in_walk && (sync_adding_i ? (marked || (active && !shadow)) : (shadow && !active))) begin
            plan_cand[cand].view[shadow_i] = sync_adding_i && active;
            plan_cand[cand].poison[shadow_i] = 1'b0;
            plan_write[cand] = 1'b1;
          end
        end
      end

      walk_i: ;

      // Scrub writes back every corrected word, the stash's included
      default: begin
        plan_write = single_i & ~double_i;
      end
    endcase
  end

  assign plan_cand_o   = plan_cand;
  assign plan_write_o  = plan_write;
  assign plan_status_o = plan_status;
  assign plan_data_o   = plan_data;

endmodule
