  // ECC CHECKS

  task automatic ecc_single_lookup();
    int slot;
    int unsigned way;
    int unsigned entry;
    int unsigned addr;
    code_t clean;
    code_t flipped;
    longint unsigned start;
    slot = pick_active_slot();
    if (slot < 0) fail("no active entry for the ECC check");
    way   = slot / WaySlots;
    entry = slot % 4;
    addr  = (slot % WaySlots) / 4;
    clean = get_word(way, entry, addr);
    @(negedge clk);
    flipped = clean ^ random_flips(1);
    put_word(way, entry, addr, flipped);
    directed_lookup_start(image_key[slot], epoch, 1'b1, image_res[slot], 1'b0);
    // Scrub may get there first, so the pulse is expected only if the RAM read
    // two cycles later still finds the flipped word.
    wait_cycles(2);
    pending[$].exp_corr = get_word(way, entry, addr) == flipped;
    wait_cycles(HashLat);
    start = cycle;
    while (get_word(
        way, entry, addr
    ) != clean) begin
      @(negedge clk);
      if (cycle - start > ScrubTimeout) fail("scrub left a single-bit error");
    end
  endtask

  task automatic ecc_scrub_count();
    localparam int unsigned Errors = 3;
    int unsigned addr[Errors];
    int unsigned way[Errors];
    int unsigned entry[Errors];
    code_t clean[Errors];
    int unsigned corr_before;
    longint unsigned start;
    bit restored;
    for (int unsigned error = 0; error < Errors; error++) begin
      addr[error]  = (Buckets / Errors) * error + $urandom_range(Buckets / Errors - 1, 0);
      way[error]   = $urandom_range(1, 0);
      entry[error] = $urandom_range(3, 0);
    end
    @(negedge clk);
    corr_before = corr_count;
    for (int unsigned error = 0; error < Errors; error++) begin
      clean[error] = get_word(way[error], entry[error], addr[error]);
      put_word(way[error], entry[error], addr[error], clean[error] ^ random_flips(1));
    end
    start = cycle;
    do begin
      @(negedge clk);
      if (cycle - start > ScrubTimeout) fail("scrub left a single-bit error");
      restored = 1'b1;
      for (int unsigned error = 0; error < Errors; error++) begin
        if (get_word(way[error], entry[error], addr[error]) != clean[error]) restored = 1'b0;
      end
    end while (!restored);
    wait_cycles(Buckets * 8);
    if (corr_count - corr_before != Errors) begin
      fail($sformatf(
           "scrub counted %0d corrections for %0d errors", corr_count - corr_before, Errors));
    end
  endtask

  task automatic ecc_double();
    int slot;
    int unsigned way;
    int unsigned entry;
    int unsigned addr;
    code_t clean;
    code_t poisoned;
    int unsigned uncorr_before;
    int unsigned reports_before;
    longint unsigned start;
    key_t other;
    tbl_status_e status;
    tbl_rsp_t reply;
    tbl_cmd_t request;
    res_t result;

    do_sync();
    slot = pick_active_slot();
    if (slot < 0) fail("no active entry for the ECC check");
    way   = slot / WaySlots;
    entry = slot % 4;
    addr  = (slot % WaySlots) / 4;

    // Leave the entry active-only, so the sync below has a reason to write it
    do_delete(image_key[slot]);
    clean = get_word(way, entry, addr);
    @(negedge clk);
    poisoned = clean ^ random_flips(2);
    bad_slot[slot] = 1'b1;
    put_word(way, entry, addr, poisoned);
    uncorr_before = uncorr_count;

    // Lookups in both views that read the word
    directed_lookup(image_key[slot], epoch, 1'b0, '0, 1'b1);
    directed_lookup(image_key[slot], !epoch, 1'b0, '0, 1'b1);
    do other = random_key(); while (ref_hash(way, other) != IndexW'(addr) || pool_has(other));
    directed_lookup(other, 1'($urandom), 1'b0, '0, 1'b1);
    do
      other = random_key();
    while (ref_hash(
        0, other
    ) == IndexW'(addr) || ref_hash(
        1, other
    ) == IndexW'(addr) || pool_has(
        other
    ));
    directed_lookup(other, epoch, 1'b0, '0, 1'b0);

    // Scrub passes and a sync leave the word as it is
    start = cycle;
    while (uncorr_count < uncorr_before + 6) begin
      @(negedge clk);
      if (cycle - start > 3 * ScrubTimeout) fail("scrub never reported the uncorrectable word");
    end
    if (get_word(way, entry, addr) != poisoned) fail("scrub rewrote an uncorrectable word");
    if (reports_of(slot) == 0) fail("scrub never reported the uncorrectable slot");
    reports_before = reports_of(slot);
    do_sync();
    if (reports_of(slot) < reports_before + 2) fail("sync did not report the slot in both walks");
    if (get_word(way, entry, addr) != poisoned) fail("sync rewrote an uncorrectable word");

    // Commands that meet the word
    // Scrub may report between the commands, so each command is checked for one report at least
    reports_before = reports_of(slot);
    read_slot(slot, status);
    if (status != ST_UE) fail($sformatf("read of a poisoned slot: %s", status.name()));
    if (reports_of(slot) == reports_before) fail("read did not report the slot");
    do other = random_key(); while (ref_hash(way, other) != IndexW'(addr) || pool_has(other));
    send(make_cmd(TBL_INSERT, other, '1), CmdTimeout, reply);
    if (reply.status != ST_UE)
      fail($sformatf("insert beside a poisoned word: %s", reply.status.name()));
    request = make_cmd(TBL_FIND, image_key[slot], '0);
    request.view = epoch;
    send(request, CmdTimeout, reply);
    if (reply.status != ST_UE) fail($sformatf("find of a poisoned key: %s", reply.status.name()));
    if (get_word(way, entry, addr) != poisoned) fail("a command rewrote an uncorrectable word");

    // Repair by hand and confirm
    @(negedge clk);
    put_word(way, entry, addr, clean);
    wait_cycles(8);
    bad_slot.delete(slot);
    directed_lookup(image_key[slot], epoch, 1'b1, image_res[slot], 1'b0);
    if (!model_get(epoch, image_key[slot], result) || result != image_res[slot]) begin
      fail("image and model disagree");
    end

    // The repaired word missed the last sync, so sync once more
    do_sync();
  endtask

  // A single-bit error in a stash entry is corrected on every read, counted,
  // and written back by scrub. A double-bit error makes every lookup and
  // every command that needs the stash see an uncorrectable word, and scrub
  // and SYNC leave it as it is.
  task automatic ecc_stash();
    stash_codes_t clean;
    stash_codes_t flipped;
    stash_codes_t poisoned;
    int unsigned entry;
    int unsigned corr_before;
    int unsigned uncorr_before;
    longint unsigned start;
    tbl_status_e status;
    tbl_rsp_t reply;
    tbl_cmd_t request;
    key_t other;
    bit used;

    do_sync();
    entry = $urandom_range(3, 0);
    read_slot(RamSlots + entry, status);
    if (status != ST_OK) fail($sformatf("stash read before the flip: %s", status.name()));
    used  = image_bits[RamSlots+entry][epoch];
    clean = get_stash();

    // Single-bit error
    @(negedge clk);
    corr_before = corr_count;
    flip_stash(entry, 1);
    flipped = get_stash();
    if (used) begin
      directed_lookup_start(image_key[RamSlots+entry], epoch, 1'b1, image_res[RamSlots+entry], 1'b0);
      // Scrub may correct the entry first, as in the RAM check above
      wait_cycles(2);
      pending[$].exp_corr = get_stash() == flipped;
      wait_cycles(HashLat);
    end
    read_slot(RamSlots + entry, status);
    if (status != ST_OK) fail($sformatf("corrected stash read: %s", status.name()));
    start = cycle;
    while (get_stash() != clean) begin
      @(negedge clk);
      if (cycle - start > ScrubTimeout) fail("scrub left a single-bit error in the stash");
    end
    if (corr_count == corr_before) fail("stash correction not counted");

    // Double-bit error
    @(negedge clk);
    bad_slot[RamSlots+entry] = 1'b1;
    flip_stash(entry, 2);
    poisoned = get_stash();
    uncorr_before = uncorr_count;
    do other = random_key(); while (pool_has(other));
    directed_lookup(other, epoch, 1'b0, '0, 1'b1);
    directed_lookup(other, !epoch, 1'b0, '0, 1'b1);
    if (used) directed_lookup(image_key[RamSlots+entry], epoch, 1'b0, '0, 1'b1);
    read_slot(RamSlots + entry, status);
    if (status != ST_UE) fail($sformatf("read of a poisoned stash entry: %s", status.name()));
    send(make_cmd(TBL_INSERT, other, '1), CmdTimeout, reply);
    if (reply.status != ST_UE)
      fail($sformatf("insert beside a poisoned stash entry: %s", reply.status.name()));
    request = make_cmd(TBL_FIND, other, '0);
    request.view = epoch;
    send(request, CmdTimeout, reply);
    if (reply.status != ST_UE) fail($sformatf("find beside a poisoned stash: %s", reply.status.name()));
    start = cycle;
    while (uncorr_count < uncorr_before + 6) begin
      @(negedge clk);
      if (cycle - start > 3 * ScrubTimeout) fail("scrub never reported the poisoned stash entry");
    end
    do_sync();
    if (get_stash() != poisoned) fail("scrub, sync or a command rewrote a poisoned stash entry");

    if (reports_of(RamSlots + entry) == 0) fail("the poisoned stash entry was never reported");

    // Repair with the entry's own content. Every lookup reads the stash, so
    // every lookup of the active view sees the mark until the flip.
    send_repair(RamSlots + entry, image_key[RamSlots+entry], image_res[RamSlots+entry], used,
                status);
    if (status != ST_OK) fail($sformatf("stash repair: %s", status.name()));
    bad_slot.delete(RamSlots + entry);
    ue_by_poison = 1'b1;
    directed_lookup(other, epoch, 1'b0, '0, 1'b1);
    directed_lookup(other, !epoch, 1'b0, '0, 1'b0);
    if (used) directed_lookup(image_key[RamSlots+entry], !epoch, 1'b1, image_res[RamSlots+entry], 1'b0);
    @(negedge clk);
    epoch = !epoch;
    if (used) directed_lookup(image_key[RamSlots+entry], epoch, 1'b1, image_res[RamSlots+entry], 1'b0);
    directed_lookup(other, !epoch, 1'b0, '0, 1'b1);
    do_sync();
    directed_lookup(other, !epoch, 1'b0, '0, 1'b0);
    ue_by_poison = 1'b0;
    full_scan();
  endtask

  // REPAIR
  // An uncorrectable word is repaired with a new result for its key. The
  // active view keeps reading it as uncorrectable, the shadow view sees the
  // new result, and only the flip hands it to the active view. SYNC after
  // the flip clears the mark.

  task automatic send_repair(int unsigned slot, key_t key, res_t result, bit shadow_bit,
                             output tbl_status_e status);
    tbl_rsp_t reply;
    tbl_cmd_t request;
    request = make_cmd(TBL_REPAIR, key, result);
    request.index = CmdIndexW'(slot);
    request.data[192+!epoch] = shadow_bit;
    send(request, CmdTimeout, reply);
    status = reply.status;
  endtask

  task automatic repair_case();
    int slot;
    int good_slot;
    int unsigned way;
    int unsigned entry;
    int unsigned addr;
    code_t clean;
    code_t good_word;
    key_t key;
    key_t other;
    res_t old_res;
    res_t new_res;
    tbl_status_e status;
    tbl_rsp_t reply;
    tbl_cmd_t request;

    do_sync();
    full_scan();
    slot = pick_active_slot();
    if (slot < 0) fail("no active entry for the repair");
    way = slot / WaySlots;
    entry = slot % 4;
    addr = (slot % WaySlots) / 4;
    key = image_key[slot];
    old_res = image_res[slot];
    do new_res = random_result(); while (new_res == old_res || (Label && new_res == '0));

    // A good word is refused and left as it is
    do good_slot = pick_active_slot(); while (good_slot == slot);
    good_word = get_word(good_slot / WaySlots, good_slot % 4, (good_slot % WaySlots) / 4);
    send_repair(good_slot, image_key[good_slot], image_res[good_slot], 1'b1, status);
    if (status != ST_PROTECT) fail($sformatf("repair of a good word: %s", status.name()));
    if (get_word(good_slot / WaySlots, good_slot % 4, (good_slot % WaySlots) / 4) != good_word)
      fail("a refused repair changed the word");

    // Poison, then repair with a new result
    clean = get_word(way, entry, addr);
    @(negedge clk);
    bad_slot[slot] = 1'b1;
    put_word(way, entry, addr, clean ^ random_flips(2));
    read_slot(slot, status);
    if (status != ST_UE) fail($sformatf("read before the repair: %s", status.name()));
    ue_by_poison = 1'b1;

    // A key its lookups would never find there, or one the shadow holds elsewhere
    do other = random_key(); while (ref_hash(way, other) == IndexW'(addr));
    send_repair(slot, other, new_res, 1'b1, status);
    if (status != ST_BAD_INDEX) fail($sformatf("repair with a misplaced key: %s", status.name()));
    for (int unsigned neighbour = 0; neighbour < 4; neighbour++) begin
      int unsigned near;
      near = slot - entry + neighbour;
      if (neighbour != entry && image_bits[near][!epoch]) begin
        send_repair(slot, image_key[near], new_res, 1'b1, status);
        if (status != ST_BAD_INDEX) fail($sformatf("repair with a stored key: %s", status.name()));
      end
    end
    read_slot(slot, status);
    if (status != ST_UE) fail($sformatf("a refused repair wrote the word: %s", status.name()));

    send_repair(slot, key, new_res, 1'b1, status);
    if (status != ST_OK) fail($sformatf("repair: %s", status.name()));
    bad_slot.delete(slot);
    read_slot(slot, status);
    if (status != ST_OK || image_key[slot] != key || image_res[slot] != new_res ||
        image_bits[slot][!epoch] != 1'b1 || image_bits[slot][epoch] != 1'b0 ||
        image_poison[slot] != (2'b01 << epoch)) begin
      fail($sformatf("repaired word read %s bits %b poison %b", status.name(), image_bits[slot],
                     image_poison[slot]));
    end
    view0.delete(key);
    view1.delete(key);
    model_put(!epoch, key, new_res);

    // Active view still uncorrectable, the shadow sees the repair
    directed_lookup(key, epoch, 1'b0, '0, 1'b1);
    directed_lookup(key, !epoch, 1'b1, new_res, 1'b0);
    do other = random_key(); while (ref_hash(way, other) != IndexW'(addr) || pool_has(other));
    directed_lookup(other, epoch, 1'b0, '0, 1'b1);
    request = make_cmd(TBL_FIND, key, '0);
    request.view = epoch;
    send(request, CmdTimeout, reply);
    if (reply.status != ST_UE) fail($sformatf("active find of a repaired key: %s", reply.status.name()));
    request.view = !epoch;
    send(request, CmdTimeout, reply);
    if (reply.status != ST_OK || reply.data[128+:ResW] != new_res)
      fail($sformatf("shadow find of a repaired key: %s", reply.status.name()));

    // Scrub and SYNC before the flip keep the mark
    wait_cycles(Buckets * 8);
    send(make_cmd(TBL_SYNC, '0, '0), SyncTimeout, reply);
    if (reply.status != ST_OK) fail("sync with a repaired word");
    if (epoch) view0 = view1;
    else view1 = view0;
    model_put(!epoch, key, new_res);
    view0.delete(key);
    view1.delete(key);
    model_put(!epoch, key, new_res);
    read_slot(slot, status);
    if (status != ST_OK || image_poison[slot] != (2'b01 << epoch) || image_res[slot] != new_res ||
        image_bits[slot] != (2'b01 << !epoch)) begin
      fail("scrub or sync changed a word poisoned for the active view");
    end
    directed_lookup(key, epoch, 1'b0, '0, 1'b1);

    // The walk of the shadow view covers the repaired entry
    check_walk(1'b0);

    // The flip makes the repair active, and the old view is marked now
    @(negedge clk);
    epoch = !epoch;
    directed_lookup(key, epoch, 1'b1, new_res, 1'b0);
    directed_lookup(key, !epoch, 1'b0, '0, 1'b1);
    check_walk(1'b1);

    // SYNC in the later shadow view clears the mark
    do_sync();
    read_slot(slot, status);
    if (status != ST_OK || image_poison[slot] != 2'b00 || image_bits[slot] != 2'b11)
      fail($sformatf("sync after the flip left bits %b poison %b", image_bits[slot],
                     image_poison[slot]));
    directed_lookup(key, epoch, 1'b1, new_res, 1'b0);
    directed_lookup(key, !epoch, 1'b1, new_res, 1'b0);
    check_walk(1'b0);
    ue_by_poison = 1'b0;
    full_scan();
  endtask

  // RANDOM COMMANDS

  task automatic random_ops(int unsigned count, int unsigned pool_limit);
    for (int unsigned op = 0; op < count; op++) begin
      int unsigned pick;
      key_t key;
      pick = $urandom_range(99, 0);
      key = (pool.size() != 0 && (pool.size() >= pool_limit || $urandom_range(1, 0) == 1)) ?
          pool[$urandom_range(pool.size()-1, 0)] : random_key();
      if (pick < 45) begin
        res_t result;
        // Reuse a stored result now and then, to reach the merge and no-change cases
        if (!($urandom_range(1, 0) == 1 && model_get(1'($urandom), key, result))) begin
          result = random_result();
        end
        do_insert(key, result);
      end else if (pick < 65) begin
        do_delete(key);
      end else if (pick < 80) begin
        do_find(key, 1'($urandom));
      end else if (pick < 92) begin
        tbl_status_e status;
        read_slot($urandom_range(TotalSlots + 3, 0), status);
      end else if (pick < 94) begin
        do_sync();
      end else begin
        // Flip between commands, as the epoch controller does
        @(negedge clk);
        epoch = !epoch;
        if ($test$plusargs("verbose")) $display("%s: %0d epoch %0b", Name, cycle, epoch);
      end
    end
  endtask

  task automatic fill();
    int unsigned inserted;
    int unsigned full_before;
    full_before = full_seen;
    inserted = 0;
    while (full_seen == full_before) begin
      do_insert(random_key(), random_result());
      inserted++;
      if (inserted > TotalSlots + 1) fail("table never reported full");
    end
    $display("%s: first full after %0d fresh inserts", Name, inserted);
  endtask
