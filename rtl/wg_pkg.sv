// Shared build parameters, structs and enums of Wight-ACL.
package wg_pkg;

  // BUILDS

  typedef enum logic [1:0] {
    BUILD_LARGE  = 2'd0,
    BUILD_SMALL  = 2'd1,
    BUILD_FORMAL = 2'd2
  } build_e;

  typedef struct packed {
    int unsigned num_eth_1g;        // ports 0 .. num_eth_1g-1
    int unsigned num_eth_25g;       // next ports
    int unsigned num_can;           // last ports
    int unsigned num_slots;         // calendar slots per round
    int unsigned acl_lanes;         // rules compared per cycle
    int unsigned acl_rows;          // rows scanned per lookup
    int unsigned label_buckets;     // buckets per way, label tables and FDB
    int unsigned canrt_buckets;     // buckets per way, CAN route table
    int unsigned trie_nodes;
    int unsigned trie_entries;
    int unsigned trie_results;
    int unsigned num_policers;
    int unsigned delay_1g;          // fixed delay D in cycles
    int unsigned delay_25g;
    int unsigned delay_can;
    int unsigned stream_buckets;    // buckets per way, stream identity table
    int unsigned num_filters;
    int unsigned num_gates;
    int unsigned gate_list;         // list entries per gate
    int unsigned num_meters;
  } build_cfg_t;

  // Pools and buckets hold two disjoint full rated sets, one per view.
  localparam build_cfg_t CfgLarge = '{
    num_eth_1g: 8,
    num_eth_25g: 2,
    num_can: 16,
    num_slots: 16,
    acl_lanes: 16,
    acl_rows: 16,
    label_buckets: 512,
    canrt_buckets: 1024,
    trie_nodes: 8192,
    trie_entries: 32768,
    trie_results: 2048,
    num_policers: 256,
    delay_1g: 320,
    delay_25g: 160,
    delay_can: 4160,
    stream_buckets: 512,
    num_filters: 256,
    num_gates: 32,
    gate_list: 16,
    num_meters: 128
  };

  localparam build_cfg_t CfgSmall = '{
    num_eth_1g: 4,
    num_eth_25g: 0,
    num_can: 8,
    num_slots: 8,
    acl_lanes: 4,
    acl_rows: 16,
    label_buckets: 128,
    canrt_buckets: 128,
    trie_nodes: 2048,
    trie_entries: 8192,
    trie_results: 512,
    num_policers: 64,
    delay_1g: 192,
    delay_25g: 160,
    delay_can: 1088,
    stream_buckets: 128,
    num_filters: 64,
    num_gates: 8,
    gate_list: 16,
    num_meters: 32
  };

  localparam build_cfg_t CfgFormal = '{
    num_eth_1g: 2,
    num_eth_25g: 0,
    num_can: 2,
    num_slots: 4,
    acl_lanes: 1,
    acl_rows: 8,
    label_buckets: 4,
    canrt_buckets: 4,
    trie_nodes: 64,
    trie_entries: 256,
    trie_results: 32,
    num_policers: 4,
    delay_1g: 128,
    delay_25g: 160,
    delay_can: 192,
    stream_buckets: 4,
    num_filters: 4,
    num_gates: 2,
    gate_list: 4,
    num_meters: 4
  };

  function automatic build_cfg_t build_cfg(build_e build);
    case (build)
      BUILD_SMALL: return CfgSmall;
      BUILD_FORMAL: return CfgFormal;
      default: return CfgLarge;
    endcase
  endfunction

  function automatic int unsigned num_eth(build_e build);
    return build_cfg(build).num_eth_1g + build_cfg(build).num_eth_25g;
  endfunction

  function automatic int unsigned num_ports(build_e build);
    return num_eth(build) + build_cfg(build).num_can;
  endfunction

  function automatic int unsigned num_rules(build_e build);
    return build_cfg(build).acl_lanes * build_cfg(build).acl_rows;
  endfunction

  // FIXED WIDTHS
  // Fields are sized for the large build in every build.

  localparam int unsigned MaxPorts = 32;
  localparam int unsigned PortW = 5;
  localparam int unsigned MaskW = 32;
  localparam int unsigned RuleW = 8;
  localparam int unsigned PolicerW = 8;
  localparam int unsigned LabelW = 8;
  localparam int unsigned TunnelW = 8;
  localparam int unsigned QueueW = 3;
  localparam int unsigned HandleW = 4;    // {generation, entry} of a release entry
  localparam int unsigned EntryW = 2;
  localparam int unsigned ReleaseDepth = 4;
  localparam int unsigned KeyW = 128;
  localparam int unsigned ActionW = 32;
  localparam int unsigned SlotCycles = 16;
  localparam int unsigned PhaseW = 4;
  localparam int unsigned SlotW = 4;
  localparam int unsigned CycleW = 16;   // free-running cycle counter of the release line
  localparam int unsigned TimeW = 64;
  localparam int unsigned CrcW = 32;
  localparam int unsigned CmdDataW = 320;
  localparam int unsigned CmdIndexW = 16;
  localparam int unsigned MaxEth = 10;
  localparam int unsigned FilterW = 8;
  localparam int unsigned GateW = 5;
  localparam int unsigned MeterW = 7;
  localparam int unsigned GateEntryW = 4;  // list entry of a gate
  localparam int unsigned IpvW = 3;
  localparam int unsigned IntervalW = 32;
  localparam int unsigned JumpGenW = 8;
  localparam int unsigned MaxSduW = 16;

  // Hashed table keys
  localparam int unsigned MacVlanKeyW = 60;  // {vid, mac}
  localparam int unsigned Ipv4KeyW = 32;
  localparam int unsigned Ipv6KeyW = 128;
  localparam int unsigned CanRouteKeyW = 35; // {port, ide, id}
  localparam int unsigned StreamKeyW = 67;   // {port, method, vid, mac}

  // PORT CLASSES AND DELAYS

  typedef enum logic [1:0] {
    CLASS_1G  = 2'd0,
    CLASS_25G = 2'd1,
    CLASS_CAN = 2'd2
  } port_class_e;

  function automatic port_class_e port_class(build_e build, int unsigned port);
    if (port < build_cfg(build).num_eth_1g) begin
      return CLASS_1G;
    end
    if (port < num_eth(build)) begin
      return CLASS_25G;
    end
    return CLASS_CAN;
  endfunction

  function automatic int unsigned port_delay(build_e build, int unsigned port);
    case (port_class(build, port))
      CLASS_1G: return build_cfg(build).delay_1g;
      CLASS_25G: return build_cfg(build).delay_25g;
      default: return build_cfg(build).delay_can;
    endcase
  endfunction

  // CALENDAR MAP

  typedef enum logic [1:0] {
    SLOT_PORT  = 2'd0,
    SLOT_CAN   = 2'd1,
    SLOT_SPARE = 2'd2
  } slot_kind_e;

  typedef struct packed {
    slot_kind_e kind;
    logic [PortW-1:0] port;  // owner of a SLOT_PORT slot
  } slot_map_t;

  function automatic slot_map_t slot_map(build_e build, int unsigned slot);
    slot_map_t map;
    map.kind = SLOT_SPARE;
    map.port = '0;
    case (build)
      BUILD_LARGE: begin
        case (slot)
          0, 5, 10: begin
            map.kind = SLOT_PORT;
            map.port = PortW'(8);
          end
          2, 7, 12: begin
            map.kind = SLOT_PORT;
            map.port = PortW'(9);
          end
          1: begin
            map.kind = SLOT_PORT;
            map.port = PortW'(0);
          end
          3: begin
            map.kind = SLOT_PORT;
            map.port = PortW'(1);
          end
          4: begin
            map.kind = SLOT_PORT;
            map.port = PortW'(2);
          end
          6: begin
            map.kind = SLOT_PORT;
            map.port = PortW'(3);
          end
          8: begin
            map.kind = SLOT_PORT;
            map.port = PortW'(4);
          end
          11: begin
            map.kind = SLOT_PORT;
            map.port = PortW'(5);
          end
          13: begin
            map.kind = SLOT_PORT;
            map.port = PortW'(6);
          end
          14: begin
            map.kind = SLOT_PORT;
            map.port = PortW'(7);
          end
          9: map.kind = SLOT_CAN;
          default: map.kind = SLOT_SPARE;
        endcase
      end
      BUILD_SMALL: begin
        case (slot)
          0, 2, 4, 6: begin
            map.kind = SLOT_PORT;
            map.port = PortW'(slot / 2);
          end
          3: map.kind = SLOT_CAN;
          default: map.kind = SLOT_SPARE;
        endcase
      end
      default: begin
        case (slot)
          0, 1: begin
            map.kind = SLOT_PORT;
            map.port = PortW'(slot);
          end
          2: map.kind = SLOT_CAN;
          default: map.kind = SLOT_SPARE;
        endcase
      end
    endcase
    return map;
  endfunction

  // LOOKUP PIPELINE OFFSETS
  // Cycles counted from the dispatch cycle t0 of a lookup. Every unit meets its latency exactly.

  localparam int unsigned HashLat = 5;          // lookup presented in t, result registered in t+HashLat
  localparam int unsigned OfsHashSrc = 0;       // label tables: source key
  localparam int unsigned OfsHashDst = 1;       // label tables: destination key; FDB and CAN route
  localparam int unsigned OfsAclKey = 6;        // key assembled, registered into t0+7
  localparam int unsigned OfsAclStart = 7;      // scan start presented
  localparam int unsigned AclLat = 28;          // start in t, result registered in t+AclLat
  localparam int unsigned OfsTrieStart = 0;
  localparam int unsigned TrieLat = 44;         // start in t, result registered in t+TrieLat
  localparam int unsigned LookupLat = 52;       // release entry written in t0+LookupLat
  localparam int unsigned ParserLat = 6;        // header completion to key-queue write, Ethernet
  localparam int unsigned CanKeyLat = 2;        // record accept to key-queue write, CAN
  localparam int unsigned EccLat = 2;           // wg_ecc_ram read in t, data registered in t+EccLat

  // FRAME FIELDS

  typedef enum logic [2:0] {
    KIND_L2     = 3'd0,
    KIND_IPV4   = 3'd1,
    KIND_IPV6   = 3'd2,
    KIND_CAN_CC = 3'd4,
    KIND_CAN_FD = 3'd5,
    KIND_CAN_XL = 3'd6
  } frame_kind_e;

  typedef struct packed {
    logic malformed;
    logic truncated;
    logic beyond_window;
  } parse_flags_t;

  typedef struct packed {
    logic [47:0] dst_mac;
    logic [47:0] src_mac;
    logic [1:0] vlan_count;
    logic [11:0] vid;                 // outer tag, zero when untagged
    logic [2:0] pcp;
    logic [15:0] ethertype;           // after the tags
    logic [127:0] src_ip;             // IPv4 in [31:0]
    logic [127:0] dst_ip;
    logic [7:0] ip_proto;             // IPv6: final next header
    logic [5:0] dscp;
    logic fragment;
    logic non_first_fragment;
    logic l4_valid;
    logic [15:0] l4_src;
    logic [15:0] l4_dst;
    logic [5:0] tcp_flags;            // URG ACK PSH RST SYN FIN
    logic [15:0] length_hint;         // bytes reserved by a policer
    logic length_exact;               // frame ended inside the window
  } eth_fields_t;

  typedef struct packed {
    logic [28:0] id;
    logic ide;
    logic fdf;
    logic xlf;
    logic rtr;
    logic [10:0] dlc;                 // XL: 11-bit length code
    logic [7:0] sdt;
    logic [7:0] vcid;
    logic [31:0] af;
    logic [63:0] data;                // byte 0 in [63:56]
  } can_fields_t;

  typedef struct packed {
    logic [JumpGenW-1:0] jump_gen;    // timebase jump generation at completion
    logic [31:0] time_lo;             // timebase [31:0] at completion
    logic dei;                        // outer tag, zero when untagged
    logic [PortW-1:0] port;
    logic [HandleW-1:0] handle;       // release entry and its generation
    frame_kind_e kind;
    parse_flags_t flags;
    eth_fields_t eth;
    can_fields_t can;
  } lookup_req_t;

  // ACL KEY

  typedef struct packed {
    logic [LabelW-1:0] l2_dst_label;
    logic [LabelW-1:0] l2_src_label;
    logic [LabelW-1:0] ip_dst_label;
    logic [LabelW-1:0] ip_src_label;
    logic [PortW-1:0] port;
    frame_kind_e kind;
    parse_flags_t flags;
    logic non_first_fragment;
    logic [11:0] vid;
    logic [2:0] pcp;
    logic [15:0] ethertype;
    logic [7:0] ip_proto;
    logic [5:0] dscp;
    logic [15:0] l4_src;
    logic [15:0] l4_dst;
    logic [5:0] tcp_flags;
    logic l4_valid;
  } acl_key_eth_t;

  typedef struct packed {
    logic [28:0] id;
    logic ide;
    logic rtr;
    logic reserved_hi;
    logic [PortW-1:0] port;
    frame_kind_e kind;
    parse_flags_t flags;
    logic reserved_mid;
    logic [10:0] dlc;
    logic [7:0] sdt;
    logic [7:0] vcid;
    logic [31:0] af;
    logic [23:0] data;                // bytes 0 to 2
    logic reserved_lo;
  } acl_key_can_t;

  typedef union packed {
    acl_key_eth_t eth;
    acl_key_can_t can;
    logic [KeyW-1:0] bits;
  } acl_key_t;

  // ACTIONS, ROUTES AND DESCRIPTORS

  typedef struct packed {
    logic permit;
    logic log;
    logic mirror;
    logic police;
    logic [PolicerW-1:0] policer;
    logic [QueueW-1:0] queue;
    logic remark_en;
    logic [5:0] remark_dscp;
    logic [TunnelW-1:0] tunnel;       // zero: no tunnel
    logic [1:0] reserved;
  } action_t;

  typedef struct packed {
    logic [MaskW-1:0] egress;
    logic [TunnelW-1:0] tunnel;
    logic [QueueW-1:0] queue;
  } route_res_t;

  localparam int unsigned RouteResW = $bits(route_res_t);

  // Banked per epoch: router MAC, no-match action, route-miss route, safe action and its route
  typedef enum logic [1:0] {
    METHOD_NONE   = 2'd0,
    METHOD_NULL   = 2'd1,   // destination MAC and VID
    METHOD_SOURCE = 2'd2,   // source MAC and VID
    METHOD_OFF    = 2'd3    // acts as none
  } stream_method_e;

  typedef struct packed {
    logic [2*MaxEth-1:0] stream_method;  // port p in [2p+1:2p]
    logic [47:0] router_mac;
    action_t default_action;
    route_res_t default_route;
    action_t safe_action;
    route_res_t safe_route;
  } globals_t;

  typedef struct packed {
    logic no_match;
    logic default_route;
    logic safe;                       // uncorrectable word, safe action
    logic overrun;
    logic policer_exceed;
    logic lookup_fault;               // membership bit clear on a trie walk
    parse_flags_t parse;
  } reason_t;

  typedef struct packed {
    logic drop_eligible;              // passed its meter as yellow
    logic filter_blocked;
    logic gate_closed;
    logic meter_drop;                 // red, or yellow with drop-on-yellow
  } stream_flags_t;

  typedef struct packed {
    stream_flags_t stream;
    logic permit;
    logic [MaskW-1:0] egress;
    logic [TunnelW-1:0] tunnel;
    logic [QueueW-1:0] queue;
    logic remark_en;
    logic [5:0] remark_dscp;
    logic mirror;
    logic log;
    logic epoch;
    logic rule_hit;
    logic [RuleW-1:0] rule;
    reason_t reason;
  } desc_t;

  // UNIT RESULTS

  typedef struct packed {
    logic hit;
    logic ue;                         // uncorrectable word read by this lookup
    logic [RouteResW-1:0] result;     // label tables use the low LabelW bits
  } hash_res_t;

  typedef struct packed {
    logic hit;                        // matching rule or forced safe hit
    logic safe;                       // uncorrectable row or action word
    logic [RuleW-1:0] rule;
    action_t action;
  } acl_res_t;

  typedef struct packed {
    logic hit;                        // some prefix matched
    logic fault;                      // membership bit clear
    logic ue;
    route_res_t route;
  } trie_res_t;

  typedef struct packed {
    logic [PortW-1:0] port;
    logic [HandleW-1:0] handle;
    desc_t desc;
  } release_wr_t;

  // LOOKUP CONTEXT

  typedef enum logic [1:0] {
    ROUTE_FDB  = 2'd0,
    ROUTE_CAN  = 2'd1,
    ROUTE_TRIE = 2'd2
  } route_sel_e;

  // One lookup between dispatch and resolve
  typedef struct packed {
    logic valid;
    logic test;
    logic epoch;
    lookup_req_t req;
    logic [LabelW-1:0] l2_src_label;
    logic [LabelW-1:0] l2_dst_label;
    logic [LabelW-1:0] ip_src_label;
    logic [LabelW-1:0] ip_dst_label;
    route_sel_e route_sel;
    logic route_hit;
    route_res_t route;
    logic ue;
    acl_res_t acl;
  } lookup_ctx_t;

  // EPOCH CONTROL

  typedef enum logic [2:0] {
    EPOCH_IDLE  = 3'd0,
    EPOCH_HELD  = 3'd1,   // arm waits for idle command engines
    EPOCH_WALK  = 3'd2,
    EPOCH_ARMED = 3'd3,
    EPOCH_DRAIN = 3'd4,
    EPOCH_SYNC  = 3'd5    // shadow copied from the active view
  } epoch_state_e;

  typedef enum logic [1:0] {
    REJECT_NONE     = 2'd0,
    REJECT_LATE     = 2'd1,   // activation time reached before armed
    REJECT_CHECKSUM = 2'd2,
    REJECT_UE       = 2'd3    // uncorrectable word met by the walk
  } reject_e;

  localparam int unsigned DrainCycles = LookupLat + 1;

  // TABLE COMMANDS

  typedef enum logic [3:0] {
    TBL_NOP    = 4'd0,
    TBL_READ   = 4'd1,    // index read of the raw word, both views
    TBL_WRITE  = 4'd2,    // index write into the shadow view
    TBL_FILL   = 4'd3,    // index write repeated over a range
    TBL_INSERT = 4'd4,    // hashed insert into the shadow view
    TBL_DELETE = 4'd5,    // hashed delete from the shadow view
    TBL_FIND   = 4'd6,    // hashed search in a named view
    TBL_REPAIR = 4'd7,    // rewrite an uncorrectable word
    TBL_SYNC   = 4'd8     // copy the active view into the shadow view
  } tbl_op_e;

  typedef enum logic [2:0] {
    ST_OK        = 3'd0,
    ST_PROTECT   = 3'd1,  // would touch the active view
    ST_FULL      = 3'd2,
    ST_NOT_FOUND = 3'd3,
    ST_UE        = 3'd4,
    ST_BAD_INDEX = 3'd5,
    ST_LOCKED    = 3'd6,
    ST_BAD_VALUE = 3'd7   // gate interval under GateMinNs
  } tbl_status_e;

  typedef struct packed {
    tbl_op_e op;
    logic [3:0] target;               // RAM of a unit with several
    logic view;                       // TBL_FIND and TBL_READ: view searched
    logic [CmdIndexW-1:0] index;
    logic [CmdIndexW-1:0] count;      // TBL_FILL
    logic [CmdDataW-1:0] data;
  } tbl_cmd_t;

  typedef struct packed {
    tbl_status_e status;
    logic [CmdDataW-1:0] data;
  } tbl_rsp_t;

  // POLICERS, FRAME ENDS AND RULE COUNTERS
  // Offsets from the dispatch cycle t0, like the lookup offsets above.

  localparam int unsigned OfsPolCheck = 36;     // check presented; its refill uses time of this cycle
  localparam int unsigned OfsPolCommit = 45;    // resolve confirms or cancels the check
  localparam int unsigned OfsPolResult = 50;    // outcome registered, merged into the release write
  localparam int unsigned ChargeWindow = 256;   // a check and a charge closer than this apply in either order
  localparam int unsigned ChargeStall = 12;     // most cycles in a row the policer refuses a charge
  localparam int unsigned ChargeSpan = 58;      // the policer takes ChargeTakes charges in this many cycles
  localparam int unsigned ChargeTakes = 11;
  localparam int unsigned CountStall = 4;       // most cycles in a row the counters refuse an update
  localparam int unsigned BytesW = 16;
  localparam int unsigned TokenW = 64;          // signed, 2^-32 bytes
  localparam int unsigned RateW = 32;           // 2^-32 bytes per ns
  localparam int unsigned BurstW = 32;          // bytes
  localparam int unsigned ElapsedCapW = 24;     // refill interval capped at 2^24 ns
  localparam int unsigned SweepNs = 2 ** 20;    // every policer refilled at least this often
  localparam int unsigned CounterW = 64;
  localparam int unsigned NumTableIds = 13;     // ids 0-12
  localparam int unsigned NumChecksums = 13;    // 0-7 tables, 8 globals, 9-12 stream tables

  localparam int unsigned TableAcl = 0;
  localparam int unsigned TableMacLabel = 1;
  localparam int unsigned TableIpv4Label = 2;
  localparam int unsigned TableIpv6Label = 3;
  localparam int unsigned TableFdb = 4;
  localparam int unsigned TableCanRoute = 5;
  localparam int unsigned TableTrie = 6;
  localparam int unsigned TablePolicer = 7;
  localparam int unsigned TableCounter = 8;
  localparam int unsigned TableStreamId = 9;
  localparam int unsigned TableFilter = 10;
  localparam int unsigned TableGate = 11;
  localparam int unsigned TableMeter = 12;

  // Check of one lookup, from lookup control in t0 + OfsPolCheck
  typedef struct packed {
    logic [PolicerW-1:0] policer;
    logic view;                       // epoch tag, selects the configuration bank
    logic can;                        // tokens take the payload at once
    logic [BytesW-1:0] bytes;         // CAN payload, or the Ethernet reservation
  } pol_check_t;

  typedef struct packed {
    logic admit;
    logic cfg_ue;                     // configuration word uncorrectable, decision safe
  } pol_result_t;

  // Frame-end charge or close of an admitted Ethernet frame
  typedef struct packed {
    logic [PolicerW-1:0] policer;
    logic with_bytes;                 // frame end seen, tokens take the byte count
    logic [BytesW-1:0] bytes;         // frame-end byte count
    logic [BytesW-1:0] reserve;       // reservation released
  } pol_charge_t;

  typedef struct packed {
    logic [RuleW-1:0] rule;
    logic [BytesW-1:0] bytes;
  } cnt_update_t;

  // Payload bytes of a CAN frame, charged to its policer and counted by its rule
  function automatic logic [BytesW-1:0] can_payload_bytes(frame_kind_e kind, logic rtr,
                                                          logic [10:0] dlc);
    if (rtr) begin
      return '0;
    end
    if (kind == KIND_CAN_XL) begin
      return BytesW'(dlc) + BytesW'(1);
    end
    if (kind == KIND_CAN_CC || dlc <= 11'd8) begin
      return (dlc > 11'd8) ? BytesW'(8) : BytesW'(dlc);
    end
    // FD codes above 15 saturate like CC codes above 8
    case (dlc)
      11'd9: return BytesW'(12);
      11'd10: return BytesW'(16);
      11'd11: return BytesW'(20);
      11'd12: return BytesW'(24);
      11'd13: return BytesW'(32);
      11'd14: return BytesW'(48);
      default: return BytesW'(64);
    endcase
  endfunction

  // STREAM FILTERING AND GATING
  // Offsets from the dispatch cycle t0, like the lookup offsets above.

  localparam int unsigned OfsStreamKey = 1;     // stream identity key presented, result in t0+6
  localparam int unsigned OfsFilterRead = 6;    // filter configuration read, data in t0+8
  localparam int unsigned OfsGateRead = 9;      // gate record read
  localparam int unsigned GateLat = 3;          // gate read in t, verdict registered in t+GateLat
  localparam int unsigned OfsMeterCheck = 26;   // meter check presented; refill time of this cycle
  localparam int unsigned OfsStreamCommit = 35; // flags read and set, meter commit presented
  localparam int unsigned OfsMeterResult = 40;  // meter color registered
  localparam int unsigned OfsStreamCount = 41;  // filter counter update
  localparam int unsigned FlipClearDelay = OfsStreamCommit - 1;  // flags cleared in b + 34
  localparam int unsigned GateMinNs = 1024;     // shortest list interval a write accepts
  localparam int unsigned GateRestartCycles = 256;  // longest restart of one gate record
  localparam int unsigned MeterSweepNs = 2 ** 20;

  // Banked filter configuration, image [37:0]
  typedef struct packed {
    logic clear_at_act;
    logic log;
    logic block_oversize;
    logic max_sdu_en;
    logic [MaxSduW-1:0] max_sdu;
    logic meter_en;
    logic [MeterW-1:0] meter;
    logic gate_en;
    logic [GateW-1:0] gate;
    logic pcp_any;
    logic [2:0] pcp;
  } filter_cfg_t;

  // Banked gate configuration, image [72:0]
  typedef struct packed {
    logic [4:0] length;               // list entries in use, 0 to 16
    logic clear_at_act;
    logic closed_on_invalid;          // a schedule close sets the sticky flag
    logic restart_open;
    logic initial_open;
    logic [TimeW-1:0] base;
  } gate_cfg_t;

  // Banked gate list entry, image [36:0]
  typedef struct packed {
    logic ipv_en;
    logic [IpvW-1:0] ipv;
    logic open;
    logic [IntervalW-1:0] interval;   // ns
  } gate_entry_t;

  // Banked meter configuration, image [132:0]
  typedef struct packed {
    logic clear_at_act;
    logic mark_all_red;
    logic drop_yellow;
    logic color_aware;
    logic coupling;
    logic [BurstW-1:0] ebs;
    logic [RateW-1:0] eir;
    logic [BurstW-1:0] cbs;
    logic [RateW-1:0] cir;
  } meter_cfg_t;

  // Shared meter state, image [255:0]
  typedef struct packed {
    logic [TimeW-1:0] last;
    logic [31:0] excess_reserved;
    logic [31:0] committed_reserved;
    logic [TokenW-1:0] excess_tokens;     // signed, 2^-32 bytes
    logic [TokenW-1:0] committed_tokens;
  } meter_state_t;

  typedef enum logic [1:0] {
    COLOR_GREEN  = 2'd0,
    COLOR_YELLOW = 2'd1,
    COLOR_RED    = 2'd2
  } color_e;

  // Gate verdict of one lookup
  typedef struct packed {
    logic open;
    logic ipv_en;
    logic [IpvW-1:0] ipv;
    logic schedule;                   // from the schedule, not the restart state
  } gate_res_t;

  // Meter check of one lookup, from the stream stage in t0 + OfsMeterCheck
  typedef struct packed {
    logic [MeterW-1:0] meter;
    logic view;
    logic test;                       // refill only, no reservation and no flag
    logic yellow_in;                  // DEI of a color-aware check
    logic [BytesW-1:0] bytes;         // reservation
  } meter_check_t;

  typedef struct packed {
    color_e color;
    logic reserved;                   // committed and passed, reservation made
    logic cfg_ue;
  } meter_result_t;

  // Frame-end charge or close of a metered frame
  typedef struct packed {
    logic [MeterW-1:0] meter;
    logic excess;                     // the yellow bucket holds the reservation
    logic with_bytes;
    logic [BytesW-1:0] bytes;
    logic [BytesW-1:0] reserve;
  } meter_charge_t;

  // Filter counter update, one or more counts of one filter
  typedef struct packed {
    logic [FilterW-1:0] filter;
    logic matching;
    logic passing;
    logic not_passing;
    logic red;
    logic passing_sdu;
    logic not_passing_sdu;
  } filter_count_t;

  // Stream outcome of one lookup, to resolve in t0 + OfsStreamCount
  typedef struct packed {
    logic matched;                    // stages ran and counted a matching frame
    logic [FilterW-1:0] filter;
    logic log;                        // the filter's log bit
    stream_flags_t flags;             // drop_eligible and the three drop reasons
    logic ipv_en;
    logic [IpvW-1:0] ipv;
    logic ue;                         // stream identity, filter or meter configuration uncorrectable
    logic meter_reserved;
    logic [MeterW-1:0] meter;
    logic excess;
    logic [BytesW-1:0] meter_reserve;
    logic max_sdu_en;
    logic [MaxSduW-1:0] max_sdu;
    logic block_oversize;
  } stream_res_t;

  // The drop-eligible bit of the argument is no drop
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic stream_drop(stream_flags_t flags);
    return flags.filter_blocked || flags.gate_closed || flags.meter_drop;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Outcome of one traffic lookup, beside its release write in t0 + LookupLat
  typedef struct packed {
    logic [PortW-1:0] port;
    logic [HandleW-1:0] handle;
    desc_t desc;
    acl_key_t key;
    action_t action;                  // action applied, safe action included
    logic charged;                    // admitted by a committed check, holds a reservation
    logic [PolicerW-1:0] policer;
    logic [BytesW-1:0] reserve;
    logic [BytesW-1:0] can_bytes;     // payload of a CAN frame
    stream_res_t stream;
  } decision_t;

  // LOG

  typedef enum logic [7:0] {
    LOG_DENY    = 8'd1,
    LOG_EXCEED  = 8'd2,
    LOG_SAFE    = 8'd3,
    LOG_OVERRUN = 8'd4,
    LOG_LOST    = 8'd5,
    LOG_UE      = 8'd6,
    LOG_STREAM  = 8'd7
  } log_cause_e;

  // 32-byte record, byte 0 in [7:0]
  typedef struct packed {
    logic [31:0] action;
    logic [7:0] flags;                // [5] no_match [4] policer_exceed [3] safe [2] rule_hit [1] permit [0] epoch
    log_cause_e cause;
    logic [7:0] rule;
    logic [7:0] port;
    logic [KeyW-1:0] key;             // uncorrectable word: [31:16] index, [15:8] target, [7:0] table
    logic [TimeW-1:0] time_ns;
  } log_record_t;

  // Uncorrectable word found by scrub, a walk or a command, never by a lookup
  typedef struct packed {
    logic [3:0] target;
    logic [CmdIndexW-1:0] index;
  } ue_loc_t;

  // INTERRUPT CAUSES

  typedef enum int unsigned {
    IRQ_ACTIVATED  = 0,
    IRQ_ARM_REJECT = 1,
    IRQ_ECC_CORR   = 2,
    IRQ_ECC_UNCORR = 3,
    IRQ_LOG_PEND   = 4,
    IRQ_LOG_OVF    = 5,
    IRQ_LOG_BUSERR = 6,
    IRQ_DEC_FAULT  = 7,
    IRQ_CMD_DONE   = 8,
    IRQ_TIMER      = 9,
    IRQ_STREAM     = 10
  } irq_cause_e;

  localparam int unsigned NumIrq = 11;

endpackage
