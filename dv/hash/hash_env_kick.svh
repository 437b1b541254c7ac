  // PRESENCE CHECK
  // After every clock edge each hot key of the model sits exactly once among
  // its two buckets and the stash, as stored, or twice while its move clears
  // the old place.


  function automatic int unsigned stored_count(key_t key);
    int unsigned count;
    count = 0;
    for (int unsigned way = 0; way < 2; way++) begin
      for (int unsigned entry = 0; entry < 4; entry++) begin
        logic [WordW-1:0] word;
        word = get_word(way, entry, ref_hash(way, key)) [WordW-1:0];
        if (word[KeyW+ResW+:2] != 2'b00 && word[KeyW-1:0] == key) count++;
      end
    end
    for (int unsigned entry = 0; entry < 4; entry++) begin
      logic [WordW-1:0] word;
      word = stash_word(entry);
      if (word[KeyW+ResW+:2] != 2'b00 && word[KeyW-1:0] == key) count++;
    end
    return count;
  endfunction

  always @(negedge clk) begin
    if (rst_n && presence_on) begin
      foreach (hot[index]) begin
        if (model_has(hot[index]) && !(poison_on && hot[index] == presence_skip)) begin
          if (stored_count(hot[index]) != 1 && !(int'(dut.u_maint.u_cuckoo.state_q) == MoveClear &&
                                                  hot[index] == move_key() &&
                                                  stored_count(hot[index]) == 2)) begin
            fail($sformatf("key %0h stored %0d times", hot[index], stored_count(hot[index])));
          end
          presence_checks++;
        end
      end
    end
  end

  // MOVE MONITOR
  // A move reads both places, writes the new one and clears the old one in a
  // later cycle. Lookups of the moved key must read the RAMs in every state
  // of a move, the two-copy state included, and lookups of stash keys must
  // run beside moves too.

  int unsigned move_cover[MoveRead:MoveClear];
  int unsigned stash_beside_move = 0;
  int unsigned copies_seen = 0;

  function automatic bit in_move();
    int unsigned state;
    state = int'(dut.u_maint.u_cuckoo.state_q);
    return state >= MoveRead && state <= MoveClear;
  endfunction

  function automatic key_t move_key();
    if (int'(dut.u_maint.u_cuckoo.state_q) >= MoveRead + 2) return dut.u_maint.u_cuckoo.moved_q.key;
    return get_word(
        dut.u_maint.u_cuckoo.source_q.way,
        dut.u_maint.u_cuckoo.source_q.slot,
        dut.u_maint.u_cuckoo.source_q.bucket
    ) [KeyW-1:0];
  endfunction

  function automatic bit in_stash(key_t key);
    for (int unsigned entry = 0; entry < 4; entry++) begin
      logic [WordW-1:0] word;
      word = stash_word(entry);
      if (word[KeyW+ResW+:2] != 2'b00 && word[KeyW-1:0] == key) return 1'b1;
    end
    return 1'b0;
  endfunction

  initial foreach (move_cover[state]) move_cover[state] = 0;

  always @(negedge clk) begin
    if (rst_n && dut.u_lookup.valid2_q && in_move()) begin
      if (dut.u_lookup.key2_q == move_key()) begin
        move_cover[int'(dut.u_maint.u_cuckoo.state_q)]++;
        if (int'(dut.u_maint.u_cuckoo.state_q) == MoveClear) begin
          if (stored_count(move_key()) != 2) fail("no second copy while a move clears");
          copies_seen++;
        end
      end
      if (in_stash(dut.u_lookup.key2_q)) stash_beside_move++;
    end
  end

  // PATH MONITOR
  // Stimulus only: keys on a path the engine builds become hot, so lookups
  // and the presence check follow them through the moves.

  int unsigned searches = 0;
  int unsigned moves = 0;
  int unsigned max_kicks = 0;
  int unsigned last_kicks = 0;
  int unsigned path_met = 0;  // searches that read a bucket already on their path
  bit track_paths = 1'b0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (dut.u_maint.cuckoo_start) searches++;
      if (dut.u_maint.u_cuckoo.write_grant) moves++;
      if (int'(dut.u_maint.u_cuckoo.state_q) == 3 && (|dut.u_maint.u_cuckoo.on_path_q)) path_met++;
      if (int'(dut.u_maint.u_cuckoo.state_q) == 3) begin
        last_kicks = int'(dut.u_maint.u_cuckoo.kicks_q);
        if (last_kicks > max_kicks) max_kicks = last_kicks;
        if (track_paths && last_kicks != 0) begin
          key_t key;
          int unsigned top;
          top = last_kicks - 1;
          key = get_word(
            dut.u_maint.u_cuckoo.path_q[top].way,
            dut.u_maint.u_cuckoo.path_q[top].slot,
            dut.u_maint.u_cuckoo.path_q[top].bucket
          ) [KeyW-1:0];
          if (model_has(key)) begin
            hot.push_back(key);
            if (hot.size() > 64) void'(hot.pop_front());
          end
        end
      end
    end
  end

  // CLOSED BUCKETS
  // Way 0 buckets X and W and way 1 buckets Y and V hold only keys whose two
  // buckets are among them, and e, which lives in Y and can leave for Z. The
  // stash is full of closed keys, and the new key hashes to X and V. Every
  // path must reach e in Y, and walks through the four buckets come back to
  // slots already on the path.

  typedef enum int {
    CLASS_XY,
    CLASS_XV,
    CLASS_WY,
    CLASS_WV,
    CLASS_E,
    CLASS_ZU
  } class_e;

  index_t bucket_x;
  index_t bucket_w;
  index_t bucket_z;
  index_t bucket_y;
  index_t bucket_v;
  index_t bucket_u;
  key_t spare[6][$];
  key_t key_e;
  int unsigned slot_e;

  function automatic void class_buckets(class_e kind, output index_t way0, output index_t way1);
    case (kind)
      CLASS_XY: begin
        way0 = bucket_x;
        way1 = bucket_y;
      end
      CLASS_XV: begin
        way0 = bucket_x;
        way1 = bucket_v;
      end
      CLASS_WY: begin
        way0 = bucket_w;
        way1 = bucket_y;
      end
      CLASS_WV: begin
        way0 = bucket_w;
        way1 = bucket_v;
      end
      CLASS_E: begin
        way0 = bucket_z;
        way1 = bucket_y;
      end
      default: begin
        way0 = bucket_z;
        way1 = bucket_u;
      end
    endcase
  endfunction

  // KEY SOLVER
  // The hash is linear, so a random key is steered into any bucket pair by
  // adding keys that each flip one index bit. They come from row reduction.

  localparam int unsigned HashBits = 2 * IndexW;

  key_t flip_key[HashBits];

  function automatic logic [HashBits-1:0] both_hashes(key_t key);
    return {ref_hash(1, key), ref_hash(0, key)};
  endfunction

  function automatic void build_flip_keys();
    key_t rows[HashBits];
    logic [HashBits-1:0] track[HashBits];
    int unsigned pivot[HashBits];
    int unsigned rank;
    for (int unsigned bit_index = 0; bit_index < HashBits; bit_index++) begin
      rows[bit_index] = wg_hash_pkg::HashRows[bit_index/IndexW][bit_index%IndexW][KeyW-1:0];
      track[bit_index] = '0;
      track[bit_index][bit_index] = 1'b1;
    end
    rank = 0;
    for (int unsigned column = 0; column < KeyW && rank < HashBits; column++) begin
      int found;
      found = -1;
      for (int unsigned row = rank; row < HashBits; row++) begin
        if (found < 0 && rows[row][column]) found = int'(row);
      end
      if (found < 0) continue;
      {rows[rank], rows[found]}   = {rows[found], rows[rank]};
      {track[rank], track[found]} = {track[found], track[rank]};
      for (int unsigned row = 0; row < HashBits; row++) begin
        if (row != rank && rows[row][column]) begin
          rows[row] ^= rows[rank];
          track[row] ^= track[rank];
        end
      end
      pivot[rank] = column;
      rank++;
    end
    if (rank < HashBits) fail("hash rows not independent");
    for (int unsigned bit_index = 0; bit_index < HashBits; bit_index++) begin
      flip_key[bit_index] = '0;
      for (int unsigned row = 0; row < HashBits; row++) begin
        if (track[row][bit_index]) flip_key[bit_index][pivot[row]] = 1'b1;
      end
      if (both_hashes(flip_key[bit_index]) != (HashBits'(1) << bit_index)) fail("flip key wrong");
    end
  endfunction

  function automatic key_t key_for(index_t way0, index_t way1);
    key_t key;
    logic [HashBits-1:0] change;
    key = random_key();
    change = both_hashes(key) ^ {way1, way0};
    for (int unsigned bit_index = 0; bit_index < HashBits; bit_index++) begin
      if (change[bit_index]) key ^= flip_key[bit_index];
    end
    if (ref_hash(0, key) !== way0 || ref_hash(1, key) !== way1) fail("steered key off its buckets");
    return key;
  endfunction

  // Fresh keys for every pair of buckets
  task automatic find_keys();
    bucket_x = index_t'($urandom);
    do bucket_w = index_t'($urandom); while (bucket_w == bucket_x);
    do bucket_z = index_t'($urandom); while (bucket_z == bucket_x || bucket_z == bucket_w);
    bucket_y = index_t'($urandom);
    do bucket_v = index_t'($urandom); while (bucket_v == bucket_y);
    do bucket_u = index_t'($urandom); while (bucket_u == bucket_y || bucket_u == bucket_v);
    for (int kind = CLASS_XY; kind <= CLASS_ZU; kind++) begin
      index_t way0;
      index_t way1;
      class_buckets(class_e'(kind), way0, way1);
      spare[kind].delete();
      while (spare[kind].size() < 16) begin
        key_t key;
        key = key_for(way0, way1);
        if (!model_has(key)) spare[kind].push_back(key);
      end
    end
  endtask

  function automatic int unsigned base_room(class_e kind);
    index_t way0;
    index_t way1;
    class_buckets(kind, way0, way1);
    return 8 - base_fill[0][way0] - base_fill[1][way1];
  endfunction

  task automatic insert_class(class_e kind);
    tbl_status_e status;
    key_t key;
    key = spare[kind].pop_front();
    if (base_place(key) < 0) fail("closed buckets overfilled");
    insert_fresh(key, random_result(), status);
    if (status != ST_OK) fail($sformatf("closed bucket insert status %s", status.name()));
    hot.push_back(key);
  endtask

  task automatic build_closed();
    tbl_status_e status;
    logic [3:0] chain;
    find_keys();

    // Z fuller than Y, so e lands in Y with room left in Z
    repeat (3) insert_class(CLASS_ZU);
    key_e = spare[CLASS_E][0];
    insert_class(CLASS_E);
    if (base_fill[1][bucket_y] != 1) fail("e not placed in Y");

    // The chain first, in an order that places a in X, d in V, c in W and b in Y
    insert_class(CLASS_XY);
    insert_class(CLASS_XV);
    insert_class(CLASS_WV);
    insert_class(CLASS_WV);
    insert_class(CLASS_WY);

    // Fill the four buckets evenly, then the stash
    while (base_fill[0][bucket_x] + base_fill[0][bucket_w] + base_fill[1][bucket_y] +
           base_fill[1][bucket_v] < 16) begin
      class_e best;
      best = CLASS_XY;
      for (int kind = CLASS_XY; kind <= CLASS_WV; kind++) begin
        if (base_room(class_e'(kind)) > base_room(best)) best = class_e'(kind);
      end
      insert_class(best);
    end
    repeat (4) insert_class(class_e'($urandom_range(CLASS_WV, CLASS_XY)));
    flip_and_sync();

    // The stored chain a in X, b in Y, c in W, d in V, and e in Y
    chain  = '0;
    slot_e = TotalSlots;
    for (int unsigned entry = 0; entry < 4; entry++) begin
      int unsigned slot;
      key_t key;
      slot = slot_of(0, bucket_x, entry);
      read_slot(slot, status);
      key = image_key[slot];
      if (ref_hash(1, key) == bucket_y) chain[0] = 1'b1;
      slot = slot_of(1, bucket_y, entry);
      read_slot(slot, status);
      key = image_key[slot];
      if (ref_hash(0, key) == bucket_w) chain[1] = 1'b1;
      if (key == key_e && image_bits[slot] == 2'b11) slot_e = slot;
      slot = slot_of(0, bucket_w, entry);
      read_slot(slot, status);
      key = image_key[slot];
      if (ref_hash(1, key) == bucket_v) chain[2] = 1'b1;
      slot = slot_of(1, bucket_v, entry);
      read_slot(slot, status);
      key = image_key[slot];
      if (ref_hash(0, key) == bucket_x) chain[3] = 1'b1;
      read_slot(RamSlots + entry, status);
      if (image_bits[RamSlots+entry] != 2'b11) fail("stash not full of active entries");
    end
    if (chain != '1 || slot_e == TotalSlots) fail("closed buckets lack the chain");
    full_scan();
  endtask

  // REVISIT CASE

  int unsigned revisit_ok = 0;
  int unsigned revisit_full = 0;
  int unsigned revisit_kicks = 0;

  task automatic revisit_case(int unsigned round);
    snapshot_t saved;
    tbl_status_e status;
    key_t new_key;
    int unsigned searches_before;
    reset_table();
    build_closed();
    presence_on = 1'b1;
    lkp_mode = (round % 2 == 0) ? LKP_DENSE : LKP_SLOT;

    // A full answer leaves the buckets as they were, so the next key walks them afresh
    status = ST_FULL;
    for (int unsigned attempt = 0; attempt < 3 && status == ST_FULL; attempt++) begin
      new_key = spare[CLASS_XV].pop_front();
      wait_cycles($urandom_range(16, 0));
      take_snapshot(saved);
      searches_before = searches;
      insert_fresh(new_key, random_result(), status);
      if (searches == searches_before) fail("the revisit insert never searched a path");
      if (status == ST_OK) begin
        revisit_ok++;
        hot.push_back(new_key);
        if (last_kicks > revisit_kicks) revisit_kicks = last_kicks;
      end else if (status == ST_FULL) begin
        revisit_full++;
        same_snapshot(saved, "a full insert");
      end else begin
        fail($sformatf("revisit insert status %s", status.name()));
      end
    end
    wait_cycles(2 * HashLat);
    full_scan();
    lkp_mode = LKP_OFF;
    presence_on = 1'b0;
  endtask

  // UNCORRECTABLE WORD ON THE PATH
  // e is poisoned, so every path that could succeed meets it in Y.

  task automatic poisoned_path_case();
    snapshot_t saved;
    tbl_status_e status;
    tbl_rsp_t reply;
    key_t new_key;
    code_t clean;
    int unsigned entry;
    int unsigned searches_before;
    int unsigned moves_before;
    int unsigned kick_before;
    reset_table();
    build_closed();
    new_key = spare[CLASS_XV].pop_front();
    entry   = slot_e % 4;
    clean   = get_word(1, entry, bucket_y);
    @(negedge clk);
    bad_slot[slot_e] = 1'b1;
    put_word(1, entry, bucket_y, clean ^ (code_t'(3) << $urandom_range(CodeW - 2, 0)));
    poison_on = 1'b1;
    poison_way = 1;
    poison_bucket = bucket_y;
    presence_skip = key_e;
    presence_on = 1'b1;
    lkp_mode = LKP_DENSE;
    take_snapshot(saved);
    searches_before = searches;
    moves_before = moves;
    kick_before = kick_reports;
    insert_fresh(new_key, random_result(), status);
    if (searches == searches_before) fail("the poisoned case never searched a path");
    if (kick_reports == kick_before) fail("the kick search did not report the uncorrectable word");
    if (status != ST_UE && status != ST_FULL) fail($sformatf("poisoned path: %s", status.name()));
    if (moves != moves_before) fail("moves ran on a poisoned path");
    same_snapshot(saved, "a poisoned path");
    $display("%s: poisoned path answered %s", Name, status.name());

    // Repair by hand, then the insert goes through
    lkp_mode = LKP_OFF;
    wait_cycles(2 * HashLat);
    put_word(1, entry, bucket_y, clean);
    wait_cycles(16);
    bad_slot.delete(slot_e);
    poison_on = 1'b0;
    lkp_mode  = LKP_DENSE;
    insert_fresh(new_key, random_result(), status);
    if (status != ST_OK && status != ST_FULL) fail($sformatf("repaired path: %s", status.name()));
    wait_cycles(2 * HashLat);
    full_scan();
    lkp_mode = LKP_OFF;
    presence_on = 1'b0;
  endtask

  // RESET IN MID-SEARCH

  // The reset comes a given number of cycles into the search, or into the
  // moves. A search that ends without moves is built again.
  task automatic reset_case(bit in_moves, int unsigned delay);
    longint unsigned start;
    longint unsigned waited;
    tbl_status_e status;
    key_t key;
    bit hit;
    hit = 1'b0;
    for (int unsigned attempt = 0; attempt < 16 && !hit; attempt++) begin
      reset_table();
      build_closed();
      lkp_mode = LKP_SLOT;
      @(negedge clk);
      start = cycle;
      waited = 0;
      u_host.issue(make_cmd(TBL_INSERT, spare[CLASS_XV].pop_front(), random_result()), Forever,
                   waited);
      while (!(in_moves ? dut.u_maint.u_cuckoo.write_grant : dut.u_maint.cuckoo_start) &&
             !rsp_valid) begin
        @(negedge clk);
        if (cycle - start > CmdTimeout) fail("no search to interrupt");
      end
      if (!rsp_valid) begin
        wait_cycles(delay);
        hit = !rsp_valid;
      end
    end
    if (!hit) fail("no insert ran long enough to be reset");
    $display("%s: reset %0d cycles into the %s, engine state %0d", Name, delay,
             in_moves ? "moves" : "search", int'(dut.u_maint.u_cuckoo.state_q));
    reset_table();

    // Empty again and usable
    lkp_mode = LKP_DENSE;
    for (int unsigned count = 0; count < 16; count++) begin
      key = random_key();
      if (base_place(key) < 0) fail("model table full");
      insert_fresh(key, random_result(), status);
      if (status != ST_OK) fail($sformatf("insert after reset: %s", status.name()));
    end
    wait_cycles(2 * HashLat);
    full_scan();
    lkp_mode = LKP_OFF;
  endtask

  // FILL
  // Fresh keys until ST_FULL comes back often, with the views flipped and
  // synced now and then so lookups of both epochs hit.

  task automatic fill_case();
    snapshot_t saved;
    tbl_status_e status;
    int base_first;
    int first_full;
    int unsigned fulls;
    int unsigned stored;
    int unsigned attempts;
    reset_table();
    lkp_mode = LKP_SLOT;
    track_paths = 1'b1;
    presence_on = 1'b1;
    base_first = -1;
    first_full = -1;
    fulls = 0;
    stored = 0;
    attempts = 0;
    while (fulls < FullTarget && stored < TotalSlots) begin
      key_t key;
      key = random_key();
      if (model_has(key)) continue;
      if (base_first < 0 && base_place(key) < 0) base_first = int'(base_entries);
      take_snapshot(saved);
      insert_fresh(key, random_result(), status);
      attempts++;
      if (status == ST_OK) begin
        stored++;
        if (stored % 64 == 0) flip_and_sync();
      end else if (status == ST_FULL) begin
        if (first_full < 0) first_full = int'(stored);
        if (stored < RatedEntries) fail($sformatf("full at %0d entries, below the rating", stored));
        same_snapshot(saved, "a full insert");
        check_full(key);
        fulls++;
      end else begin
        fail($sformatf("fill insert status %s", status.name()));
      end
      if (attempts > 4 * TotalSlots) fail("fill never ended");
    end
    if (base_first < 0) fail("the placement model never filled");
    if (first_full < 0) fail("table never reported full");
    if (first_full <= base_first) begin
      fail($sformatf(
           "first full at %0d entries, no later than %0d without moves", first_full, base_first));
    end
    $display("%s: first full without moves at %0d of %0d slots (%0d%%)", Name, base_first,
             TotalSlots, 100 * base_first / TotalSlots);
    $display("%s: first full with moves at %0d (%0d%%), %0d stored after %0d full answers (%0d%%)",
             Name, first_full, 100 * first_full / TotalSlots, stored, fulls,
             100 * stored / TotalSlots);
    wait_cycles(2 * HashLat);
    full_scan();
    track_paths = 1'b0;
    presence_on = 1'b0;
    lkp_mode = LKP_OFF;
  endtask
