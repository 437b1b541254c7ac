// Kick-path inserts of the small-build hashed tables against their view models.
module tb_hash_cuckoo;

  import wg_pkg::*;

  localparam longint unsigned Watchdog = 3_000_000;

  logic clk = 1'b0;
  longint unsigned cycle = 0;
  logic ipv6_done;
  logic canrt_done;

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
      .Build  (BUILD_SMALL),
      .KeyW   (Ipv6KeyW),
      .ResW   (LabelW),
      .Buckets(build_cfg(BUILD_SMALL).label_buckets),
      .Label    (1'b1),
      .KickCases(1'b1),
      .Rounds   (48),
      .Name   ("ipv6 labels, small")
  ) u_ipv6 (
      .clk (clk),
      .done(ipv6_done)
  );

  hash_env #(
      .Build  (BUILD_SMALL),
      .KeyW   (CanRouteKeyW),
      .ResW   (RouteResW),
      .Buckets(build_cfg(BUILD_SMALL).canrt_buckets),
      .Label    (1'b0),
      .KickCases(1'b1),
      .Rounds   (48),
      .Name   ("can route, small")
  ) u_canrt (
      .clk (clk),
      .done(canrt_done)
  );

  initial begin
    wait (ipv6_done && canrt_done);
    repeat (4) @(negedge clk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
