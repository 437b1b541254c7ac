// One hashed table under kick-path inserts, with its view model and placement model.
module hash_cuckoo_env #(
    parameter wg_pkg::build_e Build   = wg_pkg::BUILD_SMALL,
    parameter int unsigned    KeyW    = 128,
    parameter int unsigned    ResW    = 8,
    parameter int unsigned    Buckets = 128,
    parameter bit             Label   = 1'b1,                 // two lookups a slot instead of one
    parameter int unsigned    Rounds  = 6,                    // revisit case repeats
    parameter string          Name    = "table"
) (
    input  logic clk,
    output logic done
);

  import wg_pkg::*;

  localparam int unsigned IndexW = $clog2(Buckets);
  localparam int unsigned WaySlots = Buckets * 4;
  localparam int unsigned RamSlots = 2 * WaySlots;
  localparam int unsigned TotalSlots = RamSlots + 4;
  localparam int unsigned RatedEntries = Buckets * 4;  // two full views of a quarter each
  localparam int unsigned WordW = KeyW + ResW + 4;  // {poison bits, view bits, result, key}
  localparam int unsigned CodeW = wg_secded_pkg::secded_code_bits(WordW);
  localparam longint unsigned CmdTimeout = 4000;
  localparam longint unsigned SyncTimeout = Buckets * 64 + 2000;
  localparam longint unsigned WindowTail = 8;
  localparam int unsigned FullTarget = 24;  // ST_FULL answers collected past the first

  typedef logic [KeyW-1:0] key_t;
  typedef logic [ResW-1:0] res_t;
  typedef logic [CodeW-1:0] code_t;
  typedef logic [IndexW-1:0] index_t;

  // DUT

  logic rst_n;
  logic epoch;
  logic lkp_valid;
  key_t lkp_key;
  logic lkp_epoch;
  logic res_valid;
  hash_res_t res;
  logic cmd_valid;
  logic cmd_ready;
  tbl_cmd_t cmd;
  logic rsp_valid;
  tbl_rsp_t rsp;
  logic init_done;
  logic ecc_corr;
  logic ecc_uncorr;

  wg_hash_table #(
      .Build  (Build),
      .KeyW   (KeyW),
      .ResW   (ResW),
      .Buckets(Buckets)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .epoch_i     (epoch),
      .lkp_valid_i (lkp_valid),
      .lkp_key_i   (lkp_key),
      .lkp_epoch_i (lkp_epoch),
      .res_valid_o (res_valid),
      .res_o       (res),
      .cmd_valid_i (cmd_valid),
      .cmd_ready_o (cmd_ready),
      .cmd_i       (cmd),
      .rsp_valid_o (rsp_valid),
      .rsp_o       (rsp),
      .init_done_o (init_done),
      .ecc_corr_o  (ecc_corr),
      .ecc_uncorr_o(ecc_uncorr)
  );

  // REPORTING

  longint unsigned cycle = 0;
  int unsigned checked_lookups = 0;
  int unsigned presence_checks = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    $display("TEST FAILED: %s: %s (cycle %0d)", Name, msg, cycle);
    $finish;
  endfunction

  // MODEL

  res_t view0[key_t];
  res_t view1[key_t];
  key_t pool[$];

  function automatic bit model_get(bit view, key_t key, output res_t result);
    result = '0;
    if (view && view1.exists(key)) begin
      result = view1[key];
      return 1'b1;
    end
    if (!view && view0.exists(key)) begin
      result = view0[key];
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void model_put(bit view, key_t key, res_t result);
    if (view) view1[key] = result;
    else view0[key] = result;
  endfunction

  function automatic bit model_has(key_t key);
    return view0.exists(key) || view1.exists(key);
  endfunction

  function automatic void model_clear();
    view0.delete();
    view1.delete();
    pool.delete();
  endfunction

  function automatic key_t random_key();
    logic [127:0] wide;
    wide = {$urandom, $urandom, $urandom, $urandom};
    return wide[KeyW-1:0];
  endfunction

  function automatic res_t random_result();
    logic [63:0] wide;
    wide = {$urandom, $urandom};
    return wide[ResW-1:0];
  endfunction

  // Reference H3 hash over the same constant matrix
  function automatic index_t ref_hash(int unsigned way, key_t key);
    index_t index;
    for (int unsigned row = 0; row < IndexW; row++) begin
      index[row] = ^(key & wg_hash_pkg::HashRows[way][row][KeyW-1:0]);
    end
    return index;
  endfunction

  // PLACEMENT MODEL
  // Bucket and stash fill of a table that never moves an entry, for the same
  // inserts. It stands for the table before kick paths were added.

  int unsigned base_fill[2][Buckets];
  int unsigned base_stash;
  int unsigned base_entries;

  function automatic void base_clear();
    foreach (base_fill[way, bucket]) base_fill[way][bucket] = 0;
    base_stash   = 0;
    base_entries = 0;
  endfunction

  // Free slot in the emptier bucket, then in the stash
  function automatic int base_place(key_t key);
    index_t bucket0;
    index_t bucket1;
    int unsigned free0;
    int unsigned free1;
    bucket0 = ref_hash(0, key);
    bucket1 = ref_hash(1, key);
    free0   = 4 - base_fill[0][bucket0];
    free1   = 4 - base_fill[1][bucket1];
    if (free1 > free0) begin
      base_fill[1][bucket1]++;
      base_entries++;
      return 1;
    end
    if (free0 != 0) begin
      base_fill[0][bucket0]++;
      base_entries++;
      return 0;
    end
    if (base_stash < 4) begin
      base_stash++;
      base_entries++;
      return 2;
    end
    return -1;
  endfunction

  // CHANGE WINDOW
  // A shadow lookup of the key under insert may see it before or after.

  key_t window_key;
  bit window_view;
  bit window_pre_hit;
  res_t window_pre_res;
  res_t window_post_res;
  longint unsigned window_closes = 0;

  // A shadow lookup during sync sees the old shadow entry or the active one
  longint unsigned sync_closes = 0;
  bit sync_view;

  // POISONED BUCKET
  // Lookups that read it report ue, whatever the key.

  bit poison_on = 1'b0;
  int unsigned poison_way;
  index_t poison_bucket;

  // LOOKUP DRIVER AND CHECKER

  typedef enum int {
    LKP_OFF,
    LKP_SLOT,
    LKP_DENSE
  } lkp_mode_e;

  typedef struct {
    key_t key;
    bit tag;
    longint unsigned issued;
  } lookup_t;

  lkp_mode_e lkp_mode = LKP_OFF;
  lookup_t pending[$];
  key_t hot[$];  // keys on or near a kick path

  function automatic bit outcome_ok(bit dut_hit, res_t dut_res, bit hit, res_t result);
    return (dut_hit == hit) && (!hit || dut_res == result);
  endfunction

  function automatic void check_lookup(lookup_t lookup);
    bit   hit;
    bit   exp_ue;
    res_t result;
    bit   dut_hit;
    res_t dut_res;
    dut_hit = res.hit;
    dut_res = res.result[ResW-1:0];
    exp_ue  = poison_on && ref_hash(poison_way, lookup.key) == poison_bucket;
    if (res.ue != exp_ue)
      fail($sformatf("lookup %0h ue %0b, expected %0b", lookup.key, res.ue, exp_ue));
    if (exp_ue) begin
      if (res.hit) fail("hit beside an uncorrectable word");
      return;
    end
    if (res.hit && RouteResW'(res.result[ResW-1:0]) != res.result) fail("result not zero-extended");
    hit = model_get(lookup.tag, lookup.key, result);
    if (outcome_ok(dut_hit, dut_res, hit, result)) return;
    if (cycle <= window_closes && lookup.key == window_key && lookup.tag == window_view) begin
      if (outcome_ok(dut_hit, dut_res, window_pre_hit, window_pre_res)) return;
      if (outcome_ok(dut_hit, dut_res, 1'b1, window_post_res)) return;
    end
    if (cycle <= sync_closes && lookup.tag == sync_view) begin
      hit = model_get(!sync_view, lookup.key, result);
      if (outcome_ok(dut_hit, dut_res, hit, result)) return;
    end
    fail($sformatf(
         "lookup key %0h tag %0b: hit %0b result %0h, model %0b %0h",
         lookup.key,
         lookup.tag,
         dut_hit,
         dut_res,
         hit,
         result
         ));
  endfunction

  function automatic key_t pick_key();
    int unsigned pick;
    pick = $urandom_range(9, 0);
    if (hot.size() != 0 && pick < 6) return hot[$urandom_range(hot.size()-1, 0)];
    if (pool.size() != 0 && pick < 9) return pool[$urandom_range(pool.size()-1, 0)];
    return random_key();
  endfunction

  function automatic void issue_lookup(key_t key, bit tag);
    lookup_t lookup;
    lookup.key = key;
    lookup.tag = tag;
    lookup.issued = cycle;
    pending.push_back(lookup);
    lkp_valid = 1'b1;
    lkp_key   = key;
    lkp_epoch = tag;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      pending.delete();
      lkp_valid = 1'b0;
    end else begin
      if (pending.size() != 0 && pending[0].issued + longint'(HashLat) < cycle)
        fail("lookup result missing");
      if (res_valid) begin
        if (pending.size() == 0) fail("result without a lookup");
        else if (pending[0].issued + longint'(HashLat) != cycle) fail("lookup latency wrong");
        else begin
          check_lookup(pending.pop_front());
          checked_lookups++;
        end
      end
      lkp_valid = 1'b0;
      if (init_done) begin
        case (lkp_mode)
          LKP_SLOT: begin
            if (int'(cycle % SlotCycles) == OfsHashDst ||
                (Label && int'(cycle % SlotCycles) == OfsHashSrc)) begin
              issue_lookup(pick_key(), 1'($urandom));
            end
          end
          // Three cycles in four, so maintenance runs on what is left. During
          // a move half of them look for the entry being moved.
          LKP_DENSE: begin
            if ($urandom_range(3, 0) != 0) begin
              if (in_move() && $urandom_range(1, 0) == 0) issue_lookup(move_key(), 1'($urandom));
              else issue_lookup(pick_key(), 1'($urandom));
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // RAM ACCESS
  // Code words are read in the RAM's own array. The data sits below the check bits.

  function automatic code_t get_word(int unsigned way, int unsigned entry, int unsigned addr);
    case ({
      way[0], entry[1:0]
    })
      3'd0: return dut.gen_way[0].gen_col[0].u_ram.u_ram.mem[addr];
      3'd1: return dut.gen_way[0].gen_col[1].u_ram.u_ram.mem[addr];
      3'd2: return dut.gen_way[0].gen_col[2].u_ram.u_ram.mem[addr];
      3'd3: return dut.gen_way[0].gen_col[3].u_ram.u_ram.mem[addr];
      3'd4: return dut.gen_way[1].gen_col[0].u_ram.u_ram.mem[addr];
      3'd5: return dut.gen_way[1].gen_col[1].u_ram.u_ram.mem[addr];
      3'd6: return dut.gen_way[1].gen_col[2].u_ram.u_ram.mem[addr];
      default: return dut.gen_way[1].gen_col[3].u_ram.u_ram.mem[addr];
    endcase
  endfunction

  task automatic put_word(int unsigned way, int unsigned entry, int unsigned addr, code_t word);
    case ({
      way[0], entry[1:0]
    })
      3'd0: dut.gen_way[0].gen_col[0].u_ram.u_ram.mem[addr] = word;
      3'd1: dut.gen_way[0].gen_col[1].u_ram.u_ram.mem[addr] = word;
      3'd2: dut.gen_way[0].gen_col[2].u_ram.u_ram.mem[addr] = word;
      3'd3: dut.gen_way[0].gen_col[3].u_ram.u_ram.mem[addr] = word;
      3'd4: dut.gen_way[1].gen_col[0].u_ram.u_ram.mem[addr] = word;
      3'd5: dut.gen_way[1].gen_col[1].u_ram.u_ram.mem[addr] = word;
      3'd6: dut.gen_way[1].gen_col[2].u_ram.u_ram.mem[addr] = word;
      default: dut.gen_way[1].gen_col[3].u_ram.u_ram.mem[addr] = word;
    endcase
  endtask

  function automatic logic [WordW-1:0] stash_word(int unsigned entry);
    return dut.u_maint.stash_data[entry];
  endfunction

  // Whole table as stored, to show that a command changed nothing
  typedef struct {
    code_t ram[2][4][Buckets];
    logic [WordW-1:0] stash[4];
  } snapshot_t;

  function automatic void take_snapshot(output snapshot_t snap);
    for (int unsigned way = 0; way < 2; way++) begin
      for (int unsigned entry = 0; entry < 4; entry++) begin
        for (int unsigned addr = 0; addr < Buckets; addr++) begin
          snap.ram[way][entry][addr] = get_word(way, entry, addr);
        end
      end
    end
    for (int unsigned entry = 0; entry < 4; entry++) snap.stash[entry] = stash_word(entry);
  endfunction

  function automatic void same_snapshot(snapshot_t saved, string what);
    snapshot_t after;
    take_snapshot(after);
    for (int unsigned way = 0; way < 2; way++) begin
      for (int unsigned entry = 0; entry < 4; entry++) begin
        for (int unsigned addr = 0; addr < Buckets; addr++) begin
          if (after.ram[way][entry][addr] != saved.ram[way][entry][addr]) begin
            fail($sformatf("%s changed way %0d bucket %0d entry %0d", what, way, addr, entry));
          end
        end
      end
    end
    for (int unsigned entry = 0; entry < 4; entry++) begin
      if (after.stash[entry] != saved.stash[entry]) fail($sformatf("%s changed the stash", what));
    end
  endfunction

  // PRESENCE CHECK
  // After every clock edge each hot key of the model sits exactly once among
  // its two buckets and the stash, as stored, or twice while its move clears
  // the old place.

  bit   presence_on = 1'b0;
  key_t presence_skip;  // poisoned entry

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

  localparam int unsigned MoveRead = 4;
  localparam int unsigned MoveClear = 8;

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

  // HOST DRIVER

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic send(input tbl_cmd_t request, input longint unsigned timeout,
                      output tbl_rsp_t reply);
    longint unsigned start;
    @(negedge clk);
    cmd_valid = 1'b1;
    cmd = request;
    start = cycle;
    while (!cmd_ready) begin
      @(negedge clk);
      if (cycle - start > timeout) fail("command never accepted");
    end
    @(negedge clk);
    cmd_valid = 1'b0;
    cmd = '0;
    while (!rsp_valid) begin
      @(negedge clk);
      if (cycle - start > timeout) fail($sformatf("no response to op %s", request.op.name()));
    end
    reply = rsp;
  endtask

  function automatic tbl_cmd_t make_cmd(tbl_op_e op, key_t key, res_t result);
    tbl_cmd_t request;
    request = '0;
    request.op = op;
    request.data[KeyW-1:0] = key;
    request.data[128+:ResW] = result;
    return request;
  endfunction

  // A fresh key goes into the shadow view only
  task automatic do_insert(key_t key, res_t result, output tbl_status_e status);
    tbl_rsp_t reply;
    if (model_has(key)) fail("insert helper takes fresh keys only");
    window_key = key;
    window_view = !epoch;
    window_pre_hit = 1'b0;
    window_pre_res = '0;
    window_post_res = result;
    window_closes = 64'hFFFF_FFFF_FFFF_FFFF;
    send(make_cmd(TBL_INSERT, key, result), CmdTimeout, reply);
    status = reply.status;
    if (status == ST_OK) begin
      model_put(!epoch, key, result);
      pool.push_back(key);
    end
    window_closes = cycle + WindowTail;
  endtask

  // Flip the views and copy the new active view into the shadow
  task automatic flip_and_sync();
    tbl_rsp_t reply;
    @(negedge clk);
    epoch = !epoch;
    sync_view = !epoch;
    sync_closes = 64'hFFFF_FFFF_FFFF_FFFF;
    send(make_cmd(TBL_SYNC, '0, '0), SyncTimeout, reply);
    if (reply.status != ST_OK) fail($sformatf("sync status %s", reply.status.name()));
    if (epoch) view0 = view1;
    else view1 = view0;
    sync_closes = cycle + WindowTail;
  endtask

  task automatic reset_table();
    lkp_mode = LKP_OFF;
    presence_on = 1'b0;
    poison_on = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    wait_cycles(3);
    if (cmd_ready || rsp_valid || res_valid) fail("outputs active in reset");
    rst_n = 1'b1;
    model_clear();
    base_clear();
    hot.delete();
    wait_init();
  endtask

  task automatic wait_init();
    longint unsigned start;
    start = cycle;
    while (!init_done) begin
      @(negedge clk);
      if (cycle - start > Buckets * 4 + 100) fail("init never done");
    end
  endtask

  // SLOT READS

  key_t image_key[TotalSlots];
  res_t image_res[TotalSlots];
  logic [1:0] image_bits[TotalSlots];

  task automatic read_slot(int unsigned slot, output tbl_status_e status);
    tbl_rsp_t reply;
    tbl_cmd_t request;
    request = '0;
    request.op = TBL_READ;
    request.index = CmdIndexW'(slot);
    send(request, CmdTimeout, reply);
    status = reply.status;
    if (status != ST_OK) return;
    image_key[slot]  = reply.data[KeyW-1:0];
    image_res[slot]  = reply.data[128+:ResW];
    image_bits[slot] = reply.data[192+:2];
  endtask

  function automatic int unsigned slot_of(int unsigned way, index_t bucket, int unsigned entry);
    return way * WaySlots + 4 * int'(bucket) + entry;
  endfunction

  // The table holds exactly the entries of the two views, each in its own buckets
  task automatic full_scan();
    tbl_status_e status;
    int unsigned found  [key_t];
    int unsigned used;
    used = 0;
    for (int unsigned slot = 0; slot < TotalSlots; slot++) begin
      read_slot(slot, status);
      if (status != ST_OK) fail($sformatf("scan slot %0d status %s", slot, status.name()));
      if (image_bits[slot] != 2'b00) begin
        key_t key;
        key = image_key[slot];
        used++;
        if (found.exists(key)) fail($sformatf("key %0h stored twice", key));
        found[key] = slot;
        if (slot < RamSlots && ref_hash(
                slot / WaySlots, key
            ) != index_t'((slot % WaySlots) / 4)) begin
          fail($sformatf("key %0h off its bucket in slot %0d", key, slot));
        end
        for (int unsigned view = 0; view < 2; view++) begin
          bit   hit;
          res_t result;
          hit = model_get(view[0], key, result);
          if (hit != image_bits[slot][view] || (hit && result != image_res[slot])) begin
            fail($sformatf("key %0h view %0d differs from the model in slot %0d", key, view, slot));
          end
        end
      end
    end
    foreach (view0[key]) if (!found.exists(key)) fail($sformatf("key %0h lost", key));
    foreach (view1[key]) if (!found.exists(key)) fail($sformatf("key %0h lost", key));
  endtask

  // A full answer is right only if every slot the key could take is in use
  task automatic check_full(key_t key);
    tbl_status_e status;
    for (int unsigned entry = 0; entry < 4; entry++) begin
      for (int unsigned way = 0; way < 2; way++) begin
        int unsigned slot;
        slot = slot_of(way, ref_hash(way, key), entry);
        read_slot(slot, status);
        if (status != ST_OK || image_bits[slot] == 2'b00)
          fail($sformatf("full with slot %0d free", slot));
      end
      read_slot(RamSlots + entry, status);
      if (image_bits[RamSlots+entry] == 2'b00) fail("full with a free stash entry");
    end
  endtask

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
    do_insert(key, random_result(), status);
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
      do_insert(new_key, random_result(), status);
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
    reset_table();
    build_closed();
    new_key = spare[CLASS_XV].pop_front();
    entry   = slot_e % 4;
    clean   = get_word(1, entry, bucket_y);
    @(negedge clk);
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
    do_insert(new_key, random_result(), status);
    if (searches == searches_before) fail("the poisoned case never searched a path");
    if (status != ST_UE && status != ST_FULL) fail($sformatf("poisoned path: %s", status.name()));
    if (moves != moves_before) fail("moves ran on a poisoned path");
    same_snapshot(saved, "a poisoned path");
    $display("%s: poisoned path answered %s", Name, status.name());

    // Repair by hand, then the insert goes through
    lkp_mode = LKP_OFF;
    wait_cycles(2 * HashLat);
    put_word(1, entry, bucket_y, clean);
    poison_on = 1'b0;
    lkp_mode  = LKP_DENSE;
    do_insert(new_key, random_result(), status);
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
    tbl_status_e status;
    key_t key;
    bit hit;
    hit = 1'b0;
    for (int unsigned attempt = 0; attempt < 16 && !hit; attempt++) begin
      reset_table();
      build_closed();
      lkp_mode = LKP_SLOT;
      @(negedge clk);
      cmd_valid = 1'b1;
      cmd = make_cmd(TBL_INSERT, spare[CLASS_XV].pop_front(), random_result());
      start = cycle;
      while (!cmd_ready) @(negedge clk);
      @(negedge clk);
      cmd_valid = 1'b0;
      cmd = '0;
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
      do_insert(key, random_result(), status);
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
      do_insert(key, random_result(), status);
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

  // SEQUENCE

  initial begin
    done = 1'b0;
    rst_n = 1'b0;
    epoch = 1'b0;
    lkp_valid = 1'b0;
    lkp_key = '0;
    lkp_epoch = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    wait_cycles(3);
    build_flip_keys();
    for (int unsigned round = 0; round < Rounds; round++) revisit_case(round);
    $display(
        "%s: revisit case %0d inserted (longest path %0d kicks), %0d full, %0d own-path meetings",
        Name, revisit_ok, revisit_kicks, revisit_full, path_met);
    if (path_met == 0) fail("no search met its own path");
    if (revisit_ok == 0) fail("no revisit round found a path");
    poisoned_path_case();
    reset_case(1'b0, 1 + $urandom_range(12, 0));
    reset_case(1'b1, $urandom_range(3, 0));
    fill_case();
    wait_cycles(2 * HashLat);
    if (pending.size() != 0) fail("lookups left without result");
    foreach (move_cover[state]) begin
      if (move_cover[state] == 0) fail($sformatf("no lookup of a moved key in move state %0d", state));
    end
    if (stash_beside_move == 0) fail("no lookup of a stash key beside a move");
    $display("%s: moved-key lookups by move state %p, %0d saw two copies, %0d stash keys beside moves",
             Name, move_cover, copies_seen, stash_beside_move);
    $display("%s: %0d lookups checked, %0d presence checks, %0d searches, %0d moves", Name,
             checked_lookups, presence_checks, searches, moves);
    done = 1'b1;
  end

endmodule
