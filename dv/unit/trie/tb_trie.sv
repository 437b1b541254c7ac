// Route trie test on the small build.
module tb_trie;

  localparam int unsigned NumCases = 3;
  localparam string Cases[NumCases] = '{
      "dv/tests/cases/trie_vehicle.txt",
      "dv/tests/cases/trie_random.txt",
      "dv/tests/cases/trie_small_capacity.txt"
  };

  trie_bench #(
      .Build(wg_pkg::BUILD_SMALL),
      .NumCases(NumCases),
      .Cases(Cases),
      .RunFaults(1'b1),
      .WatchdogCycles(3_000_000)
  ) u_bench ();

endmodule
