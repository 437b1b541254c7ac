// Streaming header parser for the snoop of one Ethernet port.
`include "wg_assert.svh"

module wg_eth_parser
  import wg_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Build is taken by every unit, the parser has no build-dependent size.
    parameter build_e Build = BUILD_LARGE,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned Port = 0
) (
    input  logic                       clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                       open_i,
    input  logic        [        63:0] s_tdata_i,
    input  logic        [         7:0] s_tkeep_i,
    input  logic                       s_tlast_i,
    input  logic                       s_tvalid_i,
    output logic                       s_tready_o,
    output logic                       hdr_done_o,
    input  logic                       alloc_ok_i,
    input  logic        [ HandleW-1:0] alloc_handle_i,
    input  logic        [        31:0] time_lo_i = '0,   // timebase [31:0]
    input  logic        [JumpGenW-1:0] jump_gen_i = '0,
    output logic                       req_valid_o,
    output lookup_req_t                req_o
);

  // CONSTANTS

  localparam int unsigned BeatBytes = 8;
  localparam int unsigned WindowBeats = 16;
  localparam int unsigned BeatW = 5;  // beat index, WindowBeats means past the window
  localparam int unsigned CountW = 8;
  localparam int unsigned HeadBytes = 62;  // two tags and a full IPv6 header
  localparam int unsigned WordW = 11;  // word w holds frame bytes 4w+2 to 4w+5
  localparam int unsigned SettleBeat = 4;  // first beat a running capture can hit

  localparam logic [15:0] TpidCtag = 16'h8100;
  localparam logic [15:0] TpidStag = 16'h88A8;

  localparam int unsigned EthWords = 3;  // words before L3 when untagged
  localparam int unsigned Ipv6Words = 10;
  localparam int unsigned TcpFlagsWord = 3;

  localparam int unsigned CapExt1 = 0;
  localparam int unsigned CapExt2 = 1;
  localparam int unsigned CapL4 = 2;
  localparam int unsigned CapTcp = 3;
  localparam int unsigned NumCaps = 4;

  // STREAM POSITION

  logic accept;
  logic first;
  logic in_window;
  logic mid_q;
  logic [BeatW-1:0] beat_q;
  logic [BeatW-1:0] beat;
  logic [CountW-1:0] count_q;
  logic [7:0] lane[BeatBytes];

  assign s_tready_o = open_i;
  assign accept = s_tvalid_i && open_i;
  assign hdr_done_o = accept && s_tlast_i;
  assign first = !mid_q;
  assign beat = first ? '0 : beat_q;
  assign in_window = beat < BeatW'(WindowBeats);

  for (genvar j = 0; j < BeatBytes; j++) begin : gen_lane
    assign lane[j] = s_tdata_i[8*j+:8] & {8{s_tkeep_i[j]}};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_q   <= 1'b0;
      beat_q  <= '0;
      count_q <= '0;
    end else if (accept) begin
      mid_q <= !s_tlast_i;
      if (in_window) begin
        beat_q  <= beat + 1'b1;
        count_q <= {beat[3:0], 3'b000} + CountW'($countones(s_tkeep_i));
      end
    end
  end

  // FIXED HEAD BYTES

  logic [7:0] head_q[HeadBytes];

  for (genvar p = 0; p < HeadBytes; p++) begin : gen_head
    localparam logic [BeatW-1:0] HeadBeat = BeatW'(p / BeatBytes);
    always_ff @(posedge clk_i) begin
      if (accept && (first || beat == HeadBeat)) begin
        head_q[p] <= (beat == HeadBeat) ? lane[p%BeatBytes] : '0;
      end
    end
  end

  // HEADER POSITIONS

  function automatic logic is_tpid(logic [15:0] value);
    return value == TpidCtag || value == TpidStag;
  endfunction

  function automatic logic is_ext(logic [7:0] next_header);
    return next_header == 8'd0 || next_header == 8'd43 || next_header == 8'd44 ||
        next_header == 8'd60 || next_header == 8'd51;
  endfunction

  // Extension header length in words
  function automatic logic [WordW-1:0] ext_words(logic [7:0] next_header, logic [7:0] length);
    if (next_header == 8'd44) begin
      return WordW'(2);
    end
    if (next_header == 8'd51) begin
      return WordW'(length) + WordW'(2);
    end
    return (WordW'(length) << 1) + WordW'(2);
  endfunction

  logic [31:0] cap_q[NumCaps];
  logic [WordW-1:0] cap_word[NumCaps];

  logic tag_outer;
  logic tag_inner;
  logic [15:0] type_now;
  logic [1:0] l3_sel;
  logic [3:0] l3_ihl;
  logic [7:0] l3_byte6;

  logic [WordW-1:0] l3_word_q;
  logic ipv4_q;
  logic [3:0] ihl_q;
  logic [7:0] nh0_q;
  logic [WordW-1:0] ext1_word_q;
  logic [WordW-1:0] ext2_word;
  logic [WordW-1:0] ext2_word_q;
  logic [WordW-1:0] l4_word;
  logic [WordW-1:0] l4_word_q;

  assign tag_outer = is_tpid({head_q[12], head_q[13]});
  assign tag_inner = tag_outer && is_tpid({head_q[16], head_q[17]});
  assign l3_sel = {1'b0, tag_outer} + {1'b0, tag_inner};

  always_comb begin
    case (l3_sel)
      2'd0: begin
        type_now = {head_q[12], head_q[13]};
        l3_ihl   = head_q[14][3:0];
        l3_byte6 = head_q[20];
      end
      2'd1: begin
        type_now = {head_q[16], head_q[17]};
        l3_ihl   = head_q[18][3:0];
        l3_byte6 = head_q[24];
      end
      default: begin
        type_now = {head_q[20], head_q[21]};
        l3_ihl   = head_q[22][3:0];
        l3_byte6 = head_q[28];
      end
    endcase
  end

  // One cycle late, so the running captures wait for SettleBeat.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l3_word_q   <= '0;
      ipv4_q      <= 1'b0;
      ihl_q       <= '0;
      nh0_q       <= '0;
      ext1_word_q <= '0;
      ext2_word_q <= '0;
      l4_word_q   <= '0;
    end else begin
      l3_word_q   <= WordW'(EthWords) + WordW'(l3_sel);
      ipv4_q      <= type_now == 16'h0800;
      ihl_q       <= l3_ihl;
      nh0_q       <= l3_byte6;
      ext1_word_q <= l3_word_q + WordW'(Ipv6Words);
      ext2_word_q <= ext2_word;
      l4_word_q   <= l4_word;
    end
  end

  assign ext2_word = ext1_word_q + ext_words(nh0_q, cap_q[CapExt1][23:16]);

  always_comb begin
    if (ipv4_q) begin
      l4_word = l3_word_q + WordW'(ihl_q);
    end else if (!is_ext(nh0_q)) begin
      l4_word = ext1_word_q;
    end else if (!is_ext(cap_q[CapExt1][31:24])) begin
      l4_word = ext2_word;
    end else begin
      l4_word = ext2_word_q + ext_words(cap_q[CapExt1][31:24], cap_q[CapExt2][23:16]);
    end
  end

  assign cap_word[CapExt1] = ext1_word_q;
  assign cap_word[CapExt2] = ext2_word;
  assign cap_word[CapL4]   = l4_word;
  assign cap_word[CapTcp]  = l4_word_q + WordW'(TcpFlagsWord);

  // RUNNING CAPTURES

  for (genvar c = 0; c < NumCaps; c++) begin : gen_cap
    logic [WordW-1:0] high_beat;
    logic [WordW-1:0] low_beat;
    logic settled;
    logic hit_high;
    logic hit_low;
    logic [15:0] data_high;
    logic [15:0] data_low;

    assign high_beat = cap_word[c] >> 1;
    assign low_beat  = (cap_word[c] + 1'b1) >> 1;
    assign settled   = accept && beat >= BeatW'(SettleBeat);
    assign hit_high  = settled && high_beat[WordW-1:4] == '0 && beat == BeatW'(high_beat[3:0]);
    assign hit_low   = settled && low_beat[WordW-1:4] == '0 && beat == BeatW'(low_beat[3:0]);
    assign data_high = cap_word[c][0] ? {lane[6], lane[7]} : {lane[2], lane[3]};
    assign data_low  = cap_word[c][0] ? {lane[0], lane[1]} : {lane[4], lane[5]};

    always_ff @(posedge clk_i) begin
      if (accept && first) begin
        cap_q[c] <= '0;
      end else begin
        if (hit_high) begin
          cap_q[c][31:16] <= data_high;
        end
        if (hit_low) begin
          cap_q[c][15:0] <= data_low;
        end
      end
    end
  end

  // COMPLETION

  logic done_q;
  logic [HandleW-1:0] handle_q;
  logic [31:0] time_lo_q;
  logic [JumpGenW-1:0] jump_gen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= hdr_done_o && alloc_ok_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdr_done_o) begin
      handle_q   <= alloc_handle_i;
      time_lo_q  <= time_lo_i;
      jump_gen_q <= jump_gen_i;
    end
  end

  // FINISHING PIPELINE

  logic [8*HeadBytes-1:0] head_flat;

  for (genvar p = 0; p < HeadBytes; p++) begin : gen_flat
    assign head_flat[8*(HeadBytes-1-p)+:8] = head_q[p];
  end

  wg_eth_parser_finish #(
      .Port(Port)
  ) u_finish (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (done_q),
      .handle_i   (handle_q),
      .time_lo_i  (time_lo_q),
      .jump_gen_i (jump_gen_q),
      .count_i    (count_q),
      .head_i     (head_flat),
      .ext1_i     (cap_q[CapExt1]),
      .ext2_i     (cap_q[CapExt2]),
      .l4_i       (cap_q[CapL4]),
      .tcp_flags_i(cap_q[CapTcp][23:16]),
      .req_valid_o(req_valid_o),
      .req_o      (req_o)
  );

  // ASSERTIONS

  `WG_ASSERT(ClosedNoBeat_A, !(s_tvalid_i && s_tready_o && !open_i))
  `WG_ASSERT(KeepFull_A, accept && !s_tlast_i |-> s_tkeep_i == '1)
  `WG_ASSERT(KeepContiguous_A,
             accept && s_tlast_i |-> s_tkeep_i[0] && ((s_tkeep_i & (s_tkeep_i + 8'd1)) == '0))
  `WG_ASSERT(ReqAfterDone_A, hdr_done_o && alloc_ok_i |-> ##ParserLat req_valid_o)
  `WG_ASSERT(ReqFromDone_A, req_valid_o |-> $past(hdr_done_o && alloc_ok_i, ParserLat))

endmodule
