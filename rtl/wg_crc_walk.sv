// Pipelined CRC-32 of a stream of table items, chained or summed per item.
module wg_crc_walk #(
    parameter int unsigned MaxBytes = 8,
    parameter int unsigned NumLengths = 1,
    parameter logic [NumLengths-1:0][7:0] Lengths = '{8'd8},  // item bytes per length code
    parameter bit Sum = 1'b0,  // sum of item CRCs instead of one CRC over all items
    localparam int unsigned LengthSelW = (NumLengths > 1) ? $clog2(NumLengths) : 1
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                  clear_i,
    input logic                  valid_i,
    input logic [LengthSelW-1:0] length_i,
    input logic [8*MaxBytes-1:0] data_i,    // first byte in [7:0], bytes past the length zero

    output logic        busy_o,
    output logic [31:0] crc_o
);

  `include "wg_assert.svh"

  localparam int unsigned CrcW = 32;
  localparam int unsigned ChunkBytes = 8;
  localparam int unsigned ChunkW = 8 * ChunkBytes;
  localparam int unsigned NumChunks = (MaxBytes + ChunkBytes - 1) / ChunkBytes;
  localparam int unsigned PadBytes = NumChunks * ChunkBytes;
  localparam int unsigned PadW = 8 * PadBytes;
  localparam logic [CrcW-1:0] Poly = 32'hEDB8_8320;
  localparam logic [CrcW-1:0] Seed = 32'hFFFF_FFFF;

  // The register after n zero bytes is a linear map of the register before. Its columns are
  // computed at elaboration, one matrix per item length.
  function automatic logic [CrcW-1:0] zero_bytes(logic [CrcW-1:0] crc_in, int unsigned bytes);
    logic [CrcW-1:0] crc;
    crc = crc_in;
    for (int unsigned bit_index = 0; bit_index < 8 * bytes; bit_index++) begin
      crc = (crc >> 1) ^ (crc[0] ? Poly : '0);
    end
    return crc;
  endfunction

  function automatic logic [NumLengths-1:0][CrcW-1:0][CrcW-1:0] shift_columns();
    logic [NumLengths-1:0][CrcW-1:0][CrcW-1:0] columns;
    for (int unsigned length = 0; length < NumLengths; length++) begin
      for (int unsigned column = 0; column < CrcW; column++) begin
        columns[length][column] = zero_bytes(CrcW'(1) << column, int'(Lengths[length]));
      end
    end
    return columns;
  endfunction

  function automatic logic [NumLengths-1:0][CrcW-1:0] seed_shifts();
    logic [NumLengths-1:0][CrcW-1:0] seeds;
    for (int unsigned length = 0; length < NumLengths; length++) begin
      seeds[length] = zero_bytes(Seed, int'(Lengths[length]));
    end
    return seeds;
  endfunction

  localparam logic [NumLengths-1:0][CrcW-1:0][CrcW-1:0] ShiftColumns = shift_columns();
  localparam logic [NumLengths-1:0][CrcW-1:0] SeedShifts = seed_shifts();

  function automatic logic [CrcW-1:0] shift(logic [CrcW-1:0] crc, logic [LengthSelW-1:0] length);
    logic [CrcW-1:0] result;
    result = '0;
    for (int unsigned column = 0; column < CrcW; column++) begin
      if (crc[column]) begin
        result ^= ShiftColumns[length][column];
      end
    end
    return result;
  endfunction

  // ALIGNMENT
  // Zero bytes ahead of an item leave a zero register unchanged, so every item is moved to the
  // end of a fixed buffer and its data CRC is taken from zero over the whole buffer.

  logic [PadW-1:0] aligned;

  always_comb begin
    aligned = '0;
    for (int unsigned length = 0; length < NumLengths; length++) begin
      if (length_i == LengthSelW'(length)) begin
        aligned = PadW'(data_i) << (8 * (PadBytes - int'(Lengths[length])));
      end
    end
  end

  // DATA CRC STAGES
  // One 8-byte slice per stage.

  logic [NumChunks:1] valid_q;
  logic [NumChunks:1][LengthSelW-1:0] length_q;
  logic [NumChunks:1][CrcW-1:0] partial_q;
  logic [NumChunks:1][PadW-1:0] data_q;
  logic [NumChunks-1:0] stage_valid;
  logic [NumChunks-1:0][LengthSelW-1:0] stage_length;
  logic [NumChunks-1:0][CrcW-1:0] stage_partial;
  logic [NumChunks-1:0][PadW-1:0] stage_data;

  always_comb begin
    stage_valid[0] = valid_i;
    stage_length[0] = length_i;
    stage_partial[0] = '0;
    stage_data[0] = aligned;
    for (int unsigned stage = 1; stage < NumChunks; stage++) begin
      stage_valid[stage] = valid_q[stage];
      stage_length[stage] = length_q[stage];
      stage_partial[stage] = partial_q[stage];
      stage_data[stage] = data_q[stage];
    end
  end

  for (genvar stage = 0; stage < NumChunks; stage++) begin : gen_stage
    logic [CrcW-1:0] partial_d;

    wg_crc32 #(
        .Bytes(ChunkBytes)
    ) u_slice (
        .crc_i (stage_partial[stage]),
        .data_i(stage_data[stage][stage*ChunkW+:ChunkW]),
        .crc_o (partial_d)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[stage+1] <= 1'b0;
      end else begin
        valid_q[stage+1] <= stage_valid[stage] && !clear_i;
      end
    end

    always_ff @(posedge clk_i) begin
      length_q[stage+1]  <= stage_length[stage];
      partial_q[stage+1] <= partial_d;
      data_q[stage+1]    <= stage_data[stage];
    end
  end

  // ACCUMULATE
  // Sum: the item CRC is registered before the 32-bit add.

  logic [CrcW-1:0] crc_q;
  logic item_valid_q;
  logic [CrcW-1:0] item_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= Sum ? '0 : Seed;
      item_valid_q <= 1'b0;
      item_q <= '0;
    end else if (clear_i) begin
      crc_q <= Sum ? '0 : Seed;
      item_valid_q <= 1'b0;
    end else if (Sum) begin
      item_valid_q <= valid_q[NumChunks];
      item_q <= ~(SeedShifts[length_q[NumChunks]] ^ partial_q[NumChunks]);
      if (item_valid_q) begin
        crc_q <= crc_q + item_q;
      end
    end else if (valid_q[NumChunks]) begin
      crc_q <= shift(crc_q, length_q[NumChunks]) ^ partial_q[NumChunks];
    end
  end

  assign busy_o = (|valid_q) || item_valid_q;
  assign crc_o  = Sum ? crc_q : ~crc_q;

  // ASSERTIONS

  for (genvar length = 0; length < NumLengths; length++) begin : gen_length_check
    if (32'(Lengths[length]) > MaxBytes || Lengths[length] == 0) begin : gen_bad_length
      $error("wg_crc_walk: item length outside 1 to MaxBytes");
    end
  end

  `WG_ASSERT(LengthKnown_A, valid_i |-> 32'(length_i) < NumLengths)
  `WG_ASSERT(NoItemWithClear_A, clear_i |-> !valid_i)

endmodule
