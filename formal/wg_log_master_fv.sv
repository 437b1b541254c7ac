// Proof harness of the log master against a numbered record stream and a legal AXI4 slave.
module wg_log_master_fv
  import wg_pkg::*;
#(
    parameter int unsigned MaxSize = 65536,
    parameter int unsigned BaseW = 64,
    localparam int unsigned SeqW = 5,
    localparam int unsigned CountW = 4,
    localparam int unsigned FifoDepth = 16,
    localparam int unsigned LevelW = $clog2(FifoDepth + 1),
    localparam int unsigned MaxOutstanding = 4,
    localparam int unsigned OutW = $clog2(MaxOutstanding + 1),
    localparam int unsigned RingIndexW = 16,
    localparam int unsigned RingSizeW = 17
) (
    input logic clk_i,
    input logic rst_ni,
    input logic open_i,
    input logic rec_valid_i,
    input log_record_t rec_free_i,
    input logic enable_i,
    input logic [TimeW-1:0] base_i,
    input logic [RingSizeW-1:0] size_i,
    input logic [RingIndexW-1:0] tail_i,
    input logic ring_clear_i,
    input logic awready_i,
    input logic wready_i,
    input logic [1:0] bresp_i,
    input logic bvalid_i,
    output logic [31:0] fail_count_o
);

  // NUMBERED RECORDS
  // Each record carries its arrival number in bytes 0 and 16, the first byte of either beat.

  logic [SeqW-1:0] in_seq_q;
  log_record_t rec;

  always_comb begin
    rec = rec_free_i;
    rec.time_ns[SeqW-1:0] = in_seq_q;
    rec.key[64+:SeqW] = in_seq_q;
  end

  // DESIGN

  logic rec_ready;
  logic [RingIndexW-1:0] head;
  logic [OutW-1:0] outstanding;
  logic [LevelW-1:0] level;
  logic buserr;
  logic [1:0] drop;
  logic [3:0] awid;
  logic [63:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic [127:0] wdata;
  logic [15:0] wstrb;
  logic wlast;
  logic wvalid;
  logic bready;

  wg_log_master u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .open_i         (open_i),
      .rec_valid_i    (rec_valid_i),
      .rec_ready_o    (rec_ready),
      .rec_i          (rec),
      .enable_i       (enable_i),
      .base_i         (base_i),
      .size_i         (size_i),
      .tail_i         (tail_i),
      .ring_clear_i   (ring_clear_i),
      .head_o         (head),
      .outstanding_o  (outstanding),
      .level_o        (level),
      .buserr_o       (buserr),
      .drop_o         (drop),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready_i),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready_i),
      .m_axi_bid_i    (4'd0),
      .m_axi_bresp_i  (bresp_i),
      .m_axi_bvalid_i (bvalid_i),
      .m_axi_bready_o (bready)
  );

  // HANDSHAKES

  logic accept;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic b_error;

  assign accept  = rec_valid_i && rec_ready;
  assign aw_fire = awvalid && awready_i;
  assign w_fire  = wvalid && wready_i;
  assign b_fire  = bvalid_i && bready;
  assign b_error = b_fire && bresp_i[1];

  // TAKES
  // A take is what leaves the FIFO, so the level and the records accepted show the take of the
  // cycle before, and a ring-full drop of that take shows in the same cycle.

  logic signed [LevelW+1:0] took;
  logic [LevelW-1:0] level_q;
  logic accept_q;
  logic may_take_q;
  logic must_take_q;
  logic [SeqW-1:0] take_seq_q;
  logic push;

  always_comb begin
    took = $signed({2'b00, level_q}) + $signed((LevelW + 2)'(accept_q)) - $signed({2'b00, level});
  end

  assign push = took == 1 && !drop[0];

  // EXPECTED WRITE ORDER

  logic [MaxOutstanding-1:0][SeqW-1:0] expect_q;
  logic [2:0] expect_wr_q;
  logic [2:0] expect_rd_q;
  logic expect_any;
  logic [SeqW-1:0] expect_seq;

  assign expect_any = expect_rd_q != expect_wr_q || push;
  assign expect_seq = (expect_rd_q != expect_wr_q) ? expect_q[expect_rd_q[1:0]] : take_seq_q;

  // CHANNEL COUNTS

  logic [CountW-1:0] aw_count_q;
  logic [CountW-1:0] w_count_q;  // last beats
  logic [CountW-1:0] b_count_q;
  logic second_beat_q;
  logic [SeqW-1:0] beat_seq_q;
  logic [CountW-1:0] aw_owed;
  logic [CountW-1:0] w_owed;

  assign aw_owed = CountW'(outstanding) - (aw_count_q - b_count_q);
  assign w_owed  = CountW'(outstanding) - (w_count_q - b_count_q);

  // SLOTS AND ERRORS

  logic [RingIndexW-1:0] aw_slot_q;
  logic [RingIndexW-1:0] aw_slot;
  logic [RingIndexW-1:0] head_q;
  logic abandon_q;  // an error came back
  logic abandon;  // and writes taken up to it are still owed
  logic b_fire_q;
  logic b_ok_q;
  logic b_drop_q;
  logic ring_clear_q;
  logic [RingSizeW-1:0] size_q;
  logic [TimeW-1:0] base_q;
  logic started_q;
  logic open_q;
  logic run_q;
  logic aw_hold_q;
  logic w_hold_q;
  logic [63:0] awaddr_q;
  logic [SeqW-1:0] wdata_q;  // numbered bits only, to keep the rest of each record out of the proof
  logic wlast_q;

  function automatic logic [RingIndexW-1:0] next_slot(logic [RingIndexW-1:0] slot,
                                                      logic [RingSizeW-1:0] size);
    return (RingSizeW'(slot) + 1'b1 >= size) ? '0 : slot + 1'b1;
  endfunction

  assign aw_slot = (outstanding == '0) ? head : aw_slot_q;
  assign abandon = abandon_q && outstanding != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seq_q <= '0;
      level_q <= '0;
      accept_q <= 1'b0;
      may_take_q <= 1'b0;
      must_take_q <= 1'b0;
      take_seq_q <= '0;
      expect_q <= '0;
      expect_wr_q <= '0;
      expect_rd_q <= '0;
      aw_count_q <= '0;
      w_count_q <= '0;
      b_count_q <= '0;
      second_beat_q <= 1'b0;
      beat_seq_q <= '0;
      aw_slot_q <= '0;
      head_q <= '0;
      abandon_q <= 1'b0;
      b_fire_q <= 1'b0;
      b_ok_q <= 1'b0;
      b_drop_q <= 1'b0;
      ring_clear_q <= 1'b0;
      size_q <= '0;
      base_q <= '0;
      started_q <= 1'b0;
      open_q <= 1'b0;
      run_q <= 1'b0;
      aw_hold_q <= 1'b0;
      w_hold_q <= 1'b0;
      awaddr_q <= '0;
      wdata_q <= '0;
      wlast_q <= 1'b0;
    end else begin
      in_seq_q <= in_seq_q + SeqW'(accept);
      level_q <= level;
      accept_q <= accept;
      may_take_q <= enable_i && outstanding < OutW'(MaxOutstanding) && !abandon;
      must_take_q <= enable_i && level != '0 && outstanding == '0;
      if (push) begin
        expect_q[expect_wr_q[1:0]] <= take_seq_q;
        expect_wr_q <= expect_wr_q + 3'd1;
      end
      if (took == 1) begin
        take_seq_q <= take_seq_q + 1'b1;
      end
      if (w_fire && !second_beat_q) begin
        expect_rd_q <= expect_rd_q + 3'd1;
        beat_seq_q  <= wdata[SeqW-1:0];
      end
      if (w_fire) begin
        second_beat_q <= !second_beat_q;
      end
      aw_count_q <= aw_count_q + CountW'(aw_fire);
      w_count_q  <= w_count_q + CountW'(w_fire && wlast);
      b_count_q  <= b_count_q + CountW'(b_fire);
      if (ring_clear_i) begin
        aw_slot_q <= '0;
      end else if (aw_fire) begin
        aw_slot_q <= next_slot(aw_slot, size_i);
      end else begin
        aw_slot_q <= aw_slot;
      end
      head_q <= head;
      if (b_error) begin
        abandon_q <= 1'b1;
      end else if (outstanding == '0) begin
        abandon_q <= 1'b0;
      end
      b_fire_q <= b_fire;
      b_ok_q <= b_fire && !b_error && !abandon;
      b_drop_q <= b_fire && (b_error || abandon);
      ring_clear_q <= ring_clear_i;
      size_q <= size_i;
      base_q <= base_i;
      started_q <= 1'b1;
      open_q <= open_i;
      run_q <= enable_i || outstanding != '0;
      aw_hold_q <= awvalid && !awready_i;
      w_hold_q <= wvalid && !wready_i;
      awaddr_q <= awaddr;
      wdata_q <= wdata[SeqW-1:0];
      wlast_q <= wlast;
    end
  end

  // CHECKS

  logic take_ok;  // one take at most, only when allowed
  logic order_ok;  // writes carry the taken records in order, each exactly once
  logic owed_ok;  // a channel is valid exactly while it owes a transfer
  logic burst_ok;  // burst shape and held payload
  logic address_ok;  // consecutive slots from the head
  logic head_ok;  // head moves by one on each OKAY response
  logic drop_ok;  // a response drops its record after an error
  logic ready_ok;

  assign take_ok = (took == 0 || took == 1) && (took != 1 || may_take_q) &&
      (!must_take_q || took == 1) && (!drop[0] || took == 1) &&
      level <= LevelW'(FifoDepth) && outstanding <= OutW'(MaxOutstanding);
  assign order_ok = !(w_fire && !second_beat_q) ||
      (expect_any && wdata[SeqW-1:0] == expect_seq && !wlast);
  assign owed_ok = aw_owed <= CountW'(MaxOutstanding) && w_owed <= CountW'(MaxOutstanding) &&
      awvalid == (aw_owed != '0) && wvalid == (w_owed != '0);
  assign burst_ok = (!awvalid || (awid == '0 && awlen == 8'd1 && awsize == 3'd4 &&
      awburst == 2'b01)) && (!wvalid || wstrb == '1) &&
      (!(w_fire && second_beat_q) || (wlast && wdata[SeqW-1:0] == beat_seq_q)) &&
      (!aw_hold_q || (awvalid && awaddr == awaddr_q)) &&
      (!w_hold_q || (wvalid && wdata[SeqW-1:0] == wdata_q && wlast == wlast_q));
  assign address_ok = !aw_fire || awaddr == base_i + {43'd0, aw_slot, 5'd0};
  assign head_ok = !started_q || (ring_clear_q ? head == '0 : b_ok_q ? head == next_slot(
      head_q, size_q
  ) : head == head_q);
  assign drop_ok = !started_q || drop[1] == b_drop_q;
  assign ready_ok = rec_ready == (level != LevelW'(FifoDepth)) && bready == open_i &&
      (open_i || (!awvalid && !wvalid));

  // ENVIRONMENT
  // The slave answers only writes whose address and data it has taken, never with EXOKAY as
  // no write is exclusive. The ring registers
  // change only while the engine is stopped, as the host port's SLVERR rules enforce.

  logic environment_ok;

  assign environment_ok = (!bvalid_i || ((aw_count_q - b_count_q) != '0 &&
      (w_count_q - b_count_q) != '0 && bresp_i != 2'b01)) && (!started_q || !open_q || open_i) &&
      (!ring_clear_i || !(enable_i || outstanding != '0)) &&
      (!started_q || (size_i == size_q && base_i == base_q) || !run_q) &&
      (!started_q || size_i == size_q || ring_clear_q || ring_clear_i) &&
      (size_i == '0 || (size_i >= 2 && size_i <= RingSizeW'(MaxSize) &&
       RingSizeW'(tail_i) < size_i)) && (size_i != '0 || tail_i == '0) &&
      (open_i || (!rec_valid_i && !enable_i)) &&
      (base_i >> BaseW) == '0;

  // INVARIANTS
  // Records keep their numbers through the FIFO and the write buffer, the expected order is the
  // buffer's order, and each buffered address follows the slot sequence of the address channel.

  localparam int unsigned SeqHigh = 128;  // number in the second beat

  logic [SeqW-1:0] head_seq;  // number of the oldest record in the FIFO
  logic [FifoDepth-1:0] fifo_ok;
  logic [MaxOutstanding-1:0] entry_ok;
  logic [MaxOutstanding:0][RingIndexW-1:0] slot_chain;  // slots of the writes owing AW
  logic [MaxOutstanding:0][RingIndexW-1:0] head_chain;  // slots of the writes owing a response
  logic [OutW-1:0] first_owed;  // writes owing their first W beat
  logic [2:0] expect_count;
  logic fifo_state_ok;
  logic count_ok;
  logic order_state_ok;
  logic slot_ok;
  logic hold_state_ok;
  logic reset_ok;

  assign head_seq = in_seq_q - SeqW'(level);

  for (genvar k = 0; k < FifoDepth; k++) begin : g_fifo
    logic [3:0] offset;
    logic [255:0] slot;

    assign offset = 4'(k) - u_dut.u_fifo.read_q;
    assign slot = u_dut.u_fifo.slots_q[k];
    assign fifo_ok[k] = !(5'(offset) < level) || (slot[SeqW-1:0] == head_seq + SeqW'(offset) &&
        slot[SeqHigh+:SeqW] == slot[SeqW-1:0]);
  end

  assign fifo_state_ok = fifo_ok == '1 && u_dut.u_fifo.write_q == u_dut.u_fifo.read_q + 4'(level) &&
      in_seq_q == take_seq_q + SeqW'(level_q) + SeqW'(accept_q);

  assign count_ok = outstanding <= OutW'(MaxOutstanding) &&
      aw_owed == CountW'(u_dut.aw_count_q) && w_owed == CountW'(u_dut.w_count_q) &&
      u_dut.aw_count_q <= outstanding && u_dut.w_count_q <= outstanding &&
      u_dut.alloc_ptr_q == u_dut.b_ptr_q + 2'(outstanding) &&
      u_dut.alloc_ptr_q == u_dut.aw_ptr_q + 2'(u_dut.aw_count_q) &&
      u_dut.alloc_ptr_q == u_dut.w_ptr_q + 2'(u_dut.w_count_q) &&
      second_beat_q == u_dut.w_beat_q && (!u_dut.w_beat_q || u_dut.w_count_q != '0) &&
      u_dut.discard_q == abandon && (outstanding == '0 || run_q);

  assign first_owed = u_dut.w_count_q - OutW'(u_dut.w_beat_q);
  assign expect_count = expect_wr_q - expect_rd_q;

  for (genvar e = 0; e < MaxOutstanding; e++) begin : g_entry
    logic [1:0] age;  // place after the oldest write owing its first beat
    log_record_t rec;

    assign age = 2'(e) - (u_dut.w_ptr_q + 2'(u_dut.w_beat_q));
    assign rec = u_dut.entry_rec_q[e];
    assign entry_ok[e] = !(3'(age) < 3'(first_owed)) || (rec[SeqHigh+:SeqW] == rec[SeqW-1:0] &&
        (3'(age) < expect_count ? rec[SeqW-1:0] == expect_q[expect_rd_q[1:0]+age] :
         rec[SeqW-1:0] == take_seq_q));
  end

  assign order_state_ok = expect_count <= 3'(MaxOutstanding) && entry_ok == '1 &&
      3'(first_owed) == expect_count + 3'(push) &&
      (!u_dut.w_beat_q || (u_dut.entry_rec_q[u_dut.w_ptr_q][SeqHigh+:SeqW] == beat_seq_q));

  always_comb begin
    slot_chain[0] = aw_slot;
    head_chain[0] = head;
    for (int j = 0; j < MaxOutstanding; j++) begin
      slot_chain[j+1] = next_slot(slot_chain[j], size_i);
      head_chain[j+1] = next_slot(head_chain[j], size_i);
    end
  end

  always_comb begin
    slot_ok = (size_q == '0 || ring_clear_q || (RingSizeW'(head) < size_q &&
        RingSizeW'(u_dut.slot_q) < size_q && RingSizeW'(aw_slot) < size_q)) &&
        (outstanding == '0 || (size_q != '0 && !ring_clear_q)) &&
        (!u_dut.discard_q || u_dut.slot_q == head) &&
        (u_dut.discard_q || (u_dut.slot_q == slot_chain[u_dut.aw_count_q] &&
         aw_slot == head_chain[outstanding-u_dut.aw_count_q]));
    for (int j = 0; j < MaxOutstanding; j++) begin
      if (j < 32'(u_dut.aw_count_q) && u_dut.entry_addr_q[u_dut.aw_ptr_q+2'(j)] !=
          base_i + {43'd0, slot_chain[j], 5'd0}) begin
        slot_ok = 1'b0;
      end
    end
  end

  assign hold_state_ok = (!aw_hold_q || awaddr_q == awaddr) &&
      (!w_hold_q || (wdata_q == wdata[SeqW-1:0] && wlast_q == wlast));

  assign reset_ok = started_q || (level == '0 && outstanding == '0 && !u_dut.discard_q &&
      head == '0 && u_dut.slot_q == '0 &&
      !abandon_q && u_dut.drop_q == '0 && !accept_q && level_q == '0 && expect_count == '0 &&
      !u_dut.w_beat_q && !aw_hold_q && !w_hold_q);

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    assume (init_q == !rst_ni);
    if (rst_ni) begin
      assume (environment_ok);
      assert (take_ok);
      assert (order_ok);
      assert (owed_ok);
      assert (burst_ok);
      assert (address_ok);
      assert (head_ok);
      assert (drop_ok);
      assert (ready_ok);
      assert (fifo_state_ok);
      assert (count_ok);
      assert (order_state_ok);
      assert (slot_ok);
      assert (hold_state_ok);
      assert (reset_ok);
      assert (open_q || !started_q || (outstanding == '0 && level == '0));
      cover (outstanding == OutW'(MaxOutstanding) && level == LevelW'(FifoDepth));
      cover (started_q && drop[0]);
      cover (b_fire && !b_error && abandon);
      cover (b_ok_q && head == '0 && head_q != '0);
    end
  end

  assign fail_count_o = '0;
`else
  // SIMULATION

  int unsigned fails_q;

  assign fail_count_o = fails_q;

  initial fails_q = 0;

  EnvironmentP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) environment_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  // At most one take a cycle, only when enabled with room and nothing owed from an error.
  TakeP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) took inside {0, 1} &&
      (took == 0 || may_take_q) && (!drop[0] || took == 1))
  else begin
    fails_q++;
    $error("%m failed");
  end
  // An enabled master with nothing outstanding takes a waiting record at once.
  ProgressP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enable_i && level != '0 &&
      outstanding == '0 |=> took == 1)
  else begin
    fails_q++;
    $error("%m failed");
  end
  // Write data carries the taken records in take order, each once.
  OrderP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire && !second_beat_q |->
      expect_any && wdata[SeqW-1:0] == expect_seq && !wlast)
  else begin
    fails_q++;
    $error("%m failed");
  end
  SecondBeatP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire && second_beat_q |->
      wlast && wdata[SeqW-1:0] == beat_seq_q)
  else begin
    fails_q++;
    $error("%m failed");
  end
  // A channel is valid exactly while a taken write still owes it a transfer.
  OwedP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid == (aw_owed != '0) &&
      wvalid == (w_owed != '0) && aw_owed <= CountW'(MaxOutstanding) &&
      w_owed <= CountW'(MaxOutstanding))
  else begin
    fails_q++;
    $error("%m failed");
  end
  AwHoldP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid && !awready_i |=>
      awvalid && $stable(
      awaddr
  ))
  else begin
    fails_q++;
    $error("%m failed");
  end
  WHoldP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid && !wready_i |=> wvalid && $stable(
      wdata
  ) && $stable(
      wlast
  ))
  else begin
    fails_q++;
    $error("%m failed");
  end
  BurstP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  // Each write goes to the slot after the previous one, starting at the head.
  AddressP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) address_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  HeadP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  DropP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  ReadyP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
`endif

endmodule
