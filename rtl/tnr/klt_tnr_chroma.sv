// Noise filter chroma row

module klt_tnr_chroma
  import klt_pkg::*;
#(
    parameter int unsigned WIDTH = 54
) (
    input  logic                  clk,
    input  logic                  rst,
    input  logic                  clear,
    input  logic                  en,
    input  logic                  write,
    input  logic     [PAIR_W-1:0] write_addr,
    input  logic     [ WIDTH-1:0] write_data,
    input  logic                  read,
    input  logic     [PAIR_W-1:0] read_addr,
    output logic     [ WIDTH-1:0] read_data,
    output logic                  corrected,
    output logic                  uncorrectable,
    input  inj_req_t              inj,
    output logic                  inj_done
);

  localparam int unsigned CODE_W = WIDTH + RAM_CHECK_W;

  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] inject;
  logic [CODE_W-1:0] read_code;
  logic              pending;
  logic              fixed;
  logic              broken;

  // Encode and flip an armed fault into the next word written
  klt_secded_enc #(
      .DATA_W (WIDTH),
      .CHECK_W(RAM_CHECK_W)
  ) u_enc (
      .data(write_data),
      .code(code)
  );

  klt_inj_mask #(
      .CODE_W(CODE_W),
      .TARGET(INJ_TNR_CHROMA)
  ) u_inj (
      .clk  (clk),
      .rst  (rst),
      .inj  (inj),
      .write(en && write),
      .mask (inject),
      .done (inj_done)
  );

  klt_ram_sp #(
      .DEPTH(MAX_PAIRS),
      .WIDTH(CODE_W)
  ) u_ram (
      .clk  (clk),
      .en   (en && (write || read)),
      .we   (write),
      .addr (write ? write_addr : read_addr),
      .wdata(code ^ inject),
      .rdata(read_code)
  );

  klt_secded_dec #(
      .DATA_W (WIDTH),
      .CHECK_W(RAM_CHECK_W)
  ) u_dec (
      .code         (read_code),
      .data         (read_data),
      .corrected    (fixed),
      .uncorrectable(broken)
  );

  // Report each read once, on the edge that takes its word
  always_ff @(posedge clk) begin
    if (rst || clear) begin
      pending       <= 1'b0;
      corrected     <= 1'b0;
      uncorrectable <= 1'b0;
    end else begin
      corrected     <= en && pending && fixed;
      uncorrectable <= en && pending && broken;
      if (en) begin
        pending <= read;
      end
    end
  end

endmodule
