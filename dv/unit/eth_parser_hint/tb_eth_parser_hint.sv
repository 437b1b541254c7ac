// Length hint of the Ethernet parser near the top of its range, where it saturates.
module tb_eth_parser_hint;
  import wg_pkg::*;

  localparam int unsigned Port = 1;
  localparam int unsigned RandomFrames = 400;
  localparam int unsigned Watchdog = 100000;
  localparam int unsigned Window = 128;
  localparam int unsigned HintMax = 65535;

  // DUT

  logic clk;
  logic rst_n;
  logic [63:0] tdata;
  logic [7:0] tkeep;
  logic tlast;
  logic tvalid;
  logic tready;
  logic hdr_done;
  logic req_valid;
  lookup_req_t req;

  wg_eth_parser #(
      .Build(BUILD_LARGE),
      .Port (Port)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .open_i        (1'b1),
      .s_tdata_i     (tdata),
      .s_tkeep_i     (tkeep),
      .s_tlast_i     (tlast),
      .s_tvalid_i    (tvalid),
      .s_tready_o    (tready),
      .hdr_done_o    (hdr_done),
      .alloc_ok_i    (1'b1),
      .alloc_handle_i('0),
      .req_valid_o   (req_valid),
      .req_o         (req)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int unsigned checked;
  int unsigned saturated;

  function automatic void fail(string reason);
    $display("TEST FAILED: %s", reason);
    $finish;
  endfunction

  // FRAME AND MODEL

  // One 128-byte or shorter snoop with the IP length field set
  task automatic run_frame(int unsigned length, int unsigned tags, bit ipv6, int unsigned field);
    logic [7:0] data[];
    int unsigned l2;
    int unsigned want_hint;
    bit want_exact;
    data = new[length];
    foreach (data[i]) data[i] = 8'($urandom);
    l2 = 14 + 4 * tags;
    for (int unsigned t = 0; t < tags; t++) begin
      data[12+4*t] = 8'h81;
      data[13+4*t] = 8'h00;
    end
    data[l2-2] = ipv6 ? 8'h86 : 8'h08;
    data[l2-1] = ipv6 ? 8'hDD : 8'h00;
    if (ipv6) begin
      data[l2+4] = 8'(field >> 8);
      data[l2+5] = 8'(field);
    end else begin
      data[l2+2] = 8'(field >> 8);
      data[l2+3] = 8'(field);
    end

    want_exact = length < Window;
    if (want_exact) want_hint = length + 4;
    else if (ipv6) want_hint = field + 40 + l2 + 4;
    else want_hint = field + l2 + 4;
    if (want_hint > HintMax) begin
      want_hint = HintMax;
      saturated++;
    end

    // Drive the snoop
    for (int unsigned beat = 0; beat < (length + 7) / 8; beat++) begin
      logic [7:0] beat_keep;
      logic [63:0] beat_data;

      // Each beat is written whole, because Verilator kept only the last of several
      // nonblocking writes to parts of one vector
      for (int unsigned lane = 0; lane < 8; lane++) begin
        beat_keep[lane] = (beat * 8 + lane < length);
        beat_data[8*lane+:8] = (beat * 8 + lane < length) ? data[beat*8+lane] : 8'($urandom);
      end
      tvalid <= 1'b1;
      tlast  <= (beat == (length + 7) / 8 - 1);
      tkeep  <= beat_keep;
      tdata  <= beat_data;
      @(posedge clk);
      while (!tready) @(posedge clk);
    end
    tvalid <= 1'b0;
    tlast  <= 1'b0;

    repeat (ParserLat) @(posedge clk);
    if (!req_valid) fail("no request");
    if (req.kind !== (ipv6 ? KIND_IPV6 : KIND_IPV4)) fail($sformatf("kind %s", req.kind.name()));
    if (req.eth.length_exact !== want_exact || req.eth.length_hint !== 16'(want_hint)) begin
      fail($sformatf(
           "%s length field %0d, %0d tags, %0d bytes: hint %0d exact %b, model %0d %b",
           ipv6 ? "IPv6" : "IPv4",
           field,
           tags,
           length,
           req.eth.length_hint,
           req.eth.length_exact,
           want_hint,
           want_exact
           ));
    end
    checked++;
    @(posedge clk);
  endtask

  // SEQUENCE

  initial begin
    int unsigned top;
    rst_n = 1'b0;
    tvalid = 1'b0;
    tdata = '0;
    tkeep = '0;
    tlast = 1'b0;
    checked = 0;
    saturated = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // Every length field around the point where the hint reaches 65535
    for (int unsigned tags = 0; tags < 3; tags++) begin
      for (int v6 = 0; v6 < 2; v6++) begin
        top = HintMax - (14 + 4 * tags) - 4 - (v6 ? 40 : 0);
        for (int unsigned field = top - 3; field <= top + 3; field++) begin
          run_frame(Window, tags, v6 == 1, field);
        end
        run_frame(Window, tags, v6 == 1, 65535);
        run_frame(Window, tags, v6 == 1, 0);
        run_frame(100, tags, v6 == 1, 65535);
      end
    end

    for (int unsigned n = 0; n < RandomFrames; n++) begin
      run_frame(($urandom_range(3) == 0) ? $urandom_range(Window - 1, 70) : Window, $urandom_range(2
                ), 1'($urandom), ($urandom_range(1) == 0) ? $urandom_range(65535, 65400
                ) : $urandom_range(65535));
    end

    if (saturated == 0) fail("no saturated hint");
    $display("%0d requests checked, %0d with a saturated hint", checked, saturated);
    $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", Watchdog);
    $finish;
  end

endmodule
