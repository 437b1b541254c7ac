// Transaction-level reference model of the Wight-ACL tables, decisions and checksums.
package wg_ref_pkg;
  import wg_pkg::*;

  typedef byte unsigned byte_q_t[$];

  // CRC-32

  function automatic bit [31:0] crc32_byte(bit [31:0] crc, byte unsigned data);
    crc = crc ^ 32'(data);
    for (int i = 0; i < 8; i++) begin
      crc = crc[0] ? ((crc >> 1) ^ 32'hEDB88320) : (crc >> 1);
    end
    return crc;
  endfunction

  bit [31:0] crc_table[256];
  bit crc_table_ready = 0;

  function automatic bit [31:0] crc32(const ref byte_q_t data);
    bit [31:0] crc = 32'hFFFFFFFF;
    if (!crc_table_ready) begin
      for (int i = 0; i < 256; i++) crc_table[i] = crc32_byte(32'h0, byte'(i));
      crc_table_ready = 1;
    end
    foreach (data[i]) crc = (crc >> 8) ^ crc_table[crc[7:0]^data[i]];
    return ~crc;
  endfunction

  // Little-endian bytes of the low count bytes of a value
  function automatic void push_le(ref byte_q_t data, input bit [319:0] value, input int count);
    for (int i = 0; i < count; i++) data.push_back(value[8*i+:8]);
  endfunction

  // TRIE ITEMS

  typedef struct {
    bit family;  // 0 IPv4, 1 IPv6
    bit [63:0] addr;  // left aligned: IPv4 in [63:32], IPv6 bits 127:64
    int len;
    route_res_t route;
  } prefix_t;

  typedef struct {
    bit [255:0] bitmap;
    bit [15:0]  base;
    bit [1:0]   member;
  } trie_node_t;

  typedef struct {
    bit child_valid;
    bit [15:0] child;
    bit result_valid;
    bit [15:0] result;
    bit [1:0] member;
  } trie_entry_t;

  typedef struct {
    route_res_t route;
    bit [1:0]   member;
  } trie_result_t;

  // Image of one compiled family, written by the host into one view
  class TrieImage;
    int node_index[$];
    trie_node_t nodes[$];
    int entry_index[$];
    trie_entry_t entries[$];
    int result_index[$];
    trie_result_t results[$];
    bit root_valid;
    bit [15:0] root;
  endclass

  // Stride-8 compile of one family with run-compressed nodes, allocated from the given bases
  function automatic TrieImage trie_compile(prefix_t prefixes[$], bit family, int node_next,
                                            int entry_next, int result_next);
    TrieImage image = new();
    int levels = family ? 8 : 4;
    prefix_t list[$];
    int result_of[$];
    int work_level[$];
    bit [63:0] work_path[$];
    int work_node[$];

    foreach (prefixes[i]) begin
      if (prefixes[i].family == family) list.push_back(prefixes[i]);
    end
    image.root_valid = 0;
    image.root = '0;
    if (list.size() == 0) return image;

    foreach (list[i]) begin
      trie_result_t result;
      result.route  = list[i].route;
      result.member = '0;
      image.result_index.push_back(result_next);
      image.results.push_back(result);
      result_of.push_back(result_next);
      result_next++;
    end

    image.root_valid = 1;
    image.root = 16'(node_next);
    work_level.push_back(0);
    work_path.push_back('0);
    work_node.push_back(node_next);
    node_next++;

    while (work_level.size() > 0) begin
      int level = work_level.pop_front();
      bit [63:0] path = work_path.pop_front();
      int node = work_node.pop_front();
      trie_entry_t slot_entry[256];
      bit [63:0] slot_path[256];
      bit [63:0] top_mask;
      trie_node_t record;
      int run_base = entry_next;
      int depth = 8 * (level + 1);

      top_mask = ~(64'hFFFF_FFFF_FFFF_FFFF >> depth);
      for (int k = 0; k < 256; k++) begin
        int best_len = -1;
        bit need_child = 0;
        slot_path[k]  = path | (64'(k) << (64 - depth));
        slot_entry[k] = '{default: '0};
        foreach (list[i]) begin
          bit [63:0] prefix_mask = (list[i].len == 0) ? '0 :
              ~(64'hFFFF_FFFF_FFFF_FFFF >> list[i].len);
          if (list[i].len > depth - 8 && list[i].len <= depth &&
              ((list[i].addr ^ slot_path[k]) & prefix_mask) == 0 && list[i].len > best_len) begin
            best_len = list[i].len;
            slot_entry[k].result_valid = 1;
            slot_entry[k].result = 16'(result_of[i]);
          end
          if (list[i].len > depth && level < levels - 1 &&
              ((list[i].addr ^ slot_path[k]) & top_mask) == 0) begin
            need_child = 1;
          end
        end
        slot_entry[k].child_valid = need_child;
      end

      // Children take node numbers in slot order
      for (int k = 0; k < 256; k++) begin
        if (slot_entry[k].child_valid) begin
          slot_entry[k].child = 16'(node_next);
          work_level.push_back(level + 1);
          work_path.push_back(slot_path[k]);
          work_node.push_back(node_next);
          node_next++;
        end
      end

      // Runs of equal entries share one entry
      record.bitmap = '0;
      record.base   = 16'(run_base);
      record.member = '0;
      for (int k = 0; k < 256; k++) begin
        if (k == 0 || slot_entry[k] != slot_entry[k-1]) begin
          record.bitmap[k] = 1;
          image.entry_index.push_back(entry_next);
          image.entries.push_back(slot_entry[k]);
          entry_next++;
        end
      end
      image.node_index.push_back(node);
      image.nodes.push_back(record);
    end
    return image;
  endfunction

  // VIEW STATE

  class View;
    bit [127:0] acl_value[];
    bit [127:0] acl_mask[];
    bit acl_valid[];
    bit [31:0] acl_action[];
    bit [7:0] mac_label[bit [59:0]];
    bit [7:0] ipv4_label[bit [31:0]];
    bit [7:0] ipv6_label[bit [127:0]];
    route_res_t fdb[bit [59:0]];
    route_res_t canrt[bit [34:0]];
    prefix_t prefixes[$];
    bit [16:0] root[2];  // {valid, node}
    globals_t globals;
    bit [63:0] policer_cfg[];

    function new(int rules, int policers);
      acl_value = new[rules];
      acl_mask = new[rules];
      acl_valid = new[rules];
      acl_action = new[rules];
      policer_cfg = new[policers];
      clear();
    endfunction

    function void clear();
      foreach (acl_value[i]) begin
        acl_value[i]  = '0;
        acl_mask[i]   = '0;
        acl_valid[i]  = 0;
        acl_action[i] = '0;
      end
      foreach (policer_cfg[i]) policer_cfg[i] = '0;
      mac_label.delete();
      ipv4_label.delete();
      ipv6_label.delete();
      fdb.delete();
      canrt.delete();
      prefixes.delete();
      root[0] = '0;
      root[1] = '0;
      globals = '0;
    endfunction
  endclass

  // MODEL

  class Model;
    build_e build;
    int num_rules;
    int num_eth;
    int num_ports;
    int lanes;
    View view[2];
    trie_node_t nodes[];
    trie_entry_t entries[];
    trie_result_t results[];

    // Uncorrectable ACL words of each bank, by rule index
    bit acl_row_ue[2][int];
    bit acl_action_ue[2][int];

    // Lookups of a view that meet an uncorrectable or marked word: trie walks of a family,
    // and label lookups of a MAC+VLAN key
    bit trie_family_ue[2][2];
    bit mac_label_ue[2][bit [59:0]];

    function new(build_e build_sel);
      build_cfg_t cfg = build_cfg(build_sel);
      build = build_sel;
      num_rules = int'(wg_pkg::num_rules(build_sel));
      num_eth = int'(wg_pkg::num_eth(build_sel));
      num_ports = int'(wg_pkg::num_ports(build_sel));
      lanes = int'(cfg.acl_lanes);
      view[0] = new(num_rules, int'(cfg.num_policers));
      view[1] = new(num_rules, int'(cfg.num_policers));
      nodes = new[cfg.trie_nodes];
      entries = new[cfg.trie_entries];
      results = new[cfg.trie_results];
      boot();
    endfunction

    // Boot image of the reset and initialization
    function void boot();
      view[0].clear();
      view[1].clear();
      foreach (nodes[i]) nodes[i] = '{default: '0};
      foreach (entries[i]) entries[i] = '{default: '0};
      foreach (results[i]) results[i] = '{default: '0};
      for (int e = 0; e < 2; e++) begin
        acl_row_ue[e].delete();
        acl_action_ue[e].delete();
        mac_label_ue[e].delete();
        trie_family_ue[e] = '{0, 0};
      end
    endfunction

    // ACL key

    function acl_key_t acl_key(lookup_req_t req, bit epoch);
      acl_key_t key;
      View v = view[epoch];
      key.bits = '0;
      if (req.kind inside {KIND_CAN_CC, KIND_CAN_FD, KIND_CAN_XL}) begin
        key.can.id   = req.can.id;
        key.can.ide  = req.can.ide;
        key.can.rtr  = req.can.rtr;
        key.can.port = req.port;
        key.can.kind = req.kind;
        key.can.dlc  = req.can.dlc;
        key.can.sdt  = req.can.sdt;
        key.can.vcid = req.can.vcid;
        key.can.af   = req.can.af;
        key.can.data = req.can.data[63:40];
        return key;
      end
      if (v.mac_label.exists({req.eth.vid, req.eth.src_mac})) begin
        key.eth.l2_src_label = v.mac_label[{req.eth.vid, req.eth.src_mac}];
      end
      if (v.mac_label.exists({req.eth.vid, req.eth.dst_mac})) begin
        key.eth.l2_dst_label = v.mac_label[{req.eth.vid, req.eth.dst_mac}];
      end
      if (req.kind == KIND_IPV4) begin
        if (v.ipv4_label.exists(req.eth.src_ip[31:0])) begin
          key.eth.ip_src_label = v.ipv4_label[req.eth.src_ip[31:0]];
        end
        if (v.ipv4_label.exists(req.eth.dst_ip[31:0])) begin
          key.eth.ip_dst_label = v.ipv4_label[req.eth.dst_ip[31:0]];
        end
      end else if (req.kind == KIND_IPV6) begin
        if (v.ipv6_label.exists(req.eth.src_ip))
          key.eth.ip_src_label = v.ipv6_label[req.eth.src_ip];
        if (v.ipv6_label.exists(req.eth.dst_ip))
          key.eth.ip_dst_label = v.ipv6_label[req.eth.dst_ip];
      end
      key.eth.port = req.port;
      key.eth.kind = req.kind;
      key.eth.flags = req.flags;
      key.eth.non_first_fragment = req.eth.non_first_fragment;
      key.eth.vid = req.eth.vid;
      key.eth.pcp = req.eth.pcp;
      key.eth.ethertype = req.eth.ethertype;
      key.eth.ip_proto = req.eth.ip_proto;
      key.eth.dscp = req.eth.dscp;
      key.eth.l4_src = req.eth.l4_src;
      key.eth.l4_dst = req.eth.l4_dst;
      key.eth.tcp_flags = req.eth.tcp_flags;
      key.eth.l4_valid = req.eth.l4_valid;
      return key;
    endfunction

    // Lowest matching rule index of one bank
    function int acl_scan(acl_key_t key, bit epoch);
      View v = view[epoch];
      for (int i = 0; i < num_rules; i++) begin
        if (v.acl_valid[i] && ((key.bits ^ v.acl_value[i]) & v.acl_mask[i]) == '0) return i;
      end
      return -1;
    endfunction

    // Scan that honours uncorrectable words: a bad row before every match is a safe hit,
    // and so is a winner whose action word is bad. Bad rows after the winner are ignored.
    function int acl_scan_safe(acl_key_t key, bit epoch, output bit safe);
      View v = view[epoch];
      safe = 0;
      for (int i = 0; i < num_rules; i++) begin
        if (acl_row_ue[epoch].exists(i)) begin
          safe = 1;
          return i;
        end
        if (v.acl_valid[i] && ((key.bits ^ v.acl_value[i]) & v.acl_mask[i]) == '0) begin
          safe = acl_action_ue[epoch].exists(i);
          return i;
        end
      end
      return -1;
    endfunction

    function bit lpm(bit family, bit [63:0] addr, bit epoch, output route_res_t route);
      int best = -1;
      route = '0;
      foreach (view[epoch].prefixes[i]) begin
        prefix_t p = view[epoch].prefixes[i];
        bit [63:0] mask = (p.len == 0) ? '0 : ~(64'hFFFF_FFFF_FFFF_FFFF >> p.len);
        if (p.family == family && ((p.addr ^ addr) & mask) == 0 && p.len > best) begin
          best  = p.len;
          route = p.route;
        end
      end
      return best >= 0;
    endfunction

    function bit route_lookup(lookup_req_t req, bit epoch, output route_res_t route);
      View v = view[epoch];
      route = '0;
      if (req.kind inside {KIND_CAN_CC, KIND_CAN_FD, KIND_CAN_XL}) begin
        bit [34:0] key = {req.port, req.can.ide, req.can.id};
        if (!v.canrt.exists(key)) return 0;
        route = v.canrt[key];
        return 1;
      end
      if (req.kind inside {KIND_IPV4, KIND_IPV6} && req.eth.dst_mac == v.globals.router_mac) begin
        if (req.kind == KIND_IPV4) return lpm(0, {req.eth.dst_ip[31:0], 32'h0}, epoch, route);
        return lpm(1, req.eth.dst_ip[127:64], epoch, route);
      end
      if (!v.fdb.exists({req.eth.vid, req.eth.dst_mac})) return 0;
      route = v.fdb[{req.eth.vid, req.eth.dst_mac}];
      return 1;
    endfunction

    // Decision of one lookup under the view of its epoch tag
    function desc_t decide(lookup_req_t req, bit epoch);
      desc_t desc;
      action_t action;
      route_res_t route;
      globals_t g = view[epoch].globals;
      bit safe;
      int rule = acl_scan_safe(acl_key(req, epoch), epoch, safe);
      bit route_hit = route_lookup(req, epoch, route);

      desc = '0;
      if (!safe && lookup_ue(req, epoch)) begin
        safe = 1;
        if (rule < 0) rule = 0;
        else desc.rule_hit = 1;
      end else if (safe) begin
        desc.rule_hit = 1;
      end
      if (safe) begin
        desc.rule = RuleW'(rule);
        desc.reason.safe = 1;
        merge(desc, g.safe_action, g.safe_route);
        desc.epoch = epoch;
        desc.reason.parse = req.flags;
        return desc;
      end
      if (rule >= 0) begin
        action = view[epoch].acl_action[rule];
        desc.rule_hit = 1;
        desc.rule = RuleW'(rule);
      end else begin
        action = g.default_action;
        desc.reason.no_match = 1;
      end
      if (!route_hit) begin
        route = g.default_route;
        desc.reason.default_route = 1;
      end
      merge(desc, action, route);
      desc.epoch = epoch;
      desc.reason.parse = req.flags;
      return desc;
    endfunction

    // Uncorrectable words outside the ACL that a lookup reads
    function bit lookup_ue(lookup_req_t req, bit epoch);
      View v = view[epoch];
      if (req.kind inside {KIND_CAN_CC, KIND_CAN_FD, KIND_CAN_XL}) return 0;
      if (mac_label_ue[epoch].exists({req.eth.vid, req.eth.src_mac})) return 1;
      if (mac_label_ue[epoch].exists({req.eth.vid, req.eth.dst_mac})) return 1;
      if (req.kind inside {KIND_IPV4, KIND_IPV6} && req.eth.dst_mac == v.globals.router_mac) begin
        bit family = (req.kind == KIND_IPV6);
        if (v.root[family][16] && trie_family_ue[epoch][family]) return 1;
      end
      return 0;
    endfunction

    function void merge(ref desc_t desc, input action_t action, input route_res_t route);
      desc.permit = action.permit;
      desc.egress = action.permit ? route.egress : '0;
      desc.tunnel = (action.tunnel != 0) ? action.tunnel : route.tunnel;
      desc.queue = (action.queue != 0) ? action.queue : route.queue;
      desc.remark_en = action.remark_en;
      desc.remark_dscp = action.remark_dscp;
      desc.mirror = action.mirror;
      desc.log = action.log;
    endfunction

    // Overrun descriptor under the epoch active in the cycle before due
    function desc_t overrun(bit epoch);
      desc_t desc = '0;
      merge(desc, view[epoch].globals.safe_action, view[epoch].globals.safe_route);
      desc.epoch = epoch;
      desc.reason.overrun = 1;
      desc.reason.safe = 1;
      return desc;
    endfunction

    // TRIE POOL MIRROR
    // Host writes take only the shadow bit and keep the active one

    function void trie_node_write(int index, trie_node_t node, bit shadow);
      bit [1:0] member = nodes[index].member;
      member[shadow] = node.member[shadow];
      nodes[index] = node;
      nodes[index].member = member;
    endfunction

    function void trie_entry_write(int index, trie_entry_t entry, bit shadow);
      bit [1:0] member = entries[index].member;
      member[shadow] = entry.member[shadow];
      entries[index] = entry;
      entries[index].member = member;
    endfunction

    function void trie_result_write(int index, trie_result_t result, bit shadow);
      bit [1:0] member = results[index].member;
      member[shadow] = result.member[shadow];
      results[index] = result;
      results[index].member = member;
    endfunction

    // CHECKSUMS

    function bit [31:0] checksum(int k, bit shadow);
      View v = view[shadow];
      byte_q_t data;
      bit [31:0] sum = '0;
      case (k)
        0: begin
          for (int i = 0; i < num_rules; i++) begin
            push_le(data, {63'h0, v.acl_valid[i], v.acl_mask[i], v.acl_value[i]}, 33);
          end
          for (int i = 0; i < num_rules; i++) push_le(data, 320'(v.acl_action[i]), 4);
          return crc32(data);
        end
        1: foreach (v.mac_label[key]) sum += entry_crc(320'(key), 8, 320'(v.mac_label[key]), 1);
        2: foreach (v.ipv4_label[key]) sum += entry_crc(320'(key), 4, 320'(v.ipv4_label[key]), 1);
        3: foreach (v.ipv6_label[key]) sum += entry_crc(320'(key), 16, 320'(v.ipv6_label[key]), 1);
        4: foreach (v.fdb[key]) sum += entry_crc(320'(key), 8, 320'(v.fdb[key]), 6);
        5: foreach (v.canrt[key]) sum += entry_crc(320'(key), 5, 320'(v.canrt[key]), 6);
        6: begin
          foreach (nodes[i]) begin
            bit in_view = nodes[i].member[shadow];
            data.push_back(byte'(in_view));
            push_le(data, in_view ? {48'h0, nodes[i].base, nodes[i].bitmap} : '0, 34);
          end
          foreach (entries[i]) begin
            bit in_view = entries[i].member[shadow];
            data.push_back(byte'(in_view));
            push_le(data,
                    in_view ? {entries[i].result, entries[i].result_valid,
                                     entries[i].child, entries[i].child_valid} : '0,
                    5);
          end
          foreach (results[i]) begin
            bit in_view = results[i].member[shadow];
            data.push_back(byte'(in_view));
            push_le(data, in_view ? 320'(results[i].route) : '0, 6);
          end
          push_le(data, 320'(v.root[0]), 3);
          push_le(data, 320'(v.root[1]), 3);
          return crc32(data);
        end
        7: begin
          foreach (v.policer_cfg[i]) push_le(data, 320'(v.policer_cfg[i]), 8);
          return crc32(data);
        end
        default: begin
          push_le(data, 320'(v.globals.router_mac), 6);
          push_le(data, 320'(v.globals.default_action), 4);
          push_le(data, 320'(v.globals.default_route), 6);
          push_le(data, 320'(v.globals.safe_action), 4);
          push_le(data, 320'(v.globals.safe_route), 6);
          return crc32(data);
        end
      endcase
      return sum;
    endfunction

    function bit [31:0] entry_crc(bit [319:0] key, int key_bytes, bit [319:0] result,
                                  int result_bytes);
      byte_q_t data;
      push_le(data, key, key_bytes);
      push_le(data, result, result_bytes);
      return crc32(data);
    endfunction
  endclass

endpackage
