// Unit test of the stream filters: commands, lookups, walk, flags, counters and ECC.
module tb_stream_filter;
  import wg_pkg::*;

  localparam build_e Build = BUILD_SMALL;
  localparam int unsigned NumFilters = build_cfg(Build).num_filters;
  localparam int unsigned NumEth = num_eth(Build);
  localparam int unsigned CfgW = $bits(filter_cfg_t);
  localparam int unsigned CountWordW = 6 * CounterW + 1;
  localparam int unsigned LookupPhase = OfsFilterRead % SlotCycles;
  localparam int unsigned CountPhase = OfsStreamCount % SlotCycles;
  localparam int unsigned RandomCycles = 30000;
  localparam int unsigned ScrubPass = 2 * NumFilters * 8;  // cycles for one scrub pass and margin
  localparam int unsigned Timeout = 20000;

  // DUT

  logic clk;
  logic rst_n;
  logic epoch;
  logic rd_valid;
  logic rd_view;
  logic [FilterW-1:0] rd_filter;
  filter_cfg_t rd_cfg;
  logic rd_ue;
  logic [FilterW-1:0] blk_filter;
  logic blocked;
  logic [NumEth-1:0] set_valid;
  logic [NumEth-1:0][FilterW-1:0] set_filter;
  logic flip_clear;
  logic flip_view;
  logic [NumFilters-1:0] blocked_vec;
  logic block_rise;
  logic cnt_valid;
  filter_count_t cnt;
  logic sdu_valid;
  logic sdu_ready;
  filter_count_t sdu;
  logic cmd_valid;
  logic cmd_ready;
  tbl_cmd_t cmd;
  logic rsp_valid;
  tbl_rsp_t rsp;
  logic scrub_en;
  logic walk_start;
  logic walk_done;
  logic [CrcW-1:0] walk_crc;
  logic walk_ue;
  logic init_done;
  logic ecc_corr;
  logic ecc_uncorr;
  logic ue_evt_valid;
  ue_loc_t ue_evt;

  wg_stream_filter #(
      .Build(Build)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .epoch_i       (epoch),
      .rd_valid_i    (rd_valid),
      .rd_view_i     (rd_view),
      .rd_filter_i   (rd_filter),
      .rd_cfg_o      (rd_cfg),
      .rd_ue_o       (rd_ue),
      .blk_filter_i  (blk_filter),
      .blocked_o     (blocked),
      .set_valid_i   (set_valid),
      .set_filter_i  (set_filter),
      .flip_clear_i  (flip_clear),
      .flip_view_i   (flip_view),
      .blocked_vec_o (blocked_vec),
      .block_rise_o  (block_rise),
      .cnt_valid_i   (cnt_valid),
      .cnt_i         (cnt),
      .sdu_valid_i   (sdu_valid),
      .sdu_ready_o   (sdu_ready),
      .sdu_i         (sdu),
      .cmd_valid_i   (cmd_valid),
      .cmd_ready_o   (cmd_ready),
      .cmd_i         (cmd),
      .rsp_valid_o   (rsp_valid),
      .rsp_o         (rsp),
      .scrub_en_i    (scrub_en),
      .walk_start_i  (walk_start),
      .walk_done_o   (walk_done),
      .walk_crc_o    (walk_crc),
      .walk_ue_o     (walk_ue),
      .init_done_o   (init_done),
      .ecc_corr_o    (ecc_corr),
      .ecc_uncorr_o  (ecc_uncorr),
      .ue_evt_valid_o(ue_evt_valid),
      .ue_evt_o      (ue_evt)
  );

  wg_tbl_host u_host (
      .clk_i      (clk),
      .cmd_valid_o(cmd_valid),
      .cmd_ready_i(cmd_ready),
      .cmd_o      (cmd),
      .rsp_valid_i(rsp_valid),
      .rsp_i      (rsp)
  );

  // Encoder for words put straight into the counter RAM
  logic [CountWordW-1:0] enc_data;
  logic [wg_secded_pkg::secded_code_bits(CountWordW)-1:0] enc_code;

  wg_secded_enc #(
      .DataW(CountWordW)
  ) u_enc (
      .data_i(enc_data),
      .code_o(enc_code)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // MODEL
  // Configuration of both banks as the specification defines it, with the words made
  // uncorrectable by the bench. A word under a command in flight may read as its old or new
  // value.

  typedef struct packed {
    logic invalid;
    logic [63:0] red;
    logic [63:0] not_passing_sdu;
    logic [63:0] passing_sdu;
    logic [63:0] not_passing;
    logic [63:0] passing;
    logic [63:0] matching;
  } counters_t;

  filter_cfg_t cfg_m[2][NumFilters];
  logic cfg_bad[2][NumFilters];
  filter_cfg_t cfg_next[2][NumFilters];
  logic cfg_moving[2][NumFilters];

  // Every value a filter's counters have held since the last clear, so a read that meets an
  // update in flight can match either side of it
  counters_t history[NumFilters][$];
  logic [NumFilters-1:0] count_blocked;  // a clear in flight covers it

  logic [NumFilters-1:0] flags_m;
  logic rise_m;

  longint unsigned cycle;
  logic cmd_busy;
  tbl_cmd_t cmd_sent;
  tbl_rsp_t last_rsp;
  logic raw_read;  // a read that the caller checks itself
  logic protect_due;  // the command meets a flip
  int unsigned read_from;

  // Statistics and events
  int unsigned n_lookups;
  int unsigned n_lookup_ue;
  int unsigned n_stage;
  int unsigned n_sdu;
  int unsigned n_same_filter;
  int unsigned n_reads;
  int unsigned n_raced_reads;
  int unsigned n_cfg_writes;
  int unsigned n_count_clears;
  int unsigned n_refused;
  int unsigned n_syncs;
  int unsigned n_multi_set;
  int unsigned n_set_at_clear;
  int unsigned n_cleared;
  int unsigned n_rises;
  int unsigned n_corr;
  int unsigned n_uncorr;
  int unsigned refuse_run;
  int unsigned refuse_max;
  int unsigned refuse_hist[8];
  ue_loc_t evt_seen[$];
  logic [FilterW-1:0] last_filter;

  function automatic void fail(string reason);
    $display("TEST FAILED: cycle %0d: %s", cycle, reason);
    $finish;
  endfunction

  function automatic counters_t now_of(int unsigned filter);
    return history[filter][$];
  endfunction

  function automatic logic [CmdDataW-1:0] count_image(counters_t word, logic sdu_half);
    logic [CmdDataW-1:0] image;
    image = '0;
    if (sdu_half) begin
      image[191:0] = {word.red, word.not_passing_sdu, word.passing_sdu};
    end else begin
      image[191:0] = {word.not_passing, word.passing, word.matching};
    end
    image[192] = word.invalid;
    return image;
  endfunction

  // RACED CLEAR
  // While a clear of race_filter is in flight its updates are logged. The counters then hold the
  // updates after some point between the accept and the response of the clear.

  int race_filter;
  filter_count_t race_log[$];
  int unsigned race_accept;
  int unsigned race_response;

  function automatic void apply_update(filter_count_t update);
    counters_t word;
    if (32'(update.filter) >= NumFilters) return;
    word = now_of(update.filter);
    word.matching += 64'(update.matching);
    word.passing += 64'(update.passing);
    word.not_passing += 64'(update.not_passing);
    word.passing_sdu += 64'(update.passing_sdu);
    word.not_passing_sdu += 64'(update.not_passing_sdu);
    word.red += 64'(update.red);
    history[update.filter].push_back(word);
    if (int'(update.filter) == race_filter) race_log.push_back(update);
    if (update.filter == last_filter) n_same_filter++;
    last_filter = update.filter;
  endfunction

  function automatic void set_counters(int unsigned filter, counters_t word);
    history[filter].delete();
    history[filter].push_back(word);
  endfunction

  // FLAGS

  function automatic void flags_cycle(
      logic [NumEth-1:0] valid, logic [NumEth-1:0][FilterW-1:0] filter, logic clear, logic view);
    logic [NumFilters-1:0] kept;
    logic [NumFilters-1:0] set;
    int unsigned setters;
    kept = flags_m;
    if (clear) begin
      for (int unsigned i = 0; i < NumFilters; i++) begin
        if (cfg_m[view][i].clear_at_act) kept[i] = 1'b0;
      end
      if (kept != flags_m) n_cleared++;
    end
    set = '0;
    setters = 0;
    for (int unsigned p = 0; p < NumEth; p++) begin
      if (valid[p]) setters++;
      if (valid[p] && 32'(filter[p]) < NumFilters) set[filter[p]] = 1'b1;
    end
    if (setters > 1) n_multi_set++;
    if (clear && (set & flags_m & ~kept) != '0) n_set_at_clear++;
    rise_m  = (set & ~kept) != '0;
    flags_m = kept | set;
    if (rise_m) n_rises++;
  endfunction

  // CRC
  // Bitwise CRC-32 with the zlib conventions over the specification's byte order.

  function automatic logic [31:0] crc32_byte(logic [31:0] crc_in, logic [7:0] data);
    logic [31:0] crc;
    crc = crc_in ^ 32'(data);
    for (int unsigned k = 0; k < 8; k++) begin
      crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return crc;
  endfunction

  function automatic logic [31:0] shadow_crc(logic shadow);
    logic [31:0] crc;
    logic [39:0] image;
    crc = 32'hFFFF_FFFF;
    for (int unsigned i = 0; i < NumFilters; i++) begin
      image = 40'(cfg_m[shadow][i]);
      for (int unsigned b = 0; b < 5; b++) crc = crc32_byte(crc, image[8*b+:8]);
    end
    return ~crc;
  endfunction

  function automatic logic shadow_bad(logic shadow);
    for (int unsigned i = 0; i < NumFilters; i++) begin
      if (cfg_bad[shadow][i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // COMMANDS

  function automatic logic counter_target(tbl_cmd_t c);
    return c.target inside {4'd1, 4'd2} && c.op != TBL_SYNC;
  endfunction

  function automatic int unsigned range_end(tbl_cmd_t c);
    return (c.op == TBL_FILL) ? 32'(c.index) + 32'(c.count) : 32'(c.index) + 1;
  endfunction

  function automatic logic in_range_of(tbl_cmd_t c, int filter);
    return filter >= int'(c.index) && filter < int'(range_end(c));
  endfunction

  function automatic tbl_status_e expected_status(tbl_cmd_t c);
    logic target_ok;
    target_ok = counter_target(c) || c.target == 4'd0;
    case (c.op)
      TBL_NOP, TBL_SYNC: return ST_OK;
      TBL_READ, TBL_WRITE, TBL_REPAIR:
      return (target_ok && 32'(c.index) < NumFilters) ? ST_OK : ST_BAD_INDEX;
      TBL_FILL: return (target_ok && range_end(c) <= NumFilters) ? ST_OK : ST_BAD_INDEX;
      default: return ST_BAD_INDEX;
    endcase
  endfunction

  function automatic logic cfg_changes(tbl_cmd_t c);
    return !counter_target(c) && expected_status(c) == ST_OK &&
        c.op inside {TBL_WRITE, TBL_FILL, TBL_REPAIR, TBL_SYNC};
  endfunction

  task automatic start_command(tbl_cmd_t c);
    u_host.offer(c);
    cmd_sent = c;
    cmd_busy = 1'b1;
    if (counter_target(c) && c.op inside {TBL_WRITE, TBL_REPAIR, TBL_FILL}) begin
      for (int unsigned i = c.index; i < range_end(c) && i < NumFilters; i++) begin
        if (int'(i) != race_filter) count_blocked[i] = 1'b1;
      end
    end
  endtask

  // Marks the words a configuration command may change, at its accept
  function automatic void accept_command();
    if (counter_target(cmd_sent)) begin
      if (cmd_sent.op == TBL_READ && 32'(cmd_sent.index) < NumFilters) begin
        read_from = history[cmd_sent.index].size() - 1;
      end
      if (in_range_of(cmd_sent, race_filter)) race_accept = race_log.size();
      return;
    end
    if (!cfg_changes(cmd_sent)) return;
    if (cmd_sent.op == TBL_SYNC) begin
      for (int unsigned i = 0; i < NumFilters; i++) begin
        if (!cfg_bad[epoch][i]) begin
          cfg_moving[!epoch][i] = 1'b1;
          cfg_next[!epoch][i]   = cfg_m[epoch][i];
        end
      end
    end else begin
      for (int unsigned i = cmd_sent.index; i < range_end(cmd_sent); i++) begin
        cfg_moving[!epoch][i] = 1'b1;
        cfg_next[!epoch][i]   = filter_cfg_t'(cmd_sent.data[CfgW-1:0]);
      end
    end
  endfunction

  // Checks the response and applies the command to the model
  function automatic void finish_command(tbl_rsp_t r, logic allow_ue);
    tbl_status_e want;
    logic cfg_read;
    last_rsp = r;
    want = expected_status(cmd_sent);
    cfg_read = cmd_sent.op == TBL_READ && !counter_target(cmd_sent);
    if (want == ST_OK && cmd_sent.op == TBL_READ && allow_ue && r.status == ST_UE) want = ST_UE;
    if (want == ST_OK && cfg_read && cfg_bad[cmd_sent.view][cmd_sent.index]) want = ST_UE;
    if (protect_due) want = ST_PROTECT;
    if (r.status !== want) begin
      fail($sformatf(
           "%s target %0d view %0d index %0d count %0d: status %s, model %s",
           cmd_sent.op.name(),
           cmd_sent.target,
           cmd_sent.view,
           cmd_sent.index,
           cmd_sent.count,
           r.status.name(),
           want.name()
           ));
    end
    if (want == ST_BAD_INDEX) n_refused++;

    // Reads
    if (want == ST_OK && cmd_sent.op == TBL_READ && counter_target(cmd_sent) && raw_read) begin
      n_reads++;
    end else if (want == ST_OK && cmd_sent.op == TBL_READ && counter_target(cmd_sent)) begin
      logic match;
      match = 1'b0;
      for (int unsigned v = read_from; v < history[cmd_sent.index].size(); v++) begin
        if (r.data === count_image(history[cmd_sent.index][v], cmd_sent.target == 4'd2)) begin
          match = 1'b1;
        end
      end
      if (!match) begin
        fail($sformatf(
             "counters %0d target %0d: %h, model %h",
             cmd_sent.index,
             cmd_sent.target,
             r.data,
             count_image(
                 now_of(cmd_sent.index), cmd_sent.target == 4'd2
             )
             ));
      end
      if (history[cmd_sent.index].size() > read_from + 1) n_raced_reads++;
      n_reads++;
    end else if (want == ST_OK && cfg_read) begin
      if (!raw_read && r.data !== CmdDataW'(cfg_m[cmd_sent.view][cmd_sent.index])) begin
        fail($sformatf(
             "configuration %0d view %0d: %h, model %h",
             cmd_sent.index,
             cmd_sent.view,
             r.data,
             cfg_m[cmd_sent.view][cmd_sent.index]
             ));
      end
      n_reads++;
    end else if (want == ST_UE && counter_target(cmd_sent)) begin
      counters_t zero_invalid;
      zero_invalid = '0;
      zero_invalid.invalid = 1'b1;
      if (r.data !== count_image(zero_invalid, 1'b0)) begin
        fail($sformatf("uncorrectable counter read data %h", r.data));
      end
      set_counters(cmd_sent.index, zero_invalid);
    end else if (r.data !== '0) begin
      fail($sformatf("%s answered data %h", cmd_sent.op.name(), r.data));
    end

    // Writes
    if (want == ST_OK && counter_target(
            cmd_sent
        ) && cmd_sent.op inside {TBL_WRITE, TBL_REPAIR, TBL_FILL}) begin
      for (int unsigned i = cmd_sent.index; i < range_end(cmd_sent); i++) set_counters(i, '0);
      if (in_range_of(cmd_sent, race_filter)) race_response = race_log.size();
      n_count_clears++;
    end
    if (cfg_changes(cmd_sent) && !protect_due) begin
      for (int unsigned v = 0; v < 2; v++) begin
        for (int unsigned i = 0; i < NumFilters; i++) begin
          if (cfg_moving[v][i]) begin
            cfg_m[v][i]   = cfg_next[v][i];
            cfg_bad[v][i] = 1'b0;
          end
        end
      end
      if (cmd_sent.op == TBL_SYNC) n_syncs++;
      else n_cfg_writes++;
    end
    for (int unsigned v = 0; v < 2; v++) begin
      for (int unsigned i = 0; i < NumFilters; i++) cfg_moving[v][i] = 1'b0;
    end
    count_blocked = '0;
    cmd_busy = 1'b0;
  endfunction

  function automatic filter_cfg_t random_cfg();
    filter_cfg_t c;
    c = filter_cfg_t'({$urandom, $urandom});
    return c;
  endfunction

  function automatic tbl_cmd_t random_command();
    tbl_cmd_t c;
    c = '0;
    c.data = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    c.view = 1'($urandom);
    c.index = CmdIndexW'(($urandom_range(9) == 0) ? $urandom_range(NumFilters + 20) :
                         $urandom_range(NumFilters - 1));
    if ($urandom_range(3) == 0) c.index = CmdIndexW'($urandom_range(3));
    c.count = CmdIndexW'($urandom_range(8));
    case ($urandom_range(
        9
    ))
      0, 1, 2, 3: c.target = 4'd0;
      4, 5, 6: c.target = 4'd1;
      7, 8: c.target = 4'd2;
      default: c.target = 4'($urandom_range(3, 15));
    endcase
    case ($urandom_range(
        13
    ))
      0, 1, 2, 3, 4: c.op = TBL_READ;
      5, 6: c.op = TBL_WRITE;
      7: c.op = TBL_FILL;
      8: c.op = TBL_REPAIR;
      9: c.op = TBL_NOP;
      10: c.op = TBL_SYNC;
      11: c.op = tbl_op_e'($urandom_range(TBL_INSERT, TBL_FIND));
      default: begin
        c.op = TBL_READ;
        c.target = 4'($urandom_range(1, 2));
      end
    endcase
    return c;
  endfunction

  // TRAFFIC
  // Inputs are set after a rising edge and outputs are sampled at the falling edge.

  logic lookups_on;
  logic stage_on;
  logic sdu_on;
  logic sdu_burst;  // offer an update in 12 cycles of every slot
  logic flags_on;
  logic cmd_random;
  logic epoch_random;
  logic sdu_taken;
  int force_lookup_view;
  int force_lookup_filter;
  int force_filter;  // traffic goes to this filter when set
  logic flip_clears_on;

  // Inputs of the next cycle set by a directed case
  logic [NumEth-1:0] next_set_valid;
  logic [NumEth-1:0][FilterW-1:0] next_set_filter;
  logic next_flip_clear;
  logic next_flip_view;
  logic next_cnt_valid;
  filter_count_t next_cnt;

  typedef struct {
    longint unsigned due;
    logic view;
    int unsigned filter;
    filter_cfg_t value;
    filter_cfg_t value_next;
    logic moving;
    logic bad;
  } lookup_t;

  lookup_t lookups[$];

  function automatic logic [FilterW-1:0] pick_filter();
    logic [FilterW-1:0] filter;
    if (force_filter >= 0) return FilterW'(force_filter);
    do begin
      filter = ($urandom_range(2) == 0) ? FilterW'($urandom_range(3)) :
          FilterW'($urandom_range(NumFilters - 1));
    end while (count_blocked[filter]);
    return filter;
  endfunction

  function automatic filter_count_t random_stage_count();
    filter_count_t c;
    c = '0;
    c.filter = pick_filter();
    c.matching = 1'b1;
    case ($urandom_range(
        3
    ))
      0: c.not_passing = 1'b1;
      1: begin
        c.passing = 1'b1;
        c.red = 1'b1;
      end
      default: c.passing = 1'b1;
    endcase
    if (force_filter < 0 && $urandom_range(15) == 0) begin
      c = filter_count_t'($urandom);
      if (32'(c.filter) < NumFilters && count_blocked[c.filter]) c.filter = pick_filter();
    end
    return c;
  endfunction

  task automatic drive();
    rd_valid  <= 1'b0;
    rd_view   <= 1'($urandom);
    rd_filter <= FilterW'($urandom);
    if (lookups_on && cycle % SlotCycles == LookupPhase) begin
      rd_valid  <= 1'b1;
      rd_filter <= FilterW'($urandom_range(NumFilters - 1));
      if (force_lookup_filter >= 0) begin
        rd_view   <= 1'(force_lookup_view);
        rd_filter <= FilterW'(force_lookup_filter);
        force_lookup_filter = -1;
      end
    end

    cnt_valid <= 1'b0;
    cnt <= filter_count_t'($urandom);
    if (stage_on && cycle % SlotCycles == CountPhase && $urandom_range(4) != 0) begin
      cnt_valid <= 1'b1;
      cnt <= random_stage_count();
    end
    if (next_cnt_valid) begin
      cnt_valid <= 1'b1;
      cnt <= next_cnt;
      next_cnt_valid = 1'b0;
    end

    if (!(sdu_valid && !sdu_taken)) begin
      sdu_valid <= 1'b0;
      if (sdu_on && ((sdu_burst && cycle % SlotCycles < 12) || $urandom_range(2) == 0)) begin
        filter_count_t u;
        u = '0;
        u.filter = ($urandom_range(1) == 0 && !count_blocked[last_filter] && force_filter < 0) ?
            last_filter : pick_filter();
        if ($urandom_range(1) == 0) u.passing_sdu = 1'b1;
        else u.not_passing_sdu = 1'b1;
        sdu_valid <= 1'b1;
        sdu <= u;
      end
    end

    set_valid <= '0;
    flip_clear <= 1'b0;
    flip_view <= 1'($urandom);
    blk_filter <= ($urandom_range(
        7
    ) == 0) ? FilterW'($urandom) : FilterW'($urandom_range(
        NumFilters - 1
    ));
    for (int unsigned p = 0; p < NumEth; p++) begin
      set_filter[p] <= ($urandom_range(15) == 0) ? FilterW'($urandom) :
          FilterW'($urandom_range(NumFilters - 1));
    end
    if (flags_on) begin
      for (int unsigned p = 0; p < NumEth; p++) begin
        if ($urandom_range(40) == 0) set_valid[p] <= 1'b1;
      end
      if (flip_clears_on && !cmd_busy && $urandom_range(60) == 0) flip_clear <= 1'b1;
    end
    if (next_set_valid != '0) begin
      set_valid  <= next_set_valid;
      set_filter <= next_set_filter;
      next_set_valid = '0;
    end
    if (next_flip_clear) begin
      flip_clear <= 1'b1;
      flip_view  <= next_flip_view;
      next_flip_clear = 1'b0;
    end

    if (cmd_random && !cmd_busy && $urandom_range(5) == 0) start_command(random_command());
    if (epoch_random && !cmd_busy && $urandom_range(400) == 0) epoch <= !epoch;
  endtask

  task automatic sample (logic allow_ue = 1'b0);
    // Flags seen in this cycle
    if (blocked_vec !== flags_m) begin
      fail($sformatf("blocked flags %h, model %h", blocked_vec, flags_m));
    end
    if (blocked !== (32'(blk_filter) < NumFilters && flags_m[blk_filter])) begin
      fail($sformatf("blocked_o of filter %0d is %b", blk_filter, blocked));
    end
    if (block_rise !== rise_m) fail($sformatf("block_rise_o %b, model %b", block_rise, rise_m));
    flags_cycle(set_valid, set_filter, flip_clear, flip_view);

    // Lookup reads, checked EccLat cycles later
    if (lookups.size() != 0 && lookups[0].due == cycle) begin
      lookup_t l;
      logic known;
      l = lookups.pop_front();
      known = rd_cfg === l.value || (l.moving && rd_cfg === l.value_next);
      if (l.bad && !l.moving) begin
        if (rd_ue !== 1'b1) begin
          fail($sformatf("lookup of %0d view %0d missed its ue", l.filter, l.view));
        end
        n_lookup_ue++;
      end else if (!(l.moving && l.bad) && rd_ue !== 1'b0) begin
        fail($sformatf("lookup of %0d view %0d gave ue", l.filter, l.view));
      end else if (rd_ue === 1'b0 && !known) begin
        fail($sformatf("lookup of %0d view %0d: %h, model %h", l.filter, l.view, rd_cfg, l.value));
      end
      n_lookups++;
    end
    if (rd_valid) begin
      lookup_t l;
      l.due = cycle + EccLat;
      l.view = rd_view;
      l.filter = rd_filter;
      l.value = cfg_m[rd_view][rd_filter];
      l.value_next = cfg_next[rd_view][rd_filter];
      l.moving = cfg_moving[rd_view][rd_filter];
      l.bad = cfg_bad[rd_view][rd_filter];
      lookups.push_back(l);
    end

    // Counter updates, in the order the unit takes them
    sdu_taken = sdu_valid && sdu_ready;
    if (sdu_valid && !sdu_ready && init_done) begin
      refuse_run++;
    end else if (refuse_run != 0) begin
      refuse_hist[refuse_run>7?7 : refuse_run]++;
      refuse_run = 0;
    end
    if (refuse_run > refuse_max) refuse_max = refuse_run;
    if (sdu_taken) begin
      apply_update(sdu);
      n_sdu++;
    end
    if (cnt_valid) begin
      apply_update(cnt);
      n_stage++;
    end

    // Commands
    if (cmd_valid && cmd_ready) accept_command();
    if (rsp_valid) begin
      if (!cmd_busy) fail("response without a command");
      finish_command(rsp, allow_ue);
    end

    if (ecc_corr) n_corr++;
    if (ecc_uncorr) n_uncorr++;
    if (ue_evt_valid) evt_seen.push_back(ue_evt);
  endtask

  task automatic step(logic allow_ue = 1'b0);
    drive();
    @(negedge clk);
    sample (allow_ue);
    @(posedge clk);
    cycle++;
  endtask

  // Runs until no command, update or lookup is in flight
  task automatic settle();
    int unsigned waited;
    waited = 0;
    while (cmd_busy || (sdu_valid && !sdu_taken) || lookups.size() != 0) begin
      step();
      if (++waited > Timeout) fail("traffic never settled");
    end
    repeat (8) step();
  endtask

  task automatic run_command(tbl_cmd_t c, logic allow_ue = 1'b0);
    int unsigned waited;
    waited = 0;
    while (cmd_busy) step();
    start_command(c);
    while (cmd_busy) begin
      step(allow_ue);
      if (++waited > Timeout) fail($sformatf("%s never answered", c.op.name()));
    end
  endtask

  function automatic tbl_cmd_t make_cmd(tbl_op_e op, int unsigned target, int unsigned index,
                                        logic [CmdDataW-1:0] data = '0, int unsigned count = 1,
                                        logic view = 1'b0);
    tbl_cmd_t c;
    c = '0;
    c.op = op;
    c.target = 4'(target);
    c.index = CmdIndexW'(index);
    c.count = CmdIndexW'(count);
    c.data = data;
    c.view = view;
    return c;
  endfunction

  task automatic run_walk(output logic [31:0] crc, output logic ue);
    int unsigned waited;
    waited = 0;
    walk_start <= 1'b1;
    step();
    walk_start <= 1'b0;
    step();
    while (!walk_done) begin
      step();
      if (++waited > Timeout) fail("walk never done");
    end
    crc = walk_crc;
    ue  = walk_ue;
  endtask

  task automatic check_walk(string what);
    logic [31:0] crc;
    logic ue;
    run_walk(crc, ue);
    if (ue !== shadow_bad(!epoch)) fail($sformatf("%s: walk ue %b", what, ue));
    if (!ue && crc !== shadow_crc(!epoch)) begin
      fail($sformatf("%s: walk checksum %h, model %h", what, crc, shadow_crc(!epoch)));
    end
  endtask

  task automatic flip_cfg_bits(logic view, int unsigned filter, int unsigned bits);
    int unsigned first;
    first = $urandom_range(CfgW - 6);
    u_dut.u_cfg_ram.u_ram.mem[view * NumFilters + filter][first] =
        !u_dut.u_cfg_ram.u_ram.mem[view * NumFilters + filter][first];
    if (bits > 1) begin
      u_dut.u_cfg_ram.u_ram.mem[view * NumFilters + filter][first+3] =
          !u_dut.u_cfg_ram.u_ram.mem[view * NumFilters + filter][first+3];
      cfg_bad[view][filter] = 1'b1;
    end
  endtask

  task automatic flip_count_bits(int unsigned filter, int unsigned bits);
    int unsigned first;
    first = $urandom_range(CountWordW - 6);
    u_dut.u_counters.u_ram.u_ram.mem[filter][first] =
        !u_dut.u_counters.u_ram.u_ram.mem[filter][first];
    if (bits > 1) begin
      u_dut.u_counters.u_ram.u_ram.mem[filter][first+4] =
          !u_dut.u_counters.u_ram.u_ram.mem[filter][first+4];
    end
  endtask

  task automatic quiet();
    lookups_on = 1'b0;
    stage_on = 1'b0;
    sdu_on = 1'b0;
    sdu_burst = 1'b0;
    flags_on = 1'b0;
    cmd_random = 1'b0;
    epoch_random = 1'b0;
    flip_clears_on = 1'b0;
    settle();
  endtask

  task automatic read_counters(int unsigned filter, logic allow_ue = 1'b0);
    run_command(make_cmd(TBL_READ, 1, filter), allow_ue);
    run_command(make_cmd(TBL_READ, 2, filter), allow_ue);
  endtask

  // DIRECTED CASES

  task automatic test_config_commands();
    filter_cfg_t image;
    tbl_cmd_t c;
    logic shadow;
    logic [31:0] check;
    quiet();
    shadow = !epoch;

    // The bench's CRC against the standard check value of "123456789"
    check  = 32'hFFFF_FFFF;
    for (int unsigned b = 0; b < 9; b++) check = crc32_byte(check, 8'h31 + 8'(b));
    if (~check !== 32'hCBF4_3926) fail("bench CRC-32 wrong");

    // Boot image, and a walk of it
    for (int unsigned i = 0; i < NumFilters; i += 7) begin
      run_command(make_cmd(TBL_READ, 0, i, '0, 1, 1'b0));
      run_command(make_cmd(TBL_READ, 0, i, '0, 1, 1'b1));
      read_counters(i);
    end
    check_walk("boot image");

    // A write reaches the shadow bank only
    image = random_cfg();
    run_command(make_cmd(TBL_WRITE, 0, 5, CmdDataW'(image)));
    run_command(make_cmd(TBL_READ, 0, 5, '0, 1, shadow));
    run_command(make_cmd(TBL_READ, 0, 5, '0, 1, !shadow));
    if (cfg_m[shadow][5] !== image || cfg_m[!shadow][5] !== '0) fail("write not in the shadow");
    c = make_cmd(TBL_REPAIR, 0, 6, CmdDataW'(random_cfg()));
    c.view = !shadow;
    run_command(c);
    run_command(make_cmd(TBL_FILL, 0, 10, CmdDataW'(random_cfg()), 20));
    run_command(make_cmd(TBL_FILL, 0, 30, CmdDataW'(random_cfg()), 0));
    run_command(make_cmd(TBL_FILL, 0, NumFilters - 4, CmdDataW'(random_cfg()), 5));
    run_command(make_cmd(TBL_WRITE, 0, NumFilters, CmdDataW'(random_cfg())));
    run_command(make_cmd(TBL_WRITE, 3, 1, CmdDataW'(random_cfg())));
    run_command(make_cmd(TBL_NOP, 9, 1));
    run_command(make_cmd(TBL_INSERT, 0, 1));
    run_command(make_cmd(TBL_FIND, 1, 1));
    for (int unsigned i = 0; i < 32; i++) run_command(make_cmd(TBL_READ, 0, i, '0, 1, i[0]));
    check_walk("after writes");

    // SYNC copies the active bank over the shadow
    epoch <= !epoch;
    step();
    run_command(make_cmd(TBL_FILL, 0, 0, CmdDataW'(random_cfg()), 8));
    check_walk("after a flip");
    run_command(make_cmd(TBL_SYNC, 0, 0));
    for (int unsigned i = 0; i < NumFilters; i += 3) begin
      run_command(make_cmd(TBL_READ, 0, i, '0, 1, 1'b0));
      run_command(make_cmd(TBL_READ, 0, i, '0, 1, 1'b1));
    end
    for (int unsigned i = 0; i < NumFilters; i++) begin
      if (cfg_m[0][i] !== cfg_m[1][i]) fail("SYNC left the banks apart");
    end
    check_walk("after SYNC");

    // A fill that meets a flip stops, and what it wrote is a prefix of its range
    image = random_cfg();
    protect_due = 1'b1;
    shadow = !epoch;
    start_command(make_cmd(TBL_FILL, 0, 0, CmdDataW'(image), NumFilters));
    repeat (NumFilters / 2) step();
    epoch <= !epoch;
    while (cmd_busy) step();
    protect_due = 1'b0;
    raw_read = 1'b1;
    for (int unsigned i = 0; i < NumFilters; i++) begin
      run_command(make_cmd(TBL_READ, 0, i, '0, 1, shadow));
      if (filter_cfg_t'(last_rsp.data[CfgW-1:0]) == image) begin
        if (i != 0 && cfg_m[shadow][i-1] != image) fail("stopped fill left a gap");
        cfg_m[shadow][i] = image;
      end else if (filter_cfg_t'(last_rsp.data[CfgW-1:0]) != cfg_m[shadow][i]) begin
        fail($sformatf("stopped fill changed word %0d", i));
      end
    end
    raw_read = 1'b0;
    if (cfg_m[shadow][0] != image || cfg_m[shadow][NumFilters-1] == image) begin
      fail("fill not stopped inside its range");
    end
    check_walk("after the stopped fill");
  endtask

  task automatic test_walk_under_load();
    logic [31:0] crc;
    logic ue;
    quiet();
    for (int unsigned i = 0; i < 12; i++) begin
      run_command(make_cmd(TBL_WRITE, 0, $urandom_range(NumFilters - 1), CmdDataW'(random_cfg())));
    end
    lookups_on = 1'b1;
    stage_on = 1'b1;
    sdu_on = 1'b1;
    scrub_en <= 1'b1;
    check_walk("under load");

    // A walk started again in the middle gives the checksum of one whole pass
    walk_start <= 1'b1;
    step();
    walk_start <= 1'b0;
    repeat ($urandom_range(20, 200)) step();
    check_walk("restarted");
    quiet();
  endtask

  task automatic test_config_ecc();
    int unsigned corr_before;
    int unsigned uncorr_before;
    logic shadow;
    quiet();
    scrub_en <= 1'b0;
    repeat (20) step();
    shadow = !epoch;
    for (int unsigned i = 40; i < 44; i++) begin
      run_command(make_cmd(TBL_WRITE, 0, i, CmdDataW'(random_cfg())));
    end
    evt_seen.delete();
    corr_before   = n_corr;
    uncorr_before = n_uncorr;
    flip_cfg_bits(shadow, 40, 1);
    flip_cfg_bits(shadow, 41, 2);
    flip_cfg_bits(!shadow, 42, 2);

    // Lookups see the corrected word and the uncorrectable ones
    lookups_on = 1'b1;
    for (int unsigned i = 0; i < 3; i++) begin
      force_lookup_view   = (i == 2) ? int'(!shadow) : int'(shadow);
      force_lookup_filter = 40 + i;
      repeat (SlotCycles) step();
    end
    lookups_on = 1'b0;
    settle();
    if (n_lookup_ue < 2) fail("uncorrectable configuration not seen by lookups");

    // Commands report the word, count nothing
    run_command(make_cmd(TBL_READ, 0, 41, '0, 1, shadow));
    run_command(make_cmd(TBL_READ, 0, 40, '0, 1, shadow));
    if (evt_seen.size() != 1 || evt_seen[0].target != 0 || evt_seen[0].index != 41) begin
      fail("uncorrectable configuration read not reported");
    end
    if (n_corr != corr_before || n_uncorr != uncorr_before) fail("commands counted ECC events");
    check_walk("shadow with an uncorrectable word");
    if (evt_seen.size() != 2) fail("walk did not report its uncorrectable word");

    // SYNC skips the uncorrectable active word and reports it
    evt_seen.delete();
    run_command(make_cmd(TBL_SYNC, 0, 0));
    if (evt_seen.size() != 1 || evt_seen[0].index != 42) fail("SYNC did not report its word");
    if (cfg_bad[shadow][41]) fail("SYNC did not replace the shadow word");
    check_walk("after SYNC over an uncorrectable word");

    // Scrub corrects the single error once and reports the double one each pass
    flip_cfg_bits(shadow, 40, 1);
    evt_seen.delete();
    corr_before   = n_corr;
    uncorr_before = n_uncorr;
    scrub_en <= 1'b1;
    repeat (3 * ScrubPass) step();
    scrub_en <= 1'b0;
    repeat (40) step();
    if (n_corr != corr_before + 1)
      fail($sformatf("scrub corrected %0d words", n_corr - corr_before));
    if (n_uncorr < uncorr_before + 2 || n_uncorr - uncorr_before != evt_seen.size()) begin
      fail("scrub did not count and report the uncorrectable word each pass");
    end
    foreach (evt_seen[k]) begin
      if (evt_seen[k].target != 0 || evt_seen[k].index != 42) fail("scrub reported another word");
    end

    // Repair of the word, once its bank is the shadow
    epoch <= !epoch;
    step();
    run_command(make_cmd(TBL_REPAIR, 0, 42, CmdDataW'(random_cfg())));
    run_command(make_cmd(TBL_READ, 0, 42, '0, 1, !epoch));
    check_walk("after repair");
  endtask

  task automatic test_counters();
    counters_t zero_invalid;
    counters_t all_ones;
    filter_count_t update;
    int unsigned corr_before;
    int unsigned uncorr_before;
    quiet();
    zero_invalid = '0;
    zero_invalid.invalid = 1'b1;

    // Updates of one filter in the same and neighbouring cycles, reads between them
    force_filter = 7;
    stage_on = 1'b1;
    sdu_on = 1'b1;
    sdu_burst = 1'b1;
    for (int unsigned i = 0; i < 40; i++) begin
      run_command(make_cmd(TBL_READ, 1 + (i % 2), 7));
      repeat ($urandom_range(4)) step();
    end
    stage_on = 1'b0;
    sdu_on = 1'b0;
    sdu_burst = 1'b0;
    settle();
    read_counters(7);
    force_filter = -1;

    // Clears raced by updates of the filter they clear
    for (int unsigned trial = 0; trial < 6; trial++) begin
      int unsigned lead;
      counters_t found;
      counters_t candidate;
      logic [CmdDataW-1:0] low;
      logic [CmdDataW-1:0] high;
      logic match;
      race_filter = 9;
      race_log.delete();
      race_accept = 0;
      race_response = 0;
      force_filter = 9;
      stage_on = 1'b1;
      sdu_on = 1'b1;
      sdu_burst = 1'b1;
      lead = $urandom_range(24);
      repeat (lead) step();
      if (trial % 2 == 0) start_command(make_cmd(TBL_WRITE, 1, 9, '1));
      else start_command(make_cmd(TBL_FILL, 2, 8, '1, 3));
      while (cmd_busy) step();
      repeat ($urandom_range(12)) step();
      stage_on = 1'b0;
      sdu_on = 1'b0;
      sdu_burst = 1'b0;
      settle();
      race_filter = -1;
      force_filter = -1;
      raw_read = 1'b1;
      run_command(make_cmd(TBL_READ, 1, 9));
      low = last_rsp.data;
      run_command(make_cmd(TBL_READ, 2, 9));
      high = last_rsp.data;
      raw_read = 1'b0;
      match = 1'b0;
      for (int unsigned cut = race_accept; cut <= race_response; cut++) begin
        candidate = '0;
        for (int unsigned k = cut; k < race_log.size(); k++) begin
          candidate.matching += 64'(race_log[k].matching);
          candidate.passing += 64'(race_log[k].passing);
          candidate.not_passing += 64'(race_log[k].not_passing);
          candidate.passing_sdu += 64'(race_log[k].passing_sdu);
          candidate.not_passing_sdu += 64'(race_log[k].not_passing_sdu);
          candidate.red += 64'(race_log[k].red);
        end
        if (count_image(candidate, 1'b0) === low && count_image(candidate, 1'b1) === high) begin
          match = 1'b1;
          found = candidate;
        end
      end
      if (!match) begin
        fail($sformatf(
             "raced clear: %h %h fits no cut between %0d and %0d of %0d updates",
             low,
             high,
             race_accept,
             race_response,
             race_log.size()
             ));
      end
      set_counters(9, found);
    end
    read_counters(9);
    read_counters(8);
    read_counters(10);

    // Wrap: every counter at 2^64 - 1 takes one more
    enc_data = {1'b0, {(CountWordW - 1) {1'b1}}};
    #1;
    u_dut.u_counters.u_ram.u_ram.mem[20] = enc_code;
    all_ones = '1;
    all_ones.invalid = 1'b0;
    set_counters(20, all_ones);
    read_counters(20);
    update = '1;
    update.filter = 20;
    next_cnt_valid = 1'b1;
    next_cnt = update;
    step();
    settle();
    read_counters(20);
    if (now_of(20) !== '0) fail("counters did not wrap to zero");

    // Uncorrectable and corrected words met by reads, an update and scrub
    scrub_en <= 1'b0;
    repeat (40) step();
    for (int unsigned i = 24; i < 29; i++) begin
      force_filter = i;
      repeat (3) begin
        next_cnt_valid = 1'b1;
        next_cnt = random_stage_count();
        repeat (SlotCycles) step();
      end
    end
    force_filter = -1;
    settle();
    evt_seen.delete();
    corr_before   = n_corr;
    uncorr_before = n_uncorr;
    flip_count_bits(24, 1);
    flip_count_bits(25, 2);
    flip_count_bits(26, 2);
    flip_count_bits(27, 2);
    flip_count_bits(28, 1);

    read_counters(24);
    if (n_corr != corr_before + 1) fail("corrected counter read not counted once");
    run_command(make_cmd(TBL_READ, 2, 25), 1'b1);
    repeat (4) step();
    if (last_rsp.status != ST_UE) fail("uncorrectable counter read not answered ST_UE");
    if (evt_seen.size() != 1 || evt_seen[0].target != 2 || evt_seen[0].index != 25) begin
      fail("uncorrectable counter read not reported with its target");
    end
    read_counters(25);
    if (now_of(25) !== zero_invalid) fail("uncorrectable counter word not left zeroed");

    update = '0;
    update.filter = 26;
    update.matching = 1'b1;
    update.not_passing = 1'b1;
    set_counters(26, zero_invalid);
    next_cnt_valid = 1'b1;
    next_cnt = update;
    step();
    settle();
    if (n_uncorr != uncorr_before + 2 || evt_seen.size() != 1) begin
      fail("uncorrectable update not counted, or reported as found by a command");
    end
    read_counters(26);

    evt_seen.delete();
    scrub_en <= 1'b1;
    repeat (NumFilters * SlotCycles + 64) step();
    scrub_en <= 1'b0;
    repeat (40) step();
    if (evt_seen.size() != 1 || evt_seen[0].target != 1 || evt_seen[0].index != 27) begin
      fail($sformatf("scrub reported %0d counter words", evt_seen.size()));
    end
    if (n_uncorr != uncorr_before + 3 || n_corr != corr_before + 2) begin
      fail("scrub did not count the counter words it fixed");
    end
    set_counters(27, zero_invalid);
    read_counters(27);
    corr_before = n_corr;
    read_counters(28);
    if (n_corr != corr_before) fail("scrub did not write the corrected counter word back");
    run_command(make_cmd(TBL_WRITE, 1, 27, '1));
    read_counters(27);
    if (now_of(27) !== '0) fail("clear left invalid set");

    // Commands the counter targets refuse
    run_command(make_cmd(TBL_READ, 1, NumFilters));
    run_command(make_cmd(TBL_FILL, 2, NumFilters - 2, '0, 3));
    run_command(make_cmd(TBL_FILL, 2, 3, '0, 0));
    run_command(make_cmd(TBL_DELETE, 2, 3));
    run_command(make_cmd(TBL_NOP, 1, 3));
  endtask

  // Scrub of both RAMs with errors in every word, so that both report in the same cycles. The
  // rounds start at different phases of the two scrubs.
  int unsigned n_meet[3];

  always @(negedge clk) begin
    if (u_dut.maint_corr && u_dut.count_corr) n_meet[0]++;
    if (u_dut.maint_uncorr && u_dut.count_uncorr) n_meet[1]++;
    if (u_dut.maint_evt_valid && u_dut.count_evt_valid) n_meet[2]++;
  end

  task automatic test_ecc_collisions();
    int unsigned corr_before;
    int unsigned uncorr_before;
    int unsigned cfg_events;
    logic [NumFilters-1:0] count_events;
    quiet();
    scrub_en <= 1'b0;
    repeat (40) step();
    for (int unsigned i = 0; i < NumFilters; i++) flip_cfg_bits(1'b0, i, 2);
    for (int unsigned round = 0; round < 10; round++) begin
      for (int unsigned i = 0; i < NumFilters; i++) begin
        flip_cfg_bits(1'b1, i, 1);
        flip_count_bits(i, (round % 2 == 0) ? 2 : 1);
      end
      evt_seen.delete();
      corr_before   = n_corr;
      uncorr_before = n_uncorr;
      repeat ($urandom_range(SlotCycles)) step();
      scrub_en <= 1'b1;
      lookups_on = 1'b1;
      // Reads of the corrected bank move the sequencer's phase
      for (int unsigned k = 0; k < 3 * NumFilters * SlotCycles; k++) begin
        if (!cmd_busy && $urandom_range(40) == 0) begin
          start_command(make_cmd(TBL_READ, 0, $urandom_range(NumFilters - 1), '0, 1, 1'b1));
        end
        step();
      end
      lookups_on = 1'b0;
      scrub_en <= 1'b0;
      settle();
      cfg_events   = 0;
      count_events = '0;
      foreach (evt_seen[k]) begin
        if (evt_seen[k].target == 0) begin
          cfg_events++;
        end else if (evt_seen[k].target == 1 && !count_events[evt_seen[k].index]) begin
          count_events[evt_seen[k].index] = 1'b1;
        end else begin
          fail($sformatf(
               "scrub reported target %0d index %0d", evt_seen[k].target, evt_seen[k].index));
        end
      end
      if (count_events != ((round % 2 == 0) ? '1 : '0)) fail("scrub missed a counter word");
      if (cfg_events < 2 * NumFilters || n_uncorr - uncorr_before != evt_seen.size()) begin
        fail($sformatf(
             "%0d uncorrectable words counted, %0d reported",
             n_uncorr - uncorr_before,
             evt_seen.size()
             ));
      end
      if (n_corr - corr_before != ((round % 2 == 0) ? NumFilters : 2 * NumFilters)) begin
        fail($sformatf("%0d corrected words counted", n_corr - corr_before));
      end
      for (int unsigned i = 0; i < NumFilters && round % 2 == 0; i++) begin
        set_counters(i, '0);
        history[i][0].invalid = 1'b1;
      end
    end
    $display("reports in one cycle: %0d corrected, %0d uncorrectable, %0d logged", n_meet[0],
             n_meet[1], n_meet[2]);
    if (n_meet[0] == 0 || n_meet[1] == 0 || n_meet[2] == 0) fail("no two reports met");

    // SYNC over a bank that is uncorrectable to its last word
    if (epoch) begin
      epoch <= 1'b0;
      step();
    end
    run_command(make_cmd(TBL_SYNC, 0, 0));

    // Every word written again
    for (int unsigned i = 0; i < NumFilters; i += 5) read_counters(i);
    run_command(make_cmd(TBL_FILL, 1, 0, '0, NumFilters));
    for (int unsigned bank = 0; bank < 2; bank++) begin
      run_command(make_cmd(TBL_FILL, 0, 0, CmdDataW'(random_cfg()), NumFilters));
      epoch <= !epoch;
      step();
    end
    check_walk("after the rewrite");
  endtask

  task automatic test_flags();
    filter_cfg_t image;
    quiet();

    // Filters 1 and 3 clear at activation in one bank, no filter in the other
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned i = 1; i < 4; i++) begin
        image = random_cfg();
        image.clear_at_act = bank == 0 && i != 2;
        run_command(make_cmd(TBL_WRITE, 0, i, CmdDataW'(image)));
      end
      epoch <= !epoch;
      step();
    end

    // Several ports in one cycle, one filter twice and one beyond the filters
    next_set_valid = '1;
    next_set_filter[0] = 1;
    next_set_filter[1] = 2;
    next_set_filter[2] = 3;
    next_set_filter[3] = 1;
    repeat (3) step();
    if (flags_m[3:1] != 3'b111) fail("flags not set by several ports");
    next_set_valid = '0;
    next_set_valid[2] = 1'b1;
    next_set_filter[2] = FilterW'(NumFilters + 3);
    repeat (3) step();

    // A clear from the bank without the bits leaves every flag
    next_flip_clear = 1'b1;
    next_flip_view  = epoch;
    repeat (3) step();
    if (flags_m[3:1] != 3'b111) fail("clear without the bits changed a flag");

    // The clear from the bank with the bits, with filter 3 set again in the same cycle
    next_flip_clear = 1'b1;
    next_flip_view = !epoch;
    next_set_valid = '0;
    next_set_valid[1] = 1'b1;
    next_set_filter[1] = 3;
    repeat (3) step();
    if (flags_m[3:1] != 3'b110) fail("flip clear outcome wrong");
    if (n_set_at_clear == 0) fail("set in the clear cycle not drawn");

    // A set of a filter already blocked raises no interrupt
    next_set_valid = '0;
    next_set_valid[0] = 1'b1;
    next_set_filter[0] = 2;
    repeat (3) step();

    // Command writes of every target leave the flags
    run_command(make_cmd(TBL_FILL, 0, 0, '1, NumFilters));
    run_command(make_cmd(TBL_FILL, 1, 0, '1, NumFilters));
    run_command(make_cmd(TBL_WRITE, 2, 3, '1));
    repeat (3) step();
  endtask

  // SEQUENCE

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    epoch = 1'b0;
    rd_valid = 1'b0;
    rd_view = 1'b0;
    rd_filter = '0;
    blk_filter = '0;
    set_valid = '0;
    set_filter = '0;
    flip_clear = 1'b0;
    flip_view = 1'b0;
    cnt_valid = 1'b0;
    cnt = '0;
    sdu_valid = 1'b0;
    sdu = '0;
    scrub_en <= 1'b1;
    walk_start = 1'b0;
    enc_data = '0;
    cmd_busy = 1'b0;
    count_blocked = '0;
    flags_m = '0;
    rise_m = 1'b0;
    race_filter = -1;
    raw_read = 1'b0;
    protect_due = 1'b0;
    force_filter = -1;
    force_lookup_filter = -1;
    force_lookup_view = 0;
    next_set_valid = '0;
    next_set_filter = '0;
    next_flip_clear = 1'b0;
    next_flip_view = 1'b0;
    next_cnt_valid = 1'b0;
    next_cnt = '0;
    last_filter = '0;
    sdu_taken = 1'b0;
    refuse_run = 0;
    refuse_max = 0;
    foreach (refuse_hist[k]) refuse_hist[k] = 0;
    foreach (n_meet[k]) n_meet[k] = 0;
    n_lookups = 0;
    n_lookup_ue = 0;
    n_stage = 0;
    n_sdu = 0;
    n_same_filter = 0;
    n_reads = 0;
    n_raced_reads = 0;
    n_cfg_writes = 0;
    n_count_clears = 0;
    n_refused = 0;
    n_syncs = 0;
    n_multi_set = 0;
    n_set_at_clear = 0;
    n_cleared = 0;
    n_rises = 0;
    n_corr = 0;
    n_uncorr = 0;
    for (int unsigned v = 0; v < 2; v++) begin
      for (int unsigned i = 0; i < NumFilters; i++) begin
        cfg_m[v][i] = '0;
        cfg_bad[v][i] = 1'b0;
        cfg_next[v][i] = '0;
        cfg_moving[v][i] = 1'b0;
      end
    end
    for (int unsigned i = 0; i < NumFilters; i++) history[i].push_back('0);
    lookups_on = 1'b0;
    stage_on = 1'b0;
    sdu_on = 1'b0;
    sdu_burst = 1'b0;
    flags_on = 1'b0;
    cmd_random = 1'b0;
    epoch_random = 1'b0;
    flip_clears_on = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    while (!init_done) @(posedge clk);

    $display("cycle %0d: config commands", cycle);
    test_config_commands();
    $display("cycle %0d: flags", cycle);
    test_flags();
    $display("cycle %0d: walk under load", cycle);
    test_walk_under_load();

    // Random traffic, flags and commands of every target over clean words
    $display("cycle %0d: random traffic", cycle);
    lookups_on = 1'b1;
    stage_on = 1'b1;
    sdu_on = 1'b1;
    flags_on = 1'b1;
    cmd_random = 1'b1;
    epoch_random = 1'b1;
    flip_clears_on = 1'b1;
    scrub_en <= 1'b1;
    for (int unsigned i = 0; i < RandomCycles; i++) begin
      sdu_burst = (i / 500) % 3 == 1;
      step();
    end
    quiet();
    if (n_corr != 0 || n_uncorr != 0 || evt_seen.size() != 0) fail("ECC events without an error");
    for (int unsigned i = 0; i < NumFilters; i++) read_counters(i);

    $display("cycle %0d: counters", cycle);
    test_counters();
    $display("cycle %0d: config ecc", cycle);
    test_config_ecc();
    $display("cycle %0d: ecc collisions", cycle);
    test_ecc_collisions();
    quiet();

    $display("%0d lookups (%0d uncorrectable), %0d stage and %0d SDU updates", n_lookups,
             n_lookup_ue, n_stage, n_sdu);
    $display("%0d updates after one of the same filter, %0d reads (%0d raced an update)",
             n_same_filter, n_reads, n_raced_reads);
    $display("%0d configuration writes, %0d syncs, %0d counter clears, %0d refused", n_cfg_writes,
             n_syncs, n_count_clears, n_refused);
    $display("flags: %0d multi-port sets, %0d sets at a clear, %0d effective clears, %0d rises",
             n_multi_set, n_set_at_clear, n_cleared, n_rises);
    $display("SDU refusal runs: 1: %0d, 2: %0d, 3: %0d, 4: %0d, longest %0d cycles",
             refuse_hist[1], refuse_hist[2], refuse_hist[3], refuse_hist[4], refuse_max);
    if (refuse_max > CountStall) fail($sformatf("SDU refused %0d cycles in a row", refuse_max));
    if (refuse_max < 3 || n_same_filter == 0 || n_raced_reads == 0 || n_cfg_writes == 0 ||
        n_syncs == 0 || n_count_clears == 0 || n_refused == 0 || n_multi_set == 0 ||
        n_cleared == 0 || n_rises == 0) begin
      fail("a case was never drawn");
    end
    $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG

  initial begin
    repeat (RandomCycles + 20 * ScrubPass + 200000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
