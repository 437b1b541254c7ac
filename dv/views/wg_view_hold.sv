// Checker that a lookup of one key in the active view gets one answer between two flips.
module wg_view_hold #(
    parameter int unsigned KeyW = 32,
    parameter int unsigned AnswerW = 16,
    parameter int unsigned Lat = 5,  // answer sampled this many cycles after the lookup
    parameter int unsigned Depth = 8  // keys remembered
) (
    input logic clk_i,
    input logic rst_ni,
    input logic epoch_i,
    input logic valid_i,
    input logic [KeyW-1:0] key_i,
    input logic view_i,
    input logic [AnswerW-1:0] answer_i,
    input logic disturb_i  // a bit flip seen: answers before and after are not compared
);

  typedef struct packed {
    logic valid;
    logic [KeyW-1:0] key;
  } flight_t;

  typedef struct packed {
    logic valid;
    logic [KeyW-1:0] key;
    logic [AnswerW-1:0] answer;
  } seen_t;

  localparam int unsigned PickW = (Depth > 1) ? $clog2(Depth) : 1;

  // LOOKUPS IN FLIGHT
  // A lookup counts only if it was tagged with the active view and no flip or bit flip came
  // before its answer.

  logic epoch_q;
  logic flip;
  flight_t [Lat:1] flight_q;
  flight_t done;

  assign flip = epoch_i != epoch_q;
  assign done = flight_q[Lat];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q  <= 1'b0;
      flight_q <= '0;
    end else begin
      epoch_q <= epoch_i;
      for (int age = Lat; age > 1; age--) begin
        flight_q[age] <= flight_q[age-1];
        flight_q[age].valid <= flight_q[age-1].valid && !flip && !disturb_i;
      end
      flight_q[1].valid <= valid_i && view_i == epoch_i && !flip && !disturb_i;
      flight_q[1].key   <= key_i;
    end
  end

  // ANSWERS SEEN SINCE THE FLIP

  seen_t [Depth-1:0] seen_q;
  logic [PickW-1:0] next_q;
  logic known;
  logic [AnswerW-1:0] known_answer;
  logic check;

  always_comb begin
    known = 1'b0;
    known_answer = '0;
    for (int entry = 0; entry < Depth; entry++) begin
      if (seen_q[entry].valid && seen_q[entry].key == done.key) begin
        known = 1'b1;
        known_answer = seen_q[entry].answer;
      end
    end
  end

  assign check = done.valid && !flip && !disturb_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
      next_q <= '0;
    end else if (flip || disturb_i) begin
      seen_q <= '0;
    end else if (check && !known) begin
      seen_q[next_q] <= '{valid: 1'b1, key: done.key, answer: answer_i};
      next_q <= (32'(next_q) == Depth - 1) ? '0 : next_q + 1'b1;
    end
  end

  // Answers compared, reported at the end of the run
  int unsigned compared_q;

  initial compared_q = 0;

  always_ff @(posedge clk_i) begin
    if (rst_ni && check && known) begin
      compared_q <= compared_q + 1;
    end
  end

  final $display("%m: %0d answers compared with an earlier one of the same view", compared_q);

  SameAnswerP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check && known |-> answer_i == known_answer)
  else $error("%m: key %h answered %h after %h in one view", done.key, answer_i, known_answer);

endmodule
