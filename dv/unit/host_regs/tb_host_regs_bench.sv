// Register file bench: address map, access types and stream registers against the interface note.
module tb_host_regs_bench
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_SMALL
);

  // Sizes of the interface note, by build: ports, calendar, ACL, hashed tables, trie, policers,
  // fixed delays and the stream tables
  typedef struct {
    int unsigned eth_1g;
    int unsigned eth_25g;
    int unsigned can;
    int unsigned slots;
    int unsigned lanes;
    int unsigned rows;
    int unsigned label_buckets;
    int unsigned canrt_buckets;
    int unsigned nodes;
    int unsigned entries;
    int unsigned results;
    int unsigned policers;
    int unsigned delay_1g;
    int unsigned delay_25g;
    int unsigned delay_can;
    int unsigned stream_buckets;
    int unsigned filters;
    int unsigned gates;
    int unsigned gate_list;
    int unsigned meters;
  } sizes_t;

  localparam sizes_t Large = '{
      8,
      2,
      16,
      16,
      16,
      16,
      512,
      1024,
      8192,
      32768,
      2048,
      256,
      320,
      160,
      4160,
      512,
      256,
      32,
      16,
      128
  };
  localparam sizes_t Small = '{
      4,
      0,
      8,
      8,
      4,
      16,
      128,
      128,
      2048,
      8192,
      512,
      64,
      192,
      0,
      1088,
      128,
      64,
      8,
      16,
      32
  };
  localparam sizes_t Size = (Build == BUILD_LARGE) ? Large : Small;

  localparam int unsigned NumEth = Size.eth_1g + Size.eth_25g;
  localparam int unsigned NumCan = Size.can;
  localparam int unsigned NumPorts = NumEth + NumCan;
  localparam int unsigned NumFilters = Size.filters;
  localparam int unsigned NumGates = Size.gates;
  localparam int unsigned NumMeters = Size.meters;
  localparam int unsigned NumTables = 13;
  localparam int unsigned NumCrc = 13;
  localparam int unsigned NumIrqCauses = 11;
  localparam int unsigned IrqStream = 10;
  localparam int unsigned CrcGlobalsSlot = 8;
  localparam int unsigned ReqBits = 669;
  localparam int unsigned ReqWords = 21;
  localparam int unsigned ResultBits = 76;
  localparam int unsigned DataWords = 10;
  localparam longint unsigned Watchdog = 400000;
  localparam int unsigned WaitLimit = 2000;

  localparam bit [1:0] Okay = 2'b00;
  localparam bit [1:0] Slverr = 2'b10;

  // Addresses of the interface note
  localparam bit [15:0] RegStreamSize = 16'h0028;
  localparam bit [15:0] RegGateSize = 16'h002C;
  localparam bit [15:0] RegStatus = 16'h0044;
  localparam bit [15:0] RegEpochResult = 16'h0110;
  localparam bit [15:0] RegExpCrc = 16'h0140;
  localparam bit [15:0] RegWalkCrc = 16'h0180;
  localparam bit [15:0] RegDefaultAction = 16'h0300;
  localparam bit [15:0] RegDefaultEgress = 16'h0304;
  localparam bit [15:0] RegDefaultInfo = 16'h0308;
  localparam bit [15:0] RegSafeAction = 16'h030C;
  localparam bit [15:0] RegSafeEgress = 16'h0310;
  localparam bit [15:0] RegSafeInfo = 16'h0314;
  localparam bit [15:0] RegMacLo = 16'h0318;
  localparam bit [15:0] RegMacHi = 16'h031C;
  localparam bit [15:0] RegStreamMethod = 16'h0320;
  localparam bit [15:0] RegCmdTable = 16'h0400;
  localparam bit [15:0] RegCmdOp = 16'h0404;
  localparam bit [15:0] RegCmdTarget = 16'h0408;
  localparam bit [15:0] RegCmdIndex = 16'h0410;
  localparam bit [15:0] RegCmdGo = 16'h0418;
  localparam bit [15:0] RegCmdStatus = 16'h041C;
  localparam bit [15:0] RegCmdData = 16'h0440;
  localparam bit [15:0] RegCmdRsp = 16'h0480;
  localparam bit [15:0] RegTestReq = 16'h0500;
  localparam bit [15:0] RegTestView = 16'h0580;
  localparam bit [15:0] RegTestGo = 16'h0584;
  localparam bit [15:0] RegTestStatus = 16'h0588;
  localparam bit [15:0] RegTestResult = 16'h0590;
  localparam bit [15:0] RegIrqStatus = 16'h0600;
  localparam bit [15:0] RegIrqEnable = 16'h0604;
  localparam bit [15:0] RegIrqPending = 16'h0608;
  localparam bit [15:0] RegFilterBlocked = 16'h0800;
  localparam bit [15:0] RegGateClosed = 16'h0820;
  localparam bit [15:0] RegMeterRed = 16'h0830;
  localparam bit [15:0] RegStreamStatus = 16'h0840;
  localparam bit [15:0] RegEccCorr = 16'h1280;
  localparam bit [15:0] RegEccUncorr = 16'h12C0;

  // DUT

  logic clk;
  logic rst_n;

  logic [15:0] awaddr;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [15:0] araddr;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;

  logic epoch;
  epoch_state_e epoch_state;
  logic lock;
  logic hold;
  logic reject;
  reject_e reject_reason;
  logic sync_start;
  logic sync_done;
  globals_t [1:0] globals;

  logic walk_start;
  logic [7:0] walk_done;
  logic [7:0][31:0] walk_crc;
  logic [7:0] walk_ue;
  logic [3:0] stream_walk_done;
  logic [3:0][31:0] stream_walk_crc;
  logic [3:0] stream_walk_ue;
  logic walk_all_done;
  logic walk_ok;
  logic walk_any_ue;

  logic [63:0] time_now;
  logic [NumTables-1:0] cmd_valid;
  logic [NumTables-1:0] cmd_ready;
  tbl_cmd_t cmd;
  logic [NumTables-1:0] rsp_valid;
  tbl_rsp_t [NumTables-1:0] rsp;
  logic [NumTables-1:0] ecc_corr;
  logic [NumTables-1:0] ecc_uncorr;

  logic test_valid;
  lookup_req_t test_req;
  logic test_view;
  logic test_take;
  logic test_result_valid;
  desc_t test_result;

  logic [NumFilters-1:0] filter_blocked;
  logic [NumGates-1:0] gate_closed;
  logic [NumMeters-1:0] meter_red;
  logic gate_restart;
  logic [7:0] jump_gen;
  logic block_rise;
  logic close_rise;

  logic [NumIrq-1:0] irq_set;
  logic [NumIrq-1:0] irq_clear;
  logic [NumIrq-1:0] irq_enable;
  logic [NumIrq-1:0] irq_status;
  logic [NumIrq-1:0] irq_line;

  /* verilator lint_off PINCONNECTEMPTY */
  wg_host_regs #(
      .Build(Build)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .open_i             (rst_n),
      .s_axil_awaddr_i    (awaddr),
      .s_axil_awvalid_i   (awvalid),
      .s_axil_awready_o   (awready),
      .s_axil_wdata_i     (wdata),
      .s_axil_wstrb_i     (wstrb),
      .s_axil_wvalid_i    (wvalid),
      .s_axil_wready_o    (wready),
      .s_axil_bresp_o     (bresp),
      .s_axil_bvalid_o    (bvalid),
      .s_axil_bready_i    (bready),
      .s_axil_araddr_i    (araddr),
      .s_axil_arvalid_i   (arvalid),
      .s_axil_arready_o   (arready),
      .s_axil_rdata_o     (rdata),
      .s_axil_rresp_o     (rresp),
      .s_axil_rvalid_o    (rvalid),
      .s_axil_rready_i    (rready),
      .phase_i            ('0),
      .slot_i             ('0),
      .epoch_i            (epoch),
      .epoch_state_i      (epoch_state),
      .lock_i             (lock),
      .hold_i             (hold),
      .flip_i             (1'b0),
      .activated_i        (1'b0),
      .disarmed_i         (1'b0),
      .synced_i           (1'b0),
      .reject_i           (reject),
      .reject_reason_i    (reject_reason),
      .act_time_o         (),
      .arm_o              (),
      .disarm_o           (),
      .sync_o             (),
      .sync_start_i       (sync_start),
      .sync_done_o        (sync_done),
      .engines_idle_o     (),
      .globals_o          (globals),
      .walk_start_i       (walk_start),
      .walk_done_i        (walk_done),
      .walk_crc_i         (walk_crc),
      .walk_ue_i          (walk_ue),
      .stream_walk_done_i (stream_walk_done),
      .stream_walk_crc_i  (stream_walk_crc),
      .stream_walk_ue_i   (stream_walk_ue),
      .walk_done_o        (walk_all_done),
      .walk_ok_o          (walk_ok),
      .walk_ue_o          (walk_any_ue),
      .time_i             (time_now),
      .incr_o             (),
      .adjust_valid_o     (),
      .adjust_o           (),
      .step_valid_o       (),
      .step_o             (),
      .timer_cmp_o        (),
      .cmd_valid_o        (cmd_valid),
      .cmd_ready_i        (cmd_ready),
      .cmd_o              (cmd),
      .rsp_valid_i        (rsp_valid),
      .rsp_i              (rsp),
      .ecc_corr_i         (ecc_corr),
      .ecc_uncorr_i       (ecc_uncorr),
      .test_valid_o       (test_valid),
      .test_req_o         (test_req),
      .test_view_o        (test_view),
      .test_take_i        (test_take),
      .test_result_valid_i(test_result_valid),
      .test_result_i      (test_result),
      .keyq_ovf_i         ('0),
      .overrun_i          ('0),
      .lost_i             ('0),
      .fe_orphan_i        ('0),
      .fe_missing_i       ('0),
      .fe_fcs_i           ('0),
      .log_enable_o       (),
      .log_base_o         (),
      .log_size_o         (),
      .log_tail_o         (),
      .log_ring_clear_o   (),
      .log_head_i         ('0),
      .log_outstanding_i  ('0),
      .log_level_i        ('0),
      .log_buserr_i       (1'b0),
      .log_drop_i         ('0),
      .log_pend_o         (),
      .filter_blocked_i   (filter_blocked),
      .gate_closed_i      (gate_closed),
      .meter_red_i        (meter_red),
      .gate_restart_i     (gate_restart),
      .jump_gen_i         (jump_gen),
      .scrub_en_o         (),
      .max_frame_o        (),
      .hdr_timeout_o      (),
      .irq_set_o          (irq_set),
      .irq_clear_o        (irq_clear),
      .irq_enable_o       (irq_enable),
      .irq_status_i       (irq_status)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wg_irq u_irq (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .set_i       (irq_set),
      .level_i     ('0),
      .clear_i     (irq_clear),
      .enable_i    (irq_enable),
      .block_rise_i(block_rise),
      .close_rise_i(close_rise),
      .status_o    (irq_status),
      .irq_o       (irq_line)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  longint unsigned cycle = 0;
  int errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string reason);
    errors++;
    if (errors <= 20) $display("TEST FAILED: cycle %0d: %s", cycle, reason);
  endfunction

  task automatic stop(string reason);
    fail(reason);
    $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  // AXI4-LITE HOST
  // Address and data go out together, or one of them up to three cycles ahead.

  task automatic axil_write(bit [15:0] addr, bit [31:0] data, output bit [1:0] resp);
    int unsigned aw_delay;
    int unsigned w_delay;
    int unsigned spent;
    bit aw_done;
    bit w_done;
    aw_delay = 0;
    w_delay  = 0;
    case ($urandom_range(
        2
    ))
      0: aw_delay = $urandom_range(3, 1);
      1: w_delay = $urandom_range(3, 1);
      default: ;
    endcase
    aw_done = 0;
    w_done  = 0;
    spent   = 0;
    awaddr  <= addr;
    wdata   <= data;
    wstrb   <= 4'hF;
    awvalid <= aw_delay == 0;
    wvalid  <= w_delay == 0;
    while (!aw_done || !w_done) begin
      @(posedge clk);
      spent++;
      if (awvalid && awready) aw_done = 1;
      if (wvalid && wready) w_done = 1;
      awvalid <= !aw_done && spent >= aw_delay;
      wvalid  <= !w_done && spent >= w_delay;
      if (spent > WaitLimit) stop($sformatf("write 0x%04h never accepted", addr));
    end
    bready <= 1'b1;
    spent = 0;
    do begin
      @(posedge clk);
      spent++;
      if (spent > WaitLimit) stop($sformatf("write 0x%04h never answered", addr));
    end while (!bvalid);
    resp = bresp;
    bready <= 1'b0;
  endtask

  task automatic axil_read(bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
    int unsigned spent;
    araddr  <= addr;
    arvalid <= 1'b1;
    spent = 0;
    do begin
      @(posedge clk);
      spent++;
      if (spent > WaitLimit) stop($sformatf("read 0x%04h never accepted", addr));
    end while (!arready);
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

  task automatic wr(bit [15:0] addr, bit [31:0] data, bit [1:0] want = Okay);
    bit [1:0] resp;
    axil_write(addr, data, resp);
    if (resp != want) begin
      fail($sformatf("write 0x%04h = 0x%08h answered %0d, expected %0d", addr, data, resp, want));
    end
  endtask

  task automatic rd(bit [15:0] addr, output bit [31:0] data, input bit [1:0] want = Okay);
    bit [1:0] resp;
    axil_read(addr, data, resp);
    if (resp != want) fail($sformatf("read 0x%04h answered %0d, expected %0d", addr, resp, want));
    if (resp == Slverr && data != 0) fail($sformatf("SLVERR read 0x%04h gave 0x%08h", addr, data));
  endtask

  task automatic expect_reg(bit [15:0] addr, bit [31:0] want, string what);
    bit [31:0] data;
    rd(addr, data);
    if (data != want)
      fail($sformatf("%s (0x%04h) reads 0x%08h, expected 0x%08h", what, addr, data, want));
  endtask

  // TABLES
  // Every table takes a command at once and answers after a few cycles with the status set here.

  tbl_status_e answer_status[NumTables];
  int unsigned answer_left[NumTables];
  bit answer_due[NumTables];
  tbl_cmd_t taken[$];
  int taken_table[$];

  always @(posedge clk) begin
    logic [NumTables-1:0] valid_next;
    tbl_rsp_t [NumTables-1:0] rsp_next;
    valid_next = '0;
    rsp_next   = rsp;
    for (int t = 0; t < NumTables; t++) begin
      if (cmd_valid[t] && cmd_ready[t]) begin
        if (answer_due[t]) fail($sformatf("table %0d took a second command", t));
        answer_due[t]  = 1;
        answer_left[t] = $urandom_range(5, 1);
        taken.push_back(cmd);
        taken_table.push_back(t);
      end else if (answer_due[t]) begin
        if (answer_left[t] == 0) begin
          valid_next[t] = 1'b1;
          rsp_next[t].status = answer_status[t];
          rsp_next[t].data = {10{32'(t) ^ 32'hA5A5_0000}};
          answer_due[t] = 0;
        end else begin
          answer_left[t]--;
        end
      end
    end
    rsp_valid <= valid_next;
    rsp <= rsp_next;
  end

  // GLOBALS CHECKSUM MODEL
  // zlib CRC-32 of router MAC, default action, default route, safe action, safe route and
  // STREAM_METHOD, each little-endian.

  function automatic bit [31:0] crc_byte(bit [31:0] crc, bit [7:0] data);
    crc = crc ^ 32'(data);
    for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    return crc;
  endfunction

  typedef struct {
    bit [31:0] default_action;
    bit [31:0] default_egress;
    bit [10:0] default_info;
    bit [31:0] safe_action;
    bit [31:0] safe_egress;
    bit [10:0] safe_info;
    bit [47:0] mac;
    bit [31:0] stream_method;
  } globals_model_t;

  function automatic bit [31:0] globals_crc(globals_model_t g);
    bit [31:0] crc;
    bit [47:0] default_route;
    bit [47:0] safe_route;
    crc = '1;
    default_route = {g.default_egress, g.default_info[7:0], g.default_info[10:8]};
    safe_route = {g.safe_egress, g.safe_info[7:0], g.safe_info[10:8]};
    for (int i = 0; i < 6; i++) crc = crc_byte(crc, g.mac[8*i+:8]);
    for (int i = 0; i < 4; i++) crc = crc_byte(crc, g.default_action[8*i+:8]);
    for (int i = 0; i < 6; i++) crc = crc_byte(crc, default_route[8*i+:8]);
    for (int i = 0; i < 4; i++) crc = crc_byte(crc, g.safe_action[8*i+:8]);
    for (int i = 0; i < 6; i++) crc = crc_byte(crc, safe_route[8*i+:8]);
    for (int i = 0; i < 4; i++) crc = crc_byte(crc, g.stream_method[8*i+:8]);
    return ~crc;
  endfunction

  // REGISTER MAP MODEL

  typedef enum {
    NONE,
    RO,
    RW,
    WO,
    W1C,
    WC
  } access_t;

  typedef struct {
    bit [15:0] addr;
    access_t access;
    bit [31:0] reset;
    string name;
  } reg_t;

  reg_t regs[$];

  function automatic void add(bit [15:0] addr, access_t access, bit [31:0] reset, string name);
    reg_t entry;
    entry.addr   = addr;
    entry.access = access;
    entry.reset  = reset;
    entry.name   = name;
    regs.push_back(entry);
  endfunction

  function automatic void add_words(bit [15:0] base, int unsigned words, access_t access,
                                    bit [31:0] reset, string name);
    for (int unsigned k = 0; k < words; k++) begin
      add(base + 16'(4 * k), access, reset, $sformatf("%s[%0d]", name, k));
    end
  endfunction

  function automatic void build_map();
    add(16'h0000, RO, 32'h5747_4143, "ID");
    add(16'h0004, RO, 32'h0001_0000, "VERSION");
    add(16'h0008, RO, {8'(Size.rows), 8'(Size.lanes), 8'(Size.slots), 8'(Build)}, "BUILD");
    add(16'h000C, RO, {8'(NumPorts), 8'(NumCan), 8'(Size.eth_25g), 8'(Size.eth_1g)}, "PORTS");
    add(16'h0010, RO, {16'(Size.canrt_buckets), 16'(Size.label_buckets)}, "HASH_SIZE");
    add(16'h0014, RO, {16'(Size.entries), 16'(Size.nodes)}, "TRIE_SIZE");
    add(16'h0018, RO, {16'(Size.policers), 16'(Size.results)}, "POOLS");
    add(16'h001C, RO, {16'(Size.delay_25g), 16'(Size.delay_1g)}, "DELAY_ETH");
    add(16'h0020, RO, 32'(Size.delay_can), "DELAY_CAN");
    add(16'h0024, RO, 32'h0, "CAL_POS");
    add(RegStreamSize, RO, {16'(NumFilters), 16'(Size.stream_buckets)}, "STREAM_SIZE");
    add(RegGateSize, RO, {16'(NumMeters), 8'(Size.gate_list), 8'(NumGates)}, "GATE_SIZE");
    add(16'h0040, RW, 32'h1, "CTRL");
    add(RegStatus, RO, 32'h1, "STATUS");
    add(16'h0050, RW, 32'd1522, "MAX_FRAME");
    add(16'h0054, RW, 32'd65536, "HDR_TIMEOUT");
    add(16'h0100, RW, 32'h0, "ACT_TIME_LO");
    add(16'h0104, RW, 32'h0, "ACT_TIME_HI");
    add(16'h0108, WO, 32'h0, "EPOCH_CMD");
    add(16'h010C, RO, 32'h0, "EPOCH_STATE");
    add(RegEpochResult, RO, 32'h0, "EPOCH_RESULT");
    add(16'h0114, RO, 32'h0, "FLIP_TIME_LO");
    add(16'h0118, RO, 32'h0, "FLIP_TIME_HI");
    add_words(RegExpCrc, NumCrc, RW, 32'h0, "EXP_CRC");
    add_words(RegWalkCrc, NumCrc, RO, 32'h0, "WALK_CRC");
    add(16'h0200, RO, time_now[31:0], "TIME_LO");
    add(16'h0204, RO, time_now[63:32], "TIME_HI");
    add(16'h0208, RW, 32'h8000_0000, "INCR_LO");
    add(16'h020C, RW, 32'h2, "INCR_HI");
    add(16'h0210, WO, 32'h0, "ADJUST");
    add(16'h0218, RW, 32'h0, "STEP_LO");
    add(16'h021C, RW, 32'h0, "STEP_HI");
    add(16'h0220, RW, 32'hFFFF_FFFF, "TIMER_CMP_LO");
    add(16'h0224, RW, 32'hFFFF_FFFF, "TIMER_CMP_HI");
    add_words(RegDefaultAction, 9, RW, 32'h0, "GLOBALS");
    add_words(RegCmdTable, 6, RW, 32'h0, "CMD_FIELDS");
    add(RegCmdGo, WO, 32'h0, "CMD_GO");
    add(RegCmdStatus, RO, 32'h0, "CMD_STATUS");
    add_words(RegCmdData, DataWords, RW, 32'h0, "CMD_DATA");
    add_words(RegCmdRsp, DataWords, RO, 32'h0, "CMD_RSP");
    add_words(RegTestReq, ReqWords, RW, 32'h0, "TEST_REQ");
    add(RegTestView, RW, 32'h0, "TEST_VIEW");
    add(RegTestGo, WO, 32'h0, "TEST_GO");
    add(RegTestStatus, RO, 32'h0, "TEST_STATUS");
    add_words(RegTestResult, 3, RO, 32'h0, "TEST_RESULT");
    add(RegIrqStatus, W1C, 32'h0, "IRQ_STATUS");
    add(RegIrqEnable, RW, 32'h0, "IRQ_ENABLE");
    add(RegIrqPending, RO, 32'h0, "IRQ_PENDING");
    add(16'h0700, RW, 32'h0, "LOG_BASE_LO");
    add(16'h0704, RW, 32'h0, "LOG_BASE_HI");
    add(16'h0708, RW, 32'h0, "LOG_SIZE");
    add(16'h070C, RO, 32'h0, "LOG_HEAD");
    add(16'h0710, RW, 32'h0, "LOG_TAIL");
    add(16'h0714, RW, 32'h0, "LOG_CTRL");
    add(16'h0718, RO, 32'h0, "LOG_STATUS");
    add(16'h071C, WC, 32'h0, "LOG_OVF");
    add_words(RegFilterBlocked, (NumFilters + 31) / 32, RO, 32'h0, "FILTER_BLOCKED");
    add(RegGateClosed, RO, 32'h0, "GATE_CLOSED");
    add_words(RegMeterRed, (NumMeters + 31) / 32, RO, 32'h0, "METER_RED");
    add(RegStreamStatus, RO, 32'h0, "STREAM_STATUS");
    add_words(16'h1000, NumPorts, WC, 32'h0, "KEYQ_OVF");
    add_words(16'h1080, NumPorts, WC, 32'h0, "OVERRUN");
    add_words(16'h1100, NumPorts, WC, 32'h0, "LOST");
    add_words(16'h1180, NumEth, WC, 32'h0, "FE_ORPHAN");
    add_words(16'h1200, NumEth, WC, 32'h0, "FE_MISSING");
    add_words(RegEccCorr, NumTables, WC, 32'h0, "ECC_CORR");
    add_words(RegEccUncorr, NumTables, WC, 32'h0, "ECC_UNCORR");
    add(16'h1300, WC, 32'h0, "FE_FCS");
  endfunction

  function automatic access_t access_of(bit [15:0] addr);
    foreach (regs[i]) if (regs[i].addr == addr) return regs[i].access;
    return NONE;
  endfunction

  // Addresses just past each group and in the gaps, none of them mapped
  function automatic void unmapped(ref bit [15:0] list[$]);
    list = '{
        16'h0002,
        16'h0030,
        16'h004C,
        RegExpCrc + 16'(4 * NumCrc),
        RegWalkCrc + 16'(4 * NumCrc),
        16'h0214,
        RegStreamMethod + 16'd4,
        RegCmdData + 16'(4 * DataWords),
        RegTestReq + 16'(4 * ReqWords),
        RegTestResult + 16'd12,
        16'h060C,
        16'h0720,
        16'h0824,
        16'h0844,
        16'h1000 + 16'(4 * NumPorts),
        16'h1180 + 16'(4 * NumEth),
        RegEccCorr + 16'(4 * NumTables),
        RegEccUncorr + 16'(4 * NumTables),
        16'h1304,
        16'hFFFC
    };
    // Flag words past the build's filters and meters, where the block has room for them
    if (NumFilters < 256) list.push_back(RegFilterBlocked + 16'(4 * ((NumFilters + 31) / 32)));
    if (NumMeters < 128) list.push_back(RegMeterRed + 16'(4 * ((NumMeters + 31) / 32)));
  endfunction

  // CHECKS

  task automatic check_reset_values();
    bit [31:0] data;
    foreach (regs[i]) begin
      if (regs[i].access == WO) begin
        rd(regs[i].addr, data);
        if (data != 0) fail($sformatf("write-only %s reads 0x%08h", regs[i].name, data));
      end else begin
        expect_reg(regs[i].addr, regs[i].reset, {"reset value of ", regs[i].name});
      end
    end
  endtask

  task automatic check_unmapped();
    bit [15:0] list [$];
    bit [31:0] data;
    unmapped(list);
    foreach (list[i]) begin
      if (access_of(list[i]) != NONE) stop($sformatf("0x%04h listed as unmapped", list[i]));
      rd(list[i], data, Slverr);
      wr(list[i], 32'hFFFF_FFFF, Slverr);
    end
  endtask

  // A write to a read-only register gets SLVERR and changes nothing
  task automatic check_read_only();
    bit [31:0] first_read;
    bit [31:0] read_back;
    foreach (regs[i]) begin
      if (regs[i].access != RO || regs[i].addr inside {16'h0200, 16'h0204}) continue;
      rd(regs[i].addr, first_read);
      wr(regs[i].addr, $urandom, Slverr);
      rd(regs[i].addr, read_back);
      if (read_back != first_read)
        fail($sformatf("write to read-only %s changed it", regs[i].name));
    end
  endtask

  // STREAM FLAGS AND STATUS

  task automatic check_stream_flags();
    bit [31:0] data;
    bit [NumFilters+31:0] filters;
    bit [NumMeters+31:0] meters;
    bit [NumGates-1:0] gates;
    for (int round = 0; round < 4; round++) begin
      // Whole vectors at once: Verilator keeps only the last of several indexed NBAs in a task
      for (int i = 0; i < NumFilters; i++) filters[i] = 1'($urandom_range(1));
      for (int i = 0; i < NumGates; i++) gates[i] = 1'($urandom_range(1));
      for (int i = 0; i < NumMeters; i++) meters[i] = 1'($urandom_range(1));
      filter_blocked <= filters[NumFilters-1:0];
      gate_closed <= gates;
      meter_red <= meters[NumMeters-1:0];
      gate_restart <= round[0];
      jump_gen <= 8'($urandom);
      @(posedge clk);
      filters = '0;
      filters[NumFilters-1:0] = filter_blocked;
      meters = '0;
      meters[NumMeters-1:0] = meter_red;
      for (int k = 0; k < (NumFilters + 31) / 32; k++) begin
        expect_reg(RegFilterBlocked + 16'(4 * k), filters[32*k+:32], $sformatf(
                   "FILTER_BLOCKED[%0d]", k));
      end
      expect_reg(RegGateClosed, 32'(gate_closed), "GATE_CLOSED");
      for (int k = 0; k < (NumMeters + 31) / 32; k++) begin
        expect_reg(RegMeterRed + 16'(4 * k), meters[32*k+:32], $sformatf("METER_RED[%0d]", k));
      end
      expect_reg(RegStreamStatus, {16'd0, jump_gen, 7'd0, gate_restart}, "STREAM_STATUS");
      wr(RegGateClosed, '1, Slverr);
      wr(RegFilterBlocked, '1, Slverr);
      wr(RegMeterRed, '1, Slverr);
      wr(RegStreamStatus, '1, Slverr);
    end
  endtask

  // STREAM_METHOD AND THE GLOBALS

  globals_model_t shadow_model;

  task automatic check_stream_method();
    bit [31:0] value;
    bit [31:0] mask;
    bit [31:0] data;
    mask = 32'((64'd1 << (2 * NumEth)) - 1);
    for (int round = 0; round < 8; round++) begin
      value = $urandom;
      wr(RegStreamMethod, value);
      expect_reg(RegStreamMethod, value & mask, "STREAM_METHOD");
      @(posedge clk);
      if (globals[!epoch].stream_method !== 20'(value & mask)) begin
        fail($sformatf(
             "shadow bank method 0x%05h after writing 0x%08h", globals[!epoch].stream_method, value
             ));
      end
      if (globals[epoch].stream_method !== '0)
        fail("a STREAM_METHOD write reached the active bank");
    end
    shadow_model.stream_method = value & mask;

    // Locked: SLVERR and no change
    lock <= 1'b1;
    @(posedge clk);
    wr(RegStreamMethod, ~value, Slverr);
    wr(RegExpCrc + 16'd48, 32'h1234_5678, Slverr);
    expect_reg(RegStreamMethod, value & mask, "STREAM_METHOD after a locked write");
    expect_reg(RegExpCrc + 16'd48, 32'h0, "EXP_CRC[12] after a locked write");
    rd(RegStatus, data);
    if (!data[5]) fail("STATUS.LOCKED clear while locked");
    lock <= 1'b0;

    // Held in DRAIN, then performed
    hold <= 1'b1;
    fork
      wr(RegStreamMethod, 32'h5555_5555);
      begin
        repeat (40) @(posedge clk);
        if (globals[!epoch].stream_method !== 20'(value & mask))
          fail("write performed during DRAIN");
        hold <= 1'b0;
      end
    join
    expect_reg(RegStreamMethod, 32'h5555_5555 & mask, "STREAM_METHOD after DRAIN");
    shadow_model.stream_method = 32'h5555_5555 & mask;
  endtask

  // SYNC copies the active bank into the shadow bank and reaches all thirteen tables
  task automatic check_sync();
    bit [31:0] data;
    bit [NumTables-1:0] seen;
    int unsigned spent;
    epoch <= 1'b1;  // the bank just written becomes active
    @(posedge clk);
    expect_reg(RegStreamMethod, 32'h0, "STREAM_METHOD of the new shadow bank");
    taken.delete();
    taken_table.delete();
    sync_start <= 1'b1;
    @(posedge clk);
    sync_start <= 1'b0;
    spent = 0;
    while (!sync_done) begin
      @(posedge clk);
      spent++;
      if (spent > WaitLimit) stop("SYNC never ended");
    end
    seen = '0;
    foreach (taken[i]) begin
      if (taken[i].op != TBL_SYNC)
        fail($sformatf("table %0d took op %0d during SYNC", taken_table[i], taken[i].op));
      seen[taken_table[i]] = 1'b1;
    end
    if (seen != '1 || taken.size() != NumTables) begin
      fail($sformatf("SYNC reached tables %b (%0d commands)", seen, taken.size()));
    end
    rd(RegStreamMethod, data);
    if (data != (32'h5555_5555 & 32'((64'd1 << (2 * NumEth)) - 1))) begin
      fail($sformatf("STREAM_METHOD after SYNC 0x%08h", data));
    end
    epoch <= 1'b0;
    @(posedge clk);
  endtask

  // CHECKSUM WALK
  // Thirteen checksums: tables 0-7, the globals in slot 8, tables 9-12.

  task automatic run_walk(bit [NumCrc-1:0][31:0] table_crc, bit [NumCrc-1:0] ue, output bit ok,
                          output bit any_ue);
    int unsigned spent;
    epoch_state <= EPOCH_WALK;
    walk_done <= '0;
    stream_walk_done <= '0;
    @(posedge clk);
    walk_start <= 1'b1;
    @(posedge clk);
    walk_start <= 1'b0;
    repeat ($urandom_range(30, 5)) @(posedge clk);
    walk_crc <= table_crc[7:0];
    walk_ue <= ue[7:0];
    stream_walk_crc <= table_crc[12:9];
    stream_walk_ue <= ue[12:9];
    // Stream tables finish last, so the compare must wait for them
    walk_done <= '1;
    repeat ($urandom_range(10, 1)) @(posedge clk);
    stream_walk_done <= 4'b0111;
    repeat ($urandom_range(10, 1)) @(posedge clk);
    if (walk_all_done) fail("walk done before table 12");
    stream_walk_done <= '1;
    spent = 0;
    do begin
      @(posedge clk);
      spent++;
      if (spent > 100) stop("walk never done");
    end while (!walk_all_done);
    ok = walk_ok;
    any_ue = walk_any_ue;
    epoch_state <= EPOCH_IDLE;
    @(posedge clk);
  endtask

  task automatic check_walk();
    bit [NumCrc-1:0][31:0] expected;
    bit [NumCrc-1:0][31:0] table_crc;
    bit [NumCrc-1:0] want_mismatch;
    bit ok;
    bit any_ue;
    bit [31:0] data;
    bit [31:0] crc8;

    // Globals of a known image
    shadow_model.default_action = $urandom;
    shadow_model.default_egress = $urandom;
    shadow_model.default_info = 11'($urandom);
    shadow_model.safe_action = $urandom;
    shadow_model.safe_egress = $urandom;
    shadow_model.safe_info = 11'($urandom);
    shadow_model.mac = {$urandom, $urandom};
    wr(RegDefaultAction, shadow_model.default_action);
    wr(RegDefaultEgress, shadow_model.default_egress);
    wr(RegDefaultInfo, 32'(shadow_model.default_info));
    wr(RegSafeAction, shadow_model.safe_action);
    wr(RegSafeEgress, shadow_model.safe_egress);
    wr(RegSafeInfo, 32'(shadow_model.safe_info));
    wr(RegMacLo, shadow_model.mac[31:0]);
    wr(RegMacHi, 32'(shadow_model.mac[47:32]));
    crc8 = globals_crc(shadow_model);

    for (int round = 0; round < 6; round++) begin
      for (int k = 0; k < NumCrc; k++) begin
        table_crc[k] = $urandom;
        expected[k]  = (k == CrcGlobalsSlot) ? crc8 : table_crc[k];
      end
      want_mismatch = '0;
      if (round > 0) begin
        for (int m = 0; m < round; m++) want_mismatch[$urandom_range(NumCrc-1)] = 1'b1;
      end
      for (int k = 0; k < NumCrc; k++) begin
        wr(RegExpCrc + 16'(4 * k), want_mismatch[k] ? ~expected[k] : expected[k]);
      end
      run_walk(table_crc, '0, ok, any_ue);
      if (ok != (want_mismatch == '0) || any_ue) begin
        fail($sformatf("walk ok %b ue %b with mismatches %b", ok, any_ue, want_mismatch));
      end
      for (int k = 0; k < NumCrc; k++) begin
        expect_reg(RegWalkCrc + 16'(4 * k), expected[k], $sformatf("WALK_CRC[%0d]", k));
      end
      // The controller's reject latches the mismatch mask
      if (!ok) begin
        reject <= 1'b1;
        reject_reason <= REJECT_CHECKSUM;
        @(posedge clk);
        reject <= 1'b0;
        rd(RegEpochResult, data);
        if (data != {3'd0, want_mismatch, 9'd0, 3'(REJECT_CHECKSUM), 1'b0, 3'd2}) begin
          fail($sformatf("EPOCH_RESULT 0x%08h, mismatch mask %b", data, want_mismatch));
        end
      end
    end

    // An uncorrectable word read by a stream table's walk
    for (int k = 0; k < NumCrc; k++) wr(RegExpCrc + 16'(4 * k), expected[k]);
    table_crc = expected;
    run_walk(table_crc, 13'(1) << 11, ok, any_ue);
    if (ok || !any_ue) fail("an uncorrectable word in table 11's walk passed");
  endtask

  // TABLE COMMANDS

  task automatic command(int unsigned table_id, tbl_op_e op, int unsigned target,
                         tbl_status_e status, bit [1:0] want_resp, bit reach,
                         tbl_status_e want_status);
    bit [31:0] words[DataWords];
    foreach (words[k]) words[k] = $urandom;
    command_words(table_id, op, target, words, status, want_resp, reach, want_status);
  endtask

  task automatic command_words(int unsigned table_id, tbl_op_e op, int unsigned target,
                               bit [31:0] words[DataWords], tbl_status_e status,
                               bit [1:0] want_resp, bit reach, tbl_status_e want_status);
    bit [31:0] data;
    bit [ 1:0] resp;
    wr(RegCmdTable, table_id);
    wr(RegCmdOp, 32'(op));
    wr(RegCmdTarget, target);
    wr(RegCmdIndex, 32'h0000_0007);
    foreach (words[k]) wr(RegCmdData + 16'(4 * k), words[k]);
    if (table_id < NumTables) answer_status[table_id] = status;
    taken.delete();
    taken_table.delete();
    axil_write(RegCmdGo, 32'h1, resp);
    if (resp != want_resp) begin
      fail($sformatf(
           "CMD_GO table %0d op %0d target %0d answered %0d, expected %0d",
           table_id,
           op,
           target,
           resp,
           want_resp
           ));
    end
    if (reach) begin
      if (taken.size() != 1 || taken_table[0] != int'(table_id) || taken[0].op != op ||
          taken[0].target != 4'(target) || taken[0].index != 16'd7 ||
          taken[0].data != {words[9], words[8], words[7], words[6], words[5], words[4], words[3],
                            words[2], words[1], words[0]}) begin
        fail($sformatf("table %0d op %0d: the command did not reach its table whole", table_id, op
             ));
      end
    end else if (taken.size() != 0) begin
      fail($sformatf(
           "refused command table %0d op %0d reached table %0d", table_id, op, taken_table[0]));
    end
    rd(RegCmdStatus, data);
    if (data != {25'd0, 3'(want_status), 2'd0, 1'b1, 1'b0}) begin
      fail($sformatf(
           "CMD_STATUS 0x%08h after table %0d op %0d, expected status %0d",
           data,
           table_id,
           op,
           want_status
           ));
    end
    if (reach) begin
      expect_reg(RegCmdRsp + 16'd36, 32'(table_id) ^ 32'hA5A5_0000, "CMD_RSP[9]");
    end
  endtask

  task automatic check_commands();
    // Ops listed for the stream tables, unlocked
    command(TableStreamId, TBL_INSERT, 0, ST_OK, Okay, 1, ST_OK);
    command(TableStreamId, TBL_DELETE, 0, ST_NOT_FOUND, Okay, 1, ST_NOT_FOUND);
    command(TableStreamId, TBL_FIND, 0, ST_OK, Okay, 1, ST_OK);
    command(TableStreamId, TBL_READ, 0, ST_UE, Okay, 1, ST_UE);
    command(TableStreamId, TBL_REPAIR, 0, ST_PROTECT, Slverr, 1, ST_PROTECT);
    command(TableFilter, TBL_WRITE, 0, ST_OK, Okay, 1, ST_OK);
    command(TableFilter, TBL_FILL, 2, ST_OK, Okay, 1, ST_OK);
    command(TableGate, TBL_WRITE, 1, ST_BAD_VALUE, Slverr, 1, ST_BAD_VALUE);
    command(TableGate, TBL_FILL, 0, ST_BAD_VALUE, Slverr, 1, ST_BAD_VALUE);
    command(TableGate, TBL_REPAIR, 1, ST_BAD_INDEX, Okay, 1, ST_BAD_INDEX);
    command(TableMeter, TBL_WRITE, 0, ST_OK, Okay, 1, ST_OK);
    command(TableMeter, TBL_READ, 1, ST_OK, Okay, 1, ST_OK);
    command(TableMeter, TBL_NOP, 0, ST_OK, Okay, 1, ST_OK);

    // Ops not listed: refused at the register file
    command(TableStreamId, TBL_WRITE, 0, ST_OK, Slverr, 0, ST_BAD_INDEX);
    command(TableStreamId, TBL_FILL, 0, ST_OK, Slverr, 0, ST_BAD_INDEX);
    command(TableFilter, TBL_INSERT, 0, ST_OK, Slverr, 0, ST_BAD_INDEX);
    command(TableGate, TBL_FIND, 0, ST_OK, Slverr, 0, ST_BAD_INDEX);
    command(TableMeter, TBL_DELETE, 0, ST_OK, Slverr, 0, ST_BAD_INDEX);
    command(TableMeter, TBL_SYNC, 0, ST_OK, Slverr, 0, ST_BAD_INDEX);
    command(13, TBL_READ, 0, ST_OK, Slverr, 0, ST_BAD_INDEX);

    // Locked shadow: configuration changes refused, counters, meter state and reads served
    lock <= 1'b1;
    @(posedge clk);
    command(TableStreamId, TBL_INSERT, 0, ST_OK, Slverr, 0, ST_LOCKED);
    command(TableFilter, TBL_WRITE, 0, ST_OK, Slverr, 0, ST_LOCKED);
    command(TableFilter, TBL_WRITE, 1, ST_OK, Okay, 1, ST_OK);
    command(TableFilter, TBL_FILL, 2, ST_OK, Okay, 1, ST_OK);
    command(TableFilter, TBL_REPAIR, 1, ST_OK, Okay, 1, ST_OK);
    command(TableGate, TBL_WRITE, 1, ST_OK, Slverr, 0, ST_LOCKED);
    command(TableGate, TBL_REPAIR, 0, ST_OK, Slverr, 0, ST_LOCKED);
    command(TableMeter, TBL_FILL, 0, ST_OK, Slverr, 0, ST_LOCKED);
    command(TableMeter, TBL_REPAIR, 1, ST_OK, Okay, 1, ST_OK);
    command(TableMeter, TBL_READ, 1, ST_OK, Okay, 1, ST_OK);
    command(TableStreamId, TBL_FIND, 0, ST_OK, Okay, 1, ST_OK);
    command(TableCounter, TBL_WRITE, 0, ST_OK, Okay, 1, ST_OK);
    command(TablePolicer, TBL_WRITE, 0, ST_OK, Slverr, 0, ST_LOCKED);
    lock <= 1'b0;
    @(posedge clk);

    // A configuration command in DRAIN waits; a filter counter command does not
    hold <= 1'b1;
    @(posedge clk);
    command(TableFilter, TBL_WRITE, 2, ST_OK, Okay, 1, ST_OK);
    fork
      command(TableGate, TBL_WRITE, 0, ST_OK, Okay, 1, ST_OK);
      begin
        do @(posedge clk); while (!(awaddr == RegCmdGo && awvalid));
        repeat (40) @(posedge clk);
        if (taken.size() != 0 || bvalid) fail("a gate write ran during DRAIN");
        hold <= 1'b0;
      end
    join
  endtask

  // LABEL INSERTS
  // A label table insert whose label ([135:128]) is 0 gets ST_BAD_INDEX with OKAY and
  // IRQ_CMD_DONE, as a table answer, and reaches no table. Result bits above the label are
  // ignored, and the insert response carries no data.

  localparam int unsigned LabelLsb = 128;
  localparam int unsigned IrqCmdDone = 8;

  task automatic label_command(int unsigned table_id, tbl_op_e op, bit [7:0] label, bit above,
                               tbl_status_e status, bit [1:0] want_resp, bit reach,
                               tbl_status_e want_status, bit want_irq);
    bit [DataWords*32-1:0] image;
    bit [31:0] words[DataWords];
    bit [31:0] data;
    for (int k = 0; k < DataWords; k++) image[32*k+:32] = $urandom;
    if (!above) image[DataWords*32-1:LabelLsb] = '0;
    image[LabelLsb+:8] = label;
    foreach (words[k]) words[k] = image[32*k+:32];
    wr(RegIrqStatus, 32'(1) << IrqCmdDone);
    command_words(table_id, op, 0, words, status, want_resp, reach, want_status);
    rd(RegIrqStatus, data);
    if (data[IrqCmdDone] != want_irq) begin
      fail($sformatf(
           "table %0d op %0d label %0d: IRQ_CMD_DONE %0d, expected %0d",
           table_id,
           op,
           label,
           data[IrqCmdDone],
           want_irq
           ));
    end
    if (!reach && want_resp == Okay) begin
      for (int k = 0; k < DataWords; k++) begin
        expect_reg(RegCmdRsp + 16'(4 * k), 32'h0, $sformatf("CMD_RSP[%0d] of a label 0 insert", k));
      end
    end
  endtask

  task automatic check_label_inserts();
    bit [7:0] label;

    // Label 0, with and without result bits above the label, then a label that is stored
    for (int t = TableMacLabel; t <= TableIpv6Label; t++) begin
      label_command(t, TBL_INSERT, 8'h00, 0, ST_OK, Okay, 0, ST_BAD_INDEX, 1);
      label_command(t, TBL_INSERT, 8'h00, 1, ST_OK, Okay, 0, ST_BAD_INDEX, 1);
      label = 8'($urandom_range(255, 1));
      label_command(t, TBL_INSERT, label, 1, ST_OK, Okay, 1, ST_OK, 1);
      label_command(t, TBL_INSERT, 8'h01, 0, ST_FULL, Okay, 1, ST_FULL, 1);
    end

    // A result of 0 is stored by the other hashed tables, and other label table ops pass
    label_command(TableFdb, TBL_INSERT, 8'h00, 0, ST_OK, Okay, 1, ST_OK, 1);
    label_command(TableCanRoute, TBL_INSERT, 8'h00, 0, ST_OK, Okay, 1, ST_OK, 1);
    label_command(TableStreamId, TBL_INSERT, 8'h00, 0, ST_OK, Okay, 1, ST_OK, 1);
    label_command(TableMacLabel, TBL_DELETE, 8'h00, 0, ST_OK, Okay, 1, ST_OK, 1);
    label_command(TableIpv4Label, TBL_FIND, 8'h00, 0, ST_NOT_FOUND, Okay, 1, ST_NOT_FOUND, 1);

    // The lock is checked first
    lock <= 1'b1;
    @(posedge clk);
    label_command(TableIpv4Label, TBL_INSERT, 8'h00, 0, ST_OK, Slverr, 0, ST_LOCKED, 0);
    lock <= 1'b0;
    @(posedge clk);

    // In DRAIN a label 0 insert waits like any other insert
    hold <= 1'b1;
    @(posedge clk);
    fork
      label_command(TableIpv6Label, TBL_INSERT, 8'h00, 1, ST_OK, Okay, 0, ST_BAD_INDEX, 1);
      begin
        do @(posedge clk); while (!(awaddr == RegCmdGo && awvalid));
        repeat (40) @(posedge clk);
        if (bvalid) fail("a label 0 insert was answered during DRAIN");
        hold <= 1'b0;
      end
    join
  endtask

  // TEST LOOKUP IMAGE

  task automatic check_test_lookup();
    bit [ReqWords*32-1:0] image;
    bit [ReqWords*32-1:0] want;
    bit [95:0] result;
    bit [31:0] data;
    int unsigned spent;
    for (int k = 0; k < ReqWords; k++) begin
      image[32*k+:32] = $urandom;
      wr(RegTestReq + 16'(4 * k), image[32*k+:32]);
    end
    want = '0;
    want[ReqBits-1:0] = image[ReqBits-1:0];
    for (int k = 0; k < ReqWords; k++) begin
      expect_reg(RegTestReq + 16'(4 * k), want[32*k+:32], $sformatf("TEST_REQ[%0d]", k));
    end
    wr(RegTestView, 32'h3);
    expect_reg(RegTestView, 32'h1, "TEST_VIEW");
    wr(RegTestGo, 32'h0);
    spent = 0;
    while (!test_valid) begin
      @(posedge clk);
      if (++spent > 100) stop("no test lookup offered");
    end
    if (test_req !== lookup_req_t'(want[ReqBits-1:0]) || test_view !== 1'b1)
      fail("test request differs from TEST_REQ");
    if (test_req.jump_gen !== want[668:661] || test_req.time_lo !== want[660:629] ||
        test_req.dei !== want[628]) begin
      fail("stream fields of the test request misplaced");
    end
    test_take <= 1'b1;
    @(posedge clk);
    test_take <= 1'b0;
    repeat (5) @(posedge clk);
    result = {$urandom, $urandom, $urandom};
    test_result <= desc_t'(result[ResultBits-1:0]);
    test_result_valid <= 1'b1;
    @(posedge clk);
    test_result_valid <= 1'b0;
    expect_reg(RegTestStatus, 32'h2, "TEST_STATUS");
    for (int k = 0; k < 3; k++) begin
      data = (k == 2) ? {20'd0, result[75:64]} : result[32*k+:32];
      expect_reg(RegTestResult + 16'(4 * k), data, $sformatf("TEST_RESULT[%0d]", k));
    end
  endtask

  // INTERRUPTS AND ECC COUNTERS

  task automatic check_irq();
    bit [31:0] data;
    wr(RegIrqStatus, '1);
    wr(RegIrqEnable, '1);
    expect_reg(RegIrqEnable, 32'h7FF, "IRQ_ENABLE");
    expect_reg(RegIrqStatus, 32'h0, "IRQ_STATUS before a flag rise");
    block_rise <= 1'b1;
    @(posedge clk);
    block_rise <= 1'b0;
    @(posedge clk);
    expect_reg(RegIrqStatus, 32'h400, "IRQ_STATUS after a blocked flag rose");
    expect_reg(RegIrqPending, 32'h400, "IRQ_PENDING");
    if (irq_line !== 11'h400) fail($sformatf("irq lines %b", irq_line));
    wr(RegIrqStatus, 32'h400);
    expect_reg(RegIrqStatus, 32'h0, "IRQ_STATUS after W1C");
    close_rise <= 1'b1;
    @(posedge clk);
    close_rise <= 1'b0;
    wr(RegIrqEnable, 32'h3FF);
    expect_reg(RegIrqStatus, 32'h400, "IRQ_STATUS after a closed flag rose");
    expect_reg(RegIrqPending, 32'h0, "IRQ_PENDING with IRQ_STREAM masked");
    wr(RegIrqStatus, 32'h400);
    rd(RegIrqStatus, data);
    if (data[IrqStream]) fail("IRQ_STREAM stayed set");
  endtask

  task automatic check_ecc_counters();
    int unsigned counts[NumTables];
    for (int t = 0; t < NumTables; t++) begin
      wr(RegEccCorr + 16'(4 * t), 32'h0);
      wr(RegEccUncorr + 16'(4 * t), 32'h0);
    end
    for (int t = 0; t < NumTables; t++) counts[t] = $urandom_range(9, 1);
    for (int n = 0; n < 9; n++) begin
      logic [NumTables-1:0] corr;
      logic [NumTables-1:0] uncorr;
      for (int t = 0; t < NumTables; t++) begin
        corr[t]   = n < int'(counts[t]);
        uncorr[t] = n < int'(counts[NumTables-1-t]);
      end
      ecc_corr   <= corr;
      ecc_uncorr <= uncorr;
      @(posedge clk);
    end
    ecc_corr   <= '0;
    ecc_uncorr <= '0;
    @(posedge clk);
    for (int t = 0; t < NumTables; t++) begin
      expect_reg(RegEccCorr + 16'(4 * t), counts[t], $sformatf("ECC_CORR[%0d]", t));
      expect_reg(RegEccUncorr + 16'(4 * t), counts[NumTables-1-t], $sformatf("ECC_UNCORR[%0d]", t));
    end
  endtask

  // SEQUENCE

  initial begin
    rst_n = 1'b0;
    awaddr = '0;
    awvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    wvalid = 1'b0;
    bready = 1'b0;
    araddr = '0;
    arvalid = 1'b0;
    rready = 1'b0;
    epoch = 1'b0;
    epoch_state = EPOCH_IDLE;
    lock = 1'b0;
    hold = 1'b0;
    reject = 1'b0;
    reject_reason = REJECT_NONE;
    sync_start = 1'b0;
    walk_start = 1'b0;
    walk_done = '1;
    walk_crc = '0;
    walk_ue = '0;
    stream_walk_done = '1;
    stream_walk_crc = '0;
    stream_walk_ue = '0;
    time_now = 64'h1234_5678_9ABC_DEF0;
    cmd_ready = '1;
    rsp_valid = '0;
    rsp = '0;
    ecc_corr = '0;
    ecc_uncorr = '0;
    test_take = 1'b0;
    test_result_valid = 1'b0;
    test_result = '0;
    filter_blocked = '0;
    gate_closed = '0;
    meter_red = '0;
    gate_restart = 1'b0;
    jump_gen = '0;
    block_rise = 1'b0;
    close_rise = 1'b0;
    foreach (answer_status[t]) begin
      answer_status[t] = ST_OK;
      answer_left[t] = 0;
      answer_due[t] = 0;
    end
    shadow_model = '{default: '0};
    build_map();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    check_reset_values();
    check_unmapped();
    check_read_only();
    check_stream_flags();
    check_stream_method();
    check_sync();
    check_walk();
    check_commands();
    check_label_inserts();
    check_test_lookup();
    check_irq();
    check_ecc_counters();

    $display("%0d registers of the %s build checked", regs.size(), Build.name());
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", Watchdog);
    $finish;
  end

endmodule
