// Packet and byte counters of every ACL rule behind one read-modify-write pipeline.
module wg_rule_counters
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumCounters = build_cfg(Build).num_policers,
    localparam int unsigned NumEth = num_eth(Build)
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // CAN updates from the decision in t0 + LookupLat, always taken
    input logic dec_valid_i,
    // Only the port, the rule and the payload are read
    /* verilator lint_off UNUSEDSIGNAL */
    input decision_t dec_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Ethernet updates from the frame ends
    input logic cnt_valid_i,
    output logic cnt_ready_o,
    input cnt_update_t cnt_i,

    // Table 8 commands
    input logic cmd_valid_i,
    output logic cmd_ready_o,
    // View, target bits above 0 and data above the image are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input tbl_cmd_t cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic rsp_valid_o,
    output tbl_rsp_t rsp_o,

    input logic scrub_en_i,
    output logic init_done_o,
    output logic ecc_corr_o,
    output logic ecc_uncorr_o,
    output logic ue_evt_valid_o,
    output ue_loc_t ue_evt_o
);

  `include "wg_assert.svh"

  localparam int unsigned AddrW = (NumCounters > 1) ? $clog2(NumCounters) : 1;
  localparam int unsigned WordW = 2 * CounterW + 1;  // {invalid, bytes, packets}
  localparam int unsigned ScrubGap = 16;  // cycles between scrub reads
  localparam int unsigned FillW = CmdIndexW + 1;

  typedef struct packed {
    logic invalid;
    logic [CounterW-1:0] bytes;
    logic [CounterW-1:0] packets;
  } word_t;

  typedef enum logic [1:0] {
    OP_UPDATE = 2'd0,
    OP_READ   = 2'd1,
    OP_WRITE  = 2'd2,
    OP_SCRUB  = 2'd3
  } op_e;

  typedef struct packed {
    logic              valid;
    op_e               op;
    logic [AddrW-1:0]  addr;
    logic [BytesW-1:0] bytes;  // update
    logic              last;   // last item of a command, answers it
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
      if (32'(init_addr_q) == NumCounters - 1) begin
        init_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_q;

  // CAN UPDATE BUFFER
  // A CAN decision comes at most once a slot, and the pipeline takes an update every few cycles.

  logic can_valid_q;
  logic [AddrW-1:0] can_addr_q;
  logic [BytesW-1:0] can_bytes_q;
  logic can_new;
  logic can_take;

  assign can_new = dec_valid_i && dec_i.desc.rule_hit && (32'(dec_i.port) >= NumEth) &&
      (32'(dec_i.desc.rule) < NumCounters);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      can_valid_q <= 1'b0;
      can_addr_q  <= '0;
      can_bytes_q <= '0;
    end else if (can_new) begin
      can_valid_q <= 1'b1;
      can_addr_q  <= AddrW'(dec_i.desc.rule);
      can_bytes_q <= dec_i.can_bytes;
    end else if (can_take) begin
      can_valid_q <= 1'b0;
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
  word_t cmd_word_q;
  tbl_status_e reply_q;
  logic cmd_take;

  logic [FillW-1:0] fill_end;
  logic index_ok;
  logic fill_ok;

  assign fill_end = FillW'(cmd_i.index) + FillW'(cmd_i.count);
  assign index_ok = (cmd_i.target == '0) && (32'(cmd_i.index) < NumCounters);
  assign fill_ok = (cmd_i.target == '0) && (32'(fill_end) <= NumCounters);
  assign cmd_ready_o = (cmd_state_q == CMD_IDLE) && !init_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_state_q <= CMD_IDLE;
      cmd_op_q <= OP_READ;
      cmd_addr_q <= '0;
      cmd_left_q <= '0;
      cmd_word_q <= '0;
      reply_q <= ST_OK;
    end else begin
      unique case (cmd_state_q)
        CMD_IDLE: begin
          if (cmd_valid_i && cmd_ready_o) begin
            cmd_addr_q <= AddrW'(cmd_i.index);
            cmd_left_q <= FillW'(1);
            cmd_word_q.packets <= cmd_i.data[CounterW-1:0];
            cmd_word_q.bytes <= cmd_i.data[2*CounterW-1:CounterW];
            cmd_word_q.invalid <= 1'b0;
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
                cmd_op_q <= OP_WRITE;
                if (index_ok) begin
                  cmd_state_q <= CMD_ISSUE;
                end
              end
              TBL_FILL: begin
                cmd_op_q   <= OP_WRITE;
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

  assign scrub_due = scrub_en_i && (scrub_wait_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_addr_q <= '0;
      scrub_wait_q <= '0;
    end else if (scrub_take) begin
      scrub_addr_q <= (32'(scrub_addr_q) == NumCounters - 1) ? '0 : scrub_addr_q + 1'b1;
      scrub_wait_q <= '1;
    end else if (scrub_wait_q != '0) begin
      scrub_wait_q <= scrub_wait_q - 1'b1;
    end
  end

  // ISSUE
  // Traffic goes first, because its counts must land within the charge window. The single port
  // writes in the last stage, so no read starts in a cycle that writes.

  pipe_t  s0;
  pipe_t  s1_q;
  pipe_t  s2_q;
  write_t s3_q;
  write_t s4_q;
  logic   port_free;
  logic   eth_take;

  assign port_free = !init_q && !(s3_q.valid && s3_q.we);

  always_comb begin
    s0 = '0;
    can_take = 1'b0;
    eth_take = 1'b0;
    cmd_take = 1'b0;
    scrub_take = 1'b0;
    if (can_valid_q) begin
      can_take = port_free;
      s0.op = OP_UPDATE;
      s0.addr = can_addr_q;
      s0.bytes = can_bytes_q;
    end else if (cnt_valid_i) begin
      eth_take = port_free;
      s0.op = OP_UPDATE;
      s0.addr = AddrW'(cnt_i.rule);
      s0.bytes = cnt_i.bytes;
    end else if (cmd_state_q == CMD_ISSUE) begin
      cmd_take = port_free || (cmd_op_q == OP_WRITE && !init_q);
      s0.op = cmd_op_q;
      s0.addr = cmd_addr_q;
      s0.last = cmd_left_q == FillW'(1);
    end else if (scrub_due) begin
      scrub_take = port_free;
      s0.op = OP_SCRUB;
      s0.addr = scrub_addr_q;
    end
    s0.valid = can_take || eth_take || cmd_take || scrub_take;
  end

  // Updates of rules without a counter (formal build) are taken and dropped
  logic eth_in_range;

  assign eth_in_range = 32'(cnt_i.rule) < NumCounters;
  assign cnt_ready_o  = !can_valid_q && port_free;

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
    end else if (s0.valid && s0.op != OP_WRITE && !(eth_take && !eth_in_range)) begin
      ram_req = 1'b1;
    end
  end

  wg_ecc_ram #(
      .DataW(WordW),
      .Depth(NumCounters)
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
      s1_q.valid <= s0.valid && !(eth_take && !eth_in_range);
      s2_q <= s1_q;
    end
  end

  // MODIFY
  // The read missed the writes of the two items ahead, so their words are forwarded. The address
  // compares are made a stage early to keep them off the adder's path.

  logic forward;
  logic fwd_near_q;  // the item one ahead writes this counter
  logic fwd_far_q;  // the item two ahead wrote this counter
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
    read_single = s2_q.valid && s2_q.op != OP_WRITE && !forward && ram_single;
    read_double = s2_q.valid && s2_q.op != OP_WRITE && !forward && ram_double;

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
        s3_d.word.packets = old_word.packets + CounterW'(1);
        s3_d.word.bytes = old_word.bytes + CounterW'(s2_q.bytes);
      end
      OP_WRITE: begin
        s3_d.we   = 1'b1;
        s3_d.word = cmd_word_q;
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
      fwd_near_q <= s3_d.valid && s3_d.we && (s2_q.addr == s1_q.addr);
      fwd_far_q <= s3_q.valid && s3_q.we && (s3_q.addr == s1_q.addr);
      corr_q <= read_single;
      uncorr_q <= read_double;
      ue_evt_q <= read_double && s2_q.op inside {OP_READ, OP_SCRUB};
      ue_loc_q.target <= '0;
      ue_loc_q.index <= CmdIndexW'(s2_q.addr);
      rsp_valid_q <= 1'b0;
      if (cmd_state_q == CMD_REPLY) begin
        rsp_valid_q  <= 1'b1;
        rsp_q.status <= reply_q;
        rsp_q.data   <= '0;
      end else if (s2_q.valid && s2_q.last && s2_q.op inside {OP_READ, OP_WRITE}) begin
        rsp_valid_q  <= 1'b1;
        rsp_q.status <= status_d;
        rsp_q.data   <= '0;
        if (s2_q.op == OP_READ) begin
          rsp_q.data[WordW-1:0] <= s3_d.word;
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
  `WG_ASSERT(CanBufferFree_A, can_new |-> !can_valid_q || can_take)
  `WG_ASSERT(CountHeld_A, cnt_valid_i && !cnt_ready_o |=> cnt_valid_i && $stable(cnt_i))
  `WG_ASSERT(OneResponse_A, rsp_valid_o |-> cmd_state_q inside {CMD_IDLE, CMD_WAIT})
  `WG_ASSERT(CommandLastInFlight_A, cmd_state_q == CMD_WAIT |-> !(cmd_take))
  `WG_ASSERT(ForwardNear_A, fwd_near_q |-> s3_q.valid && s3_q.we && s3_q.addr == s2_q.addr)
  `WG_ASSERT(ForwardFar_A, fwd_far_q |-> s4_q.valid && s4_q.we && s4_q.addr == s2_q.addr)
  `WG_ASSERT(ForwardNearSeen_A,
             s2_q.valid && s3_q.valid && s3_q.we && s3_q.addr == s2_q.addr |-> fwd_near_q)
  `WG_ASSERT(ForwardFarSeen_A,
             s2_q.valid && s4_q.valid && s4_q.we && s4_q.addr == s2_q.addr |-> fwd_far_q)

`ifndef SYNTHESIS
  // The frame-end unit relies on this bound to keep its spill registers free.
  logic [3:0] refused_q;  // cycles in a row that an offered update was refused

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= '0;
    end else if (cnt_valid_i && !cnt_ready_o && !init_q && refused_q != '1) begin
      refused_q <= refused_q + 1'b1;
    end else if (!(cnt_valid_i && !cnt_ready_o)) begin
      refused_q <= '0;
    end
  end

  `WG_ASSERT(CountRefusedBound_A, refused_q <= 4'(CountStall))
`endif

endmodule
