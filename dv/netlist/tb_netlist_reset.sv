// Reset of wg_top or its netlist from an unknown state, with every control output checked for X and Z.
module tb_netlist_reset;
  import wg_pkg::*;

`ifdef WG_BENCH_FORMAL
  localparam build_e Build = BUILD_FORMAL;
`elsif WG_BENCH_LARGE
  localparam build_e Build = BUILD_LARGE;
`else
  localparam build_e Build = BUILD_SMALL;
`endif
  localparam int unsigned NumEth = num_eth(Build);
  localparam int unsigned NumCan = build_cfg(Build).num_can;
  localparam int unsigned NumPorts = num_ports(Build);
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned AfterOpen = 400;  // cycles checked past the open cycle
  localparam int unsigned OpenLimit = 40000;

  // DUT
  // Every input but the reset is idle and known from the start

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  wg_top_io #(
      .Build(Build)
  ) u_io (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  wg_axil_if u_axil (
      .clk_i  (clk),
      .cycle_i(cycle)
  );

  initial begin
    u_axil.awaddr  = '0;
    u_axil.awvalid = 1'b0;
    u_axil.wdata   = '0;
    u_axil.wstrb   = '0;
    u_axil.wvalid  = 1'b0;
    u_axil.araddr  = '0;
    u_axil.arvalid = 1'b0;
  end

  wg_top_bench #(
      .Build(Build)
  ) u_bench (
      .io  (u_io),
      .axil(u_axil)
  );

  // CLOCK

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
    end
  end

  // CONTROL OUTPUTS

  typedef struct {
    string name;
    logic [63:0] value;
    logic [63:0] known;  // bits that must not be X or Z
    logic [63:0] low_in_reset;  // bits the reset holds low
  } control_t;

  function automatic logic [63:0] ones(int unsigned width);
    return (64'd1 << width) - 64'd1;
  endfunction

  function automatic void gather(ref control_t controls[$]);
    controls.delete();
    controls.push_back('{"eth_tready_o", 64'(u_io.eth_tready), ones(NumEth), ones(NumEth)});
    controls.push_back('{"can_ready_o", 64'(u_io.can_ready), ones(NumCan), ones(NumCan)});
    controls.push_back('{"desc_valid_o", 64'(u_io.desc_valid), ones(NumPorts), ones(NumPorts)});
    controls.push_back('{"end_valid_o", 64'(u_io.end_valid), ones(NumEth), ones(NumEth)});
    controls.push_back('{"s_axil_awready_o", 64'(u_axil.awready), 64'd1, 64'd1});
    controls.push_back('{"s_axil_wready_o", 64'(u_axil.wready), 64'd1, 64'd1});
    controls.push_back('{"s_axil_bvalid_o", 64'(u_axil.bvalid), 64'd1, 64'd1});
    controls.push_back('{"s_axil_arready_o", 64'(u_axil.arready), 64'd1, 64'd1});
    controls.push_back('{"s_axil_rvalid_o", 64'(u_axil.rvalid), 64'd1, 64'd1});
    controls.push_back('{"m_axi_awvalid_o", 64'(u_io.m_awvalid), 64'd1, 64'd1});
    controls.push_back('{"m_axi_wvalid_o", 64'(u_io.m_wvalid), 64'd1, 64'd1});
    controls.push_back('{"m_axi_bready_o", 64'(u_io.m_bready), 64'd1, 64'd0});
    controls.push_back('{"irq_o", 64'(u_io.irq), ones(NumIrq), ones(NumIrq)});
  endfunction

  int unsigned errors = 0;
  int unsigned reports = 0;

  task automatic fail(string what);
    errors++;
    if (reports < 40) begin
      reports++;
      $display("TEST FAILED: %s (cycle %0d)", what, cycle);
    end
  endtask

  task automatic check_controls(input logic in_reset);
    control_t controls[$];
    gather(controls);
    foreach (controls[i]) begin
      for (int unsigned b = 0; b < 64; b++) begin
        if (controls[i].known[b] && $isunknown(controls[i].value[b])) begin
          fail($sformatf("%s[%0d] is %b", controls[i].name, b, controls[i].value[b]));
        end else if (in_reset && controls[i].low_in_reset[b] && controls[i].value[b] !== 1'b0) begin
          fail($sformatf("%s[%0d] is %b in reset", controls[i].name, b, controls[i].value[b]));
        end
      end
    end
  endtask

  // SEQUENCE
  // The reset input is unknown until just before the first clock edge, as at
  // power-up, so assertions of the RTL are already disabled at that edge.

  initial begin
    longint unsigned release_cycle;
    longint unsigned open_cycle;
    logic open_seen;

    rst_n = 1'bx;
    #2 rst_n = 1'b0;
    @(negedge clk);
    for (int unsigned c = 1; c < ResetCycles; c++) begin
      check_controls(1'b1);
      @(negedge clk);
    end
    rst_n = 1'b1;
    release_cycle = cycle;

    // Known from the first cycle after release, through the open cycle
    open_seen = 1'b0;
    open_cycle = 0;
    @(negedge clk);
    while (!(open_seen && cycle >= open_cycle + AfterOpen) && cycle < release_cycle + OpenLimit) begin
      check_controls(1'b0);
      if (!open_seen && u_io.eth_tready[0] === 1'b1) begin
        open_seen  = 1'b1;
        open_cycle = cycle;
        $display("open cycle %0d, %0d cycles after release", cycle, cycle - release_cycle);
      end
      @(negedge clk);
    end
    if (!open_seen) fail($sformatf("ports not open %0d cycles after release", OpenLimit));
    $display("controls checked in %0d cycles after release", cycle - release_cycle);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
