// Release line that holds every decision until its port's fixed delay.
module wg_release
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumPorts = num_ports(Build)
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Allocation at header completion
    input logic open_i,
    input logic [NumPorts-1:0] hdr_done_i,
    output logic [NumPorts-1:0] alloc_ok_o,
    output logic [NumPorts-1:0][HandleW-1:0] alloc_handle_o,

    // Lookup results
    input logic wr_valid_i,
    input release_wr_t wr_i,
    output logic wr_taken_o,  // stored before due; a late result is discarded

    // Safe decision of the active epoch
    input logic epoch_i,
    input globals_t [1:0] globals_i,

    output logic  [NumPorts-1:0] desc_valid_o,
    output desc_t [NumPorts-1:0] desc_o,
    output logic  [NumPorts-1:0] overrun_o,
    output logic  [NumPorts-1:0] lost_o
);

  `include "wg_assert.svh"

  // CYCLE COUNTER

  logic [CycleW-1:0] cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // SAFE DECISION
  // One registered overrun descriptor per view, so every desc_o bit leaves a flop. The active
  // view's globals never change while it is active, so the cycle of lag is never seen.

  desc_t [1:0] safe_desc_d;
  desc_t [1:0] safe_desc_q;
  desc_t safe_desc;

  always_comb begin
    // Policer fields have no meaning for a decision without a lookup
    /* verilator lint_off UNUSEDSIGNAL */
    action_t safe_action;
    /* verilator lint_on UNUSEDSIGNAL */
    route_res_t safe_route;

    for (int v = 0; v < 2; v++) begin
      safe_action = globals_i[v].safe_action;
      safe_route = globals_i[v].safe_route;
      safe_desc_d[v] = '0;
      safe_desc_d[v].permit = safe_action.permit;
      safe_desc_d[v].egress = safe_action.permit ? safe_route.egress : '0;
      safe_desc_d[v].tunnel = (safe_action.tunnel != '0) ? safe_action.tunnel : safe_route.tunnel;
      safe_desc_d[v].queue = (safe_action.queue != '0) ? safe_action.queue : safe_route.queue;
      safe_desc_d[v].remark_en = safe_action.remark_en;
      safe_desc_d[v].remark_dscp = safe_action.remark_dscp;
      safe_desc_d[v].mirror = safe_action.mirror;
      safe_desc_d[v].log = safe_action.log;
      safe_desc_d[v].epoch = 1'(v);
      safe_desc_d[v].reason.overrun = 1'b1;
      safe_desc_d[v].reason.safe = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      safe_desc_q <= '0;
    end else begin
      safe_desc_q <= safe_desc_d;
    end
  end

  // The queues load their output register in the cycle before due, under that cycle's epoch
  assign safe_desc = safe_desc_q[epoch_i];

  // PORT QUEUES

  logic  [NumPorts-1:0] alloc;
  logic  [NumPorts-1:0] wr_port;
  logic  [NumPorts-1:0] wr_taken;
  logic  [NumPorts-1:0] port_valid_q;
  logic  [NumPorts-1:0] missing_q;
  desc_t [NumPorts-1:0] port_desc_q;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    assign alloc[p]   = open_i && hdr_done_i[p];
    assign wr_port[p] = wr_valid_i && (wr_i.port == PortW'(p));
    assign lost_o[p]  = alloc[p] && !alloc_ok_o[p];

    wg_release_queue #(
        .Delay(port_delay(Build, p))
    ) u_queue (
        .clk_i,
        .rst_ni,
        .cycle_i(cycle_q),
        .alloc_i(alloc[p]),
        .alloc_ok_o(alloc_ok_o[p]),
        .alloc_handle_o(alloc_handle_o[p]),
        .wr_valid_i(wr_port[p]),
        .wr_handle_i(wr_i.handle),
        .wr_desc_i(wr_i.desc),
        .safe_desc_i(safe_desc),
        .wr_taken_o(wr_taken[p]),
        .desc_valid_o(port_valid_q[p]),
        .desc_o(port_desc_q[p]),
        .missing_o(missing_q[p])
    );

    assign desc_valid_o[p] = port_valid_q[p];
    assign desc_o[p] = port_desc_q[p];
    assign overrun_o[p] = missing_q[p];
  end

  assign wr_taken_o = wr_taken != '0;

  // ASSERTIONS

  `WG_ASSERT(WritePortInRange_A, wr_valid_i |-> 32'(wr_i.port) < NumPorts)
  `WG_ASSERT(OverrunWithDesc_A, (overrun_o & ~desc_valid_o) == '0)
  `WG_ASSERT(LostWhenOpen_A, lost_o != '0 |-> open_i)

endmodule
