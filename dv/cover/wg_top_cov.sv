// Cover points that need the whole block: log causes, the open cycle and reset in mid-frame.
module wg_top_cov
  import wg_pkg::*;
#(
    parameter int unsigned NumEth = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic open,
    input logic [NumEth-1:0] eth_tlast_i,
    input logic [NumEth-1:0] eth_tvalid_i,
    input logic [NumEth-1:0] eth_tready_o,
    input logic access_i,
    input logic read_write_i,
    input logic log_rec_valid,
    input logic log_rec_ready,
    input log_record_t log_rec
);

  `include "wg_assert.svh"

  logic open_q;
  logic rst_q;
  logic [NumEth-1:0] in_frame_q;
  logic record;

  // Not reset, so the cycle in which the reset arrives still sees the frames in flight
  always_ff @(posedge clk_i) begin
    open_q <= open;
    rst_q  <= rst_ni;
    for (int unsigned port = 0; port < NumEth; port++) begin
      if (!rst_ni) begin
        in_frame_q[port] <= 1'b0;
      end else if (eth_tvalid_i[port] && eth_tready_o[port]) begin
        in_frame_q[port] <= !eth_tlast_i[port];
      end
    end
  end

  assign record = log_rec_valid && log_rec_ready;

  // LOG RECORDS

  `WG_COVER(RecordDeny_C, record && log_rec.cause == LOG_DENY)
  `WG_COVER(RecordExceed_C, record && log_rec.cause == LOG_EXCEED)
  `WG_COVER(RecordSafe_C, record && log_rec.cause == LOG_SAFE)
  `WG_COVER(RecordOverrun_C, record && log_rec.cause == LOG_OVERRUN)
  `WG_COVER(RecordLost_C, record && log_rec.cause == LOG_LOST)
  `WG_COVER(RecordUe_C, record && log_rec.cause == LOG_UE)
  `WG_COVER(RecordStream_C, record && log_rec.cause == LOG_STREAM)

  // HOST PORT AND RESET

  `WG_COVER(AccessInOpenCycle_C, open && !open_q && access_i)
  `WG_COVER(ReadWriteOneCycle_C, read_write_i)
  ResetInFrame_C : cover property (@(posedge clk_i) rst_q && !rst_ni && |in_frame_q);

endmodule

bind wg_top wg_top_cov #(.NumEth(NumEth)) u_cov (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .open         (open),
    .eth_tlast_i  (eth_tlast_i),
    .eth_tvalid_i (eth_tvalid_i),
    .eth_tready_o (eth_tready_o),
    .access_i     ((s_axil_awvalid_i && s_axil_awready_o) || (s_axil_arvalid_i && s_axil_arready_o)),
    .read_write_i (s_axil_awvalid_i && s_axil_awready_o && s_axil_arvalid_i && s_axil_arready_o &&
                   s_axil_awaddr_i == s_axil_araddr_i),
    .log_rec_valid(log_rec_valid),
    .log_rec_ready(log_rec_ready),
    .log_rec      (log_rec)
);
