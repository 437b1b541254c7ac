// Host test lookup: request image, launch into a spare slot and result capture.
module wg_host_test
  import wg_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Register access
    input  logic        wr_valid_i,
    input  logic [15:0] wr_addr_i,
    input  logic [31:0] wr_data_i,
    input  logic [15:0] rd_addr_i,
    output logic [31:0] rd_data_o,

    // TEST_GO
    input  logic go_i,
    output logic busy_o,
    output logic done_irq_o,

    // Calendar
    output logic        test_valid_o,
    output lookup_req_t test_req_o,
    output logic        test_view_o,
    input  logic        test_take_i,

    // Resolve
    input logic  result_valid_i,
    input desc_t result_i
);

  `include "wg_assert.svh"

  localparam int unsigned ReqBits = $bits(lookup_req_t);
  localparam int unsigned ReqWords = (ReqBits + 31) / 32;
  localparam int unsigned ResultWords = ($bits(desc_t) + 31) / 32;
  localparam logic [15:0] AddrReq = 16'h0500;
  localparam logic [15:0] AddrView = 16'h0580;
  localparam logic [15:0] AddrStatus = 16'h0588;
  localparam logic [15:0] AddrResult = 16'h0590;
  localparam logic [15:0] ReqMask = 16'hFF80;
  localparam logic [15:0] ResultMask = 16'hFFF0;

  logic [ReqWords*32-1:0] image_q;
  logic view_q;
  lookup_req_t run_req_q;
  logic run_view_q;
  logic busy_q;
  logic waiting_take_q;
  logic done_q;
  logic [ResultWords*32-1:0] result_q;

  logic [4:0] wr_word;
  logic [4:0] rd_word;
  assign wr_word = wr_addr_i[6:2];
  assign rd_word = rd_addr_i[6:2];

  // Bits above the request read back as zero
  function automatic logic [31:0] word_mask(int unsigned word);
    logic [ReqWords*32-1:0] ones;
    ones = '0;
    ones[ReqBits-1:0] = '1;
    return ones[word*32+:32];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      image_q <= '0;
      view_q  <= 1'b0;
    end else if (wr_valid_i) begin
      if ((wr_addr_i & ReqMask) == AddrReq && 32'(wr_word) < ReqWords) begin
        image_q[wr_word*32+:32] <= wr_data_i & word_mask(32'(wr_word));
      end
      if (wr_addr_i == AddrView) begin
        view_q <= wr_data_i[0];
      end
    end
  end

  // LAUNCH AND RESULT

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_req_q <= '0;
      run_view_q <= 1'b0;
      busy_q <= 1'b0;
      waiting_take_q <= 1'b0;
      done_q <= 1'b0;
      result_q <= '0;
    end else begin
      if (go_i) begin
        run_req_q <= lookup_req_t'(image_q[ReqBits-1:0]);
        run_view_q <= view_q;
        busy_q <= 1'b1;
        waiting_take_q <= 1'b1;
        done_q <= 1'b0;
      end
      if (test_take_i) begin
        waiting_take_q <= 1'b0;
      end
      if (result_valid_i && busy_q && !waiting_take_q) begin
        busy_q   <= 1'b0;
        done_q   <= 1'b1;
        result_q <= (ResultWords * 32)'(result_i);
      end
    end
  end

  assign busy_o = busy_q;
  assign done_irq_o = result_valid_i && busy_q && !waiting_take_q;
  assign test_valid_o = waiting_take_q;
  assign test_req_o = run_req_q;
  assign test_view_o = run_view_q;

  // READ

  always_comb begin
    rd_data_o = '0;
    if ((rd_addr_i & ReqMask) == AddrReq && 32'(rd_word) < ReqWords) begin
      rd_data_o = image_q[rd_word*32+:32];
    end else if (rd_addr_i == AddrView) begin
      rd_data_o = 32'(view_q);
    end else if (rd_addr_i == AddrStatus) begin
      rd_data_o = {30'd0, done_q, busy_q};
    end else if ((rd_addr_i & ResultMask) == AddrResult && 32'(rd_addr_i[3:2]) < ResultWords) begin
      rd_data_o = result_q[rd_addr_i[3:2]*32+:32];
    end
  end

  // ASSERTIONS

  `WG_ASSERT(GoOnlyWhenFree_A, go_i |-> !busy_q)
  `WG_ASSERT(TakeOnlyWhenOffered_A, test_take_i |-> waiting_take_q)
  `WG_ASSERT(ResultOnlyWhenRunning_A, result_valid_i |-> busy_q && !waiting_take_q)

endmodule
