// Unit test of the log master and log registers against a memory model of the host ring.
module tb_log_master;
  import wg_pkg::*;

  localparam longint unsigned Watchdog = 200000;
  localparam int unsigned NumDrops = 3;
  localparam logic [15:0] AddrLogBaseLow = 16'h0700;
  localparam logic [15:0] AddrLogBaseHigh = 16'h0704;
  localparam logic [15:0] AddrLogSize = 16'h0708;
  localparam logic [15:0] AddrLogHead = 16'h070C;
  localparam logic [15:0] AddrLogTail = 16'h0710;
  localparam logic [15:0] AddrLogCtrl = 16'h0714;
  localparam logic [15:0] AddrLogStatus = 16'h0718;
  localparam logic [15:0] AddrLogOvf = 16'h071C;
  localparam logic [63:0] RingBase = 64'h0000_00A5_1234_5600;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  logic clk;
  logic rst_n;
  int errors;

  // DUT

  logic rec_valid;
  logic rec_ready;
  log_record_t rec;
  logic wr_valid;
  logic [15:0] wr_addr;
  logic [31:0] wr_data;
  logic [15:0] rd_addr;
  logic [31:0] rd_data;
  logic enable;
  logic [63:0] base;
  logic [16:0] size;
  logic [15:0] tail;
  logic ring_clear;
  logic run;
  logic [15:0] head;
  logic [2:0] outstanding;
  logic [4:0] level;
  logic buserr;
  logic [1:0] master_drop;
  logic pend;
  logic ovf_irq;
  logic buserr_irq;

  logic [3:0] awid;
  logic [63:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [127:0] wdata;
  logic [15:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;

  wg_log_master u_master (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .open_i         (rst_n),
      .rec_valid_i    (rec_valid),
      .rec_ready_o    (rec_ready),
      .rec_i          (rec),
      .enable_i       (enable),
      .base_i         (base),
      .size_i         (size),
      .tail_i         (tail),
      .ring_clear_i   (ring_clear),
      .head_o         (head),
      .outstanding_o  (outstanding),
      .level_o        (level),
      .buserr_o       (buserr),
      .drop_o         (master_drop),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready)
  );

  // The builder is not present, so its FIFO-full drop is registered here as it would be there
  logic fifo_drop_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fifo_drop_q <= 1'b0;
    else fifo_drop_q <= rec_valid && !rec_ready;
  end

  wg_host_log #(
      .NumDrops(NumDrops)
  ) u_regs (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .wr_valid_i   (wr_valid),
      .wr_addr_i    (wr_addr),
      .wr_data_i    (wr_data),
      .rd_addr_i    (rd_addr),
      .rd_data_o    (rd_data),
      .enable_o     (enable),
      .base_o       (base),
      .size_o       (size),
      .tail_o       (tail),
      .ring_clear_o (ring_clear),
      .run_o        (run),
      .head_i       (head),
      .outstanding_i(outstanding),
      .level_i      (level),
      .buserr_i     (buserr),
      .drop_i       ({fifo_drop_q, master_drop}),
      .pend_o       (pend),
      .ovf_irq_o    (ovf_irq),
      .buserr_irq_o (buserr_irq)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("TEST FAILED: %0t: %s", $time, text);
  endtask

  // MEMORY MODEL
  // Address and data bursts pair up in order. A write is complete once both are in, and its
  // response follows after a random delay unless responses are held.

  int unsigned aw_ready_pct;
  int unsigned w_ready_pct;
  int unsigned b_delay_max;
  bit hold_b;
  logic [1:0] error_plan[$];  // responses to give, in order; OKAY once empty
  logic [127:0] mem[logic [63:0]];
  logic [63:0] aw_queue[$];
  logic [255:0] w_queue[$];
  longint unsigned b_due[$];
  logic [127:0] beat0;
  bit in_burst;
  bit aw_stall_q;
  bit w_stall_q;
  logic [63:0] awaddr_q;
  logic [127:0] wdata_q;
  logic wlast_q;
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned buserr_pulses;
  longint unsigned cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bresp <= RespOkay;
      bid <= '0;
      aw_queue.delete();
      w_queue.delete();
      b_due.delete();
      in_burst = 0;
      aw_stall_q = 0;
      w_stall_q = 0;
      aw_count = 0;
      w_count = 0;
      b_count = 0;
    end else begin
      // channel rules
      if (aw_stall_q && (!awvalid || awaddr !== awaddr_q))
        fail("AW dropped or changed while stalled");
      if (w_stall_q && (!wvalid || wdata !== wdata_q || wlast !== wlast_q)) begin
        fail("W dropped or changed while stalled");
      end
      aw_stall_q = awvalid && !awready;
      w_stall_q = wvalid && !wready;
      awaddr_q = awaddr;
      wdata_q = wdata;
      wlast_q = wlast;
      if (bready !== 1'b1) fail("bready low while open");

      if (awvalid && awready) begin
        if (awid !== 4'd0 || awlen !== 8'd1 || awsize !== 3'd4 || awburst !== 2'b01) begin
          fail($sformatf(
               "burst form id %0d len %0d size %0d burst %0d", awid, awlen, awsize, awburst));
        end
        if (awaddr[4:0] !== 5'd0) fail("address not on a record");
        aw_queue.push_back(awaddr);
        aw_count++;
      end
      if (wvalid && wready) begin
        if (wstrb !== '1) fail("strobe not full");
        if (wlast !== in_burst) fail("wlast not on the second beat");
        if (!in_burst) begin
          beat0 = wdata;
          in_burst = 1;
        end else begin
          w_queue.push_back({wdata, beat0});
          in_burst = 0;
          w_count++;
        end
      end
      if (int'(aw_count) - int'(b_count) > 4 || int'(w_count) - int'(b_count) > 4) begin
        fail("more than 4 writes outstanding");
      end

      // complete writes
      while (aw_queue.size() > 0 && w_queue.size() > 0) begin
        logic [ 63:0] addr;
        logic [255:0] data;
        addr = aw_queue.pop_front();
        data = w_queue.pop_front();
        mem[addr] = data[127:0];
        mem[addr+16] = data[255:128];
        b_due.push_back(cycle + 1 + $urandom_range(b_delay_max));
      end

      // responses
      bvalid <= 1'b0;
      if (!hold_b && b_due.size() > 0 && b_due[0] <= cycle) begin
        void'(b_due.pop_front());
        bvalid <= 1'b1;
        bresp  <= (error_plan.size() > 0) ? error_plan.pop_front() : RespOkay;
        b_count++;
      end

      awready <= ($urandom_range(99) < aw_ready_pct);
      wready  <= ($urandom_range(99) < w_ready_pct);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && buserr) buserr_pulses++;
    if (rst_n && buserr !== buserr_irq) fail("bus error interrupt differs from the error pulse");
    if (rst_n && pend !== (head != tail)) fail("log pending differs from head != tail");
  end

  // HOST ACCESS

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
    @(negedge clk);
    wr_valid = 1'b1;
    wr_addr  = addr;
    wr_data  = data;
    @(negedge clk);
    wr_valid = 1'b0;
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    @(negedge clk);
    rd_addr = addr;
    #1;
    data = rd_data;
  endtask

  function automatic log_record_t random_record();
    log_record_t value;
    for (int k = 0; k < $bits(log_record_t) / 32; k++) begin
      value[32*k+:32] = $urandom();
    end
    return value;
  endfunction

  log_record_t expected[$];
  int unsigned sw_tail;

  task automatic push(input log_record_t value, input bit expect_kept);
    @(negedge clk);
    rec_valid = 1'b1;
    rec = value;
    if (expect_kept) expected.push_back(value);
    @(negedge clk);
    rec_valid = 1'b0;
  endtask

  // Software side of the ring: read every record between the tail and the head
  task automatic consume(input int unsigned ring_size, input int unsigned wanted);
    logic [31:0] value;
    int unsigned taken;
    taken = 0;
    while (taken < wanted) begin
      reg_read(AddrLogHead, value);
      if (value[15:0] != sw_tail[15:0]) begin
        log_record_t seen;
        logic [63:0] addr;
        addr = RingBase + 64'(sw_tail) * 32;
        seen = {mem[addr+16], mem[addr]};
        if (expected.size() == 0) begin
          fail($sformatf("record at slot %0d beyond the expected ones", sw_tail));
        end else begin
          log_record_t want;
          want = expected.pop_front();
          if (seen !== want) begin
            fail($sformatf("slot %0d holds %h, expected %h", sw_tail, seen, want));
          end
        end
        sw_tail = (sw_tail + 1) % ring_size;
        taken++;
        repeat ($urandom_range(3)) @(negedge clk);
        reg_write(AddrLogTail, sw_tail);
      end
    end
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] want, input string what);
    logic [31:0] value;
    reg_read(addr, value);
    if (value !== want) fail($sformatf("%s reads %h, expected %h", what, value, want));
  endtask

  task automatic wait_idle();
    logic [31:0] value;
    do begin
      reg_read(AddrLogStatus, value);
    end while (value[7:4] != 0 || b_due.size() > 0);
  endtask

  // PHASES

  initial begin
    int unsigned seed;
    logic [31:0] value;
    int unsigned head_before;
    int unsigned beats;
    int unsigned gaps;
    log_record_t error_records[6];
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    errors = 0;
    buserr_pulses = 0;
    cycle = 0;
    rst_n = 1'b0;
    rec_valid = 1'b0;
    rec = '0;
    wr_valid = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    rd_addr = '0;
    aw_ready_pct = 60;
    w_ready_pct = 60;
    b_delay_max = 6;
    hold_b = 0;
    sw_tail = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    reg_write(AddrLogBaseLow, RingBase[31:0]);
    reg_write(AddrLogBaseHigh, RingBase[63:32]);
    reg_write(AddrLogSize, 8);
    reg_write(AddrLogCtrl, 1);
    expect_reg(AddrLogStatus, 32'h1, "status after enable");

    // Stream with backpressure on every channel
    fork
      for (int k = 0; k < 100; k++) begin
        push(random_record(), 1);
        repeat (4 + $urandom_range(8)) @(negedge clk);
      end
      consume(8, 100);
    join
    wait_idle();
    expect_reg(AddrLogOvf, 0, "drops after the stream");
    if (expected.size() != 0) fail("records left after the stream");

    // Ring full: only size - 1 records fit while software reads nothing
    for (int k = 0; k < 12; k++) begin
      push(random_record(), k < 7);
      repeat (20) @(negedge clk);
    end
    wait_idle();
    expect_reg(AddrLogHead, (sw_tail + 7) % 8, "head with the ring full");
    expect_reg(AddrLogOvf, 5, "drops with the ring full");
    consume(8, 7);
    reg_write(AddrLogOvf, 0);
    expect_reg(AddrLogOvf, 0, "drops after a clear");

    // FIFO full, then a beat in every cycle of an always ready slave
    reg_write(AddrLogCtrl, 0);
    wait_idle();
    expect_reg(AddrLogStatus, 32'h0, "status after disable");
    for (int k = 0; k < 20; k++) begin
      @(negedge clk);
      rec_valid = 1'b1;
      rec = random_record();
      if (k < 16) expected.push_back(rec);
    end
    @(negedge clk);
    rec_valid = 1'b0;
    repeat (4) @(negedge clk);
    expect_reg(AddrLogStatus, 32'h0000_1000, "status with the FIFO full");
    expect_reg(AddrLogOvf, 4, "drops with the FIFO full");
    reg_write(AddrLogOvf, 0);
    aw_ready_pct = 100;
    w_ready_pct  = 100;
    b_delay_max  = 0;
    reg_write(AddrLogSize, 64);
    sw_tail = 0;
    reg_write(AddrLogCtrl, 1);
    beats = 0;
    gaps  = 0;
    while (beats < 32) begin
      @(posedge clk);
      if (wvalid && wready) beats++;
      else if (beats > 0) gaps++;
    end
    if (gaps != 0) fail($sformatf("%0d idle cycles between beats of a ready slave", gaps));
    consume(64, 16);
    wait_idle();

    // Error response with writes outstanding
    hold_b = 1;
    for (int k = 0; k < 6; k++) begin
      error_records[k] = random_record();
      push(error_records[k], 0);
    end
    do begin
      @(negedge clk);
    end while (aw_count - b_count < 4 || w_count - b_count < 4);
    expect_reg(AddrLogStatus, 32'h0000_0241, "status with 4 writes outstanding");
    reg_read(AddrLogHead, value);
    head_before = value;
    error_plan.push_back(RespSlverr);
    error_plan.push_back(RespDecerr);
    buserr_pulses = 0;
    hold_b = 0;
    wait_idle();
    repeat (4) @(negedge clk);
    if (buserr_pulses != 1) fail($sformatf("%0d bus error pulses, expected 1", buserr_pulses));
    expect_reg(AddrLogHead, head_before, "head after the error");
    expect_reg(AddrLogCtrl, 0, "enable after the error");
    expect_reg(AddrLogStatus, 32'h0000_0202, "status after the error");
    expect_reg(AddrLogOvf, 4, "drops after the error");
    // The two records left in the FIFO go to the failed slot and the next one
    sw_tail = head_before;
    reg_write(AddrLogTail, sw_tail);
    expected.delete();
    expected.push_back(error_records[4]);
    expected.push_back(error_records[5]);
    reg_write(AddrLogCtrl, 1);
    reg_read(AddrLogStatus, value);
    if (value[1] !== 1'b0) fail("BUSERR still set after ENABLE was written");
    consume(64, 2);
    wait_idle();
    expect_reg(AddrLogHead, (head_before + 2) % 64, "head after resuming");

    // Reset with bursts outstanding
    hold_b = 1;
    w_ready_pct = 50;
    for (int k = 0; k < 4; k++) push(random_record(), 0);
    do begin
      @(negedge clk);
    end while (aw_count - b_count < 2);
    #2;
    rst_n = 1'b0;
    #1;
    if (awvalid !== 1'b0 || wvalid !== 1'b0) fail("valid after reset asserted");
    hold_b = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    expect_reg(AddrLogStatus, 32'h0, "status after reset");
    expect_reg(AddrLogHead, 0, "head after reset");
    expect_reg(AddrLogOvf, 0, "drops after reset");
    repeat (20) @(negedge clk);
    if (awvalid !== 1'b0 || wvalid !== 1'b0) fail("writes after reset");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // WATCHDOG

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", Watchdog);
    $finish;
  end

endmodule
