// Arm-walk checksums of the ACL, the IPv4 label table and the trie at unit level.
module tb_walk_tables;
  import wg_pkg::*;

  localparam build_e Build = BUILD_SMALL;
  localparam string CaseFile = "dv/tests/cases/walk_small.txt";
  localparam longint unsigned Watchdog = 200000;
  localparam int unsigned NumUnits = 3;
  localparam int unsigned UnitAcl = 0;
  localparam int unsigned UnitLabel = 1;
  localparam int unsigned UnitTrie = 2;
  localparam int unsigned TableOf[NumUnits] = '{0, 2, 6};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // UNITS

  logic [NumUnits-1:0] cmd_valid;
  logic [NumUnits-1:0] cmd_ready;
  tbl_cmd_t [NumUnits-1:0] cmd;
  logic [NumUnits-1:0] rsp_valid;
  tbl_rsp_t [NumUnits-1:0] rsp;
  logic walk_start;
  logic [NumUnits-1:0] walk_done;
  logic [NumUnits-1:0][CrcW-1:0] walk_crc;
  logic [NumUnits-1:0] walk_ue;
  logic [NumUnits-1:0] init_done;
  logic acl_ue_evt_valid;
  logic trie_ue_evt_valid;
  ue_loc_t trie_ue_evt;
  ue_loc_t trie_ue_events[$];
  int unsigned acl_ue_events = 0;
  ue_loc_t acl_ue_evt;
  ue_loc_t acl_ue_last;
  logic trie_scrub_en = 1'b1;

  always @(negedge clk) begin
    if (rst_n && trie_ue_evt_valid) trie_ue_events.push_back(trie_ue_evt);
    if (rst_n && acl_ue_evt_valid) begin
      acl_ue_events++;
      acl_ue_last = acl_ue_evt;
    end
  end

  wg_acl_scan #(
      .Build(Build)
  ) u_acl (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .epoch_i       (1'b0),
      .start_i       (1'b0),
      .key_i         ('0),
      .start_epoch_i (1'b0),
      .res_valid_o   (),
      .res_o         (),
      .cmd_valid_i   (cmd_valid[UnitAcl]),
      .cmd_ready_o   (cmd_ready[UnitAcl]),
      .cmd_i         (cmd[UnitAcl]),
      .rsp_valid_o   (rsp_valid[UnitAcl]),
      .rsp_o         (rsp[UnitAcl]),
      .walk_start_i  (walk_start),
      .walk_done_o   (walk_done[UnitAcl]),
      .walk_crc_o    (walk_crc[UnitAcl]),
      .walk_ue_o     (walk_ue[UnitAcl]),
      .ue_evt_valid_o(acl_ue_evt_valid),
      .ue_evt_o      (acl_ue_evt),
      .init_done_o   (init_done[UnitAcl]),
      .ecc_corr_o    (),
      .ecc_uncorr_o  ()
  );

  wg_hash_table #(
      .Build  (Build),
      .KeyW   (Ipv4KeyW),
      .ResW   (LabelW),
      .Buckets(build_cfg(Build).label_buckets)
  ) u_label (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .epoch_i     (1'b0),
      .lkp_valid_i (1'b0),
      .lkp_key_i   ('0),
      .lkp_epoch_i (1'b0),
      .res_valid_o (),
      .res_o       (),
      .cmd_valid_i (cmd_valid[UnitLabel]),
      .cmd_ready_o (cmd_ready[UnitLabel]),
      .cmd_i       (cmd[UnitLabel]),
      .rsp_valid_o (rsp_valid[UnitLabel]),
      .rsp_o       (rsp[UnitLabel]),
      .walk_start_i(walk_start),
      .walk_done_o (walk_done[UnitLabel]),
      .walk_crc_o  (walk_crc[UnitLabel]),
      .walk_ue_o   (walk_ue[UnitLabel]),
      .init_done_o (init_done[UnitLabel]),
      .ecc_corr_o  (),
      .ecc_uncorr_o()
  );

  wg_trie #(
      .Build(Build)
  ) u_trie (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .epoch_i       (1'b0),
      .start_i       (1'b0),
      .family_i      (1'b0),
      .addr_i        ('0),
      .start_epoch_i (1'b0),
      .res_valid_o   (),
      .res_o         (),
      .cmd_valid_i   (cmd_valid[UnitTrie]),
      .cmd_ready_o   (cmd_ready[UnitTrie]),
      .cmd_i         (cmd[UnitTrie]),
      .rsp_valid_o   (rsp_valid[UnitTrie]),
      .rsp_o         (rsp[UnitTrie]),
      .init_done_o   (init_done[UnitTrie]),
      .ecc_corr_o    (),
      .ecc_uncorr_o  (),
      .walk_start_i  (walk_start),
      .walk_done_o   (walk_done[UnitTrie]),
      .walk_crc_o    (walk_crc[UnitTrie]),
      .walk_ue_o     (walk_ue[UnitTrie]),
      .scrub_en_i    (trie_scrub_en),
      .ue_evt_valid_o(trie_ue_evt_valid),
      .ue_evt_o      (trie_ue_evt)
  );

  int unsigned errors = 0;

  task automatic fail(string what);
    errors++;
    $display("TEST FAILED: %s (cycle %0d)", what, cycle);
  endtask

  task automatic fatal(string what);
    fail(what);
    $finish;
  endtask

  // HOST COMMANDS

  wg_tbl_host u_acl_host (
      .clk_i      (clk),
      .cmd_valid_o(cmd_valid[UnitAcl]),
      .cmd_ready_i(cmd_ready[UnitAcl]),
      .cmd_o      (cmd[UnitAcl]),
      .rsp_valid_i(rsp_valid[UnitAcl]),
      .rsp_i      (rsp[UnitAcl])
  );

  wg_tbl_host u_label_host (
      .clk_i      (clk),
      .cmd_valid_o(cmd_valid[UnitLabel]),
      .cmd_ready_i(cmd_ready[UnitLabel]),
      .cmd_o      (cmd[UnitLabel]),
      .rsp_valid_i(rsp_valid[UnitLabel]),
      .rsp_i      (rsp[UnitLabel])
  );

  wg_tbl_host u_trie_host (
      .clk_i      (clk),
      .cmd_valid_o(cmd_valid[UnitTrie]),
      .cmd_ready_i(cmd_ready[UnitTrie]),
      .cmd_o      (cmd[UnitTrie]),
      .rsp_valid_i(rsp_valid[UnitTrie]),
      .rsp_i      (rsp[UnitTrie])
  );

  task automatic send(input int unsigned unit, input tbl_cmd_t command, output tbl_status_e status);
    tbl_rsp_t response;
    case (unit)
      UnitAcl:   u_acl_host.send(command, Watchdog, response);
      UnitLabel: u_label_host.send(command, Watchdog, response);
      default:   u_trie_host.send(command, Watchdog, response);
    endcase
    status = response.status;
  endtask

  // Start a walk and wait until every unit is done
  task automatic walk(output longint unsigned cycles);
    longint unsigned start;
    start = cycle;
    walk_start = 1'b1;
    @(negedge clk);
    walk_start = 1'b0;
    while (walk_done != '1) @(negedge clk);
    cycles = cycle - start;
  endtask

  // SEQUENCE

  initial begin
    int file;
    int line_number;
    string line;
    string word;
    string set;
    int unsigned table_id;
    int unsigned op;
    int unsigned target;
    int unsigned index;
    int unsigned slot;
    logic [CmdDataW-1:0] data;
    logic [31:0] value;
    logic [31:0] expected[NumUnits];
    logic [31:0] entrybad_crc;
    logic [8:0] entrybad_mask;
    logic [8:0] mask;
    logic have_entrybad;
    logic [CmdDataW-1:0] entry_data;
    int unsigned entry_index;
    logic have_entry;
    logic [NumUnits-1:0] have;
    logic ended;
    tbl_cmd_t command;
    tbl_status_e status;
    longint unsigned cycles;

    walk_start = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (init_done != '1) @(negedge clk);

    file = $fopen(CaseFile, "r");
    if (file == 0) fatal($sformatf("cannot open %s", CaseFile));
    have = '0;
    have_entrybad = 1'b0;
    have_entry = 1'b0;
    entrybad_mask = '0;
    ended = 1'b0;
    line_number = 0;
    while (!$feof(
        file
    ) && !ended) begin
      line = "";
      void'($fgets(line, file));
      line_number++;
      if (line.len() == 0 || line[0] == "#" || line == "\n") continue;
      void'($sscanf(line, "%s", word));
      if (word == "cmd") begin
        if ($sscanf(line, "cmd %d %d %d %d %h", table_id, op, target, index, data) != 5) begin
          fatal($sformatf("%s:%0d: bad cmd line", CaseFile, line_number));
        end
        // The first trie entry in the view is the one the generator makes wrong
        if (table_id == TableOf[UnitTrie] && target == 1 && data[35:34] != 2'b00 && !have_entry)
        begin
          entry_index = index;
          entry_data  = data;
          have_entry  = 1'b1;
        end
        for (int unit = 0; unit < NumUnits; unit++) begin
          if (TableOf[unit] == table_id) begin
            command = '0;
            command.op = tbl_op_e'(op);
            command.target = 4'(target);
            command.view = 1'b1;
            command.index = CmdIndexW'(index);
            command.data = data;
            send(unit, command, status);
            if (status != ST_OK)
              fail($sformatf("%s:%0d: status %0d", CaseFile, line_number, status));
          end
        end
      end else if (word == "exp") begin
        if ($sscanf(line, "exp %s %d %h", set, slot, value) != 3) begin
          fatal($sformatf("%s:%0d: bad exp line", CaseFile, line_number));
        end
        for (int unit = 0; unit < NumUnits; unit++) begin
          if (set == "match" && TableOf[unit] == slot) begin
            expected[unit] = value;
            have[unit] = 1'b1;
          end
        end
        if (set == "entrybad" && slot == TableOf[UnitTrie]) begin
          entrybad_crc  = value;
          have_entrybad = 1'b1;
        end
      end else if (word == "mask") begin
        if ($sscanf(line, "mask %s %h", set, mask) != 2) begin
          fatal($sformatf("%s:%0d: bad mask line", CaseFile, line_number));
        end
        if (set == "entrybad") entrybad_mask = mask;
      end else if (word == "end") begin
        ended = 1'b1;
      end else if (word != "glob") begin
        fatal($sformatf("%s:%0d: unknown line %s", CaseFile, line_number, line));
      end
    end
    $fclose(file);
    if (!ended || have != '1 || !have_entrybad || !have_entry) begin
      fatal($sformatf("%s: incomplete", CaseFile));
    end
    if (entrybad_mask != 9'h040) fatal("the wrong-entry case does not name the trie alone");

    // Two walks in a row give the same checksums
    for (int pass = 0; pass < 2; pass++) begin
      walk(cycles);
      $display("walk %0d took %0d cycles", pass, cycles);
      for (int unit = 0; unit < NumUnits; unit++) begin
        if (walk_crc[unit] != expected[unit] || walk_ue[unit]) begin
          fail($sformatf(
               "table %0d: walk checksum 0x%08h ue %0b, zlib gives 0x%08h",
               TableOf[unit],
               walk_crc[unit],
               walk_ue[unit],
               expected[unit]
               ));
        end
      end
    end

    // One wrong result index in a shadow entry: the walk gives zlib's checksum of the wrong
    // image, which differs from the expected one, so the arm would be rejected.
    command = '0;
    command.op = TBL_WRITE;
    command.target = 4'd1;
    command.view = 1'b1;
    command.index = CmdIndexW'(entry_index);
    command.data = entry_data ^ (CmdDataW'(1) << 18);
    send(UnitTrie, command, status);
    if (status != ST_OK) fail($sformatf("wrong entry write: status %0d", status));
    walk(cycles);
    if (walk_crc[UnitTrie] != entrybad_crc || walk_crc[UnitTrie] == expected[UnitTrie] ||
        walk_ue[UnitTrie]) begin
      fail($sformatf(
           "wrong entry %0d: walk checksum 0x%08h, zlib gives 0x%08h, expected 0x%08h",
           entry_index,
           walk_crc[UnitTrie],
           entrybad_crc,
           expected[UnitTrie]
           ));
    end
    if (walk_crc[UnitAcl] != expected[UnitAcl] || walk_crc[UnitLabel] != expected[UnitLabel]) begin
      fail("a wrong trie entry changed another table's checksum");
    end
    command.data = entry_data;
    send(UnitTrie, command, status);
    walk(cycles);
    if (status != ST_OK || walk_crc[UnitTrie] != expected[UnitTrie]) begin
      fail("restored entry does not give the expected checksum");
    end

    // A double error in a shadow trie node is reported, by the walk alone
    trie_scrub_en = 1'b0;
    repeat (16) @(negedge clk);
    u_trie.u_node_ram.u_ram.mem[3][1] = !u_trie.u_node_ram.u_ram.mem[3][1];
    u_trie.u_node_ram.u_ram.mem[3][9] = !u_trie.u_node_ram.u_ram.mem[3][9];
    walk(cycles);
    if (!walk_ue[UnitTrie] || walk_ue[UnitAcl] || walk_ue[UnitLabel]) begin
      fail($sformatf("uncorrectable trie node: walk_ue %b", walk_ue));
    end
    @(negedge clk);
    if (acl_ue_events != 0 || trie_ue_events.size() == 0) begin
      fail($sformatf(
           "uncorrectable trie node: %0d ACL and %0d trie events",
           acl_ue_events,
           trie_ue_events.size()
           ));
    end
    foreach (trie_ue_events[i]) begin
      if (trie_ue_events[i].target != 4'd0 || trie_ue_events[i].index != CmdIndexW'(3)) begin
        fail($sformatf(
             "trie event names target %0d index %0d, expected node 3",
             trie_ue_events[i].target,
             trie_ue_events[i].index
             ));
      end
    end

    // A double error in rule 9 of the shadow ACL bank (row 2, lane 1); scrub reads the
    // active bank only, so the walk is the one to report it.
    u_acl.g_lane[1].u_ram.u_ram.mem[{
      1'b1, 4'd2
    }][5] = !u_acl.g_lane[1].u_ram.u_ram.mem[{
      1'b1, 4'd2
    }][5];
    u_acl.g_lane[1].u_ram.u_ram.mem[{
      1'b1, 4'd2
    }][200] = !u_acl.g_lane[1].u_ram.u_ram.mem[{
      1'b1, 4'd2
    }][200];
    walk(cycles);
    @(negedge clk);
    if (!walk_ue[UnitAcl] || acl_ue_events != 1 || acl_ue_last.target != 4'd0 ||
        acl_ue_last.index != CmdIndexW'(9)) begin
      fail($sformatf(
           "uncorrectable ACL row: walk_ue %b, %0d events, last target %0d index %0d",
           walk_ue,
           acl_ue_events,
           acl_ue_last.target,
           acl_ue_last.index
           ));
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
