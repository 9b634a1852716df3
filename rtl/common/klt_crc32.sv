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

  logic [127:0] aligned;
  logic s1_valid;
  logic s1_start;
  logic [4:0] s1_bytes;
  logic [31:0] s1_contribution;
  logic [31:0] state;
  logic [31:0] advanced;

  // Shift the register through zero bits
  function automatic logic [31:0] shift_zeros(logic [31:0] value, int unsigned bits);
    for (int unsigned step = 0; step < bits; step++) begin
      value = (value >> 1) ^ (POLY & {32{value[0]}});
    end
    return value;
  endfunction

  // Feed a whole word into a cleared register
  function automatic logic [31:0] absorb(logic [127:0] word);
    logic [31:0] value;
    value = '0;
    for (int unsigned step = 0; step < 128; step++) begin
      value = (value >> 1) ^ (POLY & {32{value[0] ^ word[step]}});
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
      s1_contribution <= absorb(aligned);
    end
  end

  // Advance the register by the byte count in binary steps
  always_comb begin
    advanced = s1_start ? INIT : state;
    for (int unsigned power = 0; power < 5; power++) begin
      if (s1_bytes[power]) advanced = shift_zeros(advanced, 8 << power);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= INIT;
    end else if (s1_valid) begin
      state <= advanced ^ s1_contribution;
    end
  end

  assign crc = ~state;

endmodule
