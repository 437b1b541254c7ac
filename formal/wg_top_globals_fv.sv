// Proof harness of the globals of the active view and of the old view through DRAIN in wg_top.
module wg_top_globals_fv
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_FORMAL,
    localparam int unsigned NumEth = num_eth(Build),
    localparam int unsigned NumCan = build_cfg(Build).num_can,
    localparam int unsigned NumPorts = num_ports(Build)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumEth-1:0][63:0] eth_tdata_i,
    input logic [NumEth-1:0][7:0] eth_tkeep_i,
    input logic [NumEth-1:0] eth_tlast_i,
    input logic [NumEth-1:0] eth_tvalid_i,
    input logic [NumEth-1:0] eth_fe_valid_i,
    input logic [NumEth-1:0][15:0] eth_fe_bytes_i,
    input logic [NumEth-1:0] eth_fe_fcs_ok_i,
    input logic [NumCan-1:0] can_valid_i,
    input can_fields_t [NumCan-1:0] can_rec_i,
    input logic [15:0] s_axil_awaddr_i,
    input logic s_axil_awvalid_i,
    input logic [31:0] s_axil_wdata_i,
    input logic [3:0] s_axil_wstrb_i,
    input logic s_axil_wvalid_i,
    input logic s_axil_bready_i,
    input logic [15:0] s_axil_araddr_i,
    input logic s_axil_arvalid_i,
    input logic s_axil_rready_i,
    input logic m_axi_awready_i,
    input logic m_axi_wready_i,
    input logic [3:0] m_axi_bid_i,
    input logic [1:0] m_axi_bresp_i,
    input logic m_axi_bvalid_i
);

  localparam int unsigned AgeW = $clog2(DrainCycles + 1);

  // DESIGN

  `include "wg_top_fv_dut.svh"

  // TOP-LEVEL NETS

  logic rst_n;
  logic epoch;
  epoch_state_e state;
  globals_t [1:0] globals;

  assign rst_n   = u_dut.rst_n;
  assign epoch   = u_dut.epoch;
  assign state   = u_dut.epoch_state;
  assign globals = u_dut.globals;

  // HISTORY

  logic started_q;
  logic epoch_q;
  globals_t [1:0] globals_q;
  logic flipped_q;  // a flip since reset
  logic [AgeW-1:0] age_q;  // cycles since the last flip, saturating
  logic flip;
  logic [AgeW-1:0] age;

  assign flip = started_q && epoch != epoch_q;
  assign age  = flip ? '0 : age_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      epoch_q <= 1'b0;
      globals_q <= '0;
      flipped_q <= 1'b0;
      age_q <= '0;
    end else begin
      started_q <= 1'b1;
      epoch_q <= epoch;
      globals_q <= globals;
      flipped_q <= flipped_q || flip;
      age_q <= (age >= AgeW'(DrainCycles)) ? AgeW'(DrainCycles) : age + 1'b1;
    end
  end

  // CHECKS

  logic active_ok;
  logic old_ok;
  logic drain_ok;
  logic counter_ok;

  // The active bank holds while the epoch holds, and the old bank through DRAIN
  assign active_ok = !started_q || flip || globals[epoch] == globals_q[epoch];
  assign old_ok = !started_q || state != EPOCH_DRAIN || globals[!epoch] == globals_q[!epoch];

  // DRAIN follows every flip for DrainCycles cycles
  assign drain_ok = !(flip || (flipped_q && age < AgeW'(DrainCycles))) || state == EPOCH_DRAIN;
  assign counter_ok = age_q <= AgeW'(DrainCycles) && (started_q || !flipped_q) &&
      (state != EPOCH_DRAIN || ((flipped_q || flip) && age < AgeW'(DrainCycles) &&
                                32'(u_dut.u_epoch_ctrl.drain_q) == DrainCycles - 1 - 32'(age)));

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    // Reset may come in any cycle
    assume (!init_q || !rst_ni);
    if (rst_n) begin
      assert (active_ok);
      assert (old_ok);
      assert (drain_ok);
      assert (counter_ok);
      cover (started_q && globals[!epoch] != globals_q[!epoch]);
    end
  end
`endif

endmodule
