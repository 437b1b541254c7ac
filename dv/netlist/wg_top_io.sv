// Bench side of the ports of wg_top, idle until a bench drives them.
interface wg_top_io
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_SMALL,
    localparam int unsigned NumEth = num_eth(Build),
    localparam int unsigned NumCan = build_cfg(Build).num_can,
    localparam int unsigned NumPorts = num_ports(Build)
) (
    input logic clk_i,
    input logic rst_ni
);

  // ETHERNET AND FRAME END
  logic        [  NumEth-1:0][63:0] eth_tdata = '0;
  logic        [  NumEth-1:0][ 7:0] eth_tkeep = '0;
  logic        [  NumEth-1:0]       eth_tlast = '0;
  logic        [  NumEth-1:0]       eth_tvalid = '0;
  logic        [  NumEth-1:0]       eth_tready;
  logic        [  NumEth-1:0]       fe_valid = '0;
  logic        [  NumEth-1:0][15:0] fe_bytes = '0;
  logic        [  NumEth-1:0]       fe_fcs_ok = '0;

  // CAN
  logic        [  NumCan-1:0]       can_valid = '0;
  logic        [  NumCan-1:0]       can_ready;
  can_fields_t [  NumCan-1:0]       can_rec = '0;

  // DECISIONS
  logic        [NumPorts-1:0]       desc_valid;
  desc_t       [NumPorts-1:0]       desc;

  // END VERDICTS
  logic        [  NumEth-1:0]       end_valid;
  logic        [  NumEth-1:0]       end_discard;

  // LOG MASTER
  // The bus takes every address and data beat at once and sends no response
  logic        [         3:0]       m_awid;
  logic        [        63:0]       m_awaddr;
  logic        [         7:0]       m_awlen;
  logic        [         2:0]       m_awsize;
  logic        [         1:0]       m_awburst;
  logic                             m_awvalid;
  logic                             m_awready = 1'b1;
  logic        [       127:0]       m_wdata;
  logic        [        15:0]       m_wstrb;
  logic                             m_wlast;
  logic                             m_wvalid;
  logic                             m_wready = 1'b1;
  logic        [         3:0]       m_bid = '0;
  logic        [         1:0]       m_bresp = '0;
  logic                             m_bvalid = 1'b0;
  logic                             m_bready;

  logic        [  NumIrq-1:0]       irq;

endinterface
