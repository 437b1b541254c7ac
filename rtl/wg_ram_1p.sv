// One-port RAM built from flops or from ASAP7 fakeram macros.
module wg_ram_1p #(
    parameter  int unsigned Width = 32,
    parameter  int unsigned Depth = 256,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // MACRO CATALOG

  localparam int unsigned NumMacros = 15;

  // Footprints in nm from the macro LEFs. The choice minimizes the placed
  // area with the 2 um halo around every macro, so a wide array is neither
  // padded into oversized macros nor built from hundreds of small ones.
  localparam longint unsigned HaloNm = 2000;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned size_x_nm;
    int unsigned size_y_nm;
  } macro_t;

  localparam macro_t Macros[NumMacros] = '{
      '{depth: 64, width: 21, size_x_nm: 5510, size_y_nm: 11200},
      '{depth: 64, width: 25, size_x_nm: 13110, size_y_nm: 6000},
      '{depth: 64, width: 28, size_x_nm: 14630, size_y_nm: 6000},
      '{depth: 64, width: 256, size_x_nm: 33250, size_y_nm: 46800},
      '{depth: 128, width: 64, size_x_nm: 16720, size_y_nm: 21600},
      '{depth: 256, width: 32, size_x_nm: 8360, size_y_nm: 42000},
      '{depth: 256, width: 34, size_x_nm: 8930, size_y_nm: 42000},
      '{depth: 256, width: 256, size_x_nm: 33250, size_y_nm: 84000},
      '{depth: 2048, width: 39, size_x_nm: 20330, size_y_nm: 166600},
      '{depth: 256, width: 64, size_x_nm: 16720, size_y_nm: 42000},
      '{depth: 256, width: 128, size_x_nm: 16720, size_y_nm: 84000},
      '{depth: 32, width: 46, size_x_nm: 6080, size_y_nm: 11200},
      '{depth: 512, width: 8, size_x_nm: 4180, size_y_nm: 42000},
      '{depth: 64, width: 20, size_x_nm: 5320, size_y_nm: 11200},
      '{depth: 64, width: 22, size_x_nm: 5890, size_y_nm: 11200}
  };

  // verilator lint_off UNUSEDSIGNAL
  function automatic longint unsigned macro_cost(int unsigned macro);  // index below NumMacros
    // verilator lint_on UNUSEDSIGNAL
    longint unsigned macro_depth;
    longint unsigned macro_width;
    longint unsigned cols;
    longint unsigned rows;
    longint unsigned placed;
    macro_depth = 64'(Macros[macro].depth);
    macro_width = 64'(Macros[macro].width);
    cols = (64'(Width) + macro_width - 1) / macro_width;
    rows = (64'(Depth) + macro_depth - 1) / macro_depth;
    placed = (64'(Macros[macro].size_x_nm) + 2 * HaloNm) * (64'(Macros[macro].size_y_nm) + 2 * HaloNm);
    return cols * rows * placed;
  endfunction

  function automatic int unsigned macro_pick();
    int unsigned best;
    best = 0;
    for (int unsigned macro = 1; macro < NumMacros; macro++) begin
      if (macro_cost(macro) < macro_cost(best)) begin
        best = macro;
      end
    end
    return best;
  endfunction

`ifdef WG_FAKERAM
  localparam int unsigned MaxFlopBits = 4096;
  localparam bit UseMacros = (Width * Depth) > MaxFlopBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  // FLOP ARRAY
  // The array stays at module scope, so testbenches flip bits as mem[addr][bit].
  // It shrinks to one unused word when macros hold the data.

  localparam int unsigned FlopDepth = UseMacros ? 1 : Depth;

  // verilator lint_off UNUSEDSIGNAL
  // verilator lint_off UNDRIVEN
  logic [Width-1:0] mem[FlopDepth];  // unpacked words, mem[addr][bit]
  // verilator lint_on UNDRIVEN
  // verilator lint_on UNUSEDSIGNAL

  if (!UseMacros) begin : gen_flops
    logic [Width-1:0] rdata_q;

    // A plain always block, because testbenches also write mem to flip bits.
    always @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : gen_macros
    localparam int unsigned Macro = macro_pick();
    localparam int unsigned MacroDepth = Macros[Macro].depth;
    localparam int unsigned MacroWidth = Macros[Macro].width;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * MacroWidth;

    // ADDRESS SPLIT

    logic [MacroAddrW-1:0] macro_addr;
    logic [RowW-1:0] row;

    if (Rows > 1) begin : gen_rows
      assign macro_addr = addr_i[MacroAddrW-1:0];
      assign row = addr_i[AddrW-1:MacroAddrW];
    end else begin : gen_one_row
      assign macro_addr = MacroAddrW'(addr_i);
      assign row = '0;
    end

    // TILES

    logic [PadW-1:0] wdata_pad;
    logic [Rows-1:0][PadW-1:0] row_rdata;

    assign wdata_pad = PadW'(wdata_i);

    for (genvar tile_row = 0; tile_row < Rows; tile_row++) begin : gen_row
      for (genvar tile_col = 0; tile_col < Cols; tile_col++) begin : gen_col
        wg_fakeram_tile #(
            .Depth(MacroDepth),
            .Width(MacroWidth)
        ) u_tile (
            .clk_i  (clk_i),
            .ce_i   (req_i && (row == RowW'(tile_row))),
            .we_i   (we_i),
            .addr_i (macro_addr),
            .wdata_i(wdata_pad[tile_col*MacroWidth+:MacroWidth]),
            .rdata_o(row_rdata[tile_row][tile_col*MacroWidth+:MacroWidth])
        );
      end
    end

    // READ SELECT AND HOLD
    // A write may change a macro's read port, so the last read word is kept
    // in hold_q and shown in every cycle except the one after a read. These
    // registers only steer data, and the wrapper has no reset port.

    logic read_q;
    logic [RowW-1:0] row_q;
    logic [Width-1:0] hold_q;
    logic [PadW-1:0] read_word;

    always_ff @(posedge clk_i) begin
      read_q <= req_i && !we_i;
      if (req_i && !we_i) begin
        row_q <= row;
      end
      hold_q <= rdata_o;
    end

    assign read_word = row_rdata[row_q];
    assign rdata_o   = read_q ? read_word[Width-1:0] : hold_q;

    // verilator lint_off UNUSEDSIGNAL
    logic [PadW-1:0] unused_pad;  // padding columns of the last macro
    // verilator lint_on UNUSEDSIGNAL
    assign unused_pad = read_word;
  end

endmodule
