// Tone line buffer RAMs

module klt_tone_lines
  import klt_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst,
    input  logic                                   clear,
    input  logic                                   en,
    input  logic     [       1:0]                  access,
    input  logic     [       1:0]                  write,
    input  logic     [       1:0][     PAIR_W-1:0] addr,
    input  logic     [       1:0][TONE_WORD_W-1:0] write_data,
    output logic     [       1:0][TONE_WORD_W-1:0] read_data,
    output logic     [CORR_W-1:0]                  corrected,
    output logic                                   uncorrectable,
    input  inj_req_t                               inj,
    output logic                                   inj_done
);

  localparam int unsigned CODE_W = TONE_WORD_W + RAM_CHECK_W;
  localparam inj_target_e TARGETS[2] = '{INJ_TONE_ROW0, INJ_TONE_ROW1};

  logic [1:0][CODE_W-1:0] code;
  logic [1:0][CODE_W-1:0] inject;
  logic [1:0][CODE_W-1:0] read_code;
  logic [1:0] flip_done;
  logic [1:0] pending;
  logic [1:0] ram_corrected;
  logic [1:0] ram_uncorrectable;

  for (genvar index = 0; index < 2; index++) begin : g_ram

    // Encode and flip an armed fault into the next word written
    klt_secded_enc #(
        .DATA_W (TONE_WORD_W),
        .CHECK_W(RAM_CHECK_W)
    ) u_enc (
        .data(write_data[index]),
        .code(code[index])
    );

    klt_inj_mask #(
        .CODE_W(CODE_W),
        .TARGET(TARGETS[index])
    ) u_inj (
        .clk  (clk),
        .rst  (rst),
        .inj  (inj),
        .write(en && access[index] && write[index]),
        .mask (inject[index]),
        .done (flip_done[index])
    );

    klt_ram_sp #(
        .DEPTH(MAX_PAIRS),
        .WIDTH(CODE_W)
    ) u_ram (
        .clk  (clk),
        .en   (en && access[index]),
        .we   (write[index]),
        .addr (addr[index]),
        .wdata(code[index] ^ inject[index]),
        .rdata(read_code[index])
    );

    klt_secded_dec #(
        .DATA_W (TONE_WORD_W),
        .CHECK_W(RAM_CHECK_W)
    ) u_dec (
        .code         (read_code[index]),
        .data         (read_data[index]),
        .corrected    (ram_corrected[index]),
        .uncorrectable(ram_uncorrectable[index])
    );

  end

  assign inj_done = |flip_done;

  // Report each read once, in the cycle its word moves on
  always_ff @(posedge clk) begin
    if (clear) begin
      pending <= '0;
    end else if (en) begin
      pending <= access & ~write;
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      corrected     <= '0;
      uncorrectable <= 1'b0;
    end else begin
      corrected <= en ? CORR_W'(pending[0] && ram_corrected[0]) + CORR_W'(pending[1] && ram_corrected[1])
          : '0;
      uncorrectable <= en && |(pending & ram_uncorrectable);
    end
  end

endmodule
