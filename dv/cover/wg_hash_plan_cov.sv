// Cover points of the hashed insert, one per row of the insert table.
module wg_hash_plan_cov (
    input logic clk_i,
    input logic match_i,
    input logic insert_i,
    input logic in_shadow_i,
    input logic same_result_i,
    input logic in_active_i,
    input logic active_same_i,
    input logic any_ue_i,
    input logic free_found_i
);

  // The plan decides in the cycle after the compare
  logic decide_q;

  always_ff @(posedge clk_i) begin
    decide_q <= match_i;
  end

  logic insert;
  logic changed;

  assign insert  = decide_q && insert_i;
  assign changed = insert && in_shadow_i && !same_result_i;

  InsertSame_C : cover property (@(posedge clk_i) insert && in_shadow_i && same_result_i);
  InsertSplit_C : cover property (@(posedge clk_i) changed && in_active_i && free_found_i);
  InsertMerge_C : cover property (@(posedge clk_i) changed && !in_active_i && active_same_i);
  InsertRewrite_C : cover property (@(posedge clk_i) changed && !in_active_i && !active_same_i);
  InsertJoin_C : cover property (@(posedge clk_i)
      insert && !in_shadow_i && !any_ue_i && active_same_i);
  InsertNew_C : cover property (@(posedge clk_i)
      insert && !in_shadow_i && !any_ue_i && !active_same_i && free_found_i);
  InsertNoFreeSlot_C : cover property (@(posedge clk_i)
      insert && !in_shadow_i && !any_ue_i && !active_same_i && !free_found_i);

endmodule

bind wg_hash_plan wg_hash_plan_cov u_cov (
    .clk_i        (clk_i),
    .match_i      (match_i),
    .insert_i     (hashed_i && op_i == wg_pkg::TBL_INSERT),
    .in_shadow_i  (|shadow_match),
    .same_result_i(result_eq_q[shadow_index]),
    .in_active_i  (words[shadow_index].view[!shadow_i]),
    .active_same_i(|active_same),
    .any_ue_i     (any_ue),
    .free_found_i (free_found)
);
