// Host side of one table command port, shared by the unit testbenches.
module wg_tbl_host
  import wg_pkg::*;
#(
    parameter string Name = ""  // prefix of the failure messages
) (
    input  logic     clk_i,
    output logic     cmd_valid_o,
    input  logic     cmd_ready_i,
    output tbl_cmd_t cmd_o,
    input  logic     rsp_valid_i,
    input  tbl_rsp_t rsp_i
);

  longint unsigned cycle = 0;
  tbl_op_e op = TBL_NOP;  // of the last command issued

  initial begin
    cmd_valid_o <= 1'b0;
    cmd_o <= '0;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  task automatic fail(input string reason);
    if (Name != "") $display("TEST FAILED: %s: %s (cycle %0d)", Name, reason, cycle);
    else $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $finish;
  endtask

  function automatic tbl_cmd_t make_cmd(input tbl_op_e op, input int unsigned target,
                                        input bit view, input int unsigned index);
    tbl_cmd_t command;
    command = '0;
    command.op = op;
    command.target = 4'(target);
    command.view = view;
    command.index = CmdIndexW'(index);
    return command;
  endfunction

  // BLOCKING COMMANDS
  // A command is offered at a falling edge and withdrawn at the falling edge after the one
  // that saw it ready. The port is written with nonblocking assignments, so a monitor that
  // samples it at either edge sees no race. Timeouts count the falling edges of both waits.

  task automatic send(input tbl_cmd_t command, input longint unsigned timeout,
                      output tbl_rsp_t response);
    longint unsigned waited;
    waited = 0;
    @(negedge clk_i);
    issue(command, timeout, waited);
    await_response(timeout, waited, response);
  endtask

  // Called at a falling edge
  task automatic issue(input tbl_cmd_t command, input longint unsigned timeout,
                       inout longint unsigned waited);
    op = command.op;
    cmd_valid_o <= 1'b1;
    cmd_o <= command;
    while (!cmd_ready_i) begin
      @(negedge clk_i);
      if (++waited > timeout) fail($sformatf("%s not taken", op.name()));
    end
    @(negedge clk_i);
    cmd_valid_o <= 1'b0;
    cmd_o <= '0;
  endtask

  task automatic await_response(input longint unsigned timeout, inout longint unsigned waited,
                                output tbl_rsp_t response);
    while (!rsp_valid_i) begin
      if (++waited > timeout) fail($sformatf("no response to %s", op.name()));
      @(negedge clk_i);
    end
    response = rsp_i;
  endtask

  // CYCLE-STEPPED COMMANDS
  // A testbench that sets its inputs after each rising edge offers a command with offer(). It
  // stays on the port until the rising edge that takes it.

  task automatic offer(input tbl_cmd_t command);
    cmd_valid_o <= 1'b1;
    cmd_o <= command;
  endtask

  always @(posedge clk_i) begin
    if (cmd_valid_o && cmd_ready_i) cmd_valid_o <= 1'b0;
  end

  // Drops any offer, for a reset of the unit
  task automatic withdraw();
    cmd_valid_o <= 1'b0;
    cmd_o <= '0;
  endtask

endmodule
