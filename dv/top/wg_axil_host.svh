// AXI4-Lite host model and table commands, included by the top-level testbenches. The
// including module instantiates the host port u_axil and provides fail(string).

  localparam bit [1:0] RespOkay = wg_axil_host_pkg::RespOkay;
  localparam bit [1:0] RespSlverr = wg_axil_host_pkg::RespSlverr;
  localparam bit [15:0] RegCmdTable = wg_axil_host_pkg::RegCmdTable;
  localparam bit [15:0] RegCmdGo = wg_axil_host_pkg::RegCmdGo;
  localparam bit [15:0] RegCmdStatus = wg_axil_host_pkg::RegCmdStatus;
  localparam bit [15:0] RegCmdData = wg_axil_host_pkg::RegCmdData;
  localparam bit [15:0] RegCmdRsp = wg_axil_host_pkg::RegCmdRsp;
  localparam int CmdWords = wg_axil_host_pkg::CmdWords;

  // HOST MODEL
  // The transactions run in wg_axil_host_pkg on u_axil, which the including module
  // instantiates and connects to the DUT. Every access starts at a falling edge. Its accept
  // cycle is the value of cycle at the rising edge that takes the address, so cycle must
  // advance by a nonblocking assignment. A failure found inside a table command is reported
  // when the command ends.

  int host_stamp_offset = 0;  // 1 where a testbench numbers a cycle by its closing edge

  // Each call names the port and offset again, so no testbench has to set them first
  function automatic void host_bind();
    wg_axil_host_pkg::AxilHost::port = u_axil;
    wg_axil_host_pkg::AxilHost::stamp_offset = host_stamp_offset;
  endfunction

  task automatic host_report();
    while (wg_axil_host_pkg::AxilHost::failures.size() > 0) begin
      fail(wg_axil_host_pkg::AxilHost::failures.pop_front());
    end
  endtask

  // Forgets the values last written, so the next table command writes every field
  function automatic void host_cache_clear();
    wg_axil_host_pkg::AxilHost::reg_cache.delete();
  endfunction

  task automatic axil_write(input bit [15:0] addr, input bit [31:0] data, output bit [1:0] resp,
                            output longint accept);
    host_bind();
    wg_axil_host_pkg::AxilHost::write(addr, data, resp, accept);
  endtask

  task automatic axil_read(input bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp,
                           output longint accept);
    host_bind();
    wg_axil_host_pkg::AxilHost::read(addr, data, resp, accept);
  endtask

  task automatic wr(input bit [15:0] addr, input bit [31:0] data);
    host_bind();
    wg_axil_host_pkg::AxilHost::wr(addr, data);
    host_report();
  endtask

  task automatic wr_cached(input bit [15:0] addr, input bit [31:0] data);
    host_bind();
    wg_axil_host_pkg::AxilHost::wr_cached(addr, data);
    host_report();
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
    host_bind();
    wg_axil_host_pkg::AxilHost::rd(addr, data, accept);
    host_report();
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
  // before the response. Responses queue in order for axil_take_response.

  task automatic axil_post_write(input bit [15:0] addr, input bit [31:0] data,
                                 output longint accept);
    host_bind();
    wg_axil_host_pkg::AxilHost::post_write(addr, data, accept);
  endtask

  // Responses of posted writes not yet taken
  function automatic int axil_responses();
    return wg_axil_host_pkg::AxilHost::resp_queue.size();
  endfunction

  task automatic axil_take_response(output bit [1:0] resp, output longint at);
    host_bind();
    wg_axil_host_pkg::AxilHost::take_response(resp, at);
  endtask

  // TABLE COMMANDS

  task automatic table_cmd(input int table_id, input tbl_op_e op, input int target, input int index,
                           input int count, input bit view, input bit [319:0] data, input int words,
                           output bit [1:0] resp, output tbl_status_e status,
                           output bit [319:0] rsp);
    host_bind();
    wg_axil_host_pkg::AxilHost::table_cmd(table_id, op, target, index, count, view, data, words,
                                          resp, status, rsp);
    host_report();
  endtask

  task automatic table_ok(input int table_id, input tbl_op_e op, input int target, input int index,
                          input int count, input bit [319:0] data, input int words);
    host_bind();
    wg_axil_host_pkg::AxilHost::table_ok(table_id, op, target, index, count, data, words);
    host_report();
  endtask
