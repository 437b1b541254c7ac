// Unit test of the event counters against a model of the register map.
module tb_host_counters;

  localparam int unsigned NumPorts = 26;
  localparam int unsigned NumEth = 10;
  localparam int unsigned NumTables = 13;  // ECC_CORR and ECC_UNCORR t = 0-12
  localparam int unsigned Cycles = 40000;
  localparam int unsigned SaturateCycles = 2000;
  localparam logic [15:0] FcsAddr = 16'h1300;

  // DUT

  logic clk;
  logic rst_n;
  logic wr_valid;
  logic [15:0] wr_addr;
  logic [15:0] rd_addr;
  logic [31:0] rd_data;
  logic [NumPorts-1:0] keyq_ovf;
  logic [NumPorts-1:0] overrun;
  logic [NumPorts-1:0] lost;
  logic [NumEth-1:0] fe_orphan;
  logic [NumEth-1:0] fe_missing;
  logic [NumEth-1:0] fe_fcs;
  logic [NumTables-1:0] ecc_corr;
  logic [NumTables-1:0] ecc_uncorr;

  wg_host_counters #(
      .NumPorts (NumPorts),
      .NumEth   (NumEth),
      .NumTables(NumTables)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .wr_valid_i  (wr_valid),
      .wr_addr_i   (wr_addr),
      .rd_addr_i   (rd_addr),
      .rd_data_o   (rd_data),
      .keyq_ovf_i  (keyq_ovf),
      .overrun_i   (overrun),
      .lost_i      (lost),
      .fe_orphan_i (fe_orphan),
      .fe_missing_i(fe_missing),
      .fe_fcs_i    (fe_fcs),
      .ecc_corr_i  (ecc_corr),
      .ecc_uncorr_i(ecc_uncorr)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // MODEL
  // Counts by address, as the register map gives them

  longint unsigned count[logic [15:0]];
  logic [15:0] mapped[$];
  longint unsigned cycle;
  int unsigned n_reads;
  int unsigned n_clears;
  int unsigned n_clear_meets;
  int unsigned n_fcs_several;
  int unsigned n_saturated;
  logic saturate_run;

  function automatic void fail(string reason);
    $display("TEST FAILED: cycle %0d: %s", cycle, reason);
    $finish;
  endfunction

  function automatic void add_group(logic [15:0] base, int unsigned size);
    for (int unsigned i = 0; i < size; i++) begin
      mapped.push_back(base + 16'(4 * i));
      count[base+16'(4*i)] = 0;
    end
  endfunction

  // Events of one address in this cycle
  function automatic int unsigned events_at(logic [15:0] addr);
    int unsigned index;
    index = (addr - (addr & 16'hFF80)) / 4;
    if (addr == FcsAddr) return $countones(fe_fcs);
    case (addr & 16'hFF80)
      16'h1000: return keyq_ovf[index];
      16'h1080: return overrun[index];
      16'h1100: return lost[index];
      16'h1180: return fe_orphan[index];
      16'h1200: return fe_missing[index];
      16'h1280: begin
        if (index < 16) return ecc_corr[index];
        return ecc_uncorr[index-16];
      end
      default:  return 0;
    endcase
  endfunction

  function automatic logic [NumEth-1:0] draw_fcs();
    logic [NumEth-1:0] bits;
    bits = '0;
    case ($urandom_range(
        3
    ))
      0: bits = '0;
      1: bits[$urandom_range(NumEth-1)] = 1'b1;
      2: bits = NumEth'($urandom) & NumEth'($urandom);
      default: bits = NumEth'($urandom);
    endcase
    return bits;
  endfunction

  // One cycle: inputs driven after the rising edge, read checked at the falling edge and the
  // model stepped at the next rising edge
  task automatic step();
    int unsigned density;
    density = saturate_run ? 1 : $urandom_range(3);
    keyq_ovf <= NumPorts'($urandom) & {NumPorts{density != 0}};
    overrun <= NumPorts'($urandom) & NumPorts'($urandom);
    lost <= NumPorts'($urandom) & NumPorts'($urandom) & NumPorts'($urandom);
    fe_orphan <= NumEth'($urandom);
    fe_missing <= NumEth'($urandom) & NumEth'($urandom);
    fe_fcs <= draw_fcs();
    ecc_corr <= NumTables'($urandom) & NumTables'($urandom);
    ecc_uncorr <= NumTables'($urandom) & NumTables'($urandom) & NumTables'($urandom);
    // No clear until FE_FCS has saturated
    wr_valid <= saturate_run ? (n_saturated > 100 && $urandom_range(
        200
    ) == 0) : ($urandom_range(
        7
    ) == 0);
    wr_addr <= ($urandom_range(3) == 0) ? FcsAddr : mapped[$urandom_range(mapped.size()-1)];
    case (saturate_run ? 0 : $urandom_range(
        5
    ))
      0: rd_addr <= FcsAddr;
      1: rd_addr <= 16'($urandom);
      2: rd_addr <= FcsAddr + 16'(4 * $urandom_range(1, 3));
      default: rd_addr <= mapped[$urandom_range(mapped.size()-1)];
    endcase
  endtask

  task automatic check_read();
    longint unsigned want;
    want = count.exists(rd_addr) ? count[rd_addr] : 0;
    if (rd_data !== 32'(want)) begin
      fail($sformatf("read %h gave %h, model %h", rd_addr, rd_data, want));
    end
    n_reads++;
  endtask

  task automatic update();
    foreach (count[addr]) begin
      int unsigned n;
      n = events_at(addr);
      if (wr_valid && wr_addr == addr) begin
        count[addr] = n;
        n_clears++;
        if (n != 0) n_clear_meets++;
      end else begin
        count[addr] = count[addr] + n;
        if (count[addr] > 64'hFFFF_FFFF) begin
          count[addr] = 64'hFFFF_FFFF;
          n_saturated++;
        end
      end
    end
    if ($countones(fe_fcs) > 1) n_fcs_several++;
  endtask

  // SEQUENCE

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    n_reads = 0;
    n_clears = 0;
    n_clear_meets = 0;
    n_fcs_several = 0;
    n_saturated = 0;
    saturate_run = 1'b0;
    wr_valid = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    keyq_ovf = '0;
    overrun = '0;
    lost = '0;
    fe_orphan = '0;
    fe_missing = '0;
    fe_fcs = '0;
    ecc_corr = '0;
    ecc_uncorr = '0;
    add_group(16'h1000, NumPorts);
    add_group(16'h1080, NumPorts);
    add_group(16'h1100, NumPorts);
    add_group(16'h1180, NumEth);
    add_group(16'h1200, NumEth);
    add_group(16'h1280, NumTables);
    add_group(16'h12C0, NumTables);
    add_group(FcsAddr, 1);
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    repeat (Cycles) begin
      #1;
      step();
      @(negedge clk);
      check_read();
      @(posedge clk);
      update();
      cycle++;
    end

    // FE_FCS must stop at all ones. The testbench loads it by force near the top, because 2^32
    // events would take hours. The inputs are quiet in the loading cycle.
    #1;
    saturate_run = 1'b1;
    wr_valid = 1'b0;
    keyq_ovf = '0;
    overrun = '0;
    lost = '0;
    fe_orphan = '0;
    fe_missing = '0;
    fe_fcs = '0;
    ecc_corr = '0;
    ecc_uncorr = '0;
    @(negedge clk);
    force u_dut.fcs_count_q = 32'hFFFF_FF00;
    @(posedge clk);
    cycle++;
    #1;
    release u_dut.fcs_count_q;
    count[FcsAddr] = 64'hFFFF_FF00;
    repeat (SaturateCycles) begin
      step();
      @(negedge clk);
      check_read();
      @(posedge clk);
      update();
      cycle++;
      #1;
    end

    $display(
        "%0d reads, %0d clears (%0d with an event), %0d cycles of several failed FCS, %0d saturated",
        n_reads, n_clears, n_clear_meets, n_fcs_several, n_saturated);
    if (n_clear_meets == 0 || n_fcs_several == 0 || n_saturated == 0)
      fail("a counter case was never drawn");
    $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG

  initial begin
    repeat (Cycles + SaturateCycles + 100) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
