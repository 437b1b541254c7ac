// Two disjoint full rated policies in the two views of every hashed table.
module tb_hash_full;

  import wg_pkg::*;

  localparam longint unsigned Watchdog = 1_000_000;
  localparam int unsigned Tables = 9;

  // Rated entries of the stream identity table, kept apart from its bucket count
  localparam int unsigned StreamRatedSmall = 256;
  localparam int unsigned StreamRatedLarge = 1024;

  logic clk = 1'b0;
  longint unsigned cycle = 0;
  logic [Tables-1:0] done;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // SMALL BUILD

  hash_env #(
      .Build    (BUILD_SMALL),
      .KeyW     (MacVlanKeyW),
      .ResW     (LabelW),
      .Buckets  (build_cfg(BUILD_SMALL).label_buckets),
      .Label    (1'b1),
      .FullCases(1'b1),
      .Name     ("mac labels, small")
  ) u_mac (
      .clk (clk),
      .done(done[0])
  );

  hash_env #(
      .Build    (BUILD_SMALL),
      .KeyW     (Ipv4KeyW),
      .ResW     (LabelW),
      .Buckets  (build_cfg(BUILD_SMALL).label_buckets),
      .Label    (1'b1),
      .FullCases(1'b1),
      .Name     ("ipv4 labels, small")
  ) u_ipv4 (
      .clk (clk),
      .done(done[1])
  );

  hash_env #(
      .Build    (BUILD_SMALL),
      .KeyW     (Ipv6KeyW),
      .ResW     (LabelW),
      .Buckets  (build_cfg(BUILD_SMALL).label_buckets),
      .Label    (1'b1),
      .FullCases(1'b1),
      .Name     ("ipv6 labels, small")
  ) u_ipv6 (
      .clk (clk),
      .done(done[2])
  );

  hash_env #(
      .Build    (BUILD_SMALL),
      .KeyW     (MacVlanKeyW),
      .ResW     (RouteResW),
      .Buckets  (build_cfg(BUILD_SMALL).label_buckets),
      .Label    (1'b0),
      .FullCases(1'b1),
      .Name     ("fdb, small")
  ) u_fdb (
      .clk (clk),
      .done(done[3])
  );

  hash_env #(
      .Build    (BUILD_SMALL),
      .KeyW     (CanRouteKeyW),
      .ResW     (RouteResW),
      .Buckets  (build_cfg(BUILD_SMALL).canrt_buckets),
      .Label    (1'b0),
      .FullCases(1'b1),
      .Name     ("can route, small")
  ) u_canrt (
      .clk (clk),
      .done(done[4])
  );

  // LARGE BUILD

  hash_env #(
      .Build    (BUILD_LARGE),
      .KeyW     (Ipv6KeyW),
      .ResW     (LabelW),
      .Buckets  (build_cfg(BUILD_LARGE).label_buckets),
      .Label    (1'b1),
      .FullCases(1'b1),
      .Name     ("ipv6 labels, large")
  ) u_ipv6_large (
      .clk (clk),
      .done(done[5])
  );

  hash_env #(
      .Build    (BUILD_LARGE),
      .KeyW     (CanRouteKeyW),
      .ResW     (RouteResW),
      .Buckets  (build_cfg(BUILD_LARGE).canrt_buckets),
      .Label    (1'b0),
      .FullCases(1'b1),
      .Name     ("can route, large")
  ) u_canrt_large (
      .clk (clk),
      .done(done[6])
  );

  // STREAM IDENTITY TABLE

  hash_env #(
      .Build    (BUILD_SMALL),
      .KeyW     (StreamKeyW),
      .ResW     (FilterW),
      .Buckets  (build_cfg(BUILD_SMALL).stream_buckets),
      .Label    (1'b0),
      .FullCases(1'b1),
      .RatedSet (StreamRatedSmall),
      .Name     ("stream identity, small")
  ) u_stream (
      .clk (clk),
      .done(done[7])
  );

  hash_env #(
      .Build    (BUILD_LARGE),
      .KeyW     (StreamKeyW),
      .ResW     (FilterW),
      .Buckets  (build_cfg(BUILD_LARGE).stream_buckets),
      .Label    (1'b0),
      .FullCases(1'b1),
      .RatedSet (StreamRatedLarge),
      .Name     ("stream identity, large")
  ) u_stream_large (
      .clk (clk),
      .done(done[8])
  );

  initial begin
    wait (&done);
    repeat (4) @(negedge clk);
    $display("all tables done after %0d cycles", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
