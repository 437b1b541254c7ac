// Restart engine of the gate records: cycle position, list walk and record fill.
module wg_gate_restart
  import wg_pkg::*;
  import wg_gate_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumGates = build_cfg(Build).num_gates,
    localparam int unsigned ListSize = build_cfg(Build).gate_list,
    localparam int unsigned NumRecords = 2 * NumGates,
    localparam int unsigned RecordW = $clog2(NumRecords),
    localparam int unsigned EntryIdxW = $clog2(ListSize),
    localparam int unsigned ListAddrW = RecordW + EntryIdxW
) (
    input  logic                          clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          run_i,
    input  logic         [     TimeW-1:0] time_i,
    input  logic         [NumRecords-1:0] pending_i,
    input  logic         [NumRecords-1:0] touched_i,
    input  logic                          hold_valid_i,
    input  logic                          hold_view_i,
    output logic                          take_valid_o,
    output logic         [   RecordW-1:0] take_record_o,
    // Configuration RAM, whose flag bits are kept in flops elsewhere
    output logic                          cfg_req_o,
    output logic         [   RecordW-1:0] cfg_addr_o,
    input  logic                          cfg_grant_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  gate_cfg_t                     cfg_rdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          cfg_double_i,
    // List RAM
    output logic                          list_req_o,
    output logic         [ ListAddrW-1:0] list_addr_o,
    input  logic                          list_grant_i,
    input  gate_entry_t                   list_rdata_i,
    input  logic                          list_double_i,
    // Record
    output logic                          fill_valid_o,
    output logic         [   RecordW-1:0] fill_record_o,
    output gate_record_t                  fill_o,
    output logic                          drop_valid_o,
    output logic         [   RecordW-1:0] drop_record_o
);

  `include "wg_assert.svh"

  typedef enum logic [3:0] {
    RS_IDLE,
    RS_CONFIG,
    RS_CONFIG_WAIT,
    RS_CONFIG_DATA,
    RS_LIST,
    RS_POSITION,
    RS_DIVIDE,
    RS_WALK,
    RS_START,
    RS_AROUND,
    RS_STOP,
    RS_WRITE
  } restart_state_e;

  // PICK

  // Records of a bank that a command is writing wait for its end.

  logic [NumRecords-1:0] grant;
  logic [NumRecords-1:0] ready;
  logic idle;

  for (genvar r = 0; r < NumRecords; r++) begin : gen_ready
    assign ready[r] = pending_i[r] && !(hold_valid_i && hold_view_i == 1'(r >= NumGates));
  end

  wg_rr_arbiter #(
      .Width(NumRecords)
  ) u_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (ready),
      .enable_i(idle),
      .grant_o (grant)
  );

  always_comb begin
    take_record_o = '0;
    for (int unsigned r = 0; r < NumRecords; r++) begin
      if (grant[r]) begin
        take_record_o |= RecordW'(r);
      end
    end
  end

  assign take_valid_o = grant != '0;

  // SEQUENCE

  restart_state_e state_q;
  restart_state_e state_d;
  logic [RecordW-1:0] record_q;
  logic [TimeW-1:0] base_q;
  logic initial_open_q;
  logic [LengthW-1:0] length_q;
  gate_entry_t list_q[ListSize];
  logic [LengthW-1:0] issue_q;
  logic [LengthW-1:0] recv_q;
  logic list_wait_q;
  logic list_data_q;
  logic [CycleSumW-1:0] sum_q;
  logic bad_q;
  logic [TimeW-1:0] now_q;
  logic [CycleSumW-1:0] rem_q;
  logic [GateEntryW-1:0] pos_q;
  logic first_cycle_q;
  logic prev_initial_q;
  logic [EntryIdxW-1:0] prev_pos_q;
  logic [GateEntryW-1:0] next_pos_q;
  logic [TimeW-1:0] prev_start_q;
  logic [TimeW-1:0] cur_start_q;
  logic [TimeW-1:0] next_start_q;
  logic [TimeW-1:0] stop_q;
  logic endless_q;
  logic before_q;

  logic abort;
  logic list_issue;
  logic [TimeW:0] since;
  logic [CycleSumW:0] walk_step;
  logic [EntryIdxW-1:0] pos_before;
  logic [GateEntryW-1:0] pos_after;
  logic div_start;
  logic div_busy;
  logic div_done;
  logic [CycleSumW-1:0] div_remainder;
  logic div_quotient_zero;

  assign idle = run_i && state_q == RS_IDLE;
  assign abort = !(state_q inside {RS_IDLE, RS_WRITE}) && touched_i[record_q];
  assign list_issue = state_q == RS_LIST && issue_q < length_q && list_grant_i;
  assign since = {1'b0, time_i} - {1'b0, base_q};
  assign walk_step = {1'b0, rem_q} - (CycleSumW + 1)'(list_q[pos_q[EntryIdxW-1:0]].interval);
  assign pos_before = (pos_q == '0) ? EntryIdxW'(length_q - 1'b1) : EntryIdxW'(pos_q - 1'b1);
  assign pos_after = (LengthW'(pos_q) + 1'b1 == length_q) ? '0 : pos_q + 1'b1;
  assign div_start = state_q == RS_POSITION && !abort && !since[TimeW] && !bad_q;

  always_comb begin
    state_d = state_q;
    drop_valid_o = 1'b0;
    fill_valid_o = 1'b0;
    if (abort) begin
      drop_valid_o = 1'b1;
      state_d = RS_IDLE;
    end else begin
      unique case (state_q)
        RS_IDLE: begin
          if (take_valid_o) begin
            state_d = RS_CONFIG;
          end
        end

        RS_CONFIG: begin
          if (cfg_grant_i) begin
            state_d = RS_CONFIG_WAIT;
          end
        end

        RS_CONFIG_WAIT: state_d = RS_CONFIG_DATA;

        RS_CONFIG_DATA: begin
          if (cfg_double_i || 32'(cfg_rdata_i.length) > ListSize) begin
            drop_valid_o = 1'b1;
            state_d = RS_IDLE;
          end else if (cfg_rdata_i.length == '0) begin
            state_d = RS_WRITE;
          end else begin
            state_d = RS_LIST;
          end
        end

        RS_LIST: begin
          if (recv_q == length_q) begin
            state_d = RS_POSITION;
          end
        end

        // A list with an uncorrectable or short entry keeps the record restarting
        RS_POSITION: begin
          if (bad_q) begin
            drop_valid_o = 1'b1;
            state_d = RS_IDLE;
          end else if (since[TimeW]) begin
            state_d = RS_STOP;
          end else begin
            state_d = RS_DIVIDE;
          end
        end

        RS_DIVIDE: begin
          if (div_done) begin
            state_d = RS_WALK;
          end
        end

        RS_WALK: begin
          if (walk_step[CycleSumW]) begin
            state_d = RS_START;
          end
        end

        RS_START: state_d = RS_AROUND;

        RS_AROUND: state_d = RS_STOP;

        RS_STOP: state_d = RS_WRITE;

        RS_WRITE: begin
          fill_valid_o = 1'b1;
          state_d = RS_IDLE;
        end

        default: state_d = RS_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RS_IDLE;
      record_q <= '0;
      base_q <= '0;
      initial_open_q <= 1'b0;
      length_q <= '0;
      issue_q <= '0;
      recv_q <= '0;
      list_wait_q <= 1'b0;
      list_data_q <= 1'b0;
      sum_q <= '0;
      bad_q <= 1'b0;
      now_q <= '0;
      rem_q <= '0;
      pos_q <= '0;
      first_cycle_q <= 1'b0;
      prev_initial_q <= 1'b0;
      prev_pos_q <= '0;
      next_pos_q <= '0;
      prev_start_q <= '0;
      cur_start_q <= '0;
      next_start_q <= '0;
      stop_q <= '0;
      endless_q <= 1'b0;
      before_q <= 1'b0;
    end else begin
      state_q <= state_d;
      list_wait_q <= list_issue && !abort;
      list_data_q <= list_wait_q && !abort;

      unique case (state_q)
        RS_IDLE: begin
          record_q <= take_record_o;
        end

        RS_CONFIG_DATA: begin
          base_q <= cfg_rdata_i.base;
          initial_open_q <= cfg_rdata_i.initial_open;
          length_q <= cfg_rdata_i.length;
          issue_q <= '0;
          recv_q <= '0;
          sum_q <= '0;
          bad_q <= 1'b0;
          endless_q <= cfg_rdata_i.length == '0;
          before_q <= 1'b0;
          prev_start_q <= '0;
          cur_start_q <= '0;
          next_start_q <= '0;
          stop_q <= '0;
          next_pos_q <= '0;
        end

        RS_LIST: begin
          if (list_issue) begin
            issue_q <= issue_q + 1'b1;
          end
          if (list_data_q) begin
            recv_q <= recv_q + 1'b1;
            sum_q  <= sum_q + CycleSumW'(list_rdata_i.interval);
            if (list_double_i || list_rdata_i.interval < IntervalW'(GateMinNs)) begin
              bad_q <= 1'b1;
            end
          end
        end

        // Before the base time: the initial state until base, then entry 0
        RS_POSITION: begin
          now_q <= time_i;
          before_q <= since[TimeW];
          prev_initial_q <= 1'b1;
          pos_q <= '0;
          next_pos_q <= '0;
          prev_start_q <= '0;
          cur_start_q <= '0;
          next_start_q <= base_q;
        end

        RS_DIVIDE: begin
          rem_q <= div_remainder;
          first_cycle_q <= div_quotient_zero;
          pos_q <= '0;
        end

        RS_WALK: begin
          if (!walk_step[CycleSumW]) begin
            rem_q <= walk_step[CycleSumW-1:0];
            pos_q <= pos_q + 1'b1;
          end
        end

        RS_START: begin
          cur_start_q <= now_q - TimeW'(rem_q);
          prev_initial_q <= pos_q == '0 && first_cycle_q;
          prev_pos_q <= pos_before;
          next_pos_q <= pos_after;
        end

        RS_AROUND: begin
          prev_start_q <= prev_initial_q ? '0 : cur_start_q - TimeW'(list_q[prev_pos_q].interval);
          next_start_q <= cur_start_q + TimeW'(list_q[pos_q[EntryIdxW-1:0]].interval);
        end

        RS_STOP: begin
          stop_q <= interval_end(next_start_q, list_q[next_pos_q[EntryIdxW-1:0]].interval);
        end

        default: ;
      endcase
    end
  end

  // Buffered list, read again by the walk and the fill
  always_ff @(posedge clk_i) begin
    if (state_q == RS_LIST && list_data_q) begin
      list_q[recv_q[EntryIdxW-1:0]] <= list_rdata_i;
    end
  end

  // DIVIDER

  wg_gate_divider #(
      .DividendW(TimeW),
      .DivisorW (CycleSumW)
  ) u_divider (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (div_start),
      .abort_i        (abort),
      .dividend_i     (since[TimeW-1:0]),
      .divisor_i      (sum_q),
      .busy_o         (div_busy),
      .done_o         (div_done),
      .remainder_o    (div_remainder),
      .quotient_zero_o(div_quotient_zero)
  );

  // RAM REQUESTS

  assign cfg_req_o   = state_q == RS_CONFIG;
  assign cfg_addr_o  = record_q;
  assign list_req_o  = state_q == RS_LIST && issue_q < length_q;
  assign list_addr_o = {record_q, issue_q[EntryIdxW-1:0]};

  // RECORD

  always_comb begin
    fill_o = '0;
    fill_o.endless = endless_q;
    fill_o.length = length_q;
    fill_o.next_entry = next_pos_q;
    fill_o.prev_start = prev_start_q;
    fill_o.cur_start = cur_start_q;
    fill_o.next_start = next_start_q;
    fill_o.stop = stop_q;
    if (endless_q) begin
      fill_o.prev = initial_phase(initial_open_q);
      fill_o.cur  = initial_phase(initial_open_q);
      fill_o.next = initial_phase(initial_open_q);
    end else begin
      fill_o.prev = prev_initial_q ? initial_phase(initial_open_q) :
          entry_phase(list_q[prev_pos_q]);
      fill_o.cur = before_q ? initial_phase(initial_open_q) :
          entry_phase(list_q[pos_q[EntryIdxW-1:0]]);
      fill_o.next = entry_phase(list_q[next_pos_q[EntryIdxW-1:0]]);
    end
  end

  assign fill_record_o = record_q;
  assign drop_record_o = record_q;

  // ASSERTIONS

  `WG_ASSERT(WalkInList_A, state_q == RS_WALK |-> LengthW'(pos_q) < length_q)
  `WG_ASSERT(DividerOwned_A, div_busy |-> state_q == RS_DIVIDE)
  `WG_ASSERT(ListDataExpected_A, list_data_q |-> state_q == RS_LIST && recv_q < issue_q)
  `WG_ASSERT(OneTake_A, take_valid_o |-> state_q == RS_IDLE)

endmodule
