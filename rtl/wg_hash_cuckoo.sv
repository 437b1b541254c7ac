// Kick path search and hitless move executor of a hashed table.
module wg_hash_cuckoo #(
    parameter  int unsigned KeyW          = 32,
    parameter  int unsigned ResW          = wg_pkg::LabelW,
    parameter  int unsigned Buckets       = 128,
    parameter  int unsigned NumWays       = 2,
    parameter  int unsigned BucketEntries = 4,
    parameter  int unsigned MaxKicks      = 8,
    localparam int unsigned IndexW        = $clog2(Buckets),
    localparam int unsigned EntryW        = KeyW + ResW + 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    input logic [NumWays-1:0][IndexW-1:0] home_i,  // both buckets of the new key
    output logic done_o,
    output wg_pkg::tbl_status_e status_o,  // ST_OK once a home slot is free

    // RAM port, used only in cycles with grant_i
    input  logic                                              grant_i,
    output logic [NumWays-1:0]                                ram_req_o,
    output logic                                              ram_we_o,
    output logic [NumWays-1:0][BucketEntries-1:0]             ram_entry_we_o,
    output logic [NumWays-1:0][       IndexW-1:0]             ram_addr_o,
    output logic [NumWays-1:0][BucketEntries-1:0][EntryW-1:0] ram_wdata_o,
    input  logic [NumWays-1:0][BucketEntries-1:0]             ram_double_i,
    input  logic [NumWays-1:0][BucketEntries-1:0][EntryW-1:0] ram_rdata_i,

    // Data of a read is in, with the buckets it read
    output logic                           read_done_o,
    output logic [NumWays-1:0][IndexW-1:0] read_addr_o
);

  import wg_pkg::*;
  `include "wg_assert.svh"

  typedef struct packed {
    logic [1:0] poison;  // a marked word is never moved
    logic [1:0] view;
    logic [ResW-1:0] result;
    logic [KeyW-1:0] key;
  } entry_t;

  typedef struct packed {
    logic way;
    logic [IndexW-1:0] bucket;
    logic [$clog2(BucketEntries)-1:0] slot;
  } place_t;

  localparam int unsigned EntrySelW = $clog2(BucketEntries);
  localparam int unsigned KickW = $clog2(MaxKicks + 1);
  localparam int unsigned StepW = $clog2(MaxKicks);
  localparam int unsigned WaitW = $clog2(EccLat + 1);

  if (NumWays != 2 || 2 ** EntrySelW != BucketEntries || MaxKicks < 2) begin : gen_bad_size
    $error("wg_hash_cuckoo: two ways, a power-of-two bucket and two kicks at least");
  end

  typedef enum logic [3:0] {
    CKO_IDLE       = 4'd0,
    CKO_READ       = 4'd1,
    CKO_WAIT       = 4'd2,
    CKO_STEP       = 4'd3,
    CKO_MOVE_READ  = 4'd4,
    CKO_MOVE_WAIT  = 4'd5,
    CKO_MOVE_CHECK = 4'd6,
    CKO_MOVE_WRITE = 4'd7,
    CKO_MOVE_CLEAR = 4'd8,
    CKO_DONE       = 4'd9
  } cko_state_e;

  // STATE

  cko_state_e state_q;
  cko_state_e state_d;
  logic [WaitW-1:0] wait_q;
  logic [WaitW-1:0] wait_d;
  logic [EntrySelW:0] turn_q;  // free-running, spreads the victims
  tbl_status_e status_q;
  tbl_status_e status_d;

  // PATH

  place_t [MaxKicks-1:0] path_q;
  place_t [MaxKicks-1:0] path_d;
  logic [KickW-1:0] kicks_q;
  logic [KickW-1:0] kicks_d;
  logic second_q;  // walk from the other home bucket
  logic second_d;
  logic home_way_q;
  logic home_way_d;
  logic cur_way_q;  // bucket being searched
  logic cur_way_d;
  logic [IndexW-1:0] cur_bucket_q;
  logic [IndexW-1:0] cur_bucket_d;
  logic [BucketEntries-1:0] on_path_q;
  logic [BucketEntries-1:0] on_path;

  // SEARCH READ

  logic pick_free_q;
  logic [EntrySelW-1:0] free_slot_q;
  logic pick_ue_q;
  logic pick_victim_q;
  logic [EntrySelW-1:0] victim_slot_q;
  logic [KeyW-1:0] victim_key_q;
  logic [NumWays-1:0][IndexW-1:0] victim_index;

  // MOVES

  logic [StepW-1:0] step_q;
  logic [StepW-1:0] step_d;
  place_t source_q;
  place_t source_d;
  place_t target_q;
  place_t target_d;
  entry_t moved_q;
  logic source_ok_q;
  logic target_ue_q;
  logic target_free_q;

  logic capture;
  logic write_grant;
  logic clear_grant;

  assign capture = (wait_q == '0) && ((state_q == CKO_WAIT) || (state_q == CKO_MOVE_WAIT));
  assign write_grant = (state_q == CKO_MOVE_WRITE) && grant_i;
  assign clear_grant = (state_q == CKO_MOVE_CLEAR) && grant_i;

  // VICTIM HASH

  for (genvar way = 0; way < NumWays; way++) begin : gen_hash
    wg_hash_func #(
        .Way   (way),
        .KeyW  (KeyW),
        .IndexW(IndexW)
    ) u_hash (
        .key_i  (victim_key_q),
        .index_o(victim_index[way])
    );
  end

  // PATH COMPARE
  // One compare per path place against the bucket being read. The bucket is
  // stable from the step before its read, so the mask is registered early.

  always_comb begin
    on_path = '0;
    for (int unsigned kick = 0; kick < MaxKicks; kick++) begin
      if ((KickW'(kick) < kicks_q) && (path_q[kick].way == cur_way_q) &&
          (path_q[kick].bucket == cur_bucket_q)) begin
        on_path[path_q[kick].slot] = 1'b1;
      end
    end
  end

  // BUCKET PICK
  // A free word ends the path. Otherwise the victim is the first word off the
  // path from a rotating start, which keeps repeated searches apart. A walk
  // that fails is tried once more from the other home bucket.

  entry_t [BucketEntries-1:0] read_entry;
  entry_t source_entry;
  logic [1:0] target_view;
  logic [1:0] target_mark;
  logic [BucketEntries-1:0] read_double;
  logic [BucketEntries-1:0] read_free;
  logic [BucketEntries-1:0] read_usable;
  logic [EntrySelW-1:0] free_slot;
  logic [EntrySelW-1:0] victim_slot;
  logic victim_found;

  always_comb begin
    for (int unsigned slot = 0; slot < BucketEntries; slot++) begin
      read_entry[slot]  = entry_t'(ram_rdata_i[cur_way_q][slot]);
      read_double[slot] = ram_double_i[cur_way_q][slot] || (read_entry[slot].poison != '0);
      read_free[slot]   = !read_double[slot] && (read_entry[slot].view == '0);
      read_usable[slot] = !read_double[slot] && !on_path_q[slot];
    end

    free_slot = '0;
    for (int unsigned slot = BucketEntries; slot > 0; slot--) begin
      if (read_free[slot-1]) begin
        free_slot = EntrySelW'(slot - 1);
      end
    end

    victim_slot  = '0;
    victim_found = 1'b0;
    for (int unsigned offset = 0; offset < BucketEntries; offset++) begin
      logic [EntrySelW-1:0] slot;
      slot = turn_q[EntrySelW-1:0] + EntrySelW'(offset);
      if (read_usable[slot] && !victim_found) begin
        victim_slot  = slot;
        victim_found = 1'b1;
      end
    end
  end

  assign source_entry = entry_t'(ram_rdata_i[source_q.way][source_q.slot]);
  assign target_view  = ram_rdata_i[target_q.way][target_q.slot][KeyW+ResW+:2];
  assign target_mark  = ram_rdata_i[target_q.way][target_q.slot][EntryW-1-:2];

  // SEQUENCE

  always_comb begin
    state_d = state_q;
    wait_d = wait_q;
    status_d = status_q;
    path_d = path_q;
    kicks_d = kicks_q;
    second_d = second_q;
    home_way_d = home_way_q;
    cur_way_d = cur_way_q;
    cur_bucket_d = cur_bucket_q;
    step_d = step_q;
    source_d = source_q;
    target_d = target_q;

    case (state_q)
      CKO_IDLE: begin
        if (start_i) begin
          kicks_d = '0;
          second_d = 1'b0;
          home_way_d = turn_q[EntrySelW];
          cur_way_d = turn_q[EntrySelW];
          cur_bucket_d = home_i[turn_q[EntrySelW]];
          state_d = CKO_READ;
        end
      end

      CKO_READ, CKO_MOVE_READ: begin
        if (grant_i) begin
          wait_d  = WaitW'(EccLat - 1);
          state_d = (state_q == CKO_READ) ? CKO_WAIT : CKO_MOVE_WAIT;
        end
      end

      CKO_WAIT, CKO_MOVE_WAIT: begin
        if (wait_q != '0) begin
          wait_d = wait_q - 1'b1;
        end else begin
          state_d = (state_q == CKO_WAIT) ? CKO_STEP : CKO_MOVE_CHECK;
        end
      end

      // An uncorrectable word ends the search unless the bucket has room,
      // because its entry might belong to the path and must never be moved.
      CKO_STEP: begin
        if (pick_free_q) begin
          if (kicks_q == '0) begin
            status_d = ST_OK;
            state_d  = CKO_DONE;
          end else begin
            step_d = StepW'(kicks_q - 1'b1);
            source_d = path_q[kicks_q-1'b1];
            target_d.way = cur_way_q;
            target_d.bucket = cur_bucket_q;
            target_d.slot = free_slot_q;
            state_d = CKO_MOVE_READ;
          end
        end else if (pick_ue_q) begin
          status_d = ST_UE;
          state_d  = CKO_DONE;
        end else if ((!pick_victim_q || kicks_q == KickW'(MaxKicks)) && !second_q) begin
          kicks_d = '0;
          second_d = 1'b1;
          cur_way_d = !home_way_q;
          cur_bucket_d = home_i[!home_way_q];
          state_d = CKO_READ;
        end else if (!pick_victim_q || kicks_q == KickW'(MaxKicks)) begin
          status_d = ST_FULL;
          state_d  = CKO_DONE;
        end else begin
          path_d[kicks_q].way = cur_way_q;
          path_d[kicks_q].bucket = cur_bucket_q;
          path_d[kicks_q].slot = victim_slot_q;
          kicks_d = kicks_q + 1'b1;
          cur_way_d = !cur_way_q;
          cur_bucket_d = victim_index[!cur_way_q];
          state_d = CKO_READ;
        end
      end

      // A word that went bad after the search stops the moves. Every move
      // done so far is whole, so the table stays consistent.
      CKO_MOVE_CHECK: begin
        if (source_ok_q && target_free_q) begin
          state_d = CKO_MOVE_WRITE;
        end else begin
          status_d = ST_UE;
          state_d  = CKO_DONE;
        end
      end

      CKO_MOVE_WRITE: begin
        if (grant_i) begin
          state_d = CKO_MOVE_CLEAR;
        end
      end

      CKO_MOVE_CLEAR: begin
        if (grant_i) begin
          if (step_q == '0) begin
            status_d = ST_OK;
            state_d  = CKO_DONE;
          end else begin
            step_d   = step_q - 1'b1;
            source_d = path_q[step_q-1'b1];
            target_d = source_q;
            state_d  = CKO_MOVE_READ;
          end
        end
      end

      default: begin
        state_d = CKO_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CKO_IDLE;
      wait_q <= '0;
      turn_q <= '0;
      status_q <= ST_OK;
      path_q <= '0;
      kicks_q <= '0;
      second_q <= 1'b0;
      home_way_q <= 1'b0;
      cur_way_q <= 1'b0;
      cur_bucket_q <= '0;
      on_path_q <= '0;
      step_q <= '0;
      source_q <= '0;
      target_q <= '0;
      pick_free_q <= 1'b0;
      pick_ue_q <= 1'b0;
      pick_victim_q <= 1'b0;
      source_ok_q <= 1'b0;
      target_ue_q <= 1'b0;
      target_free_q <= 1'b0;
    end else begin
      state_q <= state_d;
      wait_q <= wait_d;
      turn_q <= turn_q + 1'b1;
      status_q <= status_d;
      path_q <= path_d;
      kicks_q <= kicks_d;
      second_q <= second_d;
      home_way_q <= home_way_d;
      cur_way_q <= cur_way_d;
      cur_bucket_q <= cur_bucket_d;
      on_path_q <= on_path;
      step_q <= step_d;
      source_q <= source_d;
      target_q <= target_d;
      if (capture && state_q == CKO_WAIT) begin
        pick_free_q <= |read_free;
        pick_ue_q <= |read_double;
        pick_victim_q <= victim_found;
      end
      if (capture && state_q == CKO_MOVE_WAIT) begin
        source_ok_q <= !ram_double_i[source_q.way][source_q.slot] && (source_entry.view != '0) &&
            (source_entry.poison == '0);
        target_ue_q <= ram_double_i[target_q.way][target_q.slot] || (target_mark != '0);
        target_free_q <= !ram_double_i[target_q.way][target_q.slot] && (target_view == '0) &&
            (target_mark == '0);
      end
    end
  end

  // READ DATA

  always_ff @(posedge clk_i) begin
    if (capture && state_q == CKO_WAIT) begin
      free_slot_q   <= free_slot;
      victim_slot_q <= victim_slot;
      victim_key_q  <= read_entry[victim_slot].key;
    end
    if (capture && state_q == CKO_MOVE_WAIT) begin
      moved_q <= source_entry;
      victim_key_q <= source_entry.key;
    end
  end

  // RAM PORT
  // A move writes the entry into its new place first and frees the old place
  // in a later cycle. A lookup in between reads two identical copies, and one
  // read before or after meets exactly one.

  always_comb begin
    ram_req_o = '0;
    ram_we_o = 1'b0;
    ram_entry_we_o = '0;
    ram_addr_o = '0;
    ram_wdata_o = '0;
    case (state_q)
      CKO_READ: begin
        ram_req_o[cur_way_q]  = grant_i;
        ram_addr_o[cur_way_q] = cur_bucket_q;
      end
      CKO_MOVE_READ: begin
        ram_req_o = {NumWays{grant_i}};
        ram_addr_o[source_q.way] = source_q.bucket;
        ram_addr_o[target_q.way] = target_q.bucket;
      end
      CKO_MOVE_WRITE: begin
        ram_req_o[target_q.way] = grant_i;
        ram_we_o = 1'b1;
        ram_addr_o[target_q.way] = target_q.bucket;
        ram_entry_we_o[target_q.way][target_q.slot] = 1'b1;
        ram_wdata_o[target_q.way][target_q.slot] = moved_q;
      end
      CKO_MOVE_CLEAR: begin
        ram_req_o[source_q.way] = grant_i;
        ram_we_o = 1'b1;
        ram_addr_o[source_q.way] = source_q.bucket;
        ram_entry_we_o[source_q.way][source_q.slot] = 1'b1;
      end
      default: begin
      end
    endcase
  end

  // OUTPUTS

  always_comb begin
    read_addr_o = '0;
    if (state_q == CKO_WAIT) begin
      read_addr_o[cur_way_q] = cur_bucket_q;
    end else begin
      read_addr_o[source_q.way] = source_q.bucket;
      read_addr_o[target_q.way] = target_q.bucket;
    end
  end

  assign read_done_o = capture;
  assign done_o = state_q == CKO_DONE;
  assign status_o = status_q;

  // ASSERTIONS

  `WG_ASSERT(StartWhenIdle_A, start_i |-> state_q == CKO_IDLE)
  `WG_ASSERT(DonePulse_A, done_o |=> !done_o)
  `WG_ASSERT(RamOnlyOnGrant_A, |ram_req_o |-> grant_i)
  `WG_ASSERT(KicksBounded_A, kicks_q <= KickW'(MaxKicks))
  `WG_ASSERT(VictimOffPath_A,
             (state_q == CKO_STEP) && pick_victim_q |-> !on_path_q[victim_slot_q])
  `WG_ASSERT(MovesCrossWays_A, (state_q == CKO_MOVE_READ) |-> source_q.way != target_q.way)
  // The slot a move fills was free when read, or freed by the move before
  `WG_ASSERT(MoveIntoFreeSlot_A, (state_q == CKO_MOVE_CHECK) |-> target_free_q || target_ue_q)
  `WG_ASSERT(MoveToAlternate_A,
             (state_q == CKO_MOVE_WRITE) |-> victim_index[target_q.way] == target_q.bucket)
  `WG_ASSERT(MoveOnePlace_A, write_grant || clear_grant |-> $countones(ram_entry_we_o) == 1)
  `WG_ASSERT(ClearAfterWrite_A, clear_grant |-> $past(state_q)
                                  inside {CKO_MOVE_WRITE, CKO_MOVE_CLEAR})

endmodule
