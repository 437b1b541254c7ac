// Proof harness of the path from each header completion to its release entry and key in wg_top.
module wg_top_header_fv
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

  localparam int unsigned KeyLatMax = (ParserLat > CanKeyLat) ? ParserLat : CanKeyLat;

  // DESIGN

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

  // TOP-LEVEL NETS

  logic rst_n;
  logic open;
  logic [NumPorts-1:0] hdr_done;
  logic [NumPorts-1:0] alloc_ok;
  logic [NumPorts-1:0][HandleW-1:0] alloc_handle;
  logic [NumPorts-1:0] lost;
  logic [NumPorts-1:0] req_valid;
  lookup_req_t [NumPorts-1:0] req;
  logic [NumPorts-1:0] overflow;
  logic [NumPorts-1:0] push;
  logic [NumPorts-1:0] entry;

  assign rst_n = u_dut.rst_n;
  assign open = u_dut.open;
  assign hdr_done = u_dut.hdr_done;
  assign alloc_ok = u_dut.alloc_ok;
  assign alloc_handle = u_dut.alloc_handle;
  assign lost = u_dut.lost;
  assign req_valid = u_dut.req_valid;
  assign req = u_dut.req;
  assign overflow = u_dut.keyq_ovf;
  assign push = u_dut.u_calendar.push;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_entry
    assign entry[p] = u_dut.u_release.gen_port[p].u_queue.alloc;
  end

  // ALLOCATION HISTORY
  // Stage k holds the allocations made k + 1 cycles ago, with their handles.

  logic [KeyLatMax-1:0][NumPorts-1:0] taken_q;
  logic [KeyLatMax-1:0][NumPorts-1:0][HandleW-1:0] handle_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      taken_q  <= '0;
      handle_q <= '0;
    end else begin
      taken_q  <= {taken_q[KeyLatMax-2:0], hdr_done & alloc_ok};
      handle_q <= {handle_q[KeyLatMax-2:0], alloc_handle};
    end
  end

  // CHECKS

  logic [NumPorts-1:0] done_ok;  // a header completes only while open
  logic [NumPorts-1:0] entry_ok;  // an entry or a lost header, never both
  logic [NumPorts-1:0] key_ok;  // the key of each entry, once, with its handle
  logic [NumPorts-1:0] queue_ok;  // each key queued or dropped as an overflow

  for (genvar p = 0; p < NumPorts; p++) begin : gen_check
    localparam int unsigned KeyLat = (p < NumEth) ? ParserLat : CanKeyLat;

    assign done_ok[p] = !hdr_done[p] || open;
    assign entry_ok[p] = entry[p] == (hdr_done[p] && alloc_ok[p]) &&
        lost[p] == (hdr_done[p] && !alloc_ok[p]);
    assign key_ok[p] = req_valid[p] == taken_q[KeyLat-1][p] &&
        (!req_valid[p] || (req[p].handle == handle_q[KeyLat-1][p] && 32'(req[p].port) == p));
    assign queue_ok[p] = !req_valid[p] || (push[p] != overflow[p]);
  end

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    // Reset may come in any cycle
    assume (!init_q || !rst_ni);
    if (rst_n) begin
      assert (done_ok == '1);
      assert (entry_ok == '1);
      assert (key_ok == '1);
      assert (queue_ok == '1);
      cover (lost[0] && entry[1]);
      cover (overflow[NumPorts-1]);
      cover (overflow[0] && req_valid[1]);
    end
  end

`endif

endmodule
