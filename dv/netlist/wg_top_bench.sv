// wg_top or its netlist, wired to the bench signals of wg_top_io and wg_axil_if.
module wg_top_bench
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_SMALL
) (
    wg_top_io  io,
    wg_axil_if axil
);

  // The netlist is of one build and has no parameter
`ifdef WG_NETLIST
  `define WG_TOP_DUT wg_top
`else
  `define WG_TOP_DUT wg_top #(.Build(Build))
`endif

  `WG_TOP_DUT u_dut (
      .clk_i           (io.clk_i),
      .rst_ni          (io.rst_ni),
      .eth_tdata_i     (io.eth_tdata),
      .eth_tkeep_i     (io.eth_tkeep),
      .eth_tlast_i     (io.eth_tlast),
      .eth_tvalid_i    (io.eth_tvalid),
      .eth_tready_o    (io.eth_tready),
      .eth_fe_valid_i  (io.fe_valid),
      .eth_fe_bytes_i  (io.fe_bytes),
      .eth_fe_fcs_ok_i (io.fe_fcs_ok),
      .can_valid_i     (io.can_valid),
      .can_ready_o     (io.can_ready),
      .can_rec_i       (io.can_rec),
      .desc_valid_o    (io.desc_valid),
      .desc_o          (io.desc),
      .end_valid_o     (io.end_valid),
      .end_discard_o   (io.end_discard),
      .s_axil_awaddr_i (axil.awaddr),
      .s_axil_awvalid_i(axil.awvalid),
      .s_axil_awready_o(axil.awready),
      .s_axil_wdata_i  (axil.wdata),
      .s_axil_wstrb_i  (axil.wstrb),
      .s_axil_wvalid_i (axil.wvalid),
      .s_axil_wready_o (axil.wready),
      .s_axil_bresp_o  (axil.bresp),
      .s_axil_bvalid_o (axil.bvalid),
      .s_axil_bready_i (1'b1),
      .s_axil_araddr_i (axil.araddr),
      .s_axil_arvalid_i(axil.arvalid),
      .s_axil_arready_o(axil.arready),
      .s_axil_rdata_o  (axil.rdata),
      .s_axil_rresp_o  (axil.rresp),
      .s_axil_rvalid_o (axil.rvalid),
      .s_axil_rready_i (1'b1),
      .m_axi_awid_o    (io.m_awid),
      .m_axi_awaddr_o  (io.m_awaddr),
      .m_axi_awlen_o   (io.m_awlen),
      .m_axi_awsize_o  (io.m_awsize),
      .m_axi_awburst_o (io.m_awburst),
      .m_axi_awvalid_o (io.m_awvalid),
      .m_axi_awready_i (io.m_awready),
      .m_axi_wdata_o   (io.m_wdata),
      .m_axi_wstrb_o   (io.m_wstrb),
      .m_axi_wlast_o   (io.m_wlast),
      .m_axi_wvalid_o  (io.m_wvalid),
      .m_axi_wready_i  (io.m_wready),
      .m_axi_bid_i     (io.m_bid),
      .m_axi_bresp_i   (io.m_bresp),
      .m_axi_bvalid_i  (io.m_bvalid),
      .m_axi_bready_o  (io.m_bready),
      .irq_o           (io.irq)
  );

`ifdef WG_NETLIST
  // A netlist of another build would connect with its ports cut or padded
  initial begin
    if ($bits(u_dut.desc_o) != $bits(io.desc) || $bits(u_dut.can_rec_i) != $bits(io.can_rec)) begin
      $display("TEST FAILED: the netlist is not of build %s", Build.name());
      $finish;
    end
  end
`endif

endmodule
