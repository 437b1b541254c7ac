// Two-way hashed table with 4-entry buckets, a stash and one valid bit per view.
module wg_hash_table #(
    // Build only sets the default bucket count
    /* verilator lint_off UNUSEDPARAM */
    parameter wg_pkg::build_e Build   = wg_pkg::BUILD_LARGE,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned    KeyW    = wg_pkg::MacVlanKeyW,
    parameter int unsigned    ResW    = wg_pkg::LabelW,
    parameter int unsigned    Buckets = wg_pkg::build_cfg(Build).label_buckets
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic epoch_i,

    input logic            lkp_valid_i,
    input logic [KeyW-1:0] lkp_key_i,
    input logic            lkp_epoch_i,

    output logic              res_valid_o,
    output wg_pkg::hash_res_t res_o,

    input  logic             cmd_valid_i,
    output logic             cmd_ready_o,
    input  wg_pkg::tbl_cmd_t cmd_i,
    output logic             rsp_valid_o,
    output wg_pkg::tbl_rsp_t rsp_o,

    input logic scrub_en_i = 1'b1,

    input  logic                    walk_start_i = 1'b0,
    output logic                    walk_done_o,
    output logic [wg_pkg::CrcW-1:0] walk_crc_o,
    output logic                    walk_ue_o,

    output logic init_done_o,
    output logic ecc_corr_o,
    output logic ecc_uncorr_o,

    output logic            ue_evt_valid_o,
    output wg_pkg::ue_loc_t ue_evt_o
);

  import wg_pkg::*;
  `include "wg_assert.svh"

  localparam int unsigned NumWays = 2;
  localparam int unsigned BucketEntries = 4;
  localparam int unsigned StashEntries = 4;
  localparam int unsigned IndexW = $clog2(Buckets);
  localparam int unsigned WordW = KeyW + ResW + 4;  // one entry: {poison bits, view bits, result, key}
  localparam int unsigned StashCodeW = wg_secded_pkg::secded_code_bits(WordW);

  localparam int unsigned CmdKeyW = 128;

  if (ResW > RouteResW || KeyW > CmdKeyW) begin : gen_bad_width
    $error("wg_hash_table: result or key wider than the result and command fields");
  end

  // RAM SIGNALS

  logic lkp_ram_req;
  logic [NumWays-1:0][IndexW-1:0] lkp_ram_addr;
  logic [NumWays-1:0] mnt_ram_req;
  logic mnt_ram_we;
  logic [NumWays-1:0][BucketEntries-1:0] mnt_entry_we;
  logic [NumWays-1:0][IndexW-1:0] mnt_ram_addr;
  logic [NumWays-1:0][BucketEntries-1:0][WordW-1:0] mnt_wdata;
  logic [NumWays-1:0][BucketEntries-1:0][WordW-1:0] ram_rdata;
  logic [NumWays-1:0][BucketEntries-1:0] ram_single;
  logic [NumWays-1:0][BucketEntries-1:0] ram_double;
  logic [StashEntries-1:0][StashCodeW-1:0] stash;
  logic lkp_stash_single;
  logic lkp_stash_double;
  logic mnt_stash_single;
  logic mnt_stash_double;

  // LOOKUP

  wg_hash_lookup #(
      .KeyW         (KeyW),
      .ResW         (ResW),
      .IndexW       (IndexW),
      .NumWays      (NumWays),
      .BucketEntries(BucketEntries),
      .StashEntries (StashEntries)
  ) u_lookup (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lkp_valid_i   (lkp_valid_i),
      .lkp_key_i     (lkp_key_i),
      .lkp_epoch_i   (lkp_epoch_i),
      .stash_i       (stash),
      .stash_single_o(lkp_stash_single),
      .stash_double_o(lkp_stash_double),
      .ram_req_o     (lkp_ram_req),
      .ram_addr_o    (lkp_ram_addr),
      .ram_double_i  (ram_double),
      .ram_rdata_i   (ram_rdata),
      .res_valid_o   (res_valid_o),
      .res_o         (res_o)
  );

  // MAINTENANCE
  // A lookup reads the RAMs two cycles after it is presented, so its read
  // cycle is known from a register and maintenance simply yields that cycle.

  wg_hash_maint #(
      .KeyW         (KeyW),
      .ResW         (ResW),
      .Buckets      (Buckets),
      .NumWays      (NumWays),
      .BucketEntries(BucketEntries),
      .StashEntries (StashEntries)
  ) u_maint (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .epoch_i       (epoch_i),
      .scrub_en_i    (scrub_en_i),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_ready_o   (cmd_ready_o),
      .cmd_i         (cmd_i),
      .rsp_valid_o   (rsp_valid_o),
      .rsp_o         (rsp_o),
      .init_done_o   (init_done_o),
      .grant_i       (!lkp_ram_req),
      .ram_req_o     (mnt_ram_req),
      .ram_we_o      (mnt_ram_we),
      .ram_entry_we_o(mnt_entry_we),
      .ram_addr_o    (mnt_ram_addr),
      .ram_wdata_o   (mnt_wdata),
      .ram_single_i  (ram_single),
      .ram_double_i  (ram_double),
      .ram_rdata_i   (ram_rdata),
      .stash_o       (stash),
      .stash_single_o(mnt_stash_single),
      .stash_double_o(mnt_stash_double),
      .walk_start_i  (walk_start_i),
      .walk_done_o   (walk_done_o),
      .walk_crc_o    (walk_crc_o),
      .walk_ue_o     (walk_ue_o),
      .ue_evt_valid_o(ue_evt_valid_o),
      .ue_evt_o      (ue_evt_o)
  );

  // WAYS
  // One SECDED word per entry, so a write never re-encodes a neighbour that
  // may be uncorrectable. The four entry RAMs of a way share one address.

  for (genvar way = 0; way < NumWays; way++) begin : gen_way
    for (genvar slot = 0; slot < BucketEntries; slot++) begin : gen_col
      logic req;
      logic we;
      logic [IndexW-1:0] addr;

      assign req  = lkp_ram_req || (mnt_ram_req[way] && (!mnt_ram_we || mnt_entry_we[way][slot]));
      assign we   = !lkp_ram_req && mnt_ram_we;
      assign addr = lkp_ram_req ? lkp_ram_addr[way] : mnt_ram_addr[way];

      wg_ecc_ram #(
          .DataW(WordW),
          .Depth(Buckets)
      ) u_ram (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .req_i   (req),
          .we_i    (we),
          .addr_i  (addr),
          .wdata_i (mnt_wdata[way][slot]),
          .rdata_o (ram_rdata[way][slot]),
          .single_o(ram_single[way][slot]),
          .double_o(ram_double[way][slot])
      );
    end
  end

  // ECC EVENTS
  // Reads never overlap, so one pulse per read whatever its number of words.
  // The stash flags of a read come in the cycle of its RAM flags.

  logic ecc_corr_q;
  logic ecc_uncorr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_corr_q   <= 1'b0;
      ecc_uncorr_q <= 1'b0;
    end else begin
      ecc_corr_q   <= (|ram_single) || lkp_stash_single || mnt_stash_single;
      ecc_uncorr_q <= (|ram_double) || lkp_stash_double || mnt_stash_double;
    end
  end

  assign ecc_corr_o   = ecc_corr_q;
  assign ecc_uncorr_o = ecc_uncorr_q;

  // ASSERTIONS

  `WG_ASSERT(MaintYieldsToLookup_A, lkp_ram_req |-> !(|mnt_ram_req))
  `WG_ASSERT(NoLookupBeforeInit_A, lkp_valid_i |-> init_done_o)

endmodule
