// Proof harness of the table behaviour that top_cmd_path assumes of every table.
module wg_top_cmd_tables_fv
  import wg_pkg::*;
#(
    parameter int unsigned Kind = 0,  // 0 ACL, 1 hashed, 2 trie, 3 policer, 4 rule counters
    parameter int unsigned Table = TableIpv4Label,  // id of the hashed table, for its parameters
    parameter build_e Build = BUILD_FORMAL,
    localparam int unsigned AuxW = 1024,
    localparam build_cfg_t Cfg = build_cfg(Build),
    localparam int unsigned HashKeyW = (Table == TableIpv4Label) ? Ipv4KeyW :
        (Table == TableIpv6Label) ? Ipv6KeyW : (Table == TableCanRoute) ? CanRouteKeyW :
        MacVlanKeyW,
    localparam int unsigned HashResW = (Table inside {TableFdb, TableCanRoute}) ? RouteResW :
        LabelW,
    localparam int unsigned HashBuckets = (Table == TableCanRoute) ? Cfg.canrt_buckets :
        Cfg.label_buckets
) (
    input logic clk_i,
    input logic rst_ni,
    input logic epoch_i,
    input logic start_i,
    input logic start_epoch_i,
    input logic chk_commit_i,
    input logic chg_valid_i,
    input logic cnt_valid_i,
    input logic [TimeW-1:0] time_i,
    input logic [AuxW-1:0] aux_i,  // keys and the records of the other table inputs
    input logic cmd_valid_i,
    input tbl_cmd_t cmd_i,
    input logic scrub_en_i,
    input logic walk_start_i
);

  localparam logic HasWalk = Kind != 4;

  // DESIGN

  logic cmd_ready;
  logic rsp_valid;
  logic walk_done;
  logic init_done;

  /* verilator lint_off PINCONNECTEMPTY */
  if (Kind == 0) begin : g_acl
    wg_acl_scan #(
        .Build(Build)
    ) u_dut (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .epoch_i       (epoch_i),
        .start_i       (start_i),
        .key_i         (aux_i[$bits(acl_key_t)-1:0]),
        .start_epoch_i (start_epoch_i),
        .res_valid_o   (),
        .res_o         (),
        .cmd_valid_i   (cmd_valid_i),
        .cmd_ready_o   (cmd_ready),
        .cmd_i         (cmd_i),
        .rsp_valid_o   (rsp_valid),
        .rsp_o         (),
        .scrub_en_i    (scrub_en_i),
        .walk_start_i  (walk_start_i),
        .walk_done_o   (walk_done),
        .walk_crc_o    (),
        .walk_ue_o     (),
        .ue_evt_valid_o(),
        .ue_evt_o      (),
        .init_done_o   (init_done),
        .ecc_corr_o    (),
        .ecc_uncorr_o  ()
    );
  end else if (Kind == 1) begin : g_hash
    wg_hash_table #(
        .Build  (Build),
        .KeyW   (HashKeyW),
        .ResW   (HashResW),
        .Buckets(HashBuckets)
    ) u_dut (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .epoch_i       (epoch_i),
        .lkp_valid_i   (start_i),
        .lkp_key_i     (aux_i[HashKeyW-1:0]),
        .lkp_epoch_i   (start_epoch_i),
        .res_valid_o   (),
        .res_o         (),
        .cmd_valid_i   (cmd_valid_i),
        .cmd_ready_o   (cmd_ready),
        .cmd_i         (cmd_i),
        .rsp_valid_o   (rsp_valid),
        .rsp_o         (),
        .scrub_en_i    (scrub_en_i),
        .walk_start_i  (walk_start_i),
        .walk_done_o   (walk_done),
        .walk_crc_o    (),
        .walk_ue_o     (),
        .init_done_o   (init_done),
        .ecc_corr_o    (),
        .ecc_uncorr_o  (),
        .ue_evt_valid_o(),
        .ue_evt_o      ()
    );
  end else if (Kind == 2) begin : g_trie
    wg_trie #(
        .Build(Build)
    ) u_dut (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .epoch_i       (epoch_i),
        .start_i       (start_i),
        .family_i      (aux_i[128]),
        .addr_i        (aux_i[127:0]),
        .start_epoch_i (start_epoch_i),
        .res_valid_o   (),
        .res_o         (),
        .cmd_valid_i   (cmd_valid_i),
        .cmd_ready_o   (cmd_ready),
        .cmd_i         (cmd_i),
        .rsp_valid_o   (rsp_valid),
        .rsp_o         (),
        .init_done_o   (init_done),
        .ecc_corr_o    (),
        .ecc_uncorr_o  (),
        .scrub_en_i    (scrub_en_i),
        .walk_start_i  (walk_start_i),
        .walk_done_o   (walk_done),
        .walk_crc_o    (),
        .walk_ue_o     (),
        .ue_evt_valid_o(),
        .ue_evt_o      ()
    );
  end else if (Kind == 3) begin : g_policer
    wg_policer #(
        .Build(Build)
    ) u_dut (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .epoch_i       (epoch_i),
        .time_i        (time_i),
        .chk_valid_i   (start_i),
        .chk_i         (aux_i[$bits(pol_check_t)-1:0]),
        .chk_commit_i  (chk_commit_i),
        .res_valid_o   (),
        .res_o         (),
        .chg_valid_i   (chg_valid_i),
        .chg_ready_o   (),
        .chg_i         (aux_i[512+:$bits(pol_charge_t)]),
        .cmd_valid_i   (cmd_valid_i),
        .cmd_ready_o   (cmd_ready),
        .cmd_i         (cmd_i),
        .rsp_valid_o   (rsp_valid),
        .rsp_o         (),
        .scrub_en_i    (scrub_en_i),
        .walk_start_i  (walk_start_i),
        .walk_done_o   (walk_done),
        .walk_crc_o    (),
        .walk_ue_o     (),
        .init_done_o   (init_done),
        .ecc_corr_o    (),
        .ecc_uncorr_o  (),
        .ue_evt_valid_o(),
        .ue_evt_o      ()
    );
  end else begin : g_counters
    wg_rule_counters #(
        .Build(Build)
    ) u_dut (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .dec_valid_i   (start_i),
        .dec_i         (aux_i[$bits(decision_t)-1:0]),
        .cnt_valid_i   (cnt_valid_i),
        .cnt_ready_o   (),
        .cnt_i         (aux_i[512+:$bits(cnt_update_t)]),
        .cmd_valid_i   (cmd_valid_i),
        .cmd_ready_o   (cmd_ready),
        .cmd_i         (cmd_i),
        .rsp_valid_o   (rsp_valid),
        .rsp_o         (),
        .scrub_en_i    (scrub_en_i),
        .init_done_o   (init_done),
        .ecc_corr_o    (),
        .ecc_uncorr_o  (),
        .ue_evt_valid_o(),
        .ue_evt_o      ()
    );
    assign walk_done = 1'b1;
  end
  /* verilator lint_on PINCONNECTEMPTY */

  // HISTORY

  logic take;
  logic busy_q;  // command taken and not yet answered
  logic walk_done_q;
  logic walk_start_q;
  logic init_done_q;

  assign take = cmd_valid_i && cmd_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      walk_done_q <= 1'b0;
      walk_start_q <= 1'b0;
      init_done_q <= 1'b0;
    end else begin
      busy_q <= take || (busy_q && !rsp_valid);
      walk_done_q <= walk_done;
      walk_start_q <= walk_start_i;
      init_done_q <= init_done;
    end
  end

  // CHECKS

  logic answer_ok;
  logic walk_ok;
  logic init_ok;

  // A response only for a command taken in an earlier cycle and not yet answered
  assign answer_ok = !rsp_valid || busy_q;

  // A walk that has ended stays ended until the next walk start
  assign walk_ok = !HasWalk || !walk_done_q || walk_start_q || walk_done;

  // Initialization, once done, stays done
  assign init_ok = !init_done_q || init_done;

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    assume (init_q == !rst_ni);
    if (rst_ni) begin
      assert (answer_ok);
      assert (walk_ok);
      assert (init_ok);
      cover (rsp_valid);
    end
  end
`endif

endmodule
