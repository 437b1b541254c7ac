// One hashed table with its view model, host driver, lookup driver and ECC checks.
module hash_table_env #(
    parameter wg_pkg::build_e Build     = wg_pkg::BUILD_SMALL,
    parameter int unsigned    KeyW      = 128,
    parameter int unsigned    ResW      = 8,
    parameter int unsigned    Buckets   = 128,
    parameter bit             Label     = 1'b1,                 // two lookups a slot instead of one
    parameter int unsigned    RandomOps = 1000,
    parameter bit             DoFill    = 1'b1,
    parameter string          Name      = "table"
) (
    input  logic clk,
    input  logic rst_n,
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
  localparam longint unsigned CmdTimeout = 2000;
  localparam longint unsigned SyncTimeout = Buckets * 64 + 2000;
  localparam longint unsigned ScrubTimeout = Buckets * 64 + 2000;

  typedef logic [KeyW-1:0] key_t;
  typedef logic [ResW-1:0] res_t;
  typedef logic [CodeW-1:0] code_t;
  typedef logic [3:0][StashCodeW-1:0] stash_codes_t;

  // DUT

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
  int unsigned commands_done = 0;
  int unsigned full_seen = 0;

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

  // LOOKUP DRIVER AND CHECKER

  typedef enum int {
    LKP_OFF,
    LKP_SLOT,
    LKP_RANDOM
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
  int unsigned corr_count = 0;
  int unsigned uncorr_count = 0;

  function automatic bit outcome_ok(bit dut_hit, res_t dut_res, bit hit, res_t result);
    return (dut_hit == hit) && (!hit || dut_res == result);
  endfunction

  function automatic void check_lookup(lookup_t lookup);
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
    if (res.ue) fail("unexpected ue on a lookup");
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
    if (rst_n) begin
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
          default: begin
          end
        endcase
      end
    end
  end

  function automatic key_t pick_key();
    if (pool.size() != 0 && $urandom_range(9, 0) < 8) begin
      return pool[$urandom_range(pool.size()-1, 0)];
    end
    return random_key();
  endfunction

  // COMMAND COUNT

  int unsigned accepted = 0;
  int unsigned responses = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      if (cmd_ready) fail("command ready in reset");
    end else begin
      if (cmd_ready && !init_done) fail("command ready before init done");
      if (rsp_valid) responses++;
      if (responses > accepted) fail("response without a command");
      if (cmd_valid && cmd_ready) accepted++;
    end
  end

  // HOST DRIVER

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
    return dut.u_maint.stash_q;
  endfunction

  task automatic put_stash(stash_codes_t codes);
    force dut.u_maint.stash_q = codes;
    release dut.u_maint.stash_q;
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
    do_sync();
    if (get_word(way, entry, addr) != poisoned) fail("sync rewrote an uncorrectable word");

    // Commands that meet the word
    read_slot(slot, status);
    if (status != ST_UE) fail($sformatf("read of a poisoned slot: %s", status.name()));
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

    // Restore by hand
    @(negedge clk);
    put_stash(clean);
    do_sync();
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

    // The flip makes the repair active, and the old view is marked now
    @(negedge clk);
    epoch = !epoch;
    directed_lookup(key, epoch, 1'b1, new_res, 1'b0);
    directed_lookup(key, !epoch, 1'b0, '0, 1'b1);

    // SYNC in the later shadow view clears the mark
    do_sync();
    read_slot(slot, status);
    if (status != ST_OK || image_poison[slot] != 2'b00 || image_bits[slot] != 2'b11)
      fail($sformatf("sync after the flip left bits %b poison %b", image_bits[slot],
                     image_poison[slot]));
    directed_lookup(key, epoch, 1'b1, new_res, 1'b0);
    directed_lookup(key, !epoch, 1'b1, new_res, 1'b0);
    ue_by_poison = 1'b0;
    full_scan();
  endtask

  function automatic bit pool_has(key_t key);
    return view0.exists(key) || view1.exists(key);
  endfunction

  // SEQUENCE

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

  initial begin
    done = 1'b0;
    epoch = 1'b0;
    lkp_valid = 1'b0;
    lkp_key = '0;
    lkp_epoch = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    @(posedge rst_n);
    while (!init_done) begin
      @(negedge clk);
      if (cycle > Buckets * 4 + 100) fail("init never done");
    end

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

    // ECC, with the lookup driver quiet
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
    if (pending.size() != 0) fail("lookups left without result");
    $display("%s: %0d commands, %0d lookups checked, %0d full, %0d corrected, %0d uncorrectable",
             Name, commands_done, checked_lookups, full_seen, corr_count, uncorr_count);
    done = 1'b1;
  end

endmodule
