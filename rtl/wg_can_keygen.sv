// Lookup request builder for every CAN port record stream.
`include "wg_assert.svh"

module wg_can_keygen
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumCan = build_cfg(Build).num_can,
    localparam int unsigned FirstCan = num_eth(Build)
) (
    input  logic                                  clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                  open_i,
    input  logic        [NumCan-1:0]              rec_valid_i,
    output logic        [NumCan-1:0]              rec_ready_o,
    input  can_fields_t [NumCan-1:0]              rec_i,
    output logic        [NumCan-1:0]              hdr_done_o,
    input  logic        [NumCan-1:0]              alloc_ok_i,
    input  logic        [NumCan-1:0][HandleW-1:0] alloc_handle_i,
    output logic        [NumCan-1:0]              req_valid_o,
    output lookup_req_t [NumCan-1:0]              req_o
);

  localparam int unsigned Stages = 2;

  if (CanKeyLat != Stages) begin : gen_bad_latency
    $error("CAN key pipeline does not match CanKeyLat");
  end

  // ACCEPT

  logic [NumCan-1:0] accept;
  logic [NumCan-1:0] taken_q;
  logic [NumCan-1:0][HandleW-1:0] handle_q;
  can_fields_t [NumCan-1:0] rec_q;

  assign rec_ready_o = {NumCan{open_i}};
  assign accept = rec_valid_i & rec_ready_o;
  assign hdr_done_o = accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else begin
      taken_q <= accept & alloc_ok_i;
    end
  end

  for (genvar i = 0; i < NumCan; i++) begin : gen_port
    lookup_req_t req_d;

    always_ff @(posedge clk_i) begin
      if (accept[i]) begin
        rec_q[i] <= rec_i[i];
        handle_q[i] <= alloc_handle_i[i];
      end
    end

    // REQUEST

    always_comb begin
      req_d = '0;
      req_d.port = PortW'(FirstCan + i);
      req_d.handle = handle_q[i];
      req_d.can = rec_q[i];
      if (rec_q[i].xlf) begin
        req_d.kind = KIND_CAN_XL;
      end else if (rec_q[i].fdf) begin
        req_d.kind = KIND_CAN_FD;
      end else begin
        req_d.kind = KIND_CAN_CC;
      end
    end

    always_ff @(posedge clk_i) begin
      req_o[i] <= req_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_o <= '0;
    end else begin
      req_valid_o <= taken_q;
    end
  end

  // ASSERTIONS

  `WG_ASSERT(ClosedNoRecord_A, !(|(rec_valid_i & rec_ready_o) && !open_i))
  for (genvar i = 0; i < NumCan; i++) begin : gen_check
    `WG_ASSERT(ReqAfterDone_A, hdr_done_o[i] && alloc_ok_i[i] |-> ##CanKeyLat req_valid_o[i])
    `WG_ASSERT(ReqFromDone_A, req_valid_o[i] |-> $past(hdr_done_o[i] && alloc_ok_i[i], CanKeyLat))
  end
  `WG_ASSERT(ReadyOpen_A, rec_ready_o == {NumCan{open_i}})

endmodule
