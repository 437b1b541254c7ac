// Proof that the gate restart engine loads its endless flag before any record fill reads it.
module wg_gate_restart_endless_fv (
    input logic clk_i,
    input logic rst_ni,
    input logic config_data_i,  // the state that loads the flag
    input logic write_i         // the state that offers a record fill
);

  logic loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
    end else if (config_data_i) begin
      loaded_q <= 1'b1;
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    assume (init_q == !rst_ni);
    if (rst_ni && write_i) begin
      assert (loaded_q);
    end
    if (rst_ni) begin
      cover (loaded_q && write_i);
    end
  end
`endif

endmodule

bind wg_gate_restart wg_gate_restart_endless_fv u_endless_fv (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .config_data_i(state_q == RS_CONFIG_DATA),
    .write_i      (state_q == RS_WRITE)
);
