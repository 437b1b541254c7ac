// One hashed table with its view model, host and lookup drivers, and the cases of its unit tests.
module hash_env #(
    parameter wg_pkg::build_e Build     = wg_pkg::BUILD_SMALL,
    parameter int unsigned    KeyW      = 128,
    parameter int unsigned    ResW      = 8,
    parameter int unsigned    Buckets   = 128,
    parameter bit             Label     = 1'b1,                 // two lookups a slot instead of one
    parameter bit             KickCases = 1'b0,                 // kick-path cases instead of the table cases
    parameter bit             FullCases = 1'b0,                 // full rated views instead of the other cases
    parameter int unsigned    RatedSet  = 0,                    // keys of one rated policy, 0 for two a bucket
    parameter int unsigned    RandomOps = 1000,
    parameter bit             DoFill    = 1'b1,
    parameter int unsigned    Rounds    = 6,                    // revisit case repeats
    parameter string          Name      = "table"
) (
    input  logic clk,
    output logic done
);

  import wg_pkg::*;

  localparam int unsigned IndexW = $clog2(Buckets);
  localparam int unsigned WaySlots = Buckets * 4;
  localparam int unsigned RamSlots = 2 * WaySlots;
  localparam int unsigned TotalSlots = RamSlots + 4;
  localparam int unsigned WordW = KeyW + ResW + 4;  // {poison bits, view bits, result, key}
  localparam int unsigned CodeW = wg_secded_pkg::secded_code_bits(WordW);
  localparam int unsigned StashCodeW = wg_secded_pkg::secded_code_bits(WordW);
  localparam longint unsigned CmdTimeout = 4000;
  localparam longint unsigned SyncTimeout = Buckets * 64 + 2000;
  localparam longint unsigned ScrubTimeout = Buckets * 64 + 2000;
  localparam int unsigned RatedEntries = Buckets * 4;  // two full views of a quarter each
  localparam int unsigned FullTarget = 24;  // ST_FULL answers collected past the first

  typedef logic [KeyW-1:0] key_t;
  typedef logic [ResW-1:0] res_t;
  typedef logic [CodeW-1:0] code_t;
  typedef logic [IndexW-1:0] index_t;
  typedef logic [3:0][StashCodeW-1:0] stash_codes_t;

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
  logic ue_evt_valid;
  ue_loc_t ue_evt;
  logic walk_start = 1'b0;
  logic walk_done;
  logic [CrcW-1:0] walk_crc;
  logic walk_ue;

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
      .walk_start_i  (walk_start),
      .walk_done_o   (walk_done),
      .walk_crc_o    (walk_crc),
      .walk_ue_o     (walk_ue),
      .ecc_corr_o    (ecc_corr),
      .ecc_uncorr_o  (ecc_uncorr),
      .ue_evt_valid_o(ue_evt_valid),
      .ue_evt_o      (ue_evt)
  );

  // REPORTING

  longint unsigned cycle = 0;
  int unsigned checked_lookups = 0;
  int unsigned commands_done = 0;
  int unsigned full_seen = 0;
  int unsigned presence_checks = 0;

  // Kick engine states of a move, read and wait to clear
  localparam int unsigned MoveRead = 4;
  localparam int unsigned MoveClear = 8;

  // Maintenance state of a kick search, given by its code. With the enum item named through
  // the instance, Verilator 5.052 either stops with an internal error or builds a model in
  // which the comparison never holds.
  localparam int unsigned MaintCuckoo = 10;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    $display("TEST FAILED: %s: %s (cycle %0d)", Name, msg, cycle);
    $finish;
  endfunction

  // MODEL
  // One associative array per view, key to result.

  res_t view0[key_t];
  res_t view1[key_t];
  res_t sync_before[key_t];  // shadow view when the running sync started
  key_t pool[$];

  function automatic bit model_get(bit view, key_t key, output res_t result);
    result = '0;
    if (view) begin
      if (view1.exists(key)) begin
        result = view1[key];
        return 1'b1;
      end
    end else if (view0.exists(key)) begin
      result = view0[key];
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void model_put(bit view, key_t key, res_t result);
    if (view) view1[key] = result;
    else view0[key] = result;
  endfunction

  function automatic void model_delete(bit view, key_t key);
    if (view) view1.delete(key);
    else view0.delete(key);
  endfunction

  function automatic bit pool_has(key_t key);
    return view0.exists(key) || view1.exists(key);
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
  function automatic logic [IndexW-1:0] ref_hash(int unsigned way, key_t key);
    logic [IndexW-1:0] index;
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

  // CHANGE WINDOWS
  // A shadow lookup that meets a running change may see the state before or
  // after it. The window closes a few cycles after the response.

  localparam longint unsigned Forever = 64'hFFFF_FFFF_FFFF_FFFF;
  localparam longint unsigned WindowTail = 8;

  typedef struct {
    longint unsigned closes;
    key_t key;
    bit view;
    bit pre_hit;
    res_t pre_res;
    bit post_hit;
    res_t post_res;
  } window_t;

  window_t windows[$];  // the running change last
  longint unsigned sync_until = 0;
  bit sync_view;

  // POISONED BUCKET
  // Lookups that read it report ue, whatever the key.

  bit poison_on = 1'b0;
  bit presence_on = 1'b0;
  key_t presence_skip;  // poisoned entry, left out of the presence check
  int unsigned poison_way;
  index_t poison_bucket;

  // LOOKUP DRIVER AND CHECKER

  typedef enum int {
    LKP_OFF,
    LKP_SLOT,
    LKP_RANDOM,
    LKP_DENSE
  } lkp_mode_e;

  typedef struct {
    key_t key;
    bit tag;
    longint unsigned issued;
    bit direct;
    bit exp_hit;
    res_t exp_res;
    bit exp_ue;
    bit exp_corr;
  } lookup_t;

  lkp_mode_e lkp_mode = LKP_OFF;
  lookup_t pending[$];
  bit ue_by_poison = 1'b0;
  key_t hot[$];  // keys on or near a kick path
  int unsigned corr_count = 0;
  int unsigned uncorr_count = 0;

  function automatic bit outcome_ok(bit dut_hit, res_t dut_res, bit hit, res_t result);
    return (dut_hit == hit) && (!hit || dut_res == result);
  endfunction

  function automatic void check_lookup(lookup_t lookup);
    bit   exp_ue;
    bit   hit;
    res_t result;
    bit   dut_hit;
    res_t dut_res;
    dut_hit = res.hit;
    dut_res = res.result[ResW-1:0];
    if (res.hit && RouteResW'(res.result[ResW-1:0]) != res.result) fail("result not zero-extended");
    if (lookup.direct) begin
      if (res.ue != lookup.exp_ue) fail($sformatf("directed lookup ue %0b", res.ue));
      if (!lookup.exp_ue && !outcome_ok(dut_hit, dut_res, lookup.exp_hit, lookup.exp_res)) begin
        fail($sformatf(
             "directed lookup hit %0b result %0h, expected %0b %0h",
             dut_hit,
             dut_res,
             lookup.exp_hit,
             lookup.exp_res
             ));
      end
      if (lookup.exp_ue && res.hit) fail("hit beside an uncorrectable word");
      // A poison mark is no ECC event
      if (lookup.exp_ue && !ue_by_poison && !ecc_uncorr) fail("uncorrectable lookup without ue pulse");
      if (lookup.exp_ue && ue_by_poison && ecc_uncorr) fail("poisoned word counted as an ECC event");
      if (lookup.exp_corr && !ecc_corr) fail("corrected lookup read without a pulse");
      return;
    end
    exp_ue = poison_on && ref_hash(poison_way, lookup.key) == poison_bucket;
    if (res.ue != exp_ue) fail($sformatf("lookup %0h ue %0b, expected %0b", lookup.key, res.ue, exp_ue));
    if (exp_ue) begin
      if (res.hit) fail("hit beside an uncorrectable word");
      return;
    end
    hit = model_get(lookup.tag, lookup.key, result);
    if (outcome_ok(dut_hit, dut_res, hit, result)) return;
    foreach (windows[index]) begin
      if (cycle <= windows[index].closes && lookup.tag == windows[index].view &&
          lookup.key == windows[index].key) begin
        if (outcome_ok(dut_hit, dut_res, windows[index].pre_hit, windows[index].pre_res)) return;
        if (outcome_ok(dut_hit, dut_res, windows[index].post_hit, windows[index].post_res)) return;
      end
    end
    // Sync frees shadow-only entries before it adds active ones
    if (cycle <= sync_until && lookup.tag == sync_view) begin
      if (!dut_hit) return;
      hit = sync_before.exists(lookup.key);
      result = hit ? sync_before[lookup.key] : '0;
      if (outcome_ok(dut_hit, dut_res, hit, result)) return;
      hit = model_get(!sync_view, lookup.key, result);
      if (outcome_ok(dut_hit, dut_res, hit, result)) return;
    end
    hit = model_get(lookup.tag, lookup.key, result);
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

  function automatic void issue_lookup(key_t key, bit tag);
    lookup_t lookup;
    lookup.key = key;
    lookup.tag = tag;
    lookup.issued = cycle;
    lookup.direct = 1'b0;
    lookup.exp_hit = 1'b0;
    lookup.exp_res = '0;
    lookup.exp_ue = 1'b0;
    lookup.exp_corr = 1'b0;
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
      // Results
      if (ecc_corr) corr_count++;
      if (ecc_uncorr) uncorr_count++;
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

      // Next lookup
      if (pending.size() == 0 || pending[$].issued != cycle) begin
        lkp_valid = 1'b0;
        case (lkp_mode)
          LKP_SLOT: begin
            if (int'(cycle % SlotCycles) == OfsHashDst || (Label && int'(cycle % SlotCycles) == OfsHashSrc)) begin
              issue_lookup(pick_key(), 1'($urandom));
            end
          end
          LKP_RANDOM: begin
            if ($urandom_range(1, 0) == 1) issue_lookup(pick_key(), 1'($urandom));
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

  function automatic key_t pick_key();
    int unsigned pick;
    pick = $urandom_range(9, 0);
    if (hot.size() != 0 && pick < 6) return hot[$urandom_range(hot.size()-1, 0)];
    if (pool.size() != 0 && pick < (hot.size() != 0 ? 9 : 8)) begin
      return pool[$urandom_range(pool.size()-1, 0)];
    end
    return random_key();
  endfunction

  // UE REPORTS
  // Every report names a slot that the test has made uncorrectable.

  bit bad_slot[int unsigned];
  int unsigned ue_reports[int unsigned];
  int unsigned kick_reports = 0;  // made while the kick engine runs

  always @(negedge clk) begin
    if (rst_n && ue_evt_valid) begin
      if (ue_evt.target != '0) fail("ue report with a target");
      if (!bad_slot.exists(int'(ue_evt.index))) begin
        fail($sformatf("ue report of slot %0d, which is not uncorrectable", ue_evt.index));
      end
      if (!ue_reports.exists(int'(ue_evt.index))) ue_reports[int'(ue_evt.index)] = 0;
      ue_reports[int'(ue_evt.index)]++;
      if (int'(dut.u_maint.state_q) == MaintCuckoo) kick_reports++;
    end
  end

  function automatic int unsigned reports_of(int unsigned slot);
    return ue_reports.exists(slot) ? ue_reports[slot] : 0;
  endfunction

  // COMMAND COUNT

  int unsigned accepted = 0;
  int unsigned responses = 0;

  bit reset_seen = 1'b0;  // reset low at the last rising edge too

  always @(posedge clk) begin
    if (!rst_n) begin
      if (cmd_ready && reset_seen) fail("command ready in reset");
      reset_seen = 1'b1;
    end else begin
      reset_seen = 1'b0;
      if (cmd_ready && !init_done) fail("command ready before init done");
      if (rsp_valid) responses++;
      if (responses > accepted) fail("response without a command");
      if (cmd_valid && cmd_ready) accepted++;
    end
  end

  // HOST DRIVER

  wg_tbl_host #(
      .Name(Name)
  ) u_host (
      .clk_i      (clk),
      .cmd_valid_o(cmd_valid),
      .cmd_ready_i(cmd_ready),
      .cmd_o      (cmd),
      .rsp_valid_i(rsp_valid),
      .rsp_i      (rsp)
  );

  task automatic send(input tbl_cmd_t request, input longint unsigned timeout,
                      output tbl_rsp_t reply);
    u_host.send(request, timeout, reply);
    commands_done++;
    if ($test$plusargs("verbose")) begin
      $display("%s: %0d op %s key %0h data %0h -> %s %0h", Name, cycle, request.op.name(),
               request.data[KeyW-1:0], request.data[128+:ResW], reply.status.name(), reply.data);
    end
  endtask

  function automatic tbl_cmd_t make_cmd(tbl_op_e op, key_t key, res_t result);
    tbl_cmd_t request;
    request = '0;
    request.op = op;
    request.data[KeyW-1:0] = key;
    request.data[128+:ResW] = result;
    return request;
  endfunction

  function automatic logic [CmdDataW-1:0] entry_data(key_t key, res_t result, logic [1:0] bits);
    logic [CmdDataW-1:0] data;
    data = '0;
    data[KeyW-1:0] = key;
    data[128+:ResW] = result;
    data[192+:2] = bits;
    return data;
  endfunction

  task automatic open_window(key_t key, bit post_hit, res_t post_res);
    window_t window;
    while (windows.size() != 0 && windows[0].closes < cycle) void'(windows.pop_front());
    window.closes = Forever;
    window.key = key;
    window.view = !epoch;
    window.pre_hit = model_get(!epoch, key, window.pre_res);
    window.post_hit = post_hit;
    window.post_res = post_res;
    windows.push_back(window);
  endtask

  task automatic close_window();
    windows[$].closes = cycle + WindowTail;
  endtask

  // Slots that a new entry for this key may take
  function automatic void candidate_slots(key_t key, output int unsigned slots[12]);
    for (int unsigned entry = 0; entry < 4; entry++) begin
      slots[entry]   = 4 * ref_hash(0, key) + entry;
      slots[4+entry] = WaySlots + 4 * ref_hash(1, key) + entry;
      slots[8+entry] = RamSlots + entry;
    end
  endfunction

  task automatic do_insert(key_t key, res_t result);
    tbl_rsp_t reply;
    bit shadow;
    bit shadow_hit;
    bit active_hit;
    res_t shadow_res;
    res_t active_res;
    bit needs_slot;
    shadow = !epoch;
    shadow_hit = model_get(shadow, key, shadow_res);
    active_hit = model_get(!shadow, key, active_res);
    if (shadow_hit) begin
      needs_slot = (shadow_res != result) && active_hit && (active_res == shadow_res);
    end else begin
      needs_slot = !(active_hit && active_res == result);
    end
    open_window(key, 1'b1, result);
    send(make_cmd(TBL_INSERT, key, result), CmdTimeout, reply);
    if (reply.status == ST_FULL && needs_slot) begin
      full_seen++;
      check_full(key);
    end else if (reply.status != ST_OK) begin
      fail($sformatf("insert %0h status %s", key, reply.status.name()));
    end else begin
      model_put(shadow, key, result);
      pool.push_back(key);
    end
    close_window();
  endtask

  task automatic do_delete(key_t key);
    tbl_rsp_t reply;
    bit shadow;
    bit hit;
    res_t result;
    shadow = !epoch;
    hit = model_get(shadow, key, result);
    open_window(key, 1'b0, '0);
    send(make_cmd(TBL_DELETE, key, '0), CmdTimeout, reply);
    if (reply.status != (hit ? ST_OK : ST_NOT_FOUND)) begin
      fail($sformatf("delete %0h status %s, model hit %0b", key, reply.status.name(), hit));
    end
    model_delete(shadow, key);
    close_window();
  endtask

  task automatic do_find(key_t key, bit view);
    tbl_rsp_t reply;
    tbl_cmd_t request;
    bit hit;
    res_t result;
    hit = model_get(view, key, result);
    request = make_cmd(TBL_FIND, key, '0);
    request.view = view;
    send(request, CmdTimeout, reply);
    if (reply.status != (hit ? ST_OK : ST_NOT_FOUND)) begin
      fail($sformatf(
           "find %0h view %0b status %s, model hit %0b", key, view, reply.status.name(), hit));
    end
    if (hit && reply.data != entry_data(key, result, 2'b00)) begin
      fail($sformatf("find %0h data %0h", key, reply.data));
    end
  endtask

  task automatic do_sync();
    tbl_rsp_t reply;
    bit shadow;
    shadow = !epoch;
    sync_view = shadow;
    sync_before = shadow ? view1 : view0;
    sync_until = Forever;
    send(make_cmd(TBL_SYNC, '0, '0), SyncTimeout, reply);
    if (reply.status != ST_OK) fail($sformatf("sync status %s", reply.status.name()));
    if (shadow) view1 = view0;
    else view0 = view1;
    sync_until = cycle + WindowTail;
  endtask

  // A fresh key goes into the shadow view only
  task automatic insert_fresh(key_t key, res_t result, output tbl_status_e status);
    tbl_rsp_t reply;
    if (model_has(key)) fail("insert helper takes fresh keys only");
    open_window(key, 1'b1, result);
    send(make_cmd(TBL_INSERT, key, result), CmdTimeout, reply);
    status = reply.status;
    if (status == ST_OK) begin
      model_put(!epoch, key, result);
      pool.push_back(key);
    end
    close_window();
  endtask

  // Flip the views and copy the new active view into the shadow
  task automatic flip_and_sync();
    @(negedge clk);
    epoch = !epoch;
    do_sync();
  endtask

  task automatic reset_table();
    lkp_mode = LKP_OFF;
    presence_on = 1'b0;
    poison_on = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    u_host.withdraw();
    wait_cycles(3);
    if (cmd_ready || rsp_valid || res_valid) fail("outputs active in reset");
    rst_n = 1'b1;
    model_clear();
    base_clear();
    hot.delete();
    windows.delete();
    accepted  = 0;
    responses = 0;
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

  // CHECKSUM WALK
  // The shadow view's checksum is the sum of the zlib CRC-32 of each entry's
  // key bytes and result bytes, computed here from the view model.

  localparam int unsigned KeyBytes = (KeyW + 7) / 8;
  localparam int unsigned ResBytes = (ResW + 7) / 8;

  function automatic logic [CrcW-1:0] model_checksum(bit view);
    logic [CrcW-1:0] sum;
    sum = '0;
    if (view) begin
      foreach (view1[key]) sum += entry_checksum(key, view1[key]);
    end else begin
      foreach (view0[key]) sum += entry_checksum(key, view0[key]);
    end
    return sum;
  endfunction

  function automatic logic [CrcW-1:0] entry_checksum(key_t key, res_t result);
    wg_ref_pkg::byte_q_t data;
    wg_ref_pkg::push_le(data, 320'(key), KeyBytes);
    wg_ref_pkg::push_le(data, 320'(result), ResBytes);
    return wg_ref_pkg::crc32(data);
  endfunction

  task automatic check_walk(bit exp_ue);
    longint unsigned start;
    @(negedge clk);
    walk_start = 1'b1;
    @(negedge clk);
    walk_start = 1'b0;
    start = cycle;
    while (!walk_done) begin
      @(negedge clk);
      if (cycle - start > ScrubTimeout) fail("walk never done");
    end
    if (walk_ue != exp_ue) fail($sformatf("walk ue %0b, expected %0b", walk_ue, exp_ue));
    if (!exp_ue && walk_crc != model_checksum(!epoch)) begin
      fail($sformatf("walk checksum %08h, model %08h", walk_crc, model_checksum(!epoch)));
    end
  endtask

  // SLOT READS

  key_t image_key[TotalSlots];
  res_t image_res[TotalSlots];
  logic [1:0] image_bits[TotalSlots];
  logic [1:0] image_poison[TotalSlots];

  task automatic read_slot(int unsigned slot, output tbl_status_e status);
    tbl_rsp_t reply;
    tbl_cmd_t request;
    key_t key;
    res_t result;
    logic [1:0] bits;
    request = '0;
    request.op = TBL_READ;
    request.index = CmdIndexW'(slot);
    send(request, CmdTimeout, reply);
    status = reply.status;
    if (slot >= TotalSlots) begin
      if (status != ST_BAD_INDEX)
        fail($sformatf("read %0d beyond the table: %s", slot, status.name()));
      return;
    end
    if (status == ST_UE) return;
    if (status != ST_OK) fail($sformatf("read %0d status %s", slot, status.name()));
    key = reply.data[KeyW-1:0];
    result = reply.data[128+:ResW];
    bits = reply.data[192+:2];
    image_poison[slot] = reply.data[194+:2];
    if (reply.data != (entry_data(key, result, bits) | (CmdDataW'(image_poison[slot]) << 194)))
      fail($sformatf("read %0d stray data bits", slot));
    image_key[slot]  = key;
    image_res[slot]  = result;
    image_bits[slot] = bits;
    if (bits != 2'b00) begin
      if (slot < WaySlots && ref_hash(0, key) != IndexW'(slot / 4))
        fail("entry off its way 0 bucket");
      if (slot >= WaySlots && slot < RamSlots && ref_hash(
              1, key
          ) != IndexW'((slot - WaySlots) / 4)) begin
        fail("entry off its way 1 bucket");
      end
    end
  endtask

  function automatic int unsigned slot_of(int unsigned way, index_t bucket, int unsigned entry);
    return way * WaySlots + 4 * int'(bucket) + entry;
  endfunction

  // A full response is right only if every slot the key could take is in use
  task automatic check_full(key_t key);
    int unsigned slots  [12];
    tbl_status_e status;
    candidate_slots(key, slots);
    foreach (slots[index]) begin
      read_slot(slots[index], status);
      if (status == ST_OK && image_bits[slots[index]] == 2'b00) begin
        fail($sformatf("full for %0h with slot %0d free", key, slots[index]));
      end
    end
  endtask

  // The table must hold exactly the entries that the two views imply
  task automatic full_scan();
    tbl_status_e status;
    res_t found[3][key_t];
    int unsigned expected;
    for (int unsigned slot = 0; slot < TotalSlots; slot++) begin
      read_slot(slot, status);
      if (status != ST_OK) fail($sformatf("scan slot %0d status %s", slot, status.name()));
      if (image_bits[slot] != 2'b00) begin
        if (found[image_bits[slot]-1].exists(image_key[slot])) fail("entry stored twice");
        found[image_bits[slot]-1][image_key[slot]] = image_res[slot];
      end
    end
    expected = 0;
    foreach (view0[key]) begin
      if (view1.exists(key) && view1[key] == view0[key]) begin
        expected++;
        if (!found[2].exists(key) || found[2][key] != view0[key]) fail("shared entry missing");
      end else begin
        expected++;
        if (!found[0].exists(key) || found[0][key] != view0[key]) fail("view 0 entry missing");
      end
    end
    foreach (view1[key]) begin
      if (!(view0.exists(key) && view0[key] == view1[key])) begin
        expected++;
        if (!found[1].exists(key) || found[1][key] != view1[key]) fail("view 1 entry missing");
      end
    end
    if (found[0].size() + found[1].size() + found[2].size() != expected) fail("extra entries");
    for (int unsigned slot = TotalSlots; slot < TotalSlots + 2; slot++) read_slot(slot, status);
    read_slot((1 << CmdIndexW) - 1, status);
  endtask

  // RAM ACCESS
  // Stored code words are read and flipped in the RAM's own array.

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

  function automatic code_t random_flips(int unsigned count);
    code_t mask;
    mask = '0;
    while ($countones(mask) < count) mask[$urandom_range(CodeW-1, 0)] = 1'b1;
    return mask;
  endfunction

  // STASH ACCESS
  // The stash flops are written by the table only when it changes an entry,
  // so a force of the whole array released in the same step leaves the new
  // code words stored until the table's next write.

  function automatic stash_codes_t get_stash();
    return dut.u_maint.u_stash.stash_q;
  endfunction

  task automatic put_stash(stash_codes_t codes);
    force dut.u_maint.u_stash.stash_q = codes;
    release dut.u_maint.u_stash.stash_q;
  endtask

  task automatic flip_stash(int unsigned entry, int unsigned count);
    stash_codes_t codes;
    logic [StashCodeW-1:0] mask;
    codes = get_stash();
    mask  = '0;
    while ($countones(mask) < count) mask[$urandom_range(StashCodeW-1, 0)] = 1'b1;
    codes[entry] ^= mask;
    put_stash(codes);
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

  // Presents a lookup in the current cycle and drops it in the next
  task automatic directed_lookup_start(key_t key, bit tag, bit exp_hit, res_t exp_res, bit exp_ue);
    lookup_t lookup;
    lookup.key = key;
    lookup.tag = tag;
    lookup.issued = cycle;
    lookup.direct = 1'b1;
    lookup.exp_hit = exp_hit;
    lookup.exp_res = exp_res;
    lookup.exp_ue = exp_ue;
    lookup.exp_corr = 1'b0;
    pending.push_back(lookup);
    lkp_valid = 1'b1;
    lkp_key   = key;
    lkp_epoch = tag;
  endtask

  task automatic directed_lookup(key_t key, bit tag, bit exp_hit, res_t exp_res, bit exp_ue);
    @(negedge clk);
    directed_lookup_start(key, tag, exp_hit, exp_res, exp_ue);
    wait_cycles(HashLat + 1);
  endtask

  // A slot of the active view in the image, or none
  function automatic int pick_active_slot();
    for (int unsigned tries = 0; tries < 4 * TotalSlots; tries++) begin
      int unsigned slot;
      slot = $urandom_range(RamSlots - 1, 0);
      if (image_bits[slot][epoch]) return int'(slot);
    end
    return -1;
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  `include "hash_env_table.svh"
  `include "hash_env_kick.svh"
  `include "hash_env_full.svh"

  // SEQUENCE

  task automatic table_cases();
    // Random traffic, slot pattern and then denser
    lkp_mode = LKP_SLOT;
    random_ops(RandomOps / 2, Buckets * 2);
    lkp_mode = LKP_RANDOM;
    random_ops(RandomOps / 2, Buckets * 2);
    lkp_mode = LKP_SLOT;
    full_scan();

    // Fill until full, then nothing may have changed
    if (DoFill) begin
      fill();
      full_scan();
      random_ops(RandomOps / 4, Buckets * 16);
      full_scan();
    end

    // ECC and repair, with the lookup driver quiet
    lkp_mode = LKP_OFF;
    wait_cycles(2 * HashLat);
    ecc_single_lookup();
    ecc_scrub_count();
    ecc_double();
    ecc_stash();
    repair_case();
    lkp_mode = LKP_SLOT;
    random_ops(RandomOps / 4, Buckets * 16);
    full_scan();
    lkp_mode = LKP_OFF;
    wait_cycles(2 * HashLat);
    if (accepted != responses) fail("commands and responses differ");
    $display("%s: %0d commands, %0d lookups checked, %0d full, %0d corrected, %0d uncorrectable",
             Name, commands_done, checked_lookups, full_seen, corr_count, uncorr_count);
  endtask

  task automatic kick_cases();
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
    foreach (move_cover[state]) begin
      if (move_cover[state] == 0) fail($sformatf("no lookup of a moved key in move state %0d", state));
    end
    if (stash_beside_move == 0) fail("no lookup of a stash key beside a move");
    $display("%s: moved-key lookups by move state %p, %0d saw two copies, %0d stash keys beside moves",
             Name, move_cover, copies_seen, stash_beside_move);
    $display("%s: %0d lookups checked, %0d presence checks, %0d searches, %0d moves", Name,
             checked_lookups, presence_checks, searches, moves);
  endtask

  initial begin
    done = 1'b0;
    rst_n = 1'b0;
    epoch = 1'b0;
    lkp_valid = 1'b0;
    lkp_key = '0;
    lkp_epoch = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    wait_init();
    if (FullCases) full_cases();
    else if (KickCases) kick_cases();
    else table_cases();
    if (pending.size() != 0) fail("lookups left without result");
    done = 1'b1;
  end

endmodule
