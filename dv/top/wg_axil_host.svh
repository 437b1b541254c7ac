// AXI4-Lite host model and table commands, included by the top-level testbenches. The
// including module provides clk, cycle, the host port signals and fail(string).

  localparam bit [1:0] RespOkay = 2'b00;
  localparam bit [1:0] RespSlverr = 2'b10;
  localparam bit [15:0] RegCmdTable = 16'h0400;
  localparam bit [15:0] RegCmdGo = 16'h0418;
  localparam bit [15:0] RegCmdStatus = 16'h041C;
  localparam bit [15:0] RegCmdData = 16'h0440;
  localparam bit [15:0] RegCmdRsp = 16'h0480;
  localparam int CmdWords = 10;

  // HOST MODEL
  // Every access starts at a falling edge. Its accept cycle is the value of cycle at the
  // rising edge that takes the address, so cycle must advance by a nonblocking assignment.

  bit [31:0] reg_cache[bit [15:0]];  // last value written, so table commands skip repeats
  int host_stamp_offset = 0;  // 1 where a testbench numbers a cycle by its closing edge

  task automatic axil_write(input bit [15:0] addr, input bit [31:0] data, output bit [1:0] resp,
                            output longint accept);
    bit aw_done = 0;
    bit w_done = 0;
    @(negedge clk);
    awaddr  = addr;
    awvalid = 1'b1;
    wdata   = data;
    wstrb   = 4'hF;
    wvalid  = 1'b1;
    bready  = 1'b1;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (awvalid && awready) aw_done = 1;
      if (wvalid && wready) w_done = 1;
      accept = cycle + host_stamp_offset;
      @(negedge clk);
      if (aw_done) awvalid = 1'b0;
      if (w_done) wvalid = 1'b0;
    end
    forever begin
      if (bvalid === 1'b1) break;
      @(posedge clk);
      if (bvalid === 1'b1) break;
      @(negedge clk);
    end
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic axil_read(input bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp,
                           output longint accept);
    @(negedge clk);
    araddr  = addr;
    arvalid = 1'b1;
    rready  = 1'b1;
    forever begin
      @(posedge clk);
      if (arready === 1'b1) break;
    end
    accept = cycle + host_stamp_offset;
    @(negedge clk);
    arvalid = 1'b0;
    forever begin
      if (rvalid === 1'b1) break;
      @(posedge clk);
      if (rvalid === 1'b1) break;
      @(negedge clk);
    end
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic wr(input bit [15:0] addr, input bit [31:0] data);
    bit [1:0] resp;
    longint accept;
    axil_write(addr, data, resp, accept);
    if (resp != RespOkay) fail($sformatf("write %h = %h got response %0d", addr, data, resp));
    reg_cache[addr] = data;
  endtask

  task automatic wr_cached(input bit [15:0] addr, input bit [31:0] data);
    if (reg_cache.exists(addr) && reg_cache[addr] == data) return;
    wr(addr, data);
  endtask

  task automatic wr_expect(input bit [15:0] addr, input bit [31:0] data, input bit [1:0] want,
                           input string what);
    bit [1:0] resp;
    longint accept;
    axil_write(addr, data, resp, accept);
    if (resp != want) begin
      fail($sformatf("%s: write %h got response %0d, expected %0d", what, addr, resp, want));
    end
  endtask

  task automatic rd(input bit [15:0] addr, output bit [31:0] data, output longint accept);
    bit [1:0] resp;
    axil_read(addr, data, resp, accept);
    if (resp != RespOkay) fail($sformatf("read %h got response %0d", addr, resp));
  endtask

  task automatic read_ok(input bit [15:0] addr, output bit [31:0] data);
    longint accept;
    rd(addr, data, accept);
  endtask

  task automatic rd_expect(input bit [15:0] addr, input bit [31:0] want);
    bit [31:0] value;
    longint accept;
    rd(addr, value, accept);
    if (value !== want) fail($sformatf("read %h gave %h, expected %h", addr, value, want));
  endtask

  // POSTED WRITES
  // A posted write returns once address and data are taken, so a second access can follow
  // before the response. Responses queue in order for axil_take_response. The monitor starts
  // with the first posted write rather than as a process of its own, because another static
  // process would move the random seeds of the including testbench.

  int host_posted = 0;
  bit host_monitor_on = 0;
  bit [1:0] host_resp[$];
  longint host_resp_cycle[$];

  task automatic host_response_monitor();
    forever begin
      @(posedge clk);
      if (host_posted > 0 && bvalid === 1'b1 && bready === 1'b1) begin
        host_resp.push_back(bresp);
        host_resp_cycle.push_back(cycle + host_stamp_offset);
        host_posted--;
      end
    end
  endtask

  // Starts at the current falling edge, to offer two writes in adjacent cycles
  task automatic axil_post_write(input bit [15:0] addr, input bit [31:0] data,
                                 output longint accept);
    bit aw_done = 0;
    bit w_done = 0;
    if (!host_monitor_on) begin
      host_monitor_on = 1;
      fork
        host_response_monitor();
      join_none
    end
    host_posted++;
    awaddr  = addr;
    awvalid = 1'b1;
    wdata   = data;
    wstrb   = 4'hF;
    wvalid  = 1'b1;
    bready  = 1'b1;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (awvalid && awready) aw_done = 1;
      if (wvalid && wready) w_done = 1;
      accept = cycle + host_stamp_offset;
      @(negedge clk);
      if (aw_done) awvalid = 1'b0;
      if (w_done) wvalid = 1'b0;
    end
  endtask

  task automatic axil_take_response(output bit [1:0] resp, output longint at);
    while (host_resp.size() == 0) @(negedge clk);
    resp = host_resp.pop_front();
    at   = host_resp_cycle.pop_front();
    if (host_posted == 0 && host_resp.size() == 0) bready = 1'b0;
  endtask

  // TABLE COMMANDS

  task automatic table_cmd(input int table_id, input tbl_op_e op, input int target, input int index,
                           input int count, input bit view, input bit [319:0] data, input int words,
                           output bit [1:0] resp, output tbl_status_e status,
                           output bit [319:0] rsp);
    bit [31:0] value;
    longint accept;
    wr_cached(RegCmdTable, 32'(table_id));
    wr_cached(RegCmdTable + 4, 32'(op));
    wr_cached(RegCmdTable + 8, 32'(target));
    wr_cached(RegCmdTable + 12, 32'(view));
    wr_cached(RegCmdTable + 16, 32'(index));
    if (op == TBL_FILL) wr_cached(RegCmdTable + 20, 32'(count));
    for (int w = 0; w < words; w++) wr_cached(RegCmdData + 16'(4 * w), data[32*w+:32]);
    axil_write(RegCmdGo, 32'h1, resp, accept);
    rd(RegCmdStatus, value, accept);
    status = tbl_status_e'(value[6:4]);
    if (value[0] || !value[1]) begin
      fail($sformatf("CMD_STATUS %h after the CMD_GO response: BUSY set or DONE clear", value));
    end
    rsp = '0;
    if (op inside {TBL_READ, TBL_FIND}) begin
      for (int w = 0; w < CmdWords; w++) begin
        rd(RegCmdRsp + 16'(4 * w), value, accept);
        rsp[32*w+:32] = value;
      end
    end
  endtask

  task automatic table_ok(input int table_id, input tbl_op_e op, input int target, input int index,
                          input int count, input bit [319:0] data, input int words);
    bit [1:0] resp;
    tbl_status_e status;
    bit [319:0] rsp;
    table_cmd(table_id, op, target, index, count, 0, data, words, resp, status, rsp);
    if (resp != RespOkay || status != ST_OK) begin
      fail($sformatf(
           "table %0d op %0d target %0d index %0d: response %0d status %0d",
           table_id,
           op,
           target,
           index,
           resp,
           status
           ));
    end
  endtask
