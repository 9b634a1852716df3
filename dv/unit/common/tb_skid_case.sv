// Skid buffer test case

module tb_skid_case #(
    parameter int unsigned WIDTH = 24,
    parameter int unsigned WORDS = 4000
) (
    input  logic clk,
    input  logic rst,
    output logic done,
    output int   errors
);

  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [WIDTH-1:0] model[$];
  int sent;
  int received;
  int full_rate;
  logic taken;

  klt_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst      (rst),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  // Score transfers on both sides
  initial
    forever begin
      @(posedge clk);
      taken <= in_valid && in_ready;
      if (!rst) begin
        if (in_valid && in_ready) begin
          model.push_back(in_data);
          sent++;
        end
        if (out_valid && out_ready) begin
          if (model.size() == 0 || out_data !== model[0]) begin
            $error("skid: word %0d is %h, expected %h", received, out_data,
                   (model.size() != 0) ? model[0] : 'x);
            errors++;
          end
          if (model.size() != 0) void'(model.pop_front());
          received++;
          if (in_valid && in_ready && received > 100) full_rate++;
        end
      end
    end

  // Hold each word until taken; drop ready at random
  initial begin
    done = 1'b0;
    errors = 0;
    sent = 0;
    received = 0;
    full_rate = 0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    @(negedge rst);
    while (received < WORDS) begin
      @(negedge clk);
      if (!in_valid || taken) begin
        in_valid = (sent < WORDS) && ($urandom_range(99) < 80);
        in_data  = WIDTH'($urandom);
      end
      out_ready = (received % 1000 < 500) ? 1'b1 : ($urandom_range(99) < 60);
    end
    in_valid = 1'b0;
    if (model.size() != 0) begin
      $error("skid: %0d words left", model.size());
      errors++;
    end
    if (full_rate == 0) begin
      $error("skid: never passed a word per cycle");
      errors++;
    end
    $display("skid: %0d words sent, %0d received", sent, received);
    done = 1'b1;
  end

endmodule
