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

  `include "wg_top_fv_dut.svh"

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
