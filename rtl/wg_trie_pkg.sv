// Stored word layouts of the route trie, sized by the build.
package wg_trie_pkg;

  import wg_pkg::*;

  // WORDS
  // The widths follow the build, so the layouts sit in a class that each
  // trie module specializes with its own Build parameter. Membership bits
  // and then the repair marks sit above each word's content.

  // verilator lint_off DECLFILENAME
  virtual class trie_words #(
      parameter build_e Build = BUILD_LARGE
  );
    localparam int unsigned NodeIdxW = $clog2(build_cfg(Build).trie_nodes);
    localparam int unsigned EntryIdxW = $clog2(build_cfg(Build).trie_entries);
    localparam int unsigned ResultIdxW = $clog2(build_cfg(Build).trie_results);
    localparam int unsigned NumViews = 2;
    localparam int unsigned StrideSlots = 256;
    localparam int unsigned MarkW = 2 * NumViews;  // membership and repair marks

    typedef struct packed {
      logic [NumViews-1:0] repaired;
      logic [NumViews-1:0] member;
      logic [EntryIdxW-1:0] base;
      logic [StrideSlots-1:0] bitmap;
    } node_word_t;

    typedef struct packed {
      logic [NumViews-1:0] repaired;
      logic [NumViews-1:0] member;
      logic [ResultIdxW-1:0] result;
      logic result_valid;
      logic [NodeIdxW-1:0] child;
      logic child_valid;
    } entry_word_t;

    typedef struct packed {
      logic [NumViews-1:0] repaired;
      logic [NumViews-1:0] member;
      route_res_t route;
    } result_word_t;

    localparam int unsigned NodeWordW = $bits(node_word_t);  // widest word
    localparam int unsigned EntryWordW = $bits(entry_word_t);
    localparam int unsigned ResultWordW = $bits(result_word_t);
  endclass
  // verilator lint_on DECLFILENAME

endpackage
