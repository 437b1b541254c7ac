// Per-epoch globals in two banks; the host reads and writes the shadow bank.
module wg_host_globals
  import wg_pkg::*;
#(
    parameter int unsigned NumEth = MaxEth
) (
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

    input logic epoch_i,
    input logic copy_i,   // active bank into the shadow bank

    output globals_t [1:0] globals_o,

    // Checksum of the shadow bank
    input  logic            walk_start_i,
    output logic            walk_done_o,
    output logic [CrcW-1:0] walk_crc_o
);

  `include "wg_assert.svh"

  localparam logic [15:0] AddrDefaultAction = 16'h0300;
  localparam logic [15:0] AddrDefaultEgress = 16'h0304;
  localparam logic [15:0] AddrDefaultInfo = 16'h0308;
  localparam logic [15:0] AddrSafeAction = 16'h030C;
  localparam logic [15:0] AddrSafeEgress = 16'h0310;
  localparam logic [15:0] AddrSafeInfo = 16'h0314;
  localparam logic [15:0] AddrMacLow = 16'h0318;
  localparam logic [15:0] AddrMacHigh = 16'h031C;
  localparam logic [15:0] AddrStreamMethod = 16'h0320;
  localparam int unsigned MacHighW = 16;
  localparam int unsigned InfoW = TunnelW + QueueW;
  localparam int unsigned MethodW = 2 * MaxEth;
  // Methods of ports at or above NumEth read 0
  localparam logic [MethodW-1:0] MethodMask = MethodW'((64'd1 << (2 * NumEth)) - 1);

  if (NumEth > MaxEth) begin : gen_bad_eth
    $error("wg_host_globals: more Ethernet ports than stream methods");
  end

  globals_t [1:0] bank_q;
  globals_t shadow_d;
  globals_t shadow;
  logic [31:0] mac_low_q;  // held until the high word commits

  globals_t active;

  assign shadow = bank_q[!epoch_i];
  assign active = bank_q[epoch_i];

  always_comb begin
    shadow_d = shadow;
    if (copy_i) begin
      shadow_d = bank_q[epoch_i];
    end else if (wr_valid_i) begin
      unique case (wr_addr_i)
        AddrDefaultAction: shadow_d.default_action = action_t'(wr_data_i);
        AddrDefaultEgress: shadow_d.default_route.egress = wr_data_i;
        AddrDefaultInfo:
        {shadow_d.default_route.queue, shadow_d.default_route.tunnel} = wr_data_i[InfoW-1:0];
        AddrSafeAction: shadow_d.safe_action = action_t'(wr_data_i);
        AddrSafeEgress: shadow_d.safe_route.egress = wr_data_i;
        AddrSafeInfo:
        {shadow_d.safe_route.queue, shadow_d.safe_route.tunnel} = wr_data_i[InfoW-1:0];
        AddrMacHigh: shadow_d.router_mac = {wr_data_i[MacHighW-1:0], mac_low_q};
        AddrStreamMethod: shadow_d.stream_method = wr_data_i[MethodW-1:0] & MethodMask;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= '0;
      mac_low_q <= '0;
    end else begin
      bank_q[!epoch_i] <= shadow_d;
      if (wr_valid_i && wr_addr_i == AddrMacLow) begin
        mac_low_q <= wr_data_i;
      end
    end
  end

  assign globals_o = bank_q;

  always_comb begin
    unique case (rd_addr_i)
      AddrDefaultAction: rd_data_o = shadow.default_action;
      AddrDefaultEgress: rd_data_o = shadow.default_route.egress;
      AddrDefaultInfo: rd_data_o = 32'({shadow.default_route.queue, shadow.default_route.tunnel});
      AddrSafeAction: rd_data_o = shadow.safe_action;
      AddrSafeEgress: rd_data_o = shadow.safe_route.egress;
      AddrSafeInfo: rd_data_o = 32'({shadow.safe_route.queue, shadow.safe_route.tunnel});
      AddrMacLow: rd_data_o = shadow.router_mac[31:0];
      AddrMacHigh: rd_data_o = 32'(shadow.router_mac[47:32]);
      AddrStreamMethod: rd_data_o = 32'(shadow.stream_method);
      default: rd_data_o = '0;
    endcase
  end

  // CHECKSUM
  // The shadow bank is locked during the walk, so it is fed once, in the cycle after the start.

  localparam int unsigned MacBytes = 6;
  localparam int unsigned ActionBytes = 4;
  localparam int unsigned RouteBytes = 6;
  localparam int unsigned MethodBytes = 4;
  localparam int unsigned ImageBytes = MacBytes + 2 * (ActionBytes + RouteBytes) + MethodBytes;

  logic walk_feed_q;
  logic walk_busy;
  logic [8*ImageBytes-1:0] image;

  assign image = {
    (8 * MethodBytes)'(shadow.stream_method),
    (8 * RouteBytes)'(shadow.safe_route),
    shadow.safe_action,
    (8 * RouteBytes)'(shadow.default_route),
    shadow.default_action,
    shadow.router_mac
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_feed_q <= 1'b0;
    end else begin
      walk_feed_q <= walk_start_i;
    end
  end

  wg_crc_walk #(
      .MaxBytes  (ImageBytes),
      .NumLengths(1),
      .Lengths   (8'(ImageBytes)),
      .Sum       (1'b0)
  ) u_walk_crc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (walk_start_i),
      .valid_i (walk_feed_q && !walk_start_i),
      .length_i(1'b0),
      .data_i  (image),
      .busy_o  (walk_busy),
      .crc_o   (walk_crc_o)
  );

  assign walk_done_o = !walk_feed_q && !walk_busy;

  // ASSERTIONS

  `WG_ASSERT(ActiveBankStable_A, $stable(epoch_i) |-> $stable(active))
  `WG_ASSERT(NoWriteWithCopy_A, copy_i |-> !wr_valid_i)
  `WG_ASSERT(MethodsOfPortsOnly_A,
             ((bank_q[0].stream_method | bank_q[1].stream_method) & ~MethodMask) == '0)

endmodule
