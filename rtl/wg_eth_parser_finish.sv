// Decode and flag pipeline behind the Ethernet parser capture.
`include "wg_assert.svh"

module wg_eth_parser_finish
  import wg_pkg::*;
#(
    parameter int unsigned Port = 0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  logic        [ HandleW-1:0] handle_i,
    input  logic        [        31:0] time_lo_i,
    input  logic        [JumpGenW-1:0] jump_gen_i,
    input  logic        [         7:0] count_i,
    input  logic        [    62*8-1:0] head_i,
    input  logic        [        31:0] ext1_i,
    input  logic        [        31:0] ext2_i,
    input  logic        [        31:0] l4_i,
    input  logic        [         7:0] tcp_flags_i,
    output logic                       req_valid_o,
    output lookup_req_t                req_o
);

  // CONSTANTS

  localparam int unsigned HeadBytes = 62;
  localparam int unsigned CountW = 8;
  localparam int unsigned OffsetW = 13;  // header byte offsets, extension headers reach 4 KiB
  localparam int unsigned Stages = 5;
  localparam int unsigned WindowBytes = 128;
  localparam int unsigned EthBytes = 14;
  localparam int unsigned TagBytes = 4;
  localparam int unsigned Ipv4MinBytes = 20;
  localparam int unsigned Ipv6Bytes = 40;
  localparam int unsigned TcpBytes = 20;
  localparam int unsigned UdpBytes = 8;
  localparam int unsigned FcsBytes = 4;

  localparam logic [15:0] TpidCtag = 16'h8100;
  localparam logic [15:0] TpidStag = 16'h88A8;
  localparam logic [15:0] EthIpv4 = 16'h0800;
  localparam logic [15:0] EthIpv6 = 16'h86DD;
  localparam logic [7:0] ProtoTcp = 8'd6;
  localparam logic [7:0] ProtoUdp = 8'd17;
  localparam logic [7:0] NhFragment = 8'd44;
  localparam logic [7:0] NhAuth = 8'd51;

  if (ParserLat != Stages + 1) begin : gen_bad_latency
    $error("finishing pipeline does not match ParserLat");
  end

  function automatic logic is_tpid(logic [15:0] value);
    return value == TpidCtag || value == TpidStag;
  endfunction

  function automatic logic is_ext(logic [7:0] next_header);
    return next_header == 8'd0 || next_header == 8'd43 || next_header == NhFragment ||
        next_header == 8'd60 || next_header == NhAuth;
  endfunction

  function automatic logic [OffsetW-1:0] ext_bytes(logic [7:0] next_header, logic [7:0] length);
    if (next_header == NhFragment) begin
      return OffsetW'(8);
    end
    if (next_header == NhAuth) begin
      return (OffsetW'(length) + OffsetW'(2)) << 2;
    end
    return (OffsetW'(length) + OffsetW'(1)) << 3;
  endfunction

  function automatic logic [OffsetW-1:0] l4_bytes(logic [7:0] proto);
    return proto == ProtoTcp ? OffsetW'(TcpBytes) : OffsetW'(UdpBytes);
  endfunction

  function automatic logic [7:0] head_byte(logic [8*HeadBytes-1:0] head, int unsigned index);
    return head[8*(HeadBytes-1-index)+:8];
  endfunction

  // STAGE 1: L2 AND L3 BYTES

  typedef struct packed {
    logic [HandleW-1:0] handle;
    logic [CountW-1:0] count;
    logic [47:0] dst_mac;
    logic [47:0] src_mac;
    logic [1:0] vlan_count;
    logic [15:0] tci;
    logic [15:0] ethertype;
    logic [4:0] l2_bytes;
    logic l2_cut;
    logic is_ipv4;
    logic is_ipv6;
    logic [8*Ipv6Bytes-1:0] l3;
    logic [31:0] ext1;
    logic [31:0] ext2;
    logic [31:0] l4;
    logic [7:0] tcp_flags;
  } stage1_t;

  stage1_t s1_d;
  stage1_t s1_q;

  always_comb begin
    logic tag_outer;
    logic tag_inner;
    logic l2_ok;

    s1_d = '0;
    s1_d.handle = handle_i;
    s1_d.count = count_i;
    s1_d.dst_mac = head_i[8*HeadBytes-1-:48];
    s1_d.src_mac = head_i[8*HeadBytes-49-:48];

    // A tag counts only when both TPID bytes arrived.
    tag_outer = is_tpid({head_byte(head_i, 12), head_byte(head_i, 13)}) &&
        count_i >= CountW'(EthBytes);
    tag_inner = tag_outer && is_tpid({head_byte(head_i, 16), head_byte(head_i, 17)}) &&
        count_i >= CountW'(EthBytes + TagBytes);
    s1_d.vlan_count = {1'b0, tag_outer} + {1'b0, tag_inner};
    s1_d.l2_bytes = 5'(EthBytes) + {s1_d.vlan_count, 2'b00};
    if (tag_outer) begin
      s1_d.tci = {head_byte(head_i, 14), head_byte(head_i, 15)};
    end
    for (int i = 0; i < Ipv6Bytes; i++) begin
      case (s1_d.vlan_count)
        2'd0: s1_d.l3[8*(Ipv6Bytes-1-i)+:8] = head_byte(head_i, EthBytes + i);
        2'd1: s1_d.l3[8*(Ipv6Bytes-1-i)+:8] = head_byte(head_i, EthBytes + TagBytes + i);
        default: s1_d.l3[8*(Ipv6Bytes-1-i)+:8] = head_byte(head_i, EthBytes + 2 * TagBytes + i);
      endcase
    end
    case (s1_d.vlan_count)
      2'd0: s1_d.ethertype = {head_byte(head_i, 12), head_byte(head_i, 13)};
      2'd1: s1_d.ethertype = {head_byte(head_i, 16), head_byte(head_i, 17)};
      default: s1_d.ethertype = {head_byte(head_i, 20), head_byte(head_i, 21)};
    endcase

    l2_ok = count_i >= CountW'(s1_d.l2_bytes);
    s1_d.l2_cut = !l2_ok;
    s1_d.is_ipv4 = l2_ok && s1_d.ethertype == EthIpv4;
    s1_d.is_ipv6 = l2_ok && s1_d.ethertype == EthIpv6;
    s1_d.ext1 = ext1_i;
    s1_d.ext2 = ext2_i;
    s1_d.l4 = l4_i;
    s1_d.tcp_flags = tcp_flags_i;
  end

  // STAGE 2: FIELD DECODE

  typedef struct packed {
    logic [HandleW-1:0] handle;
    logic [CountW-1:0] count;
    logic [47:0] dst_mac;
    logic [47:0] src_mac;
    logic [1:0] vlan_count;
    logic [15:0] tci;
    logic [15:0] ethertype;
    logic [4:0] l2_bytes;
    logic l2_cut;
    logic is_ipv4;
    logic is_ipv6;
    logic malformed;
    logic [127:0] src_ip;
    logic [127:0] dst_ip;
    logic [5:0] dscp;
    logic [15:0] ip_length;  // IPv4 total length or IPv6 payload length
    logic [OffsetW-1:0] l3_need;  // bytes of the L3 header proper
    logic [OffsetW-1:0] l4_rel;  // L4 offset from the L3 start
    logic ipv4_fragment;
    logic ipv4_non_first;
    logic [7:0] proto0;  // IPv4 protocol or IPv6 next header
    logic [7:0] proto1;
    logic [7:0] proto2;
    logic ext1_present;
    logic ext2_present;
    logic ext3_present;
    logic [OffsetW-1:0] ext1_len;
    logic [OffsetW-1:0] ext2_len;
    logic [13:0] ext1_frag;  // {offset, M} of a fragment header
    logic [13:0] ext2_frag;
    logic [31:0] l4;
    logic [7:0] tcp_flags;
  } stage2_t;

  stage2_t s2_d;
  stage2_t s2_q;

  always_comb begin
    logic [3:0] ihl;
    logic [OffsetW-1:0] ihl_bytes;
    logic ext1_non_first;
    logic ext2_non_first;

    s2_d = '0;
    s2_d.handle = s1_q.handle;
    s2_d.count = s1_q.count;
    s2_d.dst_mac = s1_q.dst_mac;
    s2_d.src_mac = s1_q.src_mac;
    s2_d.vlan_count = s1_q.vlan_count;
    s2_d.tci = s1_q.tci;
    s2_d.ethertype = s1_q.ethertype;
    s2_d.l2_bytes = s1_q.l2_bytes;
    s2_d.l2_cut = s1_q.l2_cut;
    s2_d.is_ipv4 = s1_q.is_ipv4;
    s2_d.is_ipv6 = s1_q.is_ipv6;
    s2_d.l4 = s1_q.l4;
    s2_d.tcp_flags = s1_q.tcp_flags;

    ihl = s1_q.l3[315:312];
    ihl_bytes = OffsetW'(ihl) << 2;
    s2_d.proto1 = s1_q.ext1[31:24];
    s2_d.proto2 = s1_q.ext2[31:24];
    s2_d.ext1_len = ext_bytes(s1_q.l3[271:264], s1_q.ext1[23:16]);
    s2_d.ext2_len = ext_bytes(s2_d.proto1, s1_q.ext2[23:16]);
    s2_d.ext1_frag = {s1_q.ext1[15:3], s1_q.ext1[0]};
    s2_d.ext2_frag = {s1_q.ext2[15:3], s1_q.ext2[0]};
    ext1_non_first = s1_q.l3[271:264] == NhFragment && s2_d.ext1_frag[13:1] != '0;
    ext2_non_first = s2_d.proto1 == NhFragment && s2_d.ext2_frag[13:1] != '0;

    if (s1_q.is_ipv4) begin
      s2_d.malformed = s1_q.l3[319:316] != 4'd4 || ihl < 4'd5 || s1_q.l3[303:288] < 16'(ihl_bytes);
      s2_d.src_ip = {96'd0, s1_q.l3[223:192]};
      s2_d.dst_ip = {96'd0, s1_q.l3[191:160]};
      s2_d.dscp = s1_q.l3[311:306];
      s2_d.ip_length = s1_q.l3[303:288];
      s2_d.ipv4_fragment = s1_q.l3[269] || s1_q.l3[268:256] != '0;
      s2_d.ipv4_non_first = s1_q.l3[268:256] != '0;
      s2_d.proto0 = s1_q.l3[247:240];
      s2_d.l3_need = ihl < 4'd5 ? OffsetW'(Ipv4MinBytes) : ihl_bytes;
      s2_d.l4_rel = ihl_bytes;
    end else if (s1_q.is_ipv6) begin
      s2_d.malformed = s1_q.l3[319:316] != 4'd6;
      s2_d.src_ip = s1_q.l3[255:128];
      s2_d.dst_ip = s1_q.l3[127:0];
      s2_d.dscp = s1_q.l3[315:310];
      s2_d.ip_length = s1_q.l3[287:272];
      s2_d.proto0 = s1_q.l3[271:264];
      s2_d.l3_need = OffsetW'(Ipv6Bytes);

      // The walk ends at a non-first fragment header, because what follows it is fragment data.
      s2_d.ext1_present = is_ext(s2_d.proto0);
      s2_d.ext2_present = s2_d.ext1_present && !ext1_non_first && is_ext(s2_d.proto1);
      s2_d.ext3_present = s2_d.ext2_present && !ext2_non_first && is_ext(s2_d.proto2);
      if (!s2_d.ext1_present) begin
        s2_d.l4_rel = OffsetW'(Ipv6Bytes);
      end else if (!s2_d.ext2_present) begin
        s2_d.l4_rel = OffsetW'(Ipv6Bytes) + s2_d.ext1_len;
      end else begin
        s2_d.l4_rel = OffsetW'(Ipv6Bytes) + s2_d.ext1_len + s2_d.ext2_len;
      end
    end
  end

  // STAGE 3: HEADER ENDS

  typedef struct packed {
    logic [HandleW-1:0] handle;
    logic [CountW-1:0] count;
    logic [47:0] dst_mac;
    logic [47:0] src_mac;
    logic [1:0] vlan_count;
    logic [15:0] tci;
    logic [15:0] ethertype;
    logic l2_cut;
    logic is_ipv4;
    logic is_ipv6;
    logic malformed;
    logic [127:0] src_ip;
    logic [127:0] dst_ip;
    logic [5:0] dscp;
    logic ipv4_fragment;
    logic ipv4_non_first;
    logic [7:0] proto0;
    logic [7:0] proto1;
    logic [7:0] proto2;
    logic [7:0] final_proto;
    logic ext1_present;
    logic ext2_present;
    logic ext3_present;
    logic [13:0] ext1_frag;
    logic [13:0] ext2_frag;
    logic [OffsetW-1:0] l3_end;
    logic [OffsetW-1:0] ext1_end;
    logic [OffsetW-1:0] ext2_end;
    logic [OffsetW-1:0] l4_end;
    logic [16:0] ip_hint;  // carry kept for the saturation in stage 4
    logic [31:0] l4;
    logic [7:0] tcp_flags;
  } stage3_t;

  stage3_t s3_d;
  stage3_t s3_q;

  always_comb begin
    logic [OffsetW-1:0] l3_start;

    s3_d = '0;
    s3_d.handle = s2_q.handle;
    s3_d.count = s2_q.count;
    s3_d.dst_mac = s2_q.dst_mac;
    s3_d.src_mac = s2_q.src_mac;
    s3_d.vlan_count = s2_q.vlan_count;
    s3_d.tci = s2_q.tci;
    s3_d.ethertype = s2_q.ethertype;
    s3_d.l2_cut = s2_q.l2_cut;
    s3_d.is_ipv4 = s2_q.is_ipv4;
    s3_d.is_ipv6 = s2_q.is_ipv6;
    s3_d.malformed = s2_q.malformed;
    s3_d.src_ip = s2_q.src_ip;
    s3_d.dst_ip = s2_q.dst_ip;
    s3_d.dscp = s2_q.dscp;
    s3_d.ipv4_fragment = s2_q.ipv4_fragment;
    s3_d.ipv4_non_first = s2_q.ipv4_non_first;
    s3_d.proto0 = s2_q.proto0;
    s3_d.proto1 = s2_q.proto1;
    s3_d.proto2 = s2_q.proto2;
    s3_d.ext1_present = s2_q.ext1_present;
    s3_d.ext2_present = s2_q.ext2_present;
    s3_d.ext3_present = s2_q.ext3_present;
    s3_d.ext1_frag = s2_q.ext1_frag;
    s3_d.ext2_frag = s2_q.ext2_frag;
    s3_d.l4 = s2_q.l4;
    s3_d.tcp_flags = s2_q.tcp_flags;

    if (s2_q.is_ipv4 || !s2_q.ext1_present) begin
      s3_d.final_proto = s2_q.proto0;
    end else if (!s2_q.ext2_present) begin
      s3_d.final_proto = s2_q.proto1;
    end else begin
      s3_d.final_proto = s2_q.proto2;
    end

    l3_start = OffsetW'(s2_q.l2_bytes);
    s3_d.l3_end = l3_start + s2_q.l3_need;
    s3_d.ext1_end = l3_start + OffsetW'(Ipv6Bytes) + s2_q.ext1_len;
    s3_d.ext2_end = l3_start + OffsetW'(Ipv6Bytes) + s2_q.ext1_len + s2_q.ext2_len;
    s3_d.l4_end = l3_start + s2_q.l4_rel + l4_bytes(s3_d.final_proto);
    if (s2_q.is_ipv4) begin
      s3_d.ip_hint = 17'(s2_q.ip_length) + 17'(s2_q.l2_bytes) + 17'(FcsBytes);
    end else if (s2_q.is_ipv6) begin
      s3_d.ip_hint = 17'(s2_q.ip_length) + 17'(Ipv6Bytes) + 17'(s2_q.l2_bytes) + 17'(FcsBytes);
    end
  end

  // STAGE 4: CUTS AND WALK

  typedef struct packed {
    logic [HandleW-1:0] handle;
    logic [47:0] dst_mac;
    logic [47:0] src_mac;
    logic [1:0] vlan_count;
    logic [15:0] tci;
    logic [15:0] ethertype;
    frame_kind_e kind;
    parse_flags_t flags;
    logic [127:0] src_ip;
    logic [127:0] dst_ip;
    logic [7:0] ip_proto;
    logic [5:0] dscp;
    logic fragment;
    logic non_first_fragment;
    logic l4_given;
    logic l4_valid;
    logic is_tcp;
    logic [31:0] l4;
    logic [7:0] tcp_flags;
    logic [15:0] length_hint;
    logic length_exact;
  } stage4_t;

  stage4_t s4_d;
  stage4_t s4_q;

  always_comb begin
    logic [OffsetW-1:0] count;
    logic exact;
    logic cut;
    logic l3_cut;
    logic ext1_cut;
    logic ext2_cut;
    logic l4_cut;
    logic walk_ok;
    logic l4_known;

    walk_ok = 1'b0;
    count = OffsetW'(s3_q.count);
    exact = s3_q.count < CountW'(WindowBytes);
    l3_cut = count < s3_q.l3_end;
    ext1_cut = s3_q.ext1_present && count < s3_q.ext1_end;
    ext2_cut = s3_q.ext2_present && count < s3_q.ext2_end;
    l4_cut = count < s3_q.l4_end;
    l4_known = s3_q.final_proto == ProtoTcp || s3_q.final_proto == ProtoUdp;

    s4_d = '0;
    s4_d.handle = s3_q.handle;
    s4_d.dst_mac = s3_q.dst_mac;
    s4_d.src_mac = s3_q.src_mac;
    s4_d.vlan_count = s3_q.vlan_count;
    s4_d.tci = s3_q.tci;
    s4_d.ethertype = s3_q.ethertype;
    s4_d.l4 = s3_q.l4;
    s4_d.tcp_flags = s3_q.tcp_flags;
    s4_d.is_tcp = s3_q.final_proto == ProtoTcp;
    s4_d.kind = KIND_L2;
    s4_d.length_exact = exact;
    s4_d.length_hint = exact ? 16'(s3_q.count) + 16'(FcsBytes) : '0;
    cut = s3_q.l2_cut;

    if (s3_q.is_ipv4) begin
      s4_d.kind = KIND_IPV4;
      s4_d.flags.malformed = s3_q.malformed;
      s4_d.src_ip = s3_q.src_ip;
      s4_d.dst_ip = s3_q.dst_ip;
      s4_d.dscp = s3_q.dscp;
      s4_d.ip_proto = s3_q.proto0;
      s4_d.fragment = s3_q.ipv4_fragment;
      s4_d.non_first_fragment = s3_q.ipv4_non_first;
      s4_d.l4_given = !l3_cut && !s3_q.malformed && !s3_q.ipv4_non_first && l4_known;
      cut = l3_cut || (s4_d.l4_given && l4_cut);
      if (!exact) begin
        s4_d.length_hint = s3_q.ip_hint[16] ? '1 : s3_q.ip_hint[15:0];
      end
    end else if (s3_q.is_ipv6) begin
      s4_d.kind = KIND_IPV6;
      s4_d.flags.malformed = s3_q.malformed;
      s4_d.src_ip = s3_q.src_ip;
      s4_d.dst_ip = s3_q.dst_ip;
      s4_d.dscp = s3_q.dscp;
      s4_d.ip_proto = s3_q.proto0;
      walk_ok = !l3_cut && !s3_q.malformed;
      if (walk_ok && s3_q.ext1_present && !ext1_cut) begin
        s4_d.ip_proto = s3_q.proto1;
        if (s3_q.proto0 == NhFragment) begin
          s4_d.fragment = s3_q.ext1_frag[0] || s3_q.ext1_frag[13:1] != '0;
          s4_d.non_first_fragment = s3_q.ext1_frag[13:1] != '0;
        end
        if (s3_q.ext2_present && !ext2_cut) begin
          s4_d.ip_proto = s3_q.proto2;
          if (s3_q.proto1 == NhFragment) begin
            s4_d.fragment = s3_q.ext2_frag[0] || s3_q.ext2_frag[13:1] != '0;
            s4_d.non_first_fragment = s3_q.ext2_frag[13:1] != '0;
          end
        end
      end
      s4_d.flags.beyond_window = walk_ok && !ext1_cut && !ext2_cut && s3_q.ext3_present;
      s4_d.l4_given = walk_ok && !ext1_cut && !ext2_cut && !s3_q.ext3_present &&
          !s4_d.non_first_fragment && l4_known;
      cut = l3_cut || (!s3_q.malformed && (ext1_cut || ext2_cut)) || (s4_d.l4_given && l4_cut);
      if (!exact) begin
        s4_d.length_hint = s3_q.ip_hint[16] ? '1 : s3_q.ip_hint[15:0];
      end
    end

    s4_d.l4_valid = s4_d.l4_given && !l4_cut;
    s4_d.flags.truncated = cut && exact;
    s4_d.flags.beyond_window = s4_d.flags.beyond_window || (cut && !exact);
  end

  // COMPLETION STAMP
  // Time and jump generation of the completion cycle ride beside the stage registers.

  typedef struct packed {
    logic [31:0] time_lo;
    logic [JumpGenW-1:0] jump_gen;
  } stamp_t;

  stamp_t [Stages-2:0] stamp_q;

  always_ff @(posedge clk_i) begin
    stamp_q <= {stamp_q[Stages-3:0], stamp_t'{time_lo: time_lo_i, jump_gen: jump_gen_i}};
  end

  // STAGE 5: REQUEST

  lookup_req_t req_d;

  always_comb begin
    req_d = '0;
    req_d.jump_gen = stamp_q[Stages-2].jump_gen;
    req_d.time_lo = stamp_q[Stages-2].time_lo;
    req_d.dei = s4_q.tci[12];
    req_d.port = PortW'(Port);
    req_d.handle = s4_q.handle;
    req_d.kind = s4_q.kind;
    req_d.flags = s4_q.flags;
    req_d.eth.dst_mac = s4_q.dst_mac;
    req_d.eth.src_mac = s4_q.src_mac;
    req_d.eth.vlan_count = s4_q.vlan_count;
    req_d.eth.vid = s4_q.tci[11:0];
    req_d.eth.pcp = s4_q.tci[15:13];
    req_d.eth.ethertype = s4_q.ethertype;
    req_d.eth.src_ip = s4_q.src_ip;
    req_d.eth.dst_ip = s4_q.dst_ip;
    req_d.eth.ip_proto = s4_q.ip_proto;
    req_d.eth.dscp = s4_q.dscp;
    req_d.eth.fragment = s4_q.fragment;
    req_d.eth.non_first_fragment = s4_q.non_first_fragment;
    req_d.eth.l4_valid = s4_q.l4_valid;
    if (s4_q.l4_given) begin
      req_d.eth.l4_src = s4_q.l4[31:16];
      req_d.eth.l4_dst = s4_q.l4[15:0];
      if (s4_q.is_tcp) begin
        req_d.eth.tcp_flags = s4_q.tcp_flags[5:0];
      end
    end
    req_d.eth.length_hint  = s4_q.length_hint;
    req_d.eth.length_exact = s4_q.length_exact;
  end

  // PIPELINE REGISTERS

  logic [Stages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    s1_q  <= s1_d;
    s2_q  <= s2_d;
    s3_q  <= s3_d;
    s4_q  <= s4_d;
    req_o <= req_d;
  end

  assign req_valid_o = valid_q[Stages-1];

  // ASSERTIONS

  `WG_ASSERT(ValidAfter_A, valid_i |-> ##Stages req_valid_o)
  `WG_ASSERT(ValidFrom_A, req_valid_o |-> $past(valid_i, Stages))
  `WG_ASSERT(ReqPort_A, req_valid_o |-> req_o.port == PortW'(Port))
  `WG_ASSERT(HintSaturates_A,
             (valid_q[2] && !s4_d.length_exact && s3_q.ip_hint[16]) |-> s4_d.length_hint == '1)

endmodule
