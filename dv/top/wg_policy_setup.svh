// Policy writes through table commands and global registers, included after the host model.

  localparam bit [15:0] RegDefaultAction = 16'h0300;

  // POLICY SET-UP

  task automatic globals_put(globals_t g);
    wr(RegDefaultAction, g.default_action);
    wr(RegDefaultAction + 4, g.default_route.egress);
    wr(RegDefaultAction + 8, {21'h0, g.default_route.queue, g.default_route.tunnel});
    wr(RegDefaultAction + 12, g.safe_action);
    wr(RegDefaultAction + 16, g.safe_route.egress);
    wr(RegDefaultAction + 20, {21'h0, g.safe_route.queue, g.safe_route.tunnel});
    wr(RegDefaultAction + 24, g.router_mac[31:0]);
    wr(RegDefaultAction + 28, {16'h0, g.router_mac[47:32]});
  endtask

  // Default action and route with the router address, leaving the safe action as it is
  task automatic defaults_put(globals_t g);
    wr(RegDefaultAction, g.default_action);
    wr(RegDefaultAction + 4, g.default_route.egress);
    wr(RegDefaultAction + 8, {21'h0, g.default_route.queue, g.default_route.tunnel});
    wr(RegDefaultAction + 24, g.router_mac[31:0]);
    wr(RegDefaultAction + 28, {16'h0, g.router_mac[47:32]});
  endtask

  task automatic rule_put(int index, bit [127:0] value, bit [127:0] mask, bit valid,
                          bit [31:0] action);
    table_ok(0, TBL_WRITE, 0, index, 0, {63'h0, valid, mask, value}, 9);
    table_ok(0, TBL_WRITE, 1, index, 0, 320'(action), 1);
  endtask

  // Rows and actions of one ACL bank cleared by fills
  task automatic acl_clear(int rules);
    table_ok(0, TBL_FILL, 0, 0, rules, '0, 9);
    table_ok(0, TBL_FILL, 1, 0, rules, '0, 1);
  endtask

  task automatic hash_insert(int table_id, bit [127:0] key, bit [63:0] result);
    table_ok(table_id, TBL_INSERT, 0, 0, 0, {128'h0, result, key}, 6);
  endtask

  task automatic hash_delete(int table_id, bit [127:0] key);
    table_ok(table_id, TBL_DELETE, 0, 0, 0, 320'(key), 4);
  endtask

  // TRIE WORDS

  task automatic trie_node_put(int index, wg_ref_pkg::trie_node_t item);
    table_ok(6, TBL_WRITE, 0, index, 0, {46'h0, item.member, item.base, item.bitmap}, 9);
  endtask

  task automatic trie_entry_put(int index, wg_ref_pkg::trie_entry_t item);
    table_ok(6, TBL_WRITE, 1, index, 0, {
             284'h0, item.member, item.result, item.result_valid, item.child, item.child_valid}, 2);
  endtask

  task automatic trie_result_put(int index, wg_ref_pkg::trie_result_t item);
    table_ok(6, TBL_WRITE, 2, index, 0, {255'h0, item.member, 20'h0, item.route}, 3);
  endtask

  task automatic trie_root_put(int family, bit valid, bit [15:0] root);
    table_ok(6, TBL_WRITE, 3, family, 0, {303'h0, valid, root}, 1);
  endtask
