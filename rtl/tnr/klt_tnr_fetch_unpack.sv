// Reference FIFO and unpacking of one plane

module klt_tnr_fetch_unpack
  import klt_pkg::*;
#(
    parameter int unsigned DEPTH  = klt_pkg::TNR_FIFO_DEPTH,
    parameter inj_target_e TARGET = INJ_TNR_Y_FIFO
) (
    input  logic                                clk,
    input  logic                                rst,
    input  logic                                clear,
    input  logic                                restart,
    input  format_e                             format,
    input  logic          [         PAIR_W-1:0] pairs_last,
    input  logic                                push,
    input  logic          [     AXI_DATA_W-1:0] wdata,
    output logic          [$clog2(DEPTH+1)-1:0] count,
           klt_pix_if.src                       out,
    output logic          [                1:0] corrected,
    output logic                                uncorrectable,
    input  inj_req_t                            inj,
    output logic                                inj_done
);

  localparam int unsigned HALF_W = AXI_DATA_W / 2;
  localparam int unsigned HALF_CODE_W = HALF_W + RAM_CHECK_W;
  localparam int unsigned ENTRY_W = 2 * HALF_CODE_W;

  // Encode the beat as two halves and flip the low one when armed
  logic [            1:0][HALF_CODE_W-1:0] push_code;
  logic [HALF_CODE_W-1:0]                  inject;

  for (genvar half = 0; half < 2; half++) begin : g_enc
    klt_secded_enc #(
        .DATA_W (HALF_W),
        .CHECK_W(RAM_CHECK_W)
    ) u_enc (
        .data(wdata[HALF_W*half+:HALF_W]),
        .code(push_code[half])
    );
  end

  // Ignore a bit index past the low codeword
  inj_req_t inj_low;

  always_comb begin
    inj_low = inj;
    inj_low.arm = inj.arm && (inj.bit_index < INJ_BIT_W'(HALF_CODE_W));
  end

  klt_inj_mask #(
      .CODE_W(HALF_CODE_W),
      .TARGET(TARGET)
  ) u_inj (
      .clk  (clk),
      .rst  (rst),
      .inj  (inj_low),
      .write(push),
      .mask (inject),
      .done (inj_done)
  );

  // Beats of the plane
  logic                        empty;
  logic                        full;
  logic                        pop;
  logic [1:0][HALF_CODE_W-1:0] head_code;
  logic                        fifo_fixed;
  logic                        fifo_broken;

  klt_fifo_pair #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W),
      .ECC  (1'b0)
  ) u_fifo (
      .clk          (clk),
      .rst          (rst),
      .clear        (clear),
      .push         (push),
      .wdata        (push_code),
      .inject       (ENTRY_W'(inject)),
      .full         (full),
      .pop          (pop),
      .rdata        (head_code),
      .empty        (empty),
      .count        (count),
      .corrected    (fifo_fixed),
      .uncorrectable(fifo_broken)
  );

  // Decode the head beat
  logic [1:0][HALF_W-1:0] head_data;
  logic [1:0]             half_fixed;
  logic [1:0]             half_broken;

  for (genvar half = 0; half < 2; half++) begin : g_dec
    klt_secded_dec #(
        .DATA_W (HALF_W),
        .CHECK_W(RAM_CHECK_W)
    ) u_dec (
        .code         (head_code[half]),
        .data         (head_data[half]),
        .corrected    (half_fixed[half]),
        .uncorrectable(half_broken[half])
    );
  end

  // Pick the sample pair of this output beat
  logic [           2:0]            index;
  logic [           2:0]            index_last;
  logic [    PAIR_W-1:0]            column;
  logic                             first;
  logic                             take;
  logic [AXI_DATA_W-1:0]            beat;
  logic [           1:0][YUV_W-1:0] pair;

  assign beat = head_data;
  assign index_last = (format == FMT_P010) ? 3'd3 : 3'd7;

  always_comb begin
    pair = '0;
    for (int slot = 0; slot < 8; slot++) begin
      if (format == FMT_P010) begin
        if ((slot < 4) && (index == 3'(slot))) begin
          pair[0] = beat[32*slot+6+:YUV_W];
          pair[1] = beat[32*slot+22+:YUV_W];
        end
      end else if (index == 3'(slot)) begin
        pair[0] = {beat[16*slot+:8], 2'b00};
        pair[1] = {beat[16*slot+8+:8], 2'b00};
      end
    end
  end

  assign out.valid = !empty;
  assign out.sof = first;
  assign out.eol = (column == pairs_last);
  assign out.data = pair;

  assign take = out.valid && out.ready;
  assign pop = take && (index == index_last);

  always_ff @(posedge clk) begin
    if (rst || clear || restart) begin
      index  <= '0;
      column <= '0;
      first  <= 1'b1;
    end else if (take) begin
      index  <= pop ? '0 : index + 1'b1;
      column <= out.eol ? '0 : column + 1'b1;
      first  <= 1'b0;
    end
  end

  // Report the code check once, at the first use of the beat
  logic checking;

  assign checking = take && (index == '0);
  assign corrected = checking ? 2'(half_fixed[0]) + 2'(half_fixed[1]) : 2'd0;
  assign uncorrectable = checking && (|half_broken);

  logic unused_bits;
  assign unused_bits = ^{full, fifo_fixed, fifo_broken};

endmodule
