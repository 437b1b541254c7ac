// Proof harness of the frame-end grant waits under the rated stalls of the policer and counters.
module wg_frame_end_spill_fv
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_FORMAL,
    localparam int unsigned NumEth = num_eth(Build)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [7:0] hdr_timeout_i,
    input logic [NumEth-1:0] hdr_done_i,
    input logic [NumEth-1:0] fe_valid_i,
    input logic [NumEth-1:0] fe_fcs_ok_i,
    input logic dec_valid_i,
    input logic [PortW-1:0] dec_port_i,
    input logic [EntryW-1:0] dec_entry_i,
    input logic dec_charged_i,
    input logic dec_hit_i,
    input logic chg_ready_i,
    input logic cnt_ready_i
);

  localparam int unsigned GenW = HandleW - EntryW;
  localparam int unsigned AgeW = 9;

  // RELEASE LINE
  // Each port allocates its tail entry at a header and releases its head exactly at due.

  logic [NumEth-1:0] lost;
  logic [NumEth-1:0][HandleW-1:0] alloc_handle;
  logic [NumEth-1:0] release_line;
  logic [NumEth-1:0] overrun;
  logic [NumEth-1:0] dec_ok;
  logic [NumEth-1:0][GenW-1:0] dec_gen;  // generation of the named entry
  decision_t dec;

  always_comb begin
    dec = '0;
    dec.port = dec_port_i;
    dec.charged = dec_charged_i;
    dec.desc.rule_hit = dec_hit_i;
    dec.handle[EntryW-1:0] = dec_entry_i;
    for (int p = 0; p < NumEth; p++) begin
      if (32'(dec_port_i) == p) begin
        dec.handle[HandleW-1:EntryW] = dec_gen[p];
      end
    end
  end

  for (genvar p = 0; p < NumEth; p++) begin : gen_line
    localparam int unsigned Delay = port_delay(Build, p);

    logic [2:0] count_q;
    logic [EntryW-1:0] head_q;
    logic [EntryW-1:0] tail_q;
    logic [ReleaseDepth-1:0][GenW-1:0] gen_q;
    logic [ReleaseDepth-1:0][AgeW-1:0] age_q;
    logic [ReleaseDepth-1:0] decided_q;
    logic alloc;
    logic here;
    logic waiting;

    assign lost[p] = hdr_done_i[p] && count_q == 3'(ReleaseDepth);
    assign alloc = hdr_done_i[p] && !lost[p];
    assign alloc_handle[p] = {gen_q[tail_q], tail_q};
    assign release_line[p] = count_q != '0 && 32'(age_q[head_q]) == Delay;
    assign overrun[p] = release_line[p] && !decided_q[head_q];

    // A decision names a waiting entry once, before its due cycle, at any rate. One that names
    // no waiting entry is late and gives its reservation back through the late close.
    assign here = dec_valid_i && 32'(dec_port_i) == p;
    assign waiting = 3'(dec_entry_i - head_q) < count_q;
    assign dec_ok[p] = !here || !waiting || (!decided_q[dec_entry_i] &&
                                             32'(age_q[dec_entry_i]) < Delay);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
        head_q <= '0;
        tail_q <= '0;
        gen_q <= '0;
        age_q <= '0;
        decided_q <= '0;
      end else begin
        count_q <= count_q + 3'(alloc) - 3'(release_line[p]);
        if (release_line[p]) begin
          head_q <= head_q + 1'b1;
        end
        for (int e = 0; e < ReleaseDepth; e++) begin
          if (age_q[e] != '1) begin
            age_q[e] <= age_q[e] + 1'b1;
          end
        end
        if (alloc) begin
          tail_q <= tail_q + 1'b1;
          gen_q[tail_q] <= gen_q[tail_q] + 1'b1;
          age_q[tail_q] <= AgeW'(1);
          decided_q[tail_q] <= 1'b0;
        end
        if (here && waiting) begin
          decided_q[dec_entry_i] <= 1'b1;
        end
      end
    end

    assign dec_gen[p] = gen_q[dec_entry_i] - 1'b1;
  end

  // DESIGN

  logic chg_valid;
  pol_charge_t chg;
  logic cnt_valid;
  cnt_update_t cnt;
  logic [NumEth-1:0] fe_orphan;
  logic [NumEth-1:0] fe_missing;

  wg_frame_end #(
      .Build(Build)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .open_i        (1'b1),
      .hdr_timeout_i (32'(hdr_timeout_i)),
      .hdr_done_i    (hdr_done_i),
      .lost_i        (lost),
      .alloc_handle_i(alloc_handle),
      .fe_valid_i    (fe_valid_i),
      .fe_bytes_i    ('0),
      .fe_fcs_ok_i   (fe_fcs_ok_i),
      .dec_valid_i   (dec_valid_i),
      .dec_i         (dec),
      .release_i     (release_line),
      .overrun_i     (overrun),
      .chg_valid_o   (chg_valid),
      .chg_ready_i   (chg_ready_i),
      .chg_o         (chg),
      .cnt_valid_o   (cnt_valid),
      .cnt_ready_i   (cnt_ready_i),
      .cnt_o         (cnt),
      .fe_orphan_o   (fe_orphan),
      .fe_missing_o  (fe_missing),
      .fe_fcs_o      ()
  );

  // STALLS

  logic [4:0] chg_stall_q;
  logic [4:0] cnt_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chg_stall_q <= '0;
      cnt_stall_q <= '0;
    end else begin
      chg_stall_q <= (chg_valid && !chg_ready_i) ? chg_stall_q + 1'b1 : '0;
      cnt_stall_q <= (cnt_valid && !cnt_ready_i) ? cnt_stall_q + 1'b1 : '0;
    end
  end

  // GRANT WAITS
  // Cycles that a port's request has waited for a grant

  localparam int unsigned ChargeWait = NumEth * (ChargeStall + 1);
  localparam int unsigned CountWait = NumEth * (CountStall + 1);

  logic [NumEth-1:0][7:0] chg_wait_q;
  logic [NumEth-1:0][7:0] cnt_wait_q;

  for (genvar p = 0; p < NumEth; p++) begin : gen_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        chg_wait_q[p] <= '0;
        cnt_wait_q[p] <= '0;
      end else begin
        chg_wait_q[p] <= (u_dut.chg_req[p] && !u_dut.chg_grant[p]) ? chg_wait_q[p] + 1'b1 : '0;
        cnt_wait_q[p] <= (u_dut.cnt_req[p] && !u_dut.cnt_grant[p]) ? cnt_wait_q[p] + 1'b1 : '0;
      end
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    assume (init_q == !rst_ni);
    assume (!dec_valid_i || 32'(dec_port_i) < NumEth);
    assume (dec_ok == '1);
    assume (!(chg_valid && !chg_ready_i && 32'(chg_stall_q) == ChargeStall));
    assume (!(cnt_valid && !cnt_ready_i && 32'(cnt_stall_q) == CountStall));
    if (rst_ni) begin
      for (int p = 0; p < NumEth; p++) begin
        assert (32'(chg_wait_q[p]) < ChargeWait);
        assert (32'(cnt_wait_q[p]) < CountWait);
      end
      cover (32'(chg_wait_q[0]) == ChargeWait - 1);
      cover (32'(cnt_wait_q[1]) == CountWait - 1);
    end
  end
`endif

endmodule
