// AXI4-Lite write channel and response of the host register file.
module wg_host_write_channel
  import wg_pkg::*;
  import wg_host_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic open_i,

    // AXI4-Lite write
    input  logic [15:0] s_axil_awaddr_i,
    input  logic        s_axil_awvalid_i,
    output logic        s_axil_awready_o,
    input  logic [31:0] s_axil_wdata_i,
    input  logic [ 3:0] s_axil_wstrb_i,
    input  logic        s_axil_wvalid_i,
    output logic        s_axil_wready_o,
    output logic [ 1:0] s_axil_bresp_o,
    output logic        s_axil_bvalid_o,
    input  logic        s_axil_bready_i,

    // Write in progress
    output logic        wr_request_o,
    output logic [15:0] wr_addr_o,
    output logic [31:0] wr_data_o,
    output logic [ 3:0] wr_strb_o,

    // Decision
    input logic wr_wait_i,
    input logic wr_error_i,
    input logic cmd_go_i,
    input logic cmd_go_done_i,
    input logic cmd_go_error_i
);

  `include "wg_assert.svh"

  // AW and W are taken independently. The write executes in the cycle the later one is taken,
  // so its effect shows in the next cycle; a held write executes from the holding registers.

  typedef enum logic [1:0] {
    WR_IDLE = 2'd0,
    WR_HOLD = 2'd1,
    WR_GO   = 2'd2,
    WR_RESP = 2'd3
  } wr_state_e;

  wr_state_e wr_state_q;
  logic aw_held_q;
  logic w_held_q;
  logic [15:0] aw_addr_q;
  logic [31:0] w_data_q;
  logic [3:0] w_strb_q;
  logic [1:0] bresp_q;

  logic aw_take;
  logic w_take;
  logic [15:0] wr_addr;
  logic [31:0] wr_data;
  logic [3:0] wr_strb;
  logic wr_request;
  logic wr_exec;

  assign s_axil_awready_o = open_i && wr_state_q == WR_IDLE && !aw_held_q;
  assign s_axil_wready_o = open_i && wr_state_q == WR_IDLE && !w_held_q;
  assign aw_take = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take = s_axil_wvalid_i && s_axil_wready_o;

  assign wr_addr = aw_held_q ? aw_addr_q : s_axil_awaddr_i;
  assign wr_data = w_held_q ? w_data_q : s_axil_wdata_i;
  assign wr_strb = w_held_q ? w_strb_q : s_axil_wstrb_i;

  assign wr_request = wr_state_q == WR_HOLD ||
      (wr_state_q == WR_IDLE && (aw_held_q || aw_take) && (w_held_q || w_take));
  assign wr_exec = wr_request && !wr_wait_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_state_q <= WR_IDLE;
      aw_held_q <= 1'b0;
      w_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_data_q <= '0;
      w_strb_q <= '0;
      bresp_q <= RespOkay;
    end else begin
      if (aw_take) begin
        aw_addr_q <= s_axil_awaddr_i;
      end
      if (w_take) begin
        w_data_q <= s_axil_wdata_i;
        w_strb_q <= s_axil_wstrb_i;
      end
      aw_held_q <= aw_held_q || aw_take;
      w_held_q  <= w_held_q || w_take;

      unique case (wr_state_q)
        WR_IDLE, WR_HOLD: begin
          if (wr_request && wr_wait_i) begin
            wr_state_q <= WR_HOLD;
          end else if (cmd_go_i) begin
            wr_state_q <= WR_GO;
          end else if (wr_exec) begin
            wr_state_q <= WR_RESP;
            bresp_q <= wr_error_i ? RespSlverr : RespOkay;
          end
        end
        WR_GO: begin
          if (cmd_go_done_i) begin
            wr_state_q <= WR_RESP;
            bresp_q <= cmd_go_error_i ? RespSlverr : RespOkay;
          end
        end
        WR_RESP: begin
          if (s_axil_bready_i) begin
            wr_state_q <= WR_IDLE;
            aw_held_q  <= 1'b0;
            w_held_q   <= 1'b0;
          end
        end
        default: wr_state_q <= WR_IDLE;
      endcase
    end
  end

  assign s_axil_bvalid_o = wr_state_q == WR_RESP;
  assign s_axil_bresp_o = bresp_q;
  assign wr_request_o = wr_request;
  assign wr_addr_o = wr_addr;
  assign wr_data_o = wr_data;
  assign wr_strb_o = wr_strb;

  // ASSERTIONS

  `WG_ASSERT(ClosedUntilOpen_A, !open_i |-> !s_axil_awready_o && !s_axil_wready_o)
  `WG_ASSERT(BvalidHeld_A, s_axil_bvalid_o && !s_axil_bready_i |=> s_axil_bvalid_o && $stable
                          (s_axil_bresp_o))
  `WG_ASSERT(GoOnlyOnRequest_A, cmd_go_i |-> wr_request && !wr_wait_i && !wr_error_i)
  `WG_ASSERT(HeldWriteWaits_A, wr_state_q == WR_HOLD |-> aw_held_q && w_held_q)

endmodule
