// Flop FIFO with valid-ready ports and show-ahead read data.
module wg_fifo #(
    parameter  int unsigned Width  = 32,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned LevelW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_valid_i,
    output logic              push_ready_o,
    input  logic [ Width-1:0] push_data_i,
    output logic              pop_valid_o,
    input  logic              pop_ready_i,
    output logic [ Width-1:0] pop_data_o,
    output logic [LevelW-1:0] level_o
);

  `include "wg_assert.svh"

  localparam logic [PtrW-1:0] LastSlot = PtrW'(Depth - 1);

  logic [Width-1:0] slots_q[Depth];
  logic [PtrW-1:0] write_q;
  logic [PtrW-1:0] read_q;
  logic [LevelW-1:0] level_q;
  logic push;
  logic pop;

  assign push_ready_o = (level_q != LevelW'(Depth));
  assign pop_valid_o = (level_q != '0);
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // POINTERS AND LEVEL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q  <= '0;
      level_q <= '0;
    end else begin
      if (push) begin
        write_q <= (write_q == LastSlot) ? '0 : write_q + 1'b1;
      end
      if (pop) begin
        read_q <= (read_q == LastSlot) ? '0 : read_q + 1'b1;
      end
      if (push && !pop) begin
        level_q <= level_q + 1'b1;
      end else if (pop && !push) begin
        level_q <= level_q - 1'b1;
      end
    end
  end

  // STORAGE

  always_ff @(posedge clk_i) begin
    if (push) begin
      slots_q[write_q] <= push_data_i;
    end
  end

  assign pop_data_o = slots_q[read_q];
  assign level_o = level_q;

  // ASSERTIONS

  `WG_ASSERT(LevelInRange_A, level_q <= LevelW'(Depth))
  `WG_ASSERT(NoPushWhenFull_A, push |-> (level_q != LevelW'(Depth)))
  `WG_ASSERT(NoPopWhenEmpty_A, pop |-> (level_q != '0))
  `WG_ASSERT(PushHeld_A, (push_valid_i && !push_ready_o) |=> push_valid_i && $stable(push_data_i))
  `WG_ASSERT(PopStable_A, (pop_valid_o && !pop_ready_i) |=> pop_valid_o && $stable(pop_data_o))

endmodule
