// FIFO check for one depth against a queue model.
module fifo_depth_check #(
    parameter int unsigned Width = 24,
    parameter int unsigned Depth = 4,
    parameter int unsigned NumCycles = 5000
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic start_i,
    output logic done_o,
    output int   errors_o,
    output int   pops_o
);

  localparam int unsigned LevelW = $clog2(Depth + 1);

  logic push_valid;
  logic push_ready;
  logic [Width-1:0] push_data;
  logic pop_valid;
  logic pop_ready;
  logic [Width-1:0] pop_data;
  logic [LevelW-1:0] level;

  wg_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .level_o     (level)
  );

  logic [Width-1:0] model[$];

  task automatic fail(input string what);
    errors_o++;
    if (errors_o <= 10) begin
      $display("TEST FAILED: depth %0d: %s", Depth, what);
    end
  endtask

  // TRAFFIC
  // Push and pop rates change every 200 cycles to reach full and empty.

  initial begin
    int unsigned push_rate;
    int unsigned pop_rate;
    logic pushed;
    logic popped;
    done_o = 1'b0;
    errors_o = 0;
    pops_o = 0;
    push_valid = 1'b0;
    push_data = '0;
    pop_ready = 1'b0;
    push_rate = 8;
    pop_rate = 8;
    pushed = 1'b0;
    wait (start_i);

    for (int unsigned cycle = 0; cycle < NumCycles; cycle++) begin
      if (cycle % 200 == 0) begin
        push_rate = $urandom_range(16);
        pop_rate  = $urandom_range(16);
      end
      if (!push_valid || pushed) begin
        push_valid = ($urandom_range(15) < push_rate);
        push_data  = Width'($urandom());
      end
      pop_ready = ($urandom_range(15) < pop_rate);
      #1;

      if (pop_valid !== (model.size() != 0)) begin
        fail($sformatf("pop_valid %b with %0d entries", pop_valid, model.size()));
      end
      if (push_ready !== (model.size() < Depth)) begin
        fail($sformatf("push_ready %b with %0d entries", push_ready, model.size()));
      end
      if (level !== LevelW'(model.size())) begin
        fail($sformatf("level %0d, expected %0d", level, model.size()));
      end
      if (pop_valid && model.size() != 0 && pop_data !== model[0]) begin
        fail($sformatf("pop data %h, expected %h", pop_data, model[0]));
      end
      pushed = push_valid && push_ready;
      popped = pop_valid && pop_ready;

      @(posedge clk_i);
      if (popped && model.size() != 0) begin
        void'(model.pop_front());
        pops_o++;
      end
      if (pushed) begin
        model.push_back(push_data);
      end
      #1;
    end
    // Drain, letting an offered push complete
    pop_ready = 1'b1;
    while (push_valid && !push_ready) begin
      @(posedge clk_i);
      #1;
    end
    @(posedge clk_i);
    #1;
    push_valid = 1'b0;
    pop_ready  = 1'b0;
    $display("depth %0d: %0d pops checked, %0d errors", Depth, pops_o, errors_o);
    if (pops_o < int'(NumCycles / 10)) begin
      fail("too few pops checked");
    end
    done_o = 1'b1;
  end

endmodule
