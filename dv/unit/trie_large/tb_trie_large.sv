// Route trie capacity test on the large build.
module tb_trie_large;

  localparam int unsigned NumCases = 1;
  localparam string Cases[NumCases] = '{"dv/tests/cases/trie_large_capacity.txt"};

  trie_bench #(
      .Build(wg_pkg::BUILD_LARGE),
      .NumCases(NumCases),
      .Cases(Cases),
      .RunFaults(1'b0),
      .WatchdogCycles(3_000_000)
  ) u_bench ();

endmodule
