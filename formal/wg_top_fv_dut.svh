  logic [NumEth-1:0] eth_tready;
  logic [NumCan-1:0] can_ready;
  logic [NumPorts-1:0] desc_valid;
  desc_t [NumPorts-1:0] desc;
  logic s_axil_awready;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic [3:0] m_axi_awid;
  logic [63:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awvalid;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic [NumIrq-1:0] irq;

  wg_top #(
      .Build(Build)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .eth_tdata_i     (eth_tdata_i),
      .eth_tkeep_i     (eth_tkeep_i),
      .eth_tlast_i     (eth_tlast_i),
      .eth_tvalid_i    (eth_tvalid_i),
      .eth_tready_o    (eth_tready),
      .eth_fe_valid_i  (eth_fe_valid_i),
      .eth_fe_bytes_i  (eth_fe_bytes_i),
      .eth_fe_fcs_ok_i (eth_fe_fcs_ok_i),
      .can_valid_i     (can_valid_i),
      .can_ready_o     (can_ready),
      .can_rec_i       (can_rec_i),
      .desc_valid_o    (desc_valid),
      .desc_o          (desc),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready),
      .s_axil_bresp_o  (s_axil_bresp),
      .s_axil_bvalid_o (s_axil_bvalid),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready),
      .s_axil_rdata_o  (s_axil_rdata),
      .s_axil_rresp_o  (s_axil_rresp),
      .s_axil_rvalid_o (s_axil_rvalid),
      .s_axil_rready_i (s_axil_rready_i),
      .m_axi_awid_o    (m_axi_awid),
      .m_axi_awaddr_o  (m_axi_awaddr),
      .m_axi_awlen_o   (m_axi_awlen),
      .m_axi_awsize_o  (m_axi_awsize),
      .m_axi_awburst_o (m_axi_awburst),
      .m_axi_awvalid_o (m_axi_awvalid),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_wdata_o   (m_axi_wdata),
      .m_axi_wstrb_o   (m_axi_wstrb),
      .m_axi_wlast_o   (m_axi_wlast),
      .m_axi_wvalid_o  (m_axi_wvalid),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (m_axi_bready),
      .irq_o           (irq)
  );
