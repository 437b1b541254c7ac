// Log FIFO, ring pointers and the AXI4 write master that stores records in the host ring.
module wg_log_master
  import wg_pkg::*;
#(
    localparam int unsigned FifoDepth = 16,
    localparam int unsigned LevelW = $clog2(FifoDepth + 1),
    localparam int unsigned MaxOutstanding = 4,
    localparam int unsigned OutW = $clog2(MaxOutstanding + 1),
    localparam int unsigned RingIndexW = 16,
    localparam int unsigned RingSizeW = 17
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic open_i,

    // Records from the builder
    input  logic        rec_valid_i,
    output logic        rec_ready_o,
    input  log_record_t rec_i,

    // Ring registers
    input  logic                  enable_i,
    input  logic [     TimeW-1:0] base_i,
    input  logic [ RingSizeW-1:0] size_i,
    input  logic [RingIndexW-1:0] tail_i,
    input  logic                  ring_clear_i,
    output logic [RingIndexW-1:0] head_o,
    output logic [      OutW-1:0] outstanding_o,
    output logic [    LevelW-1:0] level_o,
    output logic                  buserr_o,
    output logic [           1:0] drop_o,

    // AXI4 write master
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
    // Every write uses ID 0, so the response ID carries nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  3:0] m_axi_bid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [  1:0] m_axi_bresp_i,
    input  logic         m_axi_bvalid_i,
    output logic         m_axi_bready_o
);

  `include "wg_assert.svh"

  localparam int unsigned EntryPtrW = $clog2(MaxOutstanding);
  localparam int unsigned BeatW = 128;
  localparam int unsigned RecordLsb = 5;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [7:0] BurstBeats = 8'd1;  // awlen, beats minus one
  localparam logic [2:0] BeatSize = 3'd4;  // 16 bytes

  // FIFO
  // A record that meets a full FIFO is dropped, so the push is offered only when there is room.

  logic fifo_room;
  logic fifo_valid;
  logic fifo_pop;
  log_record_t fifo_rec;

  wg_fifo #(
      .Width($bits(log_record_t)),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i,
      .rst_ni,
      .push_valid_i(rec_valid_i && fifo_room),
      .push_ready_o(fifo_room),
      .push_data_i (rec_i),
      .pop_valid_o (fifo_valid),
      .pop_ready_i (fifo_pop),
      .pop_data_o  (fifo_rec),
      .level_o     (level_o)
  );

  assign rec_ready_o = fifo_room;

  // TAKE AND RING FULL
  // The slot pointer runs ahead of the head by the writes outstanding.

  logic [RingIndexW-1:0] head_q;
  logic [RingIndexW-1:0] slot_q;
  logic [RingIndexW-1:0] slot_next;
  logic [RingIndexW-1:0] head_next;
  logic [OutW-1:0] out_q;
  logic discard_q;
  logic ring_full;
  logic take;
  logic alloc;
  logic ring_drop;

  assign slot_next = (RingSizeW'(slot_q) + 1'b1 == size_i) ? '0 : slot_q + 1'b1;
  assign head_next = (RingSizeW'(head_q) + 1'b1 == size_i) ? '0 : head_q + 1'b1;
  assign ring_full = (size_i == '0) || (slot_next == tail_i);

  assign take = fifo_valid && enable_i && !discard_q && (out_q != OutW'(MaxOutstanding));
  assign alloc = take && !ring_full;
  assign ring_drop = take && ring_full;
  assign fifo_pop = take;

  // WRITE BUFFER
  // One entry per outstanding write, filled, sent and retired in order.

  log_record_t [MaxOutstanding-1:0] entry_rec_q;
  logic [MaxOutstanding-1:0][63:0] entry_addr_q;
  logic [EntryPtrW-1:0] alloc_ptr_q;
  logic [EntryPtrW-1:0] aw_ptr_q;
  logic [EntryPtrW-1:0] w_ptr_q;
  logic [EntryPtrW-1:0] b_ptr_q;
  logic w_beat_q;
  logic [OutW-1:0] aw_count_q;
  logic [OutW-1:0] w_count_q;
  logic aw_fire;
  logic w_fire;
  logic w_last_fire;
  logic b_fire;
  logic b_error;

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      entry_rec_q[alloc_ptr_q]  <= fifo_rec;
      entry_addr_q[alloc_ptr_q] <= base_i + {43'd0, slot_q, RecordLsb'(0)};
    end
  end

  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;
  assign w_fire = m_axi_wvalid_o && m_axi_wready_i;
  assign w_last_fire = w_fire && w_beat_q;
  assign b_fire = m_axi_bvalid_i && m_axi_bready_o;
  assign b_error = b_fire && m_axi_bresp_i != RespOkay;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q <= '0;
      aw_ptr_q <= '0;
      w_ptr_q <= '0;
      b_ptr_q <= '0;
      w_beat_q <= 1'b0;
      aw_count_q <= '0;
      w_count_q <= '0;
      out_q <= '0;
    end else begin
      if (alloc) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      if (aw_fire) begin
        aw_ptr_q <= aw_ptr_q + 1'b1;
      end
      if (w_fire) begin
        w_beat_q <= !w_beat_q;
      end
      if (w_last_fire) begin
        w_ptr_q <= w_ptr_q + 1'b1;
      end
      if (b_fire) begin
        b_ptr_q <= b_ptr_q + 1'b1;
      end
      aw_count_q <= aw_count_q + OutW'(alloc) - OutW'(aw_fire);
      w_count_q <= w_count_q + OutW'(alloc) - OutW'(w_last_fire);
      out_q <= out_q + OutW'(alloc) - OutW'(b_fire);
    end
  end

  // RING POINTERS AND ERROR RECOVERY
  // After an error response the slot pointer returns to the head, and the writes still
  // outstanding are only waited for. Takes resume when the last of them has answered.

  logic [OutW-1:0] out_next;
  logic discard_d;

  assign out_next = out_q + OutW'(alloc) - OutW'(b_fire);

  always_comb begin
    discard_d = discard_q;
    if (b_error && !discard_q) begin
      discard_d = 1'b1;
    end
    if (out_next == '0) begin
      discard_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      slot_q <= '0;
      discard_q <= 1'b0;
    end else begin
      discard_q <= discard_d;
      if (ring_clear_i) begin
        head_q <= '0;
        slot_q <= '0;
      end else if (b_error && !discard_q) begin
        slot_q <= head_q;
      end else begin
        if (b_fire && !discard_q) begin
          head_q <= head_next;
        end
        if (alloc) begin
          slot_q <= slot_next;
        end
      end
    end
  end

  assign head_o = head_q;
  assign outstanding_o = out_q;
  assign buserr_o = b_error && !discard_q;

  // Drops leave registered, in step with the builder's
  logic [1:0] drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= '0;
    end else begin
      drop_q <= {b_fire && (discard_q || b_error), ring_drop};
    end
  end

  assign drop_o = drop_q;

  // AXI4 CHANNELS

  assign m_axi_awid_o = '0;
  assign m_axi_awaddr_o = entry_addr_q[aw_ptr_q];
  assign m_axi_awlen_o = BurstBeats;
  assign m_axi_awsize_o = BeatSize;
  assign m_axi_awburst_o = BurstIncr;
  assign m_axi_awvalid_o = aw_count_q != '0;

  assign m_axi_wdata_o = w_beat_q ? entry_rec_q[w_ptr_q][2*BeatW-1:BeatW] :
      entry_rec_q[w_ptr_q][BeatW-1:0];
  assign m_axi_wstrb_o = '1;
  assign m_axi_wlast_o = w_beat_q;
  assign m_axi_wvalid_o = w_count_q != '0;

  // Like every ready output, low until the ports open
  assign m_axi_bready_o = open_i;

  // ASSERTIONS

  `WG_ASSERT(NoWriteWhileClosed_A, !open_i |-> out_q == '0)
  `WG_ASSERT(OutstandingLimit_A, out_q <= OutW'(MaxOutstanding))
  `WG_ASSERT(AddressNotAhead_A, aw_count_q <= out_q)
  `WG_ASSERT(DataNotAhead_A, w_count_q <= out_q)
  `WG_ASSERT(ResponseAfterBurst_A, m_axi_bvalid_i |-> aw_count_q < out_q && w_count_q < out_q)
  `WG_ASSERT(AwHeld_A, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable
                       (m_axi_awaddr_o))
  `WG_ASSERT(WHeld_A, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable
                      (m_axi_wdata_o) && $stable(m_axi_wlast_o))
  `WG_ASSERT(AwAligned_A, m_axi_awvalid_o |-> m_axi_awaddr_o[RecordLsb-1:0] == '0)
  `WG_ASSERT(HeadInRing_A, size_i != '0 && !ring_clear_i |-> RingSizeW'(head_q) < size_i)
  `WG_ASSERT(NoTakeWhileDiscarding_A, discard_q |-> !alloc)
  `WG_ASSERT(SlotTracksHead_A, out_q == '0 && !discard_q |-> slot_q == head_q)
  `WG_COVER(FourOutstanding_C, out_q == OutW'(MaxOutstanding))
  `WG_COVER(ErrorWithWritesOutstanding_C, b_error && out_q > 1)
  `WG_COVER(RingFullDrop_C, ring_drop)
  `WG_COVER(AddressStalled_C, m_axi_awvalid_o && !m_axi_awready_i)
  `WG_COVER(DataStalled_C, m_axi_wvalid_o && !m_axi_wready_i)

endmodule
