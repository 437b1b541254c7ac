// Stride-8 multibit route trie for IPv4 and IPv6 longest-prefix lookups.
module wg_trie #(
    parameter wg_pkg::build_e Build = wg_pkg::BUILD_LARGE
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic epoch_i,

    // Lookup
    input  logic                      start_i,
    input  logic                      family_i,
    input  logic              [127:0] addr_i,
    input  logic                      start_epoch_i,
    output logic                      res_valid_o,
    output wg_pkg::trie_res_t         res_o,

    // Command port
    input  logic             cmd_valid_i,
    output logic             cmd_ready_o,
    input  wg_pkg::tbl_cmd_t cmd_i,
    output logic             rsp_valid_o,
    output wg_pkg::tbl_rsp_t rsp_o,
    output logic             init_done_o,
    output logic             ecc_corr_o,
    output logic             ecc_uncorr_o,

    // Background scrub
    input logic scrub_en_i = 1'b1,

    // Checksum walk
    input  logic                    walk_start_i = 1'b0,
    output logic                    walk_done_o,
    output logic [wg_pkg::CrcW-1:0] walk_crc_o,
    output logic                    walk_ue_o,

    // Uncorrectable word found outside lookups
    output logic            ue_evt_valid_o,
    output wg_pkg::ue_loc_t ue_evt_o
);

  import wg_pkg::*;
  import wg_trie_pkg::*;

  `include "wg_assert.svh"

  localparam int unsigned NumNodes = build_cfg(Build).trie_nodes;
  localparam int unsigned NumEntries = build_cfg(Build).trie_entries;
  localparam int unsigned NumResults = build_cfg(Build).trie_results;
  localparam int unsigned NodeIdxW = trie_words#(Build)::NodeIdxW;
  localparam int unsigned EntryIdxW = trie_words#(Build)::EntryIdxW;
  localparam int unsigned ResultIdxW = trie_words#(Build)::ResultIdxW;
  localparam int unsigned NumViews = trie_words#(Build)::NumViews;
  localparam int unsigned NumFamilies = 2;
  localparam int unsigned NodeWordW = trie_words#(Build)::NodeWordW;
  localparam int unsigned EntryWordW = trie_words#(Build)::EntryWordW;
  localparam int unsigned ResultWordW = trie_words#(Build)::ResultWordW;

  // ROOTS AND RESERVATIONS

  logic [NumFamilies*NumViews-1:0][NodeIdxW-1:0] root_node;
  logic [NumFamilies*NumViews-1:0] root_valid;
  logic node_busy;
  logic entry_busy;
  logic result_busy;
  logic walk_ue;
  logic maint_uncorr;

  // RAM PORTS

  logic walk_node_req;
  logic [NodeIdxW-1:0] walk_node_addr;
  logic maint_node_req;
  logic maint_node_we;
  logic [NodeIdxW-1:0] maint_node_addr;
  logic [NodeWordW-1:0] node_wdata;
  logic [NodeWordW-1:0] node_rdata;
  logic node_single;
  logic node_double;

  logic walk_entry_req;
  logic [EntryIdxW-1:0] walk_entry_addr;
  logic maint_entry_req;
  logic maint_entry_we;
  logic [EntryIdxW-1:0] maint_entry_addr;
  logic [EntryWordW-1:0] entry_wdata;
  logic [EntryWordW-1:0] entry_rdata;
  logic entry_single;
  logic entry_double;

  logic walk_result_req;
  logic [ResultIdxW-1:0] walk_result_addr;
  logic maint_result_req;
  logic maint_result_we;
  logic [ResultIdxW-1:0] maint_result_addr;
  logic [ResultWordW-1:0] result_wdata;
  logic [ResultWordW-1:0] result_rdata;
  logic result_single;
  logic result_double;

  // LOOKUP WALK

  wg_trie_walk #(
      .Build(Build)
  ) u_walk (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .family_i       (family_i),
      .addr_i         (addr_i),
      .start_epoch_i  (start_epoch_i),
      .res_valid_o    (res_valid_o),
      .res_o          (res_o),
      .ue_o           (walk_ue),
      .root_node_i    (root_node),
      .root_valid_i   (root_valid),
      .node_busy_o    (node_busy),
      .entry_busy_o   (entry_busy),
      .result_busy_o  (result_busy),
      .node_req_o     (walk_node_req),
      .node_addr_o    (walk_node_addr),
      .node_rdata_i   (node_rdata),
      .node_double_i  (node_double),
      .entry_req_o    (walk_entry_req),
      .entry_addr_o   (walk_entry_addr),
      .entry_rdata_i  (entry_rdata),
      .entry_double_i (entry_double),
      .result_req_o   (walk_result_req),
      .result_addr_o  (walk_result_addr),
      .result_rdata_i (result_rdata),
      .result_double_i(result_double)
  );

  // MAINTENANCE

  wg_trie_maint #(
      .Build(Build)
  ) u_maint (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .epoch_i        (epoch_i),
      .scrub_en_i     (scrub_en_i),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_ready_o    (cmd_ready_o),
      .cmd_i          (cmd_i),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_o          (rsp_o),
      .init_done_o    (init_done_o),
      .ecc_corr_o     (ecc_corr_o),
      .ecc_uncorr_o   (maint_uncorr),
      .root_node_o    (root_node),
      .root_valid_o   (root_valid),
      .node_busy_i    (node_busy),
      .entry_busy_i   (entry_busy),
      .result_busy_i  (result_busy),
      .node_req_o     (maint_node_req),
      .node_we_o      (maint_node_we),
      .node_addr_o    (maint_node_addr),
      .node_wdata_o   (node_wdata),
      .node_rdata_i   (node_rdata),
      .node_single_i  (node_single),
      .node_double_i  (node_double),
      .entry_req_o    (maint_entry_req),
      .entry_we_o     (maint_entry_we),
      .entry_addr_o   (maint_entry_addr),
      .entry_wdata_o  (entry_wdata),
      .entry_rdata_i  (entry_rdata),
      .entry_single_i (entry_single),
      .entry_double_i (entry_double),
      .result_req_o   (maint_result_req),
      .result_we_o    (maint_result_we),
      .result_addr_o  (maint_result_addr),
      .result_wdata_o (result_wdata),
      .result_rdata_i (result_rdata),
      .result_single_i(result_single),
      .result_double_i(result_double),
      .walk_start_i   (walk_start_i),
      .walk_done_o    (walk_done_o),
      .walk_crc_o     (walk_crc_o),
      .walk_ue_o      (walk_ue_o),
      .ue_evt_valid_o (ue_evt_valid_o),
      .ue_evt_o       (ue_evt_o)
  );

  assign ecc_uncorr_o = maint_uncorr || walk_ue;

  // MEMORIES
  // The data widths come straight from the class. Verilator stops on a class
  // width passed to a child through a localparam of this module.

  wg_ecc_ram #(
      .DataW(trie_words #(Build)::NodeWordW),
      .Depth(NumNodes)
  ) u_node_ram (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (walk_node_req || maint_node_req),
      .we_i    (maint_node_we && !walk_node_req),
      .addr_i  (walk_node_req ? walk_node_addr : maint_node_addr),
      .wdata_i (node_wdata),
      .rdata_o (node_rdata),
      .single_o(node_single),
      .double_o(node_double)
  );

  wg_ecc_ram #(
      .DataW(trie_words #(Build)::EntryWordW),
      .Depth(NumEntries)
  ) u_entry_ram (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (walk_entry_req || maint_entry_req),
      .we_i    (maint_entry_we && !walk_entry_req),
      .addr_i  (walk_entry_req ? walk_entry_addr : maint_entry_addr),
      .wdata_i (entry_wdata),
      .rdata_o (entry_rdata),
      .single_o(entry_single),
      .double_o(entry_double)
  );

  wg_ecc_ram #(
      .DataW(trie_words #(Build)::ResultWordW),
      .Depth(NumResults)
  ) u_result_ram (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (walk_result_req || maint_result_req),
      .we_i    (maint_result_we && !walk_result_req),
      .addr_i  (walk_result_req ? walk_result_addr : maint_result_addr),
      .wdata_i (result_wdata),
      .rdata_o (result_rdata),
      .single_o(result_single),
      .double_o(result_double)
  );

  // ASSERTIONS

  `WG_ASSERT(NodeShared_A, !(walk_node_req && maint_node_req))
  `WG_ASSERT(EntryShared_A, !(walk_entry_req && maint_entry_req))
  `WG_ASSERT(ResultShared_A, !(walk_result_req && maint_result_req))
  `WG_ASSERT(Latency_A, start_i |-> ##(TrieLat) res_valid_o)

endmodule
