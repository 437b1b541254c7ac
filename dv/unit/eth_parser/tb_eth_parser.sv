// Unit test of the Ethernet parser against frames and fields taken from scapy.
module tb_eth_parser;
  import wg_pkg::*;

  localparam int unsigned Port = 3;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned ClosedCycles = 24;
  localparam int unsigned FieldCount = 24;
  localparam string CasesFile = "dv/tests/cases/parser_frames.txt";

  // FRAMES

  class frame_c;
    int length;
    logic [7:0] data[];
    lookup_req_t expected;
    string note;

    function logic [7:0] byte_at(int index);
      if (index < data.size()) begin
        return data[index];
      end
      return 8'((index * 37 + 5) % 256);  // filler past the stored bytes
    endfunction
  endclass

  frame_c frames[$];

  // DUT

  logic clk;
  logic rst_n;
  logic open;
  logic [63:0] tdata;
  logic [7:0] tkeep;
  logic tlast;
  logic tvalid;
  logic tready;
  logic hdr_done;
  logic alloc_ok;
  logic [HandleW-1:0] alloc_handle;
  logic [31:0] time_lo;
  logic [JumpGenW-1:0] jump_gen;
  logic req_valid;
  lookup_req_t req;

  wg_eth_parser #(
      .Build(BUILD_LARGE),
      .Port (Port)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .open_i        (open),
      .s_tdata_i     (tdata),
      .s_tkeep_i     (tkeep),
      .s_tlast_i     (tlast),
      .s_tvalid_i    (tvalid),
      .s_tready_o    (tready),
      .hdr_done_o    (hdr_done),
      .alloc_ok_i    (alloc_ok),
      .alloc_handle_i(alloc_handle),
      .time_lo_i     (time_lo),
      .jump_gen_i    (jump_gen),
      .req_valid_o   (req_valid),
      .req_o         (req)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // READ CASES

  function automatic void fail(string reason);
    $display("TEST FAILED: %s", reason);
    $finish;
  endfunction

  task automatic read_cases();
    int fd;
    int line_number;
    string line;
    fd = $fopen(CasesFile, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", CasesFile));
    end
    line_number = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      int length;
      string hex;
      string note;
      logic [3:0] kind;
      logic [2:0] flags;
      logic [47:0] dst_mac, src_mac;
      logic [1:0] vlan_count;
      logic [11:0] vid;
      logic [2:0] pcp;
      logic dei;
      logic [15:0] ethertype;
      logic [127:0] src_ip, dst_ip;
      logic [7:0] ip_proto;
      logic [5:0] dscp;
      logic fragment, non_first, l4_valid, length_exact;
      logic [15:0] l4_src, l4_dst, length_hint;
      logic [5:0] tcp_flags;
      int fields;
      frame_c frame;

      line_number++;
      if (line.len() < 2 || line.getc(0) == "#") begin
        continue;
      end
      fields = $sscanf(
          line,
          "%d %s %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %s",
          length,
          hex,
          kind,
          flags,
          dst_mac,
          src_mac,
          vlan_count,
          vid,
          pcp,
          dei,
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
          length_exact,
          note
      );
      if (fields != FieldCount || length < 1 || hex.len() % 2 != 0 || hex.len() > 2 * length) begin
        fail($sformatf("%s line %0d does not parse (%0d fields)", CasesFile, line_number, fields));
      end
      frame = new();
      frame.length = length;
      frame.note = note;
      frame.data = new[hex.len() / 2];
      for (int i = 0; i < hex.len() / 2; i++) begin
        frame.data[i] = 8'(hex.substr(2 * i, 2 * i + 1).atohex());
      end
      frame.expected = '0;
      frame.expected.port = PortW'(Port);
      frame.expected.kind = frame_kind_e'(kind[2:0]);
      frame.expected.flags = flags;
      frame.expected.eth.dst_mac = dst_mac;
      frame.expected.eth.src_mac = src_mac;
      frame.expected.eth.vlan_count = vlan_count;
      frame.expected.eth.vid = vid;
      frame.expected.eth.pcp = pcp;
      frame.expected.dei = dei;
      frame.expected.eth.ethertype = ethertype;
      frame.expected.eth.src_ip = src_ip;
      frame.expected.eth.dst_ip = dst_ip;
      frame.expected.eth.ip_proto = ip_proto;
      frame.expected.eth.dscp = dscp;
      frame.expected.eth.fragment = fragment;
      frame.expected.eth.non_first_fragment = non_first;
      frame.expected.eth.l4_valid = l4_valid;
      frame.expected.eth.l4_src = l4_src;
      frame.expected.eth.l4_dst = l4_dst;
      frame.expected.eth.tcp_flags = tcp_flags;
      frame.expected.eth.length_hint = length_hint;
      frame.expected.eth.length_exact = length_exact;
      frames.push_back(frame);
    end
    $fclose(fd);
    if (frames.size() == 0) begin
      fail($sformatf("%s holds no frame", CasesFile));
    end
  endtask

  // DRIVER

  int unsigned cycle;
  int frame_index;  // over both passes
  int beat_index;
  int gap_left;
  bit driving;
  int completed;

  function automatic frame_c frame_of(int index);
    return frames[index%frames.size()];
  endfunction

  // Pass 0 runs the frames back to back, pass 1 with random gaps and bubbles.
  function automatic bit random_pass(int index);
    return index >= frames.size();
  endfunction

  task automatic drive_beat(int index, int beat);
    frame_c frame;
    int beats;
    frame = frame_of(index);
    beats = (frame.length + 7) / 8;
    tvalid <= 1'b1;
    tlast  <= beat == beats - 1;
    for (int lane = 0; lane < 8; lane++) begin
      int position = beat * 8 + lane;
      if (position < frame.length) begin
        tdata[8*lane+:8] <= frame.byte_at(position);
        tkeep[lane] <= 1'b1;
      end else begin
        tdata[8*lane+:8] <= 8'($urandom);  // data outside tkeep is junk
        tkeep[lane] <= 1'b0;
      end
    end
  endtask

  always @(posedge clk) begin
    if (driving) begin
      if (tvalid && tready) begin
        frame_c frame;
        frame = frame_of(frame_index);
        if (beat_index == (frame.length + 7) / 8 - 1) begin
          frame_index++;
          beat_index = 0;
          if (random_pass(frame_index) && $urandom_range(3) == 0) begin
            gap_left = $urandom_range(6, 1);
          end
        end else begin
          beat_index++;
        end
      end
      if (frame_index >= 2 * frames.size()) begin
        tvalid <= 1'b0;
        driving = 1'b0;
      end else if (gap_left > 0) begin
        tvalid <= 1'b0;
        gap_left--;
      end else if (random_pass(frame_index) && $urandom_range(4) == 0) begin
        tvalid <= 1'b0;
        tdata  <= {$urandom, $urandom};
      end else begin
        drive_beat(frame_index, beat_index);
      end
    end
    alloc_ok <= $urandom_range(7) != 0;
    alloc_handle <= HandleW'($urandom);
    time_lo <= time_lo + 32'($urandom_range(3, 2));
    if ($urandom_range(15) == 0) begin
      jump_gen <= jump_gen + 1'b1;
    end
  end

  // SCOREBOARD

  typedef struct {
    int unsigned due;
    int index;
    lookup_req_t expected;
  } pending_t;

  pending_t pending[$];
  int checked;
  int dropped;
  int done_index;

  task automatic report_mismatch(pending_t item);
    frame_c frame;
    frame = frame_of(item.index);
    $display("frame %0d (%s, %0d bytes): req_o differs", item.index % frames.size(), frame.note,
             frame.length);
    $display("  got      %p", req);
    $display("  expected %p", item.expected);
    fail("request fields differ");
  endtask

  always @(posedge clk) begin
    cycle++;
    if (hdr_done && !open) begin
      fail("header completed while closed");
    end
    if (hdr_done) begin
      if (alloc_ok) begin
        pending_t item;
        item.due = cycle + ParserLat;
        item.index = done_index;
        item.expected = frame_of(done_index).expected;
        item.expected.handle = alloc_handle;
        item.expected.time_lo = time_lo;
        item.expected.jump_gen = jump_gen;
        pending.push_back(item);
      end else begin
        dropped++;
      end
      done_index++;
      completed++;
    end
    if (pending.size() > 0 && pending[0].due == cycle) begin
      if (!req_valid) begin
        fail($sformatf("no request %0d cycles after completion", ParserLat));
      end
      if (req !== pending[0].expected) begin
        report_mismatch(pending[0]);
      end
      void'(pending.pop_front());
      checked++;
    end else if (req_valid) begin
      fail("request without a completion ParserLat cycles before");
    end
  end

  // SEQUENCE

  initial begin
    rst_n = 1'b0;
    open = 1'b0;
    tvalid = 1'b0;
    tdata = '0;
    tkeep = '0;
    tlast = 1'b0;
    alloc_ok = 1'b0;
    alloc_handle = '0;
    time_lo = 32'hFFFF_F000;
    jump_gen = '0;
    driving = 1'b0;
    frame_index = 0;
    beat_index = 0;
    gap_left = 0;
    cycle = 0;
    checked = 0;
    dropped = 0;
    completed = 0;
    done_index = 0;
    read_cases();
    $display("%0d frames read from %s", frames.size(), CasesFile);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    driving = 1'b1;
    repeat (ClosedCycles) @(posedge clk);
    open <= 1'b1;
    wait (!driving);
    repeat (ParserLat + 4) @(posedge clk);
    if (completed != 2 * frames.size()) begin
      fail($sformatf("%0d completions for %0d frames", completed, 2 * frames.size()));
    end
    if (pending.size() != 0 || checked == 0 || dropped == 0) begin
      fail($sformatf("%0d checked, %0d dropped, %0d pending", checked, dropped, pending.size()));
    end
    $display("%0d requests checked, %0d completions without allocation", checked, dropped);
    $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $finish;
  end

endmodule
