// Six frame counters of every stream filter behind one read-modify-write pipeline.
module wg_filter_counters
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumFilters = build_cfg(Build).num_filters
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Stage updates in t0 + OfsStreamCount, always taken
    input logic          cnt_valid_i,
    input filter_count_t cnt_i,

    // SDU updates from the frame ends
    input  logic          sdu_valid_i,
    output logic          sdu_ready_o,
    input  filter_count_t sdu_i,

    // Commands of targets 1 and 2
    input logic cmd_valid_i,
    output logic cmd_ready_o,
    // View and data are ignored, a write clears the counters whatever the image
    /* verilator lint_off UNUSEDSIGNAL */
    input tbl_cmd_t cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic rsp_valid_o,
    output tbl_rsp_t rsp_o,

    input  logic    scrub_en_i,
    output logic    init_done_o,
    output logic    ecc_corr_o,
    output logic    ecc_uncorr_o,
    output logic    ue_evt_valid_o,
    output ue_loc_t ue_evt_o
);

  `include "wg_assert.svh"

  localparam int unsigned AddrW = $clog2(NumFilters);
  localparam int unsigned HalfW = 3 * CounterW;  // the three counters of one target
  localparam int unsigned ScrubGap = 16;  // cycles between scrub reads
  localparam int unsigned FillW = CmdIndexW + 1;
  localparam logic [3:0] TargetFrames = 4'd1;
  localparam logic [3:0] TargetSdu = 4'd2;

  typedef struct packed {
    logic invalid;
    logic [CounterW-1:0] red;
    logic [CounterW-1:0] not_passing_sdu;
    logic [CounterW-1:0] passing_sdu;
    logic [CounterW-1:0] not_passing;
    logic [CounterW-1:0] passing;
    logic [CounterW-1:0] matching;
  } word_t;

  localparam int unsigned WordW = $bits(word_t);

  typedef struct packed {
    logic red;
    logic not_passing_sdu;
    logic passing_sdu;
    logic not_passing;
    logic passing;
    logic matching;
  } counts_t;

  typedef enum logic [1:0] {
    OP_UPDATE = 2'd0,
    OP_READ   = 2'd1,
    OP_CLEAR  = 2'd2,
    OP_SCRUB  = 2'd3
  } op_e;

  typedef struct packed {
    logic             valid;
    op_e              op;
    logic [AddrW-1:0] addr;
    counts_t          counts;  // update
    logic             sdu;     // read of target 2
    logic             last;    // last item of a command, answers it
  } pipe_t;

  // A stage that has computed the word it writes
  typedef struct packed {
    logic valid;
    logic we;
    logic [AddrW-1:0] addr;
    word_t word;
  } write_t;

  // INITIALIZATION

  logic init_q;
  logic [AddrW-1:0] init_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b1;
      init_addr_q <= '0;
    end else if (init_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (32'(init_addr_q) == NumFilters - 1) begin
        init_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_q;

  // STAGE UPDATE BUFFER
  // The stage sends at most one update a slot and never waits, so one register holds it until
  // the RAM port is free. An update without a count or beyond the filters is dropped here.

  counts_t stage_counts;
  logic stage_valid_q;
  logic [AddrW-1:0] stage_addr_q;
  counts_t stage_counts_q;
  logic stage_new;
  logic stage_take;

  assign stage_counts = '{
          red: cnt_i.red,
          not_passing_sdu: cnt_i.not_passing_sdu,
          passing_sdu: cnt_i.passing_sdu,
          not_passing: cnt_i.not_passing,
          passing: cnt_i.passing,
          matching: cnt_i.matching
      };
  assign stage_new = cnt_valid_i && 32'(cnt_i.filter) < NumFilters && stage_counts != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q  <= 1'b0;
      stage_addr_q   <= '0;
      stage_counts_q <= '0;
    end else if (stage_new) begin
      stage_valid_q  <= 1'b1;
      stage_addr_q   <= AddrW'(cnt_i.filter);
      stage_counts_q <= stage_counts;
    end else if (stage_take) begin
      stage_valid_q <= 1'b0;
    end
  end

  // COMMAND SEQUENCER

  typedef enum logic [1:0] {
    CMD_IDLE  = 2'd0,
    CMD_ISSUE = 2'd1,  // items go into the pipeline
    CMD_WAIT  = 2'd2,  // last item in flight
    CMD_REPLY = 2'd3   // answered without a RAM access
  } cmd_state_e;

  cmd_state_e cmd_state_q;
  op_e cmd_op_q;
  logic [AddrW-1:0] cmd_addr_q;
  logic [FillW-1:0] cmd_left_q;
  logic cmd_sdu_q;
  tbl_status_e reply_q;
  logic cmd_take;

  logic [FillW-1:0] fill_end;
  logic target_ok;
  logic index_ok;
  logic fill_ok;

  assign fill_end = FillW'(cmd_i.index) + FillW'(cmd_i.count);
  assign target_ok = cmd_i.target inside {TargetFrames, TargetSdu};
  assign index_ok = target_ok && 32'(cmd_i.index) < NumFilters;
  assign fill_ok = target_ok && 32'(fill_end) <= NumFilters;
  assign cmd_ready_o = cmd_state_q == CMD_IDLE && !init_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_state_q <= CMD_IDLE;
      cmd_op_q <= OP_READ;
      cmd_addr_q <= '0;
      cmd_left_q <= '0;
      cmd_sdu_q <= 1'b0;
      reply_q <= ST_OK;
    end else begin
      unique case (cmd_state_q)
        CMD_IDLE: begin
          if (cmd_valid_i && cmd_ready_o) begin
            cmd_addr_q <= AddrW'(cmd_i.index);
            cmd_left_q <= FillW'(1);
            cmd_sdu_q <= cmd_i.target == TargetSdu;
            cmd_state_q <= CMD_REPLY;
            reply_q <= ST_BAD_INDEX;
            unique case (cmd_i.op)
              TBL_NOP, TBL_SYNC: reply_q <= ST_OK;
              TBL_READ: begin
                cmd_op_q <= OP_READ;
                if (index_ok) begin
                  cmd_state_q <= CMD_ISSUE;
                end
              end
              TBL_WRITE, TBL_REPAIR: begin
                cmd_op_q <= OP_CLEAR;
                if (index_ok) begin
                  cmd_state_q <= CMD_ISSUE;
                end
              end
              TBL_FILL: begin
                cmd_op_q   <= OP_CLEAR;
                cmd_left_q <= FillW'(cmd_i.count);
                if (fill_ok && cmd_i.count != '0) begin
                  cmd_state_q <= CMD_ISSUE;
                end else if (fill_ok) begin
                  reply_q <= ST_OK;
                end
              end
              default: ;
            endcase
          end
        end
        CMD_ISSUE: begin
          if (cmd_take) begin
            cmd_addr_q <= cmd_addr_q + 1'b1;
            cmd_left_q <= cmd_left_q - 1'b1;
            if (cmd_left_q == FillW'(1)) begin
              cmd_state_q <= CMD_WAIT;
            end
          end
        end
        CMD_WAIT: begin
          if (rsp_valid_o) begin
            cmd_state_q <= CMD_IDLE;
          end
        end
        default: cmd_state_q <= CMD_IDLE;
      endcase
    end
  end

  // SCRUB

  logic [AddrW-1:0] scrub_addr_q;
  logic [$clog2(ScrubGap)-1:0] scrub_wait_q;
  logic scrub_due;
  logic scrub_take;

  assign scrub_due = scrub_en_i && scrub_wait_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_addr_q <= '0;
      scrub_wait_q <= '0;
    end else if (scrub_take) begin
      scrub_addr_q <= (32'(scrub_addr_q) == NumFilters - 1) ? '0 : scrub_addr_q + 1'b1;
      scrub_wait_q <= '1;
    end else if (scrub_wait_q != '0) begin
      scrub_wait_q <= scrub_wait_q - 1'b1;
    end
  end

  // ISSUE
  // The stage update goes first because it is never held back, then the frame end's update. A
  // clear reads nothing, so it may issue while the last stage writes. No other item issues
  // while an update is offered, which bounds the refusal of an update to the writes of three
  // items already in flight and one stage update.

  pipe_t s0;
  pipe_t s1_q;
  pipe_t s2_q;
  write_t s3_q;
  write_t s4_q;
  logic port_free;
  logic sdu_take;
  logic sdu_drop;
  counts_t sdu_counts;

  assign sdu_counts = '{
          red: sdu_i.red,
          not_passing_sdu: sdu_i.not_passing_sdu,
          passing_sdu: sdu_i.passing_sdu,
          not_passing: sdu_i.not_passing,
          passing: sdu_i.passing,
          matching: sdu_i.matching
      };
  assign port_free = !init_q && !(s3_q.valid && s3_q.we);
  assign sdu_drop = 32'(sdu_i.filter) >= NumFilters || sdu_counts == '0;

  always_comb begin
    s0 = '0;
    stage_take = 1'b0;
    sdu_take = 1'b0;
    cmd_take = 1'b0;
    scrub_take = 1'b0;
    if (stage_valid_q) begin
      stage_take = port_free;
      s0.op = OP_UPDATE;
      s0.addr = stage_addr_q;
      s0.counts = stage_counts_q;
    end else if (sdu_valid_i) begin
      sdu_take = port_free;
      s0.op = OP_UPDATE;
      s0.addr = AddrW'(sdu_i.filter);
      s0.counts = sdu_counts;
    end else if (cmd_state_q == CMD_ISSUE) begin
      cmd_take = port_free || (cmd_op_q == OP_CLEAR && !init_q);
      s0.op = cmd_op_q;
      s0.addr = cmd_addr_q;
      s0.sdu = cmd_sdu_q;
      s0.last = cmd_left_q == FillW'(1);
    end else if (scrub_due) begin
      scrub_take = port_free;
      s0.op = OP_SCRUB;
      s0.addr = scrub_addr_q;
    end
    s0.valid = stage_take || (sdu_take && !sdu_drop) || cmd_take || scrub_take;
  end

  assign sdu_ready_o = !stage_valid_q && port_free;

  // RAM

  logic ram_req;
  logic ram_we;
  logic [AddrW-1:0] ram_addr;
  word_t ram_wdata;
  word_t ram_rdata;
  logic ram_single;
  logic ram_double;

  always_comb begin
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_addr = s0.addr;
    ram_wdata = s3_q.word;
    if (init_q) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_addr = init_addr_q;
      ram_wdata = '0;
    end else if (s3_q.valid && s3_q.we) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = s3_q.addr;
    end else if (s0.valid && s0.op != OP_CLEAR) begin
      ram_req = 1'b1;
    end
  end

  wg_ecc_ram #(
      .DataW(WordW),
      .Depth(NumFilters)
  ) u_ram (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (ram_req),
      .we_i    (ram_we),
      .addr_i  (ram_addr),
      .wdata_i (ram_wdata),
      .rdata_o (ram_rdata),
      .single_o(ram_single),
      .double_o(ram_double)
  );

  // PIPELINE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s2_q <= '0;
    end else begin
      s1_q <= s0;
      s2_q <= s1_q;
    end
  end

  // MODIFY
  // The read missed the writes of the two items ahead, so their words are forwarded. The address
  // compares are made a stage early to keep them off the incrementers' path.

  logic forward;
  logic fwd_near_q;  // the item one ahead writes this filter
  logic fwd_far_q;  // the item two ahead wrote this filter
  word_t old_word;
  logic read_single;
  logic read_double;
  write_t s3_d;
  tbl_status_e status_d;

  always_comb begin
    forward  = 1'b0;
    old_word = ram_rdata;
    if (fwd_near_q) begin
      forward  = 1'b1;
      old_word = s3_q.word;
    end else if (fwd_far_q) begin
      forward  = 1'b1;
      old_word = s4_q.word;
    end
    read_single = s2_q.valid && s2_q.op != OP_CLEAR && !forward && ram_single;
    read_double = s2_q.valid && s2_q.op != OP_CLEAR && !forward && ram_double;

    // An uncorrectable word restarts from zero and is flagged, its content is never kept
    if (read_double) begin
      old_word = '0;
      old_word.invalid = 1'b1;
    end

    s3_d = '0;
    s3_d.valid = s2_q.valid;
    s3_d.addr = s2_q.addr;
    s3_d.word = old_word;
    status_d = ST_OK;
    unique case (s2_q.op)
      OP_UPDATE: begin
        s3_d.we = 1'b1;
        s3_d.word.matching = old_word.matching + CounterW'(s2_q.counts.matching);
        s3_d.word.passing = old_word.passing + CounterW'(s2_q.counts.passing);
        s3_d.word.not_passing = old_word.not_passing + CounterW'(s2_q.counts.not_passing);
        s3_d.word.passing_sdu = old_word.passing_sdu + CounterW'(s2_q.counts.passing_sdu);
        s3_d.word.not_passing_sdu =
            old_word.not_passing_sdu + CounterW'(s2_q.counts.not_passing_sdu);
        s3_d.word.red = old_word.red + CounterW'(s2_q.counts.red);
      end
      OP_CLEAR: begin
        s3_d.we   = 1'b1;
        s3_d.word = '0;
      end
      OP_READ: begin
        s3_d.we = read_single || read_double;
        if (read_double) begin
          status_d = ST_UE;
        end
      end
      default: begin
        s3_d.we = read_single || read_double;
      end
    endcase
  end

  // WRITE BACK AND RESPONSE

  logic rsp_valid_q;
  tbl_rsp_t rsp_q;
  logic corr_q;
  logic uncorr_q;
  logic ue_evt_q;
  ue_loc_t ue_loc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_q <= '0;
      s4_q <= '0;
      fwd_near_q <= 1'b0;
      fwd_far_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
      corr_q <= 1'b0;
      uncorr_q <= 1'b0;
      ue_evt_q <= 1'b0;
      ue_loc_q <= '0;
    end else begin
      s3_q <= s3_d;
      s4_q <= s3_q;
      fwd_near_q <= s3_d.valid && s3_d.we && s2_q.addr == s1_q.addr;
      fwd_far_q <= s3_q.valid && s3_q.we && s3_q.addr == s1_q.addr;
      corr_q <= read_single;
      uncorr_q <= read_double;
      ue_evt_q <= read_double && s2_q.op inside {OP_READ, OP_SCRUB};
      ue_loc_q.target <= (s2_q.op == OP_READ && s2_q.sdu) ? TargetSdu : TargetFrames;
      ue_loc_q.index <= CmdIndexW'(s2_q.addr);
      rsp_valid_q <= 1'b0;
      if (cmd_state_q == CMD_REPLY) begin
        rsp_valid_q  <= 1'b1;
        rsp_q.status <= reply_q;
        rsp_q.data   <= '0;
      end else if (s2_q.valid && s2_q.last && s2_q.op inside {OP_READ, OP_CLEAR}) begin
        rsp_valid_q  <= 1'b1;
        rsp_q.status <= status_d;
        rsp_q.data   <= '0;
        if (s2_q.op == OP_READ) begin
          rsp_q.data[HalfW] <= old_word.invalid;
          rsp_q.data[HalfW-1:0] <= s2_q.sdu ? old_word[2*HalfW-1:HalfW] : old_word[HalfW-1:0];
        end
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;
  assign ecc_corr_o = corr_q;
  assign ecc_uncorr_o = uncorr_q;
  assign ue_evt_valid_o = ue_evt_q;
  assign ue_evt_o = ue_loc_q;

  // ASSERTIONS

  `WG_ASSERT(NoReadWhileWriting_A, ram_req && !ram_we |-> !(s3_q.valid && s3_q.we))
  `WG_ASSERT(StageBufferFree_A, stage_new |-> !stage_valid_q || stage_take)
  `WG_ASSERT(SduHeld_A, sdu_valid_i && !sdu_ready_o |=> sdu_valid_i && $stable(sdu_i))
  `WG_ASSERT(OneResponse_A, rsp_valid_o |-> cmd_state_q inside {CMD_IDLE, CMD_WAIT})
  `WG_ASSERT(CommandLastInFlight_A, cmd_state_q == CMD_WAIT |-> !cmd_take)
  `WG_ASSERT(OneIssue_A, $onehot0({stage_take, sdu_take, cmd_take, scrub_take}))
  `WG_ASSERT(ForwardNear_A, fwd_near_q |-> s3_q.valid && s3_q.we && s3_q.addr == s2_q.addr)
  `WG_ASSERT(ForwardFar_A, fwd_far_q |-> s4_q.valid && s4_q.we && s4_q.addr == s2_q.addr)
  `WG_ASSERT(ForwardNearSeen_A,
             s2_q.valid && s3_q.valid && s3_q.we && s3_q.addr == s2_q.addr |-> fwd_near_q)
  `WG_ASSERT(ForwardFarSeen_A,
             s2_q.valid && s4_q.valid && s4_q.we && s4_q.addr == s2_q.addr |-> fwd_far_q)

`ifndef SYNTHESIS
  // The frame-end unit relies on this bound when it arbitrates its ports.
  logic [3:0] refused_q;  // cycles in a row that an offered update was refused

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= '0;
    end else if (sdu_valid_i && !sdu_ready_o && !init_q && refused_q != '1) begin
      refused_q <= refused_q + 1'b1;
    end else if (!(sdu_valid_i && !sdu_ready_o)) begin
      refused_q <= '0;
    end
  end

  `WG_ASSERT(SduRefusedBound_A, refused_q <= 4'(CountStall))
`endif

endmodule
