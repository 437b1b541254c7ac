// Maintenance sequencer of the route trie: init, host commands, sync and scrub.
module wg_trie_maint
  import wg_trie_pkg::*;
#(
    parameter  wg_pkg::build_e Build = wg_pkg::BUILD_LARGE,
    localparam int unsigned    NodeIdxW = trie_words#(Build)::NodeIdxW,
    localparam int unsigned    EntryIdxW = trie_words#(Build)::EntryIdxW,
    localparam int unsigned    ResultIdxW = trie_words#(Build)::ResultIdxW,
    localparam int unsigned    NumViews = trie_words#(Build)::NumViews,
    localparam int unsigned    NumFamilies = 2,
    localparam int unsigned    NodeWordW = trie_words#(Build)::NodeWordW,
    localparam int unsigned    EntryWordW = trie_words#(Build)::EntryWordW,
    localparam int unsigned    ResultWordW = trie_words#(Build)::ResultWordW
) (
    input logic clk_i,
    input logic rst_ni,
    input logic epoch_i,
    input logic scrub_en_i,

    // Command port
    input  logic             cmd_valid_i,
    output logic             cmd_ready_o,
    input  wg_pkg::tbl_cmd_t cmd_i,
    output logic             rsp_valid_o,
    output wg_pkg::tbl_rsp_t rsp_o,
    output logic             init_done_o,
    output logic             ecc_corr_o,
    output logic             ecc_uncorr_o,

    // Roots, index family * NumViews + view
    output logic [NumFamilies*NumViews-1:0][NodeIdxW-1:0] root_node_o,
    output logic [NumFamilies*NumViews-1:0]               root_valid_o,

    // Cycles reserved for lookups
    input logic node_busy_i,
    input logic entry_busy_i,
    input logic result_busy_i,

    // Node RAM
    output logic                 node_req_o,
    output logic                 node_we_o,
    output logic [ NodeIdxW-1:0] node_addr_o,
    output logic [NodeWordW-1:0] node_wdata_o,
    input  logic [NodeWordW-1:0] node_rdata_i,
    input  logic                 node_single_i,
    input  logic                 node_double_i,

    // Entry RAM
    output logic                  entry_req_o,
    output logic                  entry_we_o,
    output logic [ EntryIdxW-1:0] entry_addr_o,
    output logic [EntryWordW-1:0] entry_wdata_o,
    input  logic [EntryWordW-1:0] entry_rdata_i,
    input  logic                  entry_single_i,
    input  logic                  entry_double_i,

    // Result RAM
    output logic                   result_req_o,
    output logic                   result_we_o,
    output logic [ ResultIdxW-1:0] result_addr_o,
    output logic [ResultWordW-1:0] result_wdata_o,
    input  logic [ResultWordW-1:0] result_rdata_i,
    input  logic                   result_single_i,
    input  logic                   result_double_i,

    // Checksum walk of the shadow view
    input  logic                    walk_start_i,
    output logic                    walk_done_o,
    output logic [wg_pkg::CrcW-1:0] walk_crc_o,
    output logic                    walk_ue_o,

    // Uncorrectable word found outside lookups
    output logic            ue_evt_valid_o,
    output wg_pkg::ue_loc_t ue_evt_o
);

  import wg_pkg::*;

  `include "wg_assert.svh"

  localparam int unsigned NumNodes = build_cfg(Build).trie_nodes;
  localparam int unsigned NumEntries = build_cfg(Build).trie_entries;
  localparam int unsigned NumResults = build_cfg(Build).trie_results;
  localparam int unsigned NumRams = 3;
  localparam int unsigned WordW = NodeWordW;
  localparam int unsigned SpanW = CmdIndexW + 1;
  localparam int unsigned PtrW = 16;  // pointer fields of the command data

  localparam int unsigned RootValidPos = 16;  // root image

  typedef enum logic [1:0] {
    RAM_NODE   = 2'd0,
    RAM_ENTRY  = 2'd1,
    RAM_RESULT = 2'd2,
    RAM_ROOT   = 2'd3
  } ram_e;

  typedef enum logic [2:0] {
    OP_READ,
    OP_FILL,
    OP_SYNC,
    OP_SCRUB,
    OP_WALK,
    OP_REPAIR
  } op_e;

  typedef enum logic [2:0] {
    SEQ_INIT,
    SEQ_IDLE,
    SEQ_CHECK,
    SEQ_READ,
    SEQ_WAIT,
    SEQ_DECIDE,
    SEQ_WRITE,
    SEQ_WALK
  } seq_e;

  // TARGET DEPTHS

  function automatic int unsigned ram_depth(logic [3:0] target);
    case (target)
      4'd0: return NumNodes;
      4'd1: return NumEntries;
      4'd2: return NumResults;
      4'd3: return NumFamilies;
      default: return 0;
    endcase
  endfunction

  // STATE

  seq_e state_q;
  op_e op_q;
  ram_e sel_q;
  logic shadow_q;
  logic [CmdIndexW-1:0] idx_q;
  logic [CmdIndexW-1:0] first_q;
  logic [CmdIndexW-1:0] last_q;
  logic issued_all_q;
  logic [1:0] read_pipe_q;  // check reads in flight
  logic [1:0][CmdIndexW-1:0] read_idx_q;
  logic check_ue_q;
  logic check_protect_q;
  tbl_status_e status_q;
  logic [WordW-1:0] new_content_q;
  logic new_shadow_q;
  logic [WordW-1:0] wdata_q;
  logic [NumRams-1:0][CmdIndexW-1:0] init_idx_q;
  logic [NumRams-1:0] init_ram_done_q;
  ram_e scrub_sel_q;
  logic [CmdIndexW-1:0] scrub_idx_q;
  logic [NumFamilies*NumViews-1:0][NodeIdxW-1:0] root_node_q;
  logic [NumFamilies*NumViews-1:0] root_valid_q;
  logic pending_q;

  // CHECKSUM WALK PORTS

  logic walk_run;
  logic walk_in_flight;
  logic [NumRams-1:0] walk_req;
  logic [CmdIndexW-1:0] walk_addr;
  logic walk_ue_found;
  ue_loc_t walk_ue_loc;

  // RAM ACCESS

  logic [NumRams-1:0] busy;
  logic [NumRams-1:0] ram_req;
  logic [NumRams-1:0] ram_we;
  logic [NumRams-1:0][CmdIndexW-1:0] ram_addr;
  logic [NumRams-1:0][WordW-1:0] ram_wdata;
  logic grant;
  logic [WordW-1:0] rword;
  logic rsingle;
  logic rdouble;

  assign busy  = {result_busy_i, entry_busy_i, node_busy_i};
  assign grant = !busy[sel_q];

  always_comb begin
    case (sel_q)
      RAM_NODE: begin
        rword   = WordW'(node_rdata_i);
        rsingle = node_single_i;
        rdouble = node_double_i;
      end
      RAM_ENTRY: begin
        rword   = WordW'(entry_rdata_i);
        rsingle = entry_single_i;
        rdouble = entry_double_i;
      end
      default: begin
        rword   = WordW'(result_rdata_i);
        rsingle = result_single_i;
        rdouble = result_double_i;
      end
    endcase
  end

  always_comb begin
    ram_req = '0;
    ram_we = '0;
    ram_addr = '0;
    ram_wdata = '0;
    for (int ram = 0; ram < NumRams; ram++) begin
      if (state_q == SEQ_INIT) begin
        ram_req[ram]  = !init_ram_done_q[ram] && !busy[ram];
        ram_we[ram]   = 1'b1;
        ram_addr[ram] = init_idx_q[ram];
      end else if (state_q == SEQ_WALK) begin
        ram_req[ram]  = walk_req[ram];
        ram_addr[ram] = walk_addr;
      end else if (ram == int'(sel_q)) begin
        ram_addr[ram]  = idx_q;
        ram_wdata[ram] = wdata_q;
        if ((state_q == SEQ_CHECK && !issued_all_q) || state_q == SEQ_READ) begin
          ram_req[ram] = grant;
        end else if (state_q == SEQ_WRITE) begin
          ram_req[ram] = grant;
          ram_we[ram]  = 1'b1;
        end
      end
    end
  end

  assign node_req_o = ram_req[RAM_NODE];
  assign node_we_o = ram_we[RAM_NODE];
  assign node_addr_o = ram_addr[RAM_NODE][NodeIdxW-1:0];
  assign node_wdata_o = ram_wdata[RAM_NODE][NodeWordW-1:0];
  assign entry_req_o = ram_req[RAM_ENTRY];
  assign entry_we_o = ram_we[RAM_ENTRY];
  assign entry_addr_o = ram_addr[RAM_ENTRY][EntryIdxW-1:0];
  assign entry_wdata_o = ram_wdata[RAM_ENTRY][EntryWordW-1:0];
  assign result_req_o = ram_req[RAM_RESULT];
  assign result_we_o = ram_we[RAM_RESULT];
  assign result_addr_o = ram_addr[RAM_RESULT][ResultIdxW-1:0];
  assign result_wdata_o = ram_wdata[RAM_RESULT][ResultWordW-1:0];

  // verilator lint_off UNUSEDSIGNAL
  logic [NumRams-1:0][WordW-1:0] unused_wdata;  // only the low bits of each word reach a RAM
  logic [NumRams-1:0][CmdIndexW-1:0] unused_addr;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_wdata = ram_wdata;
  assign unused_addr  = ram_addr;

  // COMMAND DECODE

  logic accept;
  ram_e cmd_ram;
  logic [SpanW-1:0] cmd_end;
  logic cmd_index_ok;
  logic cmd_range_ok;
  logic cmd_ptr_ok;
  logic cmd_shadow;
  logic [WordW-1:0] cmd_content;
  logic [CmdDataW-1:0] read_image;
  logic root_index;
  logic [NodeIdxW-1:0] cmd_root_node;

  assign cmd_ready_o = (state_q == SEQ_IDLE);
  assign accept = cmd_valid_i && cmd_ready_o;
  assign cmd_ram = ram_e'(cmd_i.target[1:0]);
  assign cmd_end = SpanW'(cmd_i.index) + SpanW'(cmd_i.count);
  assign cmd_index_ok = 32'(cmd_i.index) < ram_depth(cmd_i.target);
  assign cmd_range_ok = 32'(cmd_end) <= ram_depth(cmd_i.target);
  assign root_index = cmd_i.index[0];
  assign cmd_root_node = cmd_i.data[NodeIdxW-1:0];

  wg_trie_image #(
      .Build(Build)
  ) u_image (
      .cmd_target_i (cmd_i.target),
      .cmd_data_i   (cmd_i.data),
      .shadow_view_i(!epoch_i),
      .content_o    (cmd_content),
      .shadow_bit_o (cmd_shadow),
      .pointers_ok_o(cmd_ptr_ok),
      .word_target_i(sel_q),
      .word_i       (rword),
      .rsp_data_o   (read_image)
  );

  // DECIDE ON READ DATA

  logic word_protected;
  logic decide_write;
  logic [WordW-1:0] decide_wdata;
  tbl_status_e decide_status;
  tbl_status_e status_next;
  logic advance;

  wg_trie_decide #(
      .Build(Build)
  ) u_decide (
      .fill_i      (op_q == OP_FILL),
      .repair_i    (op_q == OP_REPAIR),
      .sync_i      (op_q == OP_SYNC),
      .scrub_i     (op_q == OP_SCRUB),
      .target_i    (sel_q),
      .shadow_i    (shadow_q),
      .word_i      (rword),
      .single_i    (rsingle),
      .double_i    (rdouble),
      .content_i   (new_content_q),
      .shadow_bit_i(new_shadow_q),
      .protected_o (word_protected),
      .write_o     (decide_write),
      .wdata_o     (decide_wdata),
      .status_o    (decide_status)
  );

  // A word that needs no write moves straight on to the next index.
  assign status_next = (state_q == SEQ_DECIDE && decide_status != ST_OK) ? decide_status : status_q;
  assign advance = (state_q == SEQ_DECIDE && op_q != OP_READ && !decide_write) ||
      (state_q == SEQ_WRITE && grant);

  // SEQUENCER

  logic last_word;
  logic last_ram;
  logic scrub_wrap;

  assign last_word  = (idx_q == last_q);
  assign last_ram   = (op_q != OP_SYNC) || (sel_q == RAM_RESULT);
  assign scrub_wrap = 32'(scrub_idx_q) + 1 == ram_depth({2'b00, scrub_sel_q});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SEQ_INIT;
      op_q <= OP_SCRUB;
      sel_q <= RAM_NODE;
      shadow_q <= 1'b1;
      idx_q <= '0;
      first_q <= '0;
      last_q <= '0;
      issued_all_q <= 1'b0;
      read_pipe_q <= '0;
      read_idx_q <= '0;
      check_ue_q <= 1'b0;
      check_protect_q <= 1'b0;
      status_q <= ST_OK;
      new_content_q <= '0;
      new_shadow_q <= 1'b0;
      wdata_q <= '0;
      init_idx_q <= '0;
      init_ram_done_q <= '0;
      scrub_sel_q <= RAM_NODE;
      scrub_idx_q <= '0;
      root_node_q <= '0;
      root_valid_q <= '0;
      rsp_valid_o <= 1'b0;
      rsp_o <= '0;
      init_done_o <= 1'b0;
      ecc_corr_o <= 1'b0;
      ecc_uncorr_o <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      rsp_valid_o  <= 1'b0;
      ecc_corr_o   <= 1'b0;
      ecc_uncorr_o <= 1'b0;
      read_pipe_q  <= {read_pipe_q[0], state_q == SEQ_CHECK && !issued_all_q && grant};
      read_idx_q   <= {read_idx_q[0], idx_q};

      if (accept) begin
        pending_q <= 1'b1;
      end else if (rsp_valid_o) begin
        pending_q <= 1'b0;
      end

      case (state_q)

        // POST-RESET CLEAR
        SEQ_INIT: begin
          for (int ram = 0; ram < NumRams; ram++) begin
            if (ram_req[ram]) begin
              init_idx_q[ram] <= init_idx_q[ram] + CmdIndexW'(1);
              if (32'(init_idx_q[ram]) + 1 == ram_depth(4'(ram))) begin
                init_ram_done_q[ram] <= 1'b1;
              end
            end
          end
          if (&init_ram_done_q) begin
            state_q <= SEQ_IDLE;
            init_done_o <= 1'b1;
          end
        end

        // COMMAND OR SCRUB STEP
        SEQ_IDLE: begin
          status_q <= ST_OK;
          check_ue_q <= 1'b0;
          check_protect_q <= 1'b0;
          issued_all_q <= 1'b0;
          if (accept) begin
            shadow_q <= !epoch_i;
            sel_q <= cmd_ram;
            idx_q <= cmd_i.index;
            first_q <= cmd_i.index;
            last_q <= cmd_i.index;
            new_content_q <= cmd_content;
            new_shadow_q <= cmd_shadow;
            rsp_o <= '0;
            case (cmd_i.op)
              TBL_NOP: rsp_valid_o <= 1'b1;
              TBL_READ: begin
                if (!cmd_index_ok) begin
                  rsp_valid_o  <= 1'b1;
                  rsp_o.status <= ST_BAD_INDEX;
                end else if (cmd_ram == RAM_ROOT) begin
                  rsp_valid_o <= 1'b1;
                  rsp_o.data[PtrW-1:0] <= PtrW'(root_node_q[{root_index, cmd_i.view}]);
                  rsp_o.data[RootValidPos] <= root_valid_q[{root_index, cmd_i.view}];
                end else begin
                  op_q <= OP_READ;
                  state_q <= SEQ_READ;
                end
              end
              TBL_WRITE, TBL_FILL, TBL_REPAIR: begin
                if (cmd_i.op == TBL_FILL && cmd_i.count == '0 && cmd_ram != RAM_ROOT &&
                    cmd_index_ok) begin
                  rsp_valid_o <= 1'b1;
                end else if (!cmd_index_ok || !cmd_ptr_ok ||
                             (cmd_i.op == TBL_FILL && (!cmd_range_ok || cmd_ram == RAM_ROOT))) begin
                  rsp_valid_o  <= 1'b1;
                  rsp_o.status <= ST_BAD_INDEX;
                end else if (cmd_ram == RAM_ROOT) begin
                  rsp_valid_o <= 1'b1;
                  root_node_q[{root_index, !epoch_i}] <= cmd_root_node;
                  root_valid_q[{root_index, !epoch_i}] <= cmd_i.data[RootValidPos];
                end else if (cmd_i.op == TBL_REPAIR) begin
                  op_q <= OP_REPAIR;
                  state_q <= SEQ_READ;
                end else begin
                  if (cmd_i.op == TBL_FILL) begin
                    last_q <= CmdIndexW'(cmd_end - SpanW'(1));
                  end
                  op_q <= OP_FILL;
                  state_q <= SEQ_CHECK;
                end
              end
              TBL_SYNC: begin
                for (int family = 0; family < NumFamilies; family++) begin
                  root_node_q[{1'(family), !epoch_i}]  <= root_node_q[{1'(family), epoch_i}];
                  root_valid_q[{1'(family), !epoch_i}] <= root_valid_q[{1'(family), epoch_i}];
                end
                op_q <= OP_SYNC;
                sel_q <= RAM_NODE;
                idx_q <= '0;
                last_q <= CmdIndexW'(NumNodes - 1);
                state_q <= SEQ_READ;
              end
              default: begin
                rsp_valid_o  <= 1'b1;
                rsp_o.status <= ST_BAD_INDEX;
              end
            endcase
          end else if (walk_run && !walk_start_i) begin
            op_q <= OP_WALK;
            shadow_q <= !epoch_i;
            state_q <= SEQ_WALK;
          end else if (scrub_en_i) begin
            op_q <= OP_SCRUB;
            sel_q <= scrub_sel_q;
            idx_q <= scrub_idx_q;
            last_q <= scrub_idx_q;
            state_q <= SEQ_READ;
          end
        end

        // PROTECTION CHECK OF A RANGE
        SEQ_CHECK: begin
          if (!issued_all_q && grant) begin
            if (last_word) begin
              issued_all_q <= 1'b1;
            end else begin
              idx_q <= idx_q + CmdIndexW'(1);
            end
          end
          if (read_pipe_q[1]) begin
            if (rdouble) begin
              check_ue_q <= 1'b1;
            end else if (word_protected) begin
              check_protect_q <= 1'b1;
            end
          end
          if (issued_all_q && read_pipe_q == '0) begin
            if (check_ue_q || check_protect_q) begin
              rsp_valid_o <= 1'b1;
              rsp_o.status <= check_ue_q ? ST_UE : ST_PROTECT;
              state_q <= SEQ_IDLE;
            end else begin
              idx_q   <= first_q;
              state_q <= SEQ_READ;
            end
          end
        end

        // READ-MODIFY-WRITE OF ONE WORD
        SEQ_READ: begin
          if (grant) begin
            state_q <= SEQ_WAIT;
          end
        end

        SEQ_WAIT: state_q <= SEQ_DECIDE;

        SEQ_DECIDE: begin
          status_q <= status_next;
          if (op_q == OP_READ) begin
            state_q <= SEQ_IDLE;
            rsp_valid_o <= 1'b1;
            rsp_o.status <= rdouble ? ST_UE : ST_OK;
            rsp_o.data <= read_image;
          end else if (decide_write) begin
            state_q <= SEQ_WRITE;
            wdata_q <= decide_wdata;
          end
          if (op_q == OP_SCRUB) begin
            ecc_corr_o   <= rsingle;
            ecc_uncorr_o <= rdouble;
          end
        end

        SEQ_WRITE: ;  // left by the advance step below

        // Reads already issued drain before the sequencer serves anything else
        SEQ_WALK: begin
          if ((!walk_run || cmd_valid_i) && !walk_in_flight) begin
            state_q <= SEQ_IDLE;
          end
        end

        default: state_q <= SEQ_IDLE;
      endcase

      // ADVANCE TO THE NEXT WORD
      if (advance) begin
        if (!last_word) begin
          idx_q   <= idx_q + CmdIndexW'(1);
          state_q <= SEQ_READ;
        end else if (!last_ram) begin
          sel_q   <= ram_e'(sel_q + 2'd1);
          idx_q   <= '0;
          last_q  <= (sel_q == RAM_NODE) ? CmdIndexW'(NumEntries - 1) : CmdIndexW'(NumResults - 1);
          state_q <= SEQ_READ;
        end else begin
          state_q <= SEQ_IDLE;
          if (op_q == OP_SCRUB) begin
            scrub_idx_q <= scrub_wrap ? '0 : scrub_idx_q + CmdIndexW'(1);
            if (scrub_wrap) begin
              scrub_sel_q <= (scrub_sel_q == RAM_RESULT) ? RAM_NODE : ram_e'(scrub_sel_q + 2'd1);
            end
          end else begin
            rsp_valid_o  <= 1'b1;
            rsp_o.status <= status_next;
          end
        end
      end
    end
  end

  assign root_node_o  = root_node_q;
  assign root_valid_o = root_valid_q;

  // CHECKSUM WALK

  wg_trie_checksum #(
      .Build(Build)
  ) u_checksum (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .epoch_i        (epoch_i),
      .walk_start_i   (walk_start_i),
      .walk_done_o    (walk_done_o),
      .walk_crc_o     (walk_crc_o),
      .walk_ue_o      (walk_ue_o),
      .granted_i      (state_q == SEQ_WALK),
      .cmd_waiting_i  (cmd_valid_i),
      .run_o          (walk_run),
      .in_flight_o    (walk_in_flight),
      .root_node_i    (root_node_q),
      .root_valid_i   (root_valid_q),
      .busy_i         (busy),
      .req_o          (walk_req),
      .addr_o         (walk_addr),
      .node_rdata_i   (node_rdata_i),
      .node_double_i  (node_double_i),
      .entry_rdata_i  (entry_rdata_i),
      .entry_double_i (entry_double_i),
      .result_rdata_i (result_rdata_i),
      .result_double_i(result_double_i),
      .ue_found_o     (walk_ue_found),
      .ue_loc_o       (walk_ue_loc)
  );

  // UNCORRECTABLE WORD EVENTS
  // The walk holds the RAMs until its reads drain, so its words never meet a
  // command's or a scrub's in one cycle.

  logic seq_ue;
  logic check_ue;
  logic walk_evt;

  assign seq_ue   = state_q == SEQ_DECIDE && rdouble;
  assign check_ue = state_q == SEQ_CHECK && read_pipe_q[1] && rdouble;
  assign walk_evt = walk_ue_found;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ue_evt_valid_o <= 1'b0;
      ue_evt_o <= '0;
    end else begin
      ue_evt_valid_o <= seq_ue || check_ue || walk_evt;
      if (walk_evt) begin
        ue_evt_o <= walk_ue_loc;
      end else if (check_ue) begin
        ue_evt_o <= '{target: 4'(sel_q), index: read_idx_q[1]};
      end else if (seq_ue) begin
        ue_evt_o <= '{target: 4'(sel_q), index: idx_q};
      end
    end
  end

  // ASSERTIONS

  logic command_busy;

  assign command_busy = (state_q != SEQ_INIT) && (state_q != SEQ_IDLE) &&
      (op_q != OP_SCRUB) && (op_q != OP_READ) && (op_q != OP_WALK);

  `WG_ASSERT(NodeFree_A, node_req_o |-> !node_busy_i)
  `WG_ASSERT(EntryFree_A, entry_req_o |-> !entry_busy_i)
  `WG_ASSERT(ResultFree_A, result_req_o |-> !result_busy_i)
  `WG_ASSERT(OnePending_A, accept |-> !pending_q || rsp_valid_o)
  `WG_ASSERT(RspPending_A, rsp_valid_o |-> pending_q)
  `WG_ASSERT(InitSticky_A, init_done_o |=> init_done_o)
  `WG_ASSERT(ReadyAfterInit_A, cmd_ready_o |-> init_done_o)
  `WG_ASSERT(EpochHeld_A, command_busy |-> (epoch_i == !shadow_q))
  `WG_ASSERT(WalkReadsOnly_A, state_q == SEQ_WALK |-> ram_we == '0)
  `WG_ASSERT(OneUeSource_A, $onehot0({seq_ue, check_ue, walk_evt}))
  `WG_ASSERT(ScrubEnabled_A,
             state_q == SEQ_IDLE && !scrub_en_i |=> !(state_q == SEQ_READ && op_q == OP_SCRUB))

endmodule
