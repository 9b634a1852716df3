// CRC-32 over 128-bit words

module klt_crc32 (
    input  logic         clk,
    input  logic         rst,
    input  logic         valid,
    input  logic         start,
    input  logic [127:0] data,
    input  logic [  4:0] bytes,
    output logic [ 31:0] crc
);

  localparam logic [31:0] POLY = 32'hEDB8_8320;
  localparam logic [31:0] INIT = 32'hFFFF_FFFF;
  localparam int unsigned WORD_BYTES = 16;

  typedef logic [31:0][127:0] absorb_matrix_t;
  typedef logic [31:0][31:0] shift_matrix_t;
  typedef shift_matrix_t [31:0] shift_table_t;

  logic [127:0] aligned;
  logic s1_valid;
  logic s1_start;
  logic [4:0] s1_bytes;
  logic [31:0] s1_contribution;
  logic [31:0] state;
  logic [31:0] advanced;
  shift_matrix_t shift;

  // Shift the register through zero bits
  function automatic logic [31:0] shift_zeros(logic [31:0] value, int unsigned bits);
    for (int unsigned step = 0; step < bits; step++) begin
      value = (value >> 1) ^ (POLY & {32{value[0]}});
    end
    return value;
  endfunction

  // Build the data term matrix, one row per register bit. A lone data bit
  // leaves POLY in a cleared register, which then shifts through the rest of
  // the word.
  function automatic absorb_matrix_t absorb_matrix();
    absorb_matrix_t matrix;
    logic [31:0] value;
    for (int unsigned column = 0; column < 128; column++) begin
      value = shift_zeros(POLY, 127 - column);
      for (int unsigned row = 0; row < 32; row++) begin
        matrix[row][column] = value[row];
      end
    end
    return matrix;
  endfunction

  // Build the zero-byte advance matrix of every byte count. Counts above a
  // word get the matrix of a whole word, as the clamp on entry does.
  function automatic shift_table_t shift_table();
    shift_table_t matrices;
    logic [31:0] value;
    for (int unsigned count = 0; count < 32; count++) begin
      for (int unsigned column = 0; column < 32; column++) begin
        value = shift_zeros(32'(1) << column, 8 * ((count > WORD_BYTES) ? WORD_BYTES : count));
        for (int unsigned row = 0; row < 32; row++) begin
          matrices[count][row][column] = value[row];
        end
      end
    end
    return matrices;
  endfunction

  localparam absorb_matrix_t ABSORB = absorb_matrix();
  localparam shift_table_t SHIFT = shift_table();

  // Multiply by a matrix over GF(2)
  function automatic logic [31:0] apply_absorb(logic [127:0] word);
    logic [31:0] value;
    for (int unsigned row = 0; row < 32; row++) begin
      value[row] = ^(ABSORB[row] & word);
    end
    return value;
  endfunction

  function automatic logic [31:0] apply_shift(shift_matrix_t matrix, logic [31:0] word);
    logic [31:0] value;
    for (int unsigned row = 0; row < 32; row++) begin
      value[row] = ^(matrix[row] & word);
    end
    return value;
  endfunction

  // Move the valid bytes to the top of the word. Zero bytes ahead of them
  // leave a cleared register at zero, so the word then gives the data term of
  // a partial word.
  assign aligned = (bytes >= 5'(WORD_BYTES)) ? data : data << (8 * (WORD_BYTES - 32'(bytes)));

  always_ff @(posedge clk) begin
    if (rst) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= valid;
    end
  end

  always_ff @(posedge clk) begin
    if (valid) begin
      s1_start        <= start;
      s1_bytes        <= (bytes > 5'(WORD_BYTES)) ? 5'(WORD_BYTES) : bytes;
      s1_contribution <= apply_absorb(aligned);
    end
  end

  // Advance the register by the byte count
  assign shift = SHIFT[s1_bytes];
  assign advanced = s1_start ? apply_shift(shift, INIT) : apply_shift(shift, state);

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= INIT;
    end else if (s1_valid) begin
      state <= advanced ^ s1_contribution;
    end
  end

  assign crc = ~state;

endmodule
