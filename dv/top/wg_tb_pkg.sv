// Frames, pending headers and policies shared by the top-level testbench.
package wg_tb_pkg;
  import wg_pkg::*;
  import wg_ref_pkg::*;
  import wg_ref_stream_pkg::*;

  // SCENARIOS

  localparam int unsigned ScenE2e = 0;
  localparam int unsigned ScenAllPorts = 1;
  localparam int unsigned ScenFlipSweep = 2;
  localparam int unsigned ScenProtect = 3;
  localparam int unsigned ScenRandomInit = 4;
  localparam int unsigned ScenReset = 5;
  localparam int unsigned ScenOverrun = 6;
  localparam int unsigned ScenHost = 7;
  localparam int unsigned ScenEcc = 8;
  localparam int unsigned ScenLog = 20;
  localparam int unsigned ScenIrq = 21;
  localparam int unsigned ScenLogUe = 22;
  localparam int unsigned ScenPolicerAccuracy = 10;
  localparam int unsigned ScenPolicerShared = 11;
  localparam int unsigned ScenPolicerRmw = 12;
  localparam int unsigned ScenFrameEnd = 13;
  localparam int unsigned ScenEccRmw = 14;
  localparam int unsigned ScenChargeWindow = 15;
  localparam int unsigned ScenFcsTiming = 16;

  // Switchover and integrity corners
  localparam int unsigned ScenStep = 30;
  localparam int unsigned ScenRegs = 31;
  localparam int unsigned ScenEccWinner = 32;
  localparam int unsigned ScenActCorner = 33;
  localparam int unsigned ScenResetCorner = 34;
  localparam int unsigned ScenRepair = 35;
  localparam int unsigned ScenCuckooFlip = 36;

  // Wrong trie entry at the walk, requests that meet
  localparam int unsigned ScenWalkEntry = 40;
  localparam int unsigned ScenMeet = 41;

  // Arm, walk and DRAIN without port traffic
  localparam int unsigned ScenWalkTop = 50;
  localparam int unsigned ScenArmEngine = 51;
  localparam int unsigned ScenRearm = 52;
  localparam int unsigned ScenDrainHold = 53;
  localparam int unsigned ScenDrainCommand = 54;

  // Per-stream filtering and gating
  localparam int unsigned ScenStreamIdent = 60;
  localparam int unsigned ScenStreamGate = 61;
  localparam int unsigned ScenStreamFlip = 62;
  localparam int unsigned ScenStreamJump = 63;
  localparam int unsigned ScenStreamSticky = 64;
  localparam int unsigned ScenStreamOversize = 65;
  localparam int unsigned ScenStreamLoad = 66;

  // Release queue, label 0 and stream identity capacity
  localparam int unsigned ScenReleaseQueue = 80;
  localparam int unsigned ScenLabelZero = 81;
  localparam int unsigned ScenStreamCapacity = 82;

  // Scenarios of the meter and integrity files, which pick their own by the name
  localparam int unsigned ScenMeter = 70;
  localparam int unsigned ScenStreamIntegrity = 71;

  // Scenario of a +scenario= plusarg, given by name or number, or ScenUnknown
  localparam int unsigned ScenUnknown = 32'hFFFF_FFFF;

  function automatic int unsigned scenario_by_name(string name);
    case (name)
      "e2e": return ScenE2e;
      "all_ports": return ScenAllPorts;
      "flip_sweep": return ScenFlipSweep;
      "protect": return ScenProtect;
      "random_init": return ScenRandomInit;
      "reset": return ScenReset;
      "overrun": return ScenOverrun;
      "host": return ScenHost;
      "ecc": return ScenEcc;
      "log": return ScenLog;
      "irq": return ScenIrq;
      "log_ue": return ScenLogUe;
      "policer_accuracy": return ScenPolicerAccuracy;
      "policer_shared": return ScenPolicerShared;
      "policer_rmw": return ScenPolicerRmw;
      "frame_end": return ScenFrameEnd;
      "ecc_rmw": return ScenEccRmw;
      "charge_window": return ScenChargeWindow;
      "fcs_timing": return ScenFcsTiming;
      "step": return ScenStep;
      "regs": return ScenRegs;
      "ecc_winner": return ScenEccWinner;
      "act_corner": return ScenActCorner;
      "reset_corner": return ScenResetCorner;
      "repair": return ScenRepair;
      "cuckoo_flip": return ScenCuckooFlip;
      "walk_entry": return ScenWalkEntry;
      "meet": return ScenMeet;
      "walk_top": return ScenWalkTop;
      "arm_engine": return ScenArmEngine;
      "rearm": return ScenRearm;
      "drain_hold": return ScenDrainHold;
      "drain_command": return ScenDrainCommand;
      "stream_ident": return ScenStreamIdent;
      "stream_gate": return ScenStreamGate;
      "stream_flip": return ScenStreamFlip;
      "stream_jump": return ScenStreamJump;
      "stream_sticky": return ScenStreamSticky;
      "stream_oversize": return ScenStreamOversize;
      "stream_load": return ScenStreamLoad;
      "release_queue": return ScenReleaseQueue;
      "label_zero": return ScenLabelZero;
      "stream_capacity": return ScenStreamCapacity;
      default: begin
        if (name.substr(0, 4) == "meter") return ScenMeter;
        if (name.substr(0, 15) == "stream_integrity") return ScenStreamIntegrity;
        return ScenUnknown;
      end
    endcase
  endfunction

  // RUN SETTINGS

  function automatic string scenario_text();
    string text = "";
    void'($value$plusargs("scenario=%s", text));
    return text;
  endfunction

  function automatic int unsigned scenario_setting(int unsigned fallback);
    string text;
    if (!$value$plusargs("scenario=%s", text)) return fallback;
    if (text.len() > 0 && text[0] >= "0" && text[0] <= "9") return text.atoi();
    return scenario_by_name(text);
  endfunction

  // A decimal setting, +NAME=VALUE
  function automatic longint unsigned number_setting(string name, longint unsigned fallback);
    longint unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  // A text setting, +NAME=TEXT
  function automatic string text_setting(string name, string fallback);
    string value;
    if ($value$plusargs({name, "=%s"}, value)) return value;
    return fallback;
  endfunction

  // A port mask in hexadecimal, +NAME=3ff
  function automatic bit [31:0] mask_setting(string name, bit [31:0] fallback);
    bit [31:0] value;
    if ($value$plusargs({name, "=%h"}, value)) return value;
    return fallback;
  endfunction

  // FRAMES

  class Frame;
    string name;
    bit minimum;
    int frame_bytes;  // with FCS
    byte unsigned snoop[$];
    lookup_req_t req;  // port and handle left zero
  endclass

  function automatic int hex_digit(byte c);
    if (c >= "0" && c <= "9") return c - "0";
    if (c >= "a" && c <= "f") return c - "a" + 10;
    if (c >= "A" && c <= "F") return c - "A" + 10;
    return -1;
  endfunction

  // Reads the scapy frame file and names the first fault in error
  function automatic void load_frames(string path, ref Frame frames[$], output string error);
    int fd;
    int line_no = 0;
    string line;
    error = "";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error = $sformatf("cannot open %s", path);
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      Frame  f;
      string name;
      string hex;
      int minimum, frame_bytes, kind, malformed, truncated, beyond;
      int vlan_count, pcp, fragment, non_first, l4_valid, length_exact;
      logic [47:0] dst_mac, src_mac;
      logic [11:0] vid;
      logic [15:0] ethertype, l4_src, l4_dst, length_hint;
      logic [127:0] src_ip, dst_ip;
      logic [7:0] ip_proto, dscp, tcp_flags;
      int count;
      line_no++;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      count = $sscanf(
          line,
          "%s %d %d %s %d %d %d %d %h %h %d %h %d %h %h %h %h %h %d %d %d %h %h %h %h %d",
          name,
          minimum,
          frame_bytes,
          hex,
          kind,
          malformed,
          truncated,
          beyond,
          dst_mac,
          src_mac,
          vlan_count,
          vid,
          pcp,
          ethertype,
          src_ip,
          dst_ip,
          ip_proto,
          dscp,
          fragment,
          non_first,
          l4_valid,
          l4_src,
          l4_dst,
          tcp_flags,
          length_hint,
          length_exact
      );
      if (count != 26 || hex.len() % 2 != 0 || hex.len() > 256) begin
        error = $sformatf("%s line %0d does not parse (%0d fields)", path, line_no, count);
        $fclose(fd);
        return;
      end
      f = new();
      f.name = name;
      f.minimum = minimum != 0;
      f.frame_bytes = frame_bytes;
      for (int i = 0; i < hex.len(); i += 2) begin
        int high = hex_digit(hex[i]);
        int low = hex_digit(hex[i+1]);
        if (high < 0 || low < 0) begin
          error = $sformatf("%s line %0d has a bad hex byte", path, line_no);
          $fclose(fd);
          return;
        end
        f.snoop.push_back(byte'(high * 16 + low));
      end
      f.req = '0;
      f.req.kind = frame_kind_e'(kind);
      f.req.flags.malformed = malformed[0];
      f.req.flags.truncated = truncated[0];
      f.req.flags.beyond_window = beyond[0];
      f.req.eth.dst_mac = dst_mac;
      f.req.eth.src_mac = src_mac;
      f.req.eth.vlan_count = 2'(vlan_count);
      f.req.eth.vid = vid;
      f.req.eth.pcp = 3'(pcp);
      f.req.eth.ethertype = ethertype;
      f.req.eth.src_ip = src_ip;
      f.req.eth.dst_ip = dst_ip;
      f.req.eth.ip_proto = ip_proto;
      f.req.eth.dscp = dscp[5:0];
      f.req.eth.fragment = fragment[0];
      f.req.eth.non_first_fragment = non_first[0];
      f.req.eth.l4_valid = l4_valid[0];
      f.req.eth.l4_src = l4_src;
      f.req.eth.l4_dst = l4_dst;
      f.req.eth.tcp_flags = tcp_flags[5:0];
      f.req.eth.length_hint = length_hint;
      f.req.eth.length_exact = length_exact[0];
      if (vlan_count > 0 && f.snoop.size() > 14) f.req.dei = f.snoop[14][4];
      frames.push_back(f);
    end
    $fclose(fd);
    if (frames.size() == 0) error = $sformatf("%s holds no frame", path);
  endfunction

  // CAN RECORDS

  // Small identifier pool, so routes and rules hit
  function automatic can_fields_t random_can();
    can_fields_t rec = '0;
    int unsigned pick = $urandom_range(9);
    rec.ide = $urandom_range(1);
    rec.id = rec.ide ? 29'(32'h1800_0000 | (32'($urandom_range(5)) << 4)) :
        29'(32'h100 + 32'($urandom_range(5)) * 7);
    if (pick < 4) begin
      rec.dlc = 11'($urandom_range(8));
      rec.rtr = ($urandom_range(7) == 0);
    end else if (pick < 7) begin
      rec.fdf = 1;
      rec.dlc = 11'($urandom_range(15));
    end else begin
      rec.fdf  = 1;
      rec.xlf  = 1;
      rec.dlc  = 11'($urandom_range(2047));
      rec.sdt  = 8'($urandom_range(255));
      rec.vcid = 8'($urandom_range(3));
      rec.af   = $urandom();
    end
    rec.data = {$urandom(), $urandom()};
    return rec;
  endfunction

  function automatic lookup_req_t can_request(can_fields_t rec, int port);
    lookup_req_t req = '0;
    req.port = PortW'(port);
    req.can  = rec;
    req.kind = rec.xlf ? KIND_CAN_XL : (rec.fdf ? KIND_CAN_FD : KIND_CAN_CC);
    return req;
  endfunction

  // PENDING HEADERS

  class Pending;
    int port;
    string name;
    lookup_req_t req;
    longint complete;  // completion cycle c
    longint written;  // key-queue write cycle
    longint dispatch;  // boundary, -1 until known
    bit dropped;  // key queue full
    bit late;  // result after the due cycle
    bit evaluated;
    desc_t predicted;
    longint unsigned time_full;  // time(c)
    StreamResult stream;  // stream stages, judged in t0 + 40
    longint closed_at;  // closed without a frame end
    int end_bytes = -1;  // frame end of a late lookup whose verdict came before its stages
    longint end_at;
  endclass

  // POLICY

  class Policy;
    bit [7:0] mac_label[bit [59:0]];
    bit [7:0] ipv4_label[bit [31:0]];
    bit [7:0] ipv6_label[bit [127:0]];
    route_res_t fdb[bit [59:0]];
    route_res_t canrt[bit [34:0]];
    prefix_t prefixes[$];
    globals_t globals;
    int rule_index[$];
    bit [127:0] rule_value[$];
    bit [127:0] rule_mask[$];
    bit rule_valid[$];
    bit [31:0] rule_action[$];
  endclass

  function automatic route_res_t random_route(int num_ports);
    route_res_t route;
    route.egress = 32'($urandom()) & ((32'h1 << num_ports) - 1);
    route.tunnel = ($urandom_range(3) == 0) ? 8'($urandom_range(255)) : 8'h0;
    route.queue  = 3'($urandom_range(7));
    return route;
  endfunction

  function automatic action_t random_action();
    action_t action = '0;
    action.permit = $urandom_range(1);
    action.log = ($urandom_range(3) == 0);
    action.mirror = ($urandom_range(3) == 0);
    action.police = ($urandom_range(7) == 0);
    action.policer = 8'($urandom_range(255));
    action.queue = ($urandom_range(1) == 0) ? 3'($urandom_range(7)) : 3'h0;
    action.remark_en = $urandom_range(1);
    action.remark_dscp = 6'($urandom_range(63));
    action.tunnel = ($urandom_range(3) == 0) ? 8'($urandom_range(255)) : 8'h0;
    return action;
  endfunction

  // Random field selection of an Ethernet or CAN rule mask
  function automatic bit [127:0] random_mask(bit can);
    acl_key_t mask;
    mask.bits = '0;
    if (can) begin
      if ($urandom_range(1)) mask.can.id = '1;
      if ($urandom_range(2) == 0) mask.can.ide = 1;
      if ($urandom_range(2) == 0) mask.can.port = '1;
      if ($urandom_range(2) == 0) mask.bits[90:88] = '1;
      if ($urandom_range(3) == 0) mask.can.data[23:16] = '1;
      if ($urandom_range(3) == 0) mask.can.dlc = '1;
      return mask.bits;
    end
    if ($urandom_range(2) == 0) mask.eth.l2_dst_label = '1;
    if ($urandom_range(2) == 0) mask.eth.l2_src_label = '1;
    if ($urandom_range(2) == 0) mask.eth.ip_dst_label = '1;
    if ($urandom_range(3) == 0) mask.eth.ip_src_label = '1;
    if ($urandom_range(2) == 0) mask.eth.port = '1;
    if ($urandom_range(2) == 0) mask.bits[90:88] = '1;
    if ($urandom_range(3) == 0) mask.eth.flags = '1;
    if ($urandom_range(3) == 0) mask.eth.vid = '1;
    if ($urandom_range(3) == 0) mask.eth.ethertype = '1;
    if ($urandom_range(3) == 0) mask.eth.ip_proto = '1;
    if ($urandom_range(3) == 0) mask.eth.l4_dst = '1;
    if ($urandom_range(4) == 0) mask.eth.tcp_flags = '1;
    if ($urandom_range(3) == 0) mask.eth.l4_valid = 1;
    if ($urandom_range(4) == 0) mask.eth.dscp = '1;
    return mask.bits;
  endfunction

  // FAILURE REPORT
  // The harness counts its errors and reports each one here. A package function that
  // touches no module variable stays out of line under Verilator, which otherwise copies
  // the report into every one of several thousand calls.

  function automatic void report_failure(string message, longint cycle, int errors,
                                         int max_errors);
    if (errors == 1) $display("TEST FAILED: %s (cycle %0d)", message, cycle);
    else $display("ERROR: %s (cycle %0d)", message, cycle);
    if (errors >= max_errors) begin
      $display("TEST FAILED: stopping after %0d errors", errors);
      $fatal(1);
    end
  endfunction

endpackage
