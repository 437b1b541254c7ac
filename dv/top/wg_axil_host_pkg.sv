// AXI4-Lite transactions and table commands of the top-level testbenches.
package wg_axil_host_pkg;
  import wg_pkg::*;

  localparam bit [1:0] RespOkay = 2'b00;
  localparam bit [1:0] RespSlverr = 2'b10;
  localparam bit [15:0] RegCmdTable = 16'h0400;
  localparam bit [15:0] RegCmdGo = 16'h0418;
  localparam bit [15:0] RegCmdStatus = 16'h041C;
  localparam bit [15:0] RegCmdData = 16'h0440;
  localparam bit [15:0] RegCmdRsp = 16'h0480;
  localparam int CmdWords = 10;

  // Every member is static, so no object is made and no random state moves. Verilator
  // inlines a module task at each of its calls but keeps class methods out of line, so the
  // transaction code is built once however many scenario tasks call it.
  class AxilHost;
    static virtual wg_axil_if port;
    static int stamp_offset = 0;  // added to every accept cycle
    static string failures[$];  // for the testbench to report through its own fail()
    static bit [31:0] reg_cache[bit [15:0]];  // last value written, so commands skip repeats

    // POSTED WRITES
    static int posted = 0;
    static bit monitor_on = 0;
    static bit [1:0] resp_queue[$];
    static longint resp_cycle[$];

    // Each task copies the port handle first. Verilator evaluates an event control on the
    // static handle before the testbench sets it and stops on the null handle.

    // TRANSACTIONS
    // Each starts at the next falling edge. The accept cycle is the value of cycle_i at the
    // rising edge that takes the address.

    static task automatic write(input bit [15:0] addr, input bit [31:0] data, output bit [1:0] resp,
                                output longint accept);
      virtual wg_axil_if p = port;
      bit aw_done = 0;
      bit w_done = 0;
      @(negedge p.clk_i);
      p.awaddr  = addr;
      p.awvalid = 1'b1;
      p.wdata   = data;
      p.wstrb   = 4'hF;
      p.wvalid  = 1'b1;
      p.bready  = 1'b1;
      while (!(aw_done && w_done)) begin
        @(posedge p.clk_i);
        if (p.awvalid && p.awready) aw_done = 1;
        if (p.wvalid && p.wready) w_done = 1;
        accept = p.cycle_i + stamp_offset;
        @(negedge p.clk_i);
        if (aw_done) p.awvalid = 1'b0;
        if (w_done) p.wvalid = 1'b0;
      end
      forever begin
        if (p.bvalid === 1'b1) break;
        @(posedge p.clk_i);
        if (p.bvalid === 1'b1) break;
        @(negedge p.clk_i);
      end
      resp = p.bresp;
      @(negedge p.clk_i);
      p.bready = 1'b0;
    endtask

    static task automatic read(input bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp,
                               output longint accept);
      virtual wg_axil_if p = port;
      @(negedge p.clk_i);
      p.araddr  = addr;
      p.arvalid = 1'b1;
      p.rready  = 1'b1;
      forever begin
        @(posedge p.clk_i);
        if (p.arready === 1'b1) break;
      end
      accept = p.cycle_i + stamp_offset;
      @(negedge p.clk_i);
      p.arvalid = 1'b0;
      forever begin
        if (p.rvalid === 1'b1) break;
        @(posedge p.clk_i);
        if (p.rvalid === 1'b1) break;
        @(negedge p.clk_i);
      end
      data = p.rdata;
      resp = p.rresp;
      @(negedge p.clk_i);
      p.rready = 1'b0;
    endtask

    // CHECKED ACCESSES

    static task automatic wr(input bit [15:0] addr, input bit [31:0] data);
      bit [1:0] resp;
      longint accept;
      write(addr, data, resp, accept);
      if (resp != RespOkay)
        failures.push_back($sformatf("write %h = %h got response %0d", addr, data, resp));
      reg_cache[addr] = data;
    endtask

    static task automatic wr_cached(input bit [15:0] addr, input bit [31:0] data);
      if (reg_cache.exists(addr) && reg_cache[addr] == data) return;
      wr(addr, data);
    endtask

    static task automatic rd(input bit [15:0] addr, output bit [31:0] data, output longint accept);
      bit [1:0] resp;
      read(addr, data, resp, accept);
      if (resp != RespOkay) failures.push_back($sformatf("read %h got response %0d", addr, resp));
    endtask

    // POSTED WRITES
    // A posted write returns once address and data are taken, so a second access can
    // follow before the response. Responses queue in order for take_response. The monitor
    // starts with the first posted write rather than as a process of its own, because
    // another static process would move the random seeds of the testbench.

    static task automatic response_monitor();
      virtual wg_axil_if p = port;
      forever begin
        @(posedge p.clk_i);
        if (posted > 0 && p.bvalid === 1'b1 && p.bready === 1'b1) begin
          resp_queue.push_back(p.bresp);
          resp_cycle.push_back(p.cycle_i + stamp_offset);
          posted--;
        end
      end
    endtask

    // Starts at the current falling edge, to offer two writes in adjacent cycles
    static task automatic post_write(input bit [15:0] addr, input bit [31:0] data,
                                     output longint accept);
      virtual wg_axil_if p = port;
      bit aw_done = 0;
      bit w_done = 0;
      if (!monitor_on) begin
        monitor_on = 1;
        fork
          response_monitor();
        join_none
      end
      posted++;
      p.awaddr  = addr;
      p.awvalid = 1'b1;
      p.wdata   = data;
      p.wstrb   = 4'hF;
      p.wvalid  = 1'b1;
      p.bready  = 1'b1;
      while (!(aw_done && w_done)) begin
        @(posedge p.clk_i);
        if (p.awvalid && p.awready) aw_done = 1;
        if (p.wvalid && p.wready) w_done = 1;
        accept = p.cycle_i + stamp_offset;
        @(negedge p.clk_i);
        if (aw_done) p.awvalid = 1'b0;
        if (w_done) p.wvalid = 1'b0;
      end
    endtask

    static task automatic take_response(output bit [1:0] resp, output longint at);
      virtual wg_axil_if p = port;
      while (resp_queue.size() == 0) @(negedge p.clk_i);
      resp = resp_queue.pop_front();
      at   = resp_cycle.pop_front();
      if (posted == 0 && resp_queue.size() == 0) p.bready = 1'b0;
    endtask

    // TABLE COMMANDS

    static task automatic table_cmd(input int table_id, input tbl_op_e op, input int target,
                                    input int index, input int count, input bit view,
                                    input bit [319:0] data, input int words, output bit [1:0] resp,
                                    output tbl_status_e status, output bit [319:0] rsp);
      bit [31:0] value;
      longint accept;
      wr_cached(RegCmdTable, 32'(table_id));
      wr_cached(RegCmdTable + 4, 32'(op));
      wr_cached(RegCmdTable + 8, 32'(target));
      wr_cached(RegCmdTable + 12, 32'(view));
      wr_cached(RegCmdTable + 16, 32'(index));
      if (op == TBL_FILL) wr_cached(RegCmdTable + 20, 32'(count));
      for (int w = 0; w < words; w++) wr_cached(RegCmdData + 16'(4 * w), data[32*w+:32]);
      write(RegCmdGo, 32'h1, resp, accept);
      rd(RegCmdStatus, value, accept);
      status = tbl_status_e'(value[6:4]);
      if (value[0] || !value[1]) begin
        failures.push_back(
            $sformatf("CMD_STATUS %h after the CMD_GO response: BUSY set or DONE clear", value));
      end
      rsp = '0;
      if (op inside {TBL_READ, TBL_FIND}) begin
        for (int w = 0; w < CmdWords; w++) begin
          rd(RegCmdRsp + 16'(4 * w), value, accept);
          rsp[32*w+:32] = value;
        end
      end
    endtask

    static task automatic table_ok(input int table_id, input tbl_op_e op, input int target,
                                   input int index, input int count, input bit [319:0] data,
                                   input int words);
      bit [1:0] resp;
      tbl_status_e status;
      bit [319:0] rsp;
      table_cmd(table_id, op, target, index, count, 0, data, words, resp, status, rsp);
      if (resp != RespOkay || status != ST_OK) begin
        failures.push_back($sformatf(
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

  endclass

endpackage
