// Line-buffer test case for one configuration

module tb_linebuf_case #(
    parameter int unsigned K      = 4,
    parameter int unsigned WIDTH  = 40,
    parameter int unsigned DEPTH  = 32,
    parameter int unsigned EN_PCT = 70
) (
    input  logic clk,
    input  logic rst,
    output logic done,
    output int   errors
);

  localparam int unsigned BELOW = (K + 1) / 2;
  localparam int unsigned ABOVE = K / 2;
  localparam int unsigned MAX_ROWS = 20;
  localparam int unsigned CODE_W = WIDTH + 8;

  typedef logic [K:0][WIDTH-1:0] window_t;

  typedef struct {
    window_t data;
    logic    first;
    logic    last;
    logic    check_data;
  } expect_t;

  logic clear;
  logic en;
  logic in_valid;
  logic in_first;
  logic in_last;
  logic in_gen;
  logic [WIDTH-1:0] in_data;
  logic [CODE_W-1:0] inject;
  logic out_valid;
  logic out_first;
  logic out_last;
  window_t out_data;
  logic corrected;
  logic uncorrectable;

  klt_linebuf #(
      .K    (K),
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .clear        (clear),
      .en           (en),
      .in_valid     (in_valid),
      .in_first     (in_first),
      .in_last      (in_last),
      .in_gen       (in_gen),
      .in_data      (in_data),
      .inject       (inject),
      .out_valid    (out_valid),
      .out_first    (out_first),
      .out_last     (out_last),
      .out_data     (out_data),
      .corrected    (corrected),
      .uncorrectable(uncorrectable)
  );

  logic [WIDTH-1:0] pixels[MAX_ROWS][DEPTH];
  expect_t expected[$];
  int corrected_count;
  int uncorrectable_count;
  int checked;
  logic fresh;
  logic errors_allowed;
  logic clear_hold;

  function automatic int reflect(int row, int height);
    if (row < 0) return -row;
    if (row >= height) return 2 * (height - 1) - row;
    return row;
  endfunction

  // Take one step with a random stall; return once the word is taken. Every input is driven
  // before each wait and none after it, because Verilator lets an assignment made after the wait
  // override the next call's assignments in the same time step.
  task automatic present(logic valid, logic first, logic last, logic gen, logic [WIDTH-1:0] data,
                         logic [CODE_W-1:0] flip);
    do begin
      clear    <= clear_hold;
      in_valid <= valid;
      in_first <= first;
      in_last  <= last;
      in_gen   <= gen;
      in_data  <= gen ? WIDTH'($urandom) : data;
      inject   <= flip;
      en       <= ($urandom_range(99) < EN_PCT);
      @(posedge clk);
    end while (!(en && in_valid) && valid);
    clear_hold = 1'b0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      clear <= clear_hold;
      en <= ($urandom_range(99) < EN_PCT);
      in_valid <= 1'b0;
      inject <= '0;
      @(posedge clk);
    end
  endtask

  function automatic logic [CODE_W-1:0] flip_mask(int bits);
    logic [CODE_W-1:0] mask;
    int first_bit;
    int second_bit;
    mask = '0;
    first_bit = $urandom_range(CODE_W - 1);
    mask[first_bit] = 1'b1;
    if (bits == 2) begin
      do second_bit = $urandom_range(CODE_W - 1); while (second_bit == first_bit);
      mask[second_bit] = 1'b1;
    end
    return mask;
  endfunction

  // Drive one frame; flips is 0, 1 or 2 bits injected on some written words
  task automatic run_frame(int height, int width, int flips, logic early_clear);
    expect_t item;
    logic [CODE_W-1:0] flip;
    for (int row = 0; row < height; row++) begin
      for (int column = 0; column < width; column++) begin
        pixels[row][column] = WIDTH'({$urandom, $urandom});
      end
    end

    // Hold clear until the first word, or for a few idle cycles ahead of it
    clear_hold = 1'b1;
    if (early_clear) begin
      idle($urandom_range(3) + 1);
      clear_hold = 1'b0;
    end

    for (int row = 0; row < height + BELOW; row++) begin
      for (int column = 0; column < width; column++) begin
        if (row >= BELOW) begin
          for (int index = 0; index <= K; index++) begin
            item.data[index] = pixels[reflect(row-BELOW-ABOVE+index, height)][column];
          end
          item.first = (column == 0);
          item.last = (column == width - 1);
          item.check_data = (flips < 2);
          expected.push_back(item);
        end
        flip = '0;
        if (flips > 0 && row < height && $urandom_range(7) == 0) flip = flip_mask(flips);
        present(1'b1, column == 0, column == width - 1, row >= height,
                row < height ? pixels[row][column] : '0, flip);
        if ($urandom_range(9) == 0) idle($urandom_range(3));
      end
      idle($urandom_range(5));
    end
  endtask

  // Check every fresh output word
  always_ff @(posedge clk) fresh <= !rst && en;

  initial
    forever begin
      @(negedge clk);
      if (!rst) begin
        if (corrected) corrected_count++;
        if (uncorrectable) uncorrectable_count++;
        if ((corrected || uncorrectable) && !errors_allowed) begin
          $error("K=%0d: error reported with no fault injected (corrected %b, uncorrectable %b)",
                 K, corrected, uncorrectable);
          errors++;
        end
        if (fresh && out_valid) begin
          if (expected.size() == 0) begin
            $error("K=%0d: output word with none expected", K);
            errors++;
          end else begin
            expect_t item;
            item = expected.pop_front();
            if (out_first !== item.first || out_last !== item.last ||
              (item.check_data && out_data !== item.data)) begin
              $error("K=%0d: word %0d mismatch: first %b/%b last %b/%b data %h expected %h", K,
                     checked, out_first, item.first, out_last, item.last, out_data, item.data);
              errors++;
            end
            checked++;
          end
        end
      end
    end

  initial begin
    int start_corrected;
    int start_uncorrectable;
    done = 1'b0;
    errors = 0;
    checked = 0;
    corrected_count = 0;
    uncorrectable_count = 0;
    errors_allowed = 1'b0;
    clear_hold = 1'b0;
    clear = 1'b0;
    en = 1'b0;
    in_valid = 1'b0;
    in_first = 1'b0;
    in_last = 1'b0;
    in_gen = 1'b0;
    in_data = '0;
    inject = '0;
    @(negedge rst);
    @(posedge clk);

    // Clean frames, a width increase and a short frame
    $display("K=%0d: frame 16x16 words", K);
    run_frame(16, 16, 0, 1'b1);
    $display("K=%0d: frame %0dx%0d words", K, DEPTH, 16);
    run_frame(16, DEPTH, 0, 1'b0);
    $display("K=%0d: short frame of %0d rows", K, K + 1);
    run_frame(K + 1, DEPTH, 0, 1'b1);
    idle(8);

    // Single flips are corrected
    errors_allowed  = 1'b1;
    start_corrected = corrected_count;
    $display("K=%0d: frame with single-bit flips", K);
    run_frame(12, DEPTH, 1, 1'b0);
    idle(8);
    if (corrected_count == start_corrected || uncorrectable_count != 0) begin
      $error("K=%0d: single flips gave %0d corrected, %0d uncorrectable", K,
             corrected_count - start_corrected, uncorrectable_count);
      errors++;
    end

    // Double flips are flagged
    start_uncorrectable = uncorrectable_count;
    $display("K=%0d: frame with double-bit flips", K);
    run_frame(12, DEPTH, 2, 1'b0);
    idle(8);
    if (uncorrectable_count == start_uncorrectable) begin
      $error("K=%0d: double flips were not flagged", K);
      errors++;
    end
    errors_allowed = 1'b0;

    // Clean frame after the faults
    $display("K=%0d: clean frame after faults", K);
    run_frame(16, DEPTH, 0, 1'b1);
    idle(8);
    en <= 1'b1;
    repeat (4) @(posedge clk);
    if (expected.size() != 0) begin
      $error("K=%0d: %0d expected words never came out", K, expected.size());
      errors++;
    end
    $display("K=%0d: %0d window words checked, %0d corrected, %0d uncorrectable", K, checked,
             corrected_count, uncorrectable_count);
    done = 1'b1;
  end

endmodule
