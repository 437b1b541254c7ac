// Arbiter check for one width against a model that searches on from the last grant.
module rr_arbiter_width_check #(
    parameter int unsigned Width = 4,
    parameter int unsigned NumCycles = 6000
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic start_i,
    output logic done_o,
    output int   errors_o,
    output int   grants_o
);

  logic mid_reset;
  logic dut_rst_n;
  logic [Width-1:0] req;
  logic enable;
  logic [Width-1:0] grant;

  assign dut_rst_n = rst_ni && !mid_reset;

  wg_rr_arbiter #(
      .Width(Width)
  ) u_dut (
      .clk_i   (clk_i),
      .rst_ni  (dut_rst_n),
      .req_i   (req),
      .enable_i(enable),
      .grant_o (grant)
  );

  // MODEL
  // Index of the last grant. Reset leaves it at the top source, so the search starts at 0.

  int unsigned last;

  function automatic logic [Width-1:0] expected_grant();
    logic [Width-1:0] result;
    int unsigned source;
    result = '0;
    if (enable) begin
      for (int unsigned step = 1; step <= Width; step++) begin
        source = (last + step) % Width;
        if (req[source]) begin
          result[source] = 1'b1;
          break;
        end
      end
    end
    return result;
  endfunction

  function automatic int unsigned index_of(logic [Width-1:0] onehot);
    for (int unsigned source = 0; source < Width; source++) begin
      if (onehot[source]) begin
        return source;
      end
    end
    return 0;
  endfunction

  task automatic fail(input string what);
    errors_o++;
    if (errors_o <= 10) begin
      $display("TEST FAILED: width %0d: %s", Width, what);
    end
  endtask

  // TRAFFIC
  // Request density, enable rate and whether a request is held until its grant change every
  // 200 cycles. The arbiter is reset once more in the middle of the run.

  initial begin
    int unsigned req_rate;
    int unsigned enable_rate;
    logic hold;
    logic [Width-1:0] expected;
    int wraps;
    int blocked;
    done_o = 1'b0;
    errors_o = 0;
    grants_o = 0;
    wraps = 0;
    blocked = 0;
    req = '0;
    enable = 1'b0;
    req_rate = 8;
    enable_rate = 16;
    hold = 1'b0;
    mid_reset = 1'b0;
    last = Width - 1;
    wait (start_i);

    for (int unsigned cycle = 0; cycle < NumCycles; cycle++) begin
      if (cycle == NumCycles / 2) begin
        mid_reset = 1'b1;
        last = Width - 1;
        #1;
        mid_reset = 1'b0;
      end
      if (cycle % 200 == 0) begin
        req_rate = $urandom_range(16);
        enable_rate = $urandom_range(16, 4);
        hold = $urandom_range(1);
      end
      for (int unsigned source = 0; source < Width; source++) begin
        if (!hold || !req[source]) begin
          req[source] = ($urandom_range(15) < req_rate);
        end
      end
      enable = ($urandom_range(15) < enable_rate);
      #1;

      expected = expected_grant();
      if (grant !== expected) begin
        fail($sformatf(
             "cycle %0d: req %b enable %b last %0d, grant %b, expected %b",
             cycle,
             req,
             enable,
             last,
             grant,
             expected
             ));
      end
      if (!enable && req != '0) begin
        blocked++;
      end

      // The model moves on after the edge, so the flops sample the inputs of this cycle
      @(posedge clk_i);
      #1;
      if (expected != '0) begin
        if (index_of(expected) <= last) begin
          wraps++;
        end
        last = index_of(expected);
        grants_o++;
        req &= ~expected;
      end
    end
    enable = 1'b0;
    req = '0;
    $display("width %0d: %0d grants checked, %0d wrapped, %0d cycles disabled with requests",
             Width, grants_o, wraps, blocked);
    if (grants_o < int'(NumCycles / 4) || wraps < int'(NumCycles / (8 * Width)) || blocked == 0) begin
      fail("too few grants, wraps or disabled cycles seen");
    end
    done_o = 1'b1;
  end

endmodule
