// The synthesized netlist of the small build, under the RTL name and parameter of wg_top.
module wg_top
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_SMALL,
    localparam int unsigned NumEth = num_eth(Build),
    localparam int unsigned NumCan = build_cfg(Build).num_can,
    localparam int unsigned NumPorts = num_ports(Build)
) (
    input logic clk_i,
    input logic rst_ni,

    // Ethernet header snoops
    input  logic [NumEth-1:0][63:0] eth_tdata_i,
    input  logic [NumEth-1:0][ 7:0] eth_tkeep_i,
    input  logic [NumEth-1:0]       eth_tlast_i,
    input  logic [NumEth-1:0]       eth_tvalid_i,
    output logic [NumEth-1:0]       eth_tready_o,

    // Frame-end sideband
    input logic [NumEth-1:0]       eth_fe_valid_i,
    input logic [NumEth-1:0][15:0] eth_fe_bytes_i,
    input logic [NumEth-1:0]       eth_fe_fcs_ok_i,

    // CAN records
    input  logic        [NumCan-1:0] can_valid_i,
    output logic        [NumCan-1:0] can_ready_o,
    input  can_fields_t [NumCan-1:0] can_rec_i,

    // Decisions
    output logic  [NumPorts-1:0] desc_valid_o,
    output desc_t [NumPorts-1:0] desc_o,

    // AXI4-Lite slave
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
    input  logic [15:0] s_axil_araddr_i,
    input  logic        s_axil_arvalid_i,
    output logic        s_axil_arready_o,
    output logic [31:0] s_axil_rdata_o,
    output logic [ 1:0] s_axil_rresp_o,
    output logic        s_axil_rvalid_o,
    input  logic        s_axil_rready_i,

    // AXI4 log master
    output logic [  3:0] m_axi_awid_o,
    output logic [ 63:0] m_axi_awaddr_o,
    output logic [  7:0] m_axi_awlen_o,
    output logic [  2:0] m_axi_awsize_o,
    output logic [  1:0] m_axi_awburst_o,
    output logic         m_axi_awvalid_o,
    input  logic         m_axi_awready_i,
    output logic [127:0] m_axi_wdata_o,
    output logic [ 15:0] m_axi_wstrb_o,
    output logic         m_axi_wlast_o,
    output logic         m_axi_wvalid_o,
    input  logic         m_axi_wready_i,
    input  logic [  3:0] m_axi_bid_i,
    input  logic [  1:0] m_axi_bresp_i,
    input  logic         m_axi_bvalid_i,
    output logic         m_axi_bready_o,

    output logic [NumIrq-1:0] irq_o
);

  // The netlist has fixed port widths
  if (Build != BUILD_SMALL) begin : gen_build_check
    $error("wg_top: this netlist is of the small build");
  end

  wg_top_gates u_gates (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .eth_tdata_i     (eth_tdata_i),
      .eth_tkeep_i     (eth_tkeep_i),
      .eth_tlast_i     (eth_tlast_i),
      .eth_tvalid_i    (eth_tvalid_i),
      .eth_tready_o    (eth_tready_o),
      .eth_fe_valid_i  (eth_fe_valid_i),
      .eth_fe_bytes_i  (eth_fe_bytes_i),
      .eth_fe_fcs_ok_i (eth_fe_fcs_ok_i),
      .can_valid_i     (can_valid_i),
      .can_ready_o     (can_ready_o),
      .can_rec_i       (can_rec_i),
      .desc_valid_o    (desc_valid_o),
      .desc_o          (desc_o),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (m_axi_bready_o),
      .irq_o           (irq_o)
  );

endmodule
