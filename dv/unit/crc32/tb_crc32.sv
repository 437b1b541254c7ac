// Unit test of the CRC-32 slice against zlib vectors.
module tb_crc32;

  localparam int unsigned NumSizes = 6;
  localparam int unsigned Sizes[NumSizes] = '{1, 2, 4, 8, 16, 64};
  localparam int unsigned MaxBits = 512;
  localparam int unsigned WatchdogCycles = 10000;
  localparam string VectorFile = "dv/tests/cases/crc32_vectors.txt";

  logic clk;
  logic [31:0] crc_in[NumSizes];
  logic [MaxBits-1:0] data_in[NumSizes];
  logic [31:0] crc_out[NumSizes];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar index = 0; index < NumSizes; index++) begin : gen_size
    wg_crc32 #(
        .Bytes(Sizes[index])
    ) u_dut (
        .crc_i (crc_in[index]),
        .data_i(data_in[index][8*Sizes[index]-1:0]),
        .crc_o (crc_out[index])
    );
  end

  int errors;
  int checked;

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) begin
      $display("TEST FAILED: %s", what);
    end
  endtask

  function automatic int size_index(input int unsigned bytes);
    for (int index = 0; index < NumSizes; index++) begin
      if (Sizes[index] == bytes) begin
        return index;
      end
    end
    return -1;
  endfunction

  // VECTORS

  initial begin
    int file;
    int fields;
    int slot;
    int unsigned bytes;
    string line;
    string kind;
    logic [31:0] crc_value;
    logic [31:0] expected;
    logic [MaxBits-1:0] data_value;
    logic [31:0] state;
    int messages;

    errors   = 0;
    checked  = 0;
    messages = 0;
    for (int index = 0; index < NumSizes; index++) begin
      crc_in[index]  = '0;
      data_in[index] = '0;
    end
    file = $fopen(VectorFile, "r");
    if (file == 0) begin
      $display("TEST FAILED: cannot open %s", VectorFile);
      $finish;
    end
    while (!$feof(
        file
    )) begin
      line = "";
      void'($fgets(line, file));
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") begin
        continue;
      end
      kind   = "";
      fields = $sscanf(line, "%s %d", kind, bytes);
      if (kind == "S") begin
        fields = $sscanf(line, "%s %d %h %h %h", kind, bytes, crc_value, data_value, expected);
        slot   = size_index(bytes);
        if (fields != 5 || slot < 0) begin
          fail($sformatf("unparsed line: %s", line));
          continue;
        end
        crc_in[slot]  = crc_value;
        data_in[slot] = data_value;
        @(posedge clk);
        if (crc_out[slot] !== expected) begin
          fail($sformatf(
               "%0d bytes from %h: %h, expected %h", bytes, crc_value, crc_out[slot], expected));
        end
        checked++;
      end else if (kind == "M") begin
        fields = $sscanf(line, "%s %d %h %h", kind, bytes, data_value, expected);
        if (fields != 4 || bytes > MaxBits / 8) begin
          fail($sformatf("unparsed line: %s", line));
          continue;
        end
        state = 32'hFFFF_FFFF;
        for (int unsigned offset = 0; offset < bytes; offset++) begin
          crc_in[0]  = state;
          data_in[0] = MaxBits'(data_value[8*offset+:8]);
          @(posedge clk);
          state = crc_out[0];
        end
        if (~state !== expected) begin
          fail($sformatf("message of %0d bytes: %h, expected %h", bytes, ~state, expected));
        end
        checked++;
        messages++;
      end else begin
        fail($sformatf("unparsed line: %s", line));
      end
    end
    $fclose(file);

    $display("%0d vectors and %0d messages checked", checked, messages);
    if (checked < 100 || messages == 0) begin
      fail("too few vectors in the file");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

  // WATCHDOG

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $finish;
  end

endmodule
