// Hashed tables of the small and large builds against their view models.
module tb_hash_table;

  import wg_pkg::*;

  localparam longint unsigned Watchdog = 2_000_000;

  logic clk = 1'b0;
  longint unsigned cycle = 0;
  logic ipv6_done;
  logic canrt_done;
  logic large_done;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // TABLES

  hash_env #(
      .Build    (BUILD_SMALL),
      .KeyW     (Ipv6KeyW),
      .ResW     (LabelW),
      .Buckets  (build_cfg(BUILD_SMALL).label_buckets),
      .Label    (1'b1),
      .RandomOps(1600),
      .DoFill   (1'b1),
      .Name     ("ipv6 labels, small")
  ) u_ipv6 (
      .clk (clk),
      .done(ipv6_done)
  );

  hash_env #(
      .Build    (BUILD_SMALL),
      .KeyW     (CanRouteKeyW),
      .ResW     (RouteResW),
      .Buckets  (build_cfg(BUILD_SMALL).canrt_buckets),
      .Label    (1'b0),
      .RandomOps(1600),
      .DoFill   (1'b1),
      .Name     ("can route, small")
  ) u_canrt (
      .clk (clk),
      .done(canrt_done)
  );

  hash_env #(
      .Build    (BUILD_LARGE),
      .KeyW     (CanRouteKeyW),
      .ResW     (RouteResW),
      .Buckets  (build_cfg(BUILD_LARGE).canrt_buckets),
      .Label    (1'b0),
      .RandomOps(400),
      .DoFill   (1'b0),
      .Name     ("can route, large")
  ) u_large (
      .clk (clk),
      .done(large_done)
  );

  initial begin
    wait (ipv6_done && canrt_done && large_done);
    repeat (4) @(negedge clk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
