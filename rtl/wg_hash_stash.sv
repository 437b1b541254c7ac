// Stash entries of a hashed table, each stored with its SECDED check bits.
module wg_hash_stash #(
    parameter  int unsigned EntryW       = 48,
    parameter  int unsigned StashEntries = 4,
    localparam int unsigned CodeW        = wg_secded_pkg::secded_code_bits(EntryW)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [StashEntries-1:0]             we_i,
    input logic [StashEntries-1:0][EntryW-1:0] wdata_i,

    output logic [StashEntries-1:0][ CodeW-1:0] code_o,
    output logic [StashEntries-1:0][EntryW-1:0] data_o,
    output logic [StashEntries-1:0]             single_o,
    output logic [StashEntries-1:0]             double_o
);

  // The all-zero word is a free entry with valid check bits
  logic [StashEntries-1:0][CodeW-1:0] stash_q;
  logic [StashEntries-1:0][CodeW-1:0] wcode;

  for (genvar slot = 0; slot < StashEntries; slot++) begin : gen_entry
    wg_secded_enc #(
        .DataW(EntryW)
    ) u_enc (
        .data_i(wdata_i[slot]),
        .code_o(wcode[slot])
    );

    wg_secded_dec #(
        .DataW(EntryW)
    ) u_dec (
        .code_i  (stash_q[slot]),
        .data_o  (data_o[slot]),
        .single_o(single_o[slot]),
        .double_o(double_o[slot])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stash_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < StashEntries; slot++) begin
        if (we_i[slot]) begin
          stash_q[slot] <= wcode[slot];
        end
      end
    end
  end

  assign code_o = stash_q;

endmodule
